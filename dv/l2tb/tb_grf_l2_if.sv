// ============================================================================
// tb_grf_l2_if.sv : port bundle of grf_l2_top
// ============================================================================

interface tb_grf_l2_if (
    input logic clk
);

  logic         rst_n;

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
  logic         l2_irq;

  // --------------------------------------------------------------------------
  // Home side
  // --------------------------------------------------------------------------
  logic         l2_req_valid;
  logic [  1:0] l2_req_opcode;
  logic [  3:0] l2_req_txn;
  logic [ 37:0] l2_req_addr;
  logic         home_req_credit;

  logic         l2_rsp_valid;
  logic         l2_rsp_opcode;
  logic [  2:0] l2_rsp_resp;
  logic [  5:0] l2_rsp_id;
  logic         home_rsp_credit;

  logic         l2_dat_valid;
  logic         l2_dat_kind;
  logic [  5:0] l2_dat_id;
  logic         l2_dat_beat;
  logic [255:0] l2_dat_data;
  logic         home_dat_credit;

  logic         home_snp_valid;
  logic         home_snp_opcode;
  logic [  5:0] home_snp_id;
  logic [ 37:0] home_snp_addr;
  logic         l2_snp_credit;

  logic         home_rspin_valid;
  logic         home_rspin_opcode;
  logic [  3:0] home_rspin_txn;
  logic         l2_rspin_credit;

  logic         home_dat_valid;
  logic [  3:0] home_dat_txn;
  logic         home_dat_beat;
  logic [  1:0] home_dat_grant;
  logic         home_dat_error;
  logic [255:0] home_dat_data;
  logic         l2_datin_credit;

  // --------------------------------------------------------------------------
  // LSU side
  // --------------------------------------------------------------------------
  logic         lsu_req_valid;
  logic [  1:0] lsu_req_opcode;
  logic [  3:0] lsu_req_txn;
  logic [ 37:0] lsu_req_addr;
  logic         up_req_credit;

  logic         lsu_rsp_valid;
  logic         lsu_rsp_opcode;
  logic [  2:0] lsu_rsp_resp;
  logic [  5:0] lsu_rsp_id;
  logic         up_rsp_credit;

  logic         lsu_dat_valid;
  logic         lsu_dat_kind;
  logic [  5:0] lsu_dat_id;
  logic         lsu_dat_beat;
  logic [255:0] lsu_dat_data;
  logic         up_dat_credit;

  logic         up_snp_valid;
  logic         up_snp_opcode;
  logic [  5:0] up_snp_id;
  logic [ 37:0] up_snp_addr;
  logic         up_snp_mark;
  logic [  3:0] up_snp_entry;
  logic         lsu_snp_credit;

  logic         up_rspin_valid;
  logic         up_rspin_opcode;
  logic [  3:0] up_rspin_txn;
  logic         lsu_rspin_credit;

  logic         up_dat_valid;
  logic [  3:0] up_dat_txn;
  logic         up_dat_beat;
  logic [  1:0] up_dat_grant;
  logic         up_dat_error;
  logic [255:0] up_dat_data;
  logic         lsu_datin_credit;

  // --------------------------------------------------------------------------
  // Configuration-1 sideband
  // --------------------------------------------------------------------------
  logic         lsu_ent_req_valid;
  logic [  3:0] lsu_ent_req_idx;
  logic [ 37:0] lsu_ent_req_line;
  logic         lsu_ent_req_store;
  logic         l2_ent_rsp_valid;
  logic [  3:0] l2_ent_rsp_idx;
  logic         l2_ent_rsp_grant;
  logic         lsu_ent_free_valid;
  logic [  3:0] lsu_ent_free_idx;
  logic         l2_resv_ok;

endinterface
