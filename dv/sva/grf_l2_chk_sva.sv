// ============================================================================
// grf_l2_chk_sva.sv : bound checker for grf_l2_chk
// ============================================================================

module grf_l2_chk_sva #(
    parameter int ENTRIES = 16,
    parameter int IDX_W   = 4,
    parameter int LINE_W  = 38,
    parameter int SET_W   = 10,
    parameter int WAYS    = 8,
    parameter int WAY_W   = 3,
    parameter int MAX_PIN = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               lsu_ent_req_valid,
    input logic [  IDX_W-1:0] lsu_ent_req_idx,
    input logic [ LINE_W-1:0] lsu_ent_req_line,
    input logic               l2_ent_rsp_valid,
    input logic [  IDX_W-1:0] l2_ent_rsp_idx,
    input logic               lsu_ent_free_valid,
    input logic [  IDX_W-1:0] lsu_ent_free_idx,
    input logic               l2k_ent_valid,
    input logic               l2p_ent_ready,
    input logic               l2p_t2_valid,
    input logic [ LINE_W-1:0] l2p_t2_line,
    input logic [  SET_W-1:0] l2p_t2_set,
    input logic               l2p_t2_grant_valid,
    input logic               l2p_t2_grant,
    input logic [  IDX_W-1:0] l2p_t2_grant_idx,
    input logic [  WAY_W-1:0] l2p_t2_grant_way,
    input logic [        2:0] l2p_t2_refuse_cause,
    input logic               l2p_t2_park_valid,
    input logic [  IDX_W-1:0] l2p_t2_park_idx,
    input logic               l2p_t2_parkdone_valid,
    input logic [  IDX_W-1:0] l2p_t2_parkdone_idx,
    input logic               l2k_t2_match,
    input logic [  IDX_W-1:0] l2k_t2_match_idx,
    input logic               l2k_t2_match_store,
    input logic [   WAYS-1:0] l2k_t2_pin_mask,
    input logic               l2k_t2_pins_full,
    input logic [ENTRIES-1:0] match_vec,
    input logic [ENTRIES-1:0] mirror_valid,
    input logic [ LINE_W-1:0] mirror_line  [ENTRIES],
    input logic [ENTRIES-1:0] park_valid,
    input logic               gate_open,
    input logic               grant_write,
    input logic               free_valid_q
);

  // --------------------------------------------------------------------------
  // Entry request handshake
  // --------------------------------------------------------------------------

  // A request is open from the port until its answer
  logic             open_q;
  logic [IDX_W-1:0] open_idx_q;
  logic [      1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      flight_q <= 2'b00;
    end else begin
      if (lsu_ent_req_valid) begin
        open_q     <= 1'b1;
        open_idx_q <= lsu_ent_req_idx;
      end else if (l2_ent_rsp_valid) begin
        open_q <= 1'b0;
      end
      flight_q <= {flight_q[0], l2p_ent_ready};
    end
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_ent_req_valid |-> !open_q)
  else $error("grf_l2_chk: entry request while another waits for its answer");

  a_ready_needs_offer :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_ent_ready |-> l2k_ent_valid)
  else $error("grf_l2_chk: entry request taken with none offered");

  a_decided_in_t2 :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_grant_valid == flight_q[1])
  else $error("grf_l2_chk: entry request not decided two cycles after its grant into the pipe");

  a_answer_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_grant_valid |=> l2_ent_rsp_valid)
  else $error("grf_l2_chk: no answer in the cycle after the decision");

  a_answer_names_request :
  assert property (@(posedge clk) disable iff (!rst_n) l2_ent_rsp_valid |-> open_q && l2_ent_rsp_idx == open_idx_q)
  else $error("grf_l2_chk: answer for entry %0d, which was not asked for", l2_ent_rsp_idx);

  a_refusal_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_grant_valid |-> l2p_t2_grant == (l2p_t2_refuse_cause == 3'd0))
  else $error("grf_l2_chk: grant and refusal cause disagree");

  // --------------------------------------------------------------------------
  // Mirror invariants
  // --------------------------------------------------------------------------

  // The match is taken in t1 and corrected in t2, and must equal a compare
  // of the mirror as it is in t2
  logic [ENTRIES-1:0] direct_vec;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      direct_vec[entry] = l2p_t2_valid && mirror_valid[entry] && mirror_line[entry] == l2p_t2_line;
    end
  end

  a_match_of_mirror :
  assert property (@(posedge clk) disable iff (!rst_n) match_vec == direct_vec)
  else $error("grf_l2_chk: t2 match %h differs from the mirror's %h", match_vec, direct_vec);

  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_vec))
  else $error("grf_l2_chk: two mirror entries hold the t2 line");

  a_request_of_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_grant_valid && mirror_valid[l2p_t2_grant_idx] |-> l2k_t2_match &&
                   l2k_t2_match_idx == l2p_t2_grant_idx)
  else $error("grf_l2_chk: request for valid entry %0d names another line", l2p_t2_grant_idx);

  a_pin_cap :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_valid |-> $countones(
      l2k_t2_pin_mask
  ) <= MAX_PIN)
  else $error("grf_l2_chk: more than %0d ways of set %0h pinned", MAX_PIN, l2p_t2_set);

  a_grant_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_grant_valid && l2p_t2_grant && !l2k_t2_pin_mask[l2p_t2_grant_way] |-> !l2k_t2_pins_full)
  else $error("grf_l2_chk: grant pins an eighth way");

  a_pins_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_valid |-> l2k_t2_pins_full == ($countones(
      l2k_t2_pin_mask
  ) >= MAX_PIN))
  else $error("grf_l2_chk: pins_full disagrees with the pin mask");

  a_park_on_match :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_park_valid |-> l2k_t2_match && l2p_t2_park_idx == l2k_t2_match_idx)
  else $error("grf_l2_chk: snoop parked on an entry it does not match");

  a_one_park_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_park_valid |-> !park_valid[l2p_t2_park_idx])
  else $error("grf_l2_chk: second park on entry %0d", l2p_t2_park_idx);

  a_parkdone_of_park :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_parkdone_valid |-> park_valid[l2p_t2_parkdone_idx])
  else
    $error("grf_l2_chk: completion of entry %0d, which has no parked snoop", l2p_t2_parkdone_idx);

  a_free_of_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_ent_free_valid |-> mirror_valid[lsu_ent_free_idx])
  else $error("grf_l2_chk: free of entry %0d, which the mirror does not hold", lsu_ent_free_idx);

  a_gate_open_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) grant_write || free_valid_q |-> gate_open)
  else $error("grf_l2_chk: mirror written through a closed clock gate");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_refuse_record :
  cover property (@(posedge clk) l2p_t2_grant_valid && l2p_t2_refuse_cause == 3'd1);
  c_refuse_busy :
  cover property (@(posedge clk) l2p_t2_grant_valid && l2p_t2_refuse_cause == 3'd2);
  c_refuse_pins :
  cover property (@(posedge clk) l2p_t2_grant_valid && l2p_t2_refuse_cause == 3'd3);
  c_refuse_compack :
  cover property (@(posedge clk) l2p_t2_grant_valid && l2p_t2_refuse_cause == 3'd4);
  c_refuse_disabled :
  cover property (@(posedge clk) l2p_t2_grant_valid && l2p_t2_refuse_cause == 3'd5);
  c_upgrade :
  cover property (@(posedge clk) l2p_t2_grant_valid && l2p_t2_grant && mirror_valid[l2p_t2_grant_idx]);
  c_park_unique_load :
  cover property (@(posedge clk) l2p_t2_park_valid && !l2k_t2_match_store);
  c_park_shared_store :
  cover property (@(posedge clk) l2p_t2_park_valid && l2k_t2_match_store);
  c_set_pins_max :
  cover property (@(posedge clk) l2p_t2_valid && $countones(l2k_t2_pin_mask) == MAX_PIN);
  c_gate_closed :
  cover property (@(posedge clk) !gate_open);

endmodule

bind grf_l2_chk grf_l2_chk_sva #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .LINE_W (LINE_W),
    .SET_W  (SET_W),
    .WAYS   (WAYS),
    .WAY_W  (WAY_W),
    .MAX_PIN(GRF_L2_MAX_PINNED)
) u_grf_l2_chk_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lsu_ent_req_valid    (lsu_ent_req_valid),
    .lsu_ent_req_idx      (lsu_ent_req_idx),
    .lsu_ent_req_line     (lsu_ent_req_line),
    .l2_ent_rsp_valid     (l2_ent_rsp_valid),
    .l2_ent_rsp_idx       (l2_ent_rsp_idx),
    .lsu_ent_free_valid   (lsu_ent_free_valid),
    .lsu_ent_free_idx     (lsu_ent_free_idx),
    .l2k_ent_valid        (l2k_ent_valid),
    .l2p_ent_ready        (l2p_ent_ready),
    .l2p_t2_valid         (l2p_t2_valid),
    .l2p_t2_line          (l2p_t2_line),
    .l2p_t2_set           (l2p_t2_set),
    .l2p_t2_grant_valid   (l2p_t2_grant_valid),
    .l2p_t2_grant         (l2p_t2_grant),
    .l2p_t2_grant_idx     (l2p_t2_grant_idx),
    .l2p_t2_grant_way     (l2p_t2_grant_way),
    .l2p_t2_refuse_cause  (l2p_t2_refuse_cause),
    .l2p_t2_park_valid    (l2p_t2_park_valid),
    .l2p_t2_park_idx      (l2p_t2_park_idx),
    .l2p_t2_parkdone_valid(l2p_t2_parkdone_valid),
    .l2p_t2_parkdone_idx  (l2p_t2_parkdone_idx),
    .l2k_t2_match         (l2k_t2_match),
    .l2k_t2_match_idx     (l2k_t2_match_idx),
    .l2k_t2_match_store   (l2k_t2_match_store),
    .l2k_t2_pin_mask      (l2k_t2_pin_mask),
    .l2k_t2_pins_full     (l2k_t2_pins_full),
    .match_vec            (match_vec),
    .mirror_valid         (mirror_valid),
    .mirror_line          (mirror_line),
    .park_valid           (park_valid),
    .gate_open            (gate_open),
    .grant_write          (grant_write),
    .free_valid_q         (free_valid_q)
);
