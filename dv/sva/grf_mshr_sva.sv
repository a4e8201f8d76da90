// ============================================================================
// grf_mshr_sva.sv : bound checker for grf_mshr
// ============================================================================

module grf_mshr_sva #(
    parameter int ENTRIES = 8,
    parameter int IDX_W   = 3,
    parameter int WBT     = 8,
    parameter int WBB     = 4,
    parameter int LINE_W  = 38,
    parameter int SSN_W   = 8,
    parameter int PF_RESV = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               3:0] dp_mreq_valid,
    input logic [           2*4-1:0] dp_mreq_kind,
    input logic [               3:0] dp_mreq_oldest,
    input logic [               3:0] mshr_rsp_valid,
    input logic [               3:0] mshr_rsp_ok,
    input logic [               3:0] mshr_rsp_hazard,
    input logic                      mshr_free_valid,
    input logic [           IDX_W:0] mshr_busy_count,
    input logic                      coh_fill_valid,
    input logic [               3:0] coh_fill_txn,
    input logic                      coh_fill_beat,
    input logic                      mshr_fill_ready,
    input logic                      mshr_mpf_valid,
    input logic [         IDX_W-1:0] mshr_mpf_idx,
    input logic [               1:0] mshr_mpf_beat_mask,
    input logic                      dp_vic_valid,
    input logic                      mshr_wbb_free,
    input logic                      mshr_req_valid,
    input logic [               1:0] mshr_req_opcode,
    input logic [               3:0] mshr_req_txn,
    input logic [        LINE_W-1:0] mshr_req_line,
    input logic                      coh_req_ready,
    input logic                      mshr_wbdat_valid,
    input logic [               3:0] mshr_wbdat_txn,
    input logic                      mshr_wbdat_beat,
    input logic                      coh_wbdat_ready,
    input logic                      mshr_compack_valid,
    input logic [               3:0] mshr_compack_txn,
    input logic                      coh_compack_ready,
    input logic                      coh_wback_valid,
    input logic [               3:0] coh_wback_txn,
    input logic                      mshr_wbq_hit,
    input logic                      mshr_wbq_queued,
    input logic                      mshr_err_valid,
    input logic                      mshr_repl_withdraw,
    input logic [       ENTRIES-1:0] entry_busy,
    input logic [ENTRIES*LINE_W-1:0] entry_line,
    input logic [       ENTRIES-1:0] entry_alloc,
    input logic [       ENTRIES-1:0] free_nth            [4],
    input logic [       ENTRIES-1:0] free_least,
    input logic [               3:0] alloc_ok,
    input logic [       4*IDX_W-1:0] alloc_idx,
    input logic [               2:0] wb_fifo_count,
    input logic [     ENTRIES*4-1:0] entry_alloc_port,
    input logic [     ENTRIES*4-1:0] entry_merge,
    input logic                      dp_wbq_valid_m1,
    input logic [           WBT-1:0] wb_snoop_match,
    input logic [           WBT-1:0] wb_tracker_busy,
    input logic [           WBB-1:0] wb_hit_slot,
    input logic [         2*WBB-1:0] wb_beat_sel,
    input logic [   $clog2(WBB)-1:0] wb_head_slot,
    input logic [               2:0] wb_state            [WBT],
    input logic [        LINE_W-1:0] wb_line             [WBT],
    input logic                      req_full_q,
    input logic                      wb_req_hold,
    input logic                      wb_req_withdraw,
    input logic                      dp_wbq_cancel_m2,
    input logic                      mshr_clk_gated
);

  localparam logic [1:0] REQ_WRITEBACK = 2'd2;
  localparam logic [1:0] MREQ_PREFETCH = 2'd3;
  localparam logic [2:0] WB_LOADED = 3'd2;

  // --------------------------------------------------------------------------
  // Shadow of the channel protocol
  // --------------------------------------------------------------------------

  // beats each read txn still expects, and WriteBacks outstanding
  logic [      1:0] beats_due                                        [ENTRIES];
  logic             wb_sent                                          [    WBT];
  logic [      1:0] wb_beats                                         [    WBT];
  logic             wb_acked                                         [    WBT];

  wire              req_take = mshr_req_valid && coh_req_ready;
  wire              fill_take = coh_fill_valid && mshr_fill_ready;
  wire              wbdat_take = mshr_wbdat_valid && coh_wbdat_ready;
  wire  [IDX_W-1:0] fill_idx = coh_fill_txn[IDX_W-1:0];
  wire  [      2:0] wb_req_idx = mshr_req_txn[2:0];
  wire  [      2:0] wbdat_idx = mshr_wbdat_txn[2:0];
  wire  [      2:0] wback_idx = coh_wback_txn[2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) beats_due[i] <= 2'b00;
      for (int i = 0; i < WBT; i++) begin
        wb_sent[i]  <= 1'b0;
        wb_beats[i] <= 2'b00;
        wb_acked[i] <= 1'b0;
      end
    end else begin
      if (req_take && mshr_req_opcode != REQ_WRITEBACK) begin
        beats_due[mshr_req_txn[IDX_W-1:0]] <= 2'b11;
      end
      if (fill_take && !coh_fill_txn[3]) begin
        beats_due[fill_idx][coh_fill_beat] <= 1'b0;
      end
      if (req_take && mshr_req_opcode == REQ_WRITEBACK) begin
        wb_sent[wb_req_idx]  <= 1'b1;
        wb_beats[wb_req_idx] <= 2'b11;
        wb_acked[wb_req_idx] <= 1'b0;
      end
      if (wbdat_take) begin
        wb_beats[wbdat_idx][mshr_wbdat_beat] <= 1'b0;
      end
      if (coh_wback_valid && coh_wback_txn[3]) begin
        wb_sent[wback_idx] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request answers
  // --------------------------------------------------------------------------

  a_rsp_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 mshr_rsp_valid == $past(dp_mreq_valid))
  else $error("grf_mshr: answer does not follow its request");

  a_rsp_ok_or_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) (mshr_rsp_ok & mshr_rsp_hazard) == 4'b0)
  else $error("grf_mshr: answer both ok and hazard");

  a_rsp_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((mshr_rsp_ok | mshr_rsp_hazard) & ~mshr_rsp_valid) == 4'b0)
  else $error("grf_mshr: answer fields without valid");

  a_busy_range :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_busy_count <= ENTRIES)
  else $error("grf_mshr: busy count %0d past %0d", mshr_busy_count, ENTRIES);

  // --------------------------------------------------------------------------
  // Allocation invariants
  // --------------------------------------------------------------------------

  logic line_twice;
  logic reserve_broken;

  always_comb begin
    line_twice = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (entry_busy[i] && entry_busy[j] &&
            entry_line[i*LINE_W+:LINE_W] == entry_line[j*LINE_W+:LINE_W]) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  // Each allocating port is the lowest port answered with the new entry; it
  // must have left the kept MSHR and the prefetch reserve alone.
  always_comb begin
    int free_left;
    int need;
    logic [ENTRIES-1:0] seen;
    free_left = 0;
    for (int i = 0; i < ENTRIES; i++) free_left += entry_busy[i] ? 0 : 1;
    seen = '0;
    reserve_broken = 1'b0;
    for (int p = 0; p < 4; p++) begin
      if (dp_mreq_valid[p] && alloc_ok[p] && entry_alloc[alloc_idx[p*IDX_W+:IDX_W]] &&
          !seen[alloc_idx[p*IDX_W+:IDX_W]]) begin
        seen[alloc_idx[p*IDX_W+:IDX_W]] = 1'b1;
        need = (dp_mreq_kind[p*2+:2] == MREQ_PREFETCH) ? PF_RESV + 1 : dp_mreq_oldest[p] ? 1 : 2;
        if (free_left < need) reserve_broken = 1'b1;
        free_left -= 1;
      end
    end
  end

  a_one_entry_a_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice)
  else $error("grf_mshr: two MSHRs hold one line");

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_alloc & entry_busy) == '0)
  else $error("grf_mshr: allocation of a busy MSHR");

  // The free list kept in flops against the busy bits
  logic free_list_wrong;

  always_comb begin
    int below;
    below = 0;
    free_list_wrong = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int k = 0; k < 4; k++) begin
        if (free_nth[k][i] != (!entry_busy[i] && below == k)) free_list_wrong = 1'b1;
      end
      if (!entry_busy[i]) below++;
    end
    for (int j = 0; j < ENTRIES; j++) begin
      if (free_least[j] != (below > j)) free_list_wrong = 1'b1;
    end
  end

  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) !free_list_wrong)
  else $error("grf_mshr: registered free list does not match the busy MSHRs");

  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !reserve_broken)
  else $error("grf_mshr: kept MSHR or prefetch reserve taken");

  logic alloc_port_twice;
  logic merge_lead_twice;
  logic merge_free;

  always_comb begin
    alloc_port_twice = 1'b0;
    merge_lead_twice = 1'b0;
    merge_free = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (!$onehot0(entry_alloc_port[i*4+:4])) alloc_port_twice = 1'b1;
      if (!$onehot0(entry_merge[i*4+:4])) merge_lead_twice = 1'b1;
      if (!entry_busy[i] && entry_merge[i*4+:4] != '0) merge_free = 1'b1;
      if (entry_alloc[i] != (entry_alloc_port[i*4+:4] != '0)) alloc_port_twice = 1'b1;
    end
  end

  a_alloc_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_port_twice)
  else $error("grf_mshr: MSHR allocated for no port or for two");

  a_merge_one_lead :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_lead_twice)
  else $error("grf_mshr: two lead ports merge into one MSHR");

  a_merge_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_free)
  else $error("grf_mshr: merge into a free MSHR");

  a_free_after_compack :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_free_valid |-> $past(
      mshr_compack_valid && coh_compack_ready
  ))
  else $error("grf_mshr: MSHR freed without a CompAck");

  // --------------------------------------------------------------------------
  // Handshakes hold until taken
  // --------------------------------------------------------------------------

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_req_valid && !coh_req_ready |=>
      (mshr_req_valid || wb_req_hold) && $stable(
      mshr_req_opcode
  ) && $stable(
      mshr_req_txn
  ) && $stable(
      mshr_req_line
  ))
  else $error("grf_mshr: REQ flit changed before it was sent");

  a_req_kept_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_full_q && !mshr_req_valid && !wb_req_withdraw |=>
      req_full_q && $stable(
      mshr_req_opcode
  ) && $stable(
      mshr_req_txn
  ) && $stable(
      mshr_req_line
  ))
  else $error("grf_mshr: REQ flit lost while held back");

  a_req_hold_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_full_q && wb_req_hold |-> mshr_req_opcode == REQ_WRITEBACK)
  else $error("grf_mshr: read held back from the REQ port");

  a_wbdat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_wbdat_valid && !coh_wbdat_ready |=>
      mshr_wbdat_valid && $stable(
      mshr_wbdat_txn
  ) && $stable(
      mshr_wbdat_beat
  ))
  else $error("grf_mshr: write-back beat changed before it was sent");

  a_compack_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_compack_valid && !coh_compack_ready |=> mshr_compack_valid && $stable(
      mshr_compack_txn
  ))
  else $error("grf_mshr: CompAck changed before it was sent");

  a_mpf_has_beats :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_mpf_valid |-> mshr_mpf_beat_mask != 2'b00)
  else $error("grf_mshr: fill pass without beats");

  // --------------------------------------------------------------------------
  // Channel protocol
  // --------------------------------------------------------------------------

  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_take |-> !coh_fill_txn[3] && beats_due[fill_idx][coh_fill_beat])
  else $error("grf_mshr: fill beat %0d for txn %0h not expected", coh_fill_beat, coh_fill_txn);

  a_wbdat_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_wbdat_valid |-> mshr_wbdat_txn[3] && wb_sent[wbdat_idx] && wb_beats[wbdat_idx][mshr_wbdat_beat])
  else $error("grf_mshr: write-back beat before its REQ or sent twice");

  a_wbdat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_wbdat_valid && mshr_wbdat_beat |-> !wb_beats[wbdat_idx][0])
  else $error("grf_mshr: second write-back beat before the first");

  a_wback_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_wback_valid |-> coh_wback_txn[3] && wb_sent[wback_idx])
  else $error("grf_mshr: WbAck for txn %0h with no WriteBack", coh_wback_txn);

  a_wb_txn_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_take && mshr_req_opcode == REQ_WRITEBACK |-> !wb_sent[wb_req_idx])
  else $error("grf_mshr: WriteBack txn reused before its WbAck");

  a_read_txn_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_take && mshr_req_opcode != REQ_WRITEBACK |->
      !mshr_req_txn[3] && beats_due[mshr_req_txn[IDX_W-1:0]] == 2'b00)
  else $error("grf_mshr: read txn reused before its fill");

  a_compack_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_compack_valid |-> beats_due[mshr_compack_txn[IDX_W-1:0]] == 2'b00)
  else $error("grf_mshr: CompAck before both fill beats");

  a_victim_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) dp_vic_valid |-> $past(mshr_wbb_free))
  else $error("grf_mshr: victim data with no write-back buffer entry");
  a_wb_fifo_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) wb_fifo_count <= WBB)
  else $error("grf_mshr: write-back beat queue overflow");

  a_one_tracker_a_line :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wbq_valid_m1 |-> $onehot0(
      wb_snoop_match & wb_tracker_busy
  ))
  else $error("grf_mshr: two tracker entries hold the snooped line");

  a_one_queued_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wb_hit_slot))
  else $error("grf_mshr: snoop line found in two buffer slots");

  a_beat_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_wbdat_valid |-> wb_beat_sel == (2 * WBB)'(1) << (2 * wb_head_slot + mshr_wbdat_beat))
  else $error("grf_mshr: write-back beat select is not the queue head");

  a_wbq_queued_hits :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_wbq_queued |-> mshr_wbq_hit)
  else $error("grf_mshr: QUEUED answer without a hit");

  // --------------------------------------------------------------------------
  // WriteBack sent only with its REQ flit
  // --------------------------------------------------------------------------

  // A WriteBack counts as sent from the cycle its REQ flit is taken. A snoop
  // check finds it QUEUED until then, and once a check has found it so, its
  // flit never leaves.
  localparam int WBT_W = $clog2(WBT);

  logic             wb_left        [WBT];
  logic [WBT_W-1:0] check_idx;
  logic             check_queued_q;
  logic [WBT_W-1:0] check_idx_q;
  wire              wb_req_take = req_take && mshr_req_opcode == REQ_WRITEBACK;
  wire  [WBT_W-1:0] wb_idx = wb_req_idx[WBT_W-1:0];

  always_comb begin
    check_idx = '0;
    for (int i = 0; i < WBT; i++) begin
      if (wb_snoop_match[i] && wb_tracker_busy[i]) check_idx = WBT_W'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WBT; i++) wb_left[i] <= 1'b0;
      check_queued_q <= 1'b0;
      check_idx_q    <= '0;
    end else begin
      for (int i = 0; i < WBT; i++) begin
        if (!wb_tracker_busy[i]) wb_left[i] <= 1'b0;
      end
      if (wb_req_take) wb_left[wb_idx] <= 1'b1;
      check_queued_q <= dp_wbq_valid_m1 && mshr_wbq_queued;
      check_idx_q    <= check_idx;
    end
  end

  a_wbq_queued_until_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_wbq_valid_m1 && mshr_wbq_hit |->
      mshr_wbq_queued == !(wb_left[check_idx] || (wb_req_take && wb_idx == check_idx)))
  else $error("grf_mshr: snoop check of tracker %0d disagrees with its REQ flit", check_idx);

  a_wb_not_sent_after_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_queued_q && wb_req_take |-> wb_idx != check_idx_q)
  else $error("grf_mshr: WriteBack %0d sent after a snoop found it queued", check_idx_q);

  a_wb_req_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_req_valid && mshr_req_opcode == REQ_WRITEBACK |->
      wb_state[wb_idx] == WB_LOADED && wb_line[wb_idx] == mshr_req_line)
  else $error("grf_mshr: WriteBack flit offered for tracker %0d, which does not own it", wb_idx);

  a_wb_cancel_unsent :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_queued_q && dp_wbq_cancel_m2 |-> !wb_left[check_idx_q])
  else $error("grf_mshr: cancel of WriteBack %0d after its REQ flit left", check_idx_q);

  c_wb_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) wb_req_withdraw);

  c_wb_sent_at_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      dp_wbq_valid_m1 && wb_req_take && wb_idx == check_idx && mshr_wbq_hit);

  a_pulses_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mshr_err_valid,
        mshr_repl_withdraw,
        mshr_free_valid,
        mshr_req_valid,
        mshr_mpf_valid,
        mshr_compack_valid,
        mshr_wbdat_valid,
        mshr_rsp_valid
      }
  ))
  else $error("grf_mshr: control output unknown");

  a_gate_open_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) |dp_mreq_valid |-> !mshr_clk_gated)
  else $error("grf_mshr: line clock gated in a request cycle");

