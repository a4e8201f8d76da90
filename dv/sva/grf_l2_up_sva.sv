// ============================================================================
// grf_l2_up_sva.sv : bound checker for grf_l2_up
// ============================================================================

module grf_l2_up_sva #(
    parameter int REQ_CREDITS   = 4,
    parameter int RSP_CREDITS   = 4,
    parameter int DAT_CREDITS   = 4,
    parameter int SNP_CREDITS   = 8,
    parameter int RSPIN_CREDITS = 4,
    parameter int DATIN_CREDITS = 4,
    parameter int READS         = 8,
    parameter int WBS           = 8,
    parameter int SNPQ_ENTRIES  = 4,
    parameter int RSP_LINES     = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         lsu_req_valid,
    input logic [  1:0] lsu_req_opcode,
    input logic [  3:0] lsu_req_txn,
    input logic [ 37:0] lsu_req_addr,
    input logic         up_req_credit,
    input logic         lsu_rsp_valid,
    input logic         lsu_rsp_opcode,
    input logic [  2:0] lsu_rsp_resp,
    input logic [  5:0] lsu_rsp_id,
    input logic         up_rsp_credit,
    input logic         lsu_dat_valid,
    input logic         lsu_dat_kind,
    input logic [  5:0] lsu_dat_id,
    input logic         lsu_dat_beat,
    input logic         up_dat_credit,
    input logic         up_snp_valid,
    input logic [  5:0] up_snp_id,
    input logic [ 37:0] up_snp_addr,
    input logic         up_snp_mark,
    input logic [  3:0] up_snp_entry,
    input logic         lsu_snp_credit,
    input logic         up_rspin_valid,
    input logic [  3:0] up_rspin_txn,
    input logic         lsu_rspin_credit,
    input logic         up_dat_valid,
    input logic [  3:0] up_dat_txn,
    input logic         up_dat_beat,
    input logic         up_dat_error,
    input logic [255:0] up_dat_data,
    input logic         lsu_datin_credit,
    input logic         l2u_rd_valid,
    input logic [  3:0] l2u_rd_txn,
    input logic [ 37:0] l2u_rd_line,
    input logic         l2u_rd_unique,
    input logic         l2p_rd_ready,
    input logic         l2u_wb_valid,
    input logic [  3:0] l2u_wb_txn,
    input logic [ 37:0] l2u_wb_line,
    input logic         l2p_wb_ready,
    input logic         l2u_rsp_room,
    input logic         l2u_snpq_room,
    input logic         l2u_ans_valid,
    input logic         l2u_fwd_valid,
    input logic [  3:0] l2u_fwd_entry,
    input logic [  2:0] l2u_fwd_resp,
    input logic         l2p_t2_rsp_valid,
    input logic [  3:0] l2p_t2_rsp_txn,
    input logic         l2p_t2_rd_done,
    input logic         l2p_t2_rd_held,
    input logic [  3:0] l2p_t2_rd_txn,
    input logic         l2p_t2_wb_done,
    input logic [  3:0] l2p_t2_wb_txn,
    input logic         l2p_t2_usnp_valid,
    input logic         l2d_d2_valid,
    input logic [  1:0] l2d_d2_dest,
    input logic [  3:0] l2d_d2_tag,
    input logic         l2m_err_valid,
    input logic [  3:0] l2m_err_txn,
    input logic [  2:0] snpq_count,
    input logic [  2:0] beatq_count,
    input logic [  1:0] rsp_line_count,
    input logic [ 31:0] id_open,
    input logic [ 31:0] id_push_flat
);

  localparam logic [1:0] RD_SHARED = 2'd0;
  localparam logic [1:0] RD_UNIQUE = 2'd1;
  localparam logic RSP_SNPRESP = 1'b0;
  localparam logic RSP_COMPACK = 1'b1;
  localparam logic [2:0] R_I_D = 3'd2;
  localparam logic [2:0] R_S_D = 3'd3;
  localparam logic [1:0] USNP_MARKED = 2'd1;
  localparam logic [1:0] DEST_UP = 2'd0;

  // Checked from one cycle after the first fall of rst_n, because a random
  // start state can hold the reset low from time 0 with no falling edge
  logic reset_applied = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Credits held on each side
  // --------------------------------------------------------------------------

  int req_used;
  int rsp_used;
  int dat_used;
  int dat_returned;
  int snp_held;
  int rspin_held;
  int datin_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_used     <= 0;
      rsp_used     <= 0;
      dat_used     <= 0;
      dat_returned <= 0;
      snp_held     <= SNP_CREDITS;
      rspin_held   <= RSPIN_CREDITS;
      datin_held   <= DATIN_CREDITS;
    end else begin
      req_used     <= req_used + int'(lsu_req_valid) - int'(up_req_credit);
      rsp_used     <= rsp_used + int'(lsu_rsp_valid) - int'(up_rsp_credit);
      dat_used     <= dat_used + int'(lsu_dat_valid) - int'(up_dat_credit);
      snp_held     <= snp_held - int'(up_snp_valid) + int'(lsu_snp_credit);
      rspin_held   <= rspin_held - int'(up_rspin_valid) + int'(lsu_rspin_credit);
      datin_held   <= datin_held - int'(up_dat_valid) + int'(lsu_datin_credit);
    end
  end

  a_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) up_snp_valid |-> snp_held > 0)
  else $error("grf_l2_up: snoop sent without an SNP credit");

  a_rspin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) up_rspin_valid |-> rspin_held > 0)
  else $error("grf_l2_up: WbAck sent without an RSP-in credit");

  a_datin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) up_dat_valid |-> datin_held > 0)
  else $error("grf_l2_up: fill beat sent without a DAT-in credit");

  a_lsu_credit_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_held <= SNP_CREDITS && rspin_held <= RSPIN_CREDITS && datin_held <= DATIN_CREDITS)
  else $error("grf_l2_up: the LSU returned more credits than it was given");

  a_lsu_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_req_valid |-> req_used < REQ_CREDITS)
  else $error("grf_l2_up: LSU sent a REQ flit without a credit");

  a_lsu_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_rsp_valid |-> rsp_used < RSP_CREDITS)
  else $error("grf_l2_up: LSU sent an RSP flit without a credit");

  a_lsu_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_dat_valid |-> dat_used < DAT_CREDITS)
  else $error("grf_l2_up: LSU sent a DAT beat without a credit");

  a_req_credit_next :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 up_req_credit == $past(lsu_req_valid))
  else $error("grf_l2_up: REQ credit not returned the cycle after its flit");

  a_rsp_credit_next :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 up_rsp_credit == $past(lsu_rsp_valid))
  else $error("grf_l2_up: RSP credit not returned the cycle after its flit");

  a_dat_credit_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dat_used >= 0)
  else $error("grf_l2_up: DAT credit returned for no beat");

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !up_req_credit && !up_rsp_credit && !up_dat_credit &&
                 !up_snp_valid && !up_rspin_valid && !up_dat_valid)
  else $error("grf_l2_up: valid or credit output during reset");

  // --------------------------------------------------------------------------
  // Offers, claims and queues
  // --------------------------------------------------------------------------

  a_rd_offer_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2u_rd_valid && !l2p_rd_ready |=> l2u_rd_valid && $stable(l2u_rd_txn) &&
                                        $stable(l2u_rd_line) && $stable(l2u_rd_unique))
  else $error("grf_l2_up: read offer changed before it was taken");

  a_wb_offer_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2u_wb_valid && !l2p_wb_ready |=> l2u_wb_valid && $stable(l2u_wb_txn) && $stable(l2u_wb_line))
  else $error("grf_l2_up: write-back offer changed before it was taken");

  a_rsp_claim_room :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_rsp_valid |-> l2u_rsp_room)
  else $error("grf_l2_up: response line claimed with no room");

  a_snpq_claim_room :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_usnp_valid |-> l2u_snpq_room)
  else $error("grf_l2_up: snoop queue entry claimed with no room");

  a_snpq_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) snpq_count <= SNPQ_ENTRIES)
  else $error("grf_l2_up: snoop queue holds more than its entries");

  a_beatq_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) beatq_count <= DAT_CREDITS)
  else $error("grf_l2_up: DAT queue holds more beats than credits");

  a_rsp_lines_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_line_count <= RSP_LINES)
  else $error("grf_l2_up: more response lines claimed than there are");

  a_txn_top_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(l2p_t2_rsp_valid && l2p_t2_rsp_txn[3]) && !((l2p_t2_rd_done || l2p_t2_rd_held) && l2p_t2_rd_txn[3]) &&
      !(l2m_err_valid && l2m_err_txn[3]) && !(l2p_t2_wb_done && !l2p_t2_wb_txn[3]))
  else $error("grf_l2_up: read txn with the write-back bit, or the reverse");

  a_push_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) (id_push_flat & id_open) == '0)
  else $error("grf_l2_up: snoop id pushed while still open");

  // The line of a claim comes two cycles later, with the read txn as its tag
  a_line_after_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2p_t2_rsp_valid |-> ##2 l2d_d2_valid && l2d_d2_dest == DEST_UP &&
                               l2d_d2_tag == $past(l2p_t2_rsp_txn, 2))
  else $error("grf_l2_up: no line for the unit two cycles after its claim");

  a_line_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2d_d2_valid && l2d_d2_dest == DEST_UP |-> $past(l2p_t2_rsp_valid, 2))
  else $error("grf_l2_up: line for the unit with no claim");

  // --------------------------------------------------------------------------
  // The home's guarantees toward the LSU
  // --------------------------------------------------------------------------

  function automatic int flat(logic [5:0] id);
    case (id[5:4])
      2'd0: return int'(id[2:0]);
      2'd1: return 8 + int'(id[3:0]);
      default: return 24 + int'(id[2:0]);
    endcase
  endfunction

  logic [37:0] read_line   [READS];
  logic [READS-1:0] fill_out;
  logic [37:0] snoop_line [32];
  logic [31:0] snoop_out;
  logic [31:0] data_due;
  logic [1:0] beats_seen [32];
  logic [WBS-1:0] wb_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_out   <= '0;
      snoop_out  <= '0;
      data_due   <= '0;
      wb_open    <= '0;
    end else begin
      if (lsu_req_valid && !lsu_req_txn[3]) read_line[lsu_req_txn[2:0]] <= lsu_req_addr;
      if (lsu_req_valid && lsu_req_txn[3]) wb_open[lsu_req_txn[2:0]] <= 1'b1;
      if (up_rspin_valid) wb_open[up_rspin_txn[2:0]] <= 1'b0;
      if (up_dat_valid) begin
        fill_out[up_dat_txn[2:0]] <= 1'b1;
      end
      if (lsu_rsp_valid && lsu_rsp_opcode == RSP_COMPACK) fill_out[lsu_rsp_id[2:0]] <= 1'b0;
      if (up_snp_valid) begin
        snoop_out[flat(up_snp_id)]  <= 1'b1;
        snoop_line[flat(up_snp_id)] <= up_snp_addr;
        beats_seen[flat(up_snp_id)] <= 2'd0;
      end
      // beats may come ahead of the answer flit
      if (lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP) begin
        snoop_out[flat(lsu_rsp_id)] <= 1'b0;
        data_due[flat(lsu_rsp_id)]  <= (lsu_rsp_resp == R_I_D || lsu_rsp_resp == R_S_D) &&
            (beats_seen[flat(lsu_rsp_id)] + 2'(lsu_dat_valid && lsu_dat_kind && lsu_dat_id == lsu_rsp_id) < 2'd2);
      end
      if (lsu_dat_valid && lsu_dat_kind) begin
        beats_seen[flat(lsu_dat_id)] <= beats_seen[flat(lsu_dat_id)] + 2'd1;
        if (beats_seen[flat(lsu_dat_id)] == 2'd1) data_due[flat(lsu_dat_id)] <= 1'b0;
      end
    end
  end

  function automatic bit line_snooped(logic [37:0] line);
    for (int k = 0; k < 32; k++) if (snoop_out[k] && snoop_line[k] == line) return 1;
    return 0;
  endfunction

  function automatic bit line_unacked(logic [37:0] line);
    for (int t = 0; t < READS; t++) if (fill_out[t] && read_line[t] == line) return 1;
    return 0;
  endfunction

  // Functions read the state as it is when called, so the answers are
  // taken as signals, which assertions sample.
  logic snoop_line_busy;
  logic snoop_line_unacked;

  always_comb begin
    snoop_line_busy    = line_snooped(up_snp_addr);
    snoop_line_unacked = line_unacked(up_snp_addr);
  end

  a_one_snoop_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) up_snp_valid |-> !snoop_line_busy)
  else $error("grf_l2_up: second snoop of line %h before the first was answered", up_snp_addr);

  a_no_snoop_unacked :
  assert property (@(posedge clk) disable iff (!rst_n) up_snp_valid |-> !snoop_line_unacked)
  else $error("grf_l2_up: snoop of line %h whose fill waits for CompAck", up_snp_addr);

  a_snoop_id_reuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_snp_valid |-> !snoop_out[flat(up_snp_id)] && !data_due[flat(up_snp_id)])
  else $error("grf_l2_up: snoop id %h reused before its answer", up_snp_id);

  a_mark_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_snp_valid |-> up_snp_mark == (up_snp_id[5:4] == USNP_MARKED) &&
                       (!up_snp_mark || up_snp_entry == up_snp_id[3:0]))
  else $error("grf_l2_up: snoop mark or entry differs from its id");

  a_wback_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_rspin_valid |-> up_rspin_txn[3] && wb_open[up_rspin_txn[2:0]])
  else $error("grf_l2_up: WbAck for txn %0d with no WriteBack open", up_rspin_txn);

  a_fill_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_dat_valid && !up_dat_beat |=> up_dat_valid && up_dat_beat && $stable(up_dat_txn) ||
                                       !up_dat_valid)
  else $error("grf_l2_up: a fill's beats are split by another fill");

  a_error_fill_zero :
  assert property (@(posedge clk) disable iff (!rst_n) up_dat_valid && up_dat_error |-> up_dat_data == '0)
  else $error("grf_l2_up: error fill with data");

  // --------------------------------------------------------------------------
  // Forward of released answers
  // --------------------------------------------------------------------------

  a_forward_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2u_fwd_valid == (lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP && lsu_rsp_id[5:4] == USNP_MARKED) &&
      (!l2u_fwd_valid || (l2u_fwd_entry == lsu_rsp_id[3:0] && l2u_fwd_resp == lsu_rsp_resp)))
  else $error("grf_l2_up: forward does not follow the LSU's answer");

  a_answer_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2u_ans_valid |-> $past(lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP))
  else $error("grf_l2_up: answer reported with no answer flit");

  // --------------------------------------------------------------------------
  // Cover
  // --------------------------------------------------------------------------

  c_error_fill :
  cover property (@(posedge clk) disable iff (!rst_n) up_dat_valid && up_dat_error);

  c_rsp_lines_full :
  cover property (@(posedge clk) disable iff (!rst_n) !l2u_rsp_room);

  c_snpq_full :
  cover property (@(posedge clk) disable iff (!rst_n) !l2u_snpq_room);

  c_beatq_full :
  cover property (@(posedge clk) disable iff (!rst_n) beatq_count == DAT_CREDITS);

  c_hits_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      up_dat_valid && up_dat_beat ##1 up_dat_valid && !up_dat_beat);

  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n) l2u_fwd_valid);

endmodule

bind grf_l2_up grf_l2_up_sva #(
    .REQ_CREDITS  (GRF_REQ_CREDITS),
    .RSP_CREDITS  (GRF_RSP_CREDITS),
    .DAT_CREDITS  (GRF_DAT_CREDITS),
    .SNP_CREDITS  (GRF_L2_UP_SNP_CREDITS),
    .RSPIN_CREDITS(GRF_L2_UP_RSPIN_CREDITS),
    .DATIN_CREDITS(GRF_L2_UP_DATIN_CREDITS),
    .READS        (GRF_L2_UP_RD),
    .WBS          (GRF_L2_UP_WB),
    .SNPQ_ENTRIES (GRF_L2_UP_SNPQ_ENTRIES),
    .RSP_LINES    (GRF_L2_UP_RSP_LINES)
) u_grf_l2_up_sva (
    .snpq_count    (u_snpq.count_q),
    .beatq_count   (bq_count_q),
    .rsp_line_count(u_rd.rl_count_q),
    .id_open       (u_ans.open_q),
    .id_push_flat  (u_ans.push_valid && u_ans.push_flat[5] ? 32'd1 << u_ans.push_flat[4:0] : 32'd0),
    .*
);
