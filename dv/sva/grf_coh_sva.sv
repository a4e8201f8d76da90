// ============================================================================
// grf_coh_sva.sv : bound checker for grf_coh
// ============================================================================

module grf_coh_sva #(
    parameter int REQ_CREDITS   = 4,
    parameter int RSP_CREDITS   = 4,
    parameter int DAT_CREDITS   = 4,
    parameter int SNP_CREDITS   = 8,
    parameter int RSPIN_CREDITS = 4,
    parameter int DATIN_CREDITS = 4,
    parameter int WAYS          = 8,
    parameter int WAY_W         = 3,
    parameter int SNPQ_ENTRIES  = 8,
    parameter int SNOOP_HOLD    = 64,
    parameter int COMPACK_BOUND = 128,
    parameter int READ_TXNS     = 8,
    parameter int REL_GROUP     = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             lsu_req_valid,
    input logic             home_req_credit,
    input logic             lsu_rsp_valid,
    input logic             lsu_rsp_opcode,
    input logic             home_rsp_credit,
    input logic             lsu_dat_valid,
    input logic             lsu_dat_kind,
    input logic [      5:0] lsu_dat_id,
    input logic             home_dat_credit,
    input logic             home_snp_valid,
    input logic             lsu_snp_credit,
    input logic             home_rspin_valid,
    input logic             lsu_rspin_credit,
    input logic             home_dat_valid,
    input logic [      3:0] home_dat_txn,
    input logic             home_dat_beat,
    input logic             lsu_datin_credit,
    input logic             mshr_req_valid,
    input logic             coh_req_ready,
    input logic             mshr_compack_valid,
    input logic [      3:0] mshr_compack_txn,
    input logic             coh_compack_ready,
    input logic             mshr_wbdat_valid,
    input logic             coh_wbdat_ready,
    input logic             coh_fill_valid,
    input logic             mshr_fill_ready,
    input logic             coh_snp_valid,
    input logic             dp_snp_ready,
    input logic             dp_snp_res_valid_m3,
    input logic             dp_snp_res_rel_m3,
    input logic             coh_snp_res_ready,
    input logic             dp_park_valid_m1,
    input logic             dp_rel_ready,
    input logic             coh_resv_ok,
    input logic             snp_admit,
    input logic             coh_park_lat_valid,
    input logic             dp_vicq_valid_m1,
    input logic [      2:0] dp_vicq_mshr_m1,
    input logic [ WAYS-1:0] dp_vicq_reserved_m1,
    input logic [ WAYS-1:0] rrb_pin_mask,
    input logic             coh_vic_valid_m2,
    input logic [WAY_W-1:0] coh_vic_way_m2,
    input logic             coh_vic_park_m2,
    input logic             coh_vic_drop_m2,
    input logic             coh_repl_park_valid,
    input logic [      2:0] resp_count,
    input logic [      1:0] sdat_count,
    input logic [      1:0] sdat_sendable,
    input logic [      2:0] fill_count,
    input logic [      3:0] snpq_count,
    input logic [      5:0] home_snp_id,
    input logic [      5:0] coh_snp_id,
    input logic [      5:0] dp_snp_res_id_m3,
    input logic [      5:0] lsu_rsp_id,
    input logic             rsp_available,
    input logic             dat_available,
    input logic             rsp_free,
    input logic             rel_waiting,
    input logic             plain_sent
);

  // --------------------------------------------------------------------------
  // Credit shadows: credits the unit holds, and flits the unit holds
  // --------------------------------------------------------------------------

  int req_held;
  int rsp_held;
  int dat_held;
  int snp_used;
  int rspin_used;
  int datin_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held   <= REQ_CREDITS;
      rsp_held   <= RSP_CREDITS;
      dat_held   <= DAT_CREDITS;
      snp_used   <= 0;
      rspin_used <= 0;
      datin_used <= 0;
    end else begin
      req_held   <= req_held - int'(lsu_req_valid) + int'(home_req_credit);
      rsp_held   <= rsp_held - int'(lsu_rsp_valid) + int'(home_rsp_credit);
      dat_held   <= dat_held - int'(lsu_dat_valid) + int'(home_dat_credit);
      snp_used   <= snp_used + int'(home_snp_valid) - int'(lsu_snp_credit);
      rspin_used <= rspin_used + int'(home_rspin_valid) - int'(lsu_rspin_credit);
      datin_used <= datin_used + int'(home_dat_valid) - int'(lsu_datin_credit);
    end
  end

  a_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_req_valid |-> req_held > 0)
  else $error("grf_coh: REQ flit sent without a credit");

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_rsp_valid |-> rsp_held > 0)
  else $error("grf_coh: RSP flit sent without a credit");

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_dat_valid |-> dat_held > 0)
  else $error("grf_coh: DAT beat sent without a credit");

  a_credit_returns_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_held <= REQ_CREDITS && rsp_held <= RSP_CREDITS && dat_held <= DAT_CREDITS)
  else $error("grf_coh: home returned more credits than it was given");

  a_home_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_snp_valid |-> snp_used < SNP_CREDITS)
  else $error("grf_coh: home sent a snoop without a credit");

  a_home_rspin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_rspin_valid |-> rspin_used < RSPIN_CREDITS)
  else $error("grf_coh: home sent an RSP-in flit without a credit");

  a_home_datin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_dat_valid |-> datin_used < DATIN_CREDITS)
  else $error("grf_coh: home sent a DAT-in beat without a credit");

  a_no_extra_return :
  assert property (@(posedge clk) disable iff (!rst_n) snp_used >= 0 && rspin_used >= 0 && datin_used >= 0)
  else $error("grf_coh: unit returned a credit for no flit");

  // --------------------------------------------------------------------------
  // Credit returns follow the freed slot
  // --------------------------------------------------------------------------

  a_snp_credit_on_take :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 lsu_snp_credit == $past(
      coh_snp_valid && dp_snp_ready
  ))
  else $error("grf_coh: snoop credit not returned with its queue slot");

  a_rspin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 lsu_rspin_credit == $past(
      home_rspin_valid
  ))
  else $error("grf_coh: RSP-in credit not returned");

  a_datin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 lsu_datin_credit == $past(
      coh_fill_valid && mshr_fill_ready
  ))
  else $error("grf_coh: DAT-in credit not returned with its beat");

  // --------------------------------------------------------------------------
  // Reset and handshakes
  // --------------------------------------------------------------------------

  // Checked from one cycle after the first fall of rst_n, because a random
  // start state can hold the synchronized reset low from time 0 with no
  // falling edge, and the flops are then cleared by the first clock edge
  logic reset_applied = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !lsu_req_valid && !lsu_rsp_valid && !lsu_dat_valid && !lsu_snp_credit &&
                 !lsu_rspin_credit && !lsu_datin_credit)
  else $error("grf_coh: valid or credit output during reset");

  a_req_ready_credit :
  assert property (@(posedge clk) disable iff (!rst_n) coh_req_ready |-> req_held > 0)
  else $error("grf_coh: REQ ready without a credit");

  a_compack_one_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_compack_valid && coh_compack_ready |=> lsu_rsp_valid && lsu_rsp_opcode)
  else $error("grf_coh: CompAck taken but not sent");

  a_wbdat_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_wbdat_valid && coh_wbdat_ready |=> lsu_dat_valid && !lsu_dat_kind)
  else $error("grf_coh: write-back beat taken but not sent");

  a_wb_beat_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_dat_valid && !lsu_dat_kind |-> lsu_dat_id[5:3] == 3'b001)
  else $error("grf_coh: write-back beat id %0h is not a WriteBack txn", lsu_dat_id);

  a_park_lat_with_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_park_lat_valid |-> lsu_rsp_valid && !lsu_rsp_opcode)
  else
    $error(
        "grf_coh: parked latency without a snoop response"
    );  // --------------------------------------------------------------------------
  // Internal queues
  // --------------------------------------------------------------------------

  a_resp_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) resp_count <= 3'd4)
  else $error("grf_coh: snoop response queue overflow");

  a_sdat_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) sdat_count <= 2'd2 && sdat_sendable <= sdat_count)
  else $error("grf_coh: snoop data queue overflow");

  a_fill_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count <= DATIN_CREDITS)
  else $error("grf_coh: DAT-in queue overflow");

  a_snpq_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) snpq_count <= SNP_CREDITS)
  else $error("grf_coh: snoop queue overflow");

  a_snpq_matches_credits :
  assert property (@(posedge clk) disable iff (!rst_n) int'(snpq_count) == snp_used - int'(lsu_snp_credit))
  else
    $error(
        "grf_coh: snoop queue holds %0d entries, home has used %0d credits", snpq_count, snp_used
    );

  // --------------------------------------------------------------------------
  // Snoop ids, each handed out once and answered once
  // --------------------------------------------------------------------------

  // An accepted snoop waits one dp_snp_ready cycle with room for its answer
  // for each snoop ahead of it and for each cycle it is held. A plain answer counts the cycles with
  // an RSP credit above the reservation and no released answer to send. It
  // waits one such cycle for each of three answers ahead and itself, a
  // CompAck before each of them, and the flit.
  localparam int HAND_BOUND = SNPQ_ENTRIES + SNOOP_HOLD;
  localparam int RSP_BOUND = 9;

  logic [63:0] snp_queued;
  logic [63:0] snp_in_pipe;
  logic [63:0] snp_answered;
  int          hand_wait                                             [64];
  int          rsp_wait                                              [64];
  logic        hand_late;
  logic        rsp_late;

  wire         snp_handed = coh_snp_valid && dp_snp_ready;
  wire         snp_answer = dp_snp_res_valid_m3 && coh_snp_res_ready;
  wire         snp_rsp_flit = lsu_rsp_valid && !lsu_rsp_opcode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_queued   <= '0;
      snp_in_pipe  <= '0;
      snp_answered <= '0;
      for (int id = 0; id < 64; id++) begin
        hand_wait[id] <= 0;
        rsp_wait[id]  <= 0;
      end
    end else begin
      for (int id = 0; id < 64; id++) begin
        if (home_snp_valid && home_snp_id == id) begin
          snp_queued[id] <= 1'b1;
          hand_wait[id]  <= 0;
        end else if (snp_handed && coh_snp_id == id) begin
          snp_queued[id] <= 1'b0;
        end else if (snp_queued[id] && dp_snp_ready && snp_admit) begin
          hand_wait[id] <= hand_wait[id] + 1;
        end
        if (snp_handed && coh_snp_id == id) snp_in_pipe[id] <= 1'b1;
        else if (snp_answer && dp_snp_res_id_m3 == id) snp_in_pipe[id] <= 1'b0;
        if (snp_answer && dp_snp_res_id_m3 == id) begin
          snp_answered[id] <= 1'b1;
          rsp_wait[id]     <= 0;
        end else if (snp_rsp_flit && lsu_rsp_id == id) begin
          snp_answered[id] <= 1'b0;
        end else if (snp_answered[id] && rsp_free && !rel_waiting) begin
          rsp_wait[id] <= rsp_wait[id] + 1;
        end
      end
    end
  end

  always_comb begin
    hand_late = 1'b0;
    rsp_late  = 1'b0;
    for (int id = 0; id < 64; id++) begin
      if (snp_queued[id] && hand_wait[id] >= HAND_BOUND) hand_late = 1'b1;
      if (snp_answered[id] && rsp_wait[id] >= RSP_BOUND) rsp_late = 1'b1;
    end
  end

  a_home_snp_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_snp_valid |-> !snp_queued[home_snp_id] && !snp_in_pipe[home_snp_id] &&
                         (!snp_answered[home_snp_id] || snp_rsp_flit && lsu_rsp_id == home_snp_id))
  else
    $error(
        "grf_coh: home reused snoop id %0d before its answer (queued %0d, in pipe %0d, answered %0d)",
        home_snp_id,
        snp_queued[home_snp_id],
        snp_in_pipe[home_snp_id],
        snp_answered[home_snp_id]
    );

  a_snp_handed_once :
  assert property (@(posedge clk) disable iff (!rst_n) snp_handed |-> snp_queued[coh_snp_id])
  else $error("grf_coh: snoop id %0d handed out twice or never received", coh_snp_id);

  a_snp_answer_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_snp_res_valid_m3 |-> snp_in_pipe[dp_snp_res_id_m3])
  else $error("grf_coh: answer for snoop id %0d, which the pipe does not hold", dp_snp_res_id_m3);

  a_snp_rsp_once :
  assert property (@(posedge clk) disable iff (!rst_n) snp_rsp_flit |-> snp_answered[lsu_rsp_id])
  else $error("grf_coh: response flit for snoop id %0d without one answer", lsu_rsp_id);

  // --------------------------------------------------------------------------
  // Reservation for released answers
  // --------------------------------------------------------------------------

  // Released snoops from the pipe's grant to their flit on RSP out. The unit
  // must hold a credit for each of them at all times, so none waits.
  int rel_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_owed <= 0;
    end else begin
      rel_owed <= rel_owed + int'(dp_rel_ready) - int'(coh_park_lat_valid);
    end
  end

  initial begin
    a_group_fits :
    assert (REL_GROUP <= RSP_CREDITS)
    else $error("grf_coh: a release group of %0d needs more RSP credits than %0d", REL_GROUP, RSP_CREDITS);
  end

  a_rel_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_held >= rel_owed)
  else $error("grf_coh: %0d released answers owed with %0d RSP credits held", rel_owed, rsp_held);

  a_rel_no_credit_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rel_waiting |-> rsp_available)
  else $error("grf_coh: released answer waits for an RSP credit");

  a_rel_no_room_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_snp_res_valid_m3 && dp_snp_res_rel_m3 |-> coh_snp_res_ready)
  else $error("grf_coh: released answer for snoop %0d waits for buffer room", dp_snp_res_id_m3);

  // Every answer has room from its admission, so no released answer waits
  // behind a plain one in the pipe's answer queue
  a_answer_no_room_wait :
  assert property (@(posedge clk) disable iff (!rst_n) dp_snp_res_valid_m3 |-> coh_snp_res_ready)
  else $error("grf_coh: answer for snoop %0d waits for buffer room", dp_snp_res_id_m3);

  a_keep_not_spent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mshr_compack_valid && coh_compack_ready || plain_sent) |-> rsp_free && rsp_held > rel_owed)
  else $error("grf_coh: reserved RSP credit spent on a CompAck or plain answer");

  a_plain_after_rel :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mshr_compack_valid && coh_compack_ready || plain_sent) |-> !rel_waiting)
  else $error("grf_coh: CompAck or plain answer sent ahead of a released answer");

  // Released snoops between the pipe's grant and their answer
  int rel_in_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_in_pipe <= 0;
    end else begin
      rel_in_pipe <= rel_in_pipe + int'(dp_rel_ready) - int'(snp_answer && dp_snp_res_rel_m3);
    end
  end

  a_rel_answer_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_answer && dp_snp_res_rel_m3 |-> rel_in_pipe > 0 || dp_rel_ready)
  else $error("grf_coh: released answer for snoop %0d without a release grant", dp_snp_res_id_m3);

  a_rel_in_pipe_max :
  assert property (@(posedge clk) disable iff (!rst_n) rel_in_pipe <= 4)
  else $error("grf_coh: %0d released snoops in the pipe", rel_in_pipe);

  a_snp_hand_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !hand_late)
  else $error("grf_coh: snoop not handed out within %0d ready cycles", HAND_BOUND);

  a_snp_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_late)
  else $error("grf_coh: snoop answer not sent within %0d credit cycles", RSP_BOUND);

  // --------------------------------------------------------------------------
  // Victim choice
  // --------------------------------------------------------------------------

  a_vic_follows_query :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 coh_vic_valid_m2 |-> $past(
      dp_vicq_valid_m1
  ))
  else $error("grf_coh: victim answer without a query");

  logic [WAYS-1:0] reserved_m2;

  always_ff @(posedge clk) reserved_m2 <= dp_vicq_reserved_m1;

  a_vic_not_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_vic_valid_m2 |-> !reserved_m2[coh_vic_way_m2])
  else $error("grf_coh: way %0d reserved by another fill chosen as victim", coh_vic_way_m2);

  a_vic_answer_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 $past(dp_vicq_valid_m1 && dp_vicq_reserved_m1 == '0) |-> coh_vic_valid_m2)
  else $error("grf_coh: no victim answer with no way reserved");

  a_vic_park_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_vic_valid_m2 |-> !(coh_vic_park_m2 && coh_vic_drop_m2))
  else $error("grf_coh: victim both parked and dropped");

  logic [WAYS-1:0] pin_mask_m2;

  always_ff @(posedge clk) pin_mask_m2 <= rrb_pin_mask;

  a_vic_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_vic_valid_m2 && !coh_vic_park_m2 && !coh_vic_drop_m2 |-> !pin_mask_m2[coh_vic_way_m2])
  else $error("grf_coh: pinned way %0d chosen as victim", coh_vic_way_m2);

  a_vic_pin_limit :
  assert property (@(posedge clk) disable iff (!rst_n) dp_vicq_valid_m1 |-> rrb_pin_mask != '1)
  else $error("grf_coh: every way of the set pinned");

  // A fill parks only while no other read holds fill data, counted from its
  // first beat on DAT in to its CompAck taken
  logic [READ_TXNS-1:0] data_held;
  logic [READ_TXNS-1:0] others_held_m2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_held      <= '0;
      others_held_m2 <= '0;
    end else begin
      for (int t = 0; t < READ_TXNS; t++) begin
        if (home_dat_valid && home_dat_txn == t) begin
          data_held[t] <= 1'b1;
        end else if (mshr_compack_valid && coh_compack_ready && mshr_compack_txn == t) begin
          data_held[t] <= 1'b0;
        end
      end
      others_held_m2 <= data_held & ~(READ_TXNS'(1) << dp_vicq_mshr_m1);
    end
  end

  a_park_alone :
  assert property (@(posedge clk) disable iff (!rst_n) coh_repl_park_valid |-> others_held_m2 == '0)
  else $error("grf_coh: fill parked while another read held fill data");

  a_park_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_repl_park_valid == (coh_vic_valid_m2 && coh_vic_park_m2))
  else $error("grf_coh: replacement park without its victim answer");

  // --------------------------------------------------------------------------
  // CompAck bound
  // --------------------------------------------------------------------------

  // Counted from the second fill beat on DAT in, over the cycles in which the
  // unit holds a DAT-out credit and an RSP-out credit above the reservation.
  logic [1:0] fill_beats[READ_TXNS];
  int         ck_wait   [READ_TXNS];
  logic       ck_late;

  wire        ck_flit = lsu_rsp_valid && lsu_rsp_opcode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < READ_TXNS; t++) begin
        fill_beats[t] <= 2'd0;
        ck_wait[t]    <= 0;
      end
    end else begin
      for (int t = 0; t < READ_TXNS; t++) begin
        if (ck_flit && lsu_rsp_id == t) begin
          fill_beats[t] <= 2'd0;
          ck_wait[t]    <= 0;
        end else if (home_dat_valid && home_dat_txn == t) begin
          fill_beats[t] <= fill_beats[t] + 2'd1;
          ck_wait[t]    <= 0;
        end else if (fill_beats[t] == 2'd2 && rsp_free && dat_available) begin
          ck_wait[t] <= ck_wait[t] + 1;
        end
      end
    end
  end

  always_comb begin
    ck_late = 1'b0;
    for (int t = 0; t < READ_TXNS; t++) begin
      if (fill_beats[t] == 2'd2 && ck_wait[t] > COMPACK_BOUND) ck_late = 1'b1;
    end
  end

  a_compack_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      ck_flit |-> lsu_rsp_id < READ_TXNS && fill_beats[lsu_rsp_id[2:0]] == 2'd2)
  else $error("grf_coh: CompAck for txn %0d before both fill beats", lsu_rsp_id);

  a_compack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !ck_late)
  else $error("grf_coh: CompAck not sent within %0d credit cycles of its fill", COMPACK_BOUND);

endmodule

bind grf_coh grf_coh_sva #(
    .REQ_CREDITS  (GRF_REQ_CREDITS),
    .RSP_CREDITS  (GRF_RSP_CREDITS),
    .DAT_CREDITS  (GRF_DAT_CREDITS),
    .SNP_CREDITS  (GRF_SNP_CREDITS),
    .RSPIN_CREDITS(GRF_RSPIN_CREDITS),
    .DATIN_CREDITS(GRF_DATIN_CREDITS),
    .WAYS         (GRF_WAYS),
    .WAY_W        (GRF_WAY_W),
    .SNPQ_ENTRIES (GRF_SNPQ_ENTRIES),
    .SNOOP_HOLD   (GRF_LR_SNOOP_HOLD),
    .COMPACK_BOUND(GRF_COMPACK_BOUND),
    .READ_TXNS    (GRF_MSHR_ENTRIES),
    .REL_GROUP    (GRF_RRB_GROUP)
) u_grf_coh_sva (
    .resp_count   (u_rsp.resp_count),
    .sdat_count   (u_rsp.sdat_count),
    .sdat_sendable(u_rsp.sdat_sendable_q),
    .fill_count   (fill_count_q),
    .snpq_count   (u_snpq.count_q),
    .rsp_available(u_rsp.rsp_available),
    .dat_available(u_rsp.dat_available),
    .rsp_free     (u_rsp.rsp_free),
    .rel_waiting  (u_rsp.rel_waiting),
    .plain_sent   (u_rsp.send_plain),
    .*
);