endmodule

bind grf_mshr grf_mshr_sva #(
    .ENTRIES(GRF_MSHR_ENTRIES),
    .IDX_W  (GRF_MSHR_IDX_W),
    .WBT    (GRF_WBT_ENTRIES),
    .WBB    (GRF_WBB_ENTRIES),
    .LINE_W (GRF_LINE_ADDR_W),
    .SSN_W  (GRF_SSN_W),
    .PF_RESV(GRF_PF_RESERVED_MSHRS)
) u_grf_mshr_sva (
    .wb_fifo_count(u_wbb.fifo_count_q),
    .wb_snoop_match(u_wbb.snoop_match),
    .wb_tracker_busy(u_wbb.tracker_busy),
    .wb_hit_slot(u_wbb.hit_slot),
    .wb_beat_sel(u_wbb.beat_sel_q),
    .wb_head_slot(u_wbb.head_slot),
    .wb_state(u_wbb.state_q),
    .wb_line(u_wbb.line_q),
    .free_nth(u_alloc.free_nth_q),
    .free_least(u_alloc.free_least_q),
    .*
);

// ----------------------------------------------------------------------------
// Park limit of one MSHR
// ----------------------------------------------------------------------------

module grf_mshr_entry_sva #(
    parameter int PARK_LIMIT = 32
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] phase_q,
    input logic       park,
    input logic       park_spent,
    input logic       want_withdraw,
    input logic       withdraw_grant,
    input logic       rrb_release
);

  localparam logic [2:0] PH_WAIT = 3'd2;
  localparam logic [2:0] PH_PARK = 3'd3;

  int parked_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) parked_cycles <= 0;
    else if (phase_q == PH_PARK) parked_cycles <= parked_cycles + 1;
    else parked_cycles <= 0;
  end

  a_park_limit :
  assert property (@(posedge clk) disable iff (!rst_n) parked_cycles <= PARK_LIMIT)
  else $error("grf_mshr: replacement parked for more than %0d cycles", PARK_LIMIT);

  a_no_park_when_spent :
  assert property (@(posedge clk) disable iff (!rst_n) park && phase_q == PH_WAIT |-> !park_spent)
  else $error("grf_mshr: fill parked again after its park ran out");

  a_withdraw_granted_when_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw_grant |-> want_withdraw)
  else $error("grf_mshr: withdrawal granted to an MSHR that did not ask");

  a_park_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q == PH_PARK && (withdraw_grant || rrb_release) |=> phase_q == PH_WAIT)
  else $error("grf_mshr: park not left on release or withdrawal");

endmodule

bind grf_mshr_entry grf_mshr_entry_sva #(
    .PARK_LIMIT(GRF_REPL_PARK_LIMIT)
) u_grf_mshr_entry_sva (
    .*
);
