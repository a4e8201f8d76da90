// ============================================================================
// grf_lq_alloc.v : load queue allocation, retire, flush and barriers
// ============================================================================

module grf_lq_alloc (
    clk,
    rst_n,
    core_ld_alloc_valid,
    core_ld_alloc_rob,
    core_st_alloc_valid,
    core_st_alloc_type,
    core_st_alloc_pos,
    core_st_alloc_aq,
    core_st_alloc_fence_pred,
    core_st_alloc_fence_succ,
    core_st_alloc_fence_tso,
    sq_ssn_next,
    retire_ld,
    flush_valid,
    flush_rob,
    sq_flush_valid,
    sq_flush_ssn,
    sb_ssn_oldest,
    sb_ssn_any,
    regs_mode_active,
    regs_mode_pending,
    oldest_unperf_any,
    oldest_unperf_idx,
    lsu_lq_free,
    lsu_lq_tail,
    head,
    from_head,
    entry_valid,
    entry_alloc,
    entry_retire,
    entry_remove,
    entry_age,
    entry_rob,
    entry_ptr,
    entry_wr_ok,
    entry_wr_open,
    entry_rr_ok
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_LQ_ENTRIES;
  localparam integer IDX_W = GRF_LQ_IDX_W;
  localparam integer CNT_W = GRF_LQ_CNT_W;
  localparam integer ROB_W = GRF_ROB_TAG_W;
  localparam integer SSN_W = GRF_SSN_W;

  input clk;
  input rst_n;

  input [1:0] core_ld_alloc_valid;
  input [2*ROB_W-1:0] core_ld_alloc_rob;
  input core_st_alloc_valid;
  input [2:0] core_st_alloc_type;
  input [1:0] core_st_alloc_pos;
  input core_st_alloc_aq;
  input [3:0] core_st_alloc_fence_pred;
  input [3:0] core_st_alloc_fence_succ;
  input core_st_alloc_fence_tso;
  input [SSN_W-1:0] sq_ssn_next;

  input [1:0] retire_ld;
  input flush_valid;
  input [ROB_W-1:0] flush_rob;
  input sq_flush_valid;
  input [SSN_W-1:0] sq_flush_ssn;
  input [SSN_W-1:0] sb_ssn_oldest;
  input sb_ssn_any;

  input [1:0] regs_mode_active;
  input regs_mode_pending;

  input oldest_unperf_any;
  input [IDX_W-1:0] oldest_unperf_idx;

  output reg [CNT_W-1:0] lsu_lq_free;
  output [IDX_W-1:0] lsu_lq_tail;

  output [IDX_W-1:0] head;
  output [ENTRIES-1:0] from_head;
  output [ENTRIES-1:0] entry_valid;
  output [ENTRIES-1:0] entry_alloc;
  output [ENTRIES-1:0] entry_retire;
  output [ENTRIES-1:0] entry_remove;
  output [ENTRIES*IDX_W-1:0] entry_age;
  output [ENTRIES*ROB_W-1:0] entry_rob;
  output [ENTRIES*SSN_W-1:0] entry_ptr;
  output [ENTRIES-1:0] entry_wr_ok;
  output [ENTRIES-1:0] entry_wr_open;
  output [ENTRIES-1:0] entry_rr_ok;

  function ssn_before;
    input [SSN_W-1:0] first;
    input [SSN_W-1:0] second;
    reg [SSN_W-1:0] distance;
    begin
      distance   = second - first;
      ssn_before = (distance != {SSN_W{1'b0}}) && !distance[SSN_W-1];
    end
  endfunction

  reg [IDX_W-1:0] head_q;
  reg [IDX_W-1:0] tail_q;
  reg [CNT_W-1:0] count_q;
  reg [ENTRIES-1:0] valid_q;

  // --------------------------------------------------------------------------
  // Retire and flush
  // --------------------------------------------------------------------------

  wire [1:0] retire_count = {1'b0, retire_ld[0]} + {1'b0, retire_ld[1]};
  wire [1:0] alloc_count = {1'b0, core_ld_alloc_valid[0]} + {1'b0, core_ld_alloc_valid[1]};
  wire [IDX_W-1:0] head_plus_one = head_q + 1'b1;
  wire [IDX_W-1:0] tail_plus_one = tail_q + 1'b1;
  wire [IDX_W-1:0] tail_minus_one = tail_q - 1'b1;

  // The ROB holds at most half the tag space, so a live tag is at or after
  // the flush tag exactly when the top bit of their difference is clear. This
  // keeps core_rob_head off the removal vector.
  wire [ENTRIES-1:0] remove_first;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_order
      localparam [IDX_W-1:0] INDEX = entry;
      localparam integer PREVIOUS = (entry == 0) ? ENTRIES - 1 : entry - 1;
      wire [ROB_W-1:0] from_flush = entry_rob[entry*ROB_W+:ROB_W] - flush_rob;

      assign entry_retire[entry] = (retire_ld[0] && (INDEX == head_q)) ||
                                   (retire_ld[1] && (INDEX == head_plus_one));
      assign entry_remove[entry] = flush_valid && valid_q[entry] && !entry_retire[entry] &&
                                   !from_flush[ROB_W-1];
      assign entry_alloc[entry] = (core_ld_alloc_valid[0] && (INDEX == tail_q)) ||
                                  (core_ld_alloc_valid[1] && (INDEX == tail_plus_one));
      assign entry_age[entry*IDX_W+:IDX_W] = INDEX - head_q;

      // Removed entries run from the oldest of them to the tail, so the oldest
      // is the one whose neighbour below is kept, or the head itself.
      assign remove_first[entry] = entry_remove[entry] &&
                                   ((INDEX == head_q) || !entry_remove[PREVIOUS]);
    end
  endgenerate

  reg [IDX_W-1:0] remove_first_idx;
  reg [IDX_W-1:0] remove_first_age;
  integer scan;
  always @(*) begin
    remove_first_idx = {IDX_W{1'b0}};
    remove_first_age = {IDX_W{1'b0}};
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (remove_first[scan]) begin
        remove_first_idx = remove_first_idx | scan[IDX_W-1:0];
        remove_first_age = remove_first_age | entry_age[scan*IDX_W+:IDX_W];
      end
    end
  end

  wire remove_any = |entry_remove;

  // --------------------------------------------------------------------------
  // Pointers and counts
  // --------------------------------------------------------------------------

  wire [CNT_W-1:0] survivors = remove_any ? {1'b0, remove_first_age} : count_q;
  wire [CNT_W-1:0] count_next = survivors - {{(CNT_W - 2) {1'b0}}, retire_count} +
                                {{(CNT_W - 2) {1'b0}}, alloc_count};
  wire [IDX_W-1:0] tail_next = remove_any ? remove_first_idx :
                               tail_q + {{(IDX_W - 2) {1'b0}}, alloc_count};
  wire [IDX_W-1:0] head_next = head_q + {{(IDX_W - 2) {1'b0}}, retire_count};

  localparam [CNT_W-1:0] FULL_COUNT = ENTRIES[CNT_W-1:0];

  // The split of the ring at the head is kept as a register, bit e set when
  // entry e is at or above the head, so that no age scan starts with a
  // compare against the head.
  reg  [ENTRIES-1:0] from_head_q;
  wire [ENTRIES-1:0] from_head_next;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_split
      localparam [IDX_W-1:0] INDEX = entry;
      if (entry == ENTRIES - 1) begin : g_top
        assign from_head_next[entry] = 1'b1;
      end else begin : g_below
        assign from_head_next[entry] = (INDEX >= head_next);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= {IDX_W{1'b0}};
      from_head_q <= {ENTRIES{1'b1}};
      tail_q      <= {IDX_W{1'b0}};
      count_q     <= {CNT_W{1'b0}};
      lsu_lq_free <= FULL_COUNT;
      valid_q     <= {ENTRIES{1'b0}};
    end else begin
      head_q      <= head_next;
      from_head_q <= from_head_next;
      tail_q      <= tail_next;
      count_q     <= count_next;
      lsu_lq_free <= FULL_COUNT - count_next;
      valid_q     <= (valid_q & ~entry_retire & ~entry_remove) | entry_alloc;
    end
  end

  assign head        = head_q;
  assign from_head   = from_head_q;
  assign lsu_lq_tail = tail_q;
  assign entry_valid = valid_q;

  // --------------------------------------------------------------------------
  // Barriers from this cycle's store-type op
  // --------------------------------------------------------------------------

  wire tso_rules = (regs_mode_active != GRF_MODE_RVWMO) || regs_mode_pending;
  wire is_fence = (core_st_alloc_type == GRF_SOP_FENCE);
  wire is_atomic = (core_st_alloc_type == GRF_SOP_AMO) || (core_st_alloc_type == GRF_SOP_LR) ||
                   (core_st_alloc_type == GRF_SOP_SC);
  wire pred_write = core_st_alloc_fence_pred[GRF_FENCE_W] | core_st_alloc_fence_pred[GRF_FENCE_O];
  wire pred_read = core_st_alloc_fence_pred[GRF_FENCE_R] | core_st_alloc_fence_pred[GRF_FENCE_I];
  wire succ_read = core_st_alloc_fence_succ[GRF_FENCE_R] | core_st_alloc_fence_succ[GRF_FENCE_I];

  // FENCE.TSO never orders W-R, whatever its pred and succ fields hold.
  wire wr_fence = is_fence && !core_st_alloc_fence_tso && pred_write && succ_read;
  wire wr_new = core_st_alloc_valid && (wr_fence || (is_atomic && (tso_rules || core_st_alloc_aq)));

  // A fence with O in its predecessor set is complete only once older device
  // stores have their write responses, so its barrier names the fence itself
  // rather than the op ahead of it.
  wire pred_output = core_st_alloc_fence_pred[GRF_FENCE_O];
  wire [SSN_W-1:0] wr_new_ssn = (is_fence && !pred_output) ? sq_ssn_next - 1'b1 : sq_ssn_next;

  wire rr_new = core_st_alloc_valid && is_fence &&
                (core_st_alloc_fence_tso || (pred_read && succ_read));
  wire [CNT_W-1:0] count_kept = count_q - {{(CNT_W - 2) {1'b0}}, retire_count};
  wire rr_new_has = (core_st_alloc_pos != 2'd0) || (count_kept != {CNT_W{1'b0}});
  wire [IDX_W-1:0] rr_new_idx = (core_st_alloc_pos == 2'd2) ? tail_plus_one :
                                (core_st_alloc_pos == 2'd1) ? tail_q : tail_minus_one;

  // --------------------------------------------------------------------------
  // Latest barriers
  // --------------------------------------------------------------------------

  reg gwr_valid_q;
  reg [SSN_W-1:0] gwr_ssn_q;
  reg grr_valid_q;
  reg [IDX_W-1:0] grr_idx_q;
  reg flush_ssn_valid_q;
  reg [SSN_W-1:0] flush_ssn_q;

  // The SQ's flush SSN is taken a cycle late to keep it off the barrier
  // registers. The core allocates nothing in the cycle that applies a flush,
  // so the clamp is still in place for the first load that can copy the
  // barrier.
  wire gwr_clamp = flush_ssn_valid_q && ssn_before(flush_ssn_q, gwr_ssn_q);
  wire [SSN_W-1:0] gwr_ssn = gwr_clamp ? flush_ssn_q : gwr_ssn_q;

  wire [IDX_W-1:0] unperf_age = oldest_unperf_idx - head_q;
  wire gwr_done = !sb_ssn_any || ssn_before(gwr_ssn, sb_ssn_oldest);
  wire [IDX_W-1:0] grr_age = grr_idx_q - head_q;
  wire [ROB_W-1:0] grr_from_flush = entry_rob[grr_idx_q*ROB_W+:ROB_W] - flush_rob;
  wire grr_removed = flush_valid && valid_q[grr_idx_q] && !entry_retire[grr_idx_q] &&
                     !grr_from_flush[ROB_W-1];
  wire grr_done = !oldest_unperf_any || (unperf_age > grr_age);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gwr_valid_q       <= 1'b0;
      gwr_ssn_q         <= {SSN_W{1'b0}};
      grr_valid_q       <= 1'b0;
      grr_idx_q         <= {IDX_W{1'b0}};
      flush_ssn_valid_q <= 1'b0;
      flush_ssn_q       <= {SSN_W{1'b0}};
    end else begin
      flush_ssn_valid_q <= sq_flush_valid;
      flush_ssn_q       <= sq_flush_ssn;

      if (wr_new) begin
        gwr_valid_q <= 1'b1;
        gwr_ssn_q   <= wr_new_ssn;
      end else begin
        if (gwr_valid_q && gwr_done) gwr_valid_q <= 1'b0;
        gwr_ssn_q <= gwr_ssn;
      end

      // A flush that removes the latest R-R barrier may leave an older one
      // alive, which is not kept, so every surviving load is waited for.
      if (rr_new) begin
        grr_valid_q <= rr_new_has;
        grr_idx_q   <= rr_new_idx;
      end else if (grr_valid_q && grr_removed) begin
        grr_valid_q <= (count_next != {CNT_W{1'b0}});
        grr_idx_q   <= remove_first_idx - 1'b1;
      end else if (grr_valid_q && grr_done) begin
        grr_valid_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot values
  // --------------------------------------------------------------------------

  wire slot0_after_st = core_st_alloc_valid && (core_st_alloc_pos == 2'd0);
  wire slot1_after_st = core_st_alloc_valid && (core_st_alloc_pos != 2'd2);

  wire [SSN_W-1:0] ssn_prev = sq_ssn_next - 1'b1;
  wire [SSN_W-1:0] slot0_ptr = slot0_after_st ? sq_ssn_next : ssn_prev;
  wire [SSN_W-1:0] slot1_ptr = slot1_after_st ? sq_ssn_next : ssn_prev;

  wire slot0_new_wr = slot0_after_st && wr_new;
  wire slot1_new_wr = slot1_after_st && wr_new;
  wire gwr_live = gwr_valid_q && !gwr_done;
  wire slot0_wr_valid = slot0_new_wr || gwr_live;
  wire slot1_wr_valid = slot1_new_wr || gwr_live;
  wire [SSN_W-1:0] slot0_wr_ssn = slot0_new_wr ? wr_new_ssn : gwr_ssn;
  wire [SSN_W-1:0] slot1_wr_ssn = slot1_new_wr ? wr_new_ssn : gwr_ssn;

  wire slot0_new_rr = slot0_after_st && rr_new;
  wire slot1_new_rr = slot1_after_st && rr_new;
  // A barrier that is satisfied this cycle is not copied: its load may
  // retire before the copy is checked again.
  wire grr_live = grr_valid_q && !grr_done;
  wire slot0_rr_valid = slot0_new_rr ? rr_new_has : grr_live;
  wire slot1_rr_valid = slot1_new_rr ? rr_new_has : grr_live;
  wire [IDX_W-1:0] slot0_rr_idx = slot0_new_rr ? rr_new_idx : grr_idx_q;
  wire [IDX_W-1:0] slot1_rr_idx = slot1_new_rr ? rr_new_idx : grr_idx_q;

  // --------------------------------------------------------------------------
  // Entry fields
  // --------------------------------------------------------------------------

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [IDX_W-1:0] INDEX = entry;

      reg  [ROB_W-1:0] rob_q;
      reg  [SSN_W-1:0] ptr_q;
      reg              wr_valid_q;
      reg  [SSN_W-1:0] wr_ssn_q;
      reg              wr_ok_q;
      reg              rr_valid_q;
      reg              rr_ok_q;
      reg  [IDX_W-1:0] rr_idx_q;

      // The free entries at the tail take the slot values in every cycle, so
      // that an allocation only has to set the valid bit and the state. This
      // keeps core_ld_alloc_valid off the wide field enables.
      wire             at_tail = (INDEX == tail_q);
      wire             take = !valid_q[entry] && (at_tail || (INDEX == tail_plus_one));
      wire [IDX_W-1:0] rr_age = rr_idx_q - head_q;
      wire             wr_done = !sb_ssn_any || ssn_before(wr_ssn_q, sb_ssn_oldest);
      wire             rr_done = !oldest_unperf_any || (unperf_age > rr_age);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rob_q      <= {ROB_W{1'b0}};
          ptr_q      <= {SSN_W{1'b0}};
          wr_valid_q <= 1'b0;
          wr_ssn_q   <= {SSN_W{1'b0}};
          wr_ok_q    <= 1'b1;
          rr_valid_q <= 1'b0;
          rr_ok_q    <= 1'b1;
          rr_idx_q   <= {IDX_W{1'b0}};
        end else if (take) begin
          rob_q      <= at_tail ? core_ld_alloc_rob[0+:ROB_W] : core_ld_alloc_rob[ROB_W+:ROB_W];
          ptr_q      <= at_tail ? slot0_ptr : slot1_ptr;
          wr_valid_q <= at_tail ? slot0_wr_valid : slot1_wr_valid;
          wr_ssn_q   <= at_tail ? slot0_wr_ssn : slot1_wr_ssn;
          wr_ok_q    <= at_tail ? !slot0_wr_valid : !slot1_wr_valid;
          rr_valid_q <= at_tail ? slot0_rr_valid : slot1_rr_valid;
          rr_ok_q    <= at_tail ? !slot0_rr_valid : !slot1_rr_valid;
          rr_idx_q   <= at_tail ? slot0_rr_idx : slot1_rr_idx;
        end else begin
          if (wr_valid_q && wr_done) wr_valid_q <= 1'b0;
          wr_ok_q <= !wr_valid_q || wr_done;
          if (rr_valid_q && rr_done) rr_valid_q <= 1'b0;
          rr_ok_q <= !rr_valid_q || rr_done;
        end
      end

      assign entry_rob[entry*ROB_W+:ROB_W] = rob_q;
      assign entry_ptr[entry*SSN_W+:SSN_W] = ptr_q;
      // Both barriers are released a cycle late. A release only delays the
      // completion, and it keeps the SB's oldest SSN and the age compares
      // off the completion and RRB scans.
      assign entry_wr_ok[entry] = wr_ok_q;
      assign entry_wr_open[entry] = wr_valid_q && !wr_done;
      assign entry_rr_ok[entry] = rr_ok_q;
    end
  endgenerate

endmodule
