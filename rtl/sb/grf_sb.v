// ============================================================================
// grf_sb.v : committed-store buffer
// ============================================================================

module grf_sb (
    clk,
    rst_n,
    regs_mode_active,
    regs_mode_pending,
    regs_en_rrb,
    regs_en_clkgate,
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
    sq_oldest_ssn,
    sq_oldest_any,
    sb_ssn_oldest,
    sb_ssn_any,
    sb_empty,
    atom_line_q,
    sb_line_busy,
    sb_drn_valid_d0,
    sb_drn_idx_d0,
    sb_drn_line_d0,
    sb_drn_way_d0,
    sb_drn_data_d0,
    sb_drn_mask_d0,
    sb_drn_ooo_d0,
    sb_drn_chain_d0,
    dp_drn_ready_d0,
    sb_rrb_valid_d0,
    sb_rrb_line_d0,
    sb_rrb_way_d0,
    sb_rrb_ptr_d0,
    rrb_sb_grant_d0,
    sb_rrb_same_d0,
    lq_rrb_line,
    sb_lq_same,
    sb_alloc_vec,
    sb_alloc_line,
    sb_boundary_valid,
    sb_bound_valid,
    sb_bound_ssn,
    rrb_group_full,
    rrb_rel_pending,
    coh_resv_ok,
    rrb_max_ptr,
    rrb_max_ptr_valid,
    dp_drn_done_valid_d2,
    dp_drn_done_idx_d2,
    dp_drn_done_ok_d2,
    dp_drn_done_lost_d2,
    dp_snp_line_valid_m1,
    dp_snp_line_m1,
    dp_snp_line_valid_m2,
    dp_snp_line_m2,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_way,
    dp_fill_state,
    dp_lost_valid,
    dp_lost_line,
    sb_prb_valid,
    sb_prb_idx,
    sb_prb_line,
    sb_prb_oldest,
    sb_prb_ssn,
    dp_prb_ready,
    dp_prb_res_valid,
    dp_prb_res_idx,
    dp_prb_res_owned,
    dp_prb_res_way,
    dp_prb_res_mshr,
    dp_prb_res_retry,
    mshr_err_valid,
    mshr_err_line,
    sb_err_drop_valid,
    sb_err_drop_line,
    dp_fwd_valid_s1,
    dp_fwd_dw_addr_s1,
    dp_fwd_mask_s1,
    sb_fwd_mask_s2,
    sb_fwd_data_s2,
    lq_rrbq_valid,
    lq_rrbq_line,
    sb_rrbq_ok,
    sb_ev_drain,
    sb_clk_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_SB_ENTRIES;
  localparam integer IDX_W = GRF_SB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer PIPES = GRF_LD_PORTS;
  localparam integer IDLE_W = 5;
  localparam [IDLE_W-1:0] IDLE_LIMIT = GRF_IDLE_GATE_CYCLES[IDLE_W-1:0];

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  input clk;
  input rst_n;

  // Mode and enables
  input [1:0] regs_mode_active;
  input regs_mode_pending;
  input regs_en_rrb;
  input regs_en_clkgate;

  // Commit
  input sq_cmt_valid;
  input sq_cmt_fence;
  input [GRF_DW_ADDR_W-1:0] sq_cmt_dw_addr;
  input [GRF_DW_BYTES-1:0] sq_cmt_mask;
  input [GRF_DATA_W-1:0] sq_cmt_data;
  input [SSN_W-1:0] sq_cmt_ssn;
  input sq_cmt_hint_valid;
  input [WAY_W-1:0] sq_cmt_way;
  input sq_cmt_owned;
  output sb_cmt_ready;

  // Store sequence and status
  input [SSN_W-1:0] sq_oldest_ssn;
  input sq_oldest_any;
  output [SSN_W-1:0] sb_ssn_oldest;
  output sb_ssn_any;
  output sb_empty;
  input [LINE_W-1:0] atom_line_q;
  output sb_line_busy;

  // Drain
  output sb_drn_valid_d0;
  output [IDX_W-1:0] sb_drn_idx_d0;
  output [LINE_W-1:0] sb_drn_line_d0;
  output [WAY_W-1:0] sb_drn_way_d0;
  output [GRF_LINE_W-1:0] sb_drn_data_d0;
  output [GRF_LINE_BYTES-1:0] sb_drn_mask_d0;
  output sb_drn_ooo_d0;
  output sb_drn_chain_d0;
  input dp_drn_ready_d0;
  output sb_rrb_valid_d0;
  output [LINE_W-1:0] sb_rrb_line_d0;
  output [WAY_W-1:0] sb_rrb_way_d0;
  output [SSN_W-1:0] sb_rrb_ptr_d0;
  input rrb_sb_grant_d0;
  output [ENTRIES-1:0] sb_rrb_same_d0;
  input [LINE_W-1:0] lq_rrb_line;
  output [ENTRIES-1:0] sb_lq_same;
  output [ENTRIES-1:0] sb_alloc_vec;
  output [LINE_W-1:0] sb_alloc_line;
  output sb_boundary_valid;
  output sb_bound_valid;
  output [SSN_W-1:0] sb_bound_ssn;
  input rrb_group_full;
  input rrb_rel_pending;
  input coh_resv_ok;
  input [SSN_W-1:0] rrb_max_ptr;
  input rrb_max_ptr_valid;
  input dp_drn_done_valid_d2;
  input [IDX_W-1:0] dp_drn_done_idx_d2;
  input dp_drn_done_ok_d2;
  input dp_drn_done_lost_d2;

  // Snoop lines and broadcasts
  input dp_snp_line_valid_m1;
  input [LINE_W-1:0] dp_snp_line_m1;
  input dp_snp_line_valid_m2;
  input [LINE_W-1:0] dp_snp_line_m2;
  input dp_fill_valid;
  input [LINE_W-1:0] dp_fill_line;
  input [WAY_W-1:0] dp_fill_way;
  input [1:0] dp_fill_state;
  input dp_lost_valid;
  input [LINE_W-1:0] dp_lost_line;

  // Ownership probes and fill errors
  output sb_prb_valid;
  output [IDX_W-1:0] sb_prb_idx;
  output [LINE_W-1:0] sb_prb_line;
  output sb_prb_oldest;
  output [SSN_W-1:0] sb_prb_ssn;
  input dp_prb_ready;
  input dp_prb_res_valid;
  input [IDX_W-1:0] dp_prb_res_idx;
  input dp_prb_res_owned;
  input [WAY_W-1:0] dp_prb_res_way;
  input dp_prb_res_mshr;
  input dp_prb_res_retry;
  input mshr_err_valid;
  input [LINE_W-1:0] mshr_err_line;
  output sb_err_drop_valid;
  output [LINE_W-1:0] sb_err_drop_line;

  // Forwarding
  input [PIPES-1:0] dp_fwd_valid_s1;
  input [PIPES*GRF_DW_ADDR_W-1:0] dp_fwd_dw_addr_s1;
  input [PIPES*GRF_DW_BYTES-1:0] dp_fwd_mask_s1;
  output [PIPES*GRF_DW_BYTES-1:0] sb_fwd_mask_s2;
  output [PIPES*GRF_DATA_W-1:0] sb_fwd_data_s2;

  // Address-rule query
  input lq_rrbq_valid;
  input [LINE_W-1:0] lq_rrbq_line;
  output reg sb_rrbq_ok;

  // Events and power
  output sb_ev_drain;
  output sb_clk_gated;

  // --------------------------------------------------------------------------
  // Internal buses
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] entry_live;
  wire [ENTRIES-1:0] entry_head;
  wire [ENTRIES-1:0] entry_fence_after;
  wire [ENTRIES-1:0] entry_owned;
  wire [ENTRIES-1:0] entry_inflight;
  wire [ENTRIES-1:0] entry_closed;
  wire [ENTRIES-1:0] entry_drop;
  wire [ENTRIES-1:0] entry_failing;
  wire [ENTRIES-1:0] entry_failed;
  wire [ENTRIES-1:0] slot_reserved;
  wire [ENTRIES-1:0] alloc_vec;
  wire [ENTRIES-1:0] merge_vec;
  wire [ENTRIES-1:0] drain_done_ok;
  wire [ENTRIES-1:0] drain_cancel_lost;
  wire [ENTRIES-1:0] cmt_same;
  wire [ENTRIES-1:0] cmt_greater;
  wire [LINE_W-1:0] cmt_line;
  wire [2:0] cmt_dword;
  wire [ENTRIES*LINE_W-1:0] entry_line;
  wire [ENTRIES*GRF_LINE_W-1:0] entry_data;
  wire [ENTRIES*GRF_LINE_BYTES-1:0] entry_mask;
  wire [ENTRIES*SSN_W-1:0] entry_ssn_old;
  wire [ENTRIES*SSN_W-1:0] entry_ptr;
  wire [ENTRIES*WAY_W-1:0] entry_way;
  wire [ENTRIES*ENTRIES-1:0] entry_older;
  wire [ENTRIES*ENTRIES-1:0] entry_greater;
  wire [ENTRIES*ENTRIES-1:0] entry_same;
  wire [ENTRIES*ENTRIES-1:0] entry_fenced;
  wire clk_store;

  // --------------------------------------------------------------------------
  // Clock gate for the entry storage
  // --------------------------------------------------------------------------

  // The storage is written only by a commit, and the commit valid opens the
  // gate in its own cycle, so gating adds no latency.
  reg [IDLE_W-1:0] idle_q;
  wire gate_open = ~regs_en_clkgate | sq_cmt_valid | (idle_q != IDLE_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (sq_cmt_valid) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (idle_q != IDLE_LIMIT) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  grf_clkgate u_clkgate (
      .clk        (clk),
      .enable     (gate_open),
      .test_enable(1'b0),
      .clk_gated  (clk_store)
  );

  assign sb_clk_gated = ~gate_open;

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------

  grf_sb_alloc u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_mode_active (regs_mode_active),
      .sq_cmt_valid     (sq_cmt_valid),
      .sq_cmt_fence     (sq_cmt_fence),
      .sq_cmt_dw_addr   (sq_cmt_dw_addr),
      .sb_cmt_ready     (sb_cmt_ready),
      .entry_line       (entry_line),
      .entry_closed     (entry_closed),
      .entry_failing    (entry_failing),
      .entry_free       (drain_done_ok | entry_drop),
      .slot_reserved    (slot_reserved),
      .entry_live       (entry_live),
      .entry_fence_after(entry_fence_after),
      .alloc_vec        (alloc_vec),
      .merge_vec        (merge_vec),
      .cmt_line         (cmt_line),
      .cmt_dword        (cmt_dword),
      .cmt_same         (cmt_same),
      .cmt_greater      (cmt_greater)
  );

  grf_sb_store u_store (
      .clk_gated        (clk_store),
      .alloc_vec        (alloc_vec),
      .merge_vec        (merge_vec),
      .entry_live       (entry_live),
      .entry_fence_after(entry_fence_after),
      .cmt_line         (cmt_line),
      .cmt_dword        (cmt_dword),
      .cmt_same         (cmt_same),
      .cmt_greater      (cmt_greater),
      .sq_cmt_mask      (sq_cmt_mask),
      .sq_cmt_data      (sq_cmt_data),
      .sq_cmt_ssn       (sq_cmt_ssn),
      .entry_line       (entry_line),
      .entry_data       (entry_data),
      .entry_mask       (entry_mask),
      .entry_ssn_old    (entry_ssn_old),
      .entry_ptr        (entry_ptr),
      .entry_older      (entry_older),
      .entry_greater    (entry_greater),
      .entry_same       (entry_same),
      .entry_fenced     (entry_fenced)
  );

  grf_sb_own u_own (
      .clk              (clk),
      .rst_n            (rst_n),
      .entry_live       (entry_live),
      .entry_head       (entry_head),
      .entry_inflight   (entry_inflight),
      .entry_line       (entry_line),
      .entry_ssn_old    (entry_ssn_old),
      .entry_older      (entry_older),
      .alloc_vec        (alloc_vec),
      .merge_vec        (merge_vec),
      .cmt_line         (cmt_line),
      .sq_cmt_hint_valid(sq_cmt_hint_valid),
      .sq_cmt_way       (sq_cmt_way),
      .sq_cmt_owned     (sq_cmt_owned),
      .drain_cancel_lost(drain_cancel_lost),
      .dp_fill_valid    (dp_fill_valid),
      .dp_fill_line     (dp_fill_line),
      .dp_fill_way      (dp_fill_way),
      .dp_fill_state    (dp_fill_state),
      .dp_lost_valid    (dp_lost_valid),
      .dp_lost_line     (dp_lost_line),
      .sb_prb_valid     (sb_prb_valid),
      .sb_prb_idx       (sb_prb_idx),
      .sb_prb_line      (sb_prb_line),
      .sb_prb_oldest    (sb_prb_oldest),
      .sb_prb_ssn       (sb_prb_ssn),
      .dp_prb_ready     (dp_prb_ready),
      .dp_prb_res_valid (dp_prb_res_valid),
      .dp_prb_res_idx   (dp_prb_res_idx),
      .dp_prb_res_owned (dp_prb_res_owned),
      .dp_prb_res_way   (dp_prb_res_way),
      .dp_prb_res_mshr  (dp_prb_res_mshr),
      .dp_prb_res_retry (dp_prb_res_retry),
      .mshr_err_valid   (mshr_err_valid),
      .mshr_err_line    (mshr_err_line),
      .coh_resv_ok      (coh_resv_ok),
      .entry_owned      (entry_owned),
      .entry_way        (entry_way),
      .entry_drop       (entry_drop),
      .entry_failing    (entry_failing),
      .entry_failed     (entry_failed),
      .slot_reserved    (slot_reserved),
      .sb_err_drop_valid(sb_err_drop_valid),
      .sb_err_drop_line (sb_err_drop_line)
  );

  grf_sb_drain u_drain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_mode_active    (regs_mode_active),
      .regs_mode_pending   (regs_mode_pending),
      .regs_en_rrb         (regs_en_rrb),
      .entry_live          (entry_live),
      .entry_head          (entry_head),
      .entry_owned         (entry_owned),
      .entry_way           (entry_way),
      .entry_line          (entry_line),
      .entry_data          (entry_data),
      .entry_mask          (entry_mask),
      .entry_ssn_old       (entry_ssn_old),
      .entry_ptr           (entry_ptr),
      .entry_older         (entry_older),
      .entry_greater       (entry_greater),
      .entry_same          (entry_same),
      .entry_fenced        (entry_fenced),
      .alloc_vec           (alloc_vec),
      .entry_drop          (entry_drop),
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
      .dp_lost_valid       (dp_lost_valid),
      .dp_lost_line        (dp_lost_line),
      .entry_inflight      (entry_inflight),
      .entry_closed        (entry_closed),
      .drain_done_ok       (drain_done_ok),
      .drain_cancel_lost   (drain_cancel_lost)
  );

  // A store whose fill failed forwards nothing while it waits to be dropped
  wire [ENTRIES-1:0] fwd_live = entry_live & ~entry_failed;

  genvar pipe;
  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_fwd
      grf_sb_fwd u_fwd (
          .clk           (clk),
          .rst_n         (rst_n),
          .fwd_valid_s1  (dp_fwd_valid_s1[pipe]),
          .fwd_dw_addr_s1(dp_fwd_dw_addr_s1[pipe*GRF_DW_ADDR_W+:GRF_DW_ADDR_W]),
          .fwd_mask_s1   (dp_fwd_mask_s1[pipe*GRF_DW_BYTES+:GRF_DW_BYTES]),
          .entry_live    (fwd_live),
          .entry_line    (entry_line),
          .entry_mask    (entry_mask),
          .entry_data    (entry_data),
          .entry_older   (entry_older),
          .fwd_mask_s2   (sb_fwd_mask_s2[pipe*GRF_DW_BYTES+:GRF_DW_BYTES]),
          .fwd_data_s2   (sb_fwd_data_s2[pipe*GRF_DATA_W+:GRF_DATA_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Head and oldest incomplete store
  // --------------------------------------------------------------------------

  // The SSN report already counts a drain written this cycle as complete, so
  // the RRB sees the store complete in the cycle after its array write. The
  // two oldest entries are ranked a cycle ahead, and only the drain result is
  // applied late, so the report leaves through one compare and a mux. A store
  // committed this cycle with a slot free is ranked behind every entry. When
  // it merges instead, its entry is open and cannot drain next cycle, so its
  // place never shows.
  wire [ENTRIES-1:0] live_after = entry_live & ~drain_done_ok;
  wire [ENTRIES-1:0] remain = live_after & ~entry_drop;
  wire [ENTRIES-1:0] rank_first;
  wire [ENTRIES-1:0] rank_second;
  wire [ENTRIES-1:0] line_hold;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_head
      wire [ENTRIES-1:0] older = entry_older[entry*ENTRIES+:ENTRIES];
      assign entry_head[entry] = entry_live[entry] & ~|(older & entry_live);
      assign rank_first[entry] = remain[entry] & ~|(older & remain);
      assign rank_second[entry] = remain[entry] & ~rank_first[entry] &
                                  ~|(older & remain & ~rank_first);
      assign line_hold[entry]   = entry_live[entry] & (entry_line[entry*LINE_W+:LINE_W] == atom_line_q);
    end
  endgenerate

  reg [IDX_W-1:0] first_idx;
  reg [SSN_W-1:0] first_ssn;
  reg [SSN_W-1:0] second_ssn;
  integer scan;

  always @(*) begin
    first_idx  = {IDX_W{1'b0}};
    first_ssn  = {SSN_W{1'b0}};
    second_ssn = {SSN_W{1'b0}};
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      first_idx  = first_idx | ({IDX_W{rank_first[scan]}} & scan[IDX_W-1:0]);
      first_ssn  = first_ssn | ({SSN_W{rank_first[scan]}} & entry_ssn_old[scan*SSN_W+:SSN_W]);
      second_ssn = second_ssn | ({SSN_W{rank_second[scan]}} & entry_ssn_old[scan*SSN_W+:SSN_W]);
    end
  end

  wire commit_ranked = sq_cmt_valid & ~sq_cmt_fence & (|(~entry_live & ~slot_reserved));
  wire have_first = |rank_first;
  wire have_second = |rank_second;

  reg head_valid_q;
  reg head_entry_q;
  reg [IDX_W-1:0] head_idx_q;
  reg [SSN_W-1:0] head_ssn_q;
  reg next_valid_q;
  reg [SSN_W-1:0] next_ssn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_entry_q <= 1'b0;
      head_idx_q   <= {IDX_W{1'b0}};
      head_ssn_q   <= {SSN_W{1'b0}};
      next_valid_q <= 1'b0;
      next_ssn_q   <= {SSN_W{1'b0}};
    end else begin
      head_valid_q <= have_first | commit_ranked;
      head_entry_q <= have_first;
      head_idx_q   <= first_idx;
      head_ssn_q   <= have_first ? first_ssn : sq_cmt_ssn;
      next_valid_q <= have_second | (have_first & commit_ranked);
      next_ssn_q   <= have_second ? second_ssn : sq_cmt_ssn;
    end
  end

  wire head_done = dp_drn_done_valid_d2 & dp_drn_done_ok_d2 & head_entry_q &
                   (dp_drn_done_idx_d2 == head_idx_q);
  wire report_any = head_done ? next_valid_q : head_valid_q;
  wire [SSN_W-1:0] report_ssn = head_done ? next_ssn_q : head_ssn_q;

  assign sb_ssn_any    = report_any | sq_oldest_any;
  assign sb_ssn_oldest = report_any ? report_ssn : sq_oldest_ssn;
  assign sb_empty      = ~|entry_live;
  assign sb_line_busy  = |line_hold;

  // --------------------------------------------------------------------------
  // Line matches for the RRB
  // --------------------------------------------------------------------------

  // The RRB keeps a line-match row per SB entry. It is written from the
  // commit line at allocation, and the entries of the same line as a new RRB
  // entry's requester are sent with its request.
  wire [ENTRIES-1:0] drain_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << sb_drn_idx_d0;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_lq_same
      assign sb_lq_same[entry] = entry_line[entry*LINE_W+:LINE_W] == lq_rrb_line;
    end
  endgenerate

  assign sb_rrb_same_d0 = entry_same[sb_drn_idx_d0*ENTRIES+:ENTRIES] | drain_onehot;
  assign sb_alloc_vec   = alloc_vec;
  assign sb_alloc_line  = cmt_line;

  // --------------------------------------------------------------------------
  // Address-rule query
  // --------------------------------------------------------------------------

  // Every SB store is older than the querying load, so only the line counts
  wire [ENTRIES-1:0] rrbq_block;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_rrbq
      assign rrbq_block[entry] = live_after[entry] &
          ~(entry_line[entry*LINE_W+:LINE_W] < lq_rrbq_line);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_rrbq_ok <= 1'b0;
    end else begin
      sb_rrbq_ok <= lq_rrbq_valid & ~|rrbq_block;
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  reg ev_drain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_drain_q <= 1'b0;
    end else begin
      ev_drain_q <= |drain_done_ok;
    end
  end

  assign sb_ev_drain = ev_drain_q;

endmodule
