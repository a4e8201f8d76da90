// ============================================================================
// tb_l2_home.svh : home node toward the L2, with other cores and memory
// ============================================================================

// Credits the L2 holds toward the home
localparam int TB_L2_CH_REQ = 0;
localparam int TB_L2_CH_RSP = 1;
localparam int TB_L2_CH_DAT = 2;

// Credits the home holds toward the L2
localparam int TB_L2_CH_SNP = 0;
localparam int TB_L2_CH_RSPIN = 1;
localparam int TB_L2_CH_DATIN = 2;

// Directory state of the L2's copy
localparam int TB_L2_DIR_I = 0;
localparam int TB_L2_DIR_S = 1;
localparam int TB_L2_DIR_O = 2;  // E or M

localparam int TB_L2_SNOOP_LIMIT = 20000;

// ----------------------------------------------------------------------------
// Knobs
// ----------------------------------------------------------------------------

class tb_l2_home_knobs;
  int       lat_min        = 2;    // read taken to fill
  int       lat_max        = 24;
  int       fixed_latency  = 0;    // nonzero: read taken to first beat, exactly
  int       beat_gap_max   = 2;
  int       wback_lat_max  = 10;   // WriteBack complete to WbAck
  int       credit_lat_max = 3;    // flit taken to its credit returned
  int       req_lat_min    = 0;    // REQ credits instead, when req_lat_max is set
  int       req_lat_max    = 0;
  int       rsp_lat_min    = 0;    // RSP-out credits instead, when rsp_lat_max is set
  int       rsp_lat_max    = 0;
  int       grant_s_alone  = 20;   // percent of ReadShared granted S with no other holder
  int       grant_m        = 50;   // percent of ReadUnique granted M
  int       flaky_rate     = 0;    // percent of fills that fail
  int       core_rate     = 0;    // requests of other cores per 1000 cycles
  int       core_write    = 60;   // percent of them that write
  int       probe_rate     = 20;   // percent of snoops sent for a line the L2 does not hold
  int       entry_bias     = 0;    // percent of those requests aimed at a line with an RRB entry
  bit [2:0] starve         = '0;   // REQ, RSP and DAT credit returns held in windows
  int       starve_on      = 150;
  int       starve_off     = 300;
  bit       check_kept_copy = 1'b1;  // answers to snoops checked against the copy the L2 keeps
endclass

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------

typedef class tb_l2_home_txn;

class tb_l2_home_snoop;
  int            id;
  tb_l2_line_t   line;
  bit            is_unique;
  longint        due;
  bit            sent;
  longint        sent_cycle;
  bit            marked;          // seen marked at the LSU port
  longint        marked_cycle;
  bit            responded;       // RSP-out flit seen
  longint        rsp_cycle;
  int            resp;
  bit            beat_seen  [2];
  tb_l2_data_t   data;
  bit            waiting_wb;
  bit            complete;
  tb_l2_home_txn owner;
endclass

class tb_l2_home_read;
  int          txn;
  tb_l2_line_t line;
  bit          is_unique;
  longint      arrive_cycle;
  bit          error;
  int          grant;
  int          beats_sent;
  longint      first_beat_cycle;
  longint      last_beat_cycle;
  int          credit_cycles;
  bit          late;
  tb_l2_home_txn owner;
endclass

typedef enum int {
  HTXN_WAIT,
  HTXN_SNOOP,
  HTXN_FILL,
  HTXN_ACK,
  HTXN_DONE
} tb_l2_htxn_e;

// One transaction of the directory on one line: a read of the L2 or a
// request of another core, which may snoop the L2.
class tb_l2_home_txn;
  tb_l2_line_t     line;
  tb_l2_htxn_e     state;
  longint          start_at;
  tb_l2_home_read  read;
  bit              write;           // another core's request: write or read
  int              force_snoop;     // TB_L2_NONE, or the opcode of a snoop sent whatever the directory says
  longint          snoop_at;
  tb_l2_home_snoop snoop;
endclass

class tb_l2_home_wb;
  int          txn;
  tb_l2_line_t line;
  bit          req_seen;
  bit          beat_seen[2];
  tb_l2_data_t data;
  bit          complete;
  longint      complete_cycle;
  longint      req_cycle;
  longint      wback_cycle = -1;  // WbAck sent
endclass

class tb_l2_home_line;
  int            l2            = TB_L2_DIR_I;
  bit            dirty_granted;              // granted M, or the L2 still owes data
  bit            others_shared;
  bit            wb_from;                    // data of a snooped L2 comes in its WriteBack
  longint        grant_cycle   = -1;
  longint        last_wb_cycle = -1;
  tb_l2_home_txn active;
  tb_l2_home_txn waiting       [$];
endclass

class tb_l2_flit;
  longint          due;
  int              opcode;
  int              txn;
  int              id;
  tb_l2_line_t     line;
  int              beat;
  int              grant;
  bit              error;
  bit      [255:0] data;
  tb_l2_home_snoop snoop;
  tb_l2_home_read  read;
  tb_l2_home_wb    wb;
endclass

// A released answer expected at l2_rsp_* in a given cycle
class tb_l2_forward;
  longint      due;
  tb_l2_line_t line;
  int          lsu_resp;
endclass

typedef class tb_l2_lsu;

// ----------------------------------------------------------------------------
// Home
// ----------------------------------------------------------------------------

