// ============================================================================
// grf_sq_sva.sv : bound checker for the store queue
// ============================================================================

module grf_sq_sva (
    clk,
    rst_n,
    core_st_alloc_valid,
    core_st_issue_valid,
    core_st_issue_sq_idx,
    core_retire_st,
    core_flush_valid,
    flush_valid_q,
    lsu_sq_free,
    lsu_ssn_next,
    lsu_st_cpl_valid,
    lsu_st_cpl_rob,
    lsu_st_cpl_exc,
    sq_fwd_partial_s2,
    sq_fwd_nodata_s2,
    sq_fwd_mask_s2,
    sq_lkp_valid_t0,
    sq_lkp_idx_t0,
    sq_lkp_ssn_t0,
    dp_lkp_ready_t0,
    sq_cmt_valid,
    sq_cmt_fence,
    sq_cmt_ssn,
    sq_cmt_mask,
    sb_cmt_ready,
    sb_ssn_oldest,
    sb_ssn_any,
    regs_mode_pending,
    rrb_max_ptr,
    rrb_max_ptr_valid,
    coh_resv_ok,
    atom_dev_st_open,
    sq_flush_valid,
    sq_flush_ssn,
    sq_leave_valid,
    sq_empty,
    sq_oldest_any,
    sq_oldest_ssn,
    sq_noaddr_ssn,
    sq_noaddr_any,
    sq_atomic_ssn,
    sq_atomic_any,
    lq_rrbq_valid,
    lq_rrbq_ptr,
    sq_rrbq_ok,
    sq_atom_valid,
    sq_atom_idx,
    atom_sq_ready,
    atom_done_valid,
    atom_done_idx,
    atom_cpl_valid,
    atom_cpl_rob,
    atom_cpl_exc,
    sq_cpl_atom_ready,
    head,
    tail,
    commit_ptr,
    count,
    entry_valid,
    entry_committed,
    entry_addr_valid,
    entry_taken,
    entry_done,
    entry_ssn,
    is_fence,
    entry_pred_o,
    leave_fire,
    flush_remove
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic core_st_alloc_valid;
  input logic core_st_issue_valid;
  input logic [GRF_SQ_IDX_W-1:0] core_st_issue_sq_idx;
  input logic core_retire_st;
  input logic core_flush_valid;
  input logic flush_valid_q;
  input logic [GRF_SQ_CNT_W-1:0] lsu_sq_free;
  input logic [GRF_SSN_W-1:0] lsu_ssn_next;
  input logic lsu_st_cpl_valid;
  input logic [GRF_ROB_TAG_W-1:0] lsu_st_cpl_rob;
  input logic [1:0] lsu_st_cpl_exc;
  input logic [GRF_LD_PORTS-1:0] sq_fwd_partial_s2;
  input logic [GRF_LD_PORTS-1:0] sq_fwd_nodata_s2;
  input logic [GRF_LD_PORTS*8-1:0] sq_fwd_mask_s2;
  input logic sq_lkp_valid_t0;
  input logic [GRF_SQ_IDX_W-1:0] sq_lkp_idx_t0;
  input logic [GRF_SSN_W-1:0] sq_lkp_ssn_t0;
  input logic dp_lkp_ready_t0;
  input logic sq_cmt_valid;
  input logic sq_cmt_fence;
  input logic [GRF_SSN_W-1:0] sq_cmt_ssn;
  input logic [7:0] sq_cmt_mask;
  input logic sb_cmt_ready;
  input logic [GRF_SSN_W-1:0] sb_ssn_oldest;
  input logic sb_ssn_any;
  input logic regs_mode_pending;
  input logic [GRF_SSN_W-1:0] rrb_max_ptr;
  input logic rrb_max_ptr_valid;
  input logic coh_resv_ok;
  input logic atom_dev_st_open;
  input logic sq_flush_valid;
  input logic [GRF_SSN_W-1:0] sq_flush_ssn;
  input logic sq_leave_valid;
  input logic sq_empty;
  input logic sq_oldest_any;
  input logic [GRF_SSN_W-1:0] sq_oldest_ssn;
  input logic [GRF_SSN_W-1:0] sq_noaddr_ssn;
  input logic sq_noaddr_any;
  input logic [GRF_SSN_W-1:0] sq_atomic_ssn;
  input logic sq_atomic_any;
  input logic lq_rrbq_valid;
  input logic [GRF_SSN_W-1:0] lq_rrbq_ptr;
  input logic sq_rrbq_ok;
  input logic sq_atom_valid;
  input logic [GRF_SQ_IDX_W-1:0] sq_atom_idx;
  input logic atom_sq_ready;
  input logic atom_done_valid;
  input logic [GRF_SQ_IDX_W-1:0] atom_done_idx;
  input logic atom_cpl_valid;
  input logic [GRF_ROB_TAG_W-1:0] atom_cpl_rob;
  input logic [1:0] atom_cpl_exc;
  input logic sq_cpl_atom_ready;
  input logic [GRF_SQ_IDX_W-1:0] head;
  input logic [GRF_SQ_IDX_W-1:0] tail;
  input logic [GRF_SQ_IDX_W-1:0] commit_ptr;
  input logic [GRF_SQ_CNT_W-1:0] count;
  input logic [GRF_SQ_ENTRIES-1:0] entry_valid;
  input logic [GRF_SQ_ENTRIES-1:0] entry_committed;
  input logic [GRF_SQ_ENTRIES-1:0] entry_addr_valid;
  input logic [GRF_SQ_ENTRIES-1:0] entry_taken;
  input logic [GRF_SQ_ENTRIES-1:0] entry_done;
  input logic [GRF_SQ_ENTRIES*GRF_SSN_W-1:0] entry_ssn;
  input logic [GRF_SQ_ENTRIES-1:0] is_fence;
  input logic [GRF_SQ_ENTRIES-1:0] entry_pred_o;
  input logic leave_fire;
  input logic [GRF_SQ_ENTRIES-1:0] flush_remove;

  localparam int N = GRF_SQ_ENTRIES;
  localparam int WINDOW = GRF_SSN_WINDOW;
  localparam int CW = GRF_SQ_CNT_W;
  localparam int SW = GRF_SSN_W;

  function automatic int distance(input int from, input int to);
    return (to >= from) ? to - from : to + N - from;
  endfunction

  // All entries committed leaves the commit pointer back on the head. The
  // arguments carry the sampled values, which a function body would not see.
  function automatic int committed_expected(input int from, input int to, input int entries,
                                            input bit all_committed);
    int span = distance(from, to);
    if (span == 0 && entries == N && all_committed) return N;
    return span;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Core port protocol
  // --------------------------------------------------------------------------

  a_alloc_has_room :
  assert property (core_st_alloc_valid |-> lsu_sq_free != CW'(0))
  else $error("grf_sq: allocation with no free entry");

  a_alloc_not_in_flush :
  assert property (!(core_st_alloc_valid && (core_flush_valid || flush_valid_q)))
  else $error("grf_sq: allocation in a flush cycle or the cycle after it");

  a_alloc_in_window :
  assert property (core_st_alloc_valid && sb_ssn_any |->
      SW'(lsu_ssn_next - sb_ssn_oldest) < SW'(WINDOW))
  else $error("grf_sq: allocation past the SSN window");

  a_issue_allocated :
  assert property (core_st_issue_valid |->
      entry_valid[core_st_issue_sq_idx] && !entry_addr_valid[core_st_issue_sq_idx] &&
      !is_fence[core_st_issue_sq_idx])
  else $error("grf_sq: issue to an entry that is free, issued or a fence");

  a_retire_uncommitted :
  assert property (core_retire_st |-> entry_valid[commit_ptr] && !entry_committed[commit_ptr])
  else $error("grf_sq: retire with no uncommitted entry");

  // --------------------------------------------------------------------------
  // Queue invariants
  // --------------------------------------------------------------------------

  a_count_bound :
  assert property (int'(count) <= N)
  else $error("grf_sq: count above the queue size");

  a_count_valid :
  assert property (int'(count) == $countones(entry_valid))
  else $error("grf_sq: count differs from the valid entries");

  a_tail_from_head :
  assert property (int'(count) == N ? tail == head : distance(
      int'(head), int'(tail)
  ) == int'(count))
  else $error("grf_sq: head, tail and count disagree");

  a_head_decoded :
  assert property (u_ptr.head_onehot_q == (N'(1) << head))
  else $error("grf_sq: decoded head disagrees with the head index");

  for (genvar k = 0; k < N; k++) begin : g_split
    a_from_head :
    assert property (u_ptr.from_head_q[k] == (k >= int'(head)))
    else $error("grf_sq: ring split at entry %0d disagrees with the head", k);
  end

  a_committed_prefix :
  assert property ($countones(
      entry_committed & entry_valid
  ) == committed_expected(
      int'(head), int'(commit_ptr), int'(count), (entry_committed & entry_valid) == entry_valid
  ))
  else $error("grf_sq: committed entries are not the oldest ones");

  a_leave_committed :
  assert property (leave_fire |-> entry_valid[head] && entry_committed[head])
  else $error("grf_sq: an uncommitted entry left");

  // Only a store's commit into the SB leaves the head without the reservation
  a_leave_resv :
  assert property (leave_fire && !(sq_cmt_valid && sb_cmt_ready && !sq_cmt_fence) |-> coh_resv_ok)
  else $error("grf_sq: head left without the answer reservation");

  // --------------------------------------------------------------------------
  // Fences with O in the predecessor set
  // --------------------------------------------------------------------------

  wire head_pred_o = entry_valid[head] && is_fence[head] && entry_pred_o[head];

  a_fence_o_stays :
  assert property (leave_fire && head_pred_o |-> !atom_dev_st_open)
  else $error("grf_sq: fence with O left the head while a device store awaits its response");

  a_fence_o_incomplete :
  assert property (head_pred_o && atom_dev_st_open |->
      sq_oldest_any && sq_oldest_ssn == entry_ssn[head*SW+:SW])
  else $error("grf_sq: fence with O at the head reported complete while the device path is open");

  a_fence_o_pred_only :
  assert property ((entry_pred_o & ~is_fence & entry_valid) == '0)
  else $error("grf_sq: O predecessor bit on an op that is not a fence");

  for (genvar k = 0; k < N; k++) begin : g_fence_o
    a_fence_o_with_atomics :
    assert property (entry_valid[k] && entry_pred_o[k] |->
        sq_atomic_any && SW'(entry_ssn[k*SW+:SW] - sq_atomic_ssn) < SW'(WINDOW))
    else $error("grf_sq: fence with O in entry %0d not reported with the atomics", k);
  end

  c_fence_o_held :
  cover property (head_pred_o && atom_dev_st_open);

  a_flush_keeps_committed :
  assert property ((flush_remove & entry_committed) == '0)
  else $error("grf_sq: a flush removed a committed entry");

  a_empty_status :
  assert property (sq_empty == (count == CW'(0)) && !(sq_empty && sq_oldest_any))
  else $error("grf_sq: empty status wrong");

  a_free_bound :
  assert property (int'(lsu_sq_free) <= N - int'(count))
  else $error("grf_sq: free count above the free entries");

  // --------------------------------------------------------------------------
  // Commit into the SB
  // --------------------------------------------------------------------------

  logic [SW-1:0] last_cmt_ssn;
  logic          last_cmt_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cmt_seen <= 1'b0;
      last_cmt_ssn  <= '0;
    end else if (sq_cmt_valid && sb_cmt_ready) begin
      last_cmt_seen <= 1'b1;
      last_cmt_ssn  <= sq_cmt_ssn;
    end
  end

  a_cmt_in_order :
  assert property (sq_cmt_valid && sb_cmt_ready && last_cmt_seen |->
      SW'(sq_cmt_ssn - last_cmt_ssn) != SW'(0) && SW'(sq_cmt_ssn - last_cmt_ssn) < SW'(WINDOW))
  else $error("grf_sq: commit out of SSN order");

  a_cmt_pending_hold :
  assert property (sq_cmt_valid && regs_mode_pending |->
      rrb_max_ptr_valid && SW'(rrb_max_ptr - sq_cmt_ssn) < SW'(WINDOW))
  else $error("grf_sq: commit past the RRB pointers while a mode change is pending");

  a_cmt_fence_mask :
  assert property (sq_cmt_valid && sq_cmt_fence |-> sq_cmt_mask == 8'd0)
  else $error("grf_sq: fence marker with bytes");

  a_cmt_store_mask :
  assert property (sq_cmt_valid && !sq_cmt_fence |-> sq_cmt_mask != 8'd0)
  else $error("grf_sq: store commit without bytes");

  // --------------------------------------------------------------------------
  // Atomics and completions
  // --------------------------------------------------------------------------

  a_atom_offer_head :
  assert property (sq_atom_valid |-> sq_atom_idx == head && !entry_taken[head])
  else $error("grf_sq: atom offer not from the head");

  a_atom_offer_held :
  assert property (sq_atom_valid && !atom_sq_ready |=> sq_atom_valid || flush_valid_q)
  else $error("grf_sq: atom offer withdrawn before it was taken");

  a_atom_done_taken :
  assert property (atom_done_valid |->
      atom_done_idx == head && entry_taken[head] && !entry_done[head])
  else $error("grf_sq: atom_done for an entry grf_atom does not hold");

  a_atom_cpl_passed :
  assert property (atom_cpl_valid && sq_cpl_atom_ready |=>
      lsu_st_cpl_valid && lsu_st_cpl_rob == $past(
      atom_cpl_rob
  ) && lsu_st_cpl_exc == $past(
      atom_cpl_exc
  ))
  else $error("grf_sq: accepted atom completion not passed to the core");

  // --------------------------------------------------------------------------
  // Forwarding and lookups
  // --------------------------------------------------------------------------

  for (genvar pipe = 0; pipe < GRF_LD_PORTS; pipe++) begin : g_pipe
    a_fwd_one_outcome :
    assert property (!(sq_fwd_partial_s2[pipe] && sq_fwd_nodata_s2[pipe]))
    else $error("grf_sq: pipe %0d partial and no-data together", pipe);

    a_fwd_replay_no_bytes :
    assert property (sq_fwd_partial_s2[pipe] || sq_fwd_nodata_s2[pipe] |->
        sq_fwd_mask_s2[pipe*8+:8] == 8'd0)
    else $error("grf_sq: pipe %0d forwards bytes on a replay", pipe);
  end

  a_lkp_ssn :
  assert property (sq_lkp_valid_t0 |-> sq_lkp_ssn_t0 == entry_ssn[sq_lkp_idx_t0*SW+:SW])
  else $error("grf_sq: lookup SSN is not that of the looked-up entry");

  // --------------------------------------------------------------------------
  // Address-rule query
  // --------------------------------------------------------------------------

  a_rrbq_answers_query :
  assert property (!lq_rrbq_valid |=> !sq_rrbq_ok)
  else $error("grf_sq: sq_rrbq_ok without a query");

  wire [SW-1:0] noaddr_behind = lq_rrbq_ptr - sq_noaddr_ssn;

  a_rrbq_noaddr :
  assert property (lq_rrbq_valid && sq_noaddr_any && !noaddr_behind[SW-1] |=> !sq_rrbq_ok)
  else $error("grf_sq: query answered ok past an older op without an address");

  // --------------------------------------------------------------------------
  // Known values
  // --------------------------------------------------------------------------

  a_valids_known :
  assert property (!$isunknown(
      {
        lsu_st_cpl_valid,
        sq_lkp_valid_t0,
        sq_cmt_valid,
        sq_flush_valid,
        sq_leave_valid,
        sq_atom_valid,
        sq_cpl_atom_ready,
        sq_rrbq_ok,
        lsu_sq_free
      }
  ))
  else $error("grf_sq: unknown valid or count");

  a_flush_ssn_known :
  assert property (sq_flush_valid |-> !$isunknown(sq_flush_ssn))
  else $error("grf_sq: unknown flush SSN");

  a_cmt_known :
  assert property (sq_cmt_valid |-> !$isunknown({sq_cmt_ssn, sq_cmt_mask, sq_cmt_fence}))
  else $error("grf_sq: unknown commit fields");

  a_lkp_known :
  assert property (!$isunknown(dp_lkp_ready_t0) && !$isunknown(sb_cmt_ready))
  else $error("grf_sq: unknown ready input");

endmodule

bind grf_sq grf_sq_sva u_grf_sq_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .core_st_alloc_valid (core_st_alloc_valid),
    .core_st_issue_valid (core_st_issue_valid),
    .core_st_issue_sq_idx(core_st_issue_sq_idx),
    .core_retire_st      (core_retire_st),
    .core_flush_valid    (core_flush_valid),
    .flush_valid_q       (flush_valid_q),
    .lsu_sq_free         (lsu_sq_free),
    .lsu_ssn_next        (lsu_ssn_next),
    .lsu_st_cpl_valid    (lsu_st_cpl_valid),
    .lsu_st_cpl_rob      (lsu_st_cpl_rob),
    .lsu_st_cpl_exc      (lsu_st_cpl_exc),
    .sq_fwd_partial_s2   (sq_fwd_partial_s2),
    .sq_fwd_nodata_s2    (sq_fwd_nodata_s2),
    .sq_fwd_mask_s2      (sq_fwd_mask_s2),
    .sq_lkp_valid_t0     (sq_lkp_valid_t0),
    .sq_lkp_idx_t0       (sq_lkp_idx_t0),
    .sq_lkp_ssn_t0       (sq_lkp_ssn_t0),
    .dp_lkp_ready_t0     (dp_lkp_ready_t0),
    .sq_cmt_valid        (sq_cmt_valid),
    .sq_cmt_fence        (sq_cmt_fence),
    .sq_cmt_ssn          (sq_cmt_ssn),
    .sq_cmt_mask         (sq_cmt_mask),
    .sb_cmt_ready        (sb_cmt_ready),
    .sb_ssn_oldest       (sb_ssn_oldest),
    .sb_ssn_any          (sb_ssn_any),
    .regs_mode_pending   (regs_mode_pending),
    .rrb_max_ptr         (rrb_max_ptr),
    .rrb_max_ptr_valid   (rrb_max_ptr_valid),
    .coh_resv_ok         (coh_resv_ok),
    .atom_dev_st_open    (atom_dev_st_open),
    .sq_flush_valid      (sq_flush_valid),
    .sq_flush_ssn        (sq_flush_ssn),
    .sq_leave_valid      (sq_leave_valid),
    .sq_empty            (sq_empty),
    .sq_oldest_any       (sq_oldest_any),
    .sq_oldest_ssn       (sq_oldest_ssn),
    .sq_noaddr_ssn       (sq_noaddr_ssn),
    .sq_noaddr_any       (sq_noaddr_any),
    .sq_atomic_ssn       (sq_atomic_ssn),
    .sq_atomic_any       (sq_atomic_any),
    .lq_rrbq_valid       (lq_rrbq_valid),
    .lq_rrbq_ptr         (lq_rrbq_ptr),
    .sq_rrbq_ok          (sq_rrbq_ok),
    .sq_atom_valid       (sq_atom_valid),
    .sq_atom_idx         (sq_atom_idx),
    .atom_sq_ready       (atom_sq_ready),
    .atom_done_valid     (atom_done_valid),
    .atom_done_idx       (atom_done_idx),
    .atom_cpl_valid      (atom_cpl_valid),
    .atom_cpl_rob        (atom_cpl_rob),
    .atom_cpl_exc        (atom_cpl_exc),
    .sq_cpl_atom_ready   (sq_cpl_atom_ready),
    .head                (head),
    .tail                (tail),
    .commit_ptr          (u_ptr.commit_ptr),
    .count               (count),
    .entry_valid         (entry_valid),
    .entry_committed     (entry_committed),
    .entry_addr_valid    (entry_addr_valid),
    .entry_taken         (entry_taken),
    .entry_done          (entry_done),
    .entry_ssn           (entry_ssn),
    .is_fence            (is_fence),
    .entry_pred_o        (entry_pred_o),
    .leave_fire          (leave_fire),
    .flush_remove        (flush_remove)
);
