// ============================================================================
// tb_home.svh
// Home node: directory MESI, memory and the six channels
// ============================================================================

localparam int TB_CH_REQ = 0;
localparam int TB_CH_RSP = 1;
localparam int TB_CH_DAT = 2;
localparam int TB_CH_SNP = 3;
localparam int TB_CH_RSPIN = 4;
localparam int TB_CH_DATIN = 5;
localparam int TB_CHANNELS = 6;

localparam int TB_SNOOP_WAIT_LIMIT = 20000;


// ----------------------------------------------------------------------------
// Knobs
// ----------------------------------------------------------------------------

class tb_home_knobs;
  int       lat_min        = 2;  // read accepted to snoops or fill
  int       lat_max        = 30;
  int       fixed_latency  = 0;  // nonzero: read accepted to first fill beat, exactly
  int       beat_gap_max   = 3;
  int       wback_lat_max  = 12;  // WriteBack data in to WbAck
  int       credit_lat_max = 4;  // flit taken to its credit returned
  int       slow_lat_min   = 0;  // RSP and DAT credits instead, when slow_lat_max is set
  int       slow_lat_max   = 0;
  int       req_lat_min    = 0;  // REQ credits instead, when req_lat_max is set
  int       req_lat_max    = 0;
  int       grant_s_alone  = 10;  // percent of ReadShared granted S with no other holder
  int       grant_m        = 50;  // percent of ReadUnique granted M
  int       flaky_rate     = 30;  // percent of fills of flaky lines that fail
  int       recall_rate    = 0;  // home-initiated snoops per 10,000 cycles
  bit [5:0] starve         = '0;  // channels starved in windows
  int       starve_on      = 400;
  int       starve_off     = 600;
endclass

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------

class tb_flit;
  longint               cycle;
  int                   opcode;
  int                   txn;
  int                   id;
  tb_line_t             addr;
  int                   resp;
  int                   kind;
  int                   beat;
  int                   grant;
  bit                   error;
  bit           [255:0] data;
  int                   credits;
  tb_home_snoop         snoop;
  tb_home_wb            wb;
  tb_home_txn           owner;
endclass

class tb_home_wb;
  int            core;
  int            txn;
  tb_line_t      line;
  bit            req_seen;
  bit            beat_seen      [2];
  tb_line_data_t data;
  bit            complete;
  longint        complete_cycle;
  longint        req_cycle;
  longint        wback_cycle     = -1;  // WbAck sent
endclass

class tb_home_snoop;
  tb_home_txn    owner;
  int            core;
  int            id;
  tb_line_t      line;
  bit            is_unique;
  bit            sent;
  longint        sent_cycle;
  bit            answered;
  int            resp;
  bit            beat_seen  [2];
  tb_line_data_t data;
  bit            waiting_wb;
  bit            complete;
  bit            responded;      // response flit seen on RSP out
  longint        rsp_cycle;
  longint        data_cycle;     // last data beat on DAT out
  int            credit_cycles;  // cycles since sent with RSP and DAT credits held
  longint        parks_at_send;
  bit            may_park;
  longint        probe_parks;    // parks of its id in tb_rrb_probe when sent, for figures
  bit            late;
endclass

typedef enum int {
  TXN_WAIT,
  TXN_SNOOP,
  TXN_FILL,
  TXN_ACK,
  TXN_DONE
} tb_txn_state_e;

class tb_home_txn;
  bit            recall;
  int            core;
  int            txn;
  bit            is_unique;
  tb_line_t      line;
  tb_txn_state_e state;
  longint        arrive_cycle;
  longint        start_cycle;
  tb_home_snoop  snoops          [$];
  bit            error;
  int            grant;
  int            beats_sent;
  longint        last_beat_cycle;
  int            credit_cycles;  // cycles since that beat with RSP and DAT credits held
  bit            late;
  bit            ack_seen;
  bit            aborted;
  int            probe                = TB_NONE;  // a snoop of one unit, outside the directory
endclass

class tb_home_line;
  int               owner           = TB_NONE;
  bit         [7:0] sharers;
  int               wb_from         = TB_NONE;  // snooped owner whose data is in a WriteBack
  tb_home_txn       active;
  tb_home_txn       waiting    [$];
  longint           grant_cycle[8];
endclass

// ----------------------------------------------------------------------------
// One unit's side of the home
// ----------------------------------------------------------------------------

class tb_home_port;
  int               core;
  virtual tb_grf_if vif;
  bit               ready;

  // Credits the unit holds for REQ, RSP and DAT, as the home counts them
  int               unit_credits    [        3];
  longint           returns         [        3] [$];
  // Credits the home holds for SNP, RSP-in and DAT-in; a credit returned in
  // one cycle may be used from the next (interface 5.1)
  int               home_credits    [        3];
  bit               home_returned   [        3];

  tb_flit           req_in          [        $];
  tb_flit           rsp_in          [        $];
  tb_flit           dat_in          [        $];
  tb_flit           snp_out         [        $];
  tb_flit           rspin_out       [        $];
  tb_flit           datin_out       [        $];

  tb_home_snoop     snoops[int];
  tb_home_txn       reads[int];
  tb_home_wb        wbs[int];
  tb_home_snoop     last_answer[tb_line_t];  // last completed snoop of each line
  tb_home_wb        sent_wb    [tb_line_t];  // last WriteBack of each line whose REQ has left
  longint           last_wb_cycle   [tb_line_t];
  int               error_fills     [tb_line_t];

  // RSP-out and DAT-out credits kept back until these cycles, by channel
  longint           hold_until      [        3];
  // Cycles with credits held in which snoops wait and no SNP credit is left
  int               snp_stall;

  // What may make RRB entries, from the APB and core ports: TSO with the
  // RRB written, the RRB seen empty since, the cycle from which issued ops
  // count, and the last issue to each line
  bit               rrb_written;
  bit               rrb_mode;
  bit               rrb_clear;
  longint           rrb_since;
  longint           touched         [tb_line_t];

  // Measurements
  int               compack_waits   [        $];
  tb_line_t         compack_lines   [        $];
  int               reads_in_flight;
  int               reads_max;
  longint           reads_sum;
  int               snoop_wait_worst;
  int               snp_stall_worst;
  int               could_park;
  int               parked;
  int               parked_unforeseen;

  function new(int core, virtual tb_grf_if vif);
    this.core = core;
    this.vif  = vif;
    reset();
  endfunction

  function void reset();
    ready           = 1'b0;
    unit_credits[0] = GRF_REQ_CREDITS;
    unit_credits[1] = GRF_RSP_CREDITS;
    unit_credits[2] = GRF_DAT_CREDITS;
    home_credits[0] = GRF_SNP_CREDITS;
    home_credits[1] = GRF_RSPIN_CREDITS;
    home_credits[2] = GRF_DATIN_CREDITS;
    home_returned   = '{default: 1'b0};
    hold_until      = '{default: 0};
    snp_stall       = 0;
    rrb_written     = 1'b0;
    rrb_mode        = 1'b0;
    rrb_clear       = 1'b0;
    rrb_since       = 0;
    touched.delete();
    foreach (returns[i]) returns[i].delete();
    req_in.delete();
    rsp_in.delete();
    dat_in.delete();
    snp_out.delete();
    rspin_out.delete();
    datin_out.delete();
    snoops.delete();
    reads.delete();
    wbs.delete();
    last_answer.delete();
    sent_wb.delete();
    reads_in_flight = 0;
  endfunction

  function int free_snoop_id();
    for (int id = 0; id < (1 << GRF_SNP_ID_W); id++) if (!snoops.exists(id)) return id;
    return TB_NONE;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Home
