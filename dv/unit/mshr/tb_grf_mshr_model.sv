// ============================================================================
// tb_grf_mshr_model.sv : transaction model and checker for grf_mshr
// ============================================================================

module tb_grf_mshr_model (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] dp_mreq_valid,
    input logic [151:0] dp_mreq_line,
    input logic [  7:0] dp_mreq_kind,
    input logic [  3:0] dp_mreq_oldest,
    input logic [ 31:0] dp_mreq_ssn,
    input logic [  3:0] mshr_rsp_valid,
    input logic [  3:0] mshr_rsp_ok,
    input logic [ 11:0] mshr_rsp_idx,
    input logic [  3:0] mshr_rsp_hazard,
    input logic         mshr_free_valid,
    input logic [  3:0] mshr_busy_count,
    input logic         coh_fill_valid,
    input logic [  3:0] coh_fill_txn,
    input logic         coh_fill_beat,
    input logic [  1:0] coh_fill_grant,
    input logic         coh_fill_error,
    input logic [255:0] coh_fill_data,
    input logic         mshr_fill_ready,
    input logic         mshr_mpf_valid,
    input logic [  2:0] mshr_mpf_idx,
    input logic [ 37:0] mshr_mpf_line,
    input logic [  1:0] mshr_mpf_beat_mask,
    input logic [511:0] mshr_mpf_data,
    input logic [  1:0] mshr_mpf_grant,
    input logic         mshr_mpf_prefetch,
    input logic         dp_mpf_ready,
    input logic         dp_mpf_done,
    input logic [  2:0] dp_fill_mshr,
    input logic         dp_mpf_drop,
    input logic [  2:0] dp_mpf_drop_idx,
    input logic         dp_vic_valid,
    input logic [ 37:0] dp_vic_line,
    input logic [511:0] dp_vic_data,
    input logic         mshr_wbb_free,
    input logic         mshr_err_valid,
    input logic [  2:0] mshr_err_idx,
    input logic [ 37:0] mshr_err_line,
    input logic         mshr_req_valid,
    input logic [  1:0] mshr_req_opcode,
    input logic [  3:0] mshr_req_txn,
    input logic [ 37:0] mshr_req_line,
    input logic         coh_req_ready,
    input logic         mshr_wbdat_valid,
    input logic [  3:0] mshr_wbdat_txn,
    input logic         mshr_wbdat_beat,
    input logic [255:0] mshr_wbdat_data,
    input logic         coh_wbdat_ready,
    input logic         mshr_compack_valid,
    input logic [  3:0] mshr_compack_txn,
    input logic         coh_compack_ready,
    input logic         coh_wback_valid,
    input logic [  3:0] coh_wback_txn,
    input logic         dp_wbq_valid_m1,
    input logic [ 37:0] dp_wbq_line_m1,
    input logic         mshr_wbq_hit,
    input logic         mshr_wbq_queued,
    input logic [511:0] mshr_wbq_data,
    input logic         dp_wbq_cancel_m2,
    input logic [  2:0] coh_mshr_q_idx,
    input logic         mshr_q_kept,
    input logic         mshr_q_has_store,
    input logic [  7:0] mshr_q_store_ssn,
    input logic         mshr_q_park_spent,
    input logic         coh_repl_park_valid,
    input logic [  2:0] coh_repl_park_mshr,
    input logic [  7:0] coh_repl_park_ptr,
    input logic         mshr_repl_withdraw,
    input logic [  2:0] mshr_repl_withdraw_idx,
    input logic         rrb_repl_rel_valid,
    input logic [  2:0] rrb_repl_rel_mshr,
    input logic         dp_fill_used_valid,
    input logic [  2:0] dp_fill_used_mshr,
    input logic [  2:0] mshr_ev_miss,
    input logic         mshr_ev_full,
    input logic         strict
);

  localparam int N = 8;
  localparam int TRACKERS = 8;
  localparam int DATA_SLOTS = 4;
  localparam int PORTS = 4;
  localparam int TIMEOUT = 16;
  localparam int PF_RESERVED = 2;

  localparam logic [1:0] K_LOAD = 2'd0;
  localparam logic [1:0] K_STORE = 2'd1;
  localparam logic [1:0] K_ATOMIC = 2'd2;
  localparam logic [1:0] K_PREFETCH = 2'd3;
  localparam logic [1:0] OP_RS = 2'd0;
  localparam logic [1:0] OP_RU = 2'd1;
  localparam logic [1:0] OP_WB = 2'd2;
  localparam logic [1:0] GRANT_S = 2'd1;

  typedef enum int {
    M_FREE,
    M_REQ,
    M_WAIT,
    M_PARK,
    M_INST,
    M_ERR,
    M_DROP
  } phase_t;

  typedef enum int {
    W_QUEUED,
    W_LOADED,
    W_SENT,
    W_TRACKED
  } wb_state_t;

  typedef struct {
    logic [37:0]  line;
    logic [511:0] data;
    wb_state_t    state;
    int           txn;
    bit           accepted;
    int           beats;
  } wb_t;

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------

  int             cycle;
  int             errors;
  int             checks;

  phase_t         ph           [    N];
  logic   [ 37:0] line_of      [    N];
  bit             uniq         [    N];
  bit             uniq_snap    [    N];
  int             store_cycle  [    N];
  bit             upgrade      [    N];
  bit             prefetch     [    N];
  bit             kept         [    N];
  bit             has_store    [    N];
  logic   [  7:0] store_ssn    [    N];
  bit     [  1:0] arrived      [    N];
  bit     [  1:0] arrived_snap [    N];
  int             arrived_cycle[    N];
  bit             closed       [    N];
  bit             error        [    N];
  bit             err_sent     [    N];
  int             err_cycle    [    N];
  logic   [  1:0] grant        [    N];
  logic   [255:0] beat_data    [    N]                                                 [2];
  logic   [  7:0] park_ptr     [    N];
  bit             due_snap     [    N];
  int             due_wait     [    N];
  int             done_cycle   [    N];
  int             used_cycle   [    N];
  int             drop_cycle   [    N];
  bit             ck_seen      [    N];
  int             ck_wait      [    N];
  bit             demand_now   [    N];
  int             release_cycle[    N];
  int             park_cycle   [    N];
  bit             park_spent   [    N];

  wb_t            wbs          [    $];
  int             wb_order     [    $];  // txns in REQ acceptance order

  // answers expected next cycle
  bit             exp_valid    [PORTS];
  bit             exp_ok       [PORTS];
  bit             exp_hazard   [PORTS];
  int             exp_idx      [PORTS];  // -1: new allocation, -2: joins port exp_join
  int             exp_join     [PORTS];
  int             exp_allocs;
  bit             exp_full;
  bit             exp_free;

  // allocation waiting to learn its index
  typedef struct {
    int          port;
    logic [37:0] line;
    bit          store;
    logic [7:0]  ssn;
    bit          demand;
    bit          oldest;
  } pend_t;
  pend_t        pend           [$];

  bit           flit_valid;
  logic  [ 1:0] flit_opcode;
  logic  [ 3:0] flit_txn;
  logic  [37:0] flit_line;
  bit           prev_ck_valid;
  bit           prev_ck_taken;
  bit           m2_valid;
  bit           m2_queued;
  logic  [37:0] m2_line;
  int           progress;
  int           reads_past_wb;
  bit           wb_could_go;

  // counters for the test
  int n_alloc, n_merge, n_hazard, n_full, n_upgrade, n_park, n_withdraw, n_drop, n_err;
  int n_wb, n_cancel, n_wb_withdrawn, n_wb_left_at_check, n_compack, n_ru, n_park_timeout;

  // The RTL asks to withdraw early enough that its turn among the MSHRs and
  // the registered withdrawal still end the park within the limit.
  localparam int PARK_LIMIT = 32;
  localparam int PARK_ASK = PARK_LIMIT - N - 1;

  function automatic bit park_expired(int i);
    return cycle - park_cycle[i] > PARK_ASK;
  endfunction

  // expiry as the grant of a withdrawal seen this cycle found it
  function automatic bit park_expired_at_grant(int i);
    return cycle - 1 - park_cycle[i] > PARK_ASK;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] model: %s", cycle, msg);
  endfunction

  function automatic bit ssn_le(logic [7:0] a, logic [7:0] b);
    logic [7:0] d;
    d = b - a;
    return !d[7];
  endfunction

  function automatic int busy_count();
    int n;
    n = 0;
    for (int i = 0; i < N; i++) if (ph[i] != M_FREE) n++;
    return n;
  endfunction

  function automatic bit is_open(int i);
    return (ph[i] == M_REQ || ph[i] == M_WAIT || ph[i] == M_PARK) && !closed[i];
  endfunction

  function automatic int find_line(logic [37:0] line);
    for (int i = 0; i < N; i++) if (ph[i] != M_FREE && line_of[i] == line) return i;
    return -1;
  endfunction

  function automatic int find_wb_line(logic [37:0] line);
    foreach (wbs[k]) if (wbs[k].line == line) return k;
    return -1;
  endfunction

  function automatic int find_wb_txn(int txn);
    foreach (wbs[k]) if (wbs[k].state != W_QUEUED && wbs[k].txn == txn) return k;
    return -1;
  endfunction

  function automatic int wb_data_count();
    int n;
    n = 0;
    foreach (wbs[k]) if (wbs[k].state != W_TRACKED) n++;
    return n;
  endfunction

  function automatic bit line_busy(logic [37:0] line);
    if (find_line(line) >= 0) return 1;
    foreach (pend[k]) if (pend[k].line == line) return 1;
    return find_wb_line(line) >= 0;
  endfunction

  function automatic void clear_fill(int i);
    arrived[i]       = 2'b00;
    arrived_snap[i]  = 2'b00;
    closed[i]        = 0;
    error[i]         = 0;
    err_sent[i]      = 0;
    done_cycle[i]    = -1;
    used_cycle[i]    = -1;
    drop_cycle[i]    = -1;
    ck_seen[i]       = 0;
    ck_wait[i]       = 0;
    due_wait[i]      = 0;
    release_cycle[i] = -100;
  endfunction

  function automatic void reset_model();
    for (int i = 0; i < N; i++) begin
      ph[i]          = M_FREE;
      uniq[i]        = 0;
      uniq_snap[i]   = 0;
      store_cycle[i] = -100;
      upgrade[i]     = 0;
      prefetch[i]    = 0;
      kept[i]        = 0;
      has_store[i]   = 0;
      due_snap[i]    = 0;
      clear_fill(i);
    end
    wbs.delete();
    wb_order.delete();
    pend.delete();
    for (int p = 0; p < PORTS; p++) exp_valid[p] = 0;
    exp_allocs    = 0;
    exp_full      = 0;
    exp_free      = 0;
    flit_valid    = 0;
    prev_ck_valid = 0;
    prev_ck_taken = 0;
    m2_valid      = 0;
    m2_queued     = 0;
    reads_past_wb = 0;
    wb_could_go   = 0;
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    progress = 0;
    reset_model();
  end

  // expected CompAck cycle under no contention
  function automatic int compack_expected(int i);
    if (ph[i] == M_INST) begin
      int by_use;
      if (used_cycle[i] < 0) return done_cycle[i] + TIMEOUT;
      by_use = (used_cycle[i] > done_cycle[i]) ? used_cycle[i] + 2 : done_cycle[i] + 3;
      return (by_use < done_cycle[i] + TIMEOUT) ? by_use : done_cycle[i] + TIMEOUT;
    end
    if (ph[i] == M_ERR) return err_sent[i] ? err_cycle[i] + 1 : 1 << 30;
    if (ph[i] == M_DROP) begin
      if (arrived[i] != 2'b11) return 1 << 30;
      return ((drop_cycle[i] > arrived_cycle[i]) ? drop_cycle[i] : arrived_cycle[i]) + 3;
    end
    return 1 << 30;
  endfunction

  function automatic int compack_earliest(int i);
    if (ph[i] == M_INST) begin
      int by_use;
      if (used_cycle[i] < 0) return done_cycle[i] + TIMEOUT;
      by_use = (used_cycle[i] > done_cycle[i]) ? used_cycle[i] + 2 : done_cycle[i] + 3;
      return (by_use < done_cycle[i] + TIMEOUT) ? by_use : done_cycle[i] + TIMEOUT;
    end
    if (ph[i] == M_ERR) return err_sent[i] ? err_cycle[i] + 1 : 1 << 30;
    if (ph[i] == M_DROP) begin
      if (arrived[i] != 2'b11) return 1 << 30;
      return ((drop_cycle[i] > arrived_cycle[i]) ? drop_cycle[i] : arrived_cycle[i]) + 1;
    end
    return 1 << 30;
  endfunction

  // --------------------------------------------------------------------------
  // Per-cycle model step
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      step();
    end
    cycle++;
  end

  task automatic step();
    bit               req_new;
    bit               req_leaving;
    bit               ck_new;
    int               free_left;
    bit   [PORTS-1:0] allocating;
    logic [     37:0] line_p;
    logic [      1:0] kind_p;
    int               e;
    bit               wb_could_go_now;

    // A queued WriteBack is held back while a snoop of its line is in m1 or
    // m2, so that the snoop can still take its data and cancel it. Only a
    // WriteBack that could have gone counts against the reads that pass it.
    wb_could_go_now = 0;
    foreach (wbs[k]) begin
      if (wbs[k].state == W_QUEUED && !(dp_wbq_valid_m1 && dp_wbq_line_m1 == wbs[k].line) &&
          !(m2_valid && m2_line == wbs[k].line))
        wb_could_go_now = 1;
    end

    // 1: answers to last cycle's requests
    for (int p = 0; p < PORTS; p++) begin
      if (mshr_rsp_valid[p] !== exp_valid[p])
        fail($sformatf("port %0d answer valid %b", p, mshr_rsp_valid[p]));
      if (exp_valid[p]) begin
        checks++;
        if (mshr_rsp_ok[p] !== exp_ok[p] || mshr_rsp_hazard[p] !== exp_hazard[p]) begin
          fail($sformatf(
               "port %0d answer ok=%b hazard=%b, expected ok=%b hazard=%b",
               p,
               mshr_rsp_ok[p],
               mshr_rsp_hazard[p],
               exp_ok[p],
               exp_hazard[p]
               ));
        end else if (exp_ok[p] && exp_idx[p] >= 0 && mshr_rsp_idx[p*3+:3] != exp_idx[p]) begin
          fail($sformatf(
               "port %0d merged into %0d, expected %0d", p, mshr_rsp_idx[p*3+:3], exp_idx[p]));
        end else if (exp_ok[p] && exp_idx[p] == -2 &&
                     mshr_rsp_idx[p*3+:3] != mshr_rsp_idx[exp_join[p]*3+:3]) begin
          fail($sformatf("port %0d did not join port %0d", p, exp_join[p]));
        end
      end
    end
    foreach (pend[k]) begin
      int idx;
      idx = mshr_rsp_idx[pend[k].port*3+:3];
      if (ph[idx] != M_FREE) begin
        fail($sformatf("allocation into busy MSHR %0d", idx));
      end
      ph[idx]          = M_REQ;
      line_of[idx]     = pend[k].line;
      uniq[idx]        = pend[k].store;
      uniq_snap[idx]   = pend[k].store;
      store_cycle[idx] = -100;
      upgrade[idx]     = 0;
      prefetch[idx]    = !pend[k].demand;
      kept[idx]        = pend[k].oldest;
      has_store[idx]   = pend[k].store;
      store_ssn[idx]   = pend[k].ssn;
      due_snap[idx]    = 0;
      park_spent[idx]  = 0;
      clear_fill(idx);
    end
    pend.delete();
    if (mshr_ev_miss !== exp_allocs[2:0])
      fail($sformatf("ev_miss %0d, expected %0d", mshr_ev_miss, exp_allocs));
    if (mshr_ev_full !== exp_full) fail("ev_full wrong");
    if (mshr_free_valid !== exp_free)
      fail($sformatf("free pulse %b, expected %b", mshr_free_valid, exp_free));

    // 2: REQ flit loaded last cycle. A flit stays offered until it is sent,
    // except a WriteBack that a snoop in m2 found queued, which is held back
    // in that cycle and withdrawn by the snoop's cancel.
    req_new = 0;
    if (mshr_req_valid) begin
      if (!flit_valid) req_new = 1;
      else if (mshr_req_opcode !== flit_opcode || mshr_req_txn !== flit_txn ||
               mshr_req_line !== flit_line)
        fail("REQ flit changed before it was sent");
    end else if (flit_valid &&
                 !(flit_opcode == OP_WB && m2_valid && m2_queued && m2_line == flit_line)) begin
      fail($sformatf("REQ flit for %h dropped before it was sent", flit_line));
    end
    req_leaving = mshr_req_valid && coh_req_ready;
    if (req_new) begin
      progress++;
      flit_valid  = 1;
      flit_opcode = mshr_req_opcode;
      flit_txn    = mshr_req_txn;
      flit_line   = mshr_req_line;
      if (mshr_req_opcode == OP_WB) begin
        e = find_wb_line(mshr_req_line);
        if (!mshr_req_txn[3]) fail("WriteBack with a read txn");
        else if (e < 0 || wbs[e].state != W_QUEUED)
          fail($sformatf("WriteBack for line %h not queued", mshr_req_line));
        else if (find_wb_txn(mshr_req_txn) >= 0) fail("WriteBack txn in use");
        else begin
          wbs[e].state = W_LOADED;
          wbs[e].txn   = mshr_req_txn;
          n_wb++;
        end
        reads_past_wb = 0;
      end else begin
        int i;
        i = mshr_req_txn[2:0];
        if (mshr_req_txn[3]) fail("read with a WriteBack txn");
        else if (ph[i] != M_REQ) fail($sformatf("read for MSHR %0d not waiting to send", i));
        else if (line_of[i] != mshr_req_line)
          fail($sformatf("read for MSHR %0d line %h, expected %h", i, mshr_req_line, line_of[i]));
        else begin
          if (mshr_req_opcode != (uniq_snap[i] ? OP_RU : OP_RS)) begin
            fail($sformatf(
                 "read for MSHR %0d opcode %0d, expected %0d",
                 i,
                 mshr_req_opcode,
                 uniq_snap[i] ? OP_RU : OP_RS
                 ));
          end
          if (mshr_req_opcode == OP_RS && store_cycle[i] == cycle - 1) upgrade[i] = 1;
          if (mshr_req_opcode == OP_RU) n_ru++;
          ph[i] = M_WAIT;
          // reads and WriteBacks take turns on REQ
          if (wb_could_go) reads_past_wb++;
          else reads_past_wb = 0;
          if (reads_past_wb > 3) begin
            fail("reads keep passing a queued WriteBack");
            reads_past_wb = 0;
          end
        end
      end
    end

    // 3: status outputs against the state at the start of this cycle
    if (mshr_busy_count !== busy_count())
      fail($sformatf("busy count %0d, expected %0d", mshr_busy_count, busy_count()));
    begin
      int vic_now;
      bit room;
      vic_now = dp_vic_valid ? 1 : 0;
      room = (wbs.size() + vic_now < TRACKERS) && (wb_data_count() + vic_now < DATA_SLOTS);
      if (mshr_wbb_free !== room) begin
        fail($sformatf(
             "wbb_free %b with %0d trackers, %0d data, victim %0d",
             mshr_wbb_free,
             wbs.size(),
             wb_data_count(),
             vic_now
             ));
      end
    end
    if (ph[coh_mshr_q_idx] != M_FREE) begin
      int q;
      q = coh_mshr_q_idx;
      // the withdrawal output and the spent flag change in the same cycle
      if (mshr_q_park_spent !== (park_spent[q] || (mshr_repl_withdraw && mshr_repl_withdraw_idx == q &&
                                                  ph[q] == M_PARK && park_expired_at_grant(q))))
        fail($sformatf("query of MSHR %0d: park spent %b", q, mshr_q_park_spent));
      if (mshr_q_kept !== kept[q] || mshr_q_has_store !== has_store[q] ||
          (has_store[q] && mshr_q_store_ssn !== store_ssn[q])) begin
        fail($sformatf(
             "query of MSHR %0d: kept %b store %b ssn %h",
             q,
             mshr_q_kept,
             mshr_q_has_store,
             mshr_q_store_ssn
             ));
      end
    end
    // A WriteBack counts as sent from the cycle its REQ flit is taken
    if (dp_wbq_valid_m1) begin
      bit unsent;
      e = find_wb_line(dp_wbq_line_m1);
      checks++;
      unsent = e >= 0 && (wbs[e].state == W_QUEUED ||
                          (wbs[e].state == W_LOADED && !(req_leaving && mshr_req_opcode == OP_WB)));
      if (e >= 0 && wbs[e].state == W_LOADED && !unsent) n_wb_left_at_check++;
      if (mshr_wbq_hit !== (e >= 0))
        fail($sformatf("snoop check hit %b for %h", mshr_wbq_hit, dp_wbq_line_m1));
      else if (e >= 0 && mshr_wbq_queued !== unsent)
        fail($sformatf(
             "snoop check QUEUED %b for %h in state %s",
             mshr_wbq_queued,
             dp_wbq_line_m1,
             wbs[e].state.name()
             ));
      else if (unsent && mshr_wbq_data !== wbs[e].data)
        fail("snoop check data wrong");
    end else if (mshr_wbq_hit || mshr_wbq_queued) begin
      fail("snoop check answer without a query");
    end
    if (mshr_mpf_valid) begin
      int i;
      i = mshr_mpf_idx;
      checks++;
      if (ph[i] != M_WAIT) fail($sformatf("fill pass for MSHR %0d in phase %s", i, ph[i].name()));
      else if (mshr_mpf_beat_mask != arrived[i])
        fail($sformatf("fill pass mask %b, arrived %b", mshr_mpf_beat_mask, arrived[i]));
      else if (mshr_mpf_line !== line_of[i] || mshr_mpf_prefetch !== prefetch[i] || mshr_mpf_grant !== grant[i])
        fail("fill pass line, prefetch or grant wrong");
      else begin
        for (int b = 0; b < 2; b++) begin
          if (mshr_mpf_beat_mask[b] && mshr_mpf_data[b*256+:256] !== beat_data[i][b])
            fail($sformatf("fill pass beat %0d data wrong", b));
        end
      end
    end
    ck_new = mshr_compack_valid && !(prev_ck_valid && !prev_ck_taken);
    if (ck_new) begin
      int i;
      i = mshr_compack_txn[2:0];
      if (ck_seen[i]) fail("second CompAck");
      else if (cycle < compack_earliest(i))
        fail($sformatf(
             "CompAck for MSHR %0d at %0d, earliest %0d (%s)",
             i,
             cycle,
             compack_earliest(
                 i
             ),
             ph[i].name()
             ));
      else if (strict && cycle != compack_expected(i))
        fail($sformatf("CompAck for MSHR %0d at %0d, expected %0d", i, cycle, compack_expected(i)));
      ck_seen[i] = 1;
    end
    for (int i = 0; i < N; i++) begin
      if ((ph[i] == M_INST || ph[i] == M_ERR || ph[i] == M_DROP) && !ck_seen[i] && cycle > compack_expected(
              i
          )) begin
        if (!mshr_compack_valid || mshr_compack_txn[2:0] == i) ck_wait[i]++;
        if (ck_wait[i] > 2) begin
          fail($sformatf("CompAck for MSHR %0d overdue since %0d", i, compack_expected(i)));
          ck_wait[i] = -1000;
        end
      end
    end
    if (mshr_err_valid) begin
      int i;
      i = mshr_err_idx;
      checks++;
      if (ph[i] != M_ERR || arrived_snap[i] != 2'b11 || err_sent[i])
        fail($sformatf("error broadcast for MSHR %0d unexpected", i));
      else if (mshr_err_line !== line_of[i]) fail("error broadcast line wrong");
      err_sent[i]  = 1;
      err_cycle[i] = cycle;
      n_err++;
    end
    for (int i = 0; i < N; i++) begin
      if (ph[i] == M_ERR && arrived[i] == 2'b11 && !err_sent[i] && cycle > arrived_cycle[i] + 10) begin
        fail($sformatf("error broadcast for MSHR %0d overdue", i));
        err_sent[i] = 1;
      end
    end
    if (mshr_repl_withdraw) begin
      int i;
      i = mshr_repl_withdraw_idx;
      if (!due_snap[i]) fail($sformatf("withdraw of MSHR %0d not due", i));
      else if (ph[i] != M_PARK && release_cycle[i] != cycle - 1)
        fail($sformatf("withdraw of MSHR %0d not parked", i));
      else if (ph[i] == M_PARK) begin
        ph[i]     = M_WAIT;
        closed[i] = 0;
        n_withdraw++;
        if (park_expired_at_grant(i)) begin
          park_spent[i] = 1;
          n_park_timeout++;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      if (ph[i] == M_PARK && cycle - park_cycle[i] > PARK_LIMIT) begin
        fail($sformatf("MSHR %0d parked for more than %0d cycles", i, PARK_LIMIT));
        park_cycle[i] = cycle;
      end
      if (ph[i] == M_PARK && due_snap[i]) begin
        due_wait[i]++;
        if (due_wait[i] > N + 2) begin
          fail($sformatf("withdraw of MSHR %0d overdue", i));
          due_wait[i] = -1000;
        end
      end
    end
    if (mshr_wbdat_valid) begin
      e = find_wb_txn(mshr_wbdat_txn);
      checks++;
      if (e < 0 || !wbs[e].accepted)
        fail($sformatf("write-back beat for txn %h before its REQ", mshr_wbdat_txn));
      else if (wb_order.size() == 0 || wb_order[0] != mshr_wbdat_txn)
        fail("write-back beats out of REQ order");
      else if (mshr_wbdat_beat !== wbs[e].beats[0]) fail("write-back beat number wrong");
      else if (mshr_wbdat_data !== wbs[e].data[mshr_wbdat_beat*256+:256])
        fail("write-back beat data wrong");
    end

    // 4: snapshots for registered outputs seen next cycle
    for (int i = 0; i < N; i++) begin
      uniq_snap[i] = uniq[i];
      arrived_snap[i] = arrived[i];
      due_snap[i] = (ph[i] == M_PARK) &&
          (kept[i] || park_expired(i) || (has_store[i] && ssn_le(store_ssn[i], park_ptr[i])));
      if (!due_snap[i]) due_wait[i] = 0;
      demand_now[i] = 0;
    end

    // 5: events that close merges this cycle
    if (mshr_mpf_valid && dp_mpf_ready) begin
      if (mshr_mpf_beat_mask == 2'b11) closed[mshr_mpf_idx] = 1;
      progress++;
    end
    if (coh_fill_valid && mshr_fill_ready) begin
      int i;
      i = coh_fill_txn[2:0];
      progress++;
      if (coh_fill_txn[3] || !(ph[i] inside {M_WAIT, M_PARK, M_ERR, M_DROP}) || arrived[i][coh_fill_beat]) begin
        fail($sformatf("test sent an unexpected fill beat for txn %h", coh_fill_txn));
      end
      arrived[i][coh_fill_beat]   = 1;
      arrived_cycle[i]            = cycle;
      beat_data[i][coh_fill_beat] = coh_fill_data;
      grant[i]                    = coh_fill_grant;
      if (coh_fill_error) begin
        error[i]  = 1;
        closed[i] = 1;
        if (ph[i] == M_WAIT) ph[i] = M_ERR;
      end
    end

    // 6: this cycle's requests, in port order
    free_left  = N - busy_count();
    allocating = '0;
    exp_allocs = 0;
    exp_full   = 0;
    for (int p = 0; p < PORTS; p++) begin
      int need;
      int joined;
      bit is_store;
      exp_valid[p]  = dp_mreq_valid[p];
      exp_ok[p]     = 0;
      exp_hazard[p] = 0;
      exp_idx[p]    = -3;
      if (!dp_mreq_valid[p]) continue;
      line_p   = dp_mreq_line[p*38+:38];
      kind_p   = dp_mreq_kind[p*2+:2];
      is_store = (kind_p == K_STORE || kind_p == K_ATOMIC);
      e        = find_line(line_p);
      joined   = -1;
      for (int q = 0; q < p; q++) if (allocating[q] && dp_mreq_line[q*38+:38] == line_p) joined = q;
      need = (kind_p == K_PREFETCH) ? PF_RESERVED + 1 : dp_mreq_oldest[p] ? 1 : 2;
      if (e >= 0) begin
        if (is_open(e)) begin
          exp_ok[p]  = 1;
          exp_idx[p] = e;
          n_merge++;
          if (kind_p != K_PREFETCH) begin
            prefetch[e]   = 0;
            demand_now[e] = 1;
          end
          if (dp_mreq_oldest[p]) kept[e] = 1;
          if (is_store) begin
            if (!has_store[e] || ssn_le(dp_mreq_ssn[p*8+:8], store_ssn[e]))
              store_ssn[e] = dp_mreq_ssn[p*8+:8];
            has_store[e] = 1;
            if (ph[e] == M_REQ) begin
              uniq[e]        = 1;
              store_cycle[e] = cycle;
            end else if (!uniq[e]) begin
              upgrade[e] = 1;
              n_upgrade++;
            end
          end
        end
      end else if (joined >= 0) begin
        exp_ok[p]   = 1;
        exp_idx[p]  = -2;
        exp_join[p] = joined;
        foreach (pend[k]) begin
          if (pend[k].port == joined) begin
            if (is_store) begin
              if (!pend[k].store || ssn_le(dp_mreq_ssn[p*8+:8], pend[k].ssn))
                pend[k].ssn = dp_mreq_ssn[p*8+:8];
              pend[k].store = 1;
            end
            if (kind_p != K_PREFETCH) pend[k].demand = 1;
            if (dp_mreq_oldest[p]) pend[k].oldest = 1;
          end
        end
      end else if (find_wb_line(line_p) >= 0 || (dp_vic_valid && dp_vic_line == line_p)) begin
        exp_hazard[p] = 1;
        n_hazard++;
      end else if (free_left >= need) begin
        pend_t a;
        exp_ok[p]     = 1;
        exp_idx[p]    = -1;
        allocating[p] = 1;
        free_left--;
        exp_allocs++;
        n_alloc++;
        a.port   = p;
        a.line   = line_p;
        a.store  = is_store;
        a.ssn    = dp_mreq_ssn[p*8+:8];
        a.demand = (kind_p != K_PREFETCH);
        a.oldest = dp_mreq_oldest[p];
        pend.push_back(a);
      end else begin
        exp_full = 1;
        n_full++;
      end
    end

    // 7: remaining events of this cycle
    if (coh_repl_park_valid) begin
      int i;
      i = coh_repl_park_mshr;
      if (ph[i] != M_WAIT) fail($sformatf("test parked MSHR %0d outside WAIT", i));
      if (park_spent[i]) fail($sformatf("MSHR %0d parked again after its park ran out", i));
      ph[i]         = M_PARK;
      park_cycle[i] = cycle;
      closed[i]   = 0;
      park_ptr[i] = coh_repl_park_ptr;
      n_park++;
    end
    if (dp_mpf_drop) begin
      int i;
      i = dp_mpf_drop_idx;
      if (ph[i] == M_WAIT) begin
        if (prefetch[i] && !demand_now[i]) begin
          ph[i]         = M_DROP;
          drop_cycle[i] = cycle;
          n_drop++;
        end
        closed[i] = 0;
      end
    end
    if (rrb_repl_rel_valid && ph[rrb_repl_rel_mshr] == M_PARK) begin
      ph[rrb_repl_rel_mshr] = M_WAIT;
      release_cycle[rrb_repl_rel_mshr] = cycle;
    end
    if (dp_mpf_done) begin
      int i;
      i = dp_fill_mshr;
      if (ph[i] != M_WAIT || arrived[i] != 2'b11)
        fail($sformatf("test reported done for MSHR %0d", i));
      ph[i]         = M_INST;
      done_cycle[i] = cycle;
      progress++;
    end
    if (dp_fill_used_valid && used_cycle[dp_fill_used_mshr] < 0) begin
      used_cycle[dp_fill_used_mshr] = cycle;
    end
    exp_free = 0;
    if (mshr_compack_valid && coh_compack_ready) begin
      int i;
      i = mshr_compack_txn[2:0];
      n_compack++;
      progress++;
      if (ph[i] == M_INST && upgrade[i] && !error[i] && grant[i] == GRANT_S) begin
        ph[i]        = M_REQ;
        uniq[i]      = 1;
        uniq_snap[i] = 1;
        upgrade[i]   = 0;
        clear_fill(i);
      end else begin
        ph[i]    = M_FREE;
        exp_free = 1;
      end
      ck_seen[i] = 0;
    end
    if (dp_vic_valid) begin
      wb_t w;
      if (line_busy(dp_vic_line)) fail("test sent a victim for a busy line");
      w.line     = dp_vic_line;
      w.data     = dp_vic_data;
      w.state    = W_QUEUED;
      w.txn      = -1;
      w.accepted = 0;
      w.beats    = 0;
      wbs.push_back(w);
    end
    if (req_leaving && mshr_req_opcode == OP_WB) begin
      e = find_wb_txn(mshr_req_txn);
      if (m2_valid && m2_queued && m2_line == mshr_req_line)
        fail($sformatf("WriteBack of %h sent after a snoop took its data", mshr_req_line));
      if (e >= 0) begin
        wbs[e].state    = W_SENT;
        wbs[e].accepted = 1;
        wb_order.push_back(mshr_req_txn);
      end
    end
    if (m2_valid && dp_wbq_cancel_m2) begin
      e = find_wb_line(m2_line);
      if (e < 0 || !(wbs[e].state inside {W_QUEUED, W_LOADED}))
        fail("test cancelled a WriteBack that is not queued");
      else begin
        if (wbs[e].state == W_LOADED) begin
          if (flit_valid && flit_opcode == OP_WB && flit_line == m2_line) flit_valid = 0;
          n_wb_withdrawn++;
        end
        wbs.delete(e);
        n_cancel++;
      end
    end
    m2_valid    = dp_wbq_valid_m1;
    m2_queued   = dp_wbq_valid_m1 && mshr_wbq_queued;
    m2_line     = dp_wbq_line_m1;
    wb_could_go = wb_could_go_now;
    if (mshr_wbdat_valid && coh_wbdat_ready) begin
      e = find_wb_txn(mshr_wbdat_txn);
      progress++;
      if (e >= 0) begin
        wbs[e].beats++;
        if (wbs[e].beats == 2) begin
          wbs[e].state = W_TRACKED;
          void'(wb_order.pop_front());
        end
      end
    end
    if (coh_wback_valid) begin
      e = find_wb_txn(coh_wback_txn);
      progress++;
      if (e < 0 || wbs[e].state != W_TRACKED) fail("test sent a WbAck early");
      else wbs.delete(e);
    end

    if (req_leaving) flit_valid = 0;
    prev_ck_valid  = mshr_compack_valid;
    prev_ck_taken  = coh_compack_ready;
  endtask

endmodule
