// ============================================================================
// tb_gate_reset.sv
// Reset of the grf_top netlist from unknown state
// ============================================================================

module tb_gate_reset;

  localparam int RESET_CYCLES = 16;
  localparam int QUIET_FROM   = 4;
  localparam int READY_WITHIN = 16;
  localparam int CHECK_CYCLES = 64;

  logic clk;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  tb_grf_if bus (.clk(clk));

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  grf_top u_dut (
      .clk                     (clk),
      .rst_n                   (bus.rst_n),
      .lsu_core_ready          (bus.lsu_core_ready),
      .core_ld_alloc_valid     (bus.core_ld_alloc_valid),
      .core_ld_alloc_rob       (bus.core_ld_alloc_rob),
      .core_st_alloc_valid     (bus.core_st_alloc_valid),
      .core_st_alloc_rob       (bus.core_st_alloc_rob),
      .core_st_alloc_type      (bus.core_st_alloc_type),
      .core_st_alloc_pos       (bus.core_st_alloc_pos),
      .core_st_alloc_amo_op    (bus.core_st_alloc_amo_op),
      .core_st_alloc_aq        (bus.core_st_alloc_aq),
      .core_st_alloc_rl        (bus.core_st_alloc_rl),
      .core_st_alloc_fence_pred(bus.core_st_alloc_fence_pred),
      .core_st_alloc_fence_succ(bus.core_st_alloc_fence_succ),
      .core_st_alloc_fence_tso (bus.core_st_alloc_fence_tso),
      .lsu_lq_free             (bus.lsu_lq_free),
      .lsu_lq_tail             (bus.lsu_lq_tail),
      .lsu_sq_free             (bus.lsu_sq_free),
      .lsu_sq_tail             (bus.lsu_sq_tail),
      .lsu_ssn_next            (bus.lsu_ssn_next),
      .core_ld_issue_valid     (bus.core_ld_issue_valid),
      .core_ld_issue_lq_idx    (bus.core_ld_issue_lq_idx),
      .core_ld_issue_addr      (bus.core_ld_issue_addr),
      .core_ld_issue_size      (bus.core_ld_issue_size),
      .core_ld_issue_signed    (bus.core_ld_issue_signed),
      .core_ld_issue_device    (bus.core_ld_issue_device),
      .core_st_issue_valid     (bus.core_st_issue_valid),
      .core_st_issue_sq_idx    (bus.core_st_issue_sq_idx),
      .core_st_issue_addr      (bus.core_st_issue_addr),
      .core_st_issue_size      (bus.core_st_issue_size),
      .core_st_issue_data      (bus.core_st_issue_data),
      .core_st_issue_device    (bus.core_st_issue_device),
      .lsu_ld_data_valid       (bus.lsu_ld_data_valid),
      .lsu_ld_data_rob         (bus.lsu_ld_data_rob),
      .lsu_ld_data_lq_idx      (bus.lsu_ld_data_lq_idx),
      .lsu_ld_data             (bus.lsu_ld_data),
      .lsu_ld_cpl_valid        (bus.lsu_ld_cpl_valid),
      .lsu_ld_cpl_rob          (bus.lsu_ld_cpl_rob),
      .lsu_ld_cpl_exc          (bus.lsu_ld_cpl_exc),
      .lsu_st_cpl_valid        (bus.lsu_st_cpl_valid),
      .lsu_st_cpl_rob          (bus.lsu_st_cpl_rob),
      .lsu_st_cpl_exc          (bus.lsu_st_cpl_exc),
      .lsu_st_cpl_data         (bus.lsu_st_cpl_data),
      .core_retire_ld          (bus.core_retire_ld),
      .core_retire_st          (bus.core_retire_st),
      .core_rob_head           (bus.core_rob_head),
      .core_flush_valid        (bus.core_flush_valid),
      .core_flush_rob          (bus.core_flush_rob),
      .lsu_squash_valid        (bus.lsu_squash_valid),
      .lsu_squash_rob          (bus.lsu_squash_rob),
      .lsu_req_valid           (bus.lsu_req_valid),
      .lsu_req_opcode          (bus.lsu_req_opcode),
      .lsu_req_txn             (bus.lsu_req_txn),
      .lsu_req_addr            (bus.lsu_req_addr),
      .home_req_credit         (bus.home_req_credit),
      .lsu_rsp_valid           (bus.lsu_rsp_valid),
      .lsu_rsp_opcode          (bus.lsu_rsp_opcode),
      .lsu_rsp_resp            (bus.lsu_rsp_resp),
      .lsu_rsp_id              (bus.lsu_rsp_id),
      .home_rsp_credit         (bus.home_rsp_credit),
      .lsu_dat_valid           (bus.lsu_dat_valid),
      .lsu_dat_kind            (bus.lsu_dat_kind),
      .lsu_dat_id              (bus.lsu_dat_id),
      .lsu_dat_beat            (bus.lsu_dat_beat),
      .lsu_dat_data            (bus.lsu_dat_data),
      .home_dat_credit         (bus.home_dat_credit),
      .home_snp_valid          (bus.home_snp_valid),
      .home_snp_opcode         (bus.home_snp_opcode),
      .home_snp_id             (bus.home_snp_id),
      .home_snp_addr           (bus.home_snp_addr),
      .lsu_snp_credit          (bus.lsu_snp_credit),
      .home_rspin_valid        (bus.home_rspin_valid),
      .home_rspin_opcode       (bus.home_rspin_opcode),
      .home_rspin_txn          (bus.home_rspin_txn),
      .lsu_rspin_credit        (bus.lsu_rspin_credit),
      .home_dat_valid          (bus.home_dat_valid),
      .home_dat_txn            (bus.home_dat_txn),
      .home_dat_beat           (bus.home_dat_beat),
      .home_dat_grant          (bus.home_dat_grant),
      .home_dat_error          (bus.home_dat_error),
      .home_dat_data           (bus.home_dat_data),
      .lsu_datin_credit        (bus.lsu_datin_credit),
      .m_axi_awid              (bus.m_axi_awid),
      .m_axi_awaddr            (bus.m_axi_awaddr),
      .m_axi_awlen             (bus.m_axi_awlen),
      .m_axi_awsize            (bus.m_axi_awsize),
      .m_axi_awburst           (bus.m_axi_awburst),
      .m_axi_awlock            (bus.m_axi_awlock),
      .m_axi_awcache           (bus.m_axi_awcache),
      .m_axi_awprot            (bus.m_axi_awprot),
      .m_axi_awqos             (bus.m_axi_awqos),
      .m_axi_awvalid           (bus.m_axi_awvalid),
      .m_axi_awready           (bus.m_axi_awready),
      .m_axi_wdata             (bus.m_axi_wdata),
      .m_axi_wstrb             (bus.m_axi_wstrb),
      .m_axi_wlast             (bus.m_axi_wlast),
      .m_axi_wvalid            (bus.m_axi_wvalid),
      .m_axi_wready            (bus.m_axi_wready),
      .m_axi_bid               (bus.m_axi_bid),
      .m_axi_bresp             (bus.m_axi_bresp),
      .m_axi_bvalid            (bus.m_axi_bvalid),
      .m_axi_bready            (bus.m_axi_bready),
      .m_axi_arid              (bus.m_axi_arid),
      .m_axi_araddr            (bus.m_axi_araddr),
      .m_axi_arlen             (bus.m_axi_arlen),
      .m_axi_arsize            (bus.m_axi_arsize),
      .m_axi_arburst           (bus.m_axi_arburst),
      .m_axi_arlock            (bus.m_axi_arlock),
      .m_axi_arcache           (bus.m_axi_arcache),
      .m_axi_arprot            (bus.m_axi_arprot),
      .m_axi_arqos             (bus.m_axi_arqos),
      .m_axi_arvalid           (bus.m_axi_arvalid),
      .m_axi_arready           (bus.m_axi_arready),
      .m_axi_rid               (bus.m_axi_rid),
      .m_axi_rdata             (bus.m_axi_rdata),
      .m_axi_rresp             (bus.m_axi_rresp),
      .m_axi_rlast             (bus.m_axi_rlast),
      .m_axi_rvalid            (bus.m_axi_rvalid),
      .m_axi_rready            (bus.m_axi_rready),
      .apb_psel                (bus.apb_psel),
      .apb_penable             (bus.apb_penable),
      .apb_pwrite              (bus.apb_pwrite),
      .apb_paddr               (bus.apb_paddr),
      .apb_pwdata              (bus.apb_pwdata),
      .apb_prdata              (bus.apb_prdata),
      .apb_pready              (bus.apb_pready),
      .apb_pslverr             (bus.apb_pslverr),
      .lsu_irq                 (bus.lsu_irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  `include "tb_grf_controls.svh"

  // --------------------------------------------------------------------------
  // Reset from unknown state
  // --------------------------------------------------------------------------

  // Every register of the netlist starts unknown. The inputs are held idle
  // and rst_n is low from time 0, so only the reset can make outputs known.
  int errors = 0;

  task automatic check(input bit condition, input string text);
    if (!condition) begin
      errors++;
      $error("gate: %s", text);
    end
  endtask

  initial begin
    int ready_cycle;

    bus.rst_n = 1'b0;
    bus.core_ld_alloc_valid      = '0;
    bus.core_ld_alloc_rob        = '0;
    bus.core_st_alloc_valid      = '0;
    bus.core_st_alloc_rob        = '0;
    bus.core_st_alloc_type       = '0;
    bus.core_st_alloc_pos        = '0;
    bus.core_st_alloc_amo_op     = '0;
    bus.core_st_alloc_aq         = '0;
    bus.core_st_alloc_rl         = '0;
    bus.core_st_alloc_fence_pred = '0;
    bus.core_st_alloc_fence_succ = '0;
    bus.core_st_alloc_fence_tso  = '0;
    bus.core_ld_issue_valid      = '0;
    bus.core_ld_issue_lq_idx     = '0;
    bus.core_ld_issue_addr       = '0;
    bus.core_ld_issue_size       = '0;
    bus.core_ld_issue_signed     = '0;
    bus.core_ld_issue_device     = '0;
    bus.core_st_issue_valid      = '0;
    bus.core_st_issue_sq_idx     = '0;
    bus.core_st_issue_addr       = '0;
    bus.core_st_issue_size       = '0;
    bus.core_st_issue_data       = '0;
    bus.core_st_issue_device     = '0;
    bus.core_retire_ld           = '0;
    bus.core_retire_st           = '0;
    bus.core_rob_head            = '0;
    bus.core_flush_valid         = '0;
    bus.core_flush_rob           = '0;
    bus.home_req_credit          = '0;
    bus.home_rsp_credit          = '0;
    bus.home_dat_credit          = '0;
    bus.home_snp_valid           = '0;
    bus.home_snp_opcode          = '0;
    bus.home_snp_id              = '0;
    bus.home_snp_addr            = '0;
    bus.home_rspin_valid         = '0;
    bus.home_rspin_opcode        = '0;
    bus.home_rspin_txn           = '0;
    bus.home_dat_valid           = '0;
    bus.home_dat_txn             = '0;
    bus.home_dat_beat            = '0;
    bus.home_dat_grant           = '0;
    bus.home_dat_error           = '0;
    bus.home_dat_data            = '0;
    bus.m_axi_awready            = '0;
    bus.m_axi_wready             = '0;
    bus.m_axi_bid                = '0;
    bus.m_axi_bresp              = '0;
    bus.m_axi_bvalid             = '0;
    bus.m_axi_arready            = '0;
    bus.m_axi_rid                = '0;
    bus.m_axi_rdata              = '0;
    bus.m_axi_rresp              = '0;
    bus.m_axi_rlast              = '0;
    bus.m_axi_rvalid             = '0;
    bus.apb_psel                 = '0;
    bus.apb_penable              = '0;
    bus.apb_pwrite               = '0;
    bus.apb_paddr                = '0;
    bus.apb_pwdata               = '0;

    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      if (cycle >= QUIET_FROM) begin
        check(handshake_outputs === '0,
              $sformatf("cycle %0d of reset: valid, ready or credit output %b", cycle,
                        handshake_outputs));
      end
    end

    // Release between edges, as a synchronized reset would see it
    @(negedge clk);
    bus.rst_n = 1'b1;

    ready_cycle = -1;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      if (ready_cycle < 0 && bus.lsu_core_ready === 1'b1) ready_cycle = cycle;
      check(!$isunknown(control_outputs),
            $sformatf("cycle %0d after release: unknown control output %b", cycle, control_outputs));
    end

    check(ready_cycle > 0 && ready_cycle <= READY_WITHIN,
          $sformatf("lsu_core_ready rose in cycle %0d after release, not within %0d", ready_cycle,
                    READY_WITHIN));

    if (errors == 0) begin
      $display("gate: reset from x passed, lsu_core_ready in cycle %0d, %0d control bits known for %0d cycles",
               ready_cycle, $bits(control_outputs), CHECK_CYCLES);
    end else begin
      $display("gate: reset from x FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
