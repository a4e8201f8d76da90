// ============================================================================
// grf_dpipe_sva.sv : bound checkers of the data pipeline
// ============================================================================

// ----------------------------------------------------------------------------
// Unit ports and pipe timing
// ----------------------------------------------------------------------------

module grf_dpipe_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] lq_ld_valid_s0,
    input logic [  1:0] dp_ld_res_valid_s3,
    input logic [  3:0] dp_ld_res_kind_s3,
    input logic [  1:0] dp_ld_res_hit_s3,
    input logic [  1:0] dp_fwd_valid_s1,
    input logic [  1:0] lsu_ld_data_valid,
    input logic [ 15:0] lsu_ld_data_rob,
    input logic [127:0] lsu_ld_data,
    input logic         sq_lkp_valid_t0,
    input logic         dp_lkp_ready_t0,
    input logic         dp_hint_valid_t2,
    input logic         sb_drn_valid_d0,
    input logic         dp_drn_ready_d0,
    input logic         sb_rrb_valid_d0,
    input logic         rrb_sb_grant_d0,
    input logic [ 37:0] sb_drn_line_d0,
    input logic         sb_drn_chain_d0,
    input logic         dp_drn_done_valid_d2,
    input logic         dp_drn_done_ok_d2,
    input logic         dp_drn_done_lost_d2,
    input logic         dp_snp_line_valid_m1,
    input logic [ 37:0] dp_snp_line_m1,
    input logic         dp_snp_line_valid_m2,
    input logic [ 37:0] dp_snp_line_m2,
    input logic         rrb_snp_park_m1,
    input logic         dp_park_valid_m1,
    input logic         rrb_rel_valid,
    input logic [ 37:0] rrb_rel_line,
    input logic         dp_rel_ready,
    input logic         mshr_mpf_valid,
    input logic         dp_mpf_ready,
    input logic         dp_mpf_done,
    input logic         coh_snp_valid,
    input logic [ 37:0] coh_snp_line,
    input logic         dp_snp_ready,
    input logic         atom_mp_valid,
    input logic [  2:0] atom_mp_type,
    input logic [ 43:0] atom_mp_addr,
    input logic         dp_mp_ready,
    input logic         pf_req_valid,
    input logic         dp_pf_ready,
    input logic         sb_prb_valid,
    input logic         dp_prb_ready,
    input logic         dp_fill_valid,
    input logic [ 37:0] dp_fill_line,
    input logic         dp_lost_valid,
    input logic [ 37:0] dp_lost_line,
    input logic [  1:0] dp_lost_kind,
    input logic         dp_vic_valid,
    input logic [ 37:0] dp_vic_line,
    input logic         dp_wbq_cancel_m2,
    input logic         dp_snp_res_valid_m3,
    input logic [  5:0] dp_snp_res_id_m3,
    input logic [  2:0] dp_snp_res_resp_m3,
    input logic         coh_snp_res_ready,
    input logic [  3:0] dp_mreq_valid,
    input logic [  3:0] mshr_rsp_valid,
    input logic         dp_amo_old_valid,
    input logic [  1:0] dp_amo_status,
    input logic         atom_amo_new_valid,
    input logic         atom_ld_data_valid,
    input logic [  7:0] atom_ld_data_rob,
    input logic [ 63:0] atom_ld_data,
    input logic         dp_atom_ld_ready,
    input logic [  7:0] mp_bank,
    input logic [  7:0] mp_bank_next,
    input logic [  7:0] dr_bank,
    input logic [  7:0] st_wake
);

  localparam logic [1:0] LDRES_DONE = 2'd0;
  localparam logic [2:0] SOP_LR = 3'd2;
  localparam logic [2:0] SOP_SC = 3'd3;
  localparam logic [1:0] AMO_DONE = 2'd0;
  localparam logic [1:0] AMO_MISSED = 2'd1;
  localparam int LR_SNOOP_HOLD = 64;
  localparam int PORT_MP = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire drain_take = sb_drn_valid_d0 && dp_drn_ready_d0 && (!sb_rrb_valid_d0 || rrb_sb_grant_d0);

  // Load pipes
  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_pipe
    a_result_after_three :
    assert property (lq_ld_valid_s0[pipe] |-> ##3 dp_ld_res_valid_s3[pipe])
    else $error("grf_dpipe: load in s0 of pipe %0d has no result in s3", pipe);

    a_result_has_load :
    assert property (dp_ld_res_valid_s3[pipe] |-> $past(lq_ld_valid_s0[pipe], 3))
    else $error("grf_dpipe: result on pipe %0d without a load", pipe);

    a_forward_has_load :
    assert property (dp_fwd_valid_s1[pipe] |-> $past(lq_ld_valid_s0[pipe]))
    else $error("grf_dpipe: forwarding lookup on pipe %0d without a load", pipe);

    a_data_only_when_done :
    assert property (lsu_ld_data_valid[pipe] && dp_ld_res_valid_s3[pipe] |->
                     dp_ld_res_kind_s3[pipe*2+:2] == LDRES_DONE)
    else $error("grf_dpipe: load data with a result that is not done");

    a_hit_only_when_done :
    assert property (dp_ld_res_hit_s3[pipe] |->
                     dp_ld_res_valid_s3[pipe] && dp_ld_res_kind_s3[pipe*2+:2] == LDRES_DONE)
    else $error("grf_dpipe: line hit flagged on pipe %0d for a result that is not done", pipe);

    a_miss_answered :
    assert property (dp_mreq_valid[pipe] |=> mshr_rsp_valid[pipe])
    else $error("grf_dpipe: no MSHR answer on port %0d", pipe);
  end

  a_device_data :
  assert property (atom_ld_data_valid && dp_atom_ld_ready |=>
                   lsu_ld_data_valid[1] && !dp_ld_res_valid_s3[1] &&
                   lsu_ld_data_rob[15:8] == $past(
      atom_ld_data_rob
  ) && lsu_ld_data[127:64] == $past(
      atom_ld_data
  ))
  else $error("grf_dpipe: device load data did not reach port 1");

  // Store pipe
  a_hint_after_two :
  assert property (sq_lkp_valid_t0 && dp_lkp_ready_t0 |-> ##2 dp_hint_valid_t2)
  else $error("grf_dpipe: lookup without a hint in t2");

  a_hint_has_lookup :
  assert property (dp_hint_valid_t2 |-> $past(sq_lkp_valid_t0 && dp_lkp_ready_t0, 2))
  else $error("grf_dpipe: hint without a lookup");

  a_drain_done_after_two :
  assert property (drain_take |-> ##2 dp_drn_done_valid_d2)
  else $error("grf_dpipe: drain without a result in d2");

  a_drain_done_has_drain :
  assert property (dp_drn_done_valid_d2 |-> $past(drain_take, 2))
  else $error("grf_dpipe: drain result without a drain");

  a_drain_outcome :
  assert property (dp_drn_done_valid_d2 |-> !(dp_drn_done_ok_d2 && dp_drn_done_lost_d2))
  else $error("grf_dpipe: drain both written and lost");

  a_chain_cancelled :
  assert property (drain_take && sb_drn_chain_d0 ##1 dp_drn_done_valid_d2 && !dp_drn_done_ok_d2
                   |=> !dp_drn_done_ok_d2)
  else $error("grf_dpipe: chained drain written behind a cancelled drain");

  a_chain_cancel_cause :
  assert property (dp_drn_done_valid_d2 && !dp_drn_done_ok_d2 && !dp_drn_done_lost_d2 |-> $past(
      drain_take && sb_drn_chain_d0, 2
  ) && $past(
      dp_drn_done_valid_d2 && !dp_drn_done_ok_d2
  ))
  else $error("grf_dpipe: drain cancelled with its line owned and nothing cancelled ahead");

  a_drain_not_under_snoop :
  assert property (drain_take |->
                   !(dp_snp_line_valid_m1 && dp_snp_line_m1 == sb_drn_line_d0) &&
                   !(dp_snp_line_valid_m2 && dp_snp_line_m2 == sb_drn_line_d0))
  else $error("grf_dpipe: drain taken while a snoop holds its line");

  a_drain_not_under_release :
  assert property (drain_take |-> !(rrb_rel_valid && rrb_rel_line == sb_drn_line_d0))
  else $error("grf_dpipe: drain taken while a released snoop of its line is offered to m0");

  // Maintenance pipe sources
  a_rel_taken_valid :
  assert property (dp_rel_ready |-> rrb_rel_valid)
  else $error("grf_dpipe: release taken without a release");

  a_fill_taken_valid :
  assert property (dp_mpf_ready |-> mshr_mpf_valid)
  else $error("grf_dpipe: fill taken without an offer");

  a_snoop_taken_valid :
  assert property (dp_snp_ready |-> coh_snp_valid)
  else $error("grf_dpipe: snoop taken without a snoop");

  a_atom_taken_valid :
  assert property (dp_mp_ready |-> atom_mp_valid)
  else $error("grf_dpipe: AMO taken without an AMO");

  a_probe_taken_valid :
  assert property ((dp_pf_ready |-> pf_req_valid) and(dp_prb_ready |-> sb_prb_valid))
  else $error("grf_dpipe: probe taken without a probe");

  a_sc_no_mshr :
  assert property (dp_mp_ready && atom_mp_type == SOP_SC |->
                   ##2 !dp_mreq_valid[PORT_MP] ##1 dp_amo_status != AMO_MISSED)
  else $error("grf_dpipe: SC asked for an MSHR");

  a_one_source :
  assert property ($onehot0(
      {dp_rel_ready, dp_mpf_ready, dp_snp_ready, dp_mp_ready, dp_pf_ready, dp_prb_ready}
  ))
  else $error("grf_dpipe: two maintenance sources taken in one cycle");

  a_source_held :
  assert property ((rrb_rel_valid && !dp_rel_ready |=> rrb_rel_valid) and
                   (atom_mp_valid && !dp_mp_ready |=> atom_mp_valid))
  else $error("grf_dpipe: a maintenance source dropped its request before it was taken");

  // Reservation of the last LR performed here, as grf_atom sets it
  logic [37:0] lr_line_q;
  logic        lr_last_q;
  logic        resv_seen_q;
  logic [37:0] resv_line_q;
  int          resv_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lr_last_q   <= 1'b0;
      resv_seen_q <= 1'b0;
      resv_age_q  <= 0;
    end else begin
      if (dp_mp_ready) begin
        lr_last_q <= atom_mp_type == SOP_LR;
        lr_line_q <= atom_mp_addr[43:6];
      end
      if (dp_amo_old_valid && dp_amo_status == AMO_DONE && lr_last_q) begin
        resv_seen_q <= 1'b1;
        resv_line_q <= lr_line_q;
        resv_age_q  <= 0;
      end else if (resv_age_q <= LR_SNOOP_HOLD + 1) begin
        resv_age_q <= resv_age_q + 1;
      end
    end
  end

  // The snoop queue withdraws a waiting snoop when the reservation hold of
  // an LR starts on its line, and offers it again within the hold.
  a_snoop_held :
  assert property (coh_snp_valid && !dp_snp_ready |=> coh_snp_valid ||
                   (resv_seen_q && resv_line_q == $past(
      coh_snp_line
  ) && resv_age_q <= LR_SNOOP_HOLD + 1))
  else $error("grf_dpipe: a snoop was withdrawn outside an LR reservation hold of its line");

  // Parking, broadcasts and answers
  a_park_needs_match :
  assert property (dp_park_valid_m1 |-> dp_snp_line_valid_m1 && rrb_snp_park_m1)
  else $error("grf_dpipe: snoop parked without an RRB match");

  a_cancel_needs_snoop :
  assert property (dp_wbq_cancel_m2 |-> dp_snp_line_valid_m2)
  else $error("grf_dpipe: write-back cancelled without a snoop in m2");

  a_fill_done_is_broadcast :
  assert property (dp_mpf_done == dp_fill_valid)
  else $error("grf_dpipe: fill done apart from its broadcast");

  a_fill_not_lost :
  assert property (dp_fill_valid && dp_lost_valid |-> dp_fill_line != dp_lost_line)
  else $error("grf_dpipe: a line filled and lost in one cycle");

  a_victim_after_eviction :
  assert property (dp_vic_valid |-> $past(
      dp_lost_valid && dp_lost_kind == 2'd0
  ) && $past(
      dp_lost_line
  ) == dp_vic_line)
  else $error("grf_dpipe: victim data without its eviction");

  a_answer_held :
  assert property (dp_snp_res_valid_m3 && !coh_snp_res_ready |=> dp_snp_res_valid_m3 && $stable(
      dp_snp_res_id_m3
  ) && $stable(
      dp_snp_res_resp_m3
  ))
  else $error("grf_dpipe: snoop answer changed before coh took it");

  a_amo_new_one_cycle :
  assert property (dp_amo_old_valid && dp_amo_status == 2'd0 |=> atom_amo_new_valid)
  else $error("grf_dpipe: no AMO value one cycle after the old value");

  // Banks
  a_bank_owner :
  assert property ((mp_bank & dr_bank) == 8'd0)
  else $error("grf_dpipe: drain and maintenance pipe on one bank");

  // The SB proof assumes this of the maintenance pipe: a snoop of the line
  // holds the drain in d0, and a fill pass that may evict holds every bank
  a_drain_line_kept :
  assert property (drain_take |=> !(dp_lost_valid && dp_lost_line == $past(sb_drn_line_d0)))
  else $error("grf_dpipe: line of a drain in d1 lost in m2");

  a_mp_bank_foreseen :
  assert property ((mp_bank & ~$past(mp_bank_next)) == 8'd0)
  else $error("grf_dpipe: maintenance bank use not announced a cycle ahead");

  a_drain_bank_foreseen :
  assert property ((dr_bank & ~$past(st_wake)) == 8'd0)
  else $error("grf_dpipe: drain bank use not announced a cycle ahead");

  c_park :
  cover property (dp_park_valid_m1);
  c_drain_lost :
  cover property (dp_drn_done_valid_d2 && dp_drn_done_lost_d2);
  c_answer_backpressure :
  cover property (dp_snp_res_valid_m3 && !coh_snp_res_ready);
  c_dirty_victim :
  cover property (dp_vic_valid);

endmodule

bind grf_dpipe grf_dpipe_sva u_grf_dpipe_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lq_ld_valid_s0      (lq_ld_valid_s0),
    .dp_ld_res_valid_s3  (dp_ld_res_valid_s3),
    .dp_ld_res_kind_s3   (dp_ld_res_kind_s3),
    .dp_ld_res_hit_s3    (dp_ld_res_hit_s3),
    .dp_fwd_valid_s1     (dp_fwd_valid_s1),
    .lsu_ld_data_valid   (lsu_ld_data_valid),
    .lsu_ld_data_rob     (lsu_ld_data_rob),
    .lsu_ld_data         (lsu_ld_data),
    .sq_lkp_valid_t0     (sq_lkp_valid_t0),
    .dp_lkp_ready_t0     (dp_lkp_ready_t0),
    .dp_hint_valid_t2    (dp_hint_valid_t2),
    .sb_drn_valid_d0     (sb_drn_valid_d0),
    .dp_drn_ready_d0     (dp_drn_ready_d0),
    .sb_rrb_valid_d0     (sb_rrb_valid_d0),
    .rrb_sb_grant_d0     (rrb_sb_grant_d0),
    .sb_drn_line_d0      (sb_drn_line_d0),
    .sb_drn_chain_d0     (sb_drn_chain_d0),
    .dp_drn_done_valid_d2(dp_drn_done_valid_d2),
    .dp_drn_done_ok_d2   (dp_drn_done_ok_d2),
    .dp_drn_done_lost_d2 (dp_drn_done_lost_d2),
    .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
    .dp_snp_line_m1      (dp_snp_line_m1),
    .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
    .dp_snp_line_m2      (dp_snp_line_m2),
    .rrb_snp_park_m1     (rrb_snp_park_m1),
    .dp_park_valid_m1    (dp_park_valid_m1),
    .rrb_rel_valid       (rrb_rel_valid),
    .rrb_rel_line        (rrb_rel_line),
    .dp_rel_ready        (dp_rel_ready),
    .mshr_mpf_valid      (mshr_mpf_valid),
    .dp_mpf_ready        (dp_mpf_ready),
    .dp_mpf_done         (dp_mpf_done),
    .coh_snp_valid       (coh_snp_valid),
    .coh_snp_line        (coh_snp_line),
    .dp_snp_ready        (dp_snp_ready),
    .atom_mp_valid       (atom_mp_valid),
    .atom_mp_type        (atom_mp_type),
    .atom_mp_addr        (atom_mp_addr),
    .dp_mp_ready         (dp_mp_ready),
    .pf_req_valid        (pf_req_valid),
    .dp_pf_ready         (dp_pf_ready),
    .sb_prb_valid        (sb_prb_valid),
    .dp_prb_ready        (dp_prb_ready),
    .dp_fill_valid       (dp_fill_valid),
    .dp_fill_line        (dp_fill_line),
    .dp_lost_valid       (dp_lost_valid),
    .dp_lost_line        (dp_lost_line),
    .dp_lost_kind        (dp_lost_kind),
    .dp_vic_valid        (dp_vic_valid),
    .dp_vic_line         (dp_vic_line),
    .dp_wbq_cancel_m2    (dp_wbq_cancel_m2),
    .dp_snp_res_valid_m3 (dp_snp_res_valid_m3),
    .dp_snp_res_id_m3    (dp_snp_res_id_m3),
    .dp_snp_res_resp_m3  (dp_snp_res_resp_m3),
    .coh_snp_res_ready   (coh_snp_res_ready),
    .dp_mreq_valid       (dp_mreq_valid),
    .mshr_rsp_valid      (mshr_rsp_valid),
    .dp_amo_old_valid    (dp_amo_old_valid),
    .dp_amo_status       (dp_amo_status),
    .atom_amo_new_valid  (atom_amo_new_valid),
    .atom_ld_data_valid  (atom_ld_data_valid),
    .atom_ld_data_rob    (atom_ld_data_rob),
    .atom_ld_data        (atom_ld_data),
    .dp_atom_ld_ready    (dp_atom_ld_ready),
    .mp_bank             (mp_bank),
    .mp_bank_next        (mp_bank_next),
    .dr_bank             (dr_bank),
    .st_wake             (st_wake)
);

// ----------------------------------------------------------------------------
// Maintenance pipe
// ----------------------------------------------------------------------------

module grf_dpipe_mp_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        tag_wr_valid,
    input logic        tag_busy,
    input logic        tag_rd_ce,
    input logic        mp_is_snoop_m2,
    input logic        mp_hit_m2,
    input logic [ 1:0] mp_state_m2,
    input logic [ 1:0] mp_cur_state_m2,
    input logic        mp_data_use_m2,
    input logic [ 7:0] mp_banks_m2,
    input logic        mp_snp_dirty_m2,
    input logic        mp_is_fill_m2,
    input logic        mp_victim_m2,
    input logic        mp_is_amo_m2,
    input logic [ 2:0] mp_amo_bank_m2,
    input logic        dp_lost_valid,
    input logic [ 1:0] dp_lost_kind,
    input logic [37:0] dp_lost_line,
    input logic        snoop_lost_valid,
    input logic        evict_valid,
    input logic [ 5:0] evict_set,
    input logic        out_data_use,
    input logic        mp_retry_m1,
    input logic [ 2:0] mp_op_m1,
    input logic        hold_valid_q,
    input logic        gnt_retry,
    input logic [ 2:0] resp_count,
    input logic [ 3:0] snoops_in_flight,
    input logic        mp_write_m4,
    input logic        atom_amo_new_valid,
    input logic        mp_fill_m3,
    input logic        mp_valid_m4
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_tag_write_alone :
  assert property (tag_wr_valid |-> !tag_rd_ce)
  else $error("grf_dpipe_mp: tag read in the cycle of a tag write");

  // A snoop's line cannot change state between m1 and m2: drains to it are
  // held off and the fill and AMO blocks keep other updates away.
  a_snoop_state_stable :
  assert property (mp_is_snoop_m2 && mp_hit_m2 |-> mp_state_m2 == mp_cur_state_m2)
  else $error("grf_dpipe_mp: snoop line changed state between m1 and m2");

  a_one_data_stage :
  assert property (!(mp_data_use_m2 && out_data_use))
  else $error("grf_dpipe_mp: two maintenance stages use the banks in one cycle");

  a_hold_free :
  assert property (mp_retry_m1 |-> !hold_valid_q || gnt_retry)
  else $error("grf_dpipe_mp: second snoop held while the first waits");

  // Drains wait in d0 for a released snoop of their line, so it never meets one
  a_release_no_retry :
  assert property (mp_retry_m1 |-> mp_op_m1 != 3'd1)
  else $error("grf_dpipe_mp: released snoop sent round the pipe again");

  a_answer_room :
  assert property ({1'b0, resp_count} + snoops_in_flight <= 4'd4)
  else $error("grf_dpipe_mp: more snoops in flight than answer slots");

  a_fill_or_amo_write :
  assert property (!(mp_fill_m3 && mp_valid_m4))
  else $error("grf_dpipe_mp: fill write and AMO write in one cycle");

  a_amo_write_timed :
  assert property (mp_write_m4 |-> atom_amo_new_valid)
  else $error("grf_dpipe_mp: AMO written without its value");

  // Store lookups are held off by tag_busy, so it must cover every write
  a_tag_write_busy :
  assert property (tag_wr_valid |-> tag_busy)
  else $error("grf_dpipe_mp: tag write without tag_busy");

  // The m2 bank use is registered from m1 and must equal what m2 needs
  wire       line_use_m2 = (mp_is_snoop_m2 && mp_snp_dirty_m2) || (mp_is_fill_m2 && mp_victim_m2);
  wire [7:0] banks_use_m2 = line_use_m2 ? 8'hFF : mp_is_amo_m2 ? 8'd1 << mp_amo_bank_m2 : 8'd0;

  a_banks_registered :
  assert property (mp_banks_m2 == banks_use_m2)
  else $error("grf_dpipe_mp: registered m2 bank use differs from the m2 operation");

  // The load pipes' form of the lost broadcast covers the same events
  a_snoop_lost_form :
  assert property (snoop_lost_valid == (dp_lost_valid && dp_lost_kind == 2'd1))
  else $error("grf_dpipe_mp: unique snoop loss and its broadcast differ");

  a_evict_form :
  assert property (evict_valid == (dp_lost_valid && dp_lost_kind == 2'd0) &&
                   (!evict_valid || dp_lost_line[5:0] == evict_set))
  else $error("grf_dpipe_mp: eviction and its broadcast differ");

  c_retry :
  cover property (mp_retry_m1);

endmodule

bind grf_dpipe_mp grf_dpipe_mp_sva u_grf_dpipe_mp_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .tag_wr_valid      (tag_wr_valid),
    .tag_busy          (tag_busy),
    .tag_rd_ce         (tag_rd_ce),
    .mp_is_snoop_m2    (mp_is_snoop_m2),
    .mp_hit_m2         (u_m2.mp_hit_m2),
    .mp_state_m2       (u_m2.mp_state_m2),
    .mp_cur_state_m2   (u_m2.mp_cur_state_m2),
    .mp_data_use_m2    (mp_banks_m2 != 8'd0),
    .mp_banks_m2       (mp_banks_m2),
    .mp_snp_dirty_m2   (mp_snp_dirty_m2),
    .mp_is_fill_m2     (mp_is_fill_m2),
    .mp_victim_m2      (mp_victim_m2),
    .mp_is_amo_m2      (u_m2.mp_is_amo_m2),
    .mp_amo_bank_m2    (mp_off_m2[5:3]),
    .dp_lost_valid     (dp_lost_valid),
    .dp_lost_kind      (dp_lost_kind),
    .dp_lost_line      (dp_lost_line),
    .snoop_lost_valid  (snoop_lost_valid),
    .evict_valid       (evict_valid),
    .evict_set         (evict_set),
    .out_data_use      (out_bank != 8'd0),
    .mp_retry_m1       (mp_retry_m1),
    .mp_op_m1          (mp_op_m1),
    .hold_valid_q      (hold_valid_q),
    .gnt_retry         (gnt_retry),
    .resp_count        (resp_count),
    .snoops_in_flight  (snoops_in_flight),
    .mp_write_m4       (mp_wr_valid_m4),
    .atom_amo_new_valid(atom_amo_new_valid),
    .mp_fill_m3        (u_out.mp_is_fill_m3),
    .mp_valid_m4       (u_out.mp_valid_m4)
);

// ----------------------------------------------------------------------------
// Snoop answer queue
// ----------------------------------------------------------------------------

module grf_dpipe_snprsp_sva #(
    parameter int DEPTH = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       pop,
    input logic [2:0] count,
    input logic       empty,
    input logic [3:0] head_pick,
    input logic [1:0] head
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (push && !pop |-> count < 3'(DEPTH))
  else $error("grf_dpipe_snprsp: push into a full queue");

  a_no_underflow :
  assert property (pop |-> count != 3'd0)
  else $error("grf_dpipe_snprsp: pop from an empty queue");

  a_count_range :
  assert property (count <= 3'(DEPTH))
  else $error("grf_dpipe_snprsp: count out of range");

  // The flags that select the output follow the count and the head pointer
  a_select_flops :
  assert property (empty == (count == 3'd0) && head_pick == (empty ? 4'd0 : 4'd1 << head))
  else $error("grf_dpipe_snprsp: output select flops disagree with the count or head");

endmodule

bind grf_dpipe_snprsp grf_dpipe_snprsp_sva #(
    .DEPTH(DEPTH)
) u_grf_dpipe_snprsp_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop      (pop),
    .count    (count),
    .empty    (empty),
    .head_pick(head_pick),
    .head     (head)
);

// ----------------------------------------------------------------------------
// Fill progress table
// ----------------------------------------------------------------------------

module grf_dpipe_fill_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       cm_valid,
    input logic       cm_first,
    input logic [1:0] cm_phase,
    input logic       of_ok,
    input logic       of_valid
);

  localparam logic [1:0] PHASE_FILLING = 2'd1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_first_pass_new :
  assert property (cm_valid && cm_first |-> cm_phase != PHASE_FILLING)
  else $error("grf_dpipe_fill: first pass for a fill already in progress");

  a_next_pass_known :
  assert property (cm_valid && !cm_first |-> cm_phase == PHASE_FILLING)
  else $error("grf_dpipe_fill: later pass for a fill not in progress");

  a_offer_valid :
  assert property (of_ok |-> of_valid)
  else $error("grf_dpipe_fill: fill accepted without an offer");

endmodule

bind grf_dpipe_fill grf_dpipe_fill_sva u_grf_dpipe_fill_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .cm_valid(cm_valid),
    .cm_first(cm_first),
    .cm_phase(phase[cm_idx]),
    .of_ok   (of_ok),
    .of_valid(of_valid)
);

// ----------------------------------------------------------------------------
// Data bank clock gate
// ----------------------------------------------------------------------------

module grf_dpipe_bank_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] ce,
    input logic       gate_enable
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_clock_open_for_access :
  assert property (ce != 8'd0 |-> gate_enable)
  else $error("grf_dpipe_bank: bank accessed while its clock is gated");

  c_gated :
  cover property (!gate_enable);

endmodule

bind grf_dpipe_bank grf_dpipe_bank_sva u_grf_dpipe_bank_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .ce         (ce),
    .gate_enable(gate_enable)
);

// ----------------------------------------------------------------------------
// State flops
// ----------------------------------------------------------------------------

module grf_dpipe_state_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       mp_wr_valid_m2,
    input logic [8:0] mp_entry_m2,
    input logic       mp_wr_valid_m3,
    input logic [8:0] mp_entry_m3,
    input logic       mp_wr_valid_m4,
    input logic [8:0] mp_entry_m4,
    input logic       drn_wr_valid_d1,
    input logic [8:0] drn_entry_d1
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_one_writer :
  assert property (!(mp_wr_valid_m2 && mp_wr_valid_m3 && mp_entry_m2 == mp_entry_m3) &&
                   !(mp_wr_valid_m2 && drn_wr_valid_d1 && mp_entry_m2 == drn_entry_d1) &&
                   !(mp_wr_valid_m3 && drn_wr_valid_d1 && mp_entry_m3 == drn_entry_d1) &&
                   !(mp_wr_valid_m4 && (mp_wr_valid_m2 || mp_wr_valid_m3)))
  else $error("grf_dpipe_state: two writers of one way in a cycle");

endmodule

bind grf_dpipe_state grf_dpipe_state_sva u_grf_dpipe_state_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .mp_wr_valid_m2 (mp_wr_valid_m2),
    .mp_entry_m2    ({mp_wr_set_m2, mp_wr_way_m2}),
    .mp_wr_valid_m3 (mp_wr_valid_m3),
    .mp_entry_m3    ({mp_wr_set_m3, mp_wr_way_m3}),
    .mp_wr_valid_m4 (mp_wr_valid_m4),
    .mp_entry_m4    ({mp_wr_set_m4, mp_wr_way_m4}),
    .drn_wr_valid_d1(drn_wr_valid_d1),
    .drn_entry_d1   ({drn_wr_set_d1, drn_wr_way_d1})
);

// ----------------------------------------------------------------------------
// Prefetched-line marker use
// ----------------------------------------------------------------------------

module grf_dpipe_pfm_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       clr_valid,
    input logic [8:0] clr_entry
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // An entry waiting for its clear is not reported a second time
  a_one_report :
  assert property (clr_valid && $past(clr_valid) |-> clr_entry != $past(clr_entry))
  else $error("grf_dpipe_pfm: prefetched line reported twice");

  c_clear :
  cover property (clr_valid);

endmodule

bind grf_dpipe_pfm grf_dpipe_pfm_sva u_grf_dpipe_pfm_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clr_valid(clr_valid),
    .clr_entry({clr_set, clr_way})
);
