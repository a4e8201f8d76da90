// ============================================================================
// grf_top_stub.v
// Port-accurate stand-in for compiling the top-level testbench
// ============================================================================

module grf_top (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Core allocation
    // ------------------------------------------------------------------------
    output wire        lsu_core_ready,
    input  wire [ 1:0] core_ld_alloc_valid,
    input  wire [15:0] core_ld_alloc_rob,
    input  wire        core_st_alloc_valid,
    input  wire [ 7:0] core_st_alloc_rob,
    input  wire [ 2:0] core_st_alloc_type,
    input  wire [ 1:0] core_st_alloc_pos,
    input  wire [ 3:0] core_st_alloc_amo_op,
    input  wire        core_st_alloc_aq,
    input  wire        core_st_alloc_rl,
    input  wire [ 3:0] core_st_alloc_fence_pred,
    input  wire [ 3:0] core_st_alloc_fence_succ,
    input  wire        core_st_alloc_fence_tso,
    output wire [ 5:0] lsu_lq_free,
    output wire [ 4:0] lsu_lq_tail,
    output wire [ 5:0] lsu_sq_free,
    output wire [ 4:0] lsu_sq_tail,
    output wire [ 7:0] lsu_ssn_next,

    // ------------------------------------------------------------------------
    // Core issue
    // ------------------------------------------------------------------------
    input wire [ 1:0] core_ld_issue_valid,
    input wire [ 9:0] core_ld_issue_lq_idx,
    input wire [87:0] core_ld_issue_addr,
    input wire [ 3:0] core_ld_issue_size,
    input wire [ 1:0] core_ld_issue_signed,
    input wire [ 1:0] core_ld_issue_device,
    input wire        core_st_issue_valid,
    input wire [ 4:0] core_st_issue_sq_idx,
    input wire [43:0] core_st_issue_addr,
    input wire [ 1:0] core_st_issue_size,
    input wire [63:0] core_st_issue_data,
    input wire        core_st_issue_device,

    // ------------------------------------------------------------------------
    // Results and completion
    // ------------------------------------------------------------------------
    output wire [  1:0] lsu_ld_data_valid,
    output wire [ 15:0] lsu_ld_data_rob,
    output wire [  9:0] lsu_ld_data_lq_idx,
    output wire [127:0] lsu_ld_data,
    output wire [  1:0] lsu_ld_cpl_valid,
    output wire [ 15:0] lsu_ld_cpl_rob,
    output wire [  3:0] lsu_ld_cpl_exc,
    output wire         lsu_st_cpl_valid,
    output wire [  7:0] lsu_st_cpl_rob,
    output wire [  1:0] lsu_st_cpl_exc,
    output wire [ 63:0] lsu_st_cpl_data,

    // ------------------------------------------------------------------------
    // Retire, flush and squash
    // ------------------------------------------------------------------------
    input  wire [1:0] core_retire_ld,
    input  wire       core_retire_st,
    input  wire [7:0] core_rob_head,
    input  wire       core_flush_valid,
    input  wire [7:0] core_flush_rob,
    output wire       lsu_squash_valid,
    output wire [7:0] lsu_squash_rob,

    // ------------------------------------------------------------------------
    // Coherence channels
    // ------------------------------------------------------------------------
    output wire         lsu_req_valid,
    output wire [  1:0] lsu_req_opcode,
    output wire [  3:0] lsu_req_txn,
    output wire [ 37:0] lsu_req_addr,
    input  wire         home_req_credit,
    output wire         lsu_rsp_valid,
    output wire         lsu_rsp_opcode,
    output wire [  2:0] lsu_rsp_resp,
    output wire [  5:0] lsu_rsp_id,
    input  wire         home_rsp_credit,
    output wire         lsu_dat_valid,
    output wire         lsu_dat_kind,
    output wire [  5:0] lsu_dat_id,
    output wire         lsu_dat_beat,
    output wire [255:0] lsu_dat_data,
    input  wire         home_dat_credit,
    input  wire         home_snp_valid,
    input  wire         home_snp_opcode,
    input  wire [  5:0] home_snp_id,
    input  wire [ 37:0] home_snp_addr,
    output wire         lsu_snp_credit,
    input  wire         home_rspin_valid,
    input  wire         home_rspin_opcode,
    input  wire [  3:0] home_rspin_txn,
    output wire         lsu_rspin_credit,
    input  wire         home_dat_valid,
    input  wire [  3:0] home_dat_txn,
    input  wire         home_dat_beat,
    input  wire [  1:0] home_dat_grant,
    input  wire         home_dat_error,
    input  wire [255:0] home_dat_data,
    output wire         lsu_datin_credit,

    // ------------------------------------------------------------------------
    // AXI4 device master
    // ------------------------------------------------------------------------
    output wire [ 3:0] m_axi_awid,
    output wire [43:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire [ 3:0] m_axi_awqos,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 3:0] m_axi_bid,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,
    output wire [ 3:0] m_axi_arid,
    output wire [43:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire [ 3:0] m_axi_arqos,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    input  wire [ 3:0] m_axi_rid,
    input  wire [63:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire        m_axi_rlast,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        lsu_irq
);

  assign lsu_core_ready     = 1'b0;
  assign lsu_lq_free        = 6'd0;
  assign lsu_lq_tail        = 5'd0;
  assign lsu_sq_free        = 6'd0;
  assign lsu_sq_tail        = 5'd0;
  assign lsu_ssn_next       = 8'd0;

  assign lsu_ld_data_valid  = 2'b00;
  assign lsu_ld_data_rob    = 16'd0;
  assign lsu_ld_data_lq_idx = 10'd0;
  assign lsu_ld_data        = 128'd0;
  assign lsu_ld_cpl_valid   = 2'b00;
  assign lsu_ld_cpl_rob     = 16'd0;
  assign lsu_ld_cpl_exc     = 4'd0;
  assign lsu_st_cpl_valid   = 1'b0;
  assign lsu_st_cpl_rob     = 8'd0;
  assign lsu_st_cpl_exc     = 2'd0;
  assign lsu_st_cpl_data    = 64'd0;
  assign lsu_squash_valid   = 1'b0;
  assign lsu_squash_rob     = 8'd0;

  assign lsu_req_valid      = 1'b0;
  assign lsu_req_opcode     = 2'd0;
  assign lsu_req_txn        = 4'd0;
  assign lsu_req_addr       = 38'd0;
  assign lsu_rsp_valid      = 1'b0;
  assign lsu_rsp_opcode     = 1'b0;
  assign lsu_rsp_resp       = 3'd0;
  assign lsu_rsp_id         = 6'd0;
  assign lsu_dat_valid      = 1'b0;
  assign lsu_dat_kind       = 1'b0;
  assign lsu_dat_id         = 6'd0;
  assign lsu_dat_beat       = 1'b0;
  assign lsu_dat_data       = 256'd0;
  assign lsu_snp_credit     = 1'b0;
  assign lsu_rspin_credit   = 1'b0;
  assign lsu_datin_credit   = 1'b0;

  assign m_axi_awid         = 4'd0;
  assign m_axi_awaddr       = 44'd0;
  assign m_axi_awlen        = 8'd0;
  assign m_axi_awsize       = 3'd0;
  assign m_axi_awburst      = 2'd0;
  assign m_axi_awlock       = 1'b0;
  assign m_axi_awcache      = 4'd0;
  assign m_axi_awprot       = 3'd0;
  assign m_axi_awqos        = 4'd0;
  assign m_axi_awvalid      = 1'b0;
  assign m_axi_wdata        = 64'd0;
  assign m_axi_wstrb        = 8'd0;
  assign m_axi_wlast        = 1'b0;
  assign m_axi_wvalid       = 1'b0;
  assign m_axi_bready       = 1'b0;
  assign m_axi_arid         = 4'd0;
  assign m_axi_araddr       = 44'd0;
  assign m_axi_arlen        = 8'd0;
  assign m_axi_arsize       = 3'd0;
  assign m_axi_arburst      = 2'd0;
  assign m_axi_arlock       = 1'b0;
  assign m_axi_arcache      = 4'd0;
  assign m_axi_arprot       = 3'd0;
  assign m_axi_arqos        = 4'd0;
  assign m_axi_arvalid      = 1'b0;
  assign m_axi_rready       = 1'b0;

  assign apb_prdata         = 32'd0;
  assign apb_pready         = 1'b0;
  assign apb_pslverr        = 1'b0;
  assign lsu_irq            = 1'b0;

endmodule
