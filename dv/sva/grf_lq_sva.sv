// ============================================================================
// grf_lq_sva.sv : bound checker for the load queue
// ============================================================================

module grf_lq_sva #(
    parameter int ENTRIES = 32,
    parameter int IDX_W   = 5,
    parameter int CNT_W   = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] core_ld_alloc_valid,
    input logic [        1:0] core_ld_issue_valid,
    input logic [2*IDX_W-1:0] core_ld_issue_lq_idx,
    input logic [        1:0] core_retire_ld,
    input logic               core_flush_valid,
    input logic               flush_valid_q,
    input logic [  CNT_W-1:0] lsu_lq_free,
    input logic [  IDX_W-1:0] lsu_lq_tail,
    input logic [        1:0] lsu_ld_cpl_valid,
    input logic               lsu_squash_valid,
    input logic [        1:0] lq_ld_valid_s0,
    input logic [2*IDX_W-1:0] lq_ld_idx_s0,
    input logic [        1:0] dp_ld_res_valid_s3,
    input logic [2*IDX_W-1:0] dp_ld_res_idx_s3,
    input logic               lq_rrb_valid,
    input logic               rrb_lq_grant,
    input logic               rrb_group_full,
    input logic [        1:0] regs_mode_active,
    input logic               regs_mode_pending,
    input logic               regs_en_rrb,
    input logic               lq_dev_valid,
    input logic [  IDX_W-1:0] lq_dev_idx,
    input logic               atom_dev_ready,
    input logic               atom_dev_done_valid,
    input logic [  IDX_W-1:0] atom_dev_done_idx,
    input logic [  IDX_W-1:0] head,
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0] entry_alloc,
    input logic [ENTRIES-1:0] entry_retire,
    input logic [ENTRIES-1:0] entry_remove,
    input logic [ENTRIES-1:0] entry_wr_ok,
    input logic [ENTRIES-1:0] sqb_mask,
    input logic [ENTRIES-1:0] cpl_set,
    input logic [        1:0] result_ok,
    input logic               issue_clock_enable
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam int N = ENTRIES;
  localparam int IW = IDX_W;

  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_ALLOC = 3'd1;
  localparam logic [2:0] ST_READY = 3'd2;
  localparam logic [2:0] ST_PIPE = 3'd3;
  localparam logic [2:0] ST_PERF = 3'd6;
  localparam logic [2:0] ST_CPL = 3'd7;

  initial begin
    a_sizes :
    assert ((N == GRF_LQ_ENTRIES) && (IW == GRF_LQ_IDX_W) && (N == (1 << IW)))
    else $fatal(1, "grf_lq: %0d entries with a %0d-bit index", N, IW);
  end

  // --------------------------------------------------------------------------
  // Entry views
  // --------------------------------------------------------------------------

  logic [2:0] state[N];
  logic [N-1:0] marked;
  logic [N-1:0] older_perf;
  logic [N-1:0] rr_valid;
  logic [IW-1:0] rr_idx[N];
  logic [1:0] exc[N];

  for (genvar k = 0; k < N; k++) begin : g_view
    assign state[k] = u_state.g_entry[k].state_q;
    assign marked[k] = u_state.g_entry[k].vio_q | u_state.g_entry[k].lost_q;
    assign older_perf[k] = u_state.older_perf_q[k];
    assign rr_valid[k] = u_alloc.g_entry[k].rr_valid_q;
    assign rr_idx[k] = u_alloc.g_entry[k].rr_idx_q;
    assign exc[k] = u_state.g_entry[k].exc_q;
  end

  logic [IW:0] valid_count;
  logic [IW-1:0] rr_age[N];
  logic [IW-1:0] own_age[N];
  logic squash_due;

  assign valid_count = $countones(entry_valid);

  // previous cycle
  logic dev_valid_q;
  logic [IW-1:0] dev_idx_q;
  logic [IW-1:0] head_q;
  always_ff @(posedge clk) begin
    dev_valid_q <= lq_dev_valid;
    dev_idx_q   <= lq_dev_idx;
    head_q      <= head;
  end
  assign squash_due = |u_cpl.squash_pool && !flush_valid_q;
  for (genvar k = 0; k < N; k++) begin : g_age
    assign rr_age[k]  = rr_idx[k] - head;
    assign own_age[k] = IW'(k) - head;
  end

  logic [IW-1:0] issue_idx[2];
  logic [IW-1:0] pipe_idx [2];
  logic [IW-1:0] res_idx  [2];
  for (genvar p = 0; p < 2; p++) begin : g_ports
    assign issue_idx[p] = core_ld_issue_lq_idx[p*IW+:IW];
    assign pipe_idx[p]  = lq_ld_idx_s0[p*IW+:IW];
    assign res_idx[p]   = dp_ld_res_idx_s3[p*IW+:IW];
  end

  // --------------------------------------------------------------------------
  // Core port protocol
  // --------------------------------------------------------------------------

  a_alloc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_ld_alloc_valid[1] |-> core_ld_alloc_valid[0])
  else $error("grf_lq: allocation in slot 1 without slot 0");

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (core_ld_alloc_valid[0] + core_ld_alloc_valid[1]) <= lsu_lq_free)
  else $error("grf_lq: allocation beyond the free count");

  a_alloc_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    (core_flush_valid || flush_valid_q) |-> (core_ld_alloc_valid == 2'b00))
  else $error("grf_lq: allocation in a flush cycle or the cycle after it");

  a_retire_code :
  assert property (@(posedge clk) disable iff (!rst_n) core_retire_ld != 2'b10)
  else $error("grf_lq: retire of the second load without the first");

  a_issue_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (&core_ld_issue_valid) |-> (issue_idx[0] != issue_idx[1]))
  else $error("grf_lq: one entry issued on both ports");

  for (genvar p = 0; p < 2; p++) begin : g_issue
    a_issue_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      core_ld_issue_valid[p] |->
        (entry_alloc[issue_idx[p]] || (entry_valid[issue_idx[p]] && (state[issue_idx[p]] == ST_ALLOC))))
    else $error("grf_lq: issue to entry %0d, which waits for no address", issue_idx[p]);

    a_issue_clock :
    assert property (@(posedge clk) disable iff (!rst_n)
      core_ld_issue_valid[p] |-> issue_clock_enable)
    else $error("grf_lq: address CAM clock closed in an issue cycle");
  end

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_lq_free == (N - $countones(entry_valid)))
  else
    $error("grf_lq: free count %0d with %0d entries valid", lsu_lq_free, $countones(entry_valid));

  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_lq_tail == IW'(head + valid_count))
  else $error("grf_lq: tail does not follow head and count");

  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_alloc & entry_valid) == '0)
  else $error("grf_lq: allocation of a valid entry");

  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_retire & ~entry_valid) == '0)
  else $error("grf_lq: retire of an empty entry");

  // The entry state takes an allocation at its last select, from ST_FREE
  // alone, and a free entry keeps the cleared fields that an allocation needs.
  a_remove_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_remove & ~entry_valid) == '0)
  else $error("grf_lq: removal of an empty entry");

  for (genvar k = 0; k < N; k++) begin : g_free
    a_free_state :
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[k] == (state[k] != ST_FREE))
    else $error("grf_lq: valid bit and state of entry %0d disagree", k);

    a_free_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!entry_valid[k] && !$past(entry_valid[k])) |-> (!marked[k] && exc[k] == GRF_EXC_NONE))
    else $error("grf_lq: free entry %0d not cleared", k);
  end

  for (genvar k = 0; k < N; k++) begin : g_entry
    localparam int NEXT = (k + 1) % N;

    a_valid_state :
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[k] == (state[k] != ST_FREE))
    else $error("grf_lq: entry %0d valid bit and state disagree", k);

    a_retire_complete :
    assert property (@(posedge clk) disable iff (!rst_n) entry_retire[k] |-> (state[k] == ST_CPL))
    else $error("grf_lq: entry %0d retired before completion", k);

    a_flush_suffix :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry_remove[k] && entry_valid[NEXT] && (NEXT != head)) |-> entry_remove[NEXT])
    else $error("grf_lq: flush kept entry %0d younger than a removed one", NEXT);

    a_cpl_from_performed :
    assert property (@(posedge clk) disable iff (!rst_n)
      cpl_set[k] |-> ((state[k] == ST_PERF) && !marked[k] && !sqb_mask[k]))
    else $error("grf_lq: completion of entry %0d, which may not complete", k);

    a_cpl_tso_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cpl_set[k] && (regs_mode_active != GRF_MODE_RVWMO) && (exc[k] == GRF_EXC_NONE))
        |-> older_perf[k])
    else $error("grf_lq: TSO completion of entry %0d before an older load performed", k);

    a_unperf_view :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(u_state.g_entry[k].state_base inside {ST_FREE, ST_PERF, ST_CPL}) && !entry_alloc[k])
        |-> u_state.unperf_scan[k])
    else $error("grf_lq: entry %0d seen as performed before it is", k);

    a_unissued_view :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_state.g_entry[k].state_base == ST_ALLOC && !entry_alloc[k]) |-> u_state.unissued_scan[k])
    else $error("grf_lq: entry %0d seen as issued before it is", k);

    a_from_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_alloc.from_head[k] == ((k == N - 1) || (IW'(k) >= head)))
    else $error("grf_lq: ring split at entry %0d disagrees with the head", k);

    a_wr_ok_late :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry_valid[k] && entry_wr_ok[k]) |->
        (!u_alloc.g_entry[k].wr_valid_q || u_alloc.g_entry[k].wr_done))
    else $error("grf_lq: entry %0d released from a W-R barrier that still holds", k);

    a_rr_ok_late :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry_valid[k] && u_alloc.entry_rr_ok[k]) |->
        (!u_alloc.g_entry[k].rr_valid_q || u_alloc.g_entry[k].rr_done))
    else $error("grf_lq: entry %0d released from an R-R barrier that still holds", k);

    a_rr_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry_valid[k] && rr_valid[k]) |->
        (entry_valid[rr_idx[k]] && (rr_age[k] < own_age[k])))
    else $error("grf_lq: R-R barrier of entry %0d names no older load", k);
  end

  // --------------------------------------------------------------------------
  // Fences with O in the predecessor set
  // --------------------------------------------------------------------------

  // A fence with O in its predecessor set and R or I in its successor set
  // leaves the SQ only once older device stores have their write responses.
  // A load younger than it completes after the fence's own SSN is complete,
  // or through the RRB once the fence has left the SQ, where it counts with
  // the atomics. The checker keeps the SSN of the latest such fence that is
  // still incomplete, and the one each load waits for.
  localparam int SW = GRF_SSN_W;

  function automatic logic ssn_before(logic [SW-1:0] first, logic [SW-1:0] second);
    logic [SW-1:0] distance = second - first;
    return distance != '0 && !distance[SW-1];
  endfunction

  function automatic logic ssn_done(logic [SW-1:0] ssn);
    return !u_alloc.sb_ssn_any || ssn_before(ssn, u_alloc.sb_ssn_oldest);
  endfunction

  function automatic logic fence_left(logic [SW-1:0] ssn);
    return !u_cpl.sq_atomic_any || ssn_before(ssn, u_cpl.sq_atomic_ssn);
  endfunction

  wire fence_o_new = u_alloc.core_st_alloc_valid && u_alloc.is_fence &&
      !u_alloc.core_st_alloc_fence_tso && u_alloc.core_st_alloc_fence_pred[GRF_FENCE_O] &&
      (u_alloc.core_st_alloc_fence_succ[GRF_FENCE_R] || u_alloc.core_st_alloc_fence_succ[GRF_FENCE_I]);
  wire slot0_after_st = u_alloc.core_st_alloc_valid && u_alloc.core_st_alloc_pos == 2'd0;
  wire slot1_after_st = u_alloc.core_st_alloc_valid && u_alloc.core_st_alloc_pos != 2'd2;

  logic fence_o_valid;
  logic [SW-1:0] fence_o_ssn;
  logic [N-1:0] load_held;
  logic [SW-1:0] load_held_ssn[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_o_valid <= 1'b0;
      fence_o_ssn   <= '0;
      load_held     <= '0;
    end else begin
      if (fence_o_new) begin
        fence_o_valid <= 1'b1;
        fence_o_ssn   <= u_alloc.sq_ssn_next;
      end else if (fence_o_valid && ssn_done(fence_o_ssn)) begin
        fence_o_valid <= 1'b0;
      end else if (fence_o_valid && u_alloc.sq_flush_valid && ssn_before(
              u_alloc.sq_flush_ssn, fence_o_ssn
          )) begin
        fence_o_valid <= 1'b0;
      end
      for (int k = 0; k < N; k++) begin
        if (entry_alloc[k]) begin
          if (fence_o_new && (IW'(k) == u_alloc.tail_q ? slot0_after_st : slot1_after_st)) begin
            load_held[k]     <= 1'b1;
            load_held_ssn[k] <= u_alloc.sq_ssn_next;
          end else begin
            load_held[k]     <= fence_o_valid && !ssn_done(fence_o_ssn);
            load_held_ssn[k] <= fence_o_ssn;
          end
        end else if (load_held[k] && ssn_done(load_held_ssn[k])) begin
          load_held[k] <= 1'b0;
        end
      end
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_fence_o
    a_fence_o_holds_load :
    assert property (@(posedge clk) disable iff (!rst_n)
      cpl_set[k] && exc[k] == GRF_EXC_NONE |-> !load_held[k] || ssn_done(
        load_held_ssn[k]
    ) || (u_cpl.rrb_onehot[k] && fence_left(
        load_held_ssn[k]
    )))
    else $error("grf_lq: entry %0d completed before the fence with O ahead of it", k);
  end

  // --------------------------------------------------------------------------
  // Pipes
  // --------------------------------------------------------------------------

  logic [2:0] sent[2];
  logic [IW-1:0] sent_idx[2][3];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent[0] <= '0;
      sent[1] <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        sent[p] <= {sent[p][1:0], lq_ld_valid_s0[p]};
        sent_idx[p][0] <= pipe_idx[p];
        sent_idx[p][1] <= sent_idx[p][0];
        sent_idx[p][2] <= sent_idx[p][1];
      end
    end
  end

  // Replay pick against the present ready set
  logic [N-1:0] ready_open;
  logic [N-1:0] ready_older;
  assign ready_open = u_state.entry_ready & ~sqb_mask;
  always_comb begin
    for (int k = 0; k < N; k++) begin
      ready_older[k] = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (ready_open[j] && (own_age[j] < own_age[k])) ready_older[k] = 1'b1;
      end
    end
  end

  a_replay_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (u_sel.replay_first & ready_older) == '0)
  else $error("grf_lq: replay pick passed over an older ready load");

  a_replay_taken :
  assert property (@(posedge clk) disable iff (!rst_n) |ready_open |-> |u_sel.replay_first)
  else $error("grf_lq: ready load left without a replay pick");

  a_pipe_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (&lq_ld_valid_s0) |-> (pipe_idx[0] != pipe_idx[1]))
  else $error("grf_lq: one entry sent to both pipes");

  for (genvar p = 0; p < 2; p++) begin : g_pipe
    a_result_follows_s0 :
    assert property (@(posedge clk) disable iff (!rst_n) dp_ld_res_valid_s3[p] == sent[p][2])
    else $error("grf_lq: pipe %0d result does not follow its s0 by three cycles", p);

    a_result_idx :
    assert property (@(posedge clk) disable iff (!rst_n)
      dp_ld_res_valid_s3[p] |-> (res_idx[p] == sent_idx[p][2]))
    else $error("grf_lq: pipe %0d result for another entry", p);

    a_result_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_ok[p] |-> (state[res_idx[p]] == ST_PIPE))
    else $error("grf_lq: result taken for entry %0d outside the pipe", res_idx[p]);

    a_s0_source :
    assert property (@(posedge clk) disable iff (!rst_n)
      lq_ld_valid_s0[p] |->
        ((state[pipe_idx[p]] == ST_READY) && !sqb_mask[pipe_idx[p]]) ||
        (core_ld_issue_valid[0] && (issue_idx[0] == pipe_idx[p])) ||
        (core_ld_issue_valid[1] && (issue_idx[1] == pipe_idx[p])))
    else $error("grf_lq: pipe %0d given entry %0d, which is not ready", p, pipe_idx[p]);
  end

  // --------------------------------------------------------------------------
  // Completion, squash, RRB path and device loads
  // --------------------------------------------------------------------------

  a_oldest_unperf :
  assert property (@(posedge clk) disable iff (!rst_n)
    |(entry_valid & u_state.entry_unperf) |-> u_state.oldest_unperf_any)
  else $error("grf_lq: unperformed load missed by the oldest-unperformed flag");

  a_oldest_unperf_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_state.oldest_unperf_any |-> older_perf[u_state.oldest_unperf_idx])
  else $error("grf_lq: oldest unperformed index names entry %0d", u_state.oldest_unperf_idx);

  a_cpl_packed :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_ld_cpl_valid != 2'b10)
  else $error("grf_lq: completion on port 1 alone");

  a_cpl_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid_q |-> (cpl_set == '0))
  else $error("grf_lq: completion decided in the cycle that applies a flush");

  a_squash_from_mark :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_squash_valid |-> $past(squash_due))
  else $error("grf_lq: squash without a marked load");

  a_rrb_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
    lq_rrb_valid |-> ((regs_mode_active == GRF_MODE_TSO_RRB) && regs_en_rrb && !regs_mode_pending &&
                      !rrb_group_full && !flush_valid_q))
  else $error("grf_lq: RRB request outside TSO with the RRB");

  a_rrb_older_performed :
  assert property (@(posedge clk) disable iff (!rst_n)
    lq_rrb_valid |-> (older_perf[u_cpl.cand_idx_q] && !entry_wr_ok[u_cpl.cand_idx_q]))
  else $error("grf_lq: RRB request with an older load unperformed");

  a_rrb_grant_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) rrb_lq_grant |-> lq_rrb_valid)
  else $error("grf_lq: RRB grant without a request");

  a_dev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lq_dev_valid && !atom_dev_ready && !entry_remove[lq_dev_idx]) |=>
      (lq_dev_valid && (lq_dev_idx == dev_idx_q)))
  else $error("grf_lq: device load withdrawn before it was taken");

  a_dev_done_protocol :
  assert property (@(posedge clk) disable iff (!rst_n)
    atom_dev_done_valid |-> (u_cpl.dev_busy_q && (atom_dev_done_idx == u_cpl.dev_idx_q)))
  else $error("grf_lq: device load finished that was not sent");

  a_dev_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lq_dev_valid && !dev_valid_q) |-> (lq_dev_idx == head_q))
  else $error("grf_lq: device load sent from below the head");