// ----------------------------------------------------------------------------

class tb_home;

  int           ncores;
  tb_home_port  ports            [];
  tb_home_knobs knobs;
  tb_rand       rng;
  tb_mem        mem;
  tb_trace      trace;
  tb_home_line  lines            [tb_line_t  ];
  tb_home_txn   active           [$          ];
  bit           poison           [tb_line_t  ];
  bit           flaky            [tb_line_t  ];
  longint       cycle;
  int           errors;
  bit           starving         [TB_CHANNELS];
  longint       starve_switch    [TB_CHANNELS];

  // Counts for the report
  int           reads_done;
  int           writebacks;
  int           snoops_sent;
  int           recalls;
  int           error_fills_sent;
  longint       compack_worst;
  bit           log_on;
  int           resp_count       [8          ];

  // Directed control of single lines: reads of a hidden line stay out of the
  // directory until released, and held reads wait there without starting.
  bit           [7:0] hidden_reads[tb_line_t];
  bit           [7:0] held_reads  [tb_line_t];
  tb_home_txn   hidden           [$          ];
  longint       last_compack     [tb_line_t  ];

  // Bounds in cycles with credits. A snoop bound of 0 leaves the snoop
  // answer and the SNP credit return to the watchdog alone.
  int           compack_bound    = GRF_COMPACK_BOUND;
  int           snoop_bound      = GRF_COMPACK_BOUND;

  function new(int ncores, longint unsigned seed, tb_trace trace);
    this.ncores = ncores;
    this.trace  = trace;
    ports       = new[ncores];
    knobs       = new();
    rng         = new(seed, 64'h4011E);
    mem         = new();
    log_on      = $test$plusargs("log");
  endfunction

  // Channel events, printed with +log
  function void note(int core, string message);
    if (log_on) $display("log home %0d cycle %0d: %s", core, cycle, message);
  endfunction

  function void fail(string message);
    errors++;
    $error("home cycle %0d: %s", cycle, message);
  endfunction

  function void attach(int core, virtual tb_grf_if vif);
    ports[core] = new(core, vif);
  endfunction

  function tb_home_line line_of(tb_line_t line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  function bit poisoned(tb_line_t line);
    return poison.exists(line);
  endfunction

  function int error_fills_to(int core, tb_line_t line);
    if (!ports[core].error_fills.exists(line)) return 0;
    return ports[core].error_fills[line];
  endfunction

  function bit idle();
    if (active.size() != 0 || hidden.size() != 0) return 1'b0;
    foreach (ports[c]) begin
      if (ports[c].wbs.size() != 0 || ports[c].snoops.size() != 0) return 1'b0;
      if (ports[c].req_in.size() != 0 || ports[c].rsp_in.size() != 0 || ports[c].dat_in.size() != 0)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Reset of one unit's view
  // --------------------------------------------------------------------------

  // The unit's lines are dropped from the directory with their dirty data,
  // its reads are abandoned and its snoops count as answered invalid.
  function void reset_port(int core);
    tb_home_port port;
    port = ports[core];
    foreach (lines[line]) begin
      if (lines[line].owner == core) lines[line].owner = TB_NONE;
      if (lines[line].wb_from == core) lines[line].wb_from = TB_NONE;
      lines[line].sharers[core] = 1'b0;
    end
    foreach (active[i]) begin
      tb_home_txn txn;
      txn = active[i];
      foreach (txn.snoops[k]) begin
        if (txn.snoops[k].core == core && !txn.snoops[k].complete) begin
          txn.snoops[k].answered   = 1'b1;
          txn.snoops[k].resp       = GRF_SNPRESP_I;
          txn.snoops[k].waiting_wb = 1'b0;
          txn.snoops[k].complete   = 1'b1;
        end
      end
      // A read whose snoops are out keeps its line until they are answered.
      if (!txn.recall && txn.core == core) begin
        if (txn.state == TXN_SNOOP) txn.aborted = 1'b1;
        else txn.state = TXN_DONE;
      end
    end
    foreach (lines[line]) begin
      for (int k = lines[line].waiting.size() - 1; k >= 0; k--) begin
        if (!lines[line].waiting[k].recall && lines[line].waiting[k].core == core)
          lines[line].waiting.delete(k);
      end
    end
    port.reset();
  endfunction

  // --------------------------------------------------------------------------
  // Transactions
  // --------------------------------------------------------------------------

  function void enqueue(tb_home_txn txn);
    tb_home_line entry;
    if (!txn.recall && hidden_reads.exists(txn.line) && hidden_reads[txn.line][txn.core]) begin
      note(txn.core, $sformatf("read of line %h hidden", txn.line));
      hidden.push_back(txn);
      return;
    end
    entry = line_of(txn.line);
    if (entry.active == null) begin
      entry.active    = txn;
      txn.start_cycle = cycle + start_delay();
      active.push_back(txn);
    end else begin
      entry.waiting.push_back(txn);
    end
  endfunction

  // Hidden reads of the line enter the directory in their arrival order.
  function void release_hidden(tb_line_t line);
    tb_home_txn released[$];
    hidden_reads.delete(line);
    for (int i = 0; i < hidden.size(); i++) begin
      if (hidden[i].line == line) begin
        released.push_back(hidden[i]);
        hidden.delete(i);
        i--;
      end
    end
    foreach (released[i]) enqueue(released[i]);
  endfunction

  function bit read_held(tb_home_txn txn);
    return !txn.recall && held_reads.exists(txn.line) && held_reads[txn.line][txn.core];
  endfunction

  // The unit whose read of the line is in the directory's active slot
  function int active_reader(tb_line_t line);
    if (!lines.exists(line) || lines[line].active == null || lines[line].active.recall)
      return TB_NONE;
    return lines[line].active.core;
  endfunction

  function longint credit_due(int channel);
    if (knobs.req_lat_max > 0 && channel == TB_CH_REQ)
      return cycle + rng.range(knobs.req_lat_min, knobs.req_lat_max);
    if (knobs.slow_lat_max > 0 && channel inside {TB_CH_RSP, TB_CH_DAT})
      return cycle + rng.range(knobs.slow_lat_min, knobs.slow_lat_max);
    return cycle + rng.range(0, knobs.credit_lat_max);
  endfunction

  function int start_delay();
    if (knobs.fixed_latency > 0) return 0;
    return rng.range(knobs.lat_min, knobs.lat_max);
  endfunction

  // A snoop of a line the unit does not hold, sent as soon as its port is
  // ready; the unit must answer it invalid.
  function void probe(int core, tb_line_t line, bit is_unique);
    tb_home_txn txn;
    txn              = new();
    txn.recall       = 1'b1;
    txn.probe        = core;
    txn.core         = TB_NONE;
    txn.is_unique    = is_unique;
    txn.line         = line;
    txn.state        = TXN_WAIT;
    txn.arrive_cycle = cycle;
    enqueue(txn);
    txn.start_cycle = 0;
  endfunction

  function void recall(tb_line_t line, bit is_unique);
    tb_home_txn txn;
    txn              = new();
    txn.recall       = 1'b1;
    txn.core         = TB_NONE;
    txn.is_unique    = is_unique;
    txn.line         = line;
    txn.state        = TXN_WAIT;
    txn.arrive_cycle = cycle;
    recalls++;
    enqueue(txn);
  endfunction

  // Every line some unit may hold dirty is snooped out, so that memory and
  // the write-order log end with the last value of every location.
  function void sweep();
    foreach (lines[line]) begin
      if (lines[line].owner != TB_NONE || lines[line].sharers != 0) recall(line, 1'b1);
    end
  endfunction

  function bit any_held();
    foreach (lines[line]) begin
      if (lines[line].owner != TB_NONE || lines[line].sharers != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void send_snoop(tb_home_txn txn, int core, bit is_unique);
    tb_home_snoop snoop;
    tb_flit       flit;
    tb_home_port  port;
    port = ports[core];
    if (!port.ready) return;
    foreach (port.snoops[id]) begin
      if (port.snoops[id].line == txn.line)
        fail($sformatf("home model sent a second snoop of line %h to unit %0d", txn.line, core));
    end
    foreach (port.reads[id]) begin
      if (port.reads[id].line == txn.line && port.reads[id].state == TXN_ACK) begin
        fail($sformatf("home model snooped line %h of unit %0d before its CompAck", txn.line, core
             ));
      end
    end
    snoop           = new();
    snoop.owner     = txn;
    snoop.core      = core;
    snoop.id        = port.free_snoop_id();
    snoop.line      = txn.line;
    snoop.is_unique = is_unique;
    if (snoop.id == TB_NONE) begin
      fail("home model ran out of snoop ids");
      return;
    end
    port.snoops[snoop.id] = snoop;
    txn.snoops.push_back(snoop);
    flit        = new();
    flit.cycle  = cycle;
    flit.opcode = is_unique ? GRF_SNP_UNIQUE : GRF_SNP_SHARED;
    flit.id     = snoop.id;
    flit.addr   = txn.line;
    flit.snoop  = snoop;
    port.snp_out.push_back(flit);
  endfunction

  // A transaction starts only when every unit it snoops has snoop ids to
  // spare, so a sweep of many lines waits its turn.
  function bit ids_free(tb_home_txn txn);
    tb_home_line entry;
    entry = line_of(txn.line);
    for (int c = 0; c < ncores; c++) begin
      if ((entry.owner == c || entry.sharers[c] || txn.probe == c) && ports[c].snoops.size() > 48)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function void start(tb_home_txn txn);
    tb_home_line entry;
    entry = line_of(txn.line);
    if (!ids_free(txn)) return;
    if (!txn.recall && (poison.exists(
            txn.line
        ) || flaky.exists(
            txn.line
        ) && rng.chance(
            knobs.flaky_rate, 100
        ))) begin
      txn.error = 1'b1;
      fill(txn);
      return;
    end
    if (txn.probe != TB_NONE) begin
      if (!ports[txn.probe].ready) return;
      send_snoop(txn, txn.probe, txn.is_unique);
    end else if (txn.recall) begin
      if (entry.owner != TB_NONE) send_snoop(txn, entry.owner, txn.is_unique);
      if (txn.is_unique) begin
        for (int c = 0; c < ncores; c++)
        if (entry.sharers[c] && c != entry.owner) send_snoop(txn, c, 1'b1);
      end
    end else if (!txn.is_unique) begin
      if (entry.owner != TB_NONE && entry.owner != txn.core) send_snoop(txn, entry.owner, 1'b0);
    end else begin
      if (entry.owner != TB_NONE && entry.owner != txn.core) send_snoop(txn, entry.owner, 1'b1);
      for (int c = 0; c < ncores; c++) begin
        if (entry.sharers[c] && c != txn.core && c != entry.owner) send_snoop(txn, c, 1'b1);
      end
    end
    txn.state = TXN_SNOOP;
  endfunction

  function void fill(tb_home_txn txn);
    tb_home_line   entry;
    tb_line_data_t data;
    int            first;
    longint        when;
    bit            others;
    entry = line_of(txn.line);
    if (txn.error) begin
      data = {
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next()
      };
      txn.grant = txn.is_unique ? GRF_GRANT_E : GRF_GRANT_S;
      if (!ports[txn.core].error_fills.exists(txn.line)) ports[txn.core].error_fills[txn.line] = 0;
      ports[txn.core].error_fills[txn.line]++;
      error_fills_sent++;
    end else begin
      data   = mem.read_line(txn.line);
      others = entry.owner != TB_NONE && entry.owner != txn.core;
      for (int c = 0; c < ncores; c++) if (entry.sharers[c] && c != txn.core) others = 1'b1;
      if (txn.is_unique) begin
        txn.grant = rng.chance(knobs.grant_m, 100) ? GRF_GRANT_M : GRF_GRANT_E;
      end else begin
        txn.grant = (others || rng.chance(knobs.grant_s_alone, 100)) ? GRF_GRANT_S : GRF_GRANT_E;
      end
      if (txn.grant == GRF_GRANT_S) begin
        entry.sharers[txn.core] = 1'b1;
        if (entry.owner == txn.core) entry.owner = TB_NONE;
      end else begin
        if (others)
          fail($sformatf("home model grants line %h unique with other holders", txn.line));
        entry.owner                 = txn.core;
        entry.sharers               = '0;
        entry.grant_cycle[txn.core] = cycle;
      end
    end

    // Two beats in either order
    first = rng.below(2);
    when  = (knobs.fixed_latency > 0) ? txn.arrive_cycle + knobs.fixed_latency : cycle + 1;
    for (int k = 0; k < 2; k++) begin
      tb_flit flit;
      int     beat;
      beat       = (k == 0) ? first : 1 - first;
      flit       = new();
      flit.cycle = when;
      flit.txn   = txn.txn;
      flit.beat  = beat;
      flit.grant = txn.grant;
      flit.error = txn.error;
      flit.data  = data[256*beat+:256];
      flit.owner = txn;
      ports[txn.core].datin_out.push_back(flit);
      when += 1 + rng.range(0, knobs.beat_gap_max);
    end
    txn.state = TXN_FILL;
  endfunction

  function void finish(tb_home_txn txn);
    tb_home_line entry;
    entry     = line_of(txn.line);
    txn.state = TXN_DONE;
    if (entry.active != txn) return;
    entry.active = null;
    if (entry.waiting.size() > 0) begin
      entry.active             = entry.waiting.pop_front();
      entry.active.start_cycle = cycle + start_delay();
      active.push_back(entry.active);
    end
  endfunction

  function void progress();
    for (int i = 0; i < active.size(); i++) begin
      tb_home_txn txn;
      bit         all_done;
      txn = active[i];
      case (txn.state)
        TXN_WAIT: if (cycle >= txn.start_cycle && !read_held(txn)) start(txn);
        TXN_SNOOP: begin
          all_done = 1'b1;
          foreach (txn.snoops[k]) all_done &= txn.snoops[k].complete;
          if (all_done) begin
            if (txn.recall || txn.aborted) finish(txn);
            else fill(txn);
          end
        end
        default:  ;
      endcase
      if (txn.state == TXN_DONE) begin
        if (line_of(txn.line).active == txn) finish(txn);
        active.delete(i);
        i--;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Data arriving from a unit
  // --------------------------------------------------------------------------

  // Data from the unit that holds the line writes memory. Any other unit may
  // only return the data memory already holds.
  function void take_data(tb_line_t line, int core, tb_line_data_t data, string what);
    tb_home_line entry;
    entry = line_of(line);
    if (entry.owner == core || entry.wb_from == core) begin
      mem.write_line(line, data);
      trace.log_data(line, core, data);
    end else if (data != mem.read_line(line)) begin
      fail($sformatf(
           "%s of line %h from unit %0d, which holds no writable copy, differs from memory",
           what,
           line,
           core
           ));
    end
  endfunction

  function void complete_wb(tb_home_port port, tb_home_wb wb);
    tb_home_line entry;
    tb_flit      flit;
    entry = line_of(wb.line);
    if (entry.owner != port.core && entry.wb_from != port.core) begin
      bit snooped;
      snooped = 1'b0;
      foreach (port.snoops[id]) snooped |= port.snoops[id].line == wb.line;
      if (!snooped)
        fail($sformatf(
             "WriteBack of line %h from unit %0d, which holds no writable copy", wb.line, port.core
             ));
    end
    take_data(wb.line, port.core, wb.data, "WriteBack");
    if (entry.owner == port.core) entry.owner = TB_NONE;
    if (entry.wb_from == port.core) entry.wb_from = TB_NONE;
    entry.sharers[port.core]    = 1'b0;
    wb.complete                 = 1'b1;
    wb.complete_cycle           = cycle;
    port.last_wb_cycle[wb.line] = cycle;
    writebacks++;

    // A snoop answered "data in the WriteBack" waits for this
    foreach (active[i]) begin
      foreach (active[i].snoops[k]) begin
        tb_home_snoop snoop;
        snoop = active[i].snoops[k];
        if (snoop.core == port.core && snoop.line == wb.line && snoop.waiting_wb) begin
          snoop.waiting_wb = 1'b0;
          snoop.complete   = 1'b1;
        end
      end
    end

    flit        = new();
    flit.cycle  = cycle + rng.range(1, knobs.wback_lat_max);
    flit.opcode = GRF_RSPIN_WBACK;
    flit.txn    = wb.txn;
    flit.wb     = wb;
    port.rspin_out.push_back(flit);
  endfunction

  function void complete_snoop(tb_home_port port, tb_home_snoop snoop);
    tb_home_line entry;
    entry = line_of(snoop.line);
    resp_count[snoop.resp]++;
    if (snoop.owner != null && snoop.owner.probe != TB_NONE && snoop.resp != GRF_SNPRESP_I) begin
      fail($sformatf(
           "unit %0d answered a snoop of line %h, which it never held, with %0d",
           port.core,
           snoop.line,
           snoop.resp
           ));
    end
    if (snoop.resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D}) begin
      take_data(snoop.line, port.core, snoop.data, "snoop data");
    end
    if (snoop.resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D}) begin
      if (entry.owner == port.core) entry.owner = TB_NONE;
      entry.sharers[port.core] = 1'b1;
    end else begin
      if (entry.owner == port.core) entry.owner = TB_NONE;
      entry.sharers[port.core] = 1'b0;
    end
    port.snoops.delete(snoop.id);
    port.last_answer[snoop.line] = snoop;
    if (snoop.resp == GRF_SNPRESP_I_WB) begin
      bit pending;
      pending = 1'b0;
      foreach (port.wbs[txn])
      pending |= port.wbs[txn].line == snoop.line && !port.wbs[txn].complete;
      if (pending) begin
        entry.wb_from    = port.core;
        snoop.waiting_wb = 1'b1;
        return;
      end
      if (!port.last_wb_cycle.exists(
              snoop.line
          ) || port.last_wb_cycle[snoop.line] < entry.grant_cycle[port.core]) begin
        fail($sformatf(
             "unit %0d answered line %h with data in a WriteBack, and no WriteBack of it is seen",
             port.core,
             snoop.line
             ));
      end
    end
    snoop.complete = 1'b1;
  endfunction

  // GRF_SNPRESP_I_WB is legal only for a WriteBack already sent (interface
  // specification, sections 4 and 5.3): its REQ flit left the port after
  // the line was last granted, no later than the answer, and its WbAck did
  // not go out before the snoop. A WriteBack still waiting for a REQ credit
  // must be cancelled and the snoop answered with data.
  function void check_wb_answer(tb_home_port port, tb_home_snoop snoop);
    tb_home_wb wb;
    longint    granted;
    granted = line_of(snoop.line).grant_cycle[port.core];
    wb      = port.sent_wb.exists(snoop.line) ? port.sent_wb[snoop.line] : null;
    if (wb == null || wb.req_cycle < granted) begin
      fail($sformatf(
           "unit %0d answered I_WB to snoop id %0d of line %h sent at cycle %0d, and no WriteBack REQ of the line has left since its grant at cycle %0d",
           port.core,
           snoop.id,
           snoop.line,
           snoop.sent_cycle,
           granted
           ));
    end else if (wb.wback_cycle >= 0 && wb.wback_cycle < snoop.sent_cycle) begin
      fail($sformatf(
           "unit %0d answered I_WB to snoop id %0d of line %h sent at cycle %0d, after the WbAck of its WriteBack at cycle %0d",
           port.core,
           snoop.id,
           snoop.line,
           snoop.sent_cycle,
           wb.wback_cycle
           ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Flits from a unit
  // --------------------------------------------------------------------------

  function void take_req(tb_home_port port, tb_flit flit);
    if (flit.opcode == GRF_REQ_WRITEBACK) begin
      tb_home_wb wb;
      int        txn;
      txn = flit.txn;
      if (txn[3] != 1'b1) fail($sformatf("WriteBack txn %0d lacks the WriteBack bit", txn));
      if (port.wbs.exists(txn) && port.wbs[txn].req_seen) begin
        fail($sformatf("WriteBack txn %0d reused before its WbAck", txn));
        return;
      end
      if (!port.wbs.exists(txn)) begin
        wb            = new();
        wb.core       = port.core;
        wb.txn        = txn;
        port.wbs[txn] = wb;
      end
      wb                      = port.wbs[txn];
      wb.req_seen             = 1'b1;
      wb.req_cycle            = flit.cycle;
      wb.line                 = flit.addr;
      port.sent_wb[flit.addr] = wb;
      if (wb.beat_seen[0] && wb.beat_seen[1]) complete_wb(port, wb);
    end else if (flit.opcode inside {GRF_REQ_RD_SHARED, GRF_REQ_RD_UNIQUE}) begin
      tb_home_txn txn;
      if (flit.txn[3] != 1'b0) fail($sformatf("read txn %0d has the WriteBack bit", flit.txn));
      // The unit may reuse a txn right after its CompAck, which may still sit
      // in the home's RSP buffer; it is taken first.
      if (port.reads.exists(flit.txn)) begin
        for (int i = 0; i < port.rsp_in.size(); i++) begin
          if (port.rsp_in[i].opcode == GRF_RSP_COMPACK && port.rsp_in[i].id == flit.txn) begin
            take_rsp(port, port.rsp_in[i]);
            port.rsp_in.delete(i);
            port.returns[TB_CH_RSP].push_back(credit_due(TB_CH_RSP));
            break;
          end
        end
      end
      if (port.reads.exists(flit.txn)) begin
        fail($sformatf("read txn %0d reused before its CompAck", flit.txn));
        return;
      end
      foreach (port.wbs[id]) begin
        if (port.wbs[id].req_seen && port.wbs[id].line == flit.addr) begin
          fail($sformatf("read of line %h while its WriteBack waits for WbAck", flit.addr));
        end
      end
      txn                  = new();
      txn.core             = port.core;
      txn.txn              = flit.txn;
      txn.is_unique        = flit.opcode == GRF_REQ_RD_UNIQUE;
      txn.line             = flit.addr;
      txn.state            = TXN_WAIT;
      txn.arrive_cycle     = flit.cycle;
      port.reads[flit.txn] = txn;
      port.reads_in_flight++;
      if (port.reads_in_flight > port.reads_max) port.reads_max = port.reads_in_flight;
      enqueue(txn);
    end else begin
      fail($sformatf("REQ opcode %0d", flit.opcode));
    end
  endfunction

  function void take_rsp(tb_home_port port, tb_flit flit);
    if (flit.opcode == GRF_RSP_COMPACK) begin
      tb_home_txn txn;
      if (flit.id > 15 || !port.reads.exists(flit.id)) begin
        fail($sformatf("CompAck for read txn %0d, which is not outstanding", flit.id));
        return;
      end
      txn = port.reads[flit.id];
      if (txn.state != TXN_ACK) begin
        fail($sformatf("CompAck for read txn %0d before both fill beats", flit.id));
        return;
      end
      if (flit.credits > compack_worst) compack_worst = flit.credits;
      port.compack_waits.push_back(flit.credits);
      port.compack_lines.push_back(txn.line);
      if (flit.credits > compack_bound && !txn.late) begin
        fail($sformatf(
             "CompAck for read txn %0d of line %h after %0d cycles with credits, bound %0d",
             flit.id,
             txn.line,
             flit.credits,
             compack_bound
             ));
      end
      port.reads.delete(flit.id);
      port.reads_in_flight--;
      reads_done++;
      txn.state = TXN_DONE;
    end else begin
      tb_home_snoop snoop;
      if (!port.snoops.exists(flit.id) || !port.snoops[flit.id].sent) begin
        fail($sformatf("snoop response for id %0d, which is not outstanding", flit.id));
        return;
      end
      snoop = port.snoops[flit.id];
      if (snoop.answered) begin
        fail($sformatf("second response to snoop id %0d", flit.id));
        return;
      end
      if (flit.resp > GRF_SNPRESP_I_WB ||
          snoop.is_unique && (flit.resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D})) begin
        fail($sformatf(
             "response %0d to a %s", flit.resp, snoop.is_unique ? "SnpUnique" : "SnpShared"));
      end
      snoop.answered = 1'b1;
      snoop.resp     = flit.resp;
      if (!(flit.resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D}) && (snoop.beat_seen[0] || snoop.beat_seen[1])) begin
        fail($sformatf("snoop id %0d answered without data after data beats", flit.id));
      end
      if (!(flit.resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D}) || snoop.beat_seen[0] && snoop.beat_seen[1]) begin
        complete_snoop(port, snoop);
      end
    end
  endfunction

  function void take_dat(tb_home_port port, tb_flit flit);
    if (flit.kind == GRF_DAT_WB) begin
      tb_home_wb wb;
      if (flit.id > 15 || flit.id < 8) begin
        fail($sformatf("WriteBack beat with id %0d", flit.id));
        return;
      end
      if (!port.wbs.exists(flit.id)) begin
        wb                = new();
        wb.core           = port.core;
        wb.txn            = flit.id;
        port.wbs[flit.id] = wb;
      end
      wb = port.wbs[flit.id];
      if (wb.beat_seen[flit.beat] || wb.complete) begin
        fail($sformatf("WriteBack txn %0d beat %0d sent twice", flit.id, flit.beat));
        return;
      end
      wb.beat_seen[flit.beat] = 1'b1;
      wb.data[256*flit.beat+:256] = flit.data;
      if (wb.req_seen && wb.beat_seen[0] && wb.beat_seen[1]) complete_wb(port, wb);
    end else begin
      tb_home_snoop snoop;
      if (!port.snoops.exists(flit.id)) begin
        fail($sformatf("snoop data beat for id %0d, which is not outstanding", flit.id));
        return;
      end
      snoop = port.snoops[flit.id];
      if (snoop.beat_seen[flit.beat]) begin
        fail($sformatf("snoop id %0d beat %0d sent twice", flit.id, flit.beat));
        return;
      end
      if (snoop.answered && !(snoop.resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D})) begin
        fail($sformatf("data beat for snoop id %0d answered without data", flit.id));
        return;
      end
      snoop.beat_seen[flit.beat] = 1'b1;
      snoop.data[256*flit.beat+:256] = flit.data;
      if (snoop.answered && snoop.beat_seen[0] && snoop.beat_seen[1]) complete_snoop(port, snoop);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  function void sample (tb_home_port port);
    virtual tb_grf_if vif;
    vif = port.vif;
    count_credit_cycles(port);
    watch_core(port);

    // Flits sent by the unit use one of its credits
    if (vif.lsu_req_valid) begin
      tb_flit flit;
      if (port.unit_credits[TB_CH_REQ] == 0)
        fail($sformatf("unit %0d sent a REQ flit without a credit", port.core));
      else port.unit_credits[TB_CH_REQ]--;
      flit        = new();
      flit.cycle  = cycle;
      flit.opcode = vif.lsu_req_opcode;
      flit.txn    = vif.lsu_req_txn;
      flit.addr   = vif.lsu_req_addr;
      note(port.core, $sformatf("REQ opcode %0d txn %0d line %h", flit.opcode, flit.txn, flit.addr));
      // A WriteBack is booked at once, so that a snoop response naming it
      // always finds it.
      if (flit.opcode == GRF_REQ_WRITEBACK) begin
        take_req(port, flit);
        port.returns[TB_CH_REQ].push_back(credit_due(TB_CH_REQ));
      end else begin
        port.req_in.push_back(flit);
      end
    end
    if (vif.lsu_rsp_valid) begin
      tb_flit flit;
      if (port.unit_credits[TB_CH_RSP] == 0)
        fail($sformatf("unit %0d sent an RSP flit without a credit", port.core));
      else port.unit_credits[TB_CH_RSP]--;
      flit        = new();
      flit.cycle  = cycle;
      flit.opcode = vif.lsu_rsp_opcode;
      flit.resp   = vif.lsu_rsp_resp;
      flit.id     = vif.lsu_rsp_id;
      if (flit.opcode == GRF_RSP_COMPACK && port.reads.exists(flit.id)) begin
        flit.credits = port.reads[flit.id].credit_cycles;
        port.reads[flit.id].ack_seen = 1'b1;
        last_compack[port.reads[flit.id].line] = cycle;
      end
      if (flit.opcode == GRF_RSP_SNPRESP && port.snoops.exists(flit.id) &&
          port.snoops[flit.id].sent && !port.snoops[flit.id].responded) begin
        port.snoops[flit.id].responded = 1'b1;
        port.snoops[flit.id].rsp_cycle = cycle;
        if (flit.resp == GRF_SNPRESP_I_WB) check_wb_answer(port, port.snoops[flit.id]);
        if (port.snoops[flit.id].may_park) port.could_park++;
        if (tb_rrb_probe_pkg::id_parks[port.core][flit.id] != port.snoops[flit.id].probe_parks) begin
          port.parked++;
          if (!port.snoops[flit.id].may_park) port.parked_unforeseen++;
        end
      end
      note(port.core, $sformatf("RSP opcode %0d resp %0d id %0d", flit.opcode, flit.resp, flit.id));
      port.rsp_in.push_back(flit);
    end
    if (vif.lsu_dat_valid) begin
      tb_flit flit;
      if (port.unit_credits[TB_CH_DAT] == 0)
        fail($sformatf("unit %0d sent a DAT beat without a credit", port.core));
      else port.unit_credits[TB_CH_DAT]--;
      flit       = new();
      flit.cycle = cycle;
      flit.kind  = vif.lsu_dat_kind;
      flit.id    = vif.lsu_dat_id;
      flit.beat  = vif.lsu_dat_beat;
      flit.data  = vif.lsu_dat_data;
      if (flit.kind == GRF_DAT_SNP && port.snoops.exists(flit.id))
        port.snoops[flit.id].data_cycle = cycle;
      note(port.core, $sformatf("DAT kind %0d id %0d beat %0d", flit.kind, flit.id, flit.beat));
      port.dat_in.push_back(flit);
    end

    // Credits returned by the unit in the previous cycle become usable now
    for (int ch = 0; ch < 3; ch++) begin
      if (port.home_returned[ch]) port.home_credits[ch]++;
    end
    port.home_returned[0] = vif.lsu_snp_credit;
    port.home_returned[1] = vif.lsu_rspin_credit;
    port.home_returned[2] = vif.lsu_datin_credit;
    if (port.home_credits[0] > GRF_SNP_CREDITS)
      fail($sformatf("unit %0d returned a SNP credit it never had", port.core));
    if (port.home_credits[1] > GRF_RSPIN_CREDITS)
      fail($sformatf("unit %0d returned an RSP-in credit it never had", port.core));
    if (port.home_credits[2] > GRF_DATIN_CREDITS)
      fail($sformatf("unit %0d returned a DAT-in credit it never had", port.core));
  endfunction

  // Largest RSP-out reservation for released answers that the interface
  // specification (section 5.3) allows: up to GRF_RRB_GROUP credits for the
  // next group and one for each released answer not yet sent, of which there
  // are at most GRF_RRB_GROUP (memory model, section 3.6). Every snoop that
  // the reservation covers has been sent and not yet answered on RSP out,
  // and only one that could park can have been released.
  virtual function int reserved_rsp(int core);
    int open;
    int released;
    open     = 0;
    released = 0;
    foreach (ports[core].snoops[id]) begin
      if (!ports[core].snoops[id].sent || ports[core].snoops[id].responded) continue;
      open++;
      if (ports[core].snoops[id].may_park && released < GRF_RRB_GROUP) released++;
    end
    return released + (open - released < GRF_RRB_GROUP ? open - released : GRF_RRB_GROUP);
  endfunction

  // Parks of snoop ID that an agent shows on its ports; the unit shows none
  virtual function longint parks_of(int core, int id);
    return 0;
  endfunction

  // Core issues, mode writes and mode reads of the unit. Issues from two
  // cycles before a write of TSO with the RRB count, because the free counts
  // lag. If the LQ or the SQ still holds ops at that write, every earlier
  // issue counts, since those ops may complete or drain under the new mode.
  // Entries of an earlier spell in TSO with the RRB are gone once MODE_STAT
  // has shown another mode active with no change pending; until then the
  // issues of that spell count as well.
  function void watch_core(tb_home_port port);
    virtual tb_grf_if vif;
    longint           since;
    vif = port.vif;
    for (int slot = 0; slot < 2; slot++) begin
      if (vif.core_ld_issue_valid[slot]) port.touched[vif.core_ld_issue_addr[44*slot+6+:38]] = cycle;
    end
    if (vif.core_st_issue_valid) port.touched[vif.core_st_issue_addr[43:6]] = cycle;
    if (!vif.apb_psel || !vif.apb_penable || !vif.apb_pready) return;

    // Mode write
    if (vif.apb_pwrite && vif.apb_paddr == GRF_REG_MODE && vif.apb_pwdata[1:0] != 2'd3) begin
      if (vif.apb_pwdata[1:0] == GRF_MODE_TSO_RRB && !port.rrb_mode) begin
        since = (vif.lsu_lq_free == GRF_LQ_ENTRIES && vif.lsu_sq_free == GRF_SQ_ENTRIES) ? cycle - 2 : 0;
        if (port.rrb_written && !port.rrb_clear && port.rrb_since < since) since = port.rrb_since;
        port.rrb_since   = since;
        port.rrb_written = 1'b1;
        port.rrb_clear   = 1'b0;
      end
      port.rrb_mode = vif.apb_pwdata[1:0] == GRF_MODE_TSO_RRB;
    end

    // MODE_STAT read
    if (!vif.apb_pwrite && vif.apb_paddr == GRF_REG_MODE_STAT && !port.rrb_mode &&
        vif.apb_prdata[1:0] != GRF_MODE_TSO_RRB && !vif.apb_prdata[4])
      port.rrb_clear = 1'b1;
  endfunction

  // A snoop can park only on an RRB entry of its line (memory model,
  // sections 3.1 and 3.3). The unit must have been set to TSO with the RRB
  // and not seen to leave it, must have issued an op to the line in that
  // spell, and must hold the line as the directory records it: owned for
  // SnpShared, which parks only on a store entry, and owned or shared for
  // SnpUnique.
  function bit may_park(tb_home_port port, tb_home_snoop snoop);
    tb_home_line entry;
    if (!port.rrb_written || port.rrb_clear || !port.touched.exists(snoop.line)) return 1'b0;
    if (port.touched[snoop.line] < port.rrb_since) return 1'b0;
    entry = line_of(snoop.line);
    if (entry.owner == port.core) return 1'b1;
    return snoop.is_unique && entry.sharers[port.core];
  endfunction

  // CompAck bound (interface 5.3): a cycle counts once the second fill beat
  // has reached the unit and only while the unit holds a DAT-out credit and
  // more RSP-out credits than the largest reservation allowed. The count is
  // taken before this cycle's flits use them.
  // Snoops that cannot park are held to the same bound from the cycle they
  // were sent, and so is the return of SNP credits while snoops wait for
  // one. A parked snoop leaves the snoop queue (memory model, section 4,
  // rule 7), so neither waits for a release.
  function void count_credit_cycles(tb_home_port port);
    bit held;

    // An op issued after the snoop was sent can still make the entry it
    // parks on, so the rule is applied again every cycle until the answer
    foreach (port.snoops[id]) begin
      if (port.snoops[id].sent && !port.snoops[id].responded && !port.snoops[id].may_park)
        port.snoops[id].may_park = may_park(port, port.snoops[id]);
    end

    held = port.unit_credits[TB_CH_RSP] > reserved_rsp(port.core) &&
           port.unit_credits[TB_CH_DAT] > 0;
    foreach (port.reads[id]) begin
      tb_home_txn txn;
      txn = port.reads[id];
      if (txn.state != TXN_ACK || txn.ack_seen || cycle <= txn.last_beat_cycle || !held) continue;
      txn.credit_cycles++;
      if (txn.credit_cycles > compack_bound && !txn.late) begin
        txn.late = 1'b1;
        fail($sformatf(
             "no CompAck for read txn %0d of line %h after %0d cycles with credits, bound %0d",
             id,
             txn.line,
             txn.credit_cycles,
             compack_bound
             ));
      end
    end

    foreach (port.snoops[id]) begin
      tb_home_snoop snoop;
      snoop = port.snoops[id];
      if (!snoop.sent || snoop.responded || cycle <= snoop.sent_cycle || !held) continue;
      if (snoop.may_park || parks_of(port.core, id) != snoop.parks_at_send) continue;
      snoop.credit_cycles++;
      if (snoop.credit_cycles > port.snoop_wait_worst) port.snoop_wait_worst = snoop.credit_cycles;
      if (snoop_bound > 0 && snoop.credit_cycles > snoop_bound && !snoop.late) begin
        snoop.late = 1'b1;
        fail($sformatf(
             "snoop id %0d of line %h to unit %0d, which cannot park, unanswered after %0d cycles with credits, bound %0d",
             id,
             snoop.line,
             port.core,
             snoop.credit_cycles,
             snoop_bound
             ));
      end
    end

    if (port.vif.lsu_snp_credit || port.home_credits[0] > 0 || port.snp_out.size() == 0) begin
      port.snp_stall = 0;
    end else if (held) begin
      port.snp_stall++;
      if (port.snp_stall > port.snp_stall_worst) port.snp_stall_worst = port.snp_stall;
      if (snoop_bound > 0 && port.snp_stall == snoop_bound + 1) begin
        fail($sformatf(
             "unit %0d returned no SNP credit in %0d cycles with credits while snoops wait",
             port.core,
             port.snp_stall
             ));
      end
    end
  endfunction

  // At most one flit per channel per cycle is taken from the input buffers,
  // and its credit goes back after a delay.
  function void consume(tb_home_port port);
    if (port.req_in.size() > 0 && rng.chance(3, 4)) begin
      take_req(port, port.req_in.pop_front());
      port.returns[TB_CH_REQ].push_back(credit_due(TB_CH_REQ));
    end
    if (port.dat_in.size() > 0) begin
      take_dat(port, port.dat_in.pop_front());
      port.returns[TB_CH_DAT].push_back(credit_due(TB_CH_DAT));
    end
    if (port.rsp_in.size() > 0 && rng.chance(3, 4)) begin
      take_rsp(port, port.rsp_in.pop_front());
      port.returns[TB_CH_RSP].push_back(credit_due(TB_CH_RSP));
    end
  endfunction

  function void drive(tb_home_port port);
    virtual tb_grf_if vif;
    vif                   = port.vif;
    vif.home_req_credit   = 1'b0;
    vif.home_rsp_credit   = 1'b0;
    vif.home_dat_credit   = 1'b0;
    vif.home_snp_valid    = 1'b0;
    vif.home_snp_opcode   = 1'b0;
    vif.home_snp_id       = '0;
    vif.home_snp_addr     = '0;
    vif.home_rspin_valid  = 1'b0;
    vif.home_rspin_opcode = 1'b0;
    vif.home_rspin_txn    = '0;
    vif.home_dat_valid    = 1'b0;
    vif.home_dat_txn      = '0;
    vif.home_dat_beat     = 1'b0;
    vif.home_dat_grant    = '0;
    vif.home_dat_error    = 1'b0;
    vif.home_dat_data     = '0;
    if (!port.ready) return;

    // Credits back to the unit
    if (!starving[TB_CH_REQ] && port.returns[TB_CH_REQ].size() > 0 && port.returns[TB_CH_REQ][0] <= cycle) begin
      void'(port.returns[TB_CH_REQ].pop_front());
      vif.home_req_credit = 1'b1;
      port.unit_credits[TB_CH_REQ]++;
    end
    if (!starving[TB_CH_RSP] && cycle >= port.hold_until[TB_CH_RSP] &&
        port.returns[TB_CH_RSP].size() > 0 && port.returns[TB_CH_RSP][0] <= cycle) begin
      void'(port.returns[TB_CH_RSP].pop_front());
      vif.home_rsp_credit = 1'b1;
      port.unit_credits[TB_CH_RSP]++;
    end
    if (!starving[TB_CH_DAT] && cycle >= port.hold_until[TB_CH_DAT] &&
        port.returns[TB_CH_DAT].size() > 0 && port.returns[TB_CH_DAT][0] <= cycle) begin
      void'(port.returns[TB_CH_DAT].pop_front());
      vif.home_dat_credit = 1'b1;
      port.unit_credits[TB_CH_DAT]++;
    end

    // Snoop
    if (!starving[TB_CH_SNP] && port.snp_out.size() > 0 && port.snp_out[0].cycle <= cycle &&
        port.home_credits[0] > 0) begin
      tb_flit flit;
      flit = port.snp_out.pop_front();
      port.home_credits[0]--;
      vif.home_snp_valid    = 1'b1;
      vif.home_snp_opcode   = flit.opcode[0];
      vif.home_snp_id       = 6'(flit.id);
      vif.home_snp_addr     = flit.addr;
      flit.snoop.sent       = 1'b1;
      flit.snoop.sent_cycle = cycle;
      flit.snoop.parks_at_send = parks_of(port.core, flit.id);
      flit.snoop.may_park      = may_park(port, flit.snoop);
      flit.snoop.probe_parks   = tb_rrb_probe_pkg::id_parks[port.core][flit.id];
      note(port.core, $sformatf("SNP opcode %0d id %0d line %h", flit.opcode, flit.id, flit.addr));
      snoops_sent++;
    end

    // WbAck
    if (!starving[TB_CH_RSPIN] && port.rspin_out.size() > 0 && port.rspin_out[0].cycle <= cycle &&
        port.home_credits[1] > 0) begin
      tb_flit flit;
      flit = port.rspin_out.pop_front();
      port.home_credits[1]--;
      vif.home_rspin_valid  = 1'b1;
      vif.home_rspin_opcode = GRF_RSPIN_WBACK;
      vif.home_rspin_txn    = 4'(flit.txn);
      note(port.core, $sformatf("WbAck txn %0d", flit.txn));
      flit.wb.wback_cycle = cycle;
      port.wbs.delete(flit.txn);
    end

    // Fill beat
    if (!starving[TB_CH_DATIN] && port.datin_out.size() > 0 && port.datin_out[0].cycle <= cycle &&
        port.home_credits[2] > 0) begin
      tb_flit flit;
      flit = port.datin_out.pop_front();
      port.home_credits[2]--;
      vif.home_dat_valid = 1'b1;
      vif.home_dat_txn   = 4'(flit.txn);
      vif.home_dat_beat  = flit.beat[0];
      vif.home_dat_grant = 2'(flit.grant);
      vif.home_dat_error = flit.error;
      vif.home_dat_data  = flit.data;
      note(port.core, $sformatf("fill txn %0d beat %0d grant %0d error %0d line %h", flit.txn,
                                flit.beat, flit.grant, flit.error, flit.owner.line));
      flit.owner.beats_sent++;
      if (flit.owner.beats_sent == 2) begin
        flit.owner.last_beat_cycle = cycle;
        flit.owner.state           = TXN_ACK;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  function void update_starvation();
    for (int ch = 0; ch < TB_CHANNELS; ch++) begin
      if (!knobs.starve[ch]) begin
        starving[ch] = 1'b0;
        continue;
      end
      if (cycle >= starve_switch[ch]) begin
        starving[ch] = !starving[ch];
        starve_switch[ch] = cycle +
            (starving[ch] ? rng.range(knobs.starve_on / 2, knobs.starve_on * 3 / 2) :
             rng.range(knobs.starve_off / 2, knobs.starve_off * 3 / 2));
      end
    end
  endfunction

  function void random_recall();
    tb_line_t candidates[$];
    if (knobs.recall_rate == 0 || !rng.chance(knobs.recall_rate, 10000)) return;
    foreach (lines[line]) begin
      if ((lines[line].owner != TB_NONE || lines[line].sharers != 0) && lines[line].active == null) begin
        candidates.push_back(line);
      end
    end
    if (candidates.size() == 0) return;
    recall(candidates[rng.below(candidates.size())], rng.chance(1, 2));
  endfunction

  function void step();
    cycle++;
    update_starvation();
    foreach (ports[c]) begin
      tb_home_port port;
      port = ports[c];
      foreach (starving[ch]) port.vif.home_starving[ch] = starving[ch];
      if (!port.vif.rst_n) begin
        if (port.ready) reset_port(c);
        drive(port);
        continue;
      end
      if (!port.ready && port.vif.lsu_core_ready) port.ready = 1'b1;
      if (!port.ready) begin
        drive(port);
        continue;
      end
      sample (port);
      consume(port);
      port.reads_sum += port.reads_in_flight;
    end
    random_recall();
    progress();
    foreach (ports[c]) begin
      drive(ports[c]);
    end
    foreach (ports[c]) begin
      foreach (ports[c].snoops[id]) begin
        if (ports[c].snoops[id].sent && !ports[c].snoops[id].answered &&
            cycle - ports[c].snoops[id].sent_cycle > TB_SNOOP_WAIT_LIMIT) begin
          fail($sformatf(
               "snoop id %0d of line %h to unit %0d unanswered for %0d cycles",
               id,
               ports[c].snoops[id].line,
               c,
               TB_SNOOP_WAIT_LIMIT
               ));
          ports[c].snoops[id].sent_cycle = cycle;
        end
      end
    end
  endfunction

endclass
