// ============================================================================
// grf_l2_data_sva.sv : bound checkers for grf_l2_data
// ============================================================================

module grf_l2_data_sva #(
    parameter int GROUPS  = 4,
    parameter int GROUP_W = 2,
    parameter int DEST_W  = 2,
    parameter int TAG_W   = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ GROUPS-1:0] l2p_t1_group_use,
    input logic               l2p_t2_acc,
    input logic               l2p_t2_wr,
    input logic               l2p_t2_out,
    input logic               l2p_t2_out_src,
    input logic [GROUP_W-1:0] t2_group,
    input logic               l2d_d2_valid,
    input logic [ DEST_W-1:0] l2d_d2_dest,
    input logic [  TAG_W-1:0] l2d_d2_tag,
    input logic [ GROUPS-1:0] l2d_group_gated
);

  // --------------------------------------------------------------------------
  // Pipe controls
  // --------------------------------------------------------------------------

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {l2p_t1_group_use, l2p_t2_acc, l2p_t2_out}
  ))
  else $error("grf_l2_data: pipe control unknown");

  a_access_known :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_acc |-> !$isunknown(
      {l2p_t2_wr, t2_group}
  ))
  else $error("grf_l2_data: access control unknown");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_out |-> !$isunknown(l2p_t2_out_src))
  else $error("grf_l2_data: delivery source unknown");

  // An op that writes delivers its source, since each macro has one port
  a_single_port :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_acc && l2p_t2_wr && l2p_t2_out |->
                   l2p_t2_out_src)
  else $error("grf_l2_data: write and array read in one op");

  a_read_is_access :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_out && !l2p_t2_out_src |-> l2p_t2_acc)
  else $error("grf_l2_data: array line delivered without an access");

  // The gate of the group must have been woken in t1
  logic [GROUPS-1:0] group_use_before;

  always_ff @(posedge clk) group_use_before <= l2p_t1_group_use;

  a_group_woken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && l2p_t2_acc |-> group_use_before[t2_group])
  else $error("grf_l2_data: access to group %0d not announced in t1", t2_group);

  a_access_not_gated :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_acc |-> !l2d_group_gated[t2_group])
  else $error("grf_l2_data: access to gated group %0d", t2_group);

  // --------------------------------------------------------------------------
  // Delivery
  // --------------------------------------------------------------------------

  a_d2_follows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> l2d_d2_valid == $past(
      l2p_t2_out, 2
  ))
  else $error("grf_l2_data: delivery not two cycles after t2");

  a_d2_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      l2d_d2_valid
  ) && (!l2d_d2_valid || !$isunknown(
      {l2d_d2_dest, l2d_d2_tag}
  )))
  else $error("grf_l2_data: delivery control unknown");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) l2p_t2_acc && l2p_t2_wr ##1 l2p_t2_acc &&
                  !l2p_t2_wr);
  c_fill_delivery :
  cover property (@(posedge clk) disable iff (!rst_n) l2p_t2_acc && l2p_t2_wr && l2p_t2_out);
  c_source_delivery :
  cover property (@(posedge clk) disable iff (!rst_n) !l2p_t2_acc && l2p_t2_out);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) l2d_d2_valid [* 4]);

endmodule

module grf_l2_data_group_sva #(
    parameter int WAYS   = 8,
    parameter int IDLE_W = 5,
    parameter int LIMIT  = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en_clkgate,
    input logic              force_on,
    input logic              wake_q,
    input logic [IDLE_W-1:0] idle_count,
    input logic [  WAYS-1:0] ce,
    input logic              gate_enable,
    input logic              gated
);

  a_ce_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ce))
  else $error("grf_l2_data_group: more than one way enabled");

  a_access_open :
  assert property (@(posedge clk) disable iff (!rst_n) |ce |-> gate_enable)
  else $error("grf_l2_data_group: access with the gate closed");

  a_gate_rule :
  assert property (@(posedge clk) disable iff (!rst_n) gated == (en_clkgate && !force_on && !wake_q &&
                                                                   idle_count == LIMIT))
  else $error("grf_l2_data_group: gate state breaks the idle rule");

  a_idle_range :
  assert property (@(posedge clk) disable iff (!rst_n) idle_count <= LIMIT)
  else $error("grf_l2_data_group: idle count %0d past %0d", idle_count, LIMIT);

  c_gated :
  cover property (@(posedge clk) disable iff (!rst_n) gated);
  c_woken :
  cover property (@(posedge clk) disable iff (!rst_n) gated ##1 !gated ##1 |ce);
  c_held_open :
  cover property (@(posedge clk) disable iff (!rst_n) idle_count == LIMIT && !gated);

endmodule

bind grf_l2_data grf_l2_data_sva #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W),
    .DEST_W (DEST_W),
    .TAG_W  (TAG_W)
) u_grf_l2_data_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .l2p_t1_group_use(l2p_t1_group_use),
    .l2p_t2_acc      (l2p_t2_acc),
    .l2p_t2_wr       (l2p_t2_wr),
    .l2p_t2_out      (l2p_t2_out),
    .l2p_t2_out_src  (l2p_t2_out_src),
    .t2_group        (t2_group),
    .l2d_d2_valid    (l2d_d2_valid),
    .l2d_d2_dest     (l2d_d2_dest),
    .l2d_d2_tag      (l2d_d2_tag),
    .l2d_group_gated (l2d_group_gated)
);

bind grf_l2_data_group grf_l2_data_group_sva #(
    .WAYS  (WAYS),
    .IDLE_W(IDLE_W),
    .LIMIT (IDLE_LIMIT_INT)
) u_grf_l2_data_group_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .en_clkgate (en_clkgate),
    .force_on   (force_on),
    .wake_q     (wake_q),
    .idle_count (idle_count),
    .ce         (ce),
    .gate_enable(gate_enable),
    .gated      (gated)
);
