// ============================================================================
// tb_grf_cluster.sv
// Cluster testbench: grf_cluster instances, home, devices and cores
// ============================================================================

module tb_grf_cluster;

  import tb_cl_pkg::*;

`ifdef TB_NCORES
  localparam int NCORES = `TB_NCORES;
`else
  localparam int NCORES = 2;
`endif

  // Clusters in use, at most NCORES. A shared build elaborates four and
  // holds the ones above +units in reset, out of the home and the trace.
  int units = NCORES;

  logic             clk;
  virtual tb_grf_if vif_table   [NCORES];
  virtual tb_grf_if l2_vif_table[NCORES];

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // The checkers sample at the rising edge, all with one cycle number
  always @(negedge clk) tb_cl_probe_pkg::cycle++;

  // The home side of each cluster takes the place of the LSU's coherence
  // port in the bundle, so the home model and the port checker of the
  // top-level testbench drive and watch it unchanged. The second bundle
  // carries the L2's APB port and interrupt only.
  tb_grf_if bus  [NCORES] (.clk(clk));
  tb_grf_if l2bus[NCORES] (.clk(clk));

  // --------------------------------------------------------------------------
  // Clusters and their port checkers
  // --------------------------------------------------------------------------

  for (genvar i = 0; i < NCORES; i++) begin : g_unit
    grf_cluster u_dut (
        .clk                      (clk),
        .rst_n                    (bus[i].rst_n),
        .lsu_core_ready           (bus[i].lsu_core_ready),
        .core_ld_alloc_valid      (bus[i].core_ld_alloc_valid),
        .core_ld_alloc_rob        (bus[i].core_ld_alloc_rob),
        .core_st_alloc_valid      (bus[i].core_st_alloc_valid),
        .core_st_alloc_rob        (bus[i].core_st_alloc_rob),
        .core_st_alloc_type       (bus[i].core_st_alloc_type),
        .core_st_alloc_pos        (bus[i].core_st_alloc_pos),
        .core_st_alloc_amo_op     (bus[i].core_st_alloc_amo_op),
        .core_st_alloc_aq         (bus[i].core_st_alloc_aq),
        .core_st_alloc_rl         (bus[i].core_st_alloc_rl),
        .core_st_alloc_fence_pred (bus[i].core_st_alloc_fence_pred),
        .core_st_alloc_fence_succ (bus[i].core_st_alloc_fence_succ),
        .core_st_alloc_fence_tso  (bus[i].core_st_alloc_fence_tso),
        .lsu_lq_free              (bus[i].lsu_lq_free),
        .lsu_lq_tail              (bus[i].lsu_lq_tail),
        .lsu_sq_free              (bus[i].lsu_sq_free),
        .lsu_sq_tail              (bus[i].lsu_sq_tail),
        .lsu_ssn_next             (bus[i].lsu_ssn_next),
        .core_ld_issue_valid      (bus[i].core_ld_issue_valid),
        .core_ld_issue_lq_idx     (bus[i].core_ld_issue_lq_idx),
        .core_ld_issue_addr       (bus[i].core_ld_issue_addr),
        .core_ld_issue_size       (bus[i].core_ld_issue_size),
        .core_ld_issue_signed     (bus[i].core_ld_issue_signed),
        .core_ld_issue_device     (bus[i].core_ld_issue_device),
        .core_st_issue_valid      (bus[i].core_st_issue_valid),
        .core_st_issue_sq_idx     (bus[i].core_st_issue_sq_idx),
        .core_st_issue_addr       (bus[i].core_st_issue_addr),
        .core_st_issue_size       (bus[i].core_st_issue_size),
        .core_st_issue_data       (bus[i].core_st_issue_data),
        .core_st_issue_device     (bus[i].core_st_issue_device),
        .lsu_ld_data_valid        (bus[i].lsu_ld_data_valid),
        .lsu_ld_data_rob          (bus[i].lsu_ld_data_rob),
        .lsu_ld_data_lq_idx       (bus[i].lsu_ld_data_lq_idx),
        .lsu_ld_data              (bus[i].lsu_ld_data),
        .lsu_ld_cpl_valid         (bus[i].lsu_ld_cpl_valid),
        .lsu_ld_cpl_rob           (bus[i].lsu_ld_cpl_rob),
        .lsu_ld_cpl_exc           (bus[i].lsu_ld_cpl_exc),
        .lsu_st_cpl_valid         (bus[i].lsu_st_cpl_valid),
        .lsu_st_cpl_rob           (bus[i].lsu_st_cpl_rob),
        .lsu_st_cpl_exc           (bus[i].lsu_st_cpl_exc),
        .lsu_st_cpl_data          (bus[i].lsu_st_cpl_data),
        .core_retire_ld           (bus[i].core_retire_ld),
        .core_retire_st           (bus[i].core_retire_st),
        .core_rob_head            (bus[i].core_rob_head),
        .core_flush_valid         (bus[i].core_flush_valid),
        .core_flush_rob           (bus[i].core_flush_rob),
        .lsu_squash_valid         (bus[i].lsu_squash_valid),
        .lsu_squash_rob           (bus[i].lsu_squash_rob),
        .l2_req_valid             (bus[i].lsu_req_valid),
        .l2_req_opcode            (bus[i].lsu_req_opcode),
        .l2_req_txn               (bus[i].lsu_req_txn),
        .l2_req_addr              (bus[i].lsu_req_addr),
        .home_req_credit          (bus[i].home_req_credit),
        .l2_rsp_valid             (bus[i].lsu_rsp_valid),
        .l2_rsp_opcode            (bus[i].lsu_rsp_opcode),
        .l2_rsp_resp              (bus[i].lsu_rsp_resp),
        .l2_rsp_id                (bus[i].lsu_rsp_id),
        .home_rsp_credit          (bus[i].home_rsp_credit),
        .l2_dat_valid             (bus[i].lsu_dat_valid),
        .l2_dat_kind              (bus[i].lsu_dat_kind),
        .l2_dat_id                (bus[i].lsu_dat_id),
        .l2_dat_beat              (bus[i].lsu_dat_beat),
        .l2_dat_data              (bus[i].lsu_dat_data),
        .home_dat_credit          (bus[i].home_dat_credit),
        .home_snp_valid           (bus[i].home_snp_valid),
        .home_snp_opcode          (bus[i].home_snp_opcode),
        .home_snp_id              (bus[i].home_snp_id),
        .home_snp_addr            (bus[i].home_snp_addr),
        .l2_snp_credit            (bus[i].lsu_snp_credit),
        .home_rspin_valid         (bus[i].home_rspin_valid),
        .home_rspin_opcode        (bus[i].home_rspin_opcode),
        .home_rspin_txn           (bus[i].home_rspin_txn),
        .l2_rspin_credit          (bus[i].lsu_rspin_credit),
        .home_dat_valid           (bus[i].home_dat_valid),
        .home_dat_txn             (bus[i].home_dat_txn),
        .home_dat_beat            (bus[i].home_dat_beat),
        .home_dat_grant           (bus[i].home_dat_grant),
        .home_dat_error           (bus[i].home_dat_error),
        .home_dat_data            (bus[i].home_dat_data),
        .l2_datin_credit          (bus[i].lsu_datin_credit),
        .m_axi_awid               (bus[i].m_axi_awid),
        .m_axi_awaddr             (bus[i].m_axi_awaddr),
        .m_axi_awlen              (bus[i].m_axi_awlen),
        .m_axi_awsize             (bus[i].m_axi_awsize),
        .m_axi_awburst            (bus[i].m_axi_awburst),
        .m_axi_awlock             (bus[i].m_axi_awlock),
        .m_axi_awcache            (bus[i].m_axi_awcache),
        .m_axi_awprot             (bus[i].m_axi_awprot),
        .m_axi_awqos              (bus[i].m_axi_awqos),
        .m_axi_awvalid            (bus[i].m_axi_awvalid),
        .m_axi_awready            (bus[i].m_axi_awready),
        .m_axi_wdata              (bus[i].m_axi_wdata),
        .m_axi_wstrb              (bus[i].m_axi_wstrb),
        .m_axi_wlast              (bus[i].m_axi_wlast),
        .m_axi_wvalid             (bus[i].m_axi_wvalid),
        .m_axi_wready             (bus[i].m_axi_wready),
        .m_axi_bid                (bus[i].m_axi_bid),
        .m_axi_bresp              (bus[i].m_axi_bresp),
        .m_axi_bvalid             (bus[i].m_axi_bvalid),
        .m_axi_bready             (bus[i].m_axi_bready),
        .m_axi_arid               (bus[i].m_axi_arid),
        .m_axi_araddr             (bus[i].m_axi_araddr),
        .m_axi_arlen              (bus[i].m_axi_arlen),
        .m_axi_arsize             (bus[i].m_axi_arsize),
        .m_axi_arburst            (bus[i].m_axi_arburst),
        .m_axi_arlock             (bus[i].m_axi_arlock),
        .m_axi_arcache            (bus[i].m_axi_arcache),
        .m_axi_arprot             (bus[i].m_axi_arprot),
        .m_axi_arqos              (bus[i].m_axi_arqos),
        .m_axi_arvalid            (bus[i].m_axi_arvalid),
        .m_axi_arready            (bus[i].m_axi_arready),
        .m_axi_rid                (bus[i].m_axi_rid),
        .m_axi_rdata              (bus[i].m_axi_rdata),
        .m_axi_rresp              (bus[i].m_axi_rresp),
        .m_axi_rlast              (bus[i].m_axi_rlast),
        .m_axi_rvalid             (bus[i].m_axi_rvalid),
        .m_axi_rready             (bus[i].m_axi_rready),
        .apb_psel                 (bus[i].apb_psel),
        .apb_penable              (bus[i].apb_penable),
        .apb_pwrite               (bus[i].apb_pwrite),
        .apb_paddr                (bus[i].apb_paddr),
        .apb_pwdata               (bus[i].apb_pwdata),
        .apb_prdata               (bus[i].apb_prdata),
        .apb_pready               (bus[i].apb_pready),
        .apb_pslverr              (bus[i].apb_pslverr),
        .lsu_irq                  (bus[i].lsu_irq),
        .l2_apb_psel              (l2bus[i].apb_psel),
        .l2_apb_penable           (l2bus[i].apb_penable),
        .l2_apb_pwrite            (l2bus[i].apb_pwrite),
        .l2_apb_paddr             (l2bus[i].apb_paddr),
        .l2_apb_pwdata            (l2bus[i].apb_pwdata),
        .l2_apb_prdata            (l2bus[i].apb_prdata),
        .l2_apb_pready            (l2bus[i].apb_pready),
        .l2_apb_pslverr           (l2bus[i].apb_pslverr),
        .l2_irq                   (l2bus[i].lsu_irq)
    );

    tb_grf_port_check u_check (.bus(bus[i]));

    // Reset falls just after time 0, so that every flop sees its edge
    initial begin
      bus[i].rst_n    = 1'b1;
      l2bus[i].rst_n  = 1'b1;
      vif_table[i]    = bus[i];
      l2_vif_table[i] = l2bus[i];
    end
  end

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  initial begin
    tb_cl_tests      env;
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("units=%d", units) && (units < 1 || units > NCORES)) begin
      $fatal(1, "tb: +units=%0d, the build has %0d clusters", units, NCORES);
    end
    #0.001;
    for (int c = units; c < NCORES; c++) vif_table[c].rst_n = 1'b0;
    env = new(units, seed);
    foreach (env.vifs[c]) begin
      env.vifs[c]    = vif_table[c];
      env.l2_vifs[c] = l2_vif_table[c];
    end
    env.build();
    env.main();
  end

endmodule
