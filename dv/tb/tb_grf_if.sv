// ============================================================================
// tb_grf_if.sv
// Port bundle of one grf_top instance
// ============================================================================

interface tb_grf_if (
    input logic clk
);

  logic         rst_n;

  // Channels the home model starves this cycle, for the cover points
  logic [  5:0] home_starving = '0;

  // --------------------------------------------------------------------------
  // Core port
  // --------------------------------------------------------------------------
  logic         lsu_core_ready;
  logic [  1:0] core_ld_alloc_valid;
  logic [ 15:0] core_ld_alloc_rob;
  logic         core_st_alloc_valid;
  logic [  7:0] core_st_alloc_rob;
  logic [  2:0] core_st_alloc_type;
  logic [  1:0] core_st_alloc_pos;
  logic [  3:0] core_st_alloc_amo_op;
  logic         core_st_alloc_aq;
  logic         core_st_alloc_rl;
  logic [  3:0] core_st_alloc_fence_pred;
  logic [  3:0] core_st_alloc_fence_succ;
  logic         core_st_alloc_fence_tso;
  logic [  5:0] lsu_lq_free;
  logic [  4:0] lsu_lq_tail;
  logic [  5:0] lsu_sq_free;
  logic [  4:0] lsu_sq_tail;
  logic [  7:0] lsu_ssn_next;

  logic [  1:0] core_ld_issue_valid;
  logic [  9:0] core_ld_issue_lq_idx;
  logic [ 87:0] core_ld_issue_addr;
  logic [  3:0] core_ld_issue_size;
  logic [  1:0] core_ld_issue_signed;
  logic [  1:0] core_ld_issue_device;
  logic         core_st_issue_valid;
  logic [  4:0] core_st_issue_sq_idx;
  logic [ 43:0] core_st_issue_addr;
  logic [  1:0] core_st_issue_size;
  logic [ 63:0] core_st_issue_data;
  logic         core_st_issue_device;

  logic [  1:0] lsu_ld_data_valid;
  logic [ 15:0] lsu_ld_data_rob;
  logic [  9:0] lsu_ld_data_lq_idx;
  logic [127:0] lsu_ld_data;
  logic [  1:0] lsu_ld_cpl_valid;
  logic [ 15:0] lsu_ld_cpl_rob;
  logic [  3:0] lsu_ld_cpl_exc;
  logic         lsu_st_cpl_valid;
  logic [  7:0] lsu_st_cpl_rob;
  logic [  1:0] lsu_st_cpl_exc;
  logic [ 63:0] lsu_st_cpl_data;

  logic [  1:0] core_retire_ld;
  logic         core_retire_st;
  logic [  7:0] core_rob_head;
  logic         core_flush_valid;
  logic [  7:0] core_flush_rob;
  logic         lsu_squash_valid;
  logic [  7:0] lsu_squash_rob;

  // --------------------------------------------------------------------------
  // Coherence channels
  // --------------------------------------------------------------------------
  logic         lsu_req_valid;
  logic [  1:0] lsu_req_opcode;
  logic [  3:0] lsu_req_txn;
  logic [ 37:0] lsu_req_addr;
  logic         home_req_credit;
  logic         lsu_rsp_valid;
  logic         lsu_rsp_opcode;
  logic [  2:0] lsu_rsp_resp;
  logic [  5:0] lsu_rsp_id;
  logic         home_rsp_credit;
  logic         lsu_dat_valid;
  logic         lsu_dat_kind;
  logic [  5:0] lsu_dat_id;
  logic         lsu_dat_beat;
  logic [255:0] lsu_dat_data;
  logic         home_dat_credit;
  logic         home_snp_valid;
  logic         home_snp_opcode;
  logic [  5:0] home_snp_id;
  logic [ 37:0] home_snp_addr;
  logic         lsu_snp_credit;
  logic         home_rspin_valid;
  logic         home_rspin_opcode;
  logic [  3:0] home_rspin_txn;
  logic         lsu_rspin_credit;
  logic         home_dat_valid;
  logic [  3:0] home_dat_txn;
  logic         home_dat_beat;
  logic [  1:0] home_dat_grant;
  logic         home_dat_error;
  logic [255:0] home_dat_data;
  logic         lsu_datin_credit;

  // --------------------------------------------------------------------------
  // AXI4 device master
  // --------------------------------------------------------------------------
  logic [  3:0] m_axi_awid;
  logic [ 43:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [ 63:0] m_axi_wdata;
  logic [  7:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 43:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [ 63:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;
  logic         lsu_irq;

endinterface
