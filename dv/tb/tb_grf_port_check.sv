// ============================================================================
// tb_grf_port_check.sv
// Port rules of one grf_top instance
// ============================================================================

module tb_grf_port_check (
    tb_grf_if bus
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  logic clk;
  logic rst_n;
  logic out_of_reset = 1'b0;

  assign clk   = bus.clk;
  assign rst_n = bus.rst_n;

  // High from the second cycle after reset release, so that checks of
  // registered outputs never see the cycle of the release itself. It starts
  // low because the fall of rst_n just after time 0 is not always seen as an
  // edge from a random start state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // The reset checks start one cycle after the first fall of rst_n. A random
  // start state can leave the unit's synchronized reset low from time 0, and
  // a simulated flop with an asynchronous reset then sees no falling edge and
  // is cleared only by the first clock edge. Later resets are checked from
  // their first edge.
  logic reset_applied = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  `include "tb_grf_controls.svh"

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> handshake_outputs == '0)
  else
    $error("grf_top %m: a valid, ready or credit output is high in reset: %b", handshake_outputs);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!out_of_reset) !$isunknown(
      control_outputs
  ))
  else $error("grf_top %m: unknown control output %b", control_outputs);

  a_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && $past(
      bus.lsu_core_ready
  ) |-> bus.lsu_core_ready)
  else $error("grf_top %m: lsu_core_ready fell outside reset");

  // --------------------------------------------------------------------------
  // Core port
  // --------------------------------------------------------------------------

  a_counts :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    bus.lsu_lq_free <= GRF_LQ_ENTRIES && bus.lsu_sq_free <= GRF_SQ_ENTRIES &&
    bus.lsu_lq_tail < GRF_LQ_ENTRIES && bus.lsu_sq_tail < GRF_SQ_ENTRIES)
  else $error("grf_top %m: free count or tail out of range");

  a_ld_data_known :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    (bus.lsu_ld_data_valid[0] |-> !$isunknown(
      {bus.lsu_ld_data_rob[7:0], bus.lsu_ld_data_lq_idx[4:0], bus.lsu_ld_data[63:0]}
  )) and(bus.lsu_ld_data_valid[1] |-> !$isunknown(
      {bus.lsu_ld_data_rob[15:8], bus.lsu_ld_data_lq_idx[9:5], bus.lsu_ld_data[127:64]}
  )))
  else $error("grf_top %m: unknown load data fields");

  a_cpl_known :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    (bus.lsu_ld_cpl_valid[0] |-> !$isunknown(
      {bus.lsu_ld_cpl_rob[7:0], bus.lsu_ld_cpl_exc[1:0]}
  )) and(bus.lsu_ld_cpl_valid[1] |-> !$isunknown(
      {bus.lsu_ld_cpl_rob[15:8], bus.lsu_ld_cpl_exc[3:2]}
  )) and(bus.lsu_st_cpl_valid |-> !$isunknown(
      {bus.lsu_st_cpl_rob, bus.lsu_st_cpl_exc, bus.lsu_st_cpl_data}
  )) and(bus.lsu_squash_valid |-> !$isunknown(
      bus.lsu_squash_rob
  )))
  else $error("grf_top %m: unknown completion fields");

  // The Verilator build applied the disable condition late at the first
  // clock edge, so out_of_reset is also the antecedent, and the three rules
  // are one expression.
  a_exc_code :
  assert property (@(posedge clk) disable iff (!out_of_reset) out_of_reset |->
      !(bus.lsu_ld_cpl_valid[0] && bus.lsu_ld_cpl_exc[1:0] == 2'd3) &&
      !(bus.lsu_ld_cpl_valid[1] && bus.lsu_ld_cpl_exc[3:2] == 2'd3) &&
      !(bus.lsu_st_cpl_valid && bus.lsu_st_cpl_exc == 2'd3))
  else $error("grf_top %m: exception code 3 is not defined");

  // --------------------------------------------------------------------------
  // Coherence channels
  // --------------------------------------------------------------------------

  a_req_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.lsu_req_valid |-> !$isunknown(
      {bus.lsu_req_opcode, bus.lsu_req_txn, bus.lsu_req_addr}
  ) && bus.lsu_req_opcode != 2'd3 &&
      bus.lsu_req_txn[3] == (bus.lsu_req_opcode == GRF_REQ_WRITEBACK))
  else $error("grf_top %m: bad REQ flit opcode %0d txn %0d", bus.lsu_req_opcode, bus.lsu_req_txn);

  a_rsp_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.lsu_rsp_valid |-> !$isunknown(
      {bus.lsu_rsp_opcode, bus.lsu_rsp_resp, bus.lsu_rsp_id}
  ) && (bus.lsu_rsp_opcode == GRF_RSP_COMPACK || bus.lsu_rsp_resp <= GRF_SNPRESP_I_WB))
  else $error("grf_top %m: bad RSP flit");

  a_dat_flit :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.lsu_dat_valid |-> !$isunknown(
      {bus.lsu_dat_kind, bus.lsu_dat_id, bus.lsu_dat_beat, bus.lsu_dat_data}
  ))
  else $error("grf_top %m: unknown DAT beat fields");

  // --------------------------------------------------------------------------
  // AXI4 master
  // --------------------------------------------------------------------------

  wire [68:0] aw_payload = {
    bus.m_axi_awid,
    bus.m_axi_awaddr,
    bus.m_axi_awlen,
    bus.m_axi_awsize,
    bus.m_axi_awburst,
    bus.m_axi_awlock,
    bus.m_axi_awcache,
    bus.m_axi_awprot
  };
  wire [68:0] ar_payload = {
    bus.m_axi_arid,
    bus.m_axi_araddr,
    bus.m_axi_arlen,
    bus.m_axi_arsize,
    bus.m_axi_arburst,
    bus.m_axi_arlock,
    bus.m_axi_arcache,
    bus.m_axi_arprot
  };
  wire [72:0] w_payload = {bus.m_axi_wdata, bus.m_axi_wstrb, bus.m_axi_wlast};

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    bus.m_axi_awvalid && !bus.m_axi_awready |=> bus.m_axi_awvalid && $stable(
      aw_payload
  ))
  else $error("grf_top %m: AW valid or payload changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    bus.m_axi_wvalid && !bus.m_axi_wready |=> bus.m_axi_wvalid && $stable(
      w_payload
  ))
  else $error("grf_top %m: W valid or payload changed before WREADY");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    bus.m_axi_arvalid && !bus.m_axi_arready |=> bus.m_axi_arvalid && $stable(
      ar_payload
  ))
  else $error("grf_top %m: AR valid or payload changed before ARREADY");

  a_aw_single :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.m_axi_awvalid |-> !$isunknown(
      aw_payload
  ) && bus.m_axi_awlen == 0 && bus.m_axi_awsize <= 3)
  else $error("grf_top %m: AW burst is not a single beat of at most 8 bytes");

  a_ar_single :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.m_axi_arvalid |-> !$isunknown(
      ar_payload
  ) && bus.m_axi_arlen == 0 && bus.m_axi_arsize <= 3)
  else $error("grf_top %m: AR burst is not a single beat of at most 8 bytes");

  a_w_last :
  assert property (@(posedge clk) disable iff (!out_of_reset) bus.m_axi_wvalid |-> !$isunknown(
      w_payload
  ) && bus.m_axi_wlast)
  else $error("grf_top %m: W beat without WLAST");

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------

  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    bus.apb_psel && bus.apb_penable |-> bus.apb_pready && !$isunknown(
      {bus.apb_prdata, bus.apb_pslverr}
  ))
  else $error("grf_top %m: APB access phase with wait state or unknown read data");

  // --------------------------------------------------------------------------
  // Credit counts and the first ready cycle
  // --------------------------------------------------------------------------

  localparam int CREDIT_W = 8;

  logic [CREDIT_W-1:0] req_credits;
  logic [CREDIT_W-1:0] rsp_credits;
  logic [CREDIT_W-1:0] dat_credits;
  logic [CREDIT_W-1:0] snp_credits;
  logic                ready_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credits <= CREDIT_W'(GRF_REQ_CREDITS);
      rsp_credits <= CREDIT_W'(GRF_RSP_CREDITS);
      dat_credits <= CREDIT_W'(GRF_DAT_CREDITS);
      snp_credits <= CREDIT_W'(GRF_SNP_CREDITS);
      ready_last  <= 1'b0;
    end else begin
      req_credits <= req_credits + CREDIT_W'(bus.home_req_credit) - CREDIT_W'(bus.lsu_req_valid);
      rsp_credits <= rsp_credits + CREDIT_W'(bus.home_rsp_credit) - CREDIT_W'(bus.lsu_rsp_valid);
      dat_credits <= dat_credits + CREDIT_W'(bus.home_dat_credit) - CREDIT_W'(bus.lsu_dat_valid);
      snp_credits <= snp_credits + CREDIT_W'(bus.lsu_snp_credit) - CREDIT_W'(bus.home_snp_valid);
      ready_last  <= bus.lsu_core_ready;
    end
  end

  // --------------------------------------------------------------------------
  // Cover points of the test plan
  // --------------------------------------------------------------------------

  wire first_ready = bus.lsu_core_ready && !ready_last;
  wire snoop_resp  = bus.lsu_rsp_valid && bus.lsu_rsp_opcode == GRF_RSP_SNPRESP;
  wire apb_read    = bus.apb_psel && bus.apb_penable && !bus.apb_pwrite;

  // Allocation, issue and retirement
  alloc_two_loads :
  cover property (@(posedge clk) disable iff (!rst_n) bus.core_ld_alloc_valid == 2'b11);
  alloc_store_pos0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.core_ld_alloc_valid != 0 && bus.core_st_alloc_valid && bus.core_st_alloc_pos == 2'd0);
  alloc_store_pos1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.core_ld_alloc_valid != 0 && bus.core_st_alloc_valid && bus.core_st_alloc_pos == 2'd1);
  alloc_store_pos2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.core_ld_alloc_valid != 0 && bus.core_st_alloc_valid && bus.core_st_alloc_pos == 2'd2);
  issue_two_loads :
  cover property (@(posedge clk) disable iff (!rst_n) bus.core_ld_issue_valid == 2'b11);
  issue_loads_and_store :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.core_ld_issue_valid != 0 && bus.core_st_issue_valid);
  retire_two_loads_and_store :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.core_retire_ld == 2'b11 && bus.core_retire_st);
  flush :
  cover property (@(posedge clk) disable iff (!rst_n) bus.core_flush_valid);
  squash :
  cover property (@(posedge clk) disable iff (!rst_n) bus.lsu_squash_valid);
  lq_full :
  cover property (@(posedge clk) disable iff (!out_of_reset) bus.lsu_lq_free == 0);
  sq_full :
  cover property (@(posedge clk) disable iff (!out_of_reset) bus.lsu_sq_free == 0);

  // Coherence channels
  snoop_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.home_snp_valid && bus.home_snp_opcode == GRF_SNP_SHARED);
  snoop_unique :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.home_snp_valid && bus.home_snp_opcode == GRF_SNP_UNIQUE);
  snoop_resp_0 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_resp && bus.lsu_rsp_resp == 3'd0);
  snoop_resp_1 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_resp && bus.lsu_rsp_resp == 3'd1);
  snoop_resp_2 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_resp && bus.lsu_rsp_resp == 3'd2);
  snoop_resp_3 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_resp && bus.lsu_rsp_resp == 3'd3);
  snoop_resp_4 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_resp && bus.lsu_rsp_resp == 3'd4);
  req_opcode_0 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.lsu_req_valid && bus.lsu_req_opcode == 2'd0);
  req_opcode_1 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.lsu_req_valid && bus.lsu_req_opcode == 2'd1);
  req_opcode_2 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.lsu_req_valid && bus.lsu_req_opcode == 2'd2);
  fill_grant_1 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_dat_valid && bus.home_dat_grant == 2'd1);
  fill_grant_2 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_dat_valid && bus.home_dat_grant == 2'd2);
  fill_grant_3 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_dat_valid && bus.home_dat_grant == 2'd3);
  fill_error :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_dat_valid && bus.home_dat_error);
  req_credits_empty :
  cover property (@(posedge clk) disable iff (!out_of_reset) req_credits == 0);
  rsp_credits_empty :
  cover property (@(posedge clk) disable iff (!out_of_reset) rsp_credits == 0);
  dat_credits_empty :
  cover property (@(posedge clk) disable iff (!out_of_reset) dat_credits == 0);
  snp_credits_empty :
  cover property (@(posedge clk) disable iff (!out_of_reset) snp_credits == 0);

  // Starvation is the home model's own state, shown on the bundle
  starve_channel_0 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_starving[0]);
  starve_channel_1 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_starving[1]);
  starve_channel_2 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_starving[2]);
  starve_channel_3 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_starving[3]);
  starve_channel_4 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_starving[4]);
  starve_channel_5 :
  cover property (@(posedge clk) disable iff (!rst_n) bus.home_starving[5]);
  starve_all :
  cover property (@(posedge clk) disable iff (!rst_n) &bus.home_starving);

  // Devices and registers
  axi_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.m_axi_rvalid && bus.m_axi_rready && bus.m_axi_rresp != 2'd0);
  axi_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    bus.m_axi_bvalid && bus.m_axi_bready && bus.m_axi_bresp != 2'd0);
  mode_change_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && bus.apb_paddr == GRF_REG_MODE_STAT && bus.apb_prdata[4]);
  first_cycle_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
    first_ready && (bus.core_ld_alloc_valid != 0 || bus.core_st_alloc_valid));
  first_cycle_apb :
  cover property (@(posedge clk) disable iff (!rst_n)
    first_ready && bus.apb_psel && !bus.apb_penable);

  // Others
  both_load_results :
  cover property (@(posedge clk) disable iff (!out_of_reset) bus.lsu_ld_data_valid == 2'b11);
  irq :
  cover property (@(posedge clk) disable iff (!out_of_reset) bus.lsu_irq);

endmodule
