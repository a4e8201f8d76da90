// ============================================================================
// grf_sb_drain.v : SB drain scheduling by memory-model mode
// ============================================================================

module grf_sb_drain (
    clk,
    rst_n,
    regs_mode_active,
    regs_mode_pending,
    regs_en_rrb,
    entry_live,
    entry_head,
    entry_owned,
    entry_way,
    entry_line,
    entry_data,
    entry_mask,
    entry_ssn_old,
    entry_ptr,
    entry_older,
    entry_greater,
    entry_same,
    entry_fenced,
    alloc_vec,
    entry_drop,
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
    dp_lost_valid,
    dp_lost_line,
    entry_inflight,
    entry_closed,
    drain_done_ok,
    drain_cancel_lost
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_SB_ENTRIES;
  localparam integer IDX_W = GRF_SB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer WAY_W = GRF_WAY_W;

  // A boundary drains only after it has been the head for this many earlier
  // cycles, so that the releases caused by the store ahead of it have already
  // raised rrb_rel_pending.
  localparam integer BOUNDARY_SETTLE = 2;
  localparam integer SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLE_MIN = BOUNDARY_SETTLE[SETTLE_W-1:0] - 1'b1;

  input clk;
  input rst_n;
  input [1:0] regs_mode_active;
  input regs_mode_pending;
  input regs_en_rrb;
  input [ENTRIES-1:0] entry_live;
  input [ENTRIES-1:0] entry_head;
  input [ENTRIES-1:0] entry_owned;
  input [ENTRIES*WAY_W-1:0] entry_way;
  input [ENTRIES*LINE_W-1:0] entry_line;
  input [ENTRIES*GRF_LINE_W-1:0] entry_data;
  input [ENTRIES*GRF_LINE_BYTES-1:0] entry_mask;
  input [ENTRIES*SSN_W-1:0] entry_ssn_old;
  input [ENTRIES*SSN_W-1:0] entry_ptr;
  input [ENTRIES*ENTRIES-1:0] entry_older;
  input [ENTRIES*ENTRIES-1:0] entry_greater;
  input [ENTRIES*ENTRIES-1:0] entry_same;
  input [ENTRIES*ENTRIES-1:0] entry_fenced;
  input [ENTRIES-1:0] alloc_vec;
  input [ENTRIES-1:0] entry_drop;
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
  input dp_snp_line_valid_m1;
  input [LINE_W-1:0] dp_snp_line_m1;
  input dp_snp_line_valid_m2;
  input [LINE_W-1:0] dp_snp_line_m2;
  input dp_lost_valid;
  input [LINE_W-1:0] dp_lost_line;
  output [ENTRIES-1:0] entry_inflight;
  output [ENTRIES-1:0] entry_closed;
  output [ENTRIES-1:0] drain_done_ok;
  output [ENTRIES-1:0] drain_cancel_lost;

  function ssn_before;
    input [SSN_W-1:0] earlier;
    input [SSN_W-1:0] later;
    reg [SSN_W-1:0] distance;
    begin
      distance   = later - earlier;
      ssn_before = (distance != {SSN_W{1'b0}}) && !distance[SSN_W-1];
    end
  endfunction

  reg [ENTRIES-1:0] inflight_q;
  reg [ENTRIES-1:0] closed_q;
  reg [ENTRIES-1:0] in_order_only_q;
  reg [ENTRIES-1:0] boundary_q;
  reg bound_valid_q;
  reg [IDX_W-1:0] bound_idx_q;
  reg [SSN_W-1:0] bound_ssn_q;
  reg [ENTRIES-1:0] head_q;
  reg [SETTLE_W-1:0] settle_q;
  reg sel_valid_q;
  reg [ENTRIES-1:0] sel_q;
  reg [IDX_W-1:0] sel_idx_q;
  reg [LINE_W-1:0] sel_line_q;
  reg [SSN_W-1:0] sel_ptr_q;

  wire relaxed = regs_mode_active == GRF_MODE_RVWMO;
  wire reorder = (regs_mode_active == GRF_MODE_TSO_RRB) & regs_en_rrb & ~regs_mode_pending;

  // --------------------------------------------------------------------------
  // Drain results
  // --------------------------------------------------------------------------

  wire [ ENTRIES-1:0] done_vec = dp_drn_done_valid_d2 ?
                                 ({{(ENTRIES - 1) {1'b0}}, 1'b1} << dp_drn_done_idx_d2) : {ENTRIES{1'b0}};
  wire cancel_seen = dp_drn_done_valid_d2 & ~dp_drn_done_ok_d2;

  assign drain_done_ok     = done_vec & {ENTRIES{dp_drn_done_ok_d2}};
  assign drain_cancel_lost = done_vec & {ENTRIES{~dp_drn_done_ok_d2 & dp_drn_done_lost_d2}};

  // --------------------------------------------------------------------------
  // Boundary release condition
  // --------------------------------------------------------------------------

  wire head_same = (entry_head == head_q) & (|entry_head);
  wire head_settled = head_same & (settle_q >= SETTLE_MIN);
  wire head_release = head_settled & ~rrb_rel_pending;

  // Youngest open boundary, closed when its entry is written or dropped
  wire [ENTRIES-1:0] bound_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << bound_idx_q;
  wire bound_leaving = |(bound_onehot & (drain_done_ok | entry_drop));

  // --------------------------------------------------------------------------
  // Per-entry rules
  // --------------------------------------------------------------------------

  wire fire;
  wire taken_guess;
  wire rrb_refused;
  wire [ENTRIES-1:0] fire_vec = fire ? sel_q : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] base = entry_live & entry_owned & ~inflight_q;
  wire [ENTRIES-1:0] first;
  wire [ENTRIES-1:0] in_order_now;
  wire [ENTRIES-1:0] in_order_next;
  wire [ENTRIES-1:0] reorder_now;
  wire [ENTRIES-1:0] reorder_next;
  wire [ENTRIES-1:0] relaxed_ok;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_rule
      wire [ENTRIES-1:0] older = entry_older[entry*ENTRIES+:ENTRIES];
      wire [ENTRIES-1:0] older_live = older & entry_live;
      wire [ENTRIES-1:0] greater = entry_greater[entry*ENTRIES+:ENTRIES];
      wire [ENTRIES-1:0] same = entry_same[entry*ENTRIES+:ENTRIES];
      wire [SSN_W-1:0] ssn_old = entry_ssn_old[entry*SSN_W+:SSN_W];

      // Older stores not yet in the store pipe
      wire waiting_now = |(older_live & ~inflight_q);
      wire waiting_next = |(older_live & ~inflight_q & ~sel_q);

      // Address rule over the greater-than matrix
      wire may_bypass = &(~older_live | greater);

      wire same_older = |(older_live & same);
      wire fence_block = |(entry_fenced[entry*ENTRIES+:ENTRIES] & entry_live);

      // With the group full, only an entry younger than every pointer can
      // become the boundary. While a boundary is open, only entries younger
      // than the youngest one reorder.
      wire ptr_ok = ~rrb_group_full | ~rrb_max_ptr_valid | ssn_before(rrb_max_ptr, ssn_old);
      wire bound_ok = ~bound_valid_q | older[bound_idx_q];
      wire reorder_base = base[entry] & reorder & may_bypass & ~in_order_only_q[entry] &
                          ~boundary_q[entry] & bound_ok & ptr_ok;

      assign first[entry] = ~|older_live;
      assign in_order_now[entry] = base[entry] &
          (boundary_q[entry] ? first[entry] & head_release : ~waiting_now);
      assign in_order_next[entry] = base[entry] &
          (boundary_q[entry] ? first[entry] & head_release : ~waiting_next);
      assign reorder_now[entry] = reorder_base & waiting_now;
      assign reorder_next[entry] = reorder_base & waiting_next;
      assign relaxed_ok[entry] = base[entry] & ~same_older & ~fence_block;
    end
  endgenerate

  wire [ENTRIES-1:0] eligible_now = relaxed ? relaxed_ok : in_order_now | reorder_now;
  wire [ENTRIES-1:0] eligible_next = relaxed ? relaxed_ok : in_order_next | reorder_next;

  // --------------------------------------------------------------------------
  // Offer in d0 from the entry picked last cycle
  // --------------------------------------------------------------------------

  wire snoop_m1 = dp_snp_line_valid_m1 & (sel_line_q == dp_snp_line_m1);
  wire snoop_m2 = dp_snp_line_valid_m2 & (sel_line_q == dp_snp_line_m2);
  wire lost_now = dp_lost_valid & (sel_line_q == dp_lost_line);
  wire blocked = snoop_m1 | snoop_m2 | lost_now;
  wire sel_first = |(sel_q & first);
  wire sel_in_order = |(sel_q & in_order_now);
  wire sel_reorder = |(sel_q & reorder_now);
  wire sel_relaxed = |(sel_q & relaxed_ok);

  // An in-order drain behind older drains still in the pipe is withheld in a
  // cycle that reports a cancellation, since it could otherwise pass the
  // cancelled store. The store pipe cancels one that is already in d1.
  //
  // Only a drain that completes the oldest incomplete store can satisfy an
  // RRB pointer, and such a drain is never out of order. It waits for the
  // reservation of grf_coh, so that the answers it releases find their RSP
  // credits and buffer room, and a home that returns credits slowly delays
  // the store instead of the answer.
  wire offer_plain = sel_valid_q & ~blocked & coh_resv_ok &
                     (relaxed ? sel_relaxed : sel_in_order & ~(cancel_seen & ~sel_first));
  wire offer_reorder_want = sel_valid_q & ~blocked & ~relaxed & ~sel_in_order & sel_reorder;
  wire mark_boundary = offer_reorder_want & rrb_group_full;
  wire offer_reorder = offer_reorder_want & ~rrb_group_full;

  assign sb_rrb_valid_d0   = offer_reorder & dp_drn_ready_d0;
  assign sb_drn_valid_d0   = offer_plain | (offer_reorder & rrb_sb_grant_d0);
  assign sb_drn_ooo_d0     = offer_reorder;
  assign sb_drn_chain_d0   = offer_plain & ~relaxed & ~sel_first;
  assign sb_boundary_valid = mark_boundary;
  assign fire              = sb_drn_valid_d0 & dp_drn_ready_d0;
  assign rrb_refused       = sb_rrb_valid_d0 & ~rrb_sb_grant_d0;

  // --------------------------------------------------------------------------
  // Pick for the next cycle, oldest first
  // --------------------------------------------------------------------------

  // The entry taken now, or one held by a snoop in m1 that will sit in m2
  // next cycle, is left out so that another entry can use the slot. The pick
  // takes a reordered drain as taken before the RRB answers, to keep the RRB
  // off this path; the d0 checks above correct a wrong guess. The next-cycle
  // rules count the selected entry as taken. The pick is made for all three
  // outcomes and chosen at the end, so the snoop compare and the store pipe's
  // ready only drive the final multiplexer.
  assign taken_guess       = (offer_plain | offer_reorder) & dp_drn_ready_d0;

  localparam integer CASES = 3;
  localparam integer CASE_TAKEN = 0;
  localparam integer CASE_HELD = 1;
  localparam integer CASE_KEPT = 2;

  wire [CASES*ENTRIES-1:0] candidate = {
    eligible_now, eligible_now & ~sel_q, eligible_next & ~sel_q
  };
  wire [CASES*ENTRIES-1:0] case_pick;
  wire [CASES*IDX_W-1:0] case_idx;
  wire [CASES*LINE_W-1:0] case_line;
  wire [CASES*SSN_W-1:0] case_ptr;

  genvar outcome;
  generate
    for (outcome = 0; outcome < CASES; outcome = outcome + 1) begin : g_case
      wire    [ENTRIES-1:0] pool = candidate[outcome*ENTRIES+:ENTRIES];
      wire    [ENTRIES-1:0] oldest;
      reg     [  IDX_W-1:0] idx;
      reg     [ LINE_W-1:0] line;
      reg     [  SSN_W-1:0] ptr;
      integer               scan;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_pick
        assign oldest[entry] = pool[entry] & ~|(pool & entry_older[entry*ENTRIES+:ENTRIES]);
      end

      always @(*) begin
        idx  = {IDX_W{1'b0}};
        line = {LINE_W{1'b0}};
        ptr  = {SSN_W{1'b0}};
        for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
          idx  = idx | ({IDX_W{oldest[scan]}} & scan[IDX_W-1:0]);
          line = line | ({LINE_W{oldest[scan]}} & entry_line[scan*LINE_W+:LINE_W]);
          ptr  = ptr | ({SSN_W{oldest[scan]}} & entry_ptr[scan*SSN_W+:SSN_W]);
        end
      end

      assign case_pick[outcome*ENTRIES+:ENTRIES] = oldest;
      assign case_idx[outcome*IDX_W+:IDX_W]      = idx;
      assign case_line[outcome*LINE_W+:LINE_W]   = line;
      assign case_ptr[outcome*SSN_W+:SSN_W]      = ptr;
    end
  endgenerate

  wire [1:0] pick_case = taken_guess ? CASE_TAKEN[1:0] : snoop_m1 ? CASE_HELD[1:0] : CASE_KEPT[1:0];
  wire [ENTRIES-1:0] pick = case_pick[pick_case*ENTRIES+:ENTRIES];
  wire [IDX_W-1:0] pick_idx = case_idx[pick_case*IDX_W+:IDX_W];
  wire [LINE_W-1:0] pick_line = case_line[pick_case*LINE_W+:LINE_W];
  wire [SSN_W-1:0] pick_ptr = case_ptr[pick_case*SSN_W+:SSN_W];

  reg [WAY_W-1:0] drain_way;
  reg [GRF_LINE_W-1:0] drain_data;
  reg [GRF_LINE_BYTES-1:0] drain_mask;
  integer sel_scan;

  always @(*) begin
    drain_way  = {WAY_W{1'b0}};
    drain_data = {GRF_LINE_W{1'b0}};
    drain_mask = {GRF_LINE_BYTES{1'b0}};
    for (sel_scan = 0; sel_scan < ENTRIES; sel_scan = sel_scan + 1) begin
      drain_way = drain_way | ({WAY_W{sel_q[sel_scan]}} & entry_way[sel_scan*WAY_W+:WAY_W]);
      drain_data = drain_data | ({GRF_LINE_W{sel_q[sel_scan]}} & entry_data[sel_scan*GRF_LINE_W+:GRF_LINE_W]);
      drain_mask = drain_mask |
                   ({GRF_LINE_BYTES{sel_q[sel_scan]}} & entry_mask[sel_scan*GRF_LINE_BYTES+:GRF_LINE_BYTES]);
    end
  end

  assign sb_drn_idx_d0  = sel_idx_q;
  assign sb_drn_line_d0 = sel_line_q;
  assign sb_drn_way_d0  = drain_way;
  assign sb_drn_data_d0 = drain_data;
  assign sb_drn_mask_d0 = drain_mask;
  assign sb_rrb_line_d0 = sel_line_q;
  assign sb_rrb_way_d0  = drain_way;
  assign sb_rrb_ptr_d0  = sel_ptr_q;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] sel_refused = rrb_refused ? sel_q : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] sel_bound = mark_boundary ? sel_q : {ENTRIES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q      <= {ENTRIES{1'b0}};
      closed_q        <= {ENTRIES{1'b0}};
      in_order_only_q <= {ENTRIES{1'b0}};
      boundary_q      <= {ENTRIES{1'b0}};
      bound_valid_q   <= 1'b0;
      bound_idx_q     <= {IDX_W{1'b0}};
      bound_ssn_q     <= {SSN_W{1'b0}};
      head_q          <= {ENTRIES{1'b0}};
      settle_q        <= {SETTLE_W{1'b0}};
      sel_valid_q     <= 1'b0;
      sel_q           <= {ENTRIES{1'b0}};
      sel_idx_q       <= {IDX_W{1'b0}};
      sel_line_q      <= {LINE_W{1'b0}};
      sel_ptr_q       <= {SSN_W{1'b0}};
    end else begin
      inflight_q      <= (inflight_q | fire_vec) & ~done_vec;
      closed_q        <= (closed_q | pick) & ~alloc_vec;
      in_order_only_q <= (in_order_only_q | sel_refused) & ~alloc_vec;
      boundary_q      <= (boundary_q | sel_bound) & ~alloc_vec;

      if (mark_boundary) begin
        bound_valid_q <= 1'b1;
        bound_idx_q   <= sel_idx_q;
        bound_ssn_q   <= sel_ptr_q + 1'b1;
      end else if (bound_leaving) begin
        bound_valid_q <= 1'b0;
      end

      head_q <= entry_head;
      if (!head_same) begin
        settle_q <= {SETTLE_W{1'b0}};
      end else if (settle_q != {SETTLE_W{1'b1}}) begin
        settle_q <= settle_q + 1'b1;
      end

      sel_valid_q <= |pick;
      sel_q       <= pick;
      sel_idx_q   <= pick_idx;
      sel_line_q  <= pick_line;
      sel_ptr_q   <= pick_ptr;
    end
  end

  assign sb_bound_valid = bound_valid_q;
  assign sb_bound_ssn   = bound_ssn_q;
  assign entry_inflight = inflight_q;
  assign entry_closed   = closed_q;

endmodule
