// ============================================================================
// tb_grf_sb.sv : unit testbench of the committed-store buffer
// ============================================================================

module tb_grf_sb;

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam int ENTRIES = GRF_SB_ENTRIES;
  localparam int IDX_W = GRF_SB_IDX_W;
  localparam int LINE_W = GRF_LINE_ADDR_W;
  localparam int SSN_W = GRF_SSN_W;
  localparam int WAY_W = GRF_WAY_W;
  localparam int BYTES = GRF_LINE_BYTES;
  localparam int LINES = 12;
  localparam int MSHRS = 4;
  localparam int SQ_DEPTH = GRF_SQ_ENTRIES;
  localparam int RRB_SIZE = GRF_RRB_ENTRIES;
  localparam int GROUP = GRF_RRB_GROUP;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int SSN_LIMIT = 100;

  localparam int OP_STORE = 0;
  localparam int OP_FENCE = 1;
  localparam int OP_OTHER = 2;

  // --------------------------------------------------------------------------
  // Clock, reset and random numbers
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;
  int seed = 1;
  bit trace_on = 1'b0;

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd32() % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd32() % (high - low + 1));
  endfunction

  function automatic bit ssn_before(logic [SSN_W-1:0] earlier, logic [SSN_W-1:0] later);
    logic [SSN_W-1:0] distance;
    distance = later - earlier;
    return distance != 0 && !distance[SSN_W-1];
  endfunction

  int errors = 0;
  int cycle = 0;

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------

  logic [1:0] regs_mode_active;
  logic regs_mode_pending;
  logic regs_en_rrb;
  logic regs_en_clkgate;
  logic sq_cmt_valid;
  logic sq_cmt_fence;
  logic [GRF_DW_ADDR_W-1:0] sq_cmt_dw_addr;
  logic [7:0] sq_cmt_mask;
  logic [63:0] sq_cmt_data;
  logic [SSN_W-1:0] sq_cmt_ssn;
  logic sq_cmt_hint_valid;
  logic [WAY_W-1:0] sq_cmt_way;
  logic sq_cmt_owned;
  logic sb_cmt_ready;
  logic [SSN_W-1:0] sq_oldest_ssn;
  logic sq_oldest_any;
  logic [SSN_W-1:0] sb_ssn_oldest;
  logic sb_ssn_any;
  logic sb_empty;
  logic [LINE_W-1:0] atom_line_q;
  logic sb_line_busy;
  logic sb_drn_valid_d0;
  logic [IDX_W-1:0] sb_drn_idx_d0;
  logic [LINE_W-1:0] sb_drn_line_d0;
  logic [WAY_W-1:0] sb_drn_way_d0;
  logic [GRF_LINE_W-1:0] sb_drn_data_d0;
  logic [BYTES-1:0] sb_drn_mask_d0;
  logic sb_drn_ooo_d0;
  logic sb_drn_chain_d0;
  logic dp_drn_ready_d0;
  logic sb_rrb_valid_d0;
  logic [LINE_W-1:0] sb_rrb_line_d0;
  logic [WAY_W-1:0] sb_rrb_way_d0;
  logic [SSN_W-1:0] sb_rrb_ptr_d0;
  logic rrb_sb_grant_d0;
  logic [ENTRIES-1:0] sb_rrb_same_d0;
  logic [ENTRIES-1:0] sb_lq_same;
  logic [ENTRIES-1:0] sb_alloc_vec;
  logic [LINE_W-1:0] sb_alloc_line;
  logic sb_boundary_valid;
  logic sb_bound_valid;
  logic [SSN_W-1:0] sb_bound_ssn;
  logic bound_seen = 1'b0;
  logic [SSN_W-1:0] bound_seen_ssn;
  logic rrb_group_full;
  logic rrb_rel_pending;
  logic coh_resv_ok;
  logic [SSN_W-1:0] rrb_max_ptr;
  logic rrb_max_ptr_valid;
  logic dp_drn_done_valid_d2;
  logic [IDX_W-1:0] dp_drn_done_idx_d2;
  logic dp_drn_done_ok_d2;
  logic dp_drn_done_lost_d2;
  logic dp_snp_line_valid_m1;
  logic [LINE_W-1:0] dp_snp_line_m1;
  logic dp_snp_line_valid_m2;
  logic [LINE_W-1:0] dp_snp_line_m2;
  logic dp_fill_valid;
  logic [LINE_W-1:0] dp_fill_line;
  logic [WAY_W-1:0] dp_fill_way;
  logic [1:0] dp_fill_state;
  logic dp_lost_valid;
  logic [LINE_W-1:0] dp_lost_line;
  logic sb_prb_valid;
  logic [IDX_W-1:0] sb_prb_idx;
  logic [LINE_W-1:0] sb_prb_line;
  logic sb_prb_oldest;
  logic [SSN_W-1:0] sb_prb_ssn;
  logic dp_prb_ready;
  logic dp_prb_res_valid;
  logic [IDX_W-1:0] dp_prb_res_idx;
  logic dp_prb_res_owned;
  logic [WAY_W-1:0] dp_prb_res_way;
  logic dp_prb_res_mshr;
  logic dp_prb_res_retry;
  logic mshr_err_valid;
  logic [LINE_W-1:0] mshr_err_line;
  logic sb_err_drop_valid;
  logic [LINE_W-1:0] sb_err_drop_line;
  logic [1:0] dp_fwd_valid_s1;
  logic [2*GRF_DW_ADDR_W-1:0] dp_fwd_dw_addr_s1;
  logic [15:0] dp_fwd_mask_s1;
  logic [15:0] sb_fwd_mask_s2;
  logic [127:0] sb_fwd_data_s2;
  logic sb_ev_drain;
  logic sb_clk_gated;
  logic lq_rrbq_valid;
  logic [LINE_W-1:0] lq_rrbq_line;
  logic sb_rrbq_ok;

  grf_sb dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_mode_active    (regs_mode_active),
      .regs_mode_pending   (regs_mode_pending),
      .regs_en_rrb         (regs_en_rrb),
      .regs_en_clkgate     (regs_en_clkgate),
      .sq_cmt_valid        (sq_cmt_valid),
      .sq_cmt_fence        (sq_cmt_fence),
      .sq_cmt_dw_addr      (sq_cmt_dw_addr),
      .sq_cmt_mask         (sq_cmt_mask),
      .sq_cmt_data         (sq_cmt_data),
      .sq_cmt_ssn          (sq_cmt_ssn),
      .sq_cmt_hint_valid   (sq_cmt_hint_valid),
      .sq_cmt_way          (sq_cmt_way),
      .sq_cmt_owned        (sq_cmt_owned),
      .sb_cmt_ready        (sb_cmt_ready),
      .sq_oldest_ssn       (sq_oldest_ssn),
      .sq_oldest_any       (sq_oldest_any),
      .sb_ssn_oldest       (sb_ssn_oldest),
      .sb_ssn_any          (sb_ssn_any),
      .sb_empty            (sb_empty),
      .atom_line_q         (atom_line_q),
      .sb_line_busy        (sb_line_busy),
      .sb_drn_valid_d0     (sb_drn_valid_d0),
      .sb_drn_idx_d0       (sb_drn_idx_d0),
      .sb_drn_line_d0      (sb_drn_line_d0),
      .sb_drn_way_d0       (sb_drn_way_d0),
      .sb_drn_data_d0      (sb_drn_data_d0),
      .sb_drn_mask_d0      (sb_drn_mask_d0),
      .sb_drn_ooo_d0       (sb_drn_ooo_d0),
      .sb_drn_chain_d0     (sb_drn_chain_d0),
      .dp_drn_ready_d0     (dp_drn_ready_d0),
      .sb_rrb_valid_d0     (sb_rrb_valid_d0),
      .sb_rrb_line_d0      (sb_rrb_line_d0),
      .sb_rrb_way_d0       (sb_rrb_way_d0),
      .sb_rrb_ptr_d0       (sb_rrb_ptr_d0),
      .rrb_sb_grant_d0     (rrb_sb_grant_d0),
      .sb_rrb_same_d0      (sb_rrb_same_d0),
      .lq_rrb_line         (lq_rrbq_line),
      .sb_lq_same          (sb_lq_same),
      .sb_alloc_vec        (sb_alloc_vec),
      .sb_alloc_line       (sb_alloc_line),
      .sb_boundary_valid   (sb_boundary_valid),
      .sb_bound_valid      (sb_bound_valid),
      .sb_bound_ssn        (sb_bound_ssn),
      .rrb_group_full      (rrb_group_full),
      .rrb_rel_pending     (rrb_rel_pending),
      .coh_resv_ok         (coh_resv_ok),
      .rrb_max_ptr         (rrb_max_ptr),
      .rrb_max_ptr_valid   (rrb_max_ptr_valid),
      .dp_drn_done_valid_d2(dp_drn_done_valid_d2),
      .dp_drn_done_idx_d2  (dp_drn_done_idx_d2),
      .dp_drn_done_ok_d2   (dp_drn_done_ok_d2),
      .dp_drn_done_lost_d2 (dp_drn_done_lost_d2),
      .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
      .dp_snp_line_m1      (dp_snp_line_m1),
      .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
      .dp_snp_line_m2      (dp_snp_line_m2),
      .dp_fill_valid       (dp_fill_valid),
      .dp_fill_line        (dp_fill_line),
      .dp_fill_way         (dp_fill_way),
      .dp_fill_state       (dp_fill_state),
      .dp_lost_valid       (dp_lost_valid),
      .dp_lost_line        (dp_lost_line),
      .sb_prb_valid        (sb_prb_valid),
      .sb_prb_idx          (sb_prb_idx),
      .sb_prb_line         (sb_prb_line),
      .sb_prb_oldest       (sb_prb_oldest),
      .sb_prb_ssn          (sb_prb_ssn),
      .dp_prb_ready        (dp_prb_ready),
      .dp_prb_res_valid    (dp_prb_res_valid),
      .dp_prb_res_idx      (dp_prb_res_idx),
      .dp_prb_res_owned    (dp_prb_res_owned),
      .dp_prb_res_way      (dp_prb_res_way),
      .dp_prb_res_mshr     (dp_prb_res_mshr),
      .dp_prb_res_retry    (dp_prb_res_retry),
      .mshr_err_valid      (mshr_err_valid),
      .mshr_err_line       (mshr_err_line),
      .sb_err_drop_valid   (sb_err_drop_valid),
      .sb_err_drop_line    (sb_err_drop_line),
      .dp_fwd_valid_s1     (dp_fwd_valid_s1),
      .dp_fwd_dw_addr_s1   (dp_fwd_dw_addr_s1),
      .dp_fwd_mask_s1      (dp_fwd_mask_s1),
      .sb_fwd_mask_s2      (sb_fwd_mask_s2),
      .sb_fwd_data_s2      (sb_fwd_data_s2),
      .lq_rrbq_valid       (lq_rrbq_valid),
      .lq_rrbq_line        (lq_rrbq_line),
      .sb_rrbq_ok          (sb_rrbq_ok),
      .sb_ev_drain         (sb_ev_drain),
      .sb_clk_gated        (sb_clk_gated)
  );

  // The commit outcome (new entry or coalesced, and which slot) is a free
  // choice of the unit; the model follows it after checking it is legal.
  wire [ENTRIES-1:0] peek_alloc = dut.alloc_vec;
  wire [ENTRIES-1:0] peek_merge = dut.merge_vec;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------

  int p_cmt = 80;  // SQ offers its head
  int p_fence = 5;  // generated fence markers
  int p_other = 5;  // generated AMO or device ops (SSN only)
  int p_same_line = 40;  // next store to the last line
  int p_drn_ready = 80;
  int p_cancel = 3;  // store pipe cancels without a loss
  int p_prb_ready = 70;
  int p_retry = 20;  // probe finds no MSHR
  int p_err = 0;  // fill error
  int p_fill_s = 5;  // fill grants S only
  int p_spont = 2;  // fill from another request
  int p_evict = 2;  // eviction broadcast
  int p_snoop = 4;
  int p_hint = 80;  // commit carries the hint
  int p_refuse = 10;  // RRB refuses
  int p_resv = 85;  // grf_coh holds the answer reservation
  int p_parked = 50;  // RRB entry holds a parked snoop
  int p_fwd = 50;
  int p_load_entry = 0;  // RRB entry made by a load
  int p_stale_force = 0;  // line lost right after a probe read it owned
  int rel_lag = 0;  // cycles before the RRB shows a release
  int fill_min = 4;
  int fill_max = 30;
  logic [1:0] mode_cur = GRF_MODE_TSO;
  bit pending_cur = 1'b0;
  bit en_rrb_cur = 1'b1;
  bit en_gate_cur = 1'b1;
  bit generate_on = 1'b0;
  bit group_sticky = 1'b0;
  int lines_used = LINES;
  int p_rrbq = 30;  // address-rule query from the LQ
  bit x_idle = 1'b0;  // commit fields unknown while nothing is offered

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------

  // Cache seen by the store pipe
  logic [LINE_W-1:0] pool[LINES];
  bit c_owned[LINES];
  logic [WAY_W-1:0] c_way[LINES];
  bit c_blocked[LINES];
  bit c_error[LINES];

  // SB entries, by unit slot
  bit m_live[ENTRIES];
  int m_age[ENTRIES];
  int m_line[ENTRIES];
  logic [SSN_W-1:0] m_ssn[ENTRIES];
  logic [7:0] m_data[ENTRIES][BYTES];
  bit m_mask[ENTRIES][BYTES];
  int m_byte_seq[ENTRIES][BYTES];
  bit m_owned[ENTRIES];
  logic [WAY_W-1:0] m_way[ENTRIES];
  bit m_owned_before[ENTRIES];
  bit m_probe_out[ENTRIES];
  bit m_stale[ENTRIES];
  bit m_wait_fill[ENTRIES];
  bit m_failed[ENTRIES];
  bit m_inflight[ENTRIES];
  bit m_written[ENTRIES];
  bit m_fence_after[ENTRIES];
  int next_age = 0;
  int tail_slot = -1;
  int fence_pos[$];

  // Stores by sequence number
  typedef struct {
    int line;
    int dword;
    logic [7:0] mask;
    logic [63:0] data;
    int entry_age;
    int state;  // 0 waiting, 1 written, 2 dropped
  } store_t;
  store_t stores[int];
  logic [7:0] mem_data[LINES][BYTES];
  bit mem_valid[LINES][BYTES];

  // SQ: program not yet allocated, then allocated ops in order
  typedef struct {
    int kind;
    int line;
    int dword;
    logic [7:0] mask;
    logic [63:0] data;
    logic [SSN_W-1:0] ssn;
    int seq;
    int delay;
  } op_t;
  op_t program_q[$];
  op_t sq_q[$];
  logic [SSN_W-1:0] next_ssn = 0;
  int next_seq = 0;
  int last_line = 0;

  // RRB
  bit r_valid[RRB_SIZE];
  logic [LINE_W-1:0] r_line[RRB_SIZE];
  logic [SSN_W-1:0] r_ptr[RRB_SIZE];
  int r_group[RRB_SIZE];
  bit r_parked[RRB_SIZE];
  bit r_released[RRB_SIZE];
  int r_timer[RRB_SIZE];
  bit g_valid[RRB_SIZE];
  logic [LINE_W-1:0] g_line[RRB_SIZE];
  bit g_parked[RRB_SIZE];
  int open_group = 0;
  int open_count = 0;
  bit refuse_q = 1'b0;
  logic [1:0] mode_request;
  bit mode_change = 1'b0;

  // Store pipe d1 and d2
  bit d1_valid = 1'b0;
  int d1_slot;
  int d1_line;
  logic [WAY_W-1:0] d1_way;
  bit d1_chain;
  bit d1_ooo;
  logic [7:0] d1_data[BYTES];
  bit d1_mask[BYTES];

  // Probe pipe m1 to m3 and MSHRs
  bit pr1_valid = 1'b0;
  int pr1_slot;
  int pr1_line;
  bit pr2_valid = 1'b0;
  int pr2_slot;
  int pr2_kind;
  logic [WAY_W-1:0] pr2_way;
  bit pr3_valid = 1'b0;
  int pr3_slot;
  int pr3_kind;
  logic [WAY_W-1:0] pr3_way;
  bit ms_valid[MSHRS];
  int ms_line[MSHRS];
  int ms_timer[MSHRS];

  // Forwarding lookups in s1 and s2
  bit f1_valid[2];
  int f1_line[2];
  int f1_dword[2];
  logic [7:0] f1_mask[2];
  bit f2_valid[2];
  int f2_dword[2];
  logic [7:0] f2_mask[2];
  int f2_age[2][ENTRIES];

  // Counters
  int n_commit = 0;
  int n_merge = 0;
  int n_fire = 0;
  int n_ooo = 0;
  int n_chain = 0;
  int n_written = 0;
  int n_cancel = 0;
  int n_boundary = 0;
  int n_refused = 0;
  int n_drop = 0;
  int n_probe = 0;
  int n_fwd_bytes = 0;
  int n_ev_drain = 0;
  int n_rrb_made = 0;
  int n_gated = 0;
  int n_chain_cancel = 0;
  int n_drop_reserved = 0;
  int n_drop_held = 0;
  int n_load_entries = 0;
  int n_load_held = 0;
  int n_stale = 0;
  bit [2:0] rel_history = 3'b000;
  int force_lost_line = -1;
  logic [SSN_W-1:0] last_cmt_ssn = 0;
  int idle_cycles = 0;
  int quiet_cycles = 0;
  bit drop_expected = 1'b0;
  int drop_line_expected;
  int max_released = 0;
  int n_rrbq_ok = 0;
  int n_rrbq_refused = 0;
  int n_rrbq_drained = 0;
  int n_rrbq_directed = 0;

  // Address-rule query: expected answer of the query now in the output
  // register, and a directed expectation carried beside it
  bit q_exp_ok = 1'b0;
  bit q_dir_out = 1'b0;
  bit q_dir_out_ok = 1'b0;
  bit q_dir_in = 1'b0;
  bit q_dir_in_ok = 1'b0;
  bit q_force = 1'b0;
  logic [LINE_W-1:0] q_force_line;
  bit q_force_ok;

  // --------------------------------------------------------------------------
  // Model helpers
  // --------------------------------------------------------------------------

  function automatic int line_id(logic [LINE_W-1:0] line);
    for (int id = 0; id < LINES; id++) if (pool[id] == line) return id;
    return -1;
  endfunction

  function automatic int oldest_slot();
    int best = -1;
    for (int slot = 0; slot < ENTRIES; slot++)
    if (m_live[slot] && (best < 0 || m_age[slot] < m_age[best])) best = slot;
    return best;
  endfunction

  function automatic bit model_empty();
    for (int slot = 0; slot < ENTRIES; slot++) if (m_live[slot]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit rrb_empty();
    for (int index = 0; index < RRB_SIZE; index++) if (r_valid[index]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [SSN_W-1:0] oldest_incomplete();
    int slot = oldest_slot();
    if (slot >= 0) return m_ssn[slot];
    if (sq_q.size() > 0) return sq_q[0].ssn;
    return next_ssn;
  endfunction

  function automatic void clear_model();
    for (int slot = 0; slot < ENTRIES; slot++) begin
      m_live[slot] = 0;
      m_owned[slot] = 0;
      m_probe_out[slot] = 0;
      m_stale[slot] = 0;
      m_wait_fill[slot] = 0;
      m_failed[slot] = 0;
      m_inflight[slot] = 0;
      m_written[slot] = 0;
      m_fence_after[slot] = 0;
      m_owned_before[slot] = 0;
    end
    for (int index = 0; index < RRB_SIZE; index++) r_valid[index] = 0;
    for (int index = 0; index < MSHRS; index++) ms_valid[index] = 0;
    for (int id = 0; id < LINES; id++) begin
      c_owned[id] = 0;
      for (int b = 0; b < BYTES; b++) mem_valid[id][b] = 0;
    end
    open_group = 0;
    open_count = 0;
    tail_slot  = -1;
    fence_pos.delete();
    stores.delete();
    sq_q.delete();
    program_q.delete();
    d1_valid = 0;
    pr1_valid = 0;
    pr2_valid = 0;
    pr3_valid = 0;
    f1_valid[0] = 0;
    f1_valid[1] = 0;
    f2_valid[0] = 0;
    f2_valid[1] = 0;
    drop_expected = 0;
    rel_history = 0;
    force_lost_line = -1;
    idle_cycles = 0;
    quiet_cycles = 0;
    q_exp_ok = 0;
    q_dir_out = 0;
    q_dir_in = 0;
    q_force = 0;
  endfunction

  // Lines in random order of address, distinct
  function automatic void new_pool();
    for (int id = 0; id < LINES; id++) begin
      bit again;
      do begin
        pool[id] = {rnd32(), rnd32()};
        if (chance(30)) pool[id][LINE_W-1:8] = 0;
        again = 0;
        for (int other = 0; other < id; other++) if (pool[other] == pool[id]) again = 1;
      end while (again);
      c_way[id] = WAY_W'(pick(0, 7));
    end
  endfunction

  // Lines in ascending order for the directed address-rule cases
  function automatic void sorted_pool();
    for (int id = 0; id < LINES; id++) begin
      pool[id]  = LINE_W'(38'h10_0000_0000 + id * 64 + pick(0, 3));
      c_way[id] = WAY_W'(pick(0, 7));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Default drive
  // --------------------------------------------------------------------------

  // Inputs while reset is low, driven only from the clocked block
  task automatic drive_idle();
    regs_mode_active <= mode_cur;
    regs_mode_pending <= pending_cur;
    regs_en_rrb <= en_rrb_cur;
    regs_en_clkgate <= en_gate_cur;
    for (int index = 0; index < RRB_SIZE; index++) g_valid[index] <= 0;
    sq_cmt_valid <= 0;
    sq_cmt_fence <= 0;
    sq_cmt_dw_addr <= 0;
    sq_cmt_mask <= 0;
    sq_cmt_data <= 0;
    sq_cmt_ssn <= 0;
    sq_cmt_hint_valid <= 0;
    sq_cmt_way <= 0;
    sq_cmt_owned <= 0;
    sq_oldest_ssn <= 0;
    sq_oldest_any <= 0;
    atom_line_q <= 0;
    dp_drn_ready_d0 <= 0;
    rrb_group_full <= 0;
    rrb_rel_pending <= 0;
    coh_resv_ok <= 0;
    rrb_max_ptr <= 0;
    rrb_max_ptr_valid <= 0;
    dp_drn_done_valid_d2 <= 0;
    dp_drn_done_idx_d2 <= 0;
    dp_drn_done_ok_d2 <= 0;
    dp_drn_done_lost_d2 <= 0;
    dp_snp_line_valid_m1 <= 0;
    dp_snp_line_m1 <= 0;
    dp_snp_line_valid_m2 <= 0;
    dp_snp_line_m2 <= 0;
    dp_fill_valid <= 0;
    dp_fill_line <= 0;
    dp_fill_way <= 0;
    dp_fill_state <= 0;
    dp_lost_valid <= 0;
    dp_lost_line <= 0;
    dp_prb_ready <= 0;
    dp_prb_res_valid <= 0;
    dp_prb_res_idx <= 0;
    dp_prb_res_owned <= 0;
    dp_prb_res_way <= 0;
    dp_prb_res_mshr <= 0;
    dp_prb_res_retry <= 0;
    mshr_err_valid <= 0;
    mshr_err_line <= 0;
    dp_fwd_valid_s1 <= 0;
    dp_fwd_dw_addr_s1 <= 0;
    dp_fwd_mask_s1 <= 0;
    lq_rrbq_valid <= 0;
    lq_rrbq_line <= 0;
  endtask

  // RRB grant for the line offered in d0. It reads copies of the model that
  // change with the nonblocking updates of the clock edge, as the unit's own
  // registers do, so that the grant cannot move before the unit samples it.
  logic grant_comb;

  always_comb begin
    int same;
    int count;
    grant_comb = 1'b0;
    same = -1;
    count = 0;
    for (int index = 0; index < RRB_SIZE; index++) begin
      if (g_valid[index]) begin
        count++;
        if (g_line[index] == sb_rrb_line_d0) same = index;
      end
    end
    if (!refuse_q && !rrb_group_full) begin
      if (same >= 0) grant_comb = !g_parked[same];
      else grant_comb = count < RRB_SIZE;
    end
  end
  assign rrb_sb_grant_d0 = grant_comb;

  `include "tb_grf_sb_step.svh"
  `include "tb_grf_sb_tests.svh"

endmodule
