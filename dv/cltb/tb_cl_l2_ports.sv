// ============================================================================
// tb_cl_l2_ports.sv : port rules of grf_l2_top inside each cluster
// ============================================================================

// Bound into every grf_l2_top. The ports are copied into the bundle of the
// L2 testbench, so that its port checker runs unchanged on the cluster.
module tb_cl_l2_ports (
    input logic         clk,
    input logic         rst_n,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pwrite,
    input logic [11:0]  apb_paddr,
    input logic [31:0]  apb_pwdata,
    input logic [31:0]  apb_prdata,
    input logic         apb_pready,
    input logic         apb_pslverr,
    input logic         l2_irq,
    input logic         l2_req_valid,
    input logic [1:0]   l2_req_opcode,
    input logic [3:0]   l2_req_txn,
    input logic [37:0]  l2_req_addr,
    input logic         home_req_credit,
    input logic         l2_rsp_valid,
    input logic         l2_rsp_opcode,
    input logic [2:0]   l2_rsp_resp,
    input logic [5:0]   l2_rsp_id,
    input logic         home_rsp_credit,
    input logic         l2_dat_valid,
    input logic         l2_dat_kind,
    input logic [5:0]   l2_dat_id,
    input logic         l2_dat_beat,
    input logic [255:0] l2_dat_data,
    input logic         home_dat_credit,
    input logic         home_snp_valid,
    input logic         home_snp_opcode,
    input logic [5:0]   home_snp_id,
    input logic [37:0]  home_snp_addr,
    input logic         l2_snp_credit,
    input logic         home_rspin_valid,
    input logic         home_rspin_opcode,
    input logic [3:0]   home_rspin_txn,
    input logic         l2_rspin_credit,
    input logic         home_dat_valid,
    input logic [3:0]   home_dat_txn,
    input logic         home_dat_beat,
    input logic [1:0]   home_dat_grant,
    input logic         home_dat_error,
    input logic [255:0] home_dat_data,
    input logic         l2_datin_credit,
    input logic         lsu_req_valid,
    input logic [1:0]   lsu_req_opcode,
    input logic [3:0]   lsu_req_txn,
    input logic [37:0]  lsu_req_addr,
    input logic         up_req_credit,
    input logic         lsu_rsp_valid,
    input logic         lsu_rsp_opcode,
    input logic [2:0]   lsu_rsp_resp,
    input logic [5:0]   lsu_rsp_id,
    input logic         up_rsp_credit,
    input logic         lsu_dat_valid,
    input logic         lsu_dat_kind,
    input logic [5:0]   lsu_dat_id,
    input logic         lsu_dat_beat,
    input logic [255:0] lsu_dat_data,
    input logic         up_dat_credit,
    input logic         up_snp_valid,
    input logic         up_snp_opcode,
    input logic [5:0]   up_snp_id,
    input logic [37:0]  up_snp_addr,
    input logic         up_snp_mark,
    input logic [3:0]   up_snp_entry,
    input logic         lsu_snp_credit,
    input logic         up_rspin_valid,
    input logic         up_rspin_opcode,
    input logic [3:0]   up_rspin_txn,
    input logic         lsu_rspin_credit,
    input logic         up_dat_valid,
    input logic [3:0]   up_dat_txn,
    input logic         up_dat_beat,
    input logic [1:0]   up_dat_grant,
    input logic         up_dat_error,
    input logic [255:0] up_dat_data,
    input logic         lsu_datin_credit,
    input logic         lsu_ent_req_valid,
    input logic [3:0]   lsu_ent_req_idx,
    input logic [37:0]  lsu_ent_req_line,
    input logic         lsu_ent_req_store,
    input logic         l2_ent_rsp_valid,
    input logic [3:0]   l2_ent_rsp_idx,
    input logic         l2_ent_rsp_grant,
    input logic         lsu_ent_free_valid,
    input logic [3:0]   lsu_ent_free_idx,
    input logic         l2_resv_ok
);

  tb_grf_l2_if bus (.clk(clk));

  assign bus.rst_n              = rst_n;
  assign bus.apb_psel           = apb_psel;
  assign bus.apb_penable        = apb_penable;
  assign bus.apb_pwrite         = apb_pwrite;
  assign bus.apb_paddr          = apb_paddr;
  assign bus.apb_pwdata         = apb_pwdata;
  assign bus.apb_prdata         = apb_prdata;
  assign bus.apb_pready         = apb_pready;
  assign bus.apb_pslverr        = apb_pslverr;
  assign bus.l2_irq             = l2_irq;
  assign bus.l2_req_valid       = l2_req_valid;
  assign bus.l2_req_opcode      = l2_req_opcode;
  assign bus.l2_req_txn         = l2_req_txn;
  assign bus.l2_req_addr        = l2_req_addr;
  assign bus.home_req_credit    = home_req_credit;
  assign bus.l2_rsp_valid       = l2_rsp_valid;
  assign bus.l2_rsp_opcode      = l2_rsp_opcode;
  assign bus.l2_rsp_resp        = l2_rsp_resp;
  assign bus.l2_rsp_id          = l2_rsp_id;
  assign bus.home_rsp_credit    = home_rsp_credit;
  assign bus.l2_dat_valid       = l2_dat_valid;
  assign bus.l2_dat_kind        = l2_dat_kind;
  assign bus.l2_dat_id          = l2_dat_id;
  assign bus.l2_dat_beat        = l2_dat_beat;
  assign bus.l2_dat_data        = l2_dat_data;
  assign bus.home_dat_credit    = home_dat_credit;
  assign bus.home_snp_valid     = home_snp_valid;
  assign bus.home_snp_opcode    = home_snp_opcode;
  assign bus.home_snp_id        = home_snp_id;
  assign bus.home_snp_addr      = home_snp_addr;
  assign bus.l2_snp_credit      = l2_snp_credit;
  assign bus.home_rspin_valid   = home_rspin_valid;
  assign bus.home_rspin_opcode  = home_rspin_opcode;
  assign bus.home_rspin_txn     = home_rspin_txn;
  assign bus.l2_rspin_credit    = l2_rspin_credit;
  assign bus.home_dat_valid     = home_dat_valid;
  assign bus.home_dat_txn       = home_dat_txn;
  assign bus.home_dat_beat      = home_dat_beat;
  assign bus.home_dat_grant     = home_dat_grant;
  assign bus.home_dat_error     = home_dat_error;
  assign bus.home_dat_data      = home_dat_data;
  assign bus.l2_datin_credit    = l2_datin_credit;
  assign bus.lsu_req_valid      = lsu_req_valid;
  assign bus.lsu_req_opcode     = lsu_req_opcode;
  assign bus.lsu_req_txn        = lsu_req_txn;
  assign bus.lsu_req_addr       = lsu_req_addr;
  assign bus.up_req_credit      = up_req_credit;
  assign bus.lsu_rsp_valid      = lsu_rsp_valid;
  assign bus.lsu_rsp_opcode     = lsu_rsp_opcode;
  assign bus.lsu_rsp_resp       = lsu_rsp_resp;
  assign bus.lsu_rsp_id         = lsu_rsp_id;
  assign bus.up_rsp_credit      = up_rsp_credit;
  assign bus.lsu_dat_valid      = lsu_dat_valid;
  assign bus.lsu_dat_kind       = lsu_dat_kind;
  assign bus.lsu_dat_id         = lsu_dat_id;
  assign bus.lsu_dat_beat       = lsu_dat_beat;
  assign bus.lsu_dat_data       = lsu_dat_data;
  assign bus.up_dat_credit      = up_dat_credit;
  assign bus.up_snp_valid       = up_snp_valid;
  assign bus.up_snp_opcode      = up_snp_opcode;
  assign bus.up_snp_id          = up_snp_id;
  assign bus.up_snp_addr        = up_snp_addr;
  assign bus.up_snp_mark        = up_snp_mark;
  assign bus.up_snp_entry       = up_snp_entry;
  assign bus.lsu_snp_credit     = lsu_snp_credit;
  assign bus.up_rspin_valid     = up_rspin_valid;
  assign bus.up_rspin_opcode    = up_rspin_opcode;
  assign bus.up_rspin_txn       = up_rspin_txn;
  assign bus.lsu_rspin_credit   = lsu_rspin_credit;
  assign bus.up_dat_valid       = up_dat_valid;
  assign bus.up_dat_txn         = up_dat_txn;
  assign bus.up_dat_beat        = up_dat_beat;
  assign bus.up_dat_grant       = up_dat_grant;
  assign bus.up_dat_error       = up_dat_error;
  assign bus.up_dat_data        = up_dat_data;
  assign bus.lsu_datin_credit   = lsu_datin_credit;
  assign bus.lsu_ent_req_valid  = lsu_ent_req_valid;
  assign bus.lsu_ent_req_idx    = lsu_ent_req_idx;
  assign bus.lsu_ent_req_line   = lsu_ent_req_line;
  assign bus.lsu_ent_req_store  = lsu_ent_req_store;
  assign bus.l2_ent_rsp_valid   = l2_ent_rsp_valid;
  assign bus.l2_ent_rsp_idx     = l2_ent_rsp_idx;
  assign bus.l2_ent_rsp_grant   = l2_ent_rsp_grant;
  assign bus.lsu_ent_free_valid = lsu_ent_free_valid;
  assign bus.lsu_ent_free_idx   = lsu_ent_free_idx;
  assign bus.l2_resv_ok         = l2_resv_ok;

  tb_l2_port_check u_check (.bus(bus));

