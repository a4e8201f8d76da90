// ============================================================================
// grf_l2_coh_sva.sv : bound checker for grf_l2_coh
// ============================================================================

module grf_l2_coh_sva #(
    parameter int REQ_CREDITS   = 4,
    parameter int RSP_CREDITS   = 4,
    parameter int DAT_CREDITS   = 4,
    parameter int SNP_CREDITS   = 8,
    parameter int RSPIN_CREDITS = 4,
    parameter int DATIN_CREDITS = 4,
    parameter int ENTRIES       = 16,
    parameter int GROUP         = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               l2_req_valid,
    input logic               home_req_credit,
    input logic               l2_rsp_valid,
    input logic               l2_rsp_opcode,
    input logic [        5:0] l2_rsp_id,
    input logic [        2:0] l2_rsp_resp,
    input logic               home_rsp_credit,
    input logic               l2_dat_valid,
    input logic               l2_dat_kind,
    input logic [        5:0] l2_dat_id,
    input logic               l2_dat_beat,
    input logic               home_dat_credit,
    input logic               home_snp_valid,
    input logic [        5:0] home_snp_id,
    input logic               l2_snp_credit,
    input logic               home_rspin_valid,
    input logic               l2_rspin_credit,
    input logic               home_dat_valid,
    input logic               l2_datin_credit,
    input logic               l2_resv_ok,
    input logic               lsu_ent_free_valid,
    input logic [        3:0] lsu_ent_free_idx,
    input logic               l2c_snp_valid,
    input logic [        2:0] l2c_snp_slot,
    input logic [        3:0] l2c_snp_entry,
    input logic [       37:0] l2c_snp_line,
    input logic               l2c_snp_done,
    input logic               l2c_snp_marked,
    input logic               l2c_snp_released,
    input logic               l2p_snp_ready,
    input logic [ENTRIES-1:0] l2c_park_used,
    input logic               l2c_ans_room,
    input logic               l2c_req_ready,
    input logic               l2m_req_valid,
    input logic               l2c_wbdat_ready,
    input logic               l2m_wbdat_valid,
    input logic               l2c_compack_ready,
    input logic               l2m_compack_valid,
    input logic               l2c_fill_valid,
    input logic               l2m_fill_beat_ready,
    input logic               l2p_t2_snp_valid,
    input logic               l2p_t2_snp_done,
    input logic               l2p_t2_snp_marked,
    input logic [        1:0] l2p_t2_snp_out,
    input logic [        3:0] l2p_t2_snp_entry,
    input logic               l2p_t2_snp_dirty,
    input logic [        1:0] l2p_t2_snp_adsrc,
    input logic [        2:0] l2p_t2_snp_resp,
    input logic               l2p_t2_ans_claim,
    input logic               l2d_d2_valid,
    input logic [        1:0] l2d_d2_dest,
    input logic               l2u_fwd_valid,
    input logic [        3:0] l2u_fwd_entry,
    input logic [        2:0] l2u_fwd_resp,
    input logic               fwd_go,
    input logic               fwd_sent,
    input logic [        5:0] fwd_id,
    input logic [        2:0] fwd_resp,
    input logic [        3:0] rsp_credits,
    input logic [        4:0] parked,
    input logic [        3:0] first_count,
    input logic               ck_sent,
    input logic               slot_sent,
    input logic               park_sent,
    input logic               park_released,
    input logic [        5:0] park_id,
    input logic               park_unique,
    input logic               slot_free_found,
    input logic               first_offer,
    input logic               first_admit,
    input logic               slot_lsu_data
);

  localparam logic RSP_COMPACK = 1'b1;
  localparam logic DAT_SNP = 1'b1;
  localparam logic [1:0] OUT_ANSWER = 2'd0;
  localparam logic [1:0] OUT_PARK = 2'd2;
  localparam logic [1:0] OUT_HELD = 2'd3;
  localparam logic [1:0] SRC_NONE = 2'd0;
  localparam logic [1:0] SRC_UPANS = 2'd2;
  localparam logic [1:0] DEST_ANS = 2'd2;
  localparam logic [2:0] R_I = 3'd0;
  localparam logic [2:0] R_S = 3'd1;
  localparam logic [2:0] R_I_D = 3'd2;
  localparam logic [2:0] R_S_D = 3'd3;
  localparam logic [2:0] R_I_WB = 3'd4;

  logic reset_applied = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Credits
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
      req_held   <= req_held - int'(l2_req_valid) + int'(home_req_credit);
      rsp_held   <= rsp_held - int'(l2_rsp_valid) + int'(home_rsp_credit);
      dat_held   <= dat_held - int'(l2_dat_valid) + int'(home_dat_credit);
      snp_used   <= snp_used + int'(home_snp_valid) - int'(l2_snp_credit);
      rspin_used <= rspin_used + int'(home_rspin_valid) - int'(l2_rspin_credit);
      datin_used <= datin_used + int'(home_dat_valid) - int'(l2_datin_credit);
    end
  end

  a_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) l2_req_valid |-> req_held > 0)
  else $error("grf_l2_coh: REQ flit sent without a credit");

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) l2_rsp_valid |-> rsp_held > 0)
  else $error("grf_l2_coh: RSP flit sent without a credit");

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) l2_dat_valid |-> dat_held > 0)
  else $error("grf_l2_coh: DAT beat sent without a credit");

  a_home_credit_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_held <= REQ_CREDITS && rsp_held <= RSP_CREDITS && dat_held <= DAT_CREDITS)
  else $error("grf_l2_coh: home returned more credits than it was given");

  a_home_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_snp_valid |-> snp_used < SNP_CREDITS)
  else $error("grf_l2_coh: home sent a snoop without a credit");

  a_home_rspin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_rspin_valid |-> rspin_used < RSPIN_CREDITS)
  else $error("grf_l2_coh: home sent an RSP-in flit without a credit");

  a_home_datin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_dat_valid |-> datin_used < DATIN_CREDITS)
  else $error("grf_l2_coh: home sent a DAT-in beat without a credit");

  a_no_extra_return :
  assert property (@(posedge clk) disable iff (!rst_n) snp_used >= 0 && rspin_used >= 0 && datin_used >= 0)
  else $error("grf_l2_coh: credit returned to the home for no flit");

  a_slot_for_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) home_snp_valid |-> slot_free_found)
  else $error("grf_l2_coh: snoop arrived with no free slot");

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !l2_req_valid && !l2_rsp_valid && !l2_dat_valid && !l2_snp_credit &&
                 !l2_rspin_credit && !l2_datin_credit && !l2c_snp_valid)
  else $error("grf_l2_coh: valid or credit output during reset");

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------

  a_offer_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2c_snp_valid && !l2p_snp_ready |=> l2c_snp_valid && $stable(l2c_snp_slot) &&
                                          $stable(l2c_snp_entry) && $stable(l2c_snp_line) &&
                                          $stable(l2c_snp_done) && $stable(l2c_snp_marked) &&
                                          $stable(l2c_snp_released))
  else $error("grf_l2_coh: snoop pass offer changed before it was taken");

  a_req_taken_sent :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_req_valid && l2c_req_ready |=> l2_req_valid)
  else $error("grf_l2_coh: REQ taken but not sent");

  a_wbdat_taken_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2m_wbdat_valid && l2c_wbdat_ready |=> l2_dat_valid && !l2_dat_kind)
  else $error("grf_l2_coh: write-back beat taken but not sent");

  a_datin_credit_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 l2_datin_credit == $past(l2c_fill_valid && l2m_fill_beat_ready))
  else $error("grf_l2_coh: DAT-in credit not returned with its beat");

  a_rspin_credit_next :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 l2_rspin_credit == $past(home_rspin_valid))
  else $error("grf_l2_coh: RSP-in credit not returned");

  // The reset may rise at a clock edge, as the synchronized reset does, so
  // the flag is checked from the second edge with the reset high
  a_compack_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> l2c_compack_ready)
  else $error("grf_l2_coh: CompAck not taken");

  // --------------------------------------------------------------------------
  // Parked snoops and their answers
  // --------------------------------------------------------------------------

  // An answer is released when no free of its entry arrived from the t1
  // cycle of the snoop's first pass, the cycle before the park, up to the
  // cycle before the answer. Any other answer, and every GRF_SNPRESP_I_WB,
  // was served at once and is answered to the home by the completion pass.
  logic [ENTRIES-1:0] ent_out;
  logic [ENTRIES-1:0] ent_freed;
  logic [ENTRIES-1:0] ent_shared;
  logic [ENTRIES-1:0] ent_dirty;
  logic [ENTRIES-1:0] ent_home_due;
  logic [ENTRIES-1:0] ent_released;
  logic [ENTRIES-1:0] ent_lsu_data;
  logic [5:0] ent_home_id[ENTRIES];
  logic free_last_valid;
  logic [3:0] free_last_idx;

  wire t2_parks = l2p_t2_snp_valid && !l2p_t2_snp_done && l2p_t2_snp_out == OUT_PARK;
  wire t2_park_done = l2p_t2_snp_valid && l2p_t2_snp_done && l2p_t2_snp_marked && l2p_t2_snp_out != OUT_HELD;
  wire answer_in = l2u_fwd_valid && ent_out[l2u_fwd_entry];
  wire answer_released = answer_in && !ent_freed[l2u_fwd_entry] && l2u_fwd_resp != R_I_WB;
  wire answer_at_once = answer_in && !answer_released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_out         <= '0;
      ent_freed       <= '0;
      ent_home_due    <= '0;
      ent_released    <= '0;
      free_last_valid <= 1'b0;
      free_last_idx   <= '0;
    end else begin
      free_last_valid <= lsu_ent_free_valid;
      free_last_idx   <= lsu_ent_free_idx;
      for (int e = 0; e < ENTRIES; e++) begin
        if (t2_parks && l2p_t2_snp_entry == 4'(e)) begin
          ent_out[e]      <= 1'b1;
          ent_freed[e]    <= (lsu_ent_free_valid && lsu_ent_free_idx == 4'(e)) ||
                             (free_last_valid && free_last_idx == 4'(e));
          ent_shared[e]   <= !park_unique;
          ent_dirty[e]    <= l2p_t2_snp_dirty;
          ent_home_id[e]  <= park_id;
          ent_home_due[e] <= 1'b0;
          ent_released[e] <= 1'b0;
        end else if (l2u_fwd_valid && l2u_fwd_entry == 4'(e) && ent_out[e]) begin
          ent_out[e]      <= 1'b0;
          ent_home_due[e] <= !answer_released;
          ent_released[e] <= answer_released;
          ent_lsu_data[e] <= l2u_fwd_resp == R_I_D || l2u_fwd_resp == R_S_D;
        end else if (lsu_ent_free_valid && lsu_ent_free_idx == 4'(e)) begin
          ent_freed[e] <= 1'b1;
        end
        if (t2_park_done && l2p_t2_snp_entry == 4'(e)) ent_home_due[e] <= 1'b0;
      end
    end
  end

  logic [2:0] released_resp;

  always_comb begin
    if (l2u_fwd_resp == R_I_D || l2u_fwd_resp == R_S_D) released_resp = l2u_fwd_resp;
    else if (ent_shared[l2u_fwd_entry]) released_resp = ent_dirty[l2u_fwd_entry] ? R_S_D : R_S;
    else released_resp = ent_dirty[l2u_fwd_entry] ? R_I_D : R_I;
  end

  a_park_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) t2_parks |-> !l2c_park_used[l2p_t2_snp_entry])
  else $error("grf_l2_coh: snoop parked on entry %0d in use", l2p_t2_snp_entry);

  a_at_once_not_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) answer_at_once |-> !fwd_go)
  else $error("grf_l2_coh: answer of entry %0d served at once was forwarded", l2u_fwd_entry);

  a_forward_released_only :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_go |-> answer_released)
  else $error("grf_l2_coh: forward of entry %0d, which has no released answer", l2u_fwd_entry);

  a_released_response :
  assert property (@(posedge clk) disable iff (!rst_n) answer_released |-> fwd_resp == released_resp)
  else $error("grf_l2_coh: released answer %0d of entry %0d forwarded as %0d, expected %0d", l2u_fwd_resp,
              l2u_fwd_entry, fwd_resp, released_resp);

  // Without the LSU's data a SnpShared leaves the L2 in S, whatever the L1 kept
  a_released_shared_s :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_released && ent_shared[l2u_fwd_entry] && (l2u_fwd_resp == R_I || l2u_fwd_resp == R_S) |->
      fwd_resp == R_S || fwd_resp == R_S_D)
  else $error("grf_l2_coh: released SnpShared of entry %0d answered %0d forwarded as %0d", l2u_fwd_entry,
              l2u_fwd_resp, fwd_resp);

  a_pass_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2c_snp_valid && l2c_snp_done && l2c_snp_marked |-> l2c_snp_released == ent_released[l2c_snp_entry])
  else $error("grf_l2_coh: completion pass of entry %0d offered with the wrong released flag", l2c_snp_entry);

  a_at_once_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_rsp_valid && l2_rsp_opcode != RSP_COMPACK |->
      !(|(ent_home_due & ent_ids_match(l2_rsp_id))))
  else $error("grf_l2_coh: answer for snoop %0d served at once sent before its completion pass", l2_rsp_id);

  function automatic logic [ENTRIES-1:0] ent_ids_match(logic [5:0] id);
    for (int e = 0; e < ENTRIES; e++) ent_ids_match[e] = ent_home_id[e] == id;
  endfunction

  // --------------------------------------------------------------------------
  // Pass results
  // --------------------------------------------------------------------------

  // Plain snoops and answers served at once are answered by the pass
  wire t2_answers = !l2p_t2_snp_marked || !ent_released[l2p_t2_snp_entry];

  a_claim_room :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_ans_claim |-> l2c_ans_room)
  else $error("grf_l2_coh: answer line claimed with no room");

  a_claim_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2p_t2_ans_claim |-> l2p_t2_snp_valid && l2p_t2_snp_out != OUT_HELD && l2p_t2_snp_adsrc != SRC_NONE)
  else $error("grf_l2_coh: answer line claimed by a pass that does not answer with data");

  a_answer_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2p_t2_snp_valid && l2p_t2_snp_out != OUT_HELD && t2_answers &&
      (l2p_t2_snp_done || l2p_t2_snp_out == OUT_ANSWER) |->
      ((l2p_t2_snp_resp == R_I_D || l2p_t2_snp_resp == R_S_D) == (l2p_t2_snp_adsrc != SRC_NONE)))
  else $error("grf_l2_coh: answer with data and no data source, or the reverse");

  // The LSU's line is released only by the data it sends
  a_lsu_data_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2p_t2_snp_valid && l2p_t2_snp_done && l2p_t2_snp_out != OUT_HELD && t2_answers &&
      (l2p_t2_snp_marked ? ent_lsu_data[l2p_t2_snp_entry] : slot_lsu_data) |-> l2p_t2_snp_adsrc == SRC_UPANS)
  else $error("grf_l2_coh: completion after an LSU answer with data does not send that data");

  a_line_after_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2p_t2_ans_claim |-> ##2 l2d_d2_valid && l2d_d2_dest == DEST_ANS)
  else $error("grf_l2_coh: no answer line two cycles after its claim");

  a_line_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2d_d2_valid && l2d_d2_dest == DEST_ANS |-> $past(l2p_t2_ans_claim, 2))
  else $error("grf_l2_coh: answer line with no claim");

  // --------------------------------------------------------------------------
  // Released answers and the reservation
  // --------------------------------------------------------------------------

  // The LSU drains in order only on l2_resv_ok, so a released answer always
  // finds a credit and leaves in the cycle after it arrives.
  a_released_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) answer_released |-> rsp_credits != 0)
  else $error("grf_l2_coh: released answer found no RSP-out credit");

  a_released_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_released && rsp_credits != 0 |->
      fwd_sent ##1 l2_rsp_valid && l2_rsp_id == ent_home_id[$past(l2u_fwd_entry)] &&
                   l2_rsp_resp == $past(fwd_resp))
  else $error("grf_l2_coh: released answer not at the home port in the next cycle");

  a_nothing_beside_answer :
  assert property (@(posedge clk) disable iff (!rst_n) l2u_fwd_valid |-> !ck_sent && !slot_sent && !park_sent)
  else $error("grf_l2_coh: other flit chosen in the cycle of a marked answer");

  logic [5:0] reserve;
  logic [5:0] reserve_others;

  always_comb begin
    reserve = 6'(parked) + 6'(first_count);
    reserve_others = reserve - 6'd1;
    if (reserve > 6'(GROUP)) reserve = 6'(GROUP);
    if (reserve_others > 6'(GROUP)) reserve_others = 6'(GROUP);
  end

  a_reservation_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ck_sent || slot_sent |-> 6'(rsp_credits) > reserve)
  else $error("grf_l2_coh: CompAck or plain answer took a reserved credit");

  // An answer served at once is not covered by the drain rule
  a_at_once_above_others :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_sent && !park_released |-> 6'(rsp_credits) > reserve_others)
  else $error("grf_l2_coh: answer served at once took a credit reserved for other marked snoops");

  a_first_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) first_offer |-> first_admit)
  else $error("grf_l2_coh: first pass offered without room in the reservation");

  // --------------------------------------------------------------------------
  // Answers on the home ports
  // --------------------------------------------------------------------------

  logic [63:0] rsp_sent_for;
  logic [63:0] data_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_sent_for <= '0;
      data_due     <= '0;
    end else begin
      if (home_snp_valid) begin
        rsp_sent_for[home_snp_id] <= 1'b0;
        data_due[home_snp_id]     <= 1'b0;
      end
      if (l2_rsp_valid && l2_rsp_opcode != RSP_COMPACK) begin
        rsp_sent_for[l2_rsp_id] <= 1'b1;
        data_due[l2_rsp_id]     <= 1'b1;
      end
      if (l2_dat_valid && l2_dat_kind == DAT_SNP && l2_dat_beat) data_due[l2_dat_id] <= 1'b0;
    end
  end

  a_data_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_dat_valid && l2_dat_kind == DAT_SNP |-> rsp_sent_for[l2_dat_id])
  else $error("grf_l2_coh: answer data for snoop %0d ahead of its RSP flit", l2_dat_id);

  // --------------------------------------------------------------------------
  // Cover
  // --------------------------------------------------------------------------

  c_released :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_sent);

  c_at_once :
  cover property (@(posedge clk) disable iff (!rst_n) answer_at_once && l2u_fwd_resp != R_I_WB);

  c_freed_at_park :
  cover property (@(posedge clk) disable iff (!rst_n)
      t2_parks && (lsu_ent_free_valid && lsu_ent_free_idx == l2p_t2_snp_entry ||
                   free_last_valid && free_last_idx == l2p_t2_snp_entry));

  c_resv_low_parked :
  cover property (@(posedge clk) disable iff (!rst_n) !l2_resv_ok && parked != 0);

  c_first_held_back :
  cover property (@(posedge clk) disable iff (!rst_n) !first_admit && first_count == 0 && parked != 0);

  c_all_entries_used :
  cover property (@(posedge clk) disable iff (!rst_n) l2c_park_used == '1);

  c_no_answer_line :
  cover property (@(posedge clk) disable iff (!rst_n) !l2c_ans_room);

endmodule

bind grf_l2_coh grf_l2_coh_sva #(
    .REQ_CREDITS  (GRF_L2_REQ_CREDITS),
    .RSP_CREDITS  (GRF_L2_RSP_CREDITS),
    .DAT_CREDITS  (GRF_L2_DAT_CREDITS),
    .SNP_CREDITS  (GRF_L2_SNP_CREDITS),
    .RSPIN_CREDITS(GRF_L2_RSPIN_CREDITS),
    .DATIN_CREDITS(GRF_L2_DATIN_CREDITS),
    .ENTRIES      (GRF_L2_MIRROR),
    .GROUP        (GRF_RRB_GROUP)
) u_grf_l2_coh_sva (
    .fwd_go         (fwd_go),
    .fwd_sent       (fwd_sent),
    .fwd_id         (fwd_id),
    .fwd_resp       (fwd_resp),
    .rsp_credits    (u_rsp.credit_q),
    .parked         (parked),
    .first_count    (first_count),
    .ck_sent        (u_rsp.ck_sent),
    .slot_sent      (u_rsp.slot_sent),
    .park_sent      (u_rsp.park_sent),
    .park_released  (u_rsp.park_released),
    .park_id        (t2_slot_id),
    .park_unique    (t2_slot_unique),
    .slot_free_found(u_slot.free_found),
    .first_offer    (first_load),
    .first_admit    (first_admit),
    .slot_lsu_data  (u_slot.ans_valid_q[l2p_t2_snp_slot]),
    .*
);
