// ============================================================================
// grf_sq.v : store queue
// ============================================================================

module grf_sq (
    clk,
    rst_n,
    core_st_alloc_valid,
    core_st_alloc_rob,
    core_st_alloc_type,
    core_st_alloc_amo_op,
    core_st_alloc_aq,
    core_st_alloc_rl,
    core_st_alloc_fence_pred,
    core_st_alloc_fence_succ,
    core_st_alloc_fence_tso,
    core_st_issue_valid,
    core_st_issue_sq_idx,
    core_st_issue_addr,
    core_st_issue_size,
    core_st_issue_data,
    core_st_issue_device,
    core_retire_st,
    core_rob_head,
    core_flush_valid,
    core_flush_rob,
    lsu_sq_free,
    lsu_sq_tail,
    lsu_ssn_next,
    sq_ssn_next,
    lsu_st_cpl_valid,
    lsu_st_cpl_rob,
    lsu_st_cpl_exc,
    lsu_st_cpl_data,
    dp_fwd_valid_s1,
    dp_fwd_dw_addr_s1,
    dp_fwd_mask_s1,
    dp_fwd_ptr_s1,
    sq_fwd_mask_s2,
    sq_fwd_data_s2,
    sq_fwd_partial_s2,
    sq_fwd_nodata_s2,
    sq_fwd_wait_idx_s2,
    sq_fwd_ssn_s2,
    sq_lkp_valid_t0,
    sq_lkp_idx_t0,
    sq_lkp_line_t0,
    sq_lkp_ssn_t0,
    dp_lkp_ready_t0,
    dp_hint_valid_t2,
    dp_hint_idx_t2,
    dp_hint_hit_t2,
    dp_hint_way_t2,
    dp_hint_owned_t2,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_way,
    dp_fill_state,
    dp_lost_valid,
    dp_lost_line,
    dp_lost_kind,
    sq_cmt_valid,
    sq_cmt_fence,
    sq_cmt_dw_addr,
    sq_cmt_mask,
    sq_cmt_data,
    sq_cmt_ssn,
    sq_cmt_hint_valid,
    sq_cmt_way,
    sq_cmt_owned,
    sb_cmt_ready,
    sb_ssn_oldest,
    sb_ssn_any,
    regs_mode_pending,
    regs_en_clkgate,
    rrb_max_ptr,
    rrb_max_ptr_valid,
    coh_resv_ok,
    atom_dev_st_open,
    sq_oldest_ssn,
    sq_oldest_any,
    sq_noaddr_ssn,
    sq_noaddr_any,
    sq_atomic_ssn,
    sq_atomic_any,
    sq_flush_valid,
    sq_flush_ssn,
    sq_st_issued_valid,
    sq_st_issued_dw_addr,
    sq_st_issued_mask,
    sq_st_issued_ssn,
    sq_stdata_valid,
    sq_stdata_idx,
    sq_leave_valid,
    sq_leave_idx,
    sq_empty,
    sq_line_busy,
    atom_line_q,
    lq_rrbq_valid,
    lq_rrbq_line,
    lq_rrbq_ptr,
    sq_rrbq_ok,
    sq_atom_valid,
    sq_atom_idx,
    sq_atom_type,
    sq_atom_amo_op,
    sq_atom_aq,
    sq_atom_rl,
    sq_atom_device,
    sq_atom_addr,
    sq_atom_size,
    sq_atom_data,
    sq_atom_ssn,
    sq_atom_rob,
    atom_sq_ready,
    atom_done_valid,
    atom_done_idx,
    atom_cpl_valid,
    atom_cpl_rob,
    atom_cpl_exc,
    atom_cpl_data,
    sq_cpl_atom_ready,
    sq_ev_store,
    sq_pwr_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer IW = GRF_SQ_IDX_W;
  localparam integer CW = GRF_SQ_CNT_W;
  localparam integer SW = GRF_SSN_W;
  localparam integer RW = GRF_ROB_TAG_W;
  localparam integer AW = GRF_PA_W;
  localparam integer DW = GRF_DW_ADDR_W;
  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer WW = GRF_WAY_W;
  localparam integer XW = GRF_DATA_W;
  localparam integer P = GRF_LD_PORTS;
  localparam integer BYTES = GRF_DW_BYTES;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  input clk;
  input rst_n;

  // Allocation, issue, retire and flush
  input core_st_alloc_valid;
  input [RW-1:0] core_st_alloc_rob;
  input [2:0] core_st_alloc_type;
  input [3:0] core_st_alloc_amo_op;
  input core_st_alloc_aq;
  input core_st_alloc_rl;
  input [3:0] core_st_alloc_fence_pred;
  input [3:0] core_st_alloc_fence_succ;
  input core_st_alloc_fence_tso;
  input core_st_issue_valid;
  input [IW-1:0] core_st_issue_sq_idx;
  input [AW-1:0] core_st_issue_addr;
  input [1:0] core_st_issue_size;
  input [XW-1:0] core_st_issue_data;
  input core_st_issue_device;
  input core_retire_st;
  input [RW-1:0] core_rob_head;
  input core_flush_valid;
  input [RW-1:0] core_flush_rob;
  output [CW-1:0] lsu_sq_free;
  output [IW-1:0] lsu_sq_tail;
  output [SW-1:0] lsu_ssn_next;
  output [SW-1:0] sq_ssn_next;
  output lsu_st_cpl_valid;
  output [RW-1:0] lsu_st_cpl_rob;
  output [1:0] lsu_st_cpl_exc;
  output [XW-1:0] lsu_st_cpl_data;

  // Forwarding
  input [P-1:0] dp_fwd_valid_s1;
  input [P*DW-1:0] dp_fwd_dw_addr_s1;
  input [P*BYTES-1:0] dp_fwd_mask_s1;
  input [P*SW-1:0] dp_fwd_ptr_s1;
  output [P*BYTES-1:0] sq_fwd_mask_s2;
  output [P*XW-1:0] sq_fwd_data_s2;
  output [P-1:0] sq_fwd_partial_s2;
  output [P-1:0] sq_fwd_nodata_s2;
  output [P*IW-1:0] sq_fwd_wait_idx_s2;
  output [P*SW-1:0] sq_fwd_ssn_s2;

  // Store lookup, hints and broadcasts
  output sq_lkp_valid_t0;
  output [IW-1:0] sq_lkp_idx_t0;
  output [LW-1:0] sq_lkp_line_t0;
  output [SW-1:0] sq_lkp_ssn_t0;
  input dp_lkp_ready_t0;
  input dp_hint_valid_t2;
  input [IW-1:0] dp_hint_idx_t2;
  input dp_hint_hit_t2;
  input [WW-1:0] dp_hint_way_t2;
  input dp_hint_owned_t2;
  input dp_fill_valid;
  input [LW-1:0] dp_fill_line;
  input [WW-1:0] dp_fill_way;
  input [1:0] dp_fill_state;
  input dp_lost_valid;
  input [LW-1:0] dp_lost_line;
  input [1:0] dp_lost_kind;

  // Commit into the SB
  output sq_cmt_valid;
  output sq_cmt_fence;
  output [DW-1:0] sq_cmt_dw_addr;
  output [BYTES-1:0] sq_cmt_mask;
  output [XW-1:0] sq_cmt_data;
  output [SW-1:0] sq_cmt_ssn;
  output sq_cmt_hint_valid;
  output [WW-1:0] sq_cmt_way;
  output sq_cmt_owned;
  input sb_cmt_ready;
  input [SW-1:0] sb_ssn_oldest;
  input sb_ssn_any;
  input regs_mode_pending;
  input regs_en_clkgate;
  input [SW-1:0] rrb_max_ptr;
  input rrb_max_ptr_valid;
  input coh_resv_ok;
  input atom_dev_st_open;

  // Status
  output [SW-1:0] sq_oldest_ssn;
  output sq_oldest_any;
  output [SW-1:0] sq_noaddr_ssn;
  output sq_noaddr_any;
  output [SW-1:0] sq_atomic_ssn;
  output sq_atomic_any;
  output sq_flush_valid;
  output [SW-1:0] sq_flush_ssn;
  output reg sq_st_issued_valid;
  output reg [DW-1:0] sq_st_issued_dw_addr;
  output reg [BYTES-1:0] sq_st_issued_mask;
  output reg [SW-1:0] sq_st_issued_ssn;
  output sq_stdata_valid;
  output [IW-1:0] sq_stdata_idx;
  output sq_leave_valid;
  output [IW-1:0] sq_leave_idx;
  output sq_empty;
  output sq_line_busy;
  input [LW-1:0] atom_line_q;

  // Address-rule query
  input lq_rrbq_valid;
  input [LW-1:0] lq_rrbq_line;
  input [SW-1:0] lq_rrbq_ptr;
  output sq_rrbq_ok;

  // Atomics and device stores
  output sq_atom_valid;
  output [IW-1:0] sq_atom_idx;
  output [2:0] sq_atom_type;
  output [3:0] sq_atom_amo_op;
  output sq_atom_aq;
  output sq_atom_rl;
  output sq_atom_device;
  output [AW-1:0] sq_atom_addr;
  output [1:0] sq_atom_size;
  output [XW-1:0] sq_atom_data;
  output [SW-1:0] sq_atom_ssn;
  output [RW-1:0] sq_atom_rob;
  input atom_sq_ready;
  input atom_done_valid;
  input [IW-1:0] atom_done_idx;
  input atom_cpl_valid;
  input [RW-1:0] atom_cpl_rob;
  input [1:0] atom_cpl_exc;
  input [XW-1:0] atom_cpl_data;
  output sq_cpl_atom_ready;

  // Events and power
  output reg sq_ev_store;
  output sq_pwr_gated;

  // --------------------------------------------------------------------------
  // Entry state, flattened
  // --------------------------------------------------------------------------

  wire [      N-1:0] entry_valid;
  wire [      N-1:0] entry_committed;
  wire [      N-1:0] entry_addr_valid;
  wire [      N-1:0] entry_data_valid;
  wire [    N*2-1:0] entry_exc;
  wire [      N-1:0] entry_taken;
  wire [      N-1:0] entry_done;
  wire [    N*3-1:0] entry_type;
  wire [   N*RW-1:0] entry_rob;
  wire [   N*SW-1:0] entry_ssn;
  wire [    N*4-1:0] entry_amo_op;
  wire [      N-1:0] entry_aq;
  wire [      N-1:0] entry_rl;
  wire [      N-1:0] entry_marker;
  wire [      N-1:0] entry_pred_o;

  wire [   N*AW-1:0] entry_addr;
  wire [    N*2-1:0] entry_size;
  wire [N*BYTES-1:0] entry_mask;
  wire [   N*XW-1:0] entry_data;
  wire [      N-1:0] entry_device;

  wire [      N-1:0] is_store;
  wire [      N-1:0] is_atomic;
  wire [      N-1:0] is_fence;
  wire [      N-1:0] is_amo_sc;
  wire [      N-1:0] no_exc;
  wire [   N*DW-1:0] entry_dw_addr;
  wire [   N*LW-1:0] entry_line;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_decode
      wire [2:0] op_type = entry_type[entry*3+:3];
      assign is_store[entry]  = (op_type == GRF_SOP_STORE);
      assign is_fence[entry]  = (op_type == GRF_SOP_FENCE);
      assign is_amo_sc[entry] = (op_type == GRF_SOP_AMO) | (op_type == GRF_SOP_SC);
      assign is_atomic[entry] = is_amo_sc[entry] | (op_type == GRF_SOP_LR);
      assign no_exc[entry]    = (entry_exc[entry*2+:2] == GRF_EXC_NONE);
      assign entry_dw_addr[entry*DW+:DW] = entry_addr[entry*AW+3+:DW];
      assign entry_line[entry*LW+:LW]    = entry_addr[entry*AW+GRF_LINE_OFF_W+:LW];
    end
  endgenerate

  // Plain cacheable stores with an address, the only entries that hold hints
  wire [ N-1:0] plain_store = entry_valid & entry_addr_valid & is_store & ~entry_device & no_exc;

  // --------------------------------------------------------------------------
  // Flush register
  // --------------------------------------------------------------------------

  // The flush is applied one cycle after the port, in the same cycle as in
  // the LQ and the load pipes, so that sq_flush_valid and sq_flush_ssn leave
  // the unit without a path from the port.
  reg flush_valid_q;
  reg [RW-1:0] flush_rob_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
      flush_rob_q   <= {RW{1'b0}};
    end else begin
      flush_valid_q <= core_flush_valid;
      flush_rob_q   <= core_flush_rob;
    end
  end

  // --------------------------------------------------------------------------
  // Queue pointers and flush
  // --------------------------------------------------------------------------

  wire [IW-1:0] head;
  wire [IW-1:0] tail;
  wire [CW-1:0] count;
  wire [SW-1:0] ssn_next;
  wire [CW-1:0] free_count;
  wire [ N-1:0] head_onehot;
  wire [ N-1:0] tail_onehot;
  wire [ N-1:0] from_head;
  wire [ N-1:0] retire_onehot;
  wire [ N-1:0] flush_remove;
  wire [ N-1:0] flush_orphan;
  wire          alloc_fire;
  wire          leave_fire;

  grf_sq_ptr u_ptr (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_fire      (alloc_fire),
      .leave_fire      (leave_fire),
      .core_retire_st  (core_retire_st),
      .flush_valid     (flush_valid_q),
      .flush_rob       (flush_rob_q),
      .sb_ssn_oldest   (sb_ssn_oldest),
      .sb_ssn_any      (sb_ssn_any),
      .entry_valid     (entry_valid),
      .entry_committed (entry_committed),
      .entry_taken     (entry_taken),
      .entry_rob       (entry_rob),
      .entry_ssn       (entry_ssn),
      .head            (head),
      .tail            (tail),
      .count           (count),
      .ssn_next        (ssn_next),
      .free_count      (free_count),
      .head_onehot     (head_onehot),
      .tail_onehot     (tail_onehot),
      .from_head       (from_head),
      .retire_onehot   (retire_onehot),
      .flush_remove    (flush_remove),
      .flush_orphan    (flush_orphan),
      .sq_flush_valid  (sq_flush_valid),
      .sq_flush_ssn    (sq_flush_ssn)
  );

  assign lsu_sq_free  = free_count;
  assign lsu_sq_tail  = tail;
  assign lsu_ssn_next = ssn_next;
  assign sq_ssn_next  = ssn_next;

  // --------------------------------------------------------------------------
  // Head entry
  // --------------------------------------------------------------------------

  wire head_valid;
  wire head_committed;
  wire head_addr_valid;
  wire head_no_exc;
  wire head_taken;
  wire head_done;
  wire head_store;
  wire head_atomic;
  wire head_fence;
  wire head_marker;
  wire head_pred_o;
  wire head_device;
  wire [2:0] head_type;
  wire [RW-1:0] head_rob;
  wire [SW-1:0] head_ssn;
  wire [3:0] head_amo_op;
  wire head_aq;
  wire head_rl;
  wire [AW-1:0] head_addr;
  wire [1:0] head_size;
  wire [BYTES-1:0] head_mask;
  wire [XW-1:0] head_data;

  grf_sq_head u_head (
      .head_onehot     (head_onehot),
      .entry_valid     (entry_valid),
      .entry_committed (entry_committed),
      .entry_addr_valid(entry_addr_valid),
      .entry_no_exc    (no_exc),
      .entry_taken     (entry_taken),
      .entry_done      (entry_done),
      .entry_store     (is_store),
      .entry_atomic    (is_atomic),
      .entry_fence     (is_fence),
      .entry_marker    (entry_marker),
      .entry_pred_o    (entry_pred_o),
      .entry_device    (entry_device),
      .entry_type      (entry_type),
      .entry_rob       (entry_rob),
      .entry_ssn       (entry_ssn),
      .entry_amo_op    (entry_amo_op),
      .entry_aq        (entry_aq),
      .entry_rl        (entry_rl),
      .entry_addr      (entry_addr),
      .entry_size      (entry_size),
      .entry_mask      (entry_mask),
      .entry_data      (entry_data),
      .head_valid      (head_valid),
      .head_committed  (head_committed),
      .head_addr_valid (head_addr_valid),
      .head_no_exc     (head_no_exc),
      .head_taken      (head_taken),
      .head_done       (head_done),
      .head_store      (head_store),
      .head_atomic     (head_atomic),
      .head_fence      (head_fence),
      .head_marker     (head_marker),
      .head_pred_o     (head_pred_o),
      .head_device     (head_device),
      .head_type       (head_type),
      .head_rob        (head_rob),
      .head_ssn        (head_ssn),
      .head_amo_op     (head_amo_op),
      .head_aq         (head_aq),
      .head_rl         (head_rl),
      .head_addr       (head_addr),
      .head_size       (head_size),
      .head_mask       (head_mask),
      .head_data       (head_data)
  );

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  // The core allocates nothing in the cycle that applies a flush, and the
  // flush wins if it does.
  assign alloc_fire = core_st_alloc_valid & ~flush_valid_q;
  wire alloc_fence = (core_st_alloc_type == GRF_SOP_FENCE);
  wire alloc_marker = alloc_fence & (core_st_alloc_fence_tso |
      (core_st_alloc_fence_pred[GRF_FENCE_W] & core_st_alloc_fence_succ[GRF_FENCE_W]));
  wire alloc_pred_o = alloc_fence & core_st_alloc_fence_pred[GRF_FENCE_O];
  wire [N-1:0] alloc_onehot = {N{alloc_fire}} & tail_onehot;

  // --------------------------------------------------------------------------
  // Issue register
  // --------------------------------------------------------------------------

  // The store issue port is registered and acted on one cycle later, which
  // keeps the port off the completion, hint and grf_atom paths. An issue
  // whose entry is gone by then (given in the apply cycle of a flush that
  // removes it) is dropped.
  reg issue_valid_q;
  reg [IW-1:0] issue_idx_q;
  reg [AW-1:0] issue_addr_q;
  reg [1:0] issue_size_q;
  reg [XW-1:0] issue_data_q;
  reg issue_device_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q  <= 1'b0;
      issue_idx_q    <= {IW{1'b0}};
      issue_size_q   <= 2'b00;
      issue_device_q <= 1'b0;
    end else begin
      issue_valid_q <= core_st_issue_valid;
      if (core_st_issue_valid) begin
        issue_idx_q    <= core_st_issue_sq_idx;
        issue_size_q   <= core_st_issue_size;
        issue_device_q <= core_st_issue_device;
      end
    end
  end

  always @(posedge clk) begin
    if (core_st_issue_valid) begin
      issue_addr_q <= core_st_issue_addr;
      issue_data_q <= core_st_issue_data;
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  wire [N-1:0] issue_onehot;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_issue_decode
      localparam [IW-1:0] INDEX = entry;
      assign issue_onehot[entry] = issue_valid_q & entry_valid[entry] & (issue_idx_q == INDEX);
    end
  endgenerate

  wire issue_fire = |issue_onehot;

  integer slot;
  reg [   2:0] issue_type;
  reg [  RW-1:0] issue_rob;
  reg [  SW-1:0] issue_ssn;
  always @(*) begin
    issue_type = 3'd0;
    issue_rob  = {RW{1'b0}};
    issue_ssn  = {SW{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      if (issue_onehot[slot]) begin
        issue_type = issue_type | entry_type[slot*3+:3];
        issue_rob  = issue_rob | entry_rob[slot*RW+:RW];
        issue_ssn  = issue_ssn | entry_ssn[slot*SW+:SW];
      end
    end
  end

  wire [BYTES-1:0] issue_mask;
  wire [   XW-1:0] issue_lanes;
  wire [      1:0] issue_exc;
  wire             issue_has_data;
  wire             issue_completes;
  wire             issue_cacheable;
  wire             issue_writes;

  grf_sq_issue u_issue (
      .op_type  (issue_type),
      .offset   (issue_addr_q[2:0]),
      .size     (issue_size_q),
      .data     (issue_data_q),
      .device   (issue_device_q),
      .mask     (issue_mask),
      .lanes    (issue_lanes),
      .exc      (issue_exc),
      .has_data (issue_has_data),
      .completes(issue_completes),
      .cacheable(issue_cacheable),
      .writes   (issue_writes)
  );

  wire          issue_cpl = issue_fire & issue_completes;
  wire          issue_lookup = issue_fire & issue_cacheable;

  // --------------------------------------------------------------------------
  // Commit into the SB, atomics and leaving
  // --------------------------------------------------------------------------

  // The RRB's youngest pointer is taken a cycle late. While a mode change is
  // pending no entry is made, and an entry whose pointer is at or after the
  // head cannot be released before the head store is written, so a head that
  // the old pointer lets through is still covered by the present one.
  reg           max_ptr_valid_q;
  reg  [SW-1:0] max_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_ptr_valid_q <= 1'b0;
      max_ptr_q       <= {SW{1'b0}};
    end else begin
      max_ptr_valid_q <= rrb_max_ptr_valid;
      max_ptr_q       <= rrb_max_ptr;
    end
  end

  wire [SW-1:0] hold_distance = max_ptr_q - head_ssn;
  wire cmt_hold = regs_mode_pending & ~(max_ptr_valid_q & ~hold_distance[SW-1]);
  wire cmt_store = head_store & ~head_device & head_addr_valid & head_no_exc;
  wire cmt_marker = head_fence & head_marker;

  // A fence with O in its predecessor set stays at the head, incomplete,
  // until every older device store has its write response. The loads and
  // stores it orders wait behind it as behind any incomplete fence.
  wire head_fence_held = head_fence & head_pred_o & atom_dev_st_open;

  wire head_hint_hit;
  wire [WW-1:0] head_hint_way;
  wire head_hint_owned;

  // Every leave but a store's commit into the SB can complete SSNs: it can
  // pass an op that never completes or make a fence the head. Such a leave
  // waits for the answer reservation of grf_coh, as an in-order drain does,
  // so that the answers it releases find their credits.
  wire cmt_marker_go = cmt_marker & coh_resv_ok & ~head_fence_held;

  assign sq_cmt_valid      = head_valid & head_committed & (cmt_store | cmt_marker_go) & ~cmt_hold;
  assign sq_cmt_fence      = head_fence;
  assign sq_cmt_dw_addr    = head_addr[AW-1:3];
  assign sq_cmt_mask       = head_fence ? {BYTES{1'b0}} : head_mask;
  assign sq_cmt_data       = head_data;
  assign sq_cmt_ssn        = head_ssn;
  assign sq_cmt_hint_valid = head_hint_hit & ~head_fence;
  assign sq_cmt_way        = head_hint_way;
  assign sq_cmt_owned      = head_hint_owned & ~head_fence;

  wire atom_offer = ~flush_valid_q & head_valid & ~head_taken & head_addr_valid &
      head_no_exc & ((head_atomic & (head_rob == core_rob_head)) |
      (head_store & head_device & head_committed));
  wire atom_fire = atom_offer & atom_sq_ready;
  wire done_at_head = atom_done_valid & (atom_done_idx == head);

  wire leave_commit = sq_cmt_valid & sb_cmt_ready;
  wire leave_quiet = coh_resv_ok & head_valid & head_committed &
      ((head_fence & ~head_marker & ~head_fence_held) | (~head_fence & ~head_no_exc));
  wire leave_atom = coh_resv_ok & head_valid & head_taken & head_committed &
      (head_done | done_at_head);
  assign leave_fire = leave_commit | leave_quiet | leave_atom;
  wire [N-1:0] leave_onehot = {N{leave_fire}} & head_onehot;

  assign sq_atom_valid  = atom_offer;
  assign sq_atom_idx    = head;
  assign sq_atom_type   = head_type;
  assign sq_atom_amo_op = head_amo_op;
  assign sq_atom_aq     = head_aq;
  assign sq_atom_rl     = head_rl;
  assign sq_atom_device = head_device;
  assign sq_atom_addr   = head_addr;
  assign sq_atom_size   = head_size;
  assign sq_atom_data   = head_data >> {head_addr[2:0], 3'b000};
  assign sq_atom_ssn    = head_ssn;
  assign sq_atom_rob    = head_rob;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  grf_sq_entry u_entry (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_onehot    (alloc_onehot),
      .alloc_type      (core_st_alloc_type),
      .alloc_rob       (core_st_alloc_rob),
      .alloc_ssn       (ssn_next),
      .alloc_amo_op    (core_st_alloc_amo_op),
      .alloc_aq        (core_st_alloc_aq),
      .alloc_rl        (core_st_alloc_rl),
      .alloc_marker    (alloc_marker),
      .alloc_pred_o    (alloc_pred_o),
      .leave_onehot    (leave_onehot),
      .flush_remove    (flush_remove),
      .flush_orphan    (flush_orphan),
      .retire_onehot   (retire_onehot),
      .issue_onehot    (issue_onehot),
      .issue_has_data  (issue_has_data),
      .issue_exc       (issue_exc),
      .taken_onehot    ({N{atom_fire}} & head_onehot),
      .atom_done_valid (atom_done_valid),
      .atom_done_idx   (atom_done_idx),
      .entry_valid     (entry_valid),
      .entry_committed (entry_committed),
      .entry_addr_valid(entry_addr_valid),
      .entry_data_valid(entry_data_valid),
      .entry_exc       (entry_exc),
      .entry_taken     (entry_taken),
      .entry_done      (entry_done),
      .entry_type      (entry_type),
      .entry_rob       (entry_rob),
      .entry_ssn       (entry_ssn),
      .entry_amo_op    (entry_amo_op),
      .entry_aq        (entry_aq),
      .entry_rl        (entry_rl),
      .entry_marker    (entry_marker),
      .entry_pred_o    (entry_pred_o)
  );

  // --------------------------------------------------------------------------
  // Store address and data registers
  // --------------------------------------------------------------------------

  grf_sq_data u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_en_clkgate(regs_en_clkgate),
      .issue_valid    (issue_valid_q),
      .write_enable   (issue_onehot),
      .write_addr     (issue_addr_q),
      .write_size     (issue_size_q),
      .write_mask     (issue_mask),
      .write_data     (issue_lanes),
      .write_device   (issue_device_q),
      .entry_addr     (entry_addr),
      .entry_size     (entry_size),
      .entry_mask     (entry_mask),
      .entry_data     (entry_data),
      .entry_device   (entry_device),
      .clock_gated    (sq_pwr_gated)
  );

  // --------------------------------------------------------------------------
  // Forwarding
  // --------------------------------------------------------------------------

  wire [N-1:0] forwardable = entry_valid & entry_addr_valid & no_exc &
      ((is_store & ~entry_device) | is_amo_sc);

  genvar pipe;
  generate
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin : g_fwd
      grf_sq_fwd u_fwd (
          .clk              (clk),
          .rst_n            (rst_n),
          .lookup_valid_s1  (dp_fwd_valid_s1[pipe]),
          .lookup_dw_addr_s1(dp_fwd_dw_addr_s1[pipe*DW+:DW]),
          .lookup_mask_s1   (dp_fwd_mask_s1[pipe*BYTES+:BYTES]),
          .lookup_ptr_s1    (dp_fwd_ptr_s1[pipe*SW+:SW]),
          .entry_forwardable(forwardable),
          .entry_dw_addr    (entry_dw_addr),
          .entry_ssn        (entry_ssn),
          .entry_mask       (entry_mask),
          .entry_data       (entry_data),
          .entry_data_valid (entry_data_valid),
          .entry_atomic     (is_amo_sc),
          .from_head        (from_head),
          .fwd_mask_s2      (sq_fwd_mask_s2[pipe*BYTES+:BYTES]),
          .fwd_data_s2      (sq_fwd_data_s2[pipe*XW+:XW]),
          .fwd_partial_s2   (sq_fwd_partial_s2[pipe]),
          .fwd_nodata_s2    (sq_fwd_nodata_s2[pipe]),
          .fwd_wait_idx_s2  (sq_fwd_wait_idx_s2[pipe*IW+:IW]),
          .fwd_ssn_s2       (sq_fwd_ssn_s2[pipe*SW+:SW])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Hints and lookups
  // --------------------------------------------------------------------------

  grf_sq_hint u_hint (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_alloc     (alloc_onehot),
      .entry_lookup_set({N{issue_lookup}} & issue_onehot),
      .entry_drop      (leave_onehot | flush_remove),
      .entry_line      (entry_line),
      .entry_ssn       (entry_ssn),
      .entry_line_valid(plain_store),
      .from_head       (from_head),
      .head_onehot     (head_onehot),
      .dp_lkp_ready_t0 (dp_lkp_ready_t0),
      .dp_hint_valid_t2(dp_hint_valid_t2),
      .dp_hint_idx_t2  (dp_hint_idx_t2),
      .dp_hint_hit_t2  (dp_hint_hit_t2),
      .dp_hint_way_t2  (dp_hint_way_t2),
      .dp_hint_owned_t2(dp_hint_owned_t2),
      .dp_fill_valid   (dp_fill_valid),
      .dp_fill_line    (dp_fill_line),
      .dp_fill_way     (dp_fill_way),
      .dp_fill_state   (dp_fill_state),
      .dp_lost_valid   (dp_lost_valid),
      .dp_lost_line    (dp_lost_line),
      .dp_lost_kind    (dp_lost_kind),
      .sq_lkp_valid_t0 (sq_lkp_valid_t0),
      .sq_lkp_idx_t0   (sq_lkp_idx_t0),
      .sq_lkp_line_t0  (sq_lkp_line_t0),
      .sq_lkp_ssn_t0   (sq_lkp_ssn_t0),
      .head_hint_hit   (head_hint_hit),
      .head_hint_way   (head_hint_way),
      .head_hint_owned (head_hint_owned)
  );

  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------

  grf_sq_cpl u_cpl (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush_valid      (flush_valid_q),
      .entry_remove     (flush_remove),
      .entry_rob        (entry_rob),
      .from_head        (from_head),
      .issue_cpl_valid  (issue_cpl),
      .issue_cpl_idx    (issue_idx_q),
      .issue_cpl_rob    (issue_rob),
      .issue_cpl_exc    (issue_exc),
      .fence_cpl_valid  (alloc_fire & alloc_fence),
      .fence_cpl_idx    (tail),
      .fence_cpl_rob    (core_st_alloc_rob),
      .atom_cpl_valid   (atom_cpl_valid),
      .atom_cpl_rob     (atom_cpl_rob),
      .atom_cpl_exc     (atom_cpl_exc),
      .atom_cpl_data    (atom_cpl_data),
      .sq_cpl_atom_ready(sq_cpl_atom_ready),
      .lsu_st_cpl_valid (lsu_st_cpl_valid),
      .lsu_st_cpl_rob   (lsu_st_cpl_rob),
      .lsu_st_cpl_exc   (lsu_st_cpl_exc),
      .lsu_st_cpl_data  (lsu_st_cpl_data)
  );

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  grf_sq_status u_status (
      .count            (count),
      .from_head        (from_head),
      .head_fence       (head_fence),
      .head_fence_held  (head_fence_held),
      .head_taken       (head_taken),
      .head_done        (head_done),
      .head_device      (head_device),
      .head_ssn         (head_ssn),
      .entry_valid      (entry_valid),
      .entry_addr_valid (entry_addr_valid),
      .entry_committed  (entry_committed),
      .entry_done       (entry_done),
      .entry_fence      (is_fence),
      .entry_pred_o     (entry_pred_o),
      .entry_atomic     (is_atomic),
      .entry_plain_store(plain_store),
      .entry_ssn        (entry_ssn),
      .entry_line       (entry_line),
      .atom_line_q      (atom_line_q),
      .sq_oldest_ssn    (sq_oldest_ssn),
      .sq_oldest_any    (sq_oldest_any),
      .sq_noaddr_ssn    (sq_noaddr_ssn),
      .sq_noaddr_any    (sq_noaddr_any),
      .sq_atomic_ssn    (sq_atomic_ssn),
      .sq_atomic_any    (sq_atomic_any),
      .sq_empty         (sq_empty),
      .sq_line_busy     (sq_line_busy)
  );

  // --------------------------------------------------------------------------
  // Address-rule query
  // --------------------------------------------------------------------------

  // Fences carry no address and are left out, as are ops already performed
  wire [N-1:0] rrbq_open = entry_valid & ~is_fence & ~(entry_taken & (entry_done | entry_device));

  grf_sq_rrbq u_rrbq (
      .clk             (clk),
      .rst_n           (rst_n),
      .lq_rrbq_valid   (lq_rrbq_valid),
      .lq_rrbq_line    (lq_rrbq_line),
      .lq_rrbq_ptr     (lq_rrbq_ptr),
      .entry_open      (rrbq_open),
      .entry_addr_valid(entry_addr_valid),
      .entry_line      (entry_line),
      .entry_ssn       (entry_ssn),
      .sq_rrbq_ok      (sq_rrbq_ok)
  );

  // --------------------------------------------------------------------------
  // Notifications
  // --------------------------------------------------------------------------

  // Leave and data pulses come two cycles late, in the s3 cycle of the last
  // load whose s1 compare could still see the old state, so that a load told
  // to wait on an entry can never miss the pulse that wakes it.
  reg [1:0] leave_pipe_valid;
  reg [2*IW-1:0] leave_pipe_idx;
  reg [1:0] stdata_pipe_valid;
  reg [2*IW-1:0] stdata_pipe_idx;

  wire issue_removed = |(issue_onehot & flush_remove);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_pipe_valid     <= 2'b00;
      leave_pipe_idx       <= {2 * IW{1'b0}};
      stdata_pipe_valid    <= 2'b00;
      stdata_pipe_idx      <= {2 * IW{1'b0}};
      sq_st_issued_valid   <= 1'b0;
      sq_st_issued_dw_addr <= {DW{1'b0}};
      sq_st_issued_mask    <= {BYTES{1'b0}};
      sq_st_issued_ssn     <= {SW{1'b0}};
      sq_ev_store          <= 1'b0;
    end else begin
      leave_pipe_valid  <= {leave_pipe_valid[0], leave_fire};
      leave_pipe_idx    <= {leave_pipe_idx[0+:IW], head};
      stdata_pipe_valid <= {stdata_pipe_valid[0], issue_fire & issue_has_data & ~issue_removed};
      stdata_pipe_idx   <= {stdata_pipe_idx[0+:IW], issue_idx_q};
      sq_st_issued_valid <= issue_fire & issue_writes & ~issue_removed;
      if (issue_fire) begin
        sq_st_issued_dw_addr <= issue_addr_q[AW-1:3];
        sq_st_issued_mask    <= issue_mask;
        sq_st_issued_ssn     <= issue_ssn;
      end
      sq_ev_store <= |(retire_onehot & is_store);
    end
  end

  assign sq_leave_valid  = leave_pipe_valid[1];
  assign sq_leave_idx    = leave_pipe_idx[IW+:IW];
  assign sq_stdata_valid = stdata_pipe_valid[1];
  assign sq_stdata_idx   = stdata_pipe_idx[IW+:IW];

endmodule