endmodule

bind grf_l2_top tb_cl_l2_ports u_tb_cl_l2_ports (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .l2_irq             (l2_irq),
    .l2_req_valid       (l2_req_valid),
    .l2_req_opcode      (l2_req_opcode),
    .l2_req_txn         (l2_req_txn),
    .l2_req_addr        (l2_req_addr),
    .home_req_credit    (home_req_credit),
    .l2_rsp_valid       (l2_rsp_valid),
    .l2_rsp_opcode      (l2_rsp_opcode),
    .l2_rsp_resp        (l2_rsp_resp),
    .l2_rsp_id          (l2_rsp_id),
    .home_rsp_credit    (home_rsp_credit),
    .l2_dat_valid       (l2_dat_valid),
    .l2_dat_kind        (l2_dat_kind),
    .l2_dat_id          (l2_dat_id),
    .l2_dat_beat        (l2_dat_beat),
    .l2_dat_data        (l2_dat_data),
    .home_dat_credit    (home_dat_credit),
    .home_snp_valid     (home_snp_valid),
    .home_snp_opcode    (home_snp_opcode),
    .home_snp_id        (home_snp_id),
    .home_snp_addr      (home_snp_addr),
    .l2_snp_credit      (l2_snp_credit),
    .home_rspin_valid   (home_rspin_valid),
    .home_rspin_opcode  (home_rspin_opcode),
    .home_rspin_txn     (home_rspin_txn),
    .l2_rspin_credit    (l2_rspin_credit),
    .home_dat_valid     (home_dat_valid),
    .home_dat_txn       (home_dat_txn),
    .home_dat_beat      (home_dat_beat),
    .home_dat_grant     (home_dat_grant),
    .home_dat_error     (home_dat_error),
    .home_dat_data      (home_dat_data),
    .l2_datin_credit    (l2_datin_credit),
    .lsu_req_valid      (lsu_req_valid),
    .lsu_req_opcode     (lsu_req_opcode),
    .lsu_req_txn        (lsu_req_txn),
    .lsu_req_addr       (lsu_req_addr),
    .up_req_credit      (up_req_credit),
    .lsu_rsp_valid      (lsu_rsp_valid),
    .lsu_rsp_opcode     (lsu_rsp_opcode),
    .lsu_rsp_resp       (lsu_rsp_resp),
    .lsu_rsp_id         (lsu_rsp_id),
    .up_rsp_credit      (up_rsp_credit),
    .lsu_dat_valid      (lsu_dat_valid),
    .lsu_dat_kind       (lsu_dat_kind),
    .lsu_dat_id         (lsu_dat_id),
    .lsu_dat_beat       (lsu_dat_beat),
    .lsu_dat_data       (lsu_dat_data),
    .up_dat_credit      (up_dat_credit),
    .up_snp_valid       (up_snp_valid),
    .up_snp_opcode      (up_snp_opcode),
    .up_snp_id          (up_snp_id),
    .up_snp_addr        (up_snp_addr),
    .up_snp_mark        (up_snp_mark),
    .up_snp_entry       (up_snp_entry),
    .lsu_snp_credit     (lsu_snp_credit),
    .up_rspin_valid     (up_rspin_valid),
    .up_rspin_opcode    (up_rspin_opcode),
    .up_rspin_txn       (up_rspin_txn),
    .lsu_rspin_credit   (lsu_rspin_credit),
    .up_dat_valid       (up_dat_valid),
    .up_dat_txn         (up_dat_txn),
    .up_dat_beat        (up_dat_beat),
    .up_dat_grant       (up_dat_grant),
    .up_dat_error       (up_dat_error),
    .up_dat_data        (up_dat_data),
    .lsu_datin_credit   (lsu_datin_credit),
    .lsu_ent_req_valid  (lsu_ent_req_valid),
    .lsu_ent_req_idx    (lsu_ent_req_idx),
    .lsu_ent_req_line   (lsu_ent_req_line),
    .lsu_ent_req_store  (lsu_ent_req_store),
    .l2_ent_rsp_valid   (l2_ent_rsp_valid),
    .l2_ent_rsp_idx     (l2_ent_rsp_idx),
    .l2_ent_rsp_grant   (l2_ent_rsp_grant),
    .lsu_ent_free_valid (lsu_ent_free_valid),
    .lsu_ent_free_idx   (lsu_ent_free_idx),
    .l2_resv_ok         (l2_resv_ok)
);
