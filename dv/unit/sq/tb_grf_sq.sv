// ============================================================================
// tb_grf_sq.sv : store queue unit test against a reference model
// ============================================================================

module tb_grf_sq;

  import tb_grf_sq_pkg::*;

  localparam int P = GRF_LD_PORTS;
  localparam int PIPE_DEPTH = 8;
  localparam int CPL_BOUND = 200;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int MAX_ERRORS = 20;
  localparam int ROB_LIMIT = 100;
  localparam int POOL_LINES = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic         core_st_alloc_valid;
  logic [  7:0] core_st_alloc_rob;
  logic [  2:0] core_st_alloc_type;
  logic [  3:0] core_st_alloc_amo_op;
  logic         core_st_alloc_aq;
  logic         core_st_alloc_rl;
  logic [  3:0] core_st_alloc_fence_pred;
  logic [  3:0] core_st_alloc_fence_succ;
  logic         core_st_alloc_fence_tso;
  logic         core_st_issue_valid;
  logic [  4:0] core_st_issue_sq_idx;
  logic [ 43:0] core_st_issue_addr;
  logic [  1:0] core_st_issue_size;
  logic [ 63:0] core_st_issue_data;
  logic         core_st_issue_device;
  logic         core_retire_st;
  logic [  7:0] core_rob_head;
  logic         core_flush_valid;
  logic [  7:0] core_flush_rob;
  logic [P-1:0] dp_fwd_valid_s1;
  logic [ 81:0] dp_fwd_dw_addr_s1;
  logic [ 15:0] dp_fwd_mask_s1;
  logic [ 15:0] dp_fwd_ptr_s1;
  logic         dp_lkp_ready_t0;
  logic         dp_hint_valid_t2;
  logic [  4:0] dp_hint_idx_t2;
  logic         dp_hint_hit_t2;
  logic [  2:0] dp_hint_way_t2;
  logic         dp_hint_owned_t2;
  logic         dp_fill_valid;
  logic [ 37:0] dp_fill_line;
  logic [  2:0] dp_fill_way;
  logic [  1:0] dp_fill_state;
  logic         dp_lost_valid;
  logic [ 37:0] dp_lost_line;
  logic [  1:0] dp_lost_kind;
  logic         sb_cmt_ready;
  logic [  7:0] sb_ssn_oldest;
  logic         sb_ssn_any;
  logic         regs_mode_pending;
  logic         regs_en_clkgate;
  logic [  7:0] rrb_max_ptr;
  logic         rrb_max_ptr_valid;
  logic         coh_resv_ok;
  logic         atom_dev_st_open;
  logic [ 37:0] atom_line_q;
  logic         atom_sq_ready;
  logic         atom_done_valid;
  logic [  4:0] atom_done_idx;
  logic         atom_cpl_valid;
  logic [  7:0] atom_cpl_rob;
  logic [  1:0] atom_cpl_exc;
  logic [ 63:0] atom_cpl_data;
  logic         lq_rrbq_valid;
  logic [ 37:0] lq_rrbq_line;
  logic [  7:0] lq_rrbq_ptr;

  wire  [  5:0] lsu_sq_free;
  wire  [  4:0] lsu_sq_tail;
  wire  [  7:0] lsu_ssn_next;
  wire  [  7:0] sq_ssn_next;
  wire          lsu_st_cpl_valid;
  wire  [  7:0] lsu_st_cpl_rob;
  wire  [  1:0] lsu_st_cpl_exc;
  wire  [ 63:0] lsu_st_cpl_data;
  wire  [ 15:0] sq_fwd_mask_s2;
  wire  [127:0] sq_fwd_data_s2;
  wire  [P-1:0] sq_fwd_partial_s2;
  wire  [P-1:0] sq_fwd_nodata_s2;
  wire  [  9:0] sq_fwd_wait_idx_s2;
  wire  [ 15:0] sq_fwd_ssn_s2;
  wire          sq_lkp_valid_t0;
  wire  [  4:0] sq_lkp_idx_t0;
  wire  [ 37:0] sq_lkp_line_t0;
  wire  [  7:0] sq_lkp_ssn_t0;
  wire          sq_cmt_valid;
  wire          sq_cmt_fence;
  wire  [ 40:0] sq_cmt_dw_addr;
  wire  [  7:0] sq_cmt_mask;
  wire  [ 63:0] sq_cmt_data;
  wire  [  7:0] sq_cmt_ssn;
  wire          sq_cmt_hint_valid;
  wire  [  2:0] sq_cmt_way;
  wire          sq_cmt_owned;
  wire  [  7:0] sq_oldest_ssn;
  wire          sq_oldest_any;
  wire  [  7:0] sq_noaddr_ssn;
  wire          sq_noaddr_any;
  wire  [  7:0] sq_atomic_ssn;
  wire          sq_atomic_any;
  wire          sq_flush_valid;
  wire  [  7:0] sq_flush_ssn;
  wire          sq_st_issued_valid;
  wire  [ 40:0] sq_st_issued_dw_addr;
  wire  [  7:0] sq_st_issued_mask;
  wire  [  7:0] sq_st_issued_ssn;
  wire          sq_stdata_valid;
  wire  [  4:0] sq_stdata_idx;
  wire          sq_leave_valid;
  wire  [  4:0] sq_leave_idx;
  wire          sq_empty;
  wire          sq_line_busy;
  wire          sq_atom_valid;
  wire  [  4:0] sq_atom_idx;
  wire  [  2:0] sq_atom_type;
  wire  [  3:0] sq_atom_amo_op;
  wire          sq_atom_aq;
  wire          sq_atom_rl;
  wire          sq_atom_device;
  wire  [ 43:0] sq_atom_addr;
  wire  [  1:0] sq_atom_size;
  wire  [ 63:0] sq_atom_data;
  wire  [  7:0] sq_atom_ssn;
  wire  [  7:0] sq_atom_rob;
  wire          sq_cpl_atom_ready;
  wire          sq_ev_store;
  wire          sq_pwr_gated;
  wire          sq_rrbq_ok;

  grf_sq dut (.*);

  // --------------------------------------------------------------------------
  // Reference model state
  // --------------------------------------------------------------------------

  entry_t            sq         [$];
  int                m_tail;
  logic        [7:0] m_ssn_next;
  int unsigned       uid_next;
  int                cyc;
  int                errors;

  // Pulses expected a fixed number of cycles ahead, by cycle modulo PIPE_DEPTH
  typedef struct {
    logic        leave_valid;
    int          leave_idx;
    logic        stdata_valid;
    int          stdata_idx;
    logic        issued_valid;
    logic [40:0] issued_dw;
    logic [7:0]  issued_mask;
    logic [7:0]  issued_ssn;
    logic        ev_store;
    fwd_t        fwd[P];
    fwd_t        directed[P];
    logic        rrbq_valid;
    logic        rrbq_ok;
    logic        rrbq_directed;
    logic        rrbq_directed_ok;
  } ahead_t;

  ahead_t ahead[PIPE_DEPTH];

  function automatic int slot(int offset);
    return (cyc + offset) % PIPE_DEPTH;
  endfunction
  logic [7:0] dp_mask_s2[P];

  function automatic logic [63:0] byte_lanes(logic [7:0] mask);
    logic [63:0] lanes;
    for (int b = 0; b < 8; b++) lanes[b*8+:8] = {8{mask[b]}};
    return lanes;
  endfunction

  // Completions owed to the core
  typedef struct {
    int unsigned uid;
    logic [7:0]  rob;
    logic [1:0]  exc;
    logic [63:0] data;
    int          deadline;
    bit          exact;
  } cpl_t;

  cpl_t       cpl_owed         [$];

  // Window check uses the SB inputs of the previous cycle
  logic       prev_sb_any;
  logic [7:0] prev_sb_oldest;
  int         idle_count;
  logic       prev_gate_enable;

  // --------------------------------------------------------------------------
  // Core, SB, store-pipe and grf_atom models
  // --------------------------------------------------------------------------

  typedef struct {
    logic [7:0]  tag;
    bit          is_store;
    int unsigned uid;
    logic [2:0]  op;
    bit          device;
    bit          issued;
    bit          complete;
    logic [1:0]  exc;
    int          ready_at;
  } rob_t;

  rob_t       rob          [$];
  logic [7:0] rob_tag_next;

  typedef struct {
    logic [7:0] ssn;
    bit         fence;
  } sb_t;

  sb_t sb            [$];
  int  sb_hold_until;

  typedef struct {
    int due;
    int idx;
  } hint_t;

  hint_t              hint_queue     [         $];

  bit                 atom_busy;
  int unsigned        atom_uid;
  logic        [ 7:0] atom_rob;
  int                 atom_idx;
  bit                 atom_is_device;
  int                 atom_cpl_at;
  int                 atom_done_at;
  bit                 atom_cpl_sent;
  bit                 atom_done_sent;
  logic        [ 1:0] atom_exc;
  logic        [63:0] atom_data;
  logic        [37:0] atom_line;
  int                 atom_cpl_wait;

  logic        [43:0] pool           [POOL_LINES];

  // Write responses owed for device stores taken by grf_atom
  int                 dev_resp_due   [         $];
  bit                 dev_hold;
  bit                 dev_open_q;

  // --------------------------------------------------------------------------
  // Phase knobs
  // --------------------------------------------------------------------------

  typedef struct {
    string name;
    int    p_alloc;
    int    p_phantom;
    int    p_issue;
    int    p_retire;
    int    p_flush;
    int    p_fwd;
    int    p_sb_ready;
    int    p_sb_drain;
    int    p_sb_ooo;
    int    p_sb_hold;
    int    p_lkp_ready;
    int    p_fill;
    int    p_lost;
    int    p_race;
    int    p_pending;
    int    p_atom_ready;
    int    p_misalign;
    int    p_device;
    int    p_reset;
    int    p_gate_off;
    int    p_rrbq;
    int    p_resv_short;
    int    p_dev_linger;
    int    w_store;
    int    w_fence;
    int    w_amo;
    int    w_lr;
    int    w_sc;
  } knobs_t;

  knobs_t k;
  bit     pending_phase;

  // --------------------------------------------------------------------------
  // Coverage of the corner cases
  // --------------------------------------------------------------------------

  typedef enum int {
    C_FWD_FULL,
    C_FWD_MERGE,
    C_FWD_PARTIAL,
    C_FWD_ATOMIC,
    C_FWD_COMMITTED,
    C_FWD_BOTH_PIPES,
    C_WINDOW_FULL,
    C_QUEUE_FULL,
    C_CMT_HOLD,
    C_CMT_PENDING_PASS,
    C_CMT_MARKER,
    C_FENCE_QUIET,
    C_SB_BACKPRESSURE,
    C_FLUSH_SOME,
    C_FLUSH_ALL,
    C_FLUSH_ISSUE,
    C_FLUSH_RETIRE,
    C_ORPHAN,
    C_HINT,
    C_FILL_HINT,
    C_LOST_RACE,
    C_DOWNGRADE,
    C_LKP_RETRY,
    C_ATOM_OFFER,
    C_DEVICE_OFFER,
    C_DONE_BEFORE_RETIRE,
    C_CPL_CONTENTION,
    C_MISALIGN,
    C_ACCESS,
    C_GATE_CLOSED,
    C_RESET_TRAFFIC,
    C_ALLOC_AFTER_RESET,
    C_LINE_BUSY,
    C_RRBQ_OK,
    C_RRBQ_LINE,
    C_RRBQ_NOADDR,
    C_RRBQ_FENCE,
    C_RRBQ_DONE,
    C_LEAVE_RESV,
    C_FENCE_DEVICE,
    C_COUNT
  } cover_t;

  int covered[C_COUNT];

  // Lookups of the directed query scenario, with SSNs worked out by hand
  localparam int DIRECTED_LOOKUPS = 8;
  bit         lkp_directed    [DIRECTED_LOOKUPS];
  int         lkp_directed_idx[DIRECTED_LOOKUPS];
  logic [7:0] lkp_directed_ssn[DIRECTED_LOOKUPS];

  // --------------------------------------------------------------------------
  // Error reporting
  // --------------------------------------------------------------------------

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cyc, text);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  function automatic int find_idx(int idx);
    foreach (sq[position]) if (sq[position].idx == idx) return position;
    return -1;
  endfunction

  function automatic int find_uid(int unsigned uid);
    foreach (sq[position]) if (sq[position].uid == uid) return position;
    return -1;
  endfunction

  function automatic int next_idx(int idx);
    return (idx == N - 1) ? 0 : idx + 1;
  endfunction

  function automatic logic [37:0] line_of(logic [43:0] addr);
    return addr[43:6];
  endfunction

  // --------------------------------------------------------------------------
  // Model views of the current state
  // --------------------------------------------------------------------------

  // A fence with O in its predecessor set waits at the head while a device
  // store awaits its write response
  function automatic bit fence_held(entry_t e);
    return e.op == GRF_SOP_FENCE && e.pred_o && atom_dev_st_open;
  endfunction

  function automatic bit entry_complete(int position);
    entry_t e = sq[position];
    if (position == 0 && e.op == GRF_SOP_FENCE) return !fence_held(e);
    if (is_atomic(e.op) && e.done) return 1;
    if (e.op == GRF_SOP_STORE && e.device && e.taken) return 1;
    return 0;
  endfunction

  // The SQ takes the RRB's youngest pointer a cycle late
  bit         max_ptr_valid_q;
  logic [7:0] max_ptr_q;

  function automatic bit cmt_hold();
    if (!regs_mode_pending) return 0;
    if (sq.size() == 0) return 0;
    return !(max_ptr_valid_q && ssn_at_or_before(sq[0].ssn, max_ptr_q));
  endfunction

  function automatic bit cmt_offer();
    entry_t h;
    if (sq.size() == 0) return 0;
    h = sq[0];
    if (!h.committed) return 0;
    if (!(plain_store(h) || (h.op == GRF_SOP_FENCE && h.marker && coh_resv_ok && !fence_held(h))))
      return 0;
    return !cmt_hold();
  endfunction

  // The SQ applies a flush one cycle after the port
  bit flush_q;
  logic [7:0] flush_rob_q;
  bit flushed_last;

  // The SQ acts on a store issue one cycle after the port. An issue given in
  // the apply cycle of a flush may find its entry removed by then.
  typedef struct {
    bit          valid;
    bit          late_ok;
    logic [4:0]  idx;
    logic [43:0] addr;
    logic [1:0]  size;
    logic [63:0] data;
    bit          device;
  } issue_t;

  issue_t issue_q;

  function automatic bit atom_offer();
    entry_t h;
    if (sq.size() == 0 || flush_q) return 0;
    h = sq[0];
    if (h.taken || !h.issued || h.exc != GRF_EXC_NONE) return 0;
    if (is_atomic(h.op) && h.rob == core_rob_head) return 1;
    return h.op == GRF_SOP_STORE && h.device && h.committed;
  endfunction

  // Address rule: every incomplete store-type op at or before the pointer
  // must have an address on a smaller line. Fences have no address and are
  // passed; ops already performed are complete.
  function automatic bit rrbq_expect(logic [37:0] line, logic [7:0] ptr, bit count_cover);
    bit ok = 1;
    foreach (sq[position]) begin
      entry_t e = sq[position];
      if (!ssn_at_or_before(e.ssn, ptr)) continue;
      if (e.op == GRF_SOP_FENCE) begin
        if (count_cover) covered[C_RRBQ_FENCE]++;
        continue;
      end
      if (entry_complete(position)) begin
        if (count_cover && e.issued && line_of(e.addr) >= line) covered[C_RRBQ_DONE]++;
        continue;
      end
      if (!e.issued) begin
        if (count_cover) covered[C_RRBQ_NOADDR]++;
        ok = 0;
      end else if (line_of(e.addr) >= line) begin
        if (count_cover) covered[C_RRBQ_LINE]++;
        ok = 0;
      end
    end
    return ok;
  endfunction

  // --------------------------------------------------------------------------
  // Checks of one cycle's outputs against the model
  // --------------------------------------------------------------------------

  task automatic check_state();
    int count = sq.size();
    int expect_free;
    int oldest = -1;
    int noaddr = -1;
    int atomic = -1;
    int lookup = -1;
    logic [7:0] used;
    bit busy = 0;

    // Allocation counts
    if (lsu_sq_tail !== 5'(m_tail)) fail($sformatf("tail %0d, model %0d", lsu_sq_tail, m_tail));
    if (lsu_ssn_next !== m_ssn_next || sq_ssn_next !== m_ssn_next)
      fail($sformatf("ssn_next %0d, model %0d", lsu_ssn_next, m_ssn_next));
    used = m_ssn_next - prev_sb_oldest;
    expect_free = (prev_sb_any && int'(used) >= SSN_WINDOW) ? 0 : N - count;
    if (int'(lsu_sq_free) != expect_free)
      fail($sformatf("free %0d, model %0d (count %0d)", lsu_sq_free, expect_free, count));
    if (expect_free == 0 && count < N) covered[C_WINDOW_FULL]++;
    if (count == N) covered[C_QUEUE_FULL]++;
    if (sq_empty !== (count == 0)) fail("sq_empty wrong");

    // Status
    foreach (sq[position]) begin
      if (oldest < 0 && !entry_complete(position)) oldest = position;
      if (noaddr < 0 && !sq[position].issued && sq[position].op != GRF_SOP_FENCE) noaddr = position;
      if (atomic < 0 && ((is_atomic(sq[position].op) && !sq[position].done) || sq[position].pred_o))
        atomic = position;
      if (lookup < 0 && sq[position].lkp_need) lookup = position;
      if (plain_store(
              sq[position]
          ) && sq[position].committed && line_of(
              sq[position].addr
          ) == atom_line_q)
        busy = 1;
    end
    if (sq_oldest_any !== (oldest >= 0) || (oldest >= 0 && sq_oldest_ssn !== sq[oldest].ssn))
      fail($sformatf(
           "oldest %0b/%0d, model %0b/%0d",
           sq_oldest_any,
           sq_oldest_ssn,
           oldest >= 0,
           oldest >= 0 ? sq[oldest].ssn : 0
           ));
    if (sq_noaddr_any !== (noaddr >= 0) || (noaddr >= 0 && sq_noaddr_ssn !== sq[noaddr].ssn))
      fail("noaddr status wrong");
    if (sq_atomic_any !== (atomic >= 0) || (atomic >= 0 && sq_atomic_ssn !== sq[atomic].ssn))
      fail("atomic status wrong");
    if (sq_line_busy !== busy) fail($sformatf("line busy %0b, model %0b", sq_line_busy, busy));
    if (count > 0 && fence_held(sq[0])) covered[C_FENCE_DEVICE]++;
    if (busy) covered[C_LINE_BUSY]++;

    // Store-pipe lookup request
    if (sq_lkp_valid_t0 !== (lookup >= 0)) fail("lookup valid wrong");
    else if (lookup >= 0) begin
      if (sq_lkp_idx_t0 !== 5'(sq[lookup].idx) || sq_lkp_line_t0 !== line_of(sq[lookup].addr))
        fail($sformatf("lookup idx %0d, model %0d", sq_lkp_idx_t0, sq[lookup].idx));
      if (sq_lkp_ssn_t0 !== sq[lookup].ssn)
        fail($sformatf("lookup ssn %0d, model %0d", sq_lkp_ssn_t0, sq[lookup].ssn));
      for (int op = 0; op < DIRECTED_LOOKUPS; op++) begin
        if (lkp_directed[op] && sq_lkp_idx_t0 === 5'(lkp_directed_idx[op]) &&
            sq_lkp_ssn_t0 !== lkp_directed_ssn[op])
          fail($sformatf(
               "directed lookup of op %0d: ssn %0d, expected %0d",
               op,
               sq_lkp_ssn_t0,
               lkp_directed_ssn[op]
               ));
      end
      if (!dp_lkp_ready_t0) covered[C_LKP_RETRY]++;
    end

    // Offers to grf_atom
    if (sq_atom_valid !== atom_offer())
      fail($sformatf("atom offer %0b, model %0b", sq_atom_valid, atom_offer()));
    else if (sq_atom_valid) begin
      entry_t h = sq[0];
      logic [63:0] low_mask = (h.size == GRF_SIZE_D) ? '1 : (64'd1 << (8 * size_bytes(h.size))) - 1;
      if (sq_atom_idx !== 5'(h.idx) || sq_atom_type !== h.op || sq_atom_amo_op !== h.amo_op ||
          sq_atom_aq !== h.aq || sq_atom_rl !== h.rl || sq_atom_device !== h.device ||
          sq_atom_addr !== h.addr || sq_atom_size !== h.size || sq_atom_ssn !== h.ssn ||
          sq_atom_rob !== h.rob)
        fail("atom offer fields wrong");
      if (h.has_data && ((sq_atom_data ^ h.data) & low_mask) != 0)
        fail($sformatf("atom data %h, model %h", sq_atom_data, h.data));
      if (h.device) covered[C_DEVICE_OFFER]++;
      else covered[C_ATOM_OFFER]++;
    end

    // Commit offer (fields are checked after this cycle's broadcasts)
    if (sq_cmt_valid !== cmt_offer())
      fail($sformatf("commit offer %0b, model %0b", sq_cmt_valid, cmt_offer()));
    if (sq.size() > 0 && sq[0].committed && plain_store(sq[0]) && cmt_hold()) covered[C_CMT_HOLD]++;
    if (sq_cmt_valid && regs_mode_pending) covered[C_CMT_PENDING_PASS]++;
    if (sq_cmt_valid && !sb_cmt_ready) covered[C_SB_BACKPRESSURE]++;

    // Clock gate status, registered
    if (sq_pwr_gated !== !prev_gate_enable) fail("clock gate status wrong");
    if (sq_pwr_gated) covered[C_GATE_CLOSED]++;
  endtask

  task automatic check_pulses();
    ahead_t a = ahead[slot(0)];
    if (sq_leave_valid !== a.leave_valid || (a.leave_valid && sq_leave_idx !== 5'(a.leave_idx)))
      fail($sformatf(
           "leave %0b/%0d, model %0b/%0d", sq_leave_valid, sq_leave_idx, a.leave_valid, a.leave_idx
           ));
    if (sq_stdata_valid !== a.stdata_valid ||
        (a.stdata_valid && sq_stdata_idx !== 5'(a.stdata_idx)))
      fail("stdata pulse wrong");
    if (sq_st_issued_valid !== a.issued_valid ||
        (a.issued_valid && (sq_st_issued_dw_addr !== a.issued_dw ||
                            sq_st_issued_mask !== a.issued_mask ||
                            sq_st_issued_ssn !== a.issued_ssn)))
      fail("st_issued pulse wrong");
    if (sq_ev_store !== a.ev_store) fail("store event wrong");
    if (sq_rrbq_ok !== (a.rrbq_valid && a.rrbq_ok))
      fail($sformatf("rrbq ok %0b, model %0b", sq_rrbq_ok, a.rrbq_valid && a.rrbq_ok));
    if (a.rrbq_directed && sq_rrbq_ok !== a.rrbq_directed_ok)
      fail($sformatf("directed query: ok %0b, expected %0b", sq_rrbq_ok, a.rrbq_directed_ok));

    for (int p = 0; p < P; p++) begin
      fwd_t f = a.fwd[p];
      fwd_t d = a.directed[p];
      logic [7:0] mask = sq_fwd_mask_s2[p*8+:8];
      logic [63:0] data = sq_fwd_data_s2[p*64+:64];
      if (!f.valid) begin
        if (mask != 0 || sq_fwd_partial_s2[p] || sq_fwd_nodata_s2[p])
          fail($sformatf("pipe %0d forwards without a lookup", p));
        continue;
      end
      if (mask !== f.mask || sq_fwd_partial_s2[p] !== f.partial || sq_fwd_nodata_s2[p] !== f.nodata)
        fail($sformatf(
             "pipe %0d fwd mask %h partial %0b nodata %0b, model %h %0b %0b",
             p,
             mask,
             sq_fwd_partial_s2[p],
             sq_fwd_nodata_s2[p],
             f.mask,
             f.partial,
             f.nodata
             ));
      for (int b = 0; b < 8; b++) begin
        if (f.mask[b] && data[b*8+:8] !== f.data[b*8+:8])
          fail($sformatf("pipe %0d fwd byte %0d %h, model %h", p, b, data[b*8+:8], f.data[b*8+:8]));
      end
      if ((f.partial || f.nodata) && int'(sq_fwd_wait_idx_s2[p*5+:5]) != f.wait_idx)
        fail($sformatf("pipe %0d wait idx %0d, model %0d", p, sq_fwd_wait_idx_s2[p*5+:5], f.wait_idx
             ));
      if (f.mask != 0 && sq_fwd_ssn_s2[p*8+:8] !== f.ssn)
        fail($sformatf("pipe %0d fwd ssn %0d, model %0d", p, sq_fwd_ssn_s2[p*8+:8], f.ssn));

      // Hand-computed expectations of the directed lookups
      if (d.valid) begin
        if (mask !== d.mask || sq_fwd_partial_s2[p] !== d.partial ||
            (d.mask != 0 && (data & byte_lanes(
                d.mask
            )) !== d.data) || (d.partial && int'(sq_fwd_wait_idx_s2[p*5+:5]) != d.wait_idx) ||
                (d.mask != 0 && sq_fwd_ssn_s2[p*8+:8] !== d.ssn))
          fail($sformatf(
               "directed lookup on pipe %0d: mask %h data %h partial %0b",
               p,
               mask,
               data,
               sq_fwd_partial_s2[p]
               ));
      end

      if (f.mask != 0 && f.mask == dp_mask_s2[p]) covered[C_FWD_FULL]++;
      if (f.partial && !f.nodata && f.mask == 0) covered[C_FWD_PARTIAL]++;
      if (f.valid && p == 1 && a.fwd[0].valid && a.fwd[0].mask != 0 && f.mask != 0)
        covered[C_FWD_BOTH_PIPES]++;
    end
  endtask


  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------

  task automatic owe_cpl(int unsigned uid, logic [7:0] rob_tag, logic [1:0] exc, logic [63:0] data,
                         int bound, bit exact);
    cpl_t c;
    c.uid = uid;
    c.rob = rob_tag;
    c.exc = exc;
    c.data = data;
    c.deadline = cyc + bound;
    c.exact = exact;
    cpl_owed.push_back(c);
  endtask

  task automatic mark_rob_complete(int unsigned uid, logic [1:0] exc);
    foreach (rob[position]) begin
      if (rob[position].is_store && rob[position].uid == uid) begin
        rob[position].complete = 1;
        rob[position].exc = exc;
      end
    end
  endtask

  task automatic check_cpl();
    if (lsu_st_cpl_valid) begin
      int found = -1;
      foreach (cpl_owed[position]) begin
        if (found < 0 && cpl_owed[position].rob == lsu_st_cpl_rob) found = position;
      end
      if (found < 0) fail($sformatf("completion for rob %0d not owed", lsu_st_cpl_rob));
      else begin
        cpl_t c = cpl_owed[found];
        if (lsu_st_cpl_exc !== c.exc)
          fail($sformatf("completion exc %0d, model %0d", lsu_st_cpl_exc, c.exc));
        if (c.exact && lsu_st_cpl_data !== c.data) fail("atom completion data wrong");
        if (!c.exact && lsu_st_cpl_data !== 64'd0) fail("store completion data not zero");
        mark_rob_complete(c.uid, c.exc);
        cpl_owed.delete(found);
      end
    end
    foreach (cpl_owed[position]) begin
      if (cpl_owed[position].deadline < cyc)
        fail($sformatf("completion for rob %0d missing", cpl_owed[position].rob));
    end
    for (int position = cpl_owed.size() - 1; position >= 0; position--) begin
      if (cpl_owed[position].deadline < cyc) cpl_owed.delete(position);
    end

    // Completions handed over by grf_atom must come out next cycle
    if (atom_cpl_valid && sq_cpl_atom_ready) begin
      owe_cpl(atom_uid, atom_cpl_rob, atom_cpl_exc, atom_cpl_data, 1, 1);
      atom_cpl_sent = 1;
    end
    if (atom_cpl_valid && !sq_cpl_atom_ready) covered[C_CPL_CONTENTION]++;
  endtask

  // --------------------------------------------------------------------------
  // Model update at the clock edge
  // --------------------------------------------------------------------------

  task automatic apply_broadcasts();
    // Lookup sent to the store pipe
    if (sq_lkp_valid_t0 && dp_lkp_ready_t0) begin
      int position = find_idx(int'(sq_lkp_idx_t0));
      hint_t h;
      if (position >= 0) begin
        sq[position].lkp_need = 0;
        sq[position].lkp_inflight = 1;
      end
      h.due = cyc + 2;
      h.idx = int'(sq_lkp_idx_t0);
      hint_queue.push_back(h);
    end

    // Hint, then fill, then loss: the clear wins
    if (dp_hint_valid_t2) begin
      int position = find_idx(int'(dp_hint_idx_t2));
      if (position >= 0 && sq[position].lkp_inflight) begin
        sq[position].lkp_inflight = 0;
        sq[position].hint_hit = dp_hint_hit_t2;
        sq[position].hint_way = dp_hint_way_t2;
        sq[position].hint_owned = dp_hint_hit_t2 & dp_hint_owned_t2;
        covered[C_HINT]++;
      end
    end
    foreach (sq[position]) begin
      if (!plain_store(sq[position])) continue;
      if (dp_fill_valid && dp_fill_state inside {GRF_MESI_E, GRF_MESI_M} && line_of(
              sq[position].addr
          ) == dp_fill_line) begin
        sq[position].hint_hit   = 1;
        sq[position].hint_way   = dp_fill_way;
        sq[position].hint_owned = 1;
        covered[C_FILL_HINT]++;
      end
      if (dp_lost_valid && line_of(sq[position].addr) == dp_lost_line) begin
        if ((dp_hint_valid_t2 && int'(dp_hint_idx_t2) == sq[position].idx) ||
            (dp_fill_valid && dp_fill_line == dp_lost_line))
          covered[C_LOST_RACE]++;
        sq[position].hint_owned = 0;
        if (dp_lost_kind != 2'd2) sq[position].hint_hit = 0;
        else covered[C_DOWNGRADE]++;
      end
    end
  endtask

  task automatic check_commit_fields();
    entry_t h;
    if (!sq_cmt_valid || !cmt_offer()) return;
    h = sq[0];
    if (h.op == GRF_SOP_FENCE) begin
      if (!sq_cmt_fence || sq_cmt_ssn !== h.ssn || sq_cmt_mask !== 8'd0)
        fail("fence marker fields wrong");
      covered[C_CMT_MARKER]++;
    end else begin
      logic [63:0] lanes = h.data << (8 * int'(h.addr[2:0]));
      if (sq_cmt_fence || sq_cmt_dw_addr !== h.addr[43:3] || sq_cmt_mask !== h.mask ||
          sq_cmt_ssn !== h.ssn || ((sq_cmt_data ^ lanes) & byte_lanes(
              h.mask
          )) != 0)
        fail($sformatf(
             "commit fields: ssn %0d mask %h, model %0d %h", sq_cmt_ssn, sq_cmt_mask, h.ssn, h.mask
             ));
      if (sq_cmt_hint_valid !== h.hint_hit || sq_cmt_owned !== h.hint_owned ||
          (h.hint_hit && sq_cmt_way !== h.hint_way))
        fail($sformatf(
             "commit hint %0b/%0d/%0b, model %0b/%0d/%0b",
             sq_cmt_hint_valid,
             sq_cmt_way,
             sq_cmt_owned,
             h.hint_hit,
             h.hint_way,
             h.hint_owned
             ));
    end
  endtask

  task automatic update_model();
    bit leave = 0;
    int head_idx;
    bit any_removed = 0;
    int first_removed = -1;

    // The address-rule query sees the state at the start of the cycle
    ahead[slot(1)].rrbq_valid = lq_rrbq_valid;
    ahead[slot(1)].rrbq_ok = 0;
    if (lq_rrbq_valid) begin
      ahead[slot(1)].rrbq_ok = rrbq_expect(lq_rrbq_line, lq_rrbq_ptr, 1);
      if (ahead[slot(1)].rrbq_ok && sq.size() > 0 && ssn_at_or_before(sq[0].ssn, lq_rrbq_ptr))
        covered[C_RRBQ_OK]++;
    end

    // Forwarding lookups see the state at the start of the cycle
    for (int p = 0; p < P; p++) begin
      ahead[slot(1)].fwd[p].valid = 0;
      if (dp_fwd_valid_s1[p]) begin
        fwd_t f = forward(
            sq, dp_fwd_dw_addr_s1[p*41+:41], dp_fwd_mask_s1[p*8+:8], dp_fwd_ptr_s1[p*8+:8]
        );
        ahead[slot(1)].fwd[p] = f;
        dp_mask_s2[p] = dp_fwd_mask_s1[p*8+:8];
        if (f.mask != 0) begin
          int sources = 0;
          foreach (sq[position]) begin
            if (writes_cache(
                    sq[position]
                ) && sq[position].addr[43:3] == dp_fwd_dw_addr_s1[p*41+:41] &&
                    (sq[position].mask & f.mask) != 0 && ssn_at_or_before(
                    sq[position].ssn, dp_fwd_ptr_s1[p*8+:8]
                )) begin
              sources++;
              if (sq[position].committed) covered[C_FWD_COMMITTED]++;
            end
          end
          if (sources > 1) covered[C_FWD_MERGE]++;
        end
        if (f.partial) begin
          foreach (sq[position]) begin
            if (sq[position].idx == f.wait_idx && sq[position].op != GRF_SOP_STORE)
              covered[C_FWD_ATOMIC]++;
          end
        end
      end
    end

    check_commit_fields();
    apply_broadcasts();

    // grf_atom takes the head, and finishes ops
    if (sq_atom_valid && atom_sq_ready && atom_offer()) begin
      sq[0].taken = 1;
      atom_busy = 1;
      atom_uid = sq[0].uid;
      atom_rob = sq[0].rob;
      atom_idx = sq[0].idx;
      atom_is_device = sq[0].device;
      atom_cpl_at = cyc + range(1, 6);
      atom_done_at = cyc + range(1, 9);
      atom_cpl_sent = atom_is_device;
      atom_done_sent = 0;
      atom_exc = chance(12) ? GRF_EXC_ACCESS : GRF_EXC_NONE;
      atom_data = rnd64();
      atom_line = line_of(sq[0].addr);
      atom_cpl_wait = 0;
      if (atom_is_device) dev_resp_due.push_back(cyc + range(2, 40));
    end
    if (atom_done_valid) begin
      int position = find_idx(int'(atom_done_idx));
      if (position >= 0) begin
        sq[position].done = 1;
        if (!sq[position].committed) covered[C_DONE_BEFORE_RETIRE]++;
      end
      atom_done_sent = 1;
    end

    // Leaving at the head, with the committed state of the cycle's start
    if (sq.size() > 0) begin
      entry_t h = sq[0];
      head_idx = h.idx;
      if (cmt_offer() && sb_cmt_ready) begin
        sb_t s;
        s.ssn   = h.ssn;
        s.fence = (h.op == GRF_SOP_FENCE);
        sb.push_back(s);
        leave = 1;
      end else if (h.committed && ((h.op == GRF_SOP_FENCE && !h.marker && !fence_held(h)) ||
                                   (h.op != GRF_SOP_FENCE && h.exc != GRF_EXC_NONE))) begin
        leave = coh_resv_ok;
        if (h.op == GRF_SOP_FENCE && leave) covered[C_FENCE_QUIET]++;
        if (!leave) covered[C_LEAVE_RESV]++;
      end else if (h.taken && h.committed && h.done) begin
        leave = coh_resv_ok;
        if (!leave) covered[C_LEAVE_RESV]++;
      end
    end
    ahead[slot(2)].leave_valid = leave;
    ahead[slot(2)].leave_idx   = leave ? head_idx : 0;
    if (leave) void'(sq.pop_front());

    // Retire
    ahead[slot(1)].ev_store = 0;
    if (core_retire_st) begin
      int position = -1;
      foreach (sq[index]) if (position < 0 && !sq[index].committed) position = index;
      if (position < 0) fail("retire with nothing to commit");
      else begin
        sq[position].committed  = 1;
        ahead[slot(1)].ev_store = (sq[position].op == GRF_SOP_STORE);
      end
    end

    // Flush cover, before the issue so that a removed issue sends no pulse
    if (flush_q) begin
      foreach (sq[position]) begin
        logic [7:0] distance = sq[position].rob - flush_rob_q;
        if (!sq[position].committed && !distance[7]) begin
          if (sq[position].taken) begin
            sq[position].committed = 1;
            covered[C_ORPHAN]++;
          end else if (first_removed < 0) begin
            first_removed = position;
          end
        end
      end
      any_removed = (first_removed >= 0);
      if (sq_flush_valid !== any_removed ||
          (any_removed && sq_flush_ssn !== sq[first_removed].ssn - 8'd1))
        fail($sformatf(
             "flush %0b/%0d, model %0b/%0d",
             sq_flush_valid,
             sq_flush_ssn,
             any_removed,
             any_removed ? sq[first_removed].ssn - 8'd1 : 0
             ));
      if (any_removed && first_removed == 0) covered[C_FLUSH_ALL]++;
      else if (any_removed) covered[C_FLUSH_SOME]++;
      if (core_retire_st && any_removed) covered[C_FLUSH_RETIRE]++;
    end else if (sq_flush_valid) begin
      fail("flush output without a flush");
    end

    // Issue
    ahead[slot(1)].issued_valid = 0;
    ahead[slot(2)].stdata_valid = 0;
    if (issue_q.valid) begin
      int position = find_idx(int'(issue_q.idx));
      if (position < 0 && issue_q.late_ok) covered[C_FLUSH_ISSUE]++;
      else if (position < 0 || sq[position].issued) fail("issue to a free or issued entry");
      else begin
        entry_t e = sq[position];
        bit removed = any_removed && position >= first_removed;
        e.issued = 1;
        e.addr = issue_q.addr;
        e.size = issue_q.size;
        e.mask = byte_mask(issue_q.addr, issue_q.size);
        e.data = issue_q.data;
        e.device = issue_q.device;
        e.exc = access_exc(e.op, e.addr, e.size, e.device);
        e.has_data = (e.exc == GRF_EXC_NONE) && (e.op != GRF_SOP_LR);
        e.lkp_need = plain_store(e);
        sq[position] = e;
        if (e.exc == GRF_EXC_MISALIGN) covered[C_MISALIGN]++;
        if (e.exc == GRF_EXC_ACCESS) covered[C_ACCESS]++;
        if (removed) covered[C_FLUSH_ISSUE]++;
        if (e.op == GRF_SOP_STORE || e.exc != GRF_EXC_NONE)
          owe_cpl(e.uid, e.rob, e.exc, 64'd0, CPL_BOUND, 0);
        if (!removed && writes_cache(e)) begin
          ahead[slot(1)].issued_valid = 1;
          ahead[slot(1)].issued_dw = e.addr[43:3];
          ahead[slot(1)].issued_mask = e.mask;
          ahead[slot(1)].issued_ssn = e.ssn;
        end
        if (!removed && e.has_data) begin
          ahead[slot(2)].stdata_valid = 1;
          ahead[slot(2)].stdata_idx   = e.idx;
        end
      end
    end

    // Flush removal
    if (any_removed) begin
      m_tail = sq[first_removed].idx;
      m_ssn_next = sq[first_removed].ssn;
      while (sq.size() > first_removed) begin
        entry_t e = sq.pop_back();
        for (int index = cpl_owed.size() - 1; index >= 0; index--) begin
          if (cpl_owed[index].uid == e.uid && !cpl_owed[index].exact) cpl_owed.delete(index);
        end
      end
    end

    // Allocation
    if (core_st_alloc_valid) begin
      entry_t e;
      e = '{default: '0};
      e.uid = uid_next - 1;
      e.idx = m_tail;
      e.op = core_st_alloc_type;
      e.rob = core_st_alloc_rob;
      e.ssn = m_ssn_next;
      e.amo_op = core_st_alloc_amo_op;
      e.aq = core_st_alloc_aq;
      e.rl = core_st_alloc_rl;
      e.marker = (e.op == GRF_SOP_FENCE) &&
          (core_st_alloc_fence_tso ||
           (core_st_alloc_fence_pred[GRF_FENCE_W] && core_st_alloc_fence_succ[GRF_FENCE_W]));
      e.pred_o = (e.op == GRF_SOP_FENCE) && core_st_alloc_fence_pred[GRF_FENCE_O];
      sq.push_back(e);
      m_tail = next_idx(m_tail);
      m_ssn_next++;
      if (e.op == GRF_SOP_FENCE) owe_cpl(e.uid, e.rob, GRF_EXC_NONE, 64'd0, CPL_BOUND, 0);
    end

    // Clock gate: closes after the idle limit with no issue
    prev_gate_enable = issue_q.valid || idle_count < GRF_IDLE_GATE_CYCLES || !regs_en_clkgate;
    if (issue_q.valid) idle_count = 0;
    else if (idle_count < GRF_IDLE_GATE_CYCLES) idle_count++;

    issue_q.valid   = core_st_issue_valid;
    issue_q.late_ok = flush_q;
    issue_q.idx     = core_st_issue_sq_idx;
    issue_q.addr    = core_st_issue_addr;
    issue_q.size    = core_st_issue_size;
    issue_q.data    = core_st_issue_data;
    issue_q.device  = core_st_issue_device;
    max_ptr_valid_q = rrb_max_ptr_valid;
    max_ptr_q       = rrb_max_ptr;

    prev_sb_any = sb_ssn_any;
    prev_sb_oldest = sb_ssn_oldest;
    flush_q = core_flush_valid;
    flush_rob_q = core_flush_rob;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus for the next cycle
  // --------------------------------------------------------------------------

  task automatic drive_idle();
    core_st_alloc_valid = 0;
    core_st_alloc_rob = '0;
    core_st_alloc_type = '0;
    core_st_alloc_amo_op = '0;
    core_st_alloc_aq = 0;
    core_st_alloc_rl = 0;
    core_st_alloc_fence_pred = '0;
    core_st_alloc_fence_succ = '0;
    core_st_alloc_fence_tso = 0;
    core_st_issue_valid = 0;
    core_st_issue_sq_idx = '0;
    core_st_issue_addr = '0;
    core_st_issue_size = '0;
    core_st_issue_data = '0;
    core_st_issue_device = 0;
    core_retire_st = 0;
    core_rob_head = rob_tag_next;
    core_flush_valid = 0;
    core_flush_rob = '0;
    dp_fwd_valid_s1 = '0;
    dp_fwd_dw_addr_s1 = '0;
    dp_fwd_mask_s1 = '0;
    dp_fwd_ptr_s1 = '0;
    dp_lkp_ready_t0 = 0;
    dp_hint_valid_t2 = 0;
    dp_hint_idx_t2 = '0;
    dp_hint_hit_t2 = 0;
    dp_hint_way_t2 = '0;
    dp_hint_owned_t2 = 0;
    dp_fill_valid = 0;
    dp_fill_line = '0;
    dp_fill_way = '0;
    dp_fill_state = '0;
    dp_lost_valid = 0;
    dp_lost_line = '0;
    dp_lost_kind = '0;
    sb_cmt_ready = 0;
    sb_ssn_oldest = '0;
    sb_ssn_any = 0;
    regs_mode_pending = 0;
    regs_en_clkgate = 1;
    rrb_max_ptr = '0;
    rrb_max_ptr_valid = 0;
    coh_resv_ok = 1;
    atom_dev_st_open = 0;
    atom_line_q = '0;
    atom_sq_ready = 0;
    atom_done_valid = 0;
    atom_done_idx = '0;
    atom_cpl_valid = 0;
    atom_cpl_rob = '0;
    atom_cpl_exc = '0;
    atom_cpl_data = '0;
    lq_rrbq_valid = 0;
    lq_rrbq_line = '0;
    lq_rrbq_ptr = '0;
  endtask

  function automatic logic [43:0] pick_addr(logic [1:0] size, bit aligned);
    logic [43:0] addr = pool[range(0, POOL_LINES-1)];
    int bytes = size_bytes(size);
    addr[5:3] = 3'(chance(60) ? range(0, 1) : range(0, 7));
    if (aligned) addr[2:0] = 3'((range(0, 7) / bytes) * bytes);
    else addr[2:0] = 3'(range(0, 7));
    return addr;
  endfunction

  function automatic logic [37:0] pick_line();
    int candidates[$];
    foreach (sq[position]) if (plain_store(sq[position])) candidates.push_back(position);
    if (candidates.size() > 0 && chance(75))
      return line_of(sq[candidates[range(0, candidates.size()-1)]].addr);
    return line_of(pool[range(0, POOL_LINES-1)]);
  endfunction

  // Directed script: ops of the forwarding scenario and their lookups
  typedef enum int {
    S_ALLOC,
    S_ISSUE,
    S_LOOKUP,
    S_QUERY,
    S_WAIT
  } step_kind_t;

  typedef struct {
    step_kind_t  kind;
    int          op_number;
    logic [2:0]  op;
    logic [43:0] addr;
    logic [1:0]  size;
    logic [63:0] data;
    int          pipe;
    logic [43:0] load_addr;
    logic [7:0]  load_mask;
    int          ptr_op;          // lookup pointer: SSN of this op, or the one before op 0 if -1
    logic [7:0]  expect_mask;
    logic [63:0] expect_data;
    bit          expect_partial;
    int          expect_wait_op;
    int          expect_ssn_op;
    logic [37:0] query_line;
    bit          expect_ok;
    logic [3:0]  pred;
    logic [3:0]  succ;
    bit          device;
  } step_t;

  step_t script[$];

  function automatic step_t blank_step(step_kind_t kind);
    step_t step;
    step.kind = kind;
    step.op_number = 0;
    step.op = GRF_SOP_STORE;
    step.addr = '0;
    step.size = GRF_SIZE_B;
    step.data = '0;
    step.pipe = 0;
    step.load_addr = '0;
    step.load_mask = '0;
    step.ptr_op = 0;
    step.expect_mask = '0;
    step.expect_data = '0;
    step.expect_partial = 0;
    step.expect_wait_op = -1;
    step.expect_ssn_op = -1;
    step.query_line = '0;
    step.expect_ok = 0;
    step.pred = '0;
    step.succ = '0;
    step.device = 0;
    return step;
  endfunction
  int unsigned script_uid[8];

  task automatic drive_core(output bit flushing);
    int phantoms;
    bit after_flush;
    after_flush = flushed_last;
    flushing = 0;

    // Phantom loads retire when ready, then the head store-type op
    while (rob.size() > 0 && !rob[0].is_store && rob[0].ready_at <= cyc) void'(rob.pop_front());
    core_rob_head = (rob.size() > 0) ? rob[0].tag : rob_tag_next;
    // The core gives no second flush and allocates nothing in the cycle
    // that applies a flush, so an exception waits for the next cycle.
    if (rob.size() > 0 && rob[0].is_store && rob[0].complete) begin
      if (rob[0].exc != GRF_EXC_NONE) begin
        if (!after_flush) begin
          // The core takes the exception: flush from the faulting op
          flushing = 1;
          core_flush_valid = 1;
          core_flush_rob = rob[0].tag;
          rob_tag_next = rob[0].tag;
          rob.delete();
        end
      end else if (chance(k.p_retire)) begin
        core_retire_st = 1;
        void'(rob.pop_front());
      end
    end

    // Random flush of unretired ops, never of an op grf_atom holds
    if (!flushing && !after_flush && rob.size() > 0 && chance(k.p_flush) && script.size() == 0) begin
      int first = 0;
      int position;
      if (rob[0].is_store && find_uid(rob[0].uid) >= 0 && sq[find_uid(rob[0].uid)].taken) first = 1;
      if (first < rob.size()) begin
        position = range(first, rob.size() - 1);
        flushing = 1;
        core_flush_valid = 1;
        core_flush_rob = rob[position].tag;
        rob_tag_next = rob[position].tag;
        while (rob.size() > position) void'(rob.pop_back());
      end
    end

    // Allocation
    if (!flushing && !after_flush && rob.size() < ROB_LIMIT) begin
      phantoms = chance(k.p_phantom) ? range(1, 2) : 0;
      for (int index = 0; index < phantoms; index++) begin
        rob_t r = '{default: '0};
        r.tag = rob_tag_next++;
        r.ready_at = cyc + range(1, 20);
        rob.push_back(r);
      end
      if (lsu_sq_free != 0 && (script.size() > 0 ? script[0].kind == S_ALLOC : chance(
              k.p_alloc
          ))) begin
        rob_t  r = '{default: '0};
        int    weight = range(1, k.w_store + k.w_fence + k.w_amo + k.w_lr + k.w_sc);
        bit    scripted = script.size() > 0;
        step_t step;
        r.tag = rob_tag_next++;
        r.is_store = 1;
        r.uid = uid_next++;
        if (weight <= k.w_store) r.op = GRF_SOP_STORE;
        else if (weight <= k.w_store + k.w_fence) r.op = GRF_SOP_FENCE;
        else if (weight <= k.w_store + k.w_fence + k.w_amo) r.op = GRF_SOP_AMO;
        else if (weight <= k.w_store + k.w_fence + k.w_amo + k.w_lr) r.op = GRF_SOP_LR;
        else r.op = GRF_SOP_SC;
        r.device = chance(k.p_device);
        if (scripted) begin
          step = script.pop_front();
          r.op = step.op;
          r.device = step.device;
          script_uid[step.op_number] = r.uid;
        end
        rob.push_back(r);
        core_st_alloc_valid = 1;
        core_st_alloc_rob = r.tag;
        core_st_alloc_type = r.op;
        core_st_alloc_amo_op = 4'(range(0, 8));
        core_st_alloc_aq = chance(30);
        core_st_alloc_rl = chance(30);
        core_st_alloc_fence_pred = 4'(rnd());
        core_st_alloc_fence_succ = 4'(rnd());
        core_st_alloc_fence_tso = chance(20);
        if (scripted) begin
          core_st_alloc_fence_pred = step.pred;
          core_st_alloc_fence_succ = step.succ;
          core_st_alloc_fence_tso  = 0;
        end
      end
    end
    flushed_last = flushing;
  endtask

  task automatic drive_issue();
    int candidates[$];
    int choice;
    int position;
    logic [1:0] size;
    bit aligned;

    if (script.size() > 0) begin
      if (script[0].kind != S_ISSUE) return;
      foreach (rob[index]) if (rob[index].uid == script_uid[script[0].op_number]) choice = index;
      position = find_uid(rob[choice].uid);
      core_st_issue_valid = 1;
      core_st_issue_sq_idx = 5'(sq[position].idx);
      core_st_issue_addr = script[0].addr;
      core_st_issue_size = script[0].size;
      core_st_issue_data = script[0].data;
      core_st_issue_device = rob[choice].device;
      rob[choice].issued = 1;
      void'(script.pop_front());
      return;
    end

    if (!chance(k.p_issue)) return;

    // In the cycle that applies a flush, an op the flush removes may still
    // be issued; it is dropped.
    if (flushed_last && chance(50)) begin
      foreach (sq[index]) begin
        bit in_rob = 0;
        foreach (rob[slot_index]) if (rob[slot_index].uid == sq[index].uid) in_rob = 1;
        if (!in_rob && !sq[index].issued && !sq[index].committed && sq[index].op != GRF_SOP_FENCE)
          candidates.push_back(index);
      end
      if (candidates.size() > 0) begin
        position = candidates[range(0, candidates.size()-1)];
        size = 2'(range(0, 3));
        core_st_issue_valid  = 1;
        core_st_issue_sq_idx = 5'(sq[position].idx);
        core_st_issue_addr   = pick_addr(size, 1);
        core_st_issue_size   = size;
        core_st_issue_data   = rnd64();
        core_st_issue_device = 0;
        return;
      end
    end

    foreach (rob[index]) begin
      if (rob[index].is_store && !rob[index].issued && rob[index].op != GRF_SOP_FENCE && find_uid(
              rob[index].uid
          ) >= 0)
        candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    choice   = candidates[range(0, candidates.size()-1)];
    position = find_uid(rob[choice].uid);
    if (is_atomic(rob[choice].op)) begin
      size = chance(k.p_misalign) ? 2'(range(0, 3)) : (chance(50) ? GRF_SIZE_W : GRF_SIZE_D);
      aligned = !chance(k.p_misalign);
    end else begin
      size = 2'(range(0, 3));
      aligned = !chance(k.p_misalign);
    end
    core_st_issue_valid  = 1;
    core_st_issue_sq_idx = 5'(sq[position].idx);
    core_st_issue_addr   = pick_addr(size, aligned);
    core_st_issue_size   = size;
    core_st_issue_data   = rnd64();
    core_st_issue_device = rob[choice].device;
    rob[choice].issued   = 1;
  endtask

  task automatic drive_lookups();
    if (script.size() > 0) begin
      if (script[0].kind != S_LOOKUP) return;
      while (script.size() > 0 && script[0].kind == S_LOOKUP) begin
        step_t s = script.pop_front();
        fwd_t d = '{default: '0};
        int p = s.pipe;
        dp_fwd_valid_s1[p] = 1;
        dp_fwd_dw_addr_s1[p*41+:41] = s.load_addr[43:3];
        dp_fwd_mask_s1[p*8+:8] = s.load_mask;
        dp_fwd_ptr_s1[p*8+:8] = (s.ptr_op < 0) ? sq[find_uid(script_uid[0])].ssn - 8'd1 :
            sq[find_uid(script_uid[s.ptr_op])].ssn;
        d.valid = 1;
        d.mask = s.expect_mask;
        d.data = s.expect_data;
        d.partial = s.expect_partial;
        if (s.expect_wait_op >= 0) d.wait_idx = sq[find_uid(script_uid[s.expect_wait_op])].idx;
        if (s.expect_ssn_op >= 0) d.ssn = sq[find_uid(script_uid[s.expect_ssn_op])].ssn;
        ahead[slot(1)].directed[p] = d;
      end
      return;
    end

    for (int p = 0; p < P; p++) begin
      logic [43:0] addr;
      logic [1:0] size;
      int issued[$];
      if (!chance(k.p_fwd)) continue;
      foreach (sq[position]) if (sq[position].issued) issued.push_back(position);
      size = 2'(range(0, 3));
      if (issued.size() > 0 && chance(75)) begin
        addr = sq[issued[range(0, issued.size()-1)]].addr;
        addr[2:0] = 3'((range(0, 7) / size_bytes(size)) * size_bytes(size));
      end else begin
        addr = pick_addr(size, 1);
      end
      if (chance(10)) begin
        size = GRF_SIZE_B;
        addr[2:0] = 3'(range(0, 7));
      end
      dp_fwd_valid_s1[p] = 1;
      dp_fwd_dw_addr_s1[p*41+:41] = addr[43:3];
      dp_fwd_mask_s1[p*8+:8] = byte_mask(addr, size);
      dp_fwd_ptr_s1[p*8+:8] = m_ssn_next - 8'd1 - 8'(range(0, 30));
    end
  endtask

  task automatic drive_rrbq();
    logic [37:0] line;
    int choice;
    if (script.size() > 0) begin
      step_t s;
      if (script[0].kind != S_QUERY) return;
      s = script.pop_front();
      lq_rrbq_valid = 1;
      lq_rrbq_line = s.query_line;
      lq_rrbq_ptr = (s.ptr_op < 0) ? sq[find_uid(script_uid[0])].ssn - 8'd1 :
          sq[find_uid(script_uid[s.ptr_op])].ssn;
      ahead[slot(1)].rrbq_directed = 1;
      ahead[slot(1)].rrbq_directed_ok = s.expect_ok;
      return;
    end

    if (!chance(k.p_rrbq)) return;
    line   = pick_line();
    choice = range(0, 99);
    if (choice < 20) line = '1;
    else if (choice < 45) line = line + 38'd1;
    else if (choice < 60) line = line - 38'd1;
    else if (choice < 70) line = 38'({rnd(), rnd()});
    lq_rrbq_valid = 1;
    lq_rrbq_line  = line;
    if (sq.size() > 0 && chance(70)) lq_rrbq_ptr = sq[range(0, sq.size()-1)].ssn;
    else lq_rrbq_ptr = m_ssn_next - 8'd1 - 8'(range(0, 30));
  endtask

  task automatic drive_sb();
    sb_cmt_ready = chance(k.p_sb_ready);

    // Drain: the oldest, or one further back when draining out of order
    if (sb.size() > 0 && sb_hold_until <= cyc && chance(k.p_sb_drain)) void'(sb.pop_front());
    if (sb.size() > 1 && chance(k.p_sb_ooo)) sb.delete(range(1, sb.size() - 1));
    while (sb.size() > 0 && sb[0].fence) void'(sb.pop_front());
    if (sb.size() > 0 && sb_hold_until <= cyc && chance(k.p_sb_hold))
      sb_hold_until = cyc + range(100, 400);

    if (sb.size() > 0) begin
      sb_ssn_any = 1;
      sb_ssn_oldest = sb[0].ssn;
    end else begin
      int oldest = -1;
      foreach (sq[position]) if (oldest < 0 && !entry_complete(position)) oldest = position;
      sb_ssn_any = (oldest >= 0);
      sb_ssn_oldest = (oldest >= 0) ? sq[oldest].ssn : 8'(rnd());
    end

    // Mode change pending, with the RRB's youngest pointer near the head
    if (chance(2)) pending_phase = chance(k.p_pending);
    regs_mode_pending = pending_phase;
    coh_resv_ok = !chance(k.p_resv_short);
    rrb_max_ptr_valid = chance(60);
    rrb_max_ptr = (sq.size() > 0) ? sq[0].ssn + 8'(range(0, 8)) - 8'd3 : 8'(rnd());
    // No RRB entry is made while a change is pending, and one whose pointer
    // is at or after the head stays until the head store is written.
    if (regs_mode_pending && sq.size() > 0 && max_ptr_valid_q &&
        ssn_at_or_before(sq[0].ssn, max_ptr_q)) begin
      rrb_max_ptr_valid = 1;
      rrb_max_ptr = max_ptr_q;
    end
    regs_en_clkgate = !chance(k.p_gate_off);
  endtask

  task automatic drive_pipes();
    dp_lkp_ready_t0 = chance(k.p_lkp_ready);
    if (hint_queue.size() > 0 && hint_queue[0].due == cyc) begin
      hint_t h = hint_queue.pop_front();
      dp_hint_valid_t2 = 1;
      dp_hint_idx_t2   = 5'(h.idx);
      dp_hint_hit_t2   = chance(70);
      dp_hint_way_t2   = 3'(rnd());
      dp_hint_owned_t2 = chance(60);
    end
    if (chance(k.p_fill)) begin
      dp_fill_valid = 1;
      dp_fill_line  = pick_line();
      dp_fill_way   = 3'(rnd());
      dp_fill_state = 2'(range(1, 3));
    end
    if (chance(k.p_lost)) begin
      dp_lost_valid = 1;
      dp_lost_line  = pick_line();
      dp_lost_kind  = 2'(range(0, 2));
      if (chance(k.p_race)) begin
        if (dp_fill_valid) dp_lost_line = dp_fill_line;
        else if (dp_hint_valid_t2 && find_idx(int'(dp_hint_idx_t2)) >= 0)
          dp_lost_line = line_of(sq[find_idx(int'(dp_hint_idx_t2))].addr);
      end
    end
  endtask

  // Write responses come back in order, none while the device holds them
  task automatic drive_device();
    bit linger = dev_open_q && chance(k.p_dev_linger);
    if (!dev_hold) begin
      while (dev_resp_due.size() > 0 && dev_resp_due[0] <= cyc) void'(dev_resp_due.pop_front());
    end
    atom_dev_st_open   = dev_resp_due.size() > 0 || linger;
    dev_open_q = atom_dev_st_open;
  endtask

  task automatic drive_atom();
    if (!atom_busy) begin
      atom_sq_ready = chance(k.p_atom_ready);
      atom_line_q   = (sq.size() > 0 && chance(60)) ? line_of(sq[0].addr) : pick_line();
      return;
    end
    atom_line_q = atom_line;
    if (!atom_cpl_sent && atom_cpl_at <= cyc) begin
      atom_cpl_valid = 1;
      atom_cpl_rob   = atom_rob;
      atom_cpl_exc   = atom_exc;
      atom_cpl_data  = atom_data;
      atom_cpl_wait++;
      if (atom_cpl_wait > CPL_BOUND) fail("grf_atom completion never taken");
    end
    if (!atom_done_sent && atom_done_at <= cyc) begin
      atom_done_valid = 1;
      atom_done_idx   = 5'(atom_idx);
    end
    if (atom_cpl_sent && atom_done_sent) atom_busy = 0;
  endtask

  task automatic reset_model();
    sq.delete();
    flush_q = 0;
    flush_rob_q = '0;
    flushed_last = 0;
    issue_q = '{default: '0};
    max_ptr_valid_q = 0;
    max_ptr_q = '0;
    m_tail = 0;
    m_ssn_next = '0;
    cpl_owed.delete();
    rob.delete();
    sb.delete();
    hint_queue.delete();
    script.delete();
    sb_hold_until = 0;
    atom_busy = 0;
    dev_resp_due.delete();
    dev_hold = 0;
    dev_open_q = 0;
    pending_phase = 0;
    prev_sb_any = 0;
    prev_sb_oldest = '0;
    idle_count = 0;
    prev_gate_enable = 1;
    foreach (ahead[index]) begin
      ahead[index] = '{default: '0};
      for (int p = 0; p < P; p++) begin
        ahead[index].fwd[p] = '{default: '0};
        ahead[index].directed[p] = '{default: '0};
      end
    end
    for (int line = 0; line < POOL_LINES; line++) begin
      pool[line] = 44'({rnd(), rnd()});
      pool[line][5:0] = '0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Main loop
  // --------------------------------------------------------------------------

  int last_progress;
  bit in_reset;
  int reset_left;
  bit first_after_reset;

  task automatic drive();
    bit flushing;
    drive_idle();
    if (in_reset) return;
    if (chance(1) && k.p_reset > 0 && int'(rnd() % 1000) < k.p_reset) begin
      if (sq.size() > 0) covered[C_RESET_TRAFFIC]++;
      in_reset = 1;
      reset_left = range(1, 3);
      rst_n = 0;
      return;
    end
    drive_issue();
    drive_core(flushing);
    if (first_after_reset && core_st_alloc_valid) covered[C_ALLOC_AFTER_RESET]++;
    first_after_reset = 0;
    drive_lookups();
    drive_rrbq();
    drive_device();
    drive_sb();
    drive_pipes();
    drive_atom();
  endtask

  // One process does the work of every cycle; the test sequence below only
  // sets the knobs and the script, and waits for cycles to pass.
  event cycle_done;
  bit   engine_on;

  initial begin : engine
    wait (engine_on);
    drive();
    forever begin
      @(posedge clk);
      if (in_reset) begin
        if (reset_left > 0) begin
          reset_left--;
          cyc++;
          #1;
          drive_idle();
        end else begin
          reset_model();
          in_reset = 0;
          first_after_reset = 1;
          cyc++;
          #1;
          rst_n = 1;
          drive();
        end
      end else begin
        check_cpl();
        check_state();
        check_pulses();
        update_model();
        if (core_st_alloc_valid || sq_leave_valid || lsu_st_cpl_valid || sq.size() == 0)
          last_progress = cyc;
        if (cyc - last_progress > WATCHDOG_CYCLES)
          $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
        for (int p = 0; p < P; p++) ahead[slot(0)].directed[p].valid = 0;
        ahead[slot(0)].rrbq_directed = 0;
        cyc++;
        #1;
        drive();
      end
      ->cycle_done;
    end
  end

  task automatic run_cycles(int cycles);
    repeat (cycles) @(cycle_done);
  endtask

  function automatic knobs_t base_knobs(string name);
    knobs_t b;
    b.name = name;
    b.p_alloc = 60;
    b.p_phantom = 30;
    b.p_issue = 70;
    b.p_retire = 70;
    b.p_flush = 2;
    b.p_fwd = 70;
    b.p_sb_ready = 75;
    b.p_sb_drain = 60;
    b.p_sb_ooo = 10;
    b.p_sb_hold = 0;
    b.p_lkp_ready = 60;
    b.p_fill = 10;
    b.p_lost = 10;
    b.p_race = 30;
    b.p_pending = 0;
    b.p_atom_ready = 70;
    b.p_misalign = 5;
    b.p_device = 5;
    b.p_reset = 0;
    b.p_gate_off = 5;
    b.p_rrbq = 30;
    b.p_resv_short = 15;
    b.p_dev_linger = 20;
    b.w_store = 70;
    b.w_fence = 10;
    b.w_amo = 8;
    b.w_lr = 5;
    b.w_sc = 7;
    return b;
  endfunction

  task automatic run_phase(knobs_t knobs, int cycles);
    k = knobs;
    $display("phase %s, %0d cycles", k.name, cycles);
    run_cycles(cycles);
  endtask

  // Quiet the core until the queue is empty
  task automatic drain();
    knobs_t d = base_knobs("drain");
    d.p_alloc = 0;
    d.p_flush = 0;
    d.p_retire = 100;
    d.p_issue = 100;
    d.p_sb_ready = 100;
    d.p_atom_ready = 100;
    k = d;
    for (int guard = 0; guard < 2000 && (sq.size() > 0 || rob.size() > 0); guard++) run_cycles(1);
    if (sq.size() > 0) fail("queue did not drain");
  endtask

  // --------------------------------------------------------------------------
  // Directed forwarding scenario, expected values worked out by hand
  // --------------------------------------------------------------------------

  task automatic directed_forwarding();
    logic [43:0] x = pool[0] + 44'h08;
    logic [43:0] y = pool[1] + 44'h10;
    step_t s;
    knobs_t d = base_knobs("directed forwarding");

    drain();
    d.p_alloc = 0;
    d.p_issue = 0;
    d.p_fwd = 0;
    d.p_phantom = 0;
    d.p_retire = 0;
    d.p_flush = 0;
    d.p_sb_ready = 0;
    d.p_atom_ready = 0;
    d.p_fill = 0;
    d.p_lost = 0;
    d.p_reset = 0;
    k = d;

    // Ops: 0 store, 1 store, 2 AMO, 3 store
    s = blank_step(S_ALLOC);
    for (int op = 0; op < 4; op++) begin
      s.op_number = op;
      s.op = (op == 2) ? GRF_SOP_AMO : GRF_SOP_STORE;
      script.push_back(s);
    end
    run_cycles(5);

    s = blank_step(S_ISSUE);
    s.op_number = 0;  // bytes 0-3 of x
    s.addr = x;
    s.size = GRF_SIZE_W;
    s.data = 64'hFFFF_FFFF_4433_2211;
    script.push_back(s);
    s.op_number = 1;  // bytes 2-3 of x
    s.addr = x + 2;
    s.size = GRF_SIZE_H;
    s.data = 64'h0000_0000_0000_BBAA;
    script.push_back(s);
    s.op_number = 2;  // AMO, whole dword y
    s.addr = y;
    s.size = GRF_SIZE_D;
    s.data = 64'h0123_4567_89AB_CDEF;
    script.push_back(s);
    s.op_number = 3;  // bytes 4-7 of x
    s.addr = x + 4;
    s.size = GRF_SIZE_W;
    s.data = 64'h0000_0000_8877_6655;
    script.push_back(s);
    run_cycles(6);

    // Two lookups a cycle, one on each pipe
    s = blank_step(S_LOOKUP);
    s.pipe = 0;  // low word at op 1: bytes from ops 0 and 1
    s.load_addr = x;
    s.load_mask = 8'h0F;
    s.ptr_op = 1;
    s.expect_mask = 8'h0F;
    s.expect_data = 64'h0000_0000_BBAA_2211;
    s.expect_ssn_op = 0;
    script.push_back(s);
    s = blank_step(S_LOOKUP);
    s.pipe = 1;  // whole dword at op 1: partly covered
    s.load_addr = x;
    s.load_mask = 8'hFF;
    s.ptr_op = 1;
    s.expect_partial = 1;
    s.expect_wait_op = 1;
    s.expect_ssn_op = 1;
    script.push_back(s);
    run_cycles(1);

    s = blank_step(S_LOOKUP);
    s.pipe = 0;  // whole dword at op 3: every byte covered
    s.load_addr = x;
    s.load_mask = 8'hFF;
    s.ptr_op = 3;
    s.expect_mask = 8'hFF;
    s.expect_data = 64'h8877_6655_BBAA_2211;
    s.expect_ssn_op = 0;
    script.push_back(s);
    s = blank_step(S_LOOKUP);
    s.pipe = 1;  // before op 0: nothing older
    s.load_addr = x;
    s.load_mask = 8'h0F;
    s.ptr_op = -1;
    s.expect_mask = 8'h00;
    script.push_back(s);
    run_cycles(1);

    s = blank_step(S_LOOKUP);
    s.pipe = 0;  // the AMO covers y: replay
    s.load_addr = y;
    s.load_mask = 8'h0F;
    s.ptr_op = 3;
    s.expect_partial = 1;
    s.expect_wait_op = 2;
    s.expect_ssn_op = 2;
    script.push_back(s);
    s = blank_step(S_LOOKUP);
    s.pipe = 1;  // bytes 4-5 at op 2: op 3 is younger, so nothing
    s.load_addr = x;
    s.load_mask = 8'h30;
    s.ptr_op = 2;
    s.expect_mask = 8'h00;
    script.push_back(s);
    run_cycles(1);

    s = blank_step(S_LOOKUP);
    s.pipe = 0;  // bytes 2-5 at op 3: bytes 2,3 from op 1 and 4,5 from op 3
    s.load_addr = x;
    s.load_mask = 8'h3C;
    s.ptr_op = 3;
    s.expect_mask = 8'h3C;
    s.expect_data = 64'h0000_6655_BBAA_0000;
    s.expect_ssn_op = 1;
    script.push_back(s);
    run_cycles(4);
  endtask

  // --------------------------------------------------------------------------
  // Directed address-rule queries and lookup SSNs, worked out by hand
  // --------------------------------------------------------------------------

  task automatic directed_rrbq();
    logic [43:0] base = {pool[3][43:12], 12'h000};
    logic [37:0] low = line_of(base) + 38'd4;
    logic [37:0] mid = line_of(base) + 38'd8;
    logic [37:0] high = line_of(base) + 38'd12;
    logic [7:0] first_ssn;
    step_t s;
    knobs_t d = base_knobs("directed address rule");

    drain();
    d.p_alloc = 0;
    d.p_issue = 0;
    d.p_fwd = 0;
    d.p_phantom = 0;
    d.p_retire = 0;
    d.p_flush = 0;
    d.p_sb_ready = 0;
    d.p_atom_ready = 0;
    d.p_fill = 0;
    d.p_lost = 0;
    d.p_reset = 0;
    d.p_rrbq = 0;
    k = d;

    // Ops: 0 store to mid, 1 fence, 2 store to low, 3 store without an
    // address, 4 store to high
    s = blank_step(S_ALLOC);
    for (int op = 0; op < 5; op++) begin
      s.op_number = op;
      s.op = (op == 1) ? GRF_SOP_FENCE : GRF_SOP_STORE;
      script.push_back(s);
    end
    run_cycles(7);
    first_ssn = sq[find_uid(script_uid[0])].ssn;

    // SSNs follow allocation order, so op n holds the first SSN plus n
    foreach (lkp_directed[op]) lkp_directed[op] = 0;
    for (int op = 0; op < 5; op++) begin
      lkp_directed[op] = 1;
      lkp_directed_idx[op] = sq[find_uid(script_uid[op])].idx;
      lkp_directed_ssn[op] = first_ssn + 8'(op);
    end

    s = blank_step(S_ISSUE);
    s.size = GRF_SIZE_D;
    s.op_number = 0;
    s.addr = {mid, 6'h08};
    script.push_back(s);
    s.op_number = 2;
    s.addr = {low, 6'h10};
    script.push_back(s);
    s.op_number = 4;
    s.addr = {high, 6'h00};
    script.push_back(s);
    run_cycles(8);

    // One query a cycle: line, pointer op and the expected answer
    s = blank_step(S_QUERY);
    s.query_line = low + 38'd1;  // op 0 on mid is above
    s.ptr_op = 2;
    s.expect_ok = 0;
    script.push_back(s);
    s.query_line = mid + 38'd1;  // ops 0 and 2 below, fence passed
    s.ptr_op = 2;
    s.expect_ok = 1;
    script.push_back(s);
    s.query_line = mid;  // op 0 on the same line
    s.ptr_op = 2;
    s.expect_ok = 0;
    script.push_back(s);
    s.query_line = mid + 38'd1;  // only op 0 and the fence are older
    s.ptr_op = 1;
    s.expect_ok = 1;
    script.push_back(s);
    s.query_line = mid;
    s.ptr_op = 0;
    s.expect_ok = 0;
    script.push_back(s);
    s.query_line = '1;  // op 3 has no address
    s.ptr_op = 3;
    s.expect_ok = 0;
    script.push_back(s);
    s.query_line = '1;
    s.ptr_op = 4;
    s.expect_ok = 0;
    script.push_back(s);
    s.query_line = '0;  // nothing older
    s.ptr_op = -1;
    s.expect_ok = 1;
    script.push_back(s);
    s.query_line = high + 38'd1;  // op 4 is younger than the pointer
    s.ptr_op = 2;
    s.expect_ok = 1;
    script.push_back(s);
    run_cycles(12);

    // Op 3 gets its address on low: the queries past it now pass
    s = blank_step(S_ISSUE);
    s.op_number = 3;
    s.size = GRF_SIZE_W;
    s.addr = {low, 6'h20};
    script.push_back(s);
    run_cycles(3);
    s = blank_step(S_QUERY);
    s.query_line = high + 38'd1;
    s.ptr_op = 4;
    s.expect_ok = 1;
    script.push_back(s);
    s.query_line = high;
    s.ptr_op = 4;
    s.expect_ok = 0;
    script.push_back(s);
    s.query_line = mid + 38'd1;
    s.ptr_op = 3;
    s.expect_ok = 1;
    script.push_back(s);
    run_cycles(6);
    foreach (lkp_directed[op]) lkp_directed[op] = 0;
  endtask

  // --------------------------------------------------------------------------
  // Directed fences behind device stores
  // --------------------------------------------------------------------------

  // Outputs are read one step after the cycle's inputs are driven
  task automatic settle_cycle();
    run_cycles(1);
    #1;
  endtask

  // The fence of script op FENCE_OP must stay at the head, incomplete and
  // reported with the atomics, while the device holds its write responses.
  // The store of op STORE_OP behind it must not reach the SB meanwhile.
  task automatic hold_behind_device(int fence_op, int store_op, string what);
    int unsigned fence_uid = script_uid[fence_op];
    int unsigned store_uid = script_uid[store_op];
    logic [7:0] fence_ssn;
    int guard = 0;

    while (!(sq.size() > 0 && sq[0].uid == fence_uid && atom_dev_st_open) && guard < 200) begin
      settle_cycle();
      guard++;
    end
    if (guard == 200) begin
      fail($sformatf("%s: the fence never reached the head behind a device store", what));
      return;
    end
    fence_ssn = sq[0].ssn;
    for (int cycle = 0; cycle < 30; cycle++) begin
      if (find_uid(fence_uid) < 0) fail($sformatf("%s: fence left before the write response", what));
      if (!sq_oldest_any || sq_oldest_ssn !== fence_ssn)
        fail($sformatf(
             "%s: oldest %0b/%0d, expected the held fence %0d",
             what,
             sq_oldest_any,
             sq_oldest_ssn,
             fence_ssn
             ));
      if (!sq_atomic_any || sq_atomic_ssn !== fence_ssn)
        fail($sformatf("%s: the held fence is not reported with the atomics", what));
      if (sq_cmt_valid && sq_cmt_ssn !== fence_ssn)
        fail($sformatf("%s: SSN %0d offered to the SB past the held fence", what, sq_cmt_ssn));
      if (find_uid(store_uid) < 0) fail($sformatf("%s: the younger store left", what));
      settle_cycle();
    end

    // The responses come back: the fence and the store behind it go on
    dev_hold = 0;
    guard = 0;
    while (find_uid(store_uid) >= 0 && guard < 200) begin
      settle_cycle();
      guard++;
    end
    if (guard == 200) fail($sformatf("%s: the younger store never left after the response", what));
    dev_hold = 1;
  endtask

  task automatic directed_device_fence();
    logic [43:0] dev = {12'hF00, pool[2][31:6], 6'h00};
    step_t s;
    knobs_t d = base_knobs("directed device fence");

    drain();
    d.p_alloc = 0;
    d.p_issue = 0;
    d.p_fwd = 0;
    d.p_phantom = 0;
    d.p_retire = 100;
    d.p_flush = 0;
    d.p_sb_ready = 100;
    d.p_sb_drain = 100;
    d.p_sb_ooo = 0;
    d.p_atom_ready = 100;
    d.p_fill = 0;
    d.p_lost = 0;
    d.p_reset = 0;
    d.p_rrbq = 0;
    d.p_resv_short = 0;
    d.p_dev_linger = 0;
    k = d;
    dev_hold = 1;

    // Ops: 0 device store, 1 FENCE O,R, 2 store, 3 device store,
    // 4 FENCE IORW,IORW (a marker), 5 store
    s = blank_step(S_ALLOC);
    for (int op = 0; op < 6; op++) begin
      s.op_number = op;
      s.op = (op == 1 || op == 4) ? GRF_SOP_FENCE : GRF_SOP_STORE;
      s.device = (op == 0 || op == 3);
      s.pred = (op == 1) ? 4'b0100 : 4'b1111;
      s.succ = (op == 1) ? 4'b0010 : 4'b1111;
      script.push_back(s);
    end
    run_cycles(8);

    s = blank_step(S_ISSUE);
    s.size = GRF_SIZE_D;
    for (int op = 0; op < 6; op++) begin
      if (op == 1 || op == 4) continue;
      s.op_number = op;
      s.addr = (op == 0 || op == 3) ? dev + 44'(8 * op) : pool[op % POOL_LINES] + 44'(8 * op);
      script.push_back(s);
    end
    run_cycles(5);

    hold_behind_device(1, 2, "FENCE O,R");
    hold_behind_device(4, 5, "FENCE IORW,IORW");
    dev_hold = 0;
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    knobs_t phase;
    string missing;
    cover_t name;

    rst_n = 1'b0;
    seed  = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_seed(seed);
    $display("tb_grf_sq: seed %0d", seed);
    errors = 0;
    cyc = 0;
    uid_next = 1;
    rob_tag_next = 8'(rnd());
    reset_model();
    drive_idle();
    in_reset = 0;
    first_after_reset = 1;
    k = base_knobs("reset");
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
    last_progress = 0;
    engine_on = 1;

    directed_forwarding();
    directed_rrbq();
    directed_device_fence();

    phase = base_knobs("random mix");
    run_phase(phase, 3000);

    phase = base_knobs("window");
    phase.p_alloc = 90;
    phase.p_issue = 95;
    phase.p_retire = 95;
    phase.p_sb_ready = 95;
    phase.p_sb_drain = 20;
    phase.p_sb_ooo = 90;
    phase.p_sb_hold = 50;
    phase.p_flush = 0;
    phase.w_fence = 2;
    phase.w_amo = 0;
    phase.w_lr = 0;
    phase.w_sc = 0;
    phase.p_device = 0;
    phase.p_misalign = 0;
    run_phase(phase, 1500);

    phase = base_knobs("mode pending");
    phase.p_pending = 80;
    phase.w_fence = 20;
    run_phase(phase, 1000);

    phase = base_knobs("atomics");
    phase.w_store = 40;
    phase.w_amo = 20;
    phase.w_lr = 15;
    phase.w_sc = 15;
    phase.p_device = 20;
    phase.p_misalign = 10;
    run_phase(phase, 1500);

    phase = base_knobs("flush");
    phase.p_flush = 12;
    phase.p_alloc = 80;
    run_phase(phase, 1500);

    phase = base_knobs("hints");
    phase.p_fill = 40;
    phase.p_lost = 40;
    phase.p_race = 60;
    phase.p_lkp_ready = 40;
    run_phase(phase, 1000);

    phase = base_knobs("idle gate");
    phase.p_alloc = 0;
    phase.p_issue = 0;
    run_phase(phase, 60);
    phase.p_issue = 5;
    phase.p_alloc = 5;
    run_phase(phase, 400);

    phase = base_knobs("backpressure");
    phase.p_sb_ready = 15;
    phase.p_lkp_ready = 10;
    phase.p_atom_ready = 15;
    phase.p_alloc = 90;
    run_phase(phase, 1000);

    phase = base_knobs("reset in traffic");
    phase.p_reset = 400;
    run_phase(phase, 3000);

    phase = base_knobs("random tail");
    run_phase(phase, 1000);
    drain();

    // Every corner case must have been reached
    missing = "";
    for (int item = 0; item < C_COUNT; item++) begin
      name = cover_t'(item);
      if (covered[item] == 0) missing = {missing, " ", name.name()};
    end
    if (missing != "") fail({"corner cases not reached:", missing});

    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

endmodule
