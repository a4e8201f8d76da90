// ============================================================================
// tb_grf_controls.svh
// Control outputs of grf_top for reset checks
// ============================================================================

// Included in a module that sees the tb_grf_if bundle as bus. The port
// checker and the gate-level reset bench both read these vectors, so a
// control output is added here once. Widths follow the bundle.

// Valid, ready and credit outputs
`define TB_GRF_HANDSHAKE_OUTPUTS {  \
  bus.lsu_core_ready,               \
  bus.lsu_ld_data_valid,            \
  bus.lsu_ld_cpl_valid,             \
  bus.lsu_st_cpl_valid,             \
  bus.lsu_squash_valid,             \
  bus.lsu_req_valid,                \
  bus.lsu_rsp_valid,                \
  bus.lsu_dat_valid,                \
  bus.lsu_snp_credit,               \
  bus.lsu_rspin_credit,             \
  bus.lsu_datin_credit,             \
  bus.m_axi_awvalid,                \
  bus.m_axi_wvalid,                 \
  bus.m_axi_arvalid,                \
  bus.m_axi_bready,                 \
  bus.m_axi_rready,                 \
  bus.apb_pready                    \
}

// Interrupt, APB error and the queue state that the core reads from the
// first cycle after reset
`define TB_GRF_STATUS_OUTPUTS {     \
  bus.lsu_irq,                      \
  bus.apb_pslverr,                  \
  bus.lsu_lq_free,                  \
  bus.lsu_lq_tail,                  \
  bus.lsu_sq_free,                  \
  bus.lsu_sq_tail,                  \
  bus.lsu_ssn_next                  \
}

wire [$bits(`TB_GRF_HANDSHAKE_OUTPUTS)-1:0] handshake_outputs = `TB_GRF_HANDSHAKE_OUTPUTS;
wire [$bits(`TB_GRF_STATUS_OUTPUTS)-1:0] status_outputs = `TB_GRF_STATUS_OUTPUTS;
wire [$bits(handshake_outputs)+$bits(status_outputs)-1:0] control_outputs = {
  handshake_outputs, status_outputs
};

`undef TB_GRF_HANDSHAKE_OUTPUTS
`undef TB_GRF_STATUS_OUTPUTS
