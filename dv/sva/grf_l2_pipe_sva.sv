// ============================================================================
// grf_l2_pipe_sva.sv : bound checker for grf_l2_pipe
// ============================================================================

module grf_l2_pipe_sva #(
    parameter int CLASSES    = 6,
    parameter int SET_W      = 10,
    parameter int WAYS       = 8,
    parameter int WAY_W      = 3,
    parameter int BANK_W     = 2,
    parameter int REC_W      = 64,
    parameter int REC_USED_W = 39,
    parameter int STARVE     = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [CLASSES-1:0] src_valid,
    input logic [CLASSES-1:0] grant_vec,
    input logic               t0_valid,
    input logic [  SET_W-1:0] t0_set,
    input logic               t2_valid,
    input logic [        2:0] t2_op,
    input logic [  SET_W-1:0] t2_set,
    input logic               held,
    input logic               t2_tag_write,
    input logic               t2_rec_write,
    input logic [  REC_W-1:0] t2_rec_row_new,
    input logic [        1:0] wr_valid,
    input logic               t2_bypass_eq0,
    input logic               t2_bypass_eq1,
    input logic               l2p_fill_ready,
    input logic               l2p_t2_rd_done,
    input logic               l2p_t2_rd_held,
    input logic               l2p_t2_usnp_valid,
    input logic [        1:0] l2p_t2_usnp_kind,
    input logic               l2p_t2_rsp_valid,
    input logic               l2p_t2_miss_valid,
    input logic [  WAY_W-1:0] l2p_t2_miss_way,
    input logic [        1:0] l2p_t2_miss_vic,
    input logic               l2p_t2_wbb_claim,
    input logic               l2p_t2_ans_claim,
    input logic               l2p_t2_acc,
    input logic               l2p_t2_out,
    input logic               l2p_t2_park_valid,
    input logic               l2p_t2_snp_valid,
    input logic [        1:0] l2p_t2_snp_out,
    input logic               l2p_t2_fill_done,
    input logic               l2p_t2_grant_valid,
    input logic               l2u_t2_unacked,
    input logic               l2u_rsp_room,
    input logic               l2u_snpq_room,
    input logic               l2c_ans_room,
    input logic               l2m_wbb_room,
    input logic               l2m_t2_wbq_hit,
    input logic [   WAYS-1:0] l2m_t2_reserved,
    input logic [   WAYS-1:0] l2k_t2_pin_mask,
    input logic               l2k_t2_match,
    input logic               l2k_t2_match_store,
    input logic               t2_unique
);

  localparam logic [2:0] OP_READ = 3'd2;
  localparam logic [2:0] OP_ENTRY = 3'd3;
  localparam logic [2:0] OP_SNOOP = 3'd4;
  localparam logic [1:0] VIC_NONE = 2'd0;
  localparam logic [1:0] SNPOUT_PARK = 2'd2;
  localparam logic [1:0] USNP_RECALL = 2'd2;

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_vec))
  else $error("grf_l2_pipe: two sources granted");

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_vec & ~src_valid) == '0)
  else $error("grf_l2_pipe: source granted with no offer");

  a_no_idle_with_offer :
  assert property (@(posedge clk) disable iff (!rst_n) t0_valid == (grant_vec != '0))
  else $error("grf_l2_pipe: t0 valid and grant disagree");

  // A source whose tag bank was written by a fill granted one or two cycles
  // before is not granted
  a_tag_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_fill_ready |=> !(t0_valid && t0_set[SET_W-1-:BANK_W] == $past(
      t0_set[SET_W-1-:BANK_W]
  )))
  else $error("grf_l2_pipe: tag bank granted one cycle after its fill");

  a_tag_hold_two :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_fill_ready |=> ##1 !(t0_valid && t0_set[SET_W-1-:BANK_W] == $past(
      t0_set[SET_W-1-:BANK_W], 2
  )))
  else $error("grf_l2_pipe: tag bank granted two cycles after its fill");

  // Every class that keeps its offer is granted within the starvation
  // bound plus one grant of each other class and two held cycles
  for (genvar source = 0; source < CLASSES; source++) begin : g_starve
    int waited;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waited <= 0;
      else if (!src_valid[source] || grant_vec[source]) waited <= 0;
      else waited <= waited + 1;
    end

    a_served :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= STARVE + 2 * CLASSES + 2)
    else $error("grf_l2_pipe: class %0d offered for %0d cycles without a grant", source, waited);
  end

  // --------------------------------------------------------------------------
  // Decisions
  // --------------------------------------------------------------------------

  a_held_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t2_valid && held |-> !t2_rec_write && !t2_tag_write && !l2p_t2_usnp_valid && !l2p_t2_rsp_valid &&
                   !l2p_t2_miss_valid && !l2p_t2_wbb_claim && !l2p_t2_ans_claim && !l2p_t2_acc && !l2p_t2_out &&
                   !l2p_t2_park_valid)
  else $error("grf_l2_pipe: held op changed state or claimed a resource");

  a_read_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t2_valid && t2_op == OP_READ |-> l2p_t2_rd_done != l2p_t2_rd_held)
  else $error("grf_l2_pipe: read both done and held, or neither");

  a_tag_write_by_fill :
  assert property (@(posedge clk) disable iff (!rst_n) t2_tag_write |-> l2p_t2_fill_done)
  else $error("grf_l2_pipe: tag row written by an op other than a fill");

  a_tag_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t2_tag_write && t0_valid |-> t0_set[SET_W-1-:BANK_W] != t2_set[SET_W-1-:BANK_W])
  else $error("grf_l2_pipe: tag bank read and written in one cycle");

  a_record_spare_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t2_rec_write |-> t2_rec_row_new[REC_W-1:REC_USED_W] == '0)
  else $error("grf_l2_pipe: spare record bits written as nonzero");

  // Claims only where the owner has room
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_rsp_valid |-> l2u_rsp_room)
  else $error("grf_l2_pipe: response line claimed with none free");

  a_snpq_room :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_usnp_valid |-> l2u_snpq_room)
  else $error("grf_l2_pipe: up snoop queue entry claimed with none free");

  a_ans_room :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_ans_claim |-> l2c_ans_room)
  else $error("grf_l2_pipe: coh answer line claimed with none free");

  a_wbb_room :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_wbb_claim |-> l2m_wbb_room)
  else $error("grf_l2_pipe: write-back buffer entry claimed with none free");

  // The guarantees of the home toward the LSU
  a_no_snoop_on_unacked :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_usnp_valid |-> !l2u_t2_unacked)
  else
    $error("grf_l2_pipe: snoop or recall sent while the LSU's fill of the line is unacknowledged");

  a_no_read_behind_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_miss_valid |-> !l2m_t2_wbq_hit)
  else $error("grf_l2_pipe: miss sent while a WriteBack of the line waits for WbAck");

  // Victims and recalls never take a pinned or reserved way
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_miss_valid && l2p_t2_miss_vic != VIC_NONE |->
                   !l2k_t2_pin_mask[l2p_t2_miss_way] && !l2m_t2_reserved[l2p_t2_miss_way])
  else $error("grf_l2_pipe: victim way %0d pinned or reserved", l2p_t2_miss_way);

  a_recall_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_usnp_valid && l2p_t2_usnp_kind == USNP_RECALL |-> !l2k_t2_match)
  else $error("grf_l2_pipe: recall of a line with a mirror entry");

  a_park_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_park_valid |-> t2_op == OP_SNOOP && l2k_t2_match && (t2_unique || l2k_t2_match_store))
  else $error("grf_l2_pipe: snoop parked outside the marking rule");

  a_park_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_park_valid == (l2p_t2_snp_valid && t2_op == OP_SNOOP && l2p_t2_snp_out == SNPOUT_PARK))
  else $error("grf_l2_pipe: park and snoop outcome disagree");

  a_entry_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2p_t2_grant_valid == (t2_valid && t2_op == OP_ENTRY))
  else $error("grf_l2_pipe: entry decision without an entry op");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_record_bypass_1 :
  cover property (@(posedge clk) t2_valid && wr_valid[0] && t2_bypass_eq0);
  c_record_bypass_2 :
  cover property (@(posedge clk) t2_valid && wr_valid[1] && t2_bypass_eq1 && !(wr_valid[0] && t2_bypass_eq0));
  c_tag_bank_hold :
  cover property (@(posedge clk) src_valid != '0 && grant_vec == '0);
  c_miss_no_victim :
  cover property (@(posedge clk) t2_valid && t2_op == OP_READ && l2p_t2_rd_held && !l2p_t2_rsp_valid);
  c_hit_stream :
  cover property (@(posedge clk) l2p_t2_rsp_valid && t2_op == OP_READ ##1 l2p_t2_rsp_valid && t2_op == OP_READ);

endmodule

bind grf_l2_pipe grf_l2_pipe_sva #(
    .CLASSES   (CLASSES),
    .SET_W     (SET_W),
    .WAYS      (WAYS),
    .WAY_W     (WAY_W),
    .BANK_W    (TAG_BANK_W),
    .REC_W     (REC_W),
    .REC_USED_W(GRF_L2_REC_USED_W),
    .STARVE    (GRF_L2_STARVE_CYCLES)
) u_grf_l2_pipe_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .src_valid         (src_valid),
    .grant_vec         (grant_vec),
    .t0_valid          (t0_valid),
    .t0_set            (t0_line[SET_W-1:0]),
    .t2_valid          (t2_valid),
    .t2_op             (t2_op),
    .t2_set            (t2_set),
    .held              (held),
    .t2_tag_write      (t2_tag_write),
    .t2_rec_write      (t2_rec_write),
    .t2_rec_row_new    (t2_rec_row_new),
    .wr_valid          (wr_valid),
    .t2_bypass_eq0     (t2_bypass_eq0),
    .t2_bypass_eq1     (t2_bypass_eq1),
    .l2p_fill_ready    (l2p_fill_ready),
    .l2p_t2_rd_done    (l2p_t2_rd_done),
    .l2p_t2_rd_held    (l2p_t2_rd_held),
    .l2p_t2_usnp_valid (l2p_t2_usnp_valid),
    .l2p_t2_usnp_kind  (l2p_t2_usnp_kind),
    .l2p_t2_rsp_valid  (l2p_t2_rsp_valid),
    .l2p_t2_miss_valid (l2p_t2_miss_valid),
    .l2p_t2_miss_way   (l2p_t2_miss_way),
    .l2p_t2_miss_vic   (l2p_t2_miss_vic),
    .l2p_t2_wbb_claim  (l2p_t2_wbb_claim),
    .l2p_t2_ans_claim  (l2p_t2_ans_claim),
    .l2p_t2_acc        (l2p_t2_acc),
    .l2p_t2_out        (l2p_t2_out),
    .l2p_t2_park_valid (l2p_t2_park_valid),
    .l2p_t2_snp_valid  (l2p_t2_snp_valid),
    .l2p_t2_snp_out    (l2p_t2_snp_out),
    .l2p_t2_fill_done  (l2p_t2_fill_done),
    .l2p_t2_grant_valid(l2p_t2_grant_valid),
    .l2u_t2_unacked    (l2u_t2_unacked),
    .l2u_rsp_room      (l2u_rsp_room),
    .l2u_snpq_room     (l2u_snpq_room),
    .l2c_ans_room      (l2c_ans_room),
    .l2m_wbb_room      (l2m_wbb_room),
    .l2m_t2_wbq_hit    (l2m_t2_wbq_hit),
    .l2m_t2_reserved   (l2m_t2_reserved),
    .l2k_t2_pin_mask   (l2k_t2_pin_mask),
    .l2k_t2_match      (l2k_t2_match),
    .l2k_t2_match_store(l2k_t2_match_store),
    .t2_unique         (t2_unique)
);