endmodule

bind grf_lq grf_lq_sva #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .CNT_W  (CNT_W)
) u_grf_lq_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .core_ld_alloc_valid (core_ld_alloc_valid),
    .core_ld_issue_valid (core_ld_issue_valid),
    .core_ld_issue_lq_idx(core_ld_issue_lq_idx),
    .core_retire_ld      (core_retire_ld),
    .core_flush_valid    (core_flush_valid),
    .flush_valid_q       (flush_valid_q),
    .lsu_lq_free         (lsu_lq_free),
    .lsu_lq_tail         (lsu_lq_tail),
    .lsu_ld_cpl_valid    (lsu_ld_cpl_valid),
    .lsu_squash_valid    (lsu_squash_valid),
    .lq_ld_valid_s0      (lq_ld_valid_s0),
    .lq_ld_idx_s0        (lq_ld_idx_s0),
    .dp_ld_res_valid_s3  (dp_ld_res_valid_s3),
    .dp_ld_res_idx_s3    (dp_ld_res_idx_s3),
    .lq_rrb_valid        (lq_rrb_valid),
    .rrb_lq_grant        (rrb_lq_grant),
    .rrb_group_full      (rrb_group_full),
    .regs_mode_active    (regs_mode_active),
    .regs_mode_pending   (regs_mode_pending),
    .regs_en_rrb         (regs_en_rrb),
    .lq_dev_valid        (lq_dev_valid),
    .lq_dev_idx          (lq_dev_idx),
    .atom_dev_ready      (atom_dev_ready),
    .atom_dev_done_valid (atom_dev_done_valid),
    .atom_dev_done_idx   (atom_dev_done_idx),
    .head                (head),
    .entry_valid         (entry_valid),
    .entry_alloc         (entry_alloc),
    .entry_retire        (entry_retire),
    .entry_remove        (entry_remove),
    .entry_wr_ok         (entry_wr_ok),
    .sqb_mask            (sqb_mask),
    .cpl_set             (cpl_set),
    .result_ok           ({|result_entry[2*ENTRIES-1:ENTRIES], |result_entry[ENTRIES-1:0]}),
    .issue_clock_enable  (u_cam.gate_enable)
);
