// ============================================================================
// grf_l2_top_sva.sv : bound checker for the ports of grf_l2_top
// ============================================================================

module grf_l2_top_sva #(
    parameter int REQ_CREDITS        = 4,
    parameter int RSP_CREDITS        = 4,
    parameter int DAT_CREDITS        = 4,
    parameter int SNP_CREDITS        = 8,
    parameter int RSPIN_CREDITS      = 4,
    parameter int DATIN_CREDITS      = 4,
    parameter int UP_REQ_CREDITS     = 4,
    parameter int UP_RSP_CREDITS     = 4,
    parameter int UP_DAT_CREDITS     = 4,
    parameter int UP_SNP_CREDITS     = 8,
    parameter int UP_RSPIN_CREDITS   = 4,
    parameter int UP_DATIN_CREDITS   = 4,
    parameter int READS              = 8,
    parameter int ENTRIES            = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         apb_pready,
    input logic         l2_irq,
    input logic         l2_req_valid,
    input logic [  1:0] l2_req_opcode,
    input logic [  3:0] l2_req_txn,
    input logic         home_req_credit,
    input logic         l2_rsp_valid,
    input logic         l2_rsp_opcode,
    input logic [  2:0] l2_rsp_resp,
    input logic [  5:0] l2_rsp_id,
    input logic         home_rsp_credit,
    input logic         l2_dat_valid,
    input logic         home_dat_credit,
    input logic         home_snp_valid,
    input logic         home_snp_opcode,
    input logic [  5:0] home_snp_id,
    input logic [ 37:0] home_snp_addr,
    input logic         l2_snp_credit,
    input logic         home_rspin_valid,
    input logic         l2_rspin_credit,
    input logic         home_dat_valid,
    input logic         l2_datin_credit,
    input logic         lsu_req_valid,
    input logic [  3:0] lsu_req_txn,
    input logic [ 37:0] lsu_req_addr,
    input logic         up_req_credit,
    input logic         lsu_rsp_valid,
    input logic         lsu_rsp_opcode,
    input logic [  2:0] lsu_rsp_resp,
    input logic [  5:0] lsu_rsp_id,
    input logic         up_rsp_credit,
    input logic         lsu_dat_valid,
    input logic         up_dat_credit,
    input logic         up_snp_valid,
    input logic [  5:0] up_snp_id,
    input logic [ 37:0] up_snp_addr,
    input logic         up_snp_mark,
    input logic [  3:0] up_snp_entry,
    input logic         lsu_snp_credit,
    input logic         up_rspin_valid,
    input logic         lsu_rspin_credit,
    input logic         up_dat_valid,
    input logic [  3:0] up_dat_txn,
    input logic         lsu_datin_credit,
    input logic         lsu_ent_req_valid,
    input logic [  3:0] lsu_ent_req_idx,
    input logic         l2_ent_rsp_valid,
    input logic [  3:0] l2_ent_rsp_idx,
    input logic         lsu_ent_free_valid,
    input logic [  3:0] lsu_ent_free_idx,
    input logic         l2_resv_ok,
    input logic         l2p_t2_park_valid,
    input logic [  3:0] l2p_t2_park_idx
);

  localparam logic [1:0] REQ_WRITEBACK = 2'd2;
  localparam logic RSP_SNPRESP = 1'b0;
  localparam logic RSP_COMPACK = 1'b1;
  localparam logic SNP_UNIQUE = 1'b1;
  localparam logic [2:0] R_I = 3'd0;
  localparam logic [2:0] R_S = 3'd1;
  localparam logic [2:0] R_I_D = 3'd2;
  localparam logic [2:0] R_S_D = 3'd3;
  localparam logic [2:0] R_I_WB = 3'd4;
  localparam logic [1:0] USNP_HOME = 2'd0;
  localparam logic [1:0] USNP_MARKED = 2'd1;
  localparam int HOME_IDS = 64;
  localparam int UP_IDS = 64;

  // rst_n is the port-ready flop of the block, which rises with apb_pready a
  // cycle after the synchronized reset, so the counts below start in the
  // first cycle in which the ports accept transfers. Checked from one cycle
  // after its first fall, because a random start state can hold the reset
  // low from time 0 with no falling edge.
  logic reset_applied = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Credits toward the home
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
  else $error("grf_l2_top: REQ flit sent without a credit");

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) l2_rsp_valid |-> rsp_held > 0)
  else $error("grf_l2_top: RSP-out flit sent without a credit");

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) l2_dat_valid |-> dat_held > 0)
  else $error("grf_l2_top: DAT-out beat sent without a credit");

  a_home_credit_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_held <= REQ_CREDITS && rsp_held <= RSP_CREDITS && dat_held <= DAT_CREDITS)
  else $error("grf_l2_top: the home returned more credits than it was given");

  a_home_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_snp_valid |-> snp_used < SNP_CREDITS)
  else $error("grf_l2_top: home sent a snoop without an SNP credit");

  a_home_rspin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_rspin_valid |-> rspin_used < RSPIN_CREDITS)
  else $error("grf_l2_top: home sent an RSP-in flit without a credit");

  a_home_datin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_dat_valid |-> datin_used < DATIN_CREDITS)
  else $error("grf_l2_top: home sent a DAT-in beat without a credit");

  a_l2_credit_returns :
  assert property (@(posedge clk) disable iff (!rst_n) snp_used >= 0 && rspin_used >= 0 && datin_used >= 0)
  else $error("grf_l2_top: credit returned to the home for no flit");

  // --------------------------------------------------------------------------
  // Credits toward the LSU
  // --------------------------------------------------------------------------

  int up_req_used;
  int up_rsp_used;
  int up_dat_used;
  int up_snp_held;
  int up_rspin_held;
  int up_datin_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_req_used   <= 0;
      up_rsp_used   <= 0;
      up_dat_used   <= 0;
      up_snp_held   <= UP_SNP_CREDITS;
      up_rspin_held <= UP_RSPIN_CREDITS;
      up_datin_held <= UP_DATIN_CREDITS;
    end else begin
      up_req_used   <= up_req_used + int'(lsu_req_valid) - int'(up_req_credit);
      up_rsp_used   <= up_rsp_used + int'(lsu_rsp_valid) - int'(up_rsp_credit);
      up_dat_used   <= up_dat_used + int'(lsu_dat_valid) - int'(up_dat_credit);
      up_snp_held   <= up_snp_held - int'(up_snp_valid) + int'(lsu_snp_credit);
      up_rspin_held <= up_rspin_held - int'(up_rspin_valid) + int'(lsu_rspin_credit);
      up_datin_held <= up_datin_held - int'(up_dat_valid) + int'(lsu_datin_credit);
    end
  end

  a_up_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) up_snp_valid |-> up_snp_held > 0)
  else $error("grf_l2_top: snoop sent to the LSU without an SNP credit");

  a_up_rspin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) up_rspin_valid |-> up_rspin_held > 0)
  else $error("grf_l2_top: WbAck sent to the LSU without an RSP-in credit");

  a_up_datin_credit :
  assert property (@(posedge clk) disable iff (!rst_n) up_dat_valid |-> up_datin_held > 0)
  else $error("grf_l2_top: fill beat sent to the LSU without a DAT-in credit");

  a_lsu_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_req_valid |-> up_req_used < UP_REQ_CREDITS)
  else $error("grf_l2_top: LSU sent a REQ flit without a credit");

  a_lsu_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_rsp_valid |-> up_rsp_used < UP_RSP_CREDITS)
  else $error("grf_l2_top: LSU sent an RSP flit without a credit");

  a_lsu_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_dat_valid |-> up_dat_used < UP_DAT_CREDITS)
  else $error("grf_l2_top: LSU sent a DAT beat without a credit");

  a_up_credit_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_req_used >= 0 && up_rsp_used >= 0 && up_dat_used >= 0 && up_snp_held <= UP_SNP_CREDITS &&
      up_rspin_held <= UP_RSPIN_CREDITS && up_datin_held <= UP_DATIN_CREDITS)
  else $error("grf_l2_top: credit returned on the LSU side for no flit");

  a_up_req_credit_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> up_req_credit == $past(lsu_req_valid))
  else $error("grf_l2_top: REQ credit not returned the cycle after its flit");

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  a_ready_marks_ports :
  assert property (@(posedge clk) reset_applied |-> apb_pready == rst_n)
  else $error("grf_l2_top: apb_pready differs from the port-ready flop");

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !l2_req_valid && !l2_rsp_valid && !l2_dat_valid && !l2_snp_credit &&
                 !l2_rspin_credit && !l2_datin_credit && !up_req_credit && !up_rsp_credit &&
                 !up_dat_credit && !up_snp_valid && !up_rspin_valid && !up_dat_valid &&
                 !l2_ent_rsp_valid && !apb_pready && !l2_resv_ok)
  else $error("grf_l2_top: valid, credit or ready output during reset");

  // --------------------------------------------------------------------------
  // Read txns toward the home
  // --------------------------------------------------------------------------

  // A read txn is open at the home from its REQ flit until its CompAck
  logic [READS-1:0] home_read_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_read_open <= '0;
    end else begin
      if (l2_rsp_valid && l2_rsp_opcode == RSP_COMPACK) home_read_open[l2_rsp_id[2:0]] <= 1'b0;
      if (l2_req_valid && l2_req_opcode != REQ_WRITEBACK) home_read_open[l2_req_txn[2:0]] <= 1'b1;
    end
  end

  a_home_read_txn_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_req_valid && l2_req_opcode != REQ_WRITEBACK |-> !home_read_open[l2_req_txn[2:0]])
  else $error("grf_l2_top: read txn %0d sent before the CompAck of its last read left", l2_req_txn);

  // --------------------------------------------------------------------------
  // Guarantees of the home toward the LSU
  // --------------------------------------------------------------------------

  logic [37:0] read_line[READS];
  logic [READS-1:0] fill_out;
  logic [37:0] up_line[UP_IDS];
  logic [UP_IDS-1:0] up_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_out <= '0;
      up_out   <= '0;
    end else begin
      if (lsu_req_valid && !lsu_req_txn[3]) read_line[lsu_req_txn[2:0]] <= lsu_req_addr;
      if (up_dat_valid) fill_out[up_dat_txn[2:0]] <= 1'b1;
      if (lsu_rsp_valid && lsu_rsp_opcode == RSP_COMPACK) fill_out[lsu_rsp_id[2:0]] <= 1'b0;
      if (lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP) up_out[lsu_rsp_id] <= 1'b0;
      if (up_snp_valid) begin
        up_out[up_snp_id]  <= 1'b1;
        up_line[up_snp_id] <= up_snp_addr;
      end
    end
  end

  logic up_line_out;
  logic up_line_unacked;

  always_comb begin
    up_line_out = 1'b0;
    for (int id = 0; id < UP_IDS; id++) begin
      if (up_out[id] && up_line[id] == up_snp_addr) up_line_out = 1'b1;
    end
    up_line_unacked = 1'b0;
    for (int txn = 0; txn < READS; txn++) begin
      if (fill_out[txn] && read_line[txn] == up_snp_addr) up_line_unacked = 1'b1;
    end
  end

  a_one_snoop_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) up_snp_valid |-> !up_line_out)
  else $error("grf_l2_top: second snoop of line %h before the first was answered", up_snp_addr);

  a_no_snoop_unacked :
  assert property (@(posedge clk) disable iff (!rst_n) up_snp_valid |-> !up_line_unacked)
  else $error("grf_l2_top: snoop of line %h while its fill waits for CompAck", up_snp_addr);

  a_up_snoop_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) up_snp_valid |-> !up_out[up_snp_id])
  else $error("grf_l2_top: snoop id %h reused before its answer", up_snp_id);

  a_mark_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_snp_valid |-> up_snp_mark == (up_snp_id[5:4] == USNP_MARKED) &&
                       (!up_snp_mark || up_snp_entry == up_snp_id[3:0]))
  else $error("grf_l2_top: snoop mark or entry differs from its id");

  // --------------------------------------------------------------------------
  // Entry requests
  // --------------------------------------------------------------------------

  logic ent_open;
  logic [3:0] ent_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_open <= 1'b0;
      ent_idx  <= '0;
    end else begin
      if (l2_ent_rsp_valid) ent_open <= 1'b0;
      if (lsu_ent_req_valid) begin
        ent_open <= 1'b1;
        ent_idx  <= lsu_ent_req_idx;
      end
    end
  end

  a_ent_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_ent_req_valid |-> !ent_open)
  else $error("grf_l2_top: LSU sent an entry request before the answer to the last");

  a_ent_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_ent_rsp_valid |-> ent_open && l2_ent_rsp_idx == ent_idx)
  else $error("grf_l2_top: entry answer with no request, or for another index");

  // --------------------------------------------------------------------------
  // Forward of released answers
  // --------------------------------------------------------------------------

  // A home snoop is open from its flit until its answer. The home sends one
  // snoop of a line at a time, so the line names the home id of a marked
  // snoop. The forward is required only when an RSP-out credit was held
  // before the arrival cycle, because the reservation that guarantees it
  // rests on the LSU's drain rule.
  logic [37:0] home_line[HOME_IDS];
  logic [HOME_IDS-1:0] home_out;
  logic [HOME_IDS-1:0] home_unique;
  logic [37:0] marked_line[ENTRIES];
  logic [ENTRIES-1:0] marked_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_out   <= '0;
      marked_out <= '0;
    end else begin
      if (l2_rsp_valid && l2_rsp_opcode == RSP_SNPRESP) home_out[l2_rsp_id] <= 1'b0;
      if (home_snp_valid) begin
        home_out[home_snp_id]    <= 1'b1;
        home_line[home_snp_id]   <= home_snp_addr;
        home_unique[home_snp_id] <= home_snp_opcode == SNP_UNIQUE;
      end
      if (lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP && lsu_rsp_id[5:4] == USNP_MARKED) begin
        marked_out[lsu_rsp_id[3:0]] <= 1'b0;
      end
      if (up_snp_valid && up_snp_mark) begin
        marked_out[up_snp_entry]  <= 1'b1;
        marked_line[up_snp_entry] <= up_snp_addr;
      end
    end
  end

  // An answer is released when no free of its entry arrived from the cycle
  // in which its snoop's first pass read the mirror (t1, the cycle before
  // the park) up to the cycle before the answer. Any other answer, and
  // every GRF_SNPRESP_I_WB, was served at once.
  logic [ENTRIES-1:0] park_live;
  logic [ENTRIES-1:0] park_freed;
  logic free_last_valid;
  logic [3:0] free_last_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_live       <= '0;
      park_freed      <= '0;
      free_last_valid <= 1'b0;
      free_last_idx   <= '0;
    end else begin
      free_last_valid <= lsu_ent_free_valid;
      free_last_idx   <= lsu_ent_free_idx;
      for (int e = 0; e < ENTRIES; e++) begin
        if (l2p_t2_park_valid && l2p_t2_park_idx == 4'(e)) begin
          park_live[e]  <= 1'b1;
          park_freed[e] <= (lsu_ent_free_valid && lsu_ent_free_idx == 4'(e)) ||
                           (free_last_valid && free_last_idx == 4'(e));
        end else if (lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP && lsu_rsp_id[5:4] == USNP_MARKED &&
                     lsu_rsp_id[3:0] == 4'(e)) begin
          park_live[e] <= 1'b0;
        end else if (lsu_ent_free_valid && lsu_ent_free_idx == 4'(e)) begin
          park_freed[e] <= 1'b1;
        end
      end
    end
  end

  logic marked_answer;
  logic released;
  logic at_once;
  logic [3:0] released_entry;
  logic [2:0] released_resp;
  logic [37:0] released_line;
  logic forward_line_ok;
  logic forward_resp_ok;

  assign released_entry = lsu_rsp_id[3:0];
  assign marked_answer = lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP && lsu_rsp_id[5:4] == USNP_MARKED &&
      marked_out[released_entry] && park_live[released_entry];
  assign released = marked_answer && !park_freed[released_entry] && lsu_rsp_resp != R_I_WB;
  assign at_once = marked_answer && !released;

  always_ff @(posedge clk) begin
    released_resp <= lsu_rsp_resp;
    released_line <= marked_line[released_entry];
  end

  // The home's answer for the released answer of the previous cycle. Without
  // the LSU's data, a SnpShared leaves the L2 in S and is answered S or S_D.
  always_comb begin
    forward_line_ok = home_out[l2_rsp_id] && home_line[l2_rsp_id] == released_line;
    case (released_resp)
      R_I_D, R_S_D: forward_resp_ok = l2_rsp_resp == released_resp;
      default:
      forward_resp_ok = home_unique[l2_rsp_id] ? l2_rsp_resp == R_I || l2_rsp_resp == R_I_D :
          l2_rsp_resp == R_S || l2_rsp_resp == R_S_D;
    endcase
  end

  a_forward_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      released && rsp_held > 0 |=> l2_rsp_valid && l2_rsp_opcode == RSP_SNPRESP && forward_line_ok &&
                                   forward_resp_ok)
  else $error("grf_l2_top: released answer of entry %0d not forwarded in one cycle as %0d", $past(released_entry),
              l2_rsp_resp);

  // An answer served at once goes to the home only after its completion
  // pass, which is never the cycle after the answer.
  a_at_once_not_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_once |=> !(l2_rsp_valid && l2_rsp_opcode == RSP_SNPRESP && forward_line_ok))
  else $error("grf_l2_top: answer of entry %0d served at once was forwarded", $past(released_entry));

  // --------------------------------------------------------------------------
  // Cover
  // --------------------------------------------------------------------------

  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n) released && rsp_held > 0);

  c_at_once :
  cover property (@(posedge clk) disable iff (!rst_n) at_once && lsu_rsp_resp != R_I_WB);

  c_marked_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) up_snp_valid && up_snp_mark);

  c_resv_low :
  cover property (@(posedge clk) disable iff (!rst_n) !l2_resv_ok);

  c_home_credits_spent :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_held == 0);

endmodule

bind grf_l2_top grf_l2_top_sva #(
    .REQ_CREDITS     (GRF_L2_REQ_CREDITS),
    .RSP_CREDITS     (GRF_L2_RSP_CREDITS),
    .DAT_CREDITS     (GRF_L2_DAT_CREDITS),
    .SNP_CREDITS     (GRF_L2_SNP_CREDITS),
    .RSPIN_CREDITS   (GRF_L2_RSPIN_CREDITS),
    .DATIN_CREDITS   (GRF_L2_DATIN_CREDITS),
    .UP_REQ_CREDITS  (GRF_REQ_CREDITS),
    .UP_RSP_CREDITS  (GRF_RSP_CREDITS),
    .UP_DAT_CREDITS  (GRF_DAT_CREDITS),
    .UP_SNP_CREDITS  (GRF_L2_UP_SNP_CREDITS),
    .UP_RSPIN_CREDITS(GRF_L2_UP_RSPIN_CREDITS),
    .UP_DATIN_CREDITS(GRF_L2_UP_DATIN_CREDITS),
    .READS           (GRF_L2_UP_RD),
    .ENTRIES         (GRF_L2_MIRROR)
) u_grf_l2_top_sva (
    .rst_n(port_ready),
    .*
);
