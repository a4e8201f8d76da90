// ============================================================================
// grf_atom.v : atomics, reservation and device path
// ============================================================================

module grf_atom (
    clk,
    rst_n,
    regs_mode_active,
    regs_mode_pending,
    sq_atom_valid,
    sq_atom_idx,
    sq_atom_type,
    sq_atom_amo_op,
    sq_atom_aq,
    sq_atom_rl,
    sq_atom_device,
    sq_atom_addr,
    sq_atom_size,
    sq_atom_data,
    sq_atom_ssn,
    sq_atom_rob,
    atom_sq_ready,
    atom_done_valid,
    atom_done_idx,
    atom_cpl_valid,
    atom_cpl_rob,
    atom_cpl_exc,
    atom_cpl_data,
    sq_cpl_atom_ready,
    coh_resv_ok,
    sb_ssn_oldest,
    sb_ssn_any,
    sb_line_busy,
    sq_line_busy,
    atom_line_q,
    atom_mp_valid,
    atom_mp_type,
    atom_mp_amo_op,
    atom_mp_addr,
    atom_mp_size,
    atom_mp_data,
    atom_mp_oldest,
    atom_mp_ssn,
    dp_mp_ready,
    dp_amo_old_valid,
    dp_amo_old_data,
    dp_amo_status,
    dp_amo_mshr,
    atom_amo_new_valid,
    atom_amo_new_data,
    atom_amo_new_write,
    dp_fill_valid,
    dp_fill_mshr,
    mshr_err_valid,
    mshr_err_idx,
    mshr_free_valid,
    dp_lost_valid,
    dp_lost_line,
    atom_resv_valid,
    atom_resv_line,
    atom_resv_hold,
    lq_dev_valid,
    lq_dev_idx,
    lq_dev_addr,
    lq_dev_size,
    lq_dev_signed,
    lq_dev_rob,
    lq_dev_ptr,
    atom_dev_ready,
    atom_dev_done_valid,
    atom_dev_done_idx,
    atom_dev_done_exc,
    atom_ld_data_valid,
    atom_ld_data_rob,
    atom_ld_data_idx,
    atom_ld_data,
    dp_atom_ld_ready,
    atom_dev_st_open,
    atom_err_dev_valid,
    atom_err_dev_addr,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer IW = GRF_SQ_IDX_W;
  localparam integer AW = GRF_PA_W;
  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer XW = GRF_DATA_W;
  localparam integer SW = GRF_SSN_W;
  localparam integer RW = GRF_ROB_TAG_W;
  localparam integer MW = GRF_MSHR_IDX_W;
  localparam integer LQW = GRF_LQ_IDX_W;
  localparam integer IDW = GRF_AXI_ID_W;

  input clk;
  input rst_n;

  input [1:0] regs_mode_active;
  input regs_mode_pending;

  // ops from the SQ
  input sq_atom_valid;
  input [IW-1:0] sq_atom_idx;
  input [2:0] sq_atom_type;
  input [3:0] sq_atom_amo_op;
  input sq_atom_aq;
  input sq_atom_rl;
  input sq_atom_device;
  input [AW-1:0] sq_atom_addr;
  input [1:0] sq_atom_size;
  input [XW-1:0] sq_atom_data;
  input [SW-1:0] sq_atom_ssn;
  input [RW-1:0] sq_atom_rob;
  output atom_sq_ready;
  output atom_done_valid;
  output [IW-1:0] atom_done_idx;
  output atom_cpl_valid;
  output [RW-1:0] atom_cpl_rob;
  output [1:0] atom_cpl_exc;
  output [XW-1:0] atom_cpl_data;
  input sq_cpl_atom_ready;

  // ordering status
  input coh_resv_ok;
  input [SW-1:0] sb_ssn_oldest;
  input sb_ssn_any;
  input sb_line_busy;
  input sq_line_busy;
  output [LW-1:0] atom_line_q;

  // maintenance pipe
  output atom_mp_valid;
  output [2:0] atom_mp_type;
  output [3:0] atom_mp_amo_op;
  output [AW-1:0] atom_mp_addr;
  output [1:0] atom_mp_size;
  output [XW-1:0] atom_mp_data;
  output atom_mp_oldest;
  output [SW-1:0] atom_mp_ssn;
  input dp_mp_ready;
  input dp_amo_old_valid;
  input [XW-1:0] dp_amo_old_data;
  input [1:0] dp_amo_status;
  input [MW-1:0] dp_amo_mshr;
  output atom_amo_new_valid;
  output [XW-1:0] atom_amo_new_data;
  output atom_amo_new_write;

  // broadcasts
  input dp_fill_valid;
  input [MW-1:0] dp_fill_mshr;
  input mshr_err_valid;
  input [MW-1:0] mshr_err_idx;
  input mshr_free_valid;
  input dp_lost_valid;
  input [LW-1:0] dp_lost_line;

  // reservation
  output atom_resv_valid;
  output [LW-1:0] atom_resv_line;
  output atom_resv_hold;

  // device loads
  input lq_dev_valid;
  input [LQW-1:0] lq_dev_idx;
  input [AW-1:0] lq_dev_addr;
  input [1:0] lq_dev_size;
  input lq_dev_signed;
  input [RW-1:0] lq_dev_rob;
  input [SW-1:0] lq_dev_ptr;
  output atom_dev_ready;
  output atom_dev_done_valid;
  output [LQW-1:0] atom_dev_done_idx;
  output [1:0] atom_dev_done_exc;
  output atom_ld_data_valid;
  output [RW-1:0] atom_ld_data_rob;
  output [LQW-1:0] atom_ld_data_idx;
  output [XW-1:0] atom_ld_data;
  input dp_atom_ld_ready;

  // device store state and errors
  output atom_dev_st_open;
  output atom_err_dev_valid;
  output [AW-1:0] atom_err_dev_addr;

  // AXI4 master
  output [IDW-1:0] m_axi_awid;
  output [AW-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awlock;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output [3:0] m_axi_awqos;
  output m_axi_awvalid;
  input m_axi_awready;
  output [XW-1:0] m_axi_wdata;
  output [7:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [IDW-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [IDW-1:0] m_axi_arid;
  output [AW-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output [3:0] m_axi_arqos;
  output m_axi_arvalid;
  input m_axi_arready;
  input [IDW-1:0] m_axi_rid;
  input [XW-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  // --------------------------------------------------------------------------
  // SQ hand-off
  // --------------------------------------------------------------------------

  wire seq_idle;
  wire dev_st_ready;
  wire seq_done_valid;
  wire [IW-1:0] seq_done_idx;
  wire dev_st_done_valid;
  wire [IW-1:0] dev_st_done_idx;

  // The device flag and SSN of an SQ head without an offer are unwritten, so
  // the ready only follows the device queue for a valid device store.
  assign atom_sq_ready   = (sq_atom_valid & sq_atom_device) ? dev_st_ready : seq_idle;

  // The SQ offers one op at a time and waits for its done, so the two
  // sources never finish in the same cycle.
  assign atom_done_valid = seq_done_valid | dev_st_done_valid;
  assign atom_done_idx   = dev_st_done_valid ? dev_st_done_idx : seq_done_idx;

  // Acquire is kept by the LQ, which holds younger loads behind the op
  wire unused_aq = sq_atom_aq;

  // --------------------------------------------------------------------------
  // AMO, LR and SC
  // --------------------------------------------------------------------------

  grf_atom_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_mode_active  (regs_mode_active),
      .regs_mode_pending (regs_mode_pending),
      .take_valid        (sq_atom_valid & ~sq_atom_device),
      .take_idx          (sq_atom_idx),
      .take_type         (sq_atom_type),
      .take_amo_op       (sq_atom_amo_op),
      .take_rl           (sq_atom_rl),
      .take_addr         (sq_atom_addr),
      .take_size         (sq_atom_size),
      .take_data         (sq_atom_data),
      .take_ssn          (sq_atom_ssn),
      .take_rob          (sq_atom_rob),
      .seq_idle          (seq_idle),
      .coh_resv_ok       (coh_resv_ok),
      .sb_ssn_oldest     (sb_ssn_oldest),
      .sb_ssn_any        (sb_ssn_any),
      .sb_line_busy      (sb_line_busy),
      .sq_line_busy      (sq_line_busy),
      .atom_line_q       (atom_line_q),
      .atom_mp_valid     (atom_mp_valid),
      .atom_mp_type      (atom_mp_type),
      .atom_mp_amo_op    (atom_mp_amo_op),
      .atom_mp_addr      (atom_mp_addr),
      .atom_mp_size      (atom_mp_size),
      .atom_mp_data      (atom_mp_data),
      .atom_mp_oldest    (atom_mp_oldest),
      .atom_mp_ssn       (atom_mp_ssn),
      .dp_mp_ready       (dp_mp_ready),
      .dp_amo_old_valid  (dp_amo_old_valid),
      .dp_amo_old_data   (dp_amo_old_data),
      .dp_amo_status     (dp_amo_status),
      .dp_amo_mshr       (dp_amo_mshr),
      .atom_amo_new_valid(atom_amo_new_valid),
      .atom_amo_new_data (atom_amo_new_data),
      .atom_amo_new_write(atom_amo_new_write),
      .dp_fill_valid     (dp_fill_valid),
      .dp_fill_mshr      (dp_fill_mshr),
      .mshr_err_valid    (mshr_err_valid),
      .mshr_err_idx      (mshr_err_idx),
      .mshr_free_valid   (mshr_free_valid),
      .dp_lost_valid     (dp_lost_valid),
      .dp_lost_line      (dp_lost_line),
      .atom_resv_valid   (atom_resv_valid),
      .atom_resv_line    (atom_resv_line),
      .atom_resv_hold    (atom_resv_hold),
      .seq_cpl_valid     (atom_cpl_valid),
      .seq_cpl_rob       (atom_cpl_rob),
      .seq_cpl_exc       (atom_cpl_exc),
      .seq_cpl_data      (atom_cpl_data),
      .sq_cpl_atom_ready (sq_cpl_atom_ready),
      .seq_done_valid    (seq_done_valid),
      .seq_done_idx      (seq_done_idx)
  );

  // --------------------------------------------------------------------------
  // Device path
  // --------------------------------------------------------------------------

  grf_atom_dev u_dev (
      .clk                (clk),
      .rst_n              (rst_n),
      .coh_resv_ok        (coh_resv_ok),
      .sb_ssn_oldest      (sb_ssn_oldest),
      .sb_ssn_any         (sb_ssn_any),
      .st_valid           (sq_atom_valid & sq_atom_device),
      .st_idx             (sq_atom_idx),
      .st_addr            (sq_atom_addr),
      .st_size            (sq_atom_size),
      .st_data            (sq_atom_data),
      .st_ssn             (sq_atom_ssn),
      .st_ready           (dev_st_ready),
      .st_done_valid      (dev_st_done_valid),
      .st_done_idx        (dev_st_done_idx),
      .st_open            (atom_dev_st_open),
      .lq_dev_valid       (lq_dev_valid),
      .lq_dev_idx         (lq_dev_idx),
      .lq_dev_addr        (lq_dev_addr),
      .lq_dev_size        (lq_dev_size),
      .lq_dev_signed      (lq_dev_signed),
      .lq_dev_rob         (lq_dev_rob),
      .lq_dev_ptr         (lq_dev_ptr),
      .atom_dev_ready     (atom_dev_ready),
      .atom_dev_done_valid(atom_dev_done_valid),
      .atom_dev_done_idx  (atom_dev_done_idx),
      .atom_dev_done_exc  (atom_dev_done_exc),
      .atom_ld_data_valid (atom_ld_data_valid),
      .atom_ld_data_rob   (atom_ld_data_rob),
      .atom_ld_data_idx   (atom_ld_data_idx),
      .atom_ld_data       (atom_ld_data),
      .dp_atom_ld_ready   (dp_atom_ld_ready),
      .atom_err_dev_valid (atom_err_dev_valid),
      .atom_err_dev_addr  (atom_err_dev_addr),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awqos        (m_axi_awqos),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arqos        (m_axi_arqos),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready)
  );

endmodule
