// ============================================================================
// tb_l2_port_check.sv : port rules of grf_l2_top
// ============================================================================

module tb_l2_port_check (
    tb_grf_l2_if bus
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  logic clk;
  logic rst_n;

  assign clk   = bus.clk;
  assign rst_n = bus.rst_n;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // The checks start after the first fall of rst_n, because a random start
  // state may hold the L2's synchronized reset low from time 0.
  logic reset_applied = 1'b0;
  logic in_reset;
  logic out_of_reset  = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // In reset while rst_n is low and until apb_pready first rises after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else if (bus.apb_pready === 1'b1) out_of_reset <= 1'b1;
  end

  assign in_reset = reset_applied && (!rst_n || !out_of_reset && bus.apb_pready !== 1'b1);

  wire [14:0] handshake_outputs = {
    bus.l2_req_valid,
    bus.l2_rsp_valid,
    bus.l2_dat_valid,
    bus.l2_snp_credit,
    bus.l2_rspin_credit,
    bus.l2_datin_credit,
    bus.up_req_credit,
    bus.up_rsp_credit,
    bus.up_dat_credit,
    bus.up_snp_valid,
    bus.up_rspin_valid,
    bus.up_dat_valid,
    bus.l2_ent_rsp_valid,
    bus.apb_pready,
    bus.l2_irq
  };

  a_reset_quiet :
  assert property (@(posedge clk) in_reset |-> handshake_outputs == '0)
  else $error("grf_l2_top %m: a valid, credit or ready output is high in reset: %b", handshake_outputs);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> !$isunknown(handshake_outputs))
  else $error("grf_l2_top %m: unknown control output %b", handshake_outputs);

  a_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> bus.apb_pready)
  else $error("grf_l2_top %m: apb_pready fell outside reset");

  // --------------------------------------------------------------------------
  // Home side
  // --------------------------------------------------------------------------

  a_req_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.l2_req_valid |->
      !$isunknown({bus.l2_req_opcode, bus.l2_req_txn, bus.l2_req_addr}) && bus.l2_req_opcode != 2'd3 &&
      bus.l2_req_txn[3] == (bus.l2_req_opcode == GRF_REQ_WRITEBACK))
  else $error("grf_l2_top %m: bad REQ flit opcode %0d txn %0d", bus.l2_req_opcode, bus.l2_req_txn);

  a_rsp_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.l2_rsp_valid |->
      !$isunknown({bus.l2_rsp_opcode, bus.l2_rsp_resp, bus.l2_rsp_id}) &&
      (bus.l2_rsp_opcode == GRF_RSP_COMPACK ? bus.l2_rsp_id < GRF_L2_MSHR_ENTRIES :
       bus.l2_rsp_resp <= GRF_SNPRESP_I_WB))
  else $error("grf_l2_top %m: bad RSP-out flit opcode %0d resp %0d id %0d", bus.l2_rsp_opcode, bus.l2_rsp_resp,
              bus.l2_rsp_id);

  a_dat_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.l2_dat_valid |->
      !$isunknown({bus.l2_dat_kind, bus.l2_dat_id, bus.l2_dat_beat, bus.l2_dat_data}) &&
      (bus.l2_dat_kind == GRF_DAT_SNP || bus.l2_dat_id inside {[8 : 15]}))
  else $error("grf_l2_top %m: bad DAT-out beat kind %0d id %0d", bus.l2_dat_kind, bus.l2_dat_id);

  // --------------------------------------------------------------------------
  // LSU side
  // --------------------------------------------------------------------------

  a_snp_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.up_snp_valid |->
      !$isunknown({bus.up_snp_opcode, bus.up_snp_id, bus.up_snp_addr, bus.up_snp_mark}) &&
      bus.up_snp_id[5:4] != 2'd3 &&
      bus.up_snp_mark == (bus.up_snp_id[5:4] == GRF_L2_USNP_MARKED) &&
      (!bus.up_snp_mark || bus.up_snp_id[3:0] == bus.up_snp_entry) &&
      (bus.up_snp_id[5:4] != GRF_L2_USNP_RECALL || bus.up_snp_opcode == GRF_SNP_UNIQUE))
  else $error("grf_l2_top %m: bad snoop to the LSU id %0d mark %0d entry %0d", bus.up_snp_id, bus.up_snp_mark,
              bus.up_snp_entry);

  a_fill_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.up_dat_valid |->
      !$isunknown({bus.up_dat_txn, bus.up_dat_beat, bus.up_dat_grant, bus.up_dat_error, bus.up_dat_data}) &&
      bus.up_dat_txn < GRF_MSHR_ENTRIES &&
      (bus.up_dat_error ? bus.up_dat_data == '0 : bus.up_dat_grant inside {GRF_GRANT_S, GRF_GRANT_E}))
  else $error("grf_l2_top %m: bad fill beat txn %0d grant %0d error %0d", bus.up_dat_txn, bus.up_dat_grant,
              bus.up_dat_error);

  a_wback_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.up_rspin_valid |->
      bus.up_rspin_opcode == GRF_RSPIN_WBACK && bus.up_rspin_txn[3])
  else $error("grf_l2_top %m: bad WbAck txn %0d", bus.up_rspin_txn);

  a_ent_rsp :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.l2_ent_rsp_valid |->
      !$isunknown({bus.l2_ent_rsp_idx, bus.l2_ent_rsp_grant}))
  else $error("grf_l2_top %m: unknown entry answer fields");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  c_marked_snoop :
  cover property (@(posedge clk) disable iff (!out_of_reset) bus.up_snp_valid && bus.up_snp_mark);

  c_recall :
  cover property (@(posedge clk) disable iff (!out_of_reset)
      bus.up_snp_valid && bus.up_snp_id[5:4] == GRF_L2_USNP_RECALL);

  c_resv_low :
  cover property (@(posedge clk) disable iff (!out_of_reset) !bus.l2_resv_ok);

  c_fill_error :
  cover property (@(posedge clk) disable iff (!out_of_reset) bus.up_dat_valid && bus.up_dat_error);

  c_hit_stream :
  cover property (@(posedge clk) disable iff (!out_of_reset) bus.up_dat_valid [* 4]);

endmodule