class tb_l2_home;

  virtual tb_grf_l2_if vif;
  tb_l2_board          board;
  tb_l2_lsu            lsu;
  tb_l2_home_knobs     knobs;
  tb_rand              rng;
  bit                  ready;
  bit                  garbage;                // random inputs while not ready

  tb_l2_data_t         memory        [tb_l2_line_t];
  tb_l2_home_line      lines         [tb_l2_line_t];
  tb_l2_home_txn       active        [$];
  tb_l2_line_t         pool          [$];      // lines other cores pick from
  bit                  poison        [tb_l2_line_t];

  // Credits the L2 holds, as the home counts them, and their returns
  int                  l2_credits    [3];
  longint              returns       [3][$];
  longint              hold_until    [3];
  bit                  starving      [3];
  longint              starve_switch [3];
  // Credits the home holds; a credit returned in one cycle is usable from the next
  int                  home_credits  [3];
  bit                  home_returned [3];

  tb_l2_flit           snp_out       [$];
  tb_l2_flit           rspin_out     [$];
  tb_l2_flit           datin_out     [$];

  tb_l2_home_snoop     snoops        [int];
  tb_l2_home_read      reads         [int];
  tb_l2_home_wb        wbs           [int];
  tb_l2_home_wb        sent_wb       [tb_l2_line_t];  // last WriteBack of each line whose REQ has left
  tb_l2_forward        forwards      [$];

  // Answer reservation as seen at the ports: marked snoops and when the LSU answered them
  int                  rsp_after_prev;          // RSP credits the L2 held after the previous cycle
  int                  parked_old_prev;

  // Counts for the report
  int                  reads_taken;
  int                  writebacks;
  int                  snoops_sent;
  int                  error_fills;
  int                  forwards_checked;
  int                  compack_worst;
  int                  reads_of          [tb_l2_line_t];

  function new(virtual tb_grf_l2_if vif, tb_l2_board board, longint unsigned seed);
    this.vif   = vif;
    this.board = board;
    knobs      = new();
    rng        = new(seed, 64'h401E);
    reset_view();
  endfunction

  function void fail(string message);
    board.fail("home", message);
  endfunction

  function void note(string message);
    board.note("home", message);
  endfunction

  // --------------------------------------------------------------------------
  // Reset of the home's view of the L2
  // --------------------------------------------------------------------------

  // Everything the L2 held is gone with its dirty data, so the latest value
  // of every line is memory again. Reads of the L2 are dropped and snoops
  // count as answered invalid.
  function void reset_view();
    tb_l2_home_txn kept[$];
    ready = 1'b0;
    l2_credits[TB_L2_CH_REQ]     = GRF_L2_REQ_CREDITS;
    l2_credits[TB_L2_CH_RSP]     = GRF_L2_RSP_CREDITS;
    l2_credits[TB_L2_CH_DAT]     = GRF_L2_DAT_CREDITS;
    home_credits[TB_L2_CH_SNP]   = GRF_L2_SNP_CREDITS;
    home_credits[TB_L2_CH_RSPIN] = GRF_L2_RSPIN_CREDITS;
    home_credits[TB_L2_CH_DATIN] = GRF_L2_DATIN_CREDITS;
    home_returned = '{default: 1'b0};
    hold_until    = '{default: 0};
    foreach (returns[ch]) returns[ch].delete();
    snp_out.delete();
    rspin_out.delete();
    datin_out.delete();
    forwards.delete();
    snoops.delete();
    reads.delete();
    wbs.delete();
    sent_wb.delete();
    rsp_after_prev  = GRF_L2_RSP_CREDITS;
    parked_old_prev = 0;
    foreach (lines[line]) begin
      lines[line].l2            = TB_L2_DIR_I;
      lines[line].dirty_granted = 1'b0;
      lines[line].wb_from       = 1'b0;
      lines[line].active        = null;
      lines[line].waiting.delete();
    end
    active.delete();
    board.latest_data.delete();
    foreach (memory[line]) board.latest_data[line] = memory[line];
  endfunction

  // --------------------------------------------------------------------------
  // Directory
  // --------------------------------------------------------------------------

  function tb_l2_home_line line_of(tb_l2_line_t line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  // Other cores hold the line in S, so a ReadShared of the L2 is granted S
  function void share_with_others(tb_l2_line_t line);
    tb_l2_home_line entry;
    entry               = line_of(line);
    entry.others_shared = 1'b1;
  endfunction

  function tb_l2_data_t read_memory(tb_l2_line_t line);
    if (memory.exists(line)) return memory[line];
    return tb_l2_board::first_data(line);
  endfunction

  function bit l2_owns(tb_l2_line_t line);
    return lines.exists(line) && lines[line].l2 == TB_L2_DIR_O;
  endfunction

  function bit line_idle(tb_l2_line_t line);
    return !lines.exists(line) || lines[line].active == null && lines[line].waiting.size() == 0;
  endfunction

  function bit idle();
    foreach (returns[ch]) if (returns[ch].size() != 0) return 1'b0;
    if (active.size() != 0 || wbs.size() != 0 || snoops.size() != 0) return 1'b0;
    if (snp_out.size() != 0 || rspin_out.size() != 0 || datin_out.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function void enqueue(tb_l2_home_txn txn, longint delay);
    tb_l2_home_line entry;
    entry = line_of(txn.line);
    txn.state = HTXN_WAIT;
    if (entry.active == null) begin
      entry.active = txn;
      txn.start_at = board.cycle + delay;
      active.push_back(txn);
    end else begin
      entry.waiting.push_back(txn);
    end
  endfunction

  function longint start_delay();
    if (knobs.fixed_latency > 0) return 0;
    return rng.range(knobs.lat_min, knobs.lat_max);
  endfunction

  function int free_snoop_id();
    int first;
    first = rng.below(1 << GRF_SNP_ID_W);
    for (int k = 0; k < (1 << GRF_SNP_ID_W); k++) begin
      int id;
      id = (first + k) % (1 << GRF_SNP_ID_W);
      if (!snoops.exists(id)) return id;
    end
    return TB_L2_NONE;
  endfunction

  // Another core reads or writes the line. The L2 is snooped when the
  // directory says it holds the line, or always with force_snoop.
  function tb_l2_home_txn core_request(tb_l2_line_t line, bit write, int force_snoop = TB_L2_NONE,
                                        longint snoop_at = 0);
    tb_l2_home_txn txn;
    txn             = new();
    txn.line        = line;
    txn.write       = write;
    txn.force_snoop = force_snoop;
    txn.snoop_at    = snoop_at;
    enqueue(txn, 0);
    return txn;
  endfunction

  function void send_snoop(tb_l2_home_txn txn, bit is_unique);
    tb_l2_home_snoop snoop;
    tb_l2_flit       flit;
    snoop           = new();
    snoop.id        = free_snoop_id();
    snoop.line      = txn.line;
    snoop.is_unique = is_unique;
    snoop.owner     = txn;
    snoop.due       = txn.snoop_at > board.cycle ? txn.snoop_at : board.cycle;
    if (snoop.id == TB_L2_NONE) begin
      fail("home model ran out of snoop ids");
      return;
    end
    snoops[snoop.id] = snoop;
    txn.snoop        = snoop;
    flit             = new();
    flit.due         = snoop.due;
    flit.opcode      = is_unique ? GRF_SNP_UNIQUE : GRF_SNP_SHARED;
    flit.id          = snoop.id;
    flit.line        = txn.line;
    flit.snoop       = snoop;
    snp_out.push_back(flit);
  endfunction

  function void start(tb_l2_home_txn txn);
    tb_l2_home_line entry;
    entry = line_of(txn.line);
    if (txn.read != null) begin
      if (txn.read.is_unique) entry.others_shared = 1'b0;
      fill(txn);
      return;
    end
    if (txn.force_snoop != TB_L2_NONE) begin
      send_snoop(txn, txn.force_snoop == GRF_SNP_UNIQUE);
    end else if (entry.l2 == TB_L2_DIR_O || entry.wb_from) begin
      send_snoop(txn, txn.write);
    end else if (entry.l2 == TB_L2_DIR_S && txn.write) begin
      send_snoop(txn, 1'b1);
    end else if (rng.chance(knobs.probe_rate, 100)) begin
      send_snoop(txn, txn.write || rng.chance(1, 2));
    end
    txn.state = HTXN_SNOOP;
  endfunction

  function void fill(tb_l2_home_txn txn);
    tb_l2_home_line entry;
    tb_l2_home_read read;
    tb_l2_data_t    data;
    int             first;
    longint         when;
    entry = line_of(txn.line);
    read  = txn.read;
    read.error = poison.exists(txn.line) || rng.chance(knobs.flaky_rate, 100);
    if (read.error) begin
      data       = {8{rng.next()}};
      read.grant = read.is_unique ? GRF_GRANT_E : GRF_GRANT_S;
      error_fills++;
    end else begin
      data = read_memory(txn.line);
      if (read.is_unique) begin
        read.grant = rng.chance(knobs.grant_m, 100) ? GRF_GRANT_M : GRF_GRANT_E;
      end else begin
        read.grant = (entry.others_shared || rng.chance(knobs.grant_s_alone, 100)) ? GRF_GRANT_S :
            GRF_GRANT_E;
      end
    end

    // Two beats in either order
    first = rng.below(2);
    when  = knobs.fixed_latency > 0 ? read.arrive_cycle + knobs.fixed_latency : board.cycle + 1;
    for (int k = 0; k < 2; k++) begin
      tb_l2_flit flit;
      flit       = new();
      flit.due   = when;
      flit.txn   = read.txn;
      flit.beat  = k == 0 ? first : 1 - first;
      flit.grant = read.grant;
      flit.error = read.error;
      flit.data  = data[256*flit.beat+:256];
      flit.read  = read;
      flit.line  = txn.line;
      datin_out.push_back(flit);
      when += 1 + rng.range(0, knobs.beat_gap_max);
    end
    txn.state = HTXN_FILL;
  endfunction

  function void finish(tb_l2_home_txn txn);
    tb_l2_home_line entry;
    entry     = line_of(txn.line);
    txn.state = HTXN_DONE;
    if (entry.active != txn) return;
    entry.active = null;
    if (entry.waiting.size() > 0) begin
      entry.active          = entry.waiting.pop_front();
      entry.active.start_at = board.cycle + (entry.active.read != null ? start_delay() : 0);
      active.push_back(entry.active);
    end
  endfunction

  // The write of another core lands in memory at once.
  function void request_done(tb_l2_home_txn txn);
    tb_l2_home_line entry;
    entry = line_of(txn.line);
    if (txn.write) begin
      tb_l2_data_t data;
      data                = {rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(),
                             rng.next(), rng.next()};
      memory[txn.line]    = data;
      board.write(txn.line, data);
      entry.others_shared = 1'b0;
      note($sformatf("another core wrote line %h", txn.line));
    end else begin
      entry.others_shared = 1'b1;
    end
  endfunction

  function void progress();
    int i;
    i = 0;
    while (i < active.size()) begin
      tb_l2_home_txn txn;
      txn = active[i];
      case (txn.state)
        HTXN_WAIT: if (board.cycle >= txn.start_at) start(txn);
        HTXN_SNOOP: begin
          if (txn.snoop == null || txn.snoop.complete) begin
            request_done(txn);
            txn.state = HTXN_DONE;
          end
        end
        default: ;
      endcase
      if (txn.state == HTXN_DONE) begin
        if (line_of(txn.line).active == txn) finish(txn);
        active.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Data from the L2
  // --------------------------------------------------------------------------

  function void take_data(tb_l2_line_t line, tb_l2_data_t data, string what);
    if (data != board.latest(line)) begin
      fail($sformatf("%s of line %h is not the latest data of the line", what, line));
    end
    memory[line] = data;
  endfunction

  function void complete_wb(tb_l2_home_wb wb);
    tb_l2_home_line entry;
    tb_l2_flit      flit;
    entry = line_of(wb.line);
    if (entry.l2 != TB_L2_DIR_O && !entry.wb_from) begin
      fail($sformatf("WriteBack of line %h, which the L2 does not own", wb.line));
    end
    take_data(wb.line, wb.data, "WriteBack");
    entry.l2            = TB_L2_DIR_I;
    entry.dirty_granted = 1'b0;
    entry.last_wb_cycle = board.cycle;
    wb.complete         = 1'b1;
    wb.complete_cycle   = board.cycle;
    writebacks++;
    if (entry.wb_from) begin
      int done[$];
      entry.wb_from = 1'b0;
      foreach (snoops[id]) if (snoops[id].line == wb.line && snoops[id].waiting_wb) done.push_back(id);
      foreach (done[i]) begin
        snoops[done[i]].waiting_wb = 1'b0;
        snoops[done[i]].complete   = 1'b1;
        snoops.delete(done[i]);
      end
    end
    flit        = new();
    flit.due    = board.cycle + rng.range(1, knobs.wback_lat_max);
    flit.opcode = GRF_RSPIN_WBACK;
    flit.txn    = wb.txn;
    flit.wb     = wb;
    rspin_out.push_back(flit);
  endfunction

  function void complete_snoop(tb_l2_home_snoop snoop);
    tb_l2_home_line entry;
    entry = line_of(snoop.line);
    if (snoop.resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D}) begin
      take_data(snoop.line, snoop.data, "snoop answer data");
    end else if (snoop.resp != GRF_SNPRESP_I_WB && read_memory(snoop.line) != board.latest(snoop.line)) begin
      fail($sformatf("snoop of line %h answered %0d without data, and memory lacks its latest data",
                     snoop.line, snoop.resp));
    end
    if (snoop.resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D}) begin
      if (entry.l2 == TB_L2_DIR_O) entry.l2 = TB_L2_DIR_S;
    end else begin
      entry.l2 = TB_L2_DIR_I;
      lsu.l2_dropped(snoop.line);
    end
    entry.dirty_granted = 1'b0;
    if (snoop.resp == GRF_SNPRESP_I_WB) begin
      bit pending;
      pending = 1'b0;
      foreach (wbs[txn]) pending |= wbs[txn].line == snoop.line && wbs[txn].req_seen && !wbs[txn].complete;
      if (pending) begin
        entry.wb_from    = 1'b1;
        snoop.waiting_wb = 1'b1;
        return;
      end
      if (entry.last_wb_cycle < entry.grant_cycle || entry.last_wb_cycle < 0) begin
        fail($sformatf("line %h answered with data in a WriteBack, and no WriteBack of it is seen",
                       snoop.line));
      end
    end
    snoop.complete = 1'b1;
    snoops.delete(snoop.id);
  endfunction

  // --------------------------------------------------------------------------
  // Flits from the L2
  // --------------------------------------------------------------------------

  function void take_req(int opcode, int txn, tb_l2_line_t line);
    if (opcode == GRF_REQ_WRITEBACK) begin
      tb_l2_home_wb wb;
      if (txn < 8) fail($sformatf("WriteBack txn %0d lacks the WriteBack bit", txn));
      if (wbs.exists(txn) && wbs[txn].req_seen) begin
        fail($sformatf("WriteBack txn %0d reused before its WbAck", txn));
        return;
      end
      if (!wbs.exists(txn)) begin
        wb       = new();
        wb.txn   = txn;
        wbs[txn] = wb;
      end
      wb            = wbs[txn];
      wb.req_seen   = 1'b1;
      wb.req_cycle  = board.cycle;
      wb.line       = line;
      sent_wb[line] = wb;
      lsu.l2_dropped(line);
      board.count(GRF_L2_EV_WB_OUT);
      if (wb.beat_seen[0] && wb.beat_seen[1]) complete_wb(wb);
    end else if (opcode inside {GRF_REQ_RD_SHARED, GRF_REQ_RD_UNIQUE}) begin
      tb_l2_home_read read;
      tb_l2_home_txn  dir;
      if (txn >= GRF_L2_MSHR_ENTRIES) begin
        fail($sformatf("read txn %0d is not {0, miss index}", txn));
        return;
      end
      if (reads.exists(txn)) begin
        fail($sformatf("read txn %0d reused before its CompAck", txn));
        return;
      end
      foreach (wbs[id]) begin
        if (wbs[id].req_seen && wbs[id].line == line) begin
          fail($sformatf("read of line %h while its WriteBack waits for WbAck", line));
        end
      end
      read              = new();
      read.txn          = txn;
      read.line         = line;
      read.is_unique    = opcode == GRF_REQ_RD_UNIQUE;
      read.arrive_cycle = board.cycle;
      reads[txn]        = read;
      dir               = new();
      dir.line          = line;
      dir.read          = read;
      dir.force_snoop   = TB_L2_NONE;
      read.owner        = dir;
      lsu.home_read_seen(read);
      reads_taken++;
      if (!reads_of.exists(line)) reads_of[line] = 0;
      reads_of[line]++;
      board.count(GRF_L2_EV_MISSES);
      enqueue(dir, start_delay());
    end else begin
      fail($sformatf("REQ opcode %0d", opcode));
    end
  endfunction

  function void take_compack(int txn);
    tb_l2_home_read read;
    if (!reads.exists(txn)) begin
      fail($sformatf("CompAck for read txn %0d, which is not outstanding", txn));
      return;
    end
    read = reads[txn];
    if (read.beats_sent < 2) begin
      fail($sformatf("CompAck for read txn %0d before both fill beats", txn));
      return;
    end
    if (read.credit_cycles > compack_worst) compack_worst = read.credit_cycles;
    reads.delete(txn);
    finish(read.owner);
  endfunction

  // GRF_SNPRESP_I_WB is legal only for a WriteBack already sent (L2
  // specification, section 4.4): its REQ flit left the port after the line
  // was last granted, no later than the answer, and its WbAck did not go out
  // before the snoop. A WriteBack still waiting for a REQ credit must be
  // cancelled and the snoop answered with data.
  function void check_wb_answer(tb_l2_home_snoop snoop);
    tb_l2_home_wb wb;
    longint       granted;
    granted = line_of(snoop.line).grant_cycle;
    wb      = sent_wb.exists(snoop.line) ? sent_wb[snoop.line] : null;
    if (wb == null || wb.req_cycle < granted) begin
      fail($sformatf("I_WB to snoop id %0d of line %h sent at cycle %0d, and no WriteBack REQ of the line has left since its grant at cycle %0d",
                     snoop.id, snoop.line, snoop.sent_cycle, granted));
    end else if (wb.wback_cycle >= 0 && wb.wback_cycle < snoop.sent_cycle) begin
      fail($sformatf("I_WB to snoop id %0d of line %h sent at cycle %0d, after the WbAck of its WriteBack at cycle %0d",
                     snoop.id, snoop.line, snoop.sent_cycle, wb.wback_cycle));
    end
  endfunction

  // A SnpShared that the LSU answered I or S leaves the L2 in S, and the
  // answer to the home must say so. An answer I would let another agent
  // write while the L2 still serves its copy.
  function void check_kept_copy(tb_l2_home_snoop snoop);
    int lsu_resp;
    if (snoop.is_unique) return;
    lsu_resp = lsu.answer_since(snoop.line, snoop.sent_cycle);
    if (lsu_resp != TB_L2_NONE) board.hit($sformatf("kept_shared_%0d_as_%0d", lsu_resp, snoop.resp));
    if (lsu_resp inside {GRF_SNPRESP_I, GRF_SNPRESP_S} && !(snoop.resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D})) begin
      fail($sformatf("SnpShared id %0d of line %h answered %0d after the LSU answered %0d, and the L2 keeps the line",
                     snoop.id, snoop.line, snoop.resp, lsu_resp));
    end
  endfunction

  function void take_snoop_rsp(int id, int resp);
    tb_l2_home_snoop snoop;
    if (!snoops.exists(id) || !snoops[id].sent) begin
      fail($sformatf("snoop response for id %0d, which is not outstanding", id));
      return;
    end
    snoop = snoops[id];
    if (snoop.responded) begin
      fail($sformatf("second response to snoop id %0d", id));
      return;
    end
    if (resp > GRF_SNPRESP_I_WB || snoop.is_unique && resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D}) begin
      fail($sformatf("response %0d to a %s", resp, snoop.is_unique ? "SnpUnique" : "SnpShared"));
    end
    snoop.responded = 1'b1;
    snoop.rsp_cycle = board.cycle;
    snoop.resp      = resp;
    if (resp == GRF_SNPRESP_I_WB) check_wb_answer(snoop);
    if (knobs.check_kept_copy) check_kept_copy(snoop);
    board.hit($sformatf("l2_answer_%0d", resp));
    lsu.check_after_snoop(snoop.line, snoop.is_unique);
    if (!(resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D}) && (snoop.beat_seen[0] || snoop.beat_seen[1])) begin
      fail($sformatf("snoop id %0d answered without data after data beats", id));
    end
    if (!(resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D}) || snoop.beat_seen[0] && snoop.beat_seen[1]) begin
      complete_snoop(snoop);
    end
  endfunction

  function void take_dat(int kind, int id, int beat, bit [255:0] data);
    if (kind == GRF_DAT_WB) begin
      tb_l2_home_wb wb;
      if (id > 15 || id < 8) begin
        fail($sformatf("WriteBack beat with id %0d", id));
        return;
      end
      if (!wbs.exists(id)) begin
        wb      = new();
        wb.txn  = id;
        wbs[id] = wb;
      end
      wb = wbs[id];
      if (wb.beat_seen[beat] || wb.complete) begin
        fail($sformatf("WriteBack txn %0d beat %0d sent twice", id, beat));
        return;
      end
      wb.beat_seen[beat]       = 1'b1;
      wb.data[256*beat+:256] = data;
      if (wb.req_seen && wb.beat_seen[0] && wb.beat_seen[1]) complete_wb(wb);
    end else begin
      tb_l2_home_snoop snoop;
      if (!snoops.exists(id) || !snoops[id].sent) begin
        fail($sformatf("snoop data beat for id %0d, which is not outstanding", id));
        return;
      end
      snoop = snoops[id];
      if (snoop.beat_seen[beat]) begin
        fail($sformatf("snoop id %0d beat %0d sent twice", id, beat));
        return;
      end
      if (snoop.responded && !(snoop.resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D})) begin
        fail($sformatf("data beat for snoop id %0d answered without data", id));
        return;
      end
      snoop.beat_seen[beat]       = 1'b1;
      snoop.data[256*beat+:256] = data;
      if (snoop.responded && snoop.beat_seen[0] && snoop.beat_seen[1]) complete_snoop(snoop);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Answer reservation and forwarded answers
  // --------------------------------------------------------------------------

  // The LSU model reports each marked snoop at its port, so that the home
  // knows which of its snoops the L2 has parked.
  function void marked_at_lsu(tb_l2_line_t line);
    foreach (snoops[id]) begin
      if (snoops[id].line == line && snoops[id].sent && !snoops[id].responded) begin
        snoops[id].marked       = 1'b1;
        snoops[id].marked_cycle = board.cycle;
        return;
      end
    end
    fail($sformatf("marked snoop of line %h at the LSU port, and no home snoop of it is out", line));
  endfunction

  function void expect_forward(tb_l2_line_t line, int lsu_resp);
    tb_l2_forward forward;
    forward          = new();
    forward.due      = board.cycle + GRF_L2_FORWARD_CYCLES;
    forward.line     = line;
    forward.lsu_resp = lsu_resp;
    forwards.push_back(forward);
  endfunction

  // Marked snoops that reached the LSU at least AGE cycles ago and whose
  // answer the LSU has not sent; the L2 counts each of them in its reservation.
  function int parked_old(int age);
    int count;
    count = 0;
    foreach (snoops[id]) begin
      if (snoops[id].marked && !snoops[id].responded && snoops[id].marked_cycle <= board.cycle - age &&
          !lsu.marked_answered(snoops[id].line, snoops[id].marked_cycle))
        count++;
    end
    return count;
  endfunction

  function bit answers_marked(bit opcode, int id);
    return opcode == GRF_RSP_SNPRESP && snoops.exists(id) && snoops[id].marked;
  endfunction

  function bit forward_due_now();
    foreach (forwards[i]) if (forwards[i].due == board.cycle) return 1'b1;
    return 1'b0;
  endfunction

  function void check_forwards();
    tb_l2_forward due_now[$];
    foreach (forwards[i]) if (forwards[i].due == board.cycle) due_now.push_back(forwards[i]);
    forwards = forwards.find(item) with (item.due != board.cycle);
    foreach (due_now[i]) begin
      tb_l2_forward    forward;
      tb_l2_home_snoop snoop;
      bit              allowed;
      forward = due_now[i];
      snoop = null;
      foreach (snoops[id]) if (snoops[id].line == forward.line && snoops[id].sent) snoop = snoops[id];
      if (snoop == null) begin
        fail($sformatf("released answer of line %h, and no home snoop of it is out", forward.line));
        continue;
      end
      if (!vif.l2_rsp_valid || vif.l2_rsp_opcode != GRF_RSP_SNPRESP || vif.l2_rsp_id != snoop.id) begin
        fail($sformatf("released answer of line %h (LSU resp %0d) not at l2_rsp in the cycle after it arrived",
                       forward.line, forward.lsu_resp));
        continue;
      end
      // Without the LSU's data the answer follows the snoop: a SnpShared
      // leaves the L2 in S, whatever the L1 kept
      case (forward.lsu_resp)
        GRF_SNPRESP_I_D, GRF_SNPRESP_S_D: allowed = vif.l2_rsp_resp == forward.lsu_resp;
        default:
        allowed = snoop.is_unique ? vif.l2_rsp_resp inside {GRF_SNPRESP_I, GRF_SNPRESP_I_D} :
            vif.l2_rsp_resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D};
      endcase
      if (!allowed) begin
        fail($sformatf("released answer of line %h: LSU resp %0d forwarded as %0d", forward.line,
                       forward.lsu_resp, vif.l2_rsp_resp));
      end
      forwards_checked++;
      board.hit($sformatf("l2_fwd_%0d_as_%0d", forward.lsu_resp, vif.l2_rsp_resp));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  function void sample();
    int parked;

    // l2_resv_ok is registered: it must reflect the credits held after the
    // previous cycle against the marked snoops the L2 certainly counted then.
    if (vif.l2_resv_ok && rsp_after_prev < (parked_old_prev < GRF_RRB_GROUP ? parked_old_prev : GRF_RRB_GROUP)) begin
      fail($sformatf("l2_resv_ok high with %0d RSP-out credits and %0d marked snoops unanswered",
                     rsp_after_prev, parked_old_prev));
    end

    count_credit_cycles();
    check_forwards();

    if (vif.l2_req_valid) begin
      if (l2_credits[TB_L2_CH_REQ] == 0) fail("REQ flit without a credit");
      else l2_credits[TB_L2_CH_REQ]--;
      note($sformatf("REQ opcode %0d txn %0d line %h", vif.l2_req_opcode, vif.l2_req_txn, vif.l2_req_addr));
      take_req(vif.l2_req_opcode, vif.l2_req_txn, vif.l2_req_addr);
      returns[TB_L2_CH_REQ].push_back(credit_due(TB_L2_CH_REQ));
    end
    if (vif.l2_rsp_valid) begin
      if (l2_credits[TB_L2_CH_RSP] == 0) fail("RSP-out flit without a credit");
      else l2_credits[TB_L2_CH_RSP]--;
      note($sformatf("RSP opcode %0d resp %0d id %0d", vif.l2_rsp_opcode, vif.l2_rsp_resp, vif.l2_rsp_id));

      // A flit that answers no marked snoop uses only credits above the reservation
      parked = parked_old(3);
      if (!forward_due_now() && !answers_marked(vif.l2_rsp_opcode, vif.l2_rsp_id) &&
          rsp_after_prev <= (parked < GRF_RRB_GROUP ? parked : GRF_RRB_GROUP)) begin
        fail($sformatf("RSP-out flit on a reserved credit: %0d credits, %0d marked snoops unanswered",
                       rsp_after_prev, parked));
      end
      if (vif.l2_rsp_opcode == GRF_RSP_COMPACK) take_compack(vif.l2_rsp_id);
      else take_snoop_rsp(vif.l2_rsp_id, vif.l2_rsp_resp);
      returns[TB_L2_CH_RSP].push_back(credit_due(TB_L2_CH_RSP));
    end
    if (vif.l2_dat_valid) begin
      if (l2_credits[TB_L2_CH_DAT] == 0) fail("DAT-out beat without a credit");
      else l2_credits[TB_L2_CH_DAT]--;
      note($sformatf("DAT kind %0d id %0d beat %0d", vif.l2_dat_kind, vif.l2_dat_id, vif.l2_dat_beat));
      take_dat(vif.l2_dat_kind, vif.l2_dat_id, vif.l2_dat_beat, vif.l2_dat_data);
      returns[TB_L2_CH_DAT].push_back(credit_due(TB_L2_CH_DAT));
    end

    // Credits the L2 returned in the previous cycle are usable now
    for (int ch = 0; ch < 3; ch++) if (home_returned[ch]) home_credits[ch]++;
    home_returned[TB_L2_CH_SNP]   = vif.l2_snp_credit;
    home_returned[TB_L2_CH_RSPIN] = vif.l2_rspin_credit;
    home_returned[TB_L2_CH_DATIN] = vif.l2_datin_credit;
    if (home_credits[TB_L2_CH_SNP] + home_returned[TB_L2_CH_SNP] > GRF_L2_SNP_CREDITS)
      fail("SNP credit returned that the home never used");
    if (home_credits[TB_L2_CH_RSPIN] + home_returned[TB_L2_CH_RSPIN] > GRF_L2_RSPIN_CREDITS)
      fail("RSP-in credit returned that the home never used");
    if (home_credits[TB_L2_CH_DATIN] + home_returned[TB_L2_CH_DATIN] > GRF_L2_DATIN_CREDITS)
      fail("DAT-in credit returned that the home never used");
  endfunction

  function longint credit_due(int channel);
    if (knobs.req_lat_max > 0 && channel == TB_L2_CH_REQ)
      return board.cycle + rng.range(knobs.req_lat_min, knobs.req_lat_max);
    if (knobs.rsp_lat_max > 0 && channel == TB_L2_CH_RSP)
      return board.cycle + rng.range(knobs.rsp_lat_min, knobs.rsp_lat_max);
    return board.cycle + rng.range(1, knobs.credit_lat_max);
  endfunction

  // CompAck bound: a cycle counts once the second fill beat has gone and
  // only while the L2 holds a DAT-out credit and more RSP-out credits than
  // the largest reservation it may keep.
  function void count_credit_cycles();
    bit held;
    held = l2_credits[TB_L2_CH_RSP] > GRF_RRB_GROUP && l2_credits[TB_L2_CH_DAT] > 0;
    foreach (reads[txn]) begin
      tb_l2_home_read read;
      read = reads[txn];
      if (read.beats_sent < 2 || board.cycle <= read.last_beat_cycle || !held) continue;
      read.credit_cycles++;
      if (read.credit_cycles > GRF_L2_COMPACK_BOUND && !read.late) begin
        read.late = 1'b1;
        fail($sformatf("no CompAck for read txn %0d of line %h after %0d cycles with credits, bound %0d",
                       txn, read.line, read.credit_cycles, GRF_L2_COMPACK_BOUND));
      end
    end
    foreach (snoops[id]) begin
      if (snoops[id].sent && !snoops[id].responded && !snoops[id].marked &&
          board.cycle - snoops[id].sent_cycle == TB_L2_SNOOP_LIMIT) begin
        fail($sformatf("snoop id %0d of line %h unanswered for %0d cycles", id, snoops[id].line,
                       TB_L2_SNOOP_LIMIT));
      end
    end
  endfunction

  function void drive_idle();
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
  endfunction

  // Every input toggles at random, which an L2 in reset must ignore
  function void drive_garbage();
    vif.home_req_credit   = rng.chance(1, 2);
    vif.home_rsp_credit   = rng.chance(1, 2);
    vif.home_dat_credit   = rng.chance(1, 2);
    vif.home_snp_valid    = rng.chance(1, 2);
    vif.home_snp_opcode   = rng.chance(1, 2);
    vif.home_snp_id       = 6'(rng.next());
    vif.home_snp_addr     = 38'(rng.next());
    vif.home_rspin_valid  = rng.chance(1, 2);
    vif.home_rspin_opcode = 1'b0;
    vif.home_rspin_txn    = 4'(rng.next());
    vif.home_dat_valid    = rng.chance(1, 2);
    vif.home_dat_txn      = 4'(rng.next());
    vif.home_dat_beat     = rng.chance(1, 2);
    vif.home_dat_grant    = 2'(rng.next());
    vif.home_dat_error    = rng.chance(1, 2);
    vif.home_dat_data     = {4{rng.next()}};
  endfunction

  function bit channel_open(int channel);
    return !starving[channel] && board.cycle >= hold_until[channel];
  endfunction

  function void drive();
    drive_idle();

    // Credits back to the L2
    for (int ch = 0; ch < 3; ch++) begin
      if (channel_open(ch) && returns[ch].size() > 0 && returns[ch][0] <= board.cycle) begin
        void'(returns[ch].pop_front());
        l2_credits[ch]++;
        case (ch)
          TB_L2_CH_REQ: vif.home_req_credit = 1'b1;
          TB_L2_CH_RSP: vif.home_rsp_credit = 1'b1;
          default:      vif.home_dat_credit = 1'b1;
        endcase
      end
    end

    // Snoop
    if (snp_out.size() > 0 && snp_out[0].due <= board.cycle && home_credits[TB_L2_CH_SNP] > 0) begin
      tb_l2_flit flit;
      flit = snp_out.pop_front();
      home_credits[TB_L2_CH_SNP]--;
      vif.home_snp_valid    = 1'b1;
      vif.home_snp_opcode   = flit.opcode[0];
      vif.home_snp_id       = 6'(flit.id);
      vif.home_snp_addr     = flit.line;
      flit.snoop.sent       = 1'b1;
      flit.snoop.sent_cycle = board.cycle;
      snoops_sent++;
      board.count(GRF_L2_EV_SNOOPS);
      board.hit(flit.opcode == GRF_SNP_UNIQUE ? "home_snoop_unique" : "home_snoop_shared");
      note($sformatf("SNP opcode %0d id %0d line %h", flit.opcode, flit.id, flit.line));
    end

    // WbAck
    if (rspin_out.size() > 0 && rspin_out[0].due <= board.cycle && home_credits[TB_L2_CH_RSPIN] > 0) begin
      tb_l2_flit flit;
      flit = rspin_out.pop_front();
      home_credits[TB_L2_CH_RSPIN]--;
      vif.home_rspin_valid  = 1'b1;
      vif.home_rspin_opcode = GRF_RSPIN_WBACK;
      vif.home_rspin_txn    = 4'(flit.txn);
      flit.wb.wback_cycle = board.cycle;
      wbs.delete(flit.txn);
      note($sformatf("WbAck txn %0d", flit.txn));
    end

    // Fill beat
    if (datin_out.size() > 0 && datin_out[0].due <= board.cycle && home_credits[TB_L2_CH_DATIN] > 0) begin
      tb_l2_flit      flit;
      tb_l2_home_line entry;
      flit = datin_out.pop_front();
      home_credits[TB_L2_CH_DATIN]--;
      vif.home_dat_valid = 1'b1;
      vif.home_dat_txn   = 4'(flit.txn);
      vif.home_dat_beat  = flit.beat[0];
      vif.home_dat_grant = 2'(flit.grant);
      vif.home_dat_error = flit.error;
      vif.home_dat_data  = flit.data;
      flit.read.beats_sent++;
      if (flit.read.beats_sent == 1) flit.read.first_beat_cycle = board.cycle;
      note($sformatf("fill txn %0d beat %0d grant %0d error %0d line %h", flit.txn, flit.beat, flit.grant,
                     flit.error, flit.line));
      if (flit.read.beats_sent == 2) begin
        flit.read.last_beat_cycle = board.cycle;
        flit.read.owner.state     = HTXN_ACK;
        entry                     = line_of(flit.line);
        if (!flit.error) begin
          entry.l2            = flit.grant == GRF_GRANT_S ? TB_L2_DIR_S : TB_L2_DIR_O;
          entry.dirty_granted = flit.grant == GRF_GRANT_M;
          entry.grant_cycle   = board.cycle;
        end
        board.hit(flit.error ? "home_fill_error" : $sformatf("home_fill_grant_%0d", flit.grant));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  function void update_starvation();
    for (int ch = 0; ch < 3; ch++) begin
      if (!knobs.starve[ch]) begin
        starving[ch] = 1'b0;
        continue;
      end
      if (board.cycle >= starve_switch[ch]) begin
        starving[ch]      = !starving[ch];
        starve_switch[ch] = board.cycle + (starving[ch] ?
            rng.range(knobs.starve_on / 2, knobs.starve_on * 3 / 2) :
            rng.range(knobs.starve_off / 2, knobs.starve_off * 3 / 2));
      end
    end
  endfunction

  function void other_cores();
    tb_l2_line_t line;
    if (knobs.core_rate == 0 || pool.size() == 0 || !rng.chance(knobs.core_rate, 1000)) return;
    line = pool[rng.below(pool.size())];
    if (rng.chance(knobs.entry_bias, 100)) begin
      tb_l2_line_t held[$];
      foreach (lsu.entries[i]) if (lsu.entries[i].valid) held.push_back(lsu.entries[i].line);
      if (held.size() > 0) line = held[rng.below(held.size())];
    end
    if (!line_idle(line)) return;
    void'(core_request(line, rng.chance(knobs.core_write, 100)));
  endfunction

  // Called at the falling edge once the L2 is out of reset
  function void step();
    update_starvation();
    sample();
    other_cores();
    progress();
    drive();
    rsp_after_prev  = l2_credits[TB_L2_CH_RSP];
    parked_old_prev = parked_old(1);
  endfunction

endclass
