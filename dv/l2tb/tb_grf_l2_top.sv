// ============================================================================
// tb_grf_l2_top.sv : testbench of grf_l2_top with LSU and home models
// ============================================================================

module tb_grf_l2_top;

  import tb_l2_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  tb_grf_l2_if bus (.clk(clk));

  // --------------------------------------------------------------------------
  // L2 and its port checker
  // --------------------------------------------------------------------------

  grf_l2_top u_dut (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .apb_psel          (bus.apb_psel),
      .apb_penable       (bus.apb_penable),
      .apb_pwrite        (bus.apb_pwrite),
      .apb_paddr         (bus.apb_paddr),
      .apb_pwdata        (bus.apb_pwdata),
      .apb_prdata        (bus.apb_prdata),
      .apb_pready        (bus.apb_pready),
      .apb_pslverr       (bus.apb_pslverr),
      .l2_irq            (bus.l2_irq),
      .l2_req_valid      (bus.l2_req_valid),
      .l2_req_opcode     (bus.l2_req_opcode),
      .l2_req_txn        (bus.l2_req_txn),
      .l2_req_addr       (bus.l2_req_addr),
      .home_req_credit   (bus.home_req_credit),
      .l2_rsp_valid      (bus.l2_rsp_valid),
      .l2_rsp_opcode     (bus.l2_rsp_opcode),
      .l2_rsp_resp       (bus.l2_rsp_resp),
      .l2_rsp_id         (bus.l2_rsp_id),
      .home_rsp_credit   (bus.home_rsp_credit),
      .l2_dat_valid      (bus.l2_dat_valid),
      .l2_dat_kind       (bus.l2_dat_kind),
      .l2_dat_id         (bus.l2_dat_id),
      .l2_dat_beat       (bus.l2_dat_beat),
      .l2_dat_data       (bus.l2_dat_data),
      .home_dat_credit   (bus.home_dat_credit),
      .home_snp_valid    (bus.home_snp_valid),
      .home_snp_opcode   (bus.home_snp_opcode),
      .home_snp_id       (bus.home_snp_id),
      .home_snp_addr     (bus.home_snp_addr),
      .l2_snp_credit     (bus.l2_snp_credit),
      .home_rspin_valid  (bus.home_rspin_valid),
      .home_rspin_opcode (bus.home_rspin_opcode),
      .home_rspin_txn    (bus.home_rspin_txn),
      .l2_rspin_credit   (bus.l2_rspin_credit),
      .home_dat_valid    (bus.home_dat_valid),
      .home_dat_txn      (bus.home_dat_txn),
      .home_dat_beat     (bus.home_dat_beat),
      .home_dat_grant    (bus.home_dat_grant),
      .home_dat_error    (bus.home_dat_error),
      .home_dat_data     (bus.home_dat_data),
      .l2_datin_credit   (bus.l2_datin_credit),
      .lsu_req_valid     (bus.lsu_req_valid),
      .lsu_req_opcode    (bus.lsu_req_opcode),
      .lsu_req_txn       (bus.lsu_req_txn),
      .lsu_req_addr      (bus.lsu_req_addr),
      .up_req_credit     (bus.up_req_credit),
      .lsu_rsp_valid     (bus.lsu_rsp_valid),
      .lsu_rsp_opcode    (bus.lsu_rsp_opcode),
      .lsu_rsp_resp      (bus.lsu_rsp_resp),
      .lsu_rsp_id        (bus.lsu_rsp_id),
      .up_rsp_credit     (bus.up_rsp_credit),
      .lsu_dat_valid     (bus.lsu_dat_valid),
      .lsu_dat_kind      (bus.lsu_dat_kind),
      .lsu_dat_id        (bus.lsu_dat_id),
      .lsu_dat_beat      (bus.lsu_dat_beat),
      .lsu_dat_data      (bus.lsu_dat_data),
      .up_dat_credit     (bus.up_dat_credit),
      .up_snp_valid      (bus.up_snp_valid),
      .up_snp_opcode     (bus.up_snp_opcode),
      .up_snp_id         (bus.up_snp_id),
      .up_snp_addr       (bus.up_snp_addr),
      .up_snp_mark       (bus.up_snp_mark),
      .up_snp_entry      (bus.up_snp_entry),
      .lsu_snp_credit    (bus.lsu_snp_credit),
      .up_rspin_valid    (bus.up_rspin_valid),
      .up_rspin_opcode   (bus.up_rspin_opcode),
      .up_rspin_txn      (bus.up_rspin_txn),
      .lsu_rspin_credit  (bus.lsu_rspin_credit),
      .up_dat_valid      (bus.up_dat_valid),
      .up_dat_txn        (bus.up_dat_txn),
      .up_dat_beat       (bus.up_dat_beat),
      .up_dat_grant      (bus.up_dat_grant),
      .up_dat_error      (bus.up_dat_error),
      .up_dat_data       (bus.up_dat_data),
      .lsu_datin_credit  (bus.lsu_datin_credit),
      .lsu_ent_req_valid (bus.lsu_ent_req_valid),
      .lsu_ent_req_idx   (bus.lsu_ent_req_idx),
      .lsu_ent_req_line  (bus.lsu_ent_req_line),
      .lsu_ent_req_store (bus.lsu_ent_req_store),
      .l2_ent_rsp_valid  (bus.l2_ent_rsp_valid),
      .l2_ent_rsp_idx    (bus.l2_ent_rsp_idx),
      .l2_ent_rsp_grant  (bus.l2_ent_rsp_grant),
      .lsu_ent_free_valid(bus.lsu_ent_free_valid),
      .lsu_ent_free_idx  (bus.lsu_ent_free_idx),
      .l2_resv_ok        (bus.l2_resv_ok)
  );

  tb_l2_port_check u_check (.bus(bus));

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  // Reset falls just after time 0, so that every flop sees its edge
  initial begin
    tb_l2_tests      env;
    longint unsigned seed;
    bus.rst_n = 1'b1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    #0.001;
    bus.rst_n = 1'b0;
    env = new(bus, seed);
    env.main();
  end

endmodule
