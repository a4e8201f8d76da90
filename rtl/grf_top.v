// ============================================================================
// grf_top.v : Griffin-LSU top level
// ============================================================================

module grf_top (
    clk,
    rst_n,
    core_ld_alloc_valid,
    core_ld_alloc_rob,
    core_st_alloc_valid,
    core_st_alloc_type,
    core_st_alloc_pos,
    core_st_alloc_aq,
    core_st_alloc_fence_pred,
    core_st_alloc_fence_succ,
    core_st_alloc_fence_tso,
    lsu_lq_free,
    lsu_lq_tail,
    core_ld_issue_valid,
    core_ld_issue_lq_idx,
    core_ld_issue_addr,
    core_ld_issue_size,
    core_ld_issue_signed,
    core_ld_issue_device,
    core_retire_ld,
    core_rob_head,
    core_flush_valid,
    core_flush_rob,
    lsu_ld_cpl_valid,
    lsu_ld_cpl_rob,
    lsu_ld_cpl_exc,
    lsu_squash_valid,
    lsu_squash_rob,
    core_st_alloc_rob,
    core_st_alloc_amo_op,
    core_st_alloc_rl,
    core_st_issue_valid,
    core_st_issue_sq_idx,
    core_st_issue_addr,
    core_st_issue_size,
    core_st_issue_data,
    core_st_issue_device,
    core_retire_st,
    lsu_sq_free,
    lsu_sq_tail,
    lsu_ssn_next,
    lsu_st_cpl_valid,
    lsu_st_cpl_rob,
    lsu_st_cpl_exc,
    lsu_st_cpl_data,
    lsu_ld_data_valid,
    lsu_ld_data_rob,
    lsu_ld_data_lq_idx,
    lsu_ld_data,
    lsu_core_ready,
    lsu_req_valid,
    lsu_req_opcode,
    lsu_req_txn,
    lsu_req_addr,
    home_req_credit,
    lsu_rsp_valid,
    lsu_rsp_opcode,
    lsu_rsp_resp,
    lsu_rsp_id,
    home_rsp_credit,
    lsu_dat_valid,
    lsu_dat_kind,
    lsu_dat_id,
    lsu_dat_beat,
    lsu_dat_data,
    home_dat_credit,
    home_snp_valid,
    home_snp_opcode,
    home_snp_id,
    home_snp_addr,
    lsu_snp_credit,
    home_rspin_valid,
    home_rspin_opcode,
    home_rspin_txn,
    lsu_rspin_credit,
    home_dat_valid,
    home_dat_txn,
    home_dat_beat,
    home_dat_grant,
    home_dat_error,
    home_dat_data,
    lsu_datin_credit,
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
    m_axi_rready,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    lsu_irq
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  input clk;
  input rst_n;

  // --------------------------------------------------------------------------
  // Core micro-op port
  // --------------------------------------------------------------------------

  input [GRF_LD_PORTS-1:0] core_ld_alloc_valid;
  input [GRF_LD_PORTS*GRF_ROB_TAG_W-1:0] core_ld_alloc_rob;
  input core_st_alloc_valid;
  input [GRF_SOP_W-1:0] core_st_alloc_type;
  input [GRF_ST_POS_W-1:0] core_st_alloc_pos;
  input core_st_alloc_aq;
  input [GRF_FENCE_SET_W-1:0] core_st_alloc_fence_pred;
  input [GRF_FENCE_SET_W-1:0] core_st_alloc_fence_succ;
  input core_st_alloc_fence_tso;
  output [GRF_LQ_CNT_W-1:0] lsu_lq_free;
  output [GRF_LQ_IDX_W-1:0] lsu_lq_tail;
  input [GRF_LD_PORTS-1:0] core_ld_issue_valid;
  input [GRF_LD_PORTS*GRF_LQ_IDX_W-1:0] core_ld_issue_lq_idx;
  input [GRF_LD_PORTS*GRF_PA_W-1:0] core_ld_issue_addr;
  input [GRF_LD_PORTS*GRF_ACCESS_SIZE_W-1:0] core_ld_issue_size;
  input [GRF_LD_PORTS-1:0] core_ld_issue_signed;
  input [GRF_LD_PORTS-1:0] core_ld_issue_device;
  input [GRF_LD_PORTS-1:0] core_retire_ld;
  input [GRF_ROB_TAG_W-1:0] core_rob_head;
  input core_flush_valid;
  input [GRF_ROB_TAG_W-1:0] core_flush_rob;
  output [GRF_LD_PORTS-1:0] lsu_ld_cpl_valid;
  output [GRF_LD_PORTS*GRF_ROB_TAG_W-1:0] lsu_ld_cpl_rob;
  output [GRF_LD_PORTS*GRF_EXC_W-1:0] lsu_ld_cpl_exc;
  output lsu_squash_valid;
  output [GRF_ROB_TAG_W-1:0] lsu_squash_rob;
  input [GRF_ROB_TAG_W-1:0] core_st_alloc_rob;
  input [GRF_AMO_OP_W-1:0] core_st_alloc_amo_op;
  input core_st_alloc_rl;
  input core_st_issue_valid;
  input [GRF_SQ_IDX_W-1:0] core_st_issue_sq_idx;
  input [GRF_PA_W-1:0] core_st_issue_addr;
  input [GRF_ACCESS_SIZE_W-1:0] core_st_issue_size;
  input [GRF_DATA_W-1:0] core_st_issue_data;
  input core_st_issue_device;
  input core_retire_st;
  output [GRF_SQ_CNT_W-1:0] lsu_sq_free;
  output [GRF_SQ_IDX_W-1:0] lsu_sq_tail;
  output [GRF_SSN_W-1:0] lsu_ssn_next;
  output lsu_st_cpl_valid;
  output [GRF_ROB_TAG_W-1:0] lsu_st_cpl_rob;
  output [GRF_EXC_W-1:0] lsu_st_cpl_exc;
  output [GRF_DATA_W-1:0] lsu_st_cpl_data;
  output [GRF_LD_PORTS-1:0] lsu_ld_data_valid;
  output [GRF_LD_PORTS*GRF_ROB_TAG_W-1:0] lsu_ld_data_rob;
  output [GRF_LD_PORTS*GRF_LQ_IDX_W-1:0] lsu_ld_data_lq_idx;
  output [GRF_LD_PORTS*GRF_DATA_W-1:0] lsu_ld_data;
  output lsu_core_ready;

  // --------------------------------------------------------------------------
  // Coherence channels
  // --------------------------------------------------------------------------

  output lsu_req_valid;
  output [GRF_REQ_OPCODE_W-1:0] lsu_req_opcode;
  output [GRF_TXN_W-1:0] lsu_req_txn;
  output [GRF_LINE_ADDR_W-1:0] lsu_req_addr;
  input home_req_credit;
  output lsu_rsp_valid;
  output lsu_rsp_opcode;
  output [GRF_SNPRESP_W-1:0] lsu_rsp_resp;
  output [GRF_SNP_ID_W-1:0] lsu_rsp_id;
  input home_rsp_credit;
  output lsu_dat_valid;
  output lsu_dat_kind;
  output [GRF_SNP_ID_W-1:0] lsu_dat_id;
  output lsu_dat_beat;
  output [GRF_BEAT_W-1:0] lsu_dat_data;
  input home_dat_credit;
  input home_snp_valid;
  input home_snp_opcode;
  input [GRF_SNP_ID_W-1:0] home_snp_id;
  input [GRF_LINE_ADDR_W-1:0] home_snp_addr;
  output lsu_snp_credit;
  input home_rspin_valid;
  input home_rspin_opcode;
  input [GRF_TXN_W-1:0] home_rspin_txn;
  output lsu_rspin_credit;
  input home_dat_valid;
  input [GRF_TXN_W-1:0] home_dat_txn;
  input home_dat_beat;
  input [GRF_GRANT_W-1:0] home_dat_grant;
  input home_dat_error;
  input [GRF_BEAT_W-1:0] home_dat_data;
  output lsu_datin_credit;

  // --------------------------------------------------------------------------
  // AXI4 device master
  // --------------------------------------------------------------------------

  output [GRF_AXI_ID_W-1:0] m_axi_awid;
  output [GRF_AXI_ADDR_W-1:0] m_axi_awaddr;
  output [GRF_AXI_LEN_W-1:0] m_axi_awlen;
  output [GRF_AXI_SIZE_W-1:0] m_axi_awsize;
  output [GRF_AXI_BURST_W-1:0] m_axi_awburst;
  output m_axi_awlock;
  output [GRF_AXI_CACHE_W-1:0] m_axi_awcache;
  output [GRF_AXI_PROT_W-1:0] m_axi_awprot;
  output [GRF_AXI_QOS_W-1:0] m_axi_awqos;
  output m_axi_awvalid;
  input m_axi_awready;
  output [GRF_AXI_DATA_W-1:0] m_axi_wdata;
  output [GRF_AXI_STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [GRF_AXI_ID_W-1:0] m_axi_bid;
  input [GRF_AXI_RESP_W-1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [GRF_AXI_ID_W-1:0] m_axi_arid;
  output [GRF_AXI_ADDR_W-1:0] m_axi_araddr;
  output [GRF_AXI_LEN_W-1:0] m_axi_arlen;
  output [GRF_AXI_SIZE_W-1:0] m_axi_arsize;
  output [GRF_AXI_BURST_W-1:0] m_axi_arburst;
  output m_axi_arlock;
  output [GRF_AXI_CACHE_W-1:0] m_axi_arcache;
  output [GRF_AXI_PROT_W-1:0] m_axi_arprot;
  output [GRF_AXI_QOS_W-1:0] m_axi_arqos;
  output m_axi_arvalid;
  input m_axi_arready;
  input [GRF_AXI_ID_W-1:0] m_axi_rid;
  input [GRF_AXI_DATA_W-1:0] m_axi_rdata;
  input [GRF_AXI_RESP_W-1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  // --------------------------------------------------------------------------
  // APB registers and interrupt
  // --------------------------------------------------------------------------

  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [GRF_APB_ADDR_W-1:0] apb_paddr;
  input [GRF_APB_DATA_W-1:0] apb_pwdata;
  output [GRF_APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output lsu_irq;

  // --------------------------------------------------------------------------
  // Reset and port readiness
  // --------------------------------------------------------------------------

  wire rst_n_sync;
  reg  core_ready_q;

  grf_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      core_ready_q <= 1'b0;
    end else begin
      core_ready_q <= 1'b1;
    end
  end

  assign lsu_core_ready = core_ready_q;

  // --------------------------------------------------------------------------
  // grf_lq outputs
  // --------------------------------------------------------------------------

  wire [1:0] lq_ld_valid_s0;
  wire [9:0] lq_ld_idx_s0;
  wire [15:0] lq_ld_rob_s0;
  wire [87:0] lq_ld_addr_s0;
  wire [3:0] lq_ld_size_s0;
  wire [1:0] lq_ld_signed_s0;
  wire [15:0] lq_ld_ptr_s0;
  wire [1:0] lq_ld_way_known_s0;
  wire [5:0] lq_ld_way_s0;
  wire [1:0] lq_ld_oldest_s0;
  wire lq_rrb_valid;
  wire lq_rrb_held;
  wire [37:0] lq_rrb_line;
  wire [2:0] lq_rrb_way;
  wire [7:0] lq_rrb_ptr;
  wire lq_rrbq_valid;
  wire [37:0] lq_rrbq_line;
  wire [7:0] lq_rrbq_ptr;
  wire lq_dev_valid;
  wire [4:0] lq_dev_idx;
  wire [43:0] lq_dev_addr;
  wire [1:0] lq_dev_size;
  wire lq_dev_signed;
  wire [7:0] lq_dev_rob;
  wire [7:0] lq_dev_ptr;
  wire lq_dev_kill;
  wire [1:0] lq_ev_load;
  wire lq_ev_snp_squash;
  wire lq_clk_gated;

  // --------------------------------------------------------------------------
  // grf_sq outputs
  // --------------------------------------------------------------------------

  wire [7:0] sq_ssn_next;
  wire [15:0] sq_fwd_mask_s2;
  wire [127:0] sq_fwd_data_s2;
  wire [1:0] sq_fwd_partial_s2;
  wire [1:0] sq_fwd_nodata_s2;
  wire [9:0] sq_fwd_wait_idx_s2;
  wire [15:0] sq_fwd_ssn_s2;
  wire sq_lkp_valid_t0;
  wire [4:0] sq_lkp_idx_t0;
  wire [37:0] sq_lkp_line_t0;
  wire [7:0] sq_lkp_ssn_t0;
  wire sq_cmt_valid;
  wire sq_cmt_fence;
  wire [40:0] sq_cmt_dw_addr;
  wire [7:0] sq_cmt_mask;
  wire [63:0] sq_cmt_data;
  wire [7:0] sq_cmt_ssn;
  wire sq_cmt_hint_valid;
  wire [2:0] sq_cmt_way;
  wire sq_cmt_owned;
  wire [7:0] sq_oldest_ssn;
  wire sq_oldest_any;
  wire [7:0] sq_noaddr_ssn;
  wire sq_noaddr_any;
  wire [7:0] sq_atomic_ssn;
  wire sq_atomic_any;
  wire sq_flush_valid;
  wire [7:0] sq_flush_ssn;
  wire sq_st_issued_valid;
  wire [40:0] sq_st_issued_dw_addr;
  wire [7:0] sq_st_issued_mask;
  wire [7:0] sq_st_issued_ssn;
  wire sq_stdata_valid;
  wire [4:0] sq_stdata_idx;
  wire sq_leave_valid;
  wire [4:0] sq_leave_idx;
  wire sq_empty;
  wire sq_line_busy;
  wire sq_rrbq_ok;
  wire sq_atom_valid;
  wire [4:0] sq_atom_idx;
  wire [2:0] sq_atom_type;
  wire [3:0] sq_atom_amo_op;
  wire sq_atom_aq;
  wire sq_atom_rl;
  wire sq_atom_device;
  wire [43:0] sq_atom_addr;
  wire [1:0] sq_atom_size;
  wire [63:0] sq_atom_data;
  wire [7:0] sq_atom_ssn;
  wire [7:0] sq_atom_rob;
  wire sq_cpl_atom_ready;
  wire sq_ev_store;
  wire sq_pwr_gated;

  // --------------------------------------------------------------------------
  // grf_sb outputs
  // --------------------------------------------------------------------------

  wire sb_cmt_ready;
  wire [7:0] sb_ssn_oldest;
  wire sb_ssn_any;
  wire sb_empty;
  wire sb_line_busy;
  wire sb_drn_valid_d0;
  wire [3:0] sb_drn_idx_d0;
  wire [37:0] sb_drn_line_d0;
  wire [2:0] sb_drn_way_d0;
  wire [511:0] sb_drn_data_d0;
  wire [63:0] sb_drn_mask_d0;
  wire sb_drn_ooo_d0;
  wire sb_drn_chain_d0;
  wire sb_rrb_valid_d0;
  wire [37:0] sb_rrb_line_d0;
  wire [2:0] sb_rrb_way_d0;
  wire [7:0] sb_rrb_ptr_d0;
  wire [15:0] sb_rrb_same_d0;
  wire [15:0] sb_lq_same;
  wire [15:0] sb_alloc_vec;
  wire [37:0] sb_alloc_line;
  wire sb_boundary_valid;
  wire sb_bound_valid;
  wire [7:0] sb_bound_ssn;
  wire sb_prb_valid;
  wire [3:0] sb_prb_idx;
  wire [37:0] sb_prb_line;
  wire sb_prb_oldest;
  wire [7:0] sb_prb_ssn;
  wire sb_err_drop_valid;
  wire [37:0] sb_err_drop_line;
  wire [15:0] sb_fwd_mask_s2;
  wire [127:0] sb_fwd_data_s2;
  wire sb_rrbq_ok;
  wire sb_ev_drain;
  wire sb_clk_gated;

  // --------------------------------------------------------------------------
  // grf_rrb outputs
  // --------------------------------------------------------------------------

  wire rrb_sb_grant_d0;
  wire rrb_lq_grant;
  wire rrb_snp_park_m1;
  wire [3:0] rrb_snp_idx_m1;
  wire rrb_rel_valid;
  wire [3:0] rrb_rel_idx;
  wire [37:0] rrb_rel_line;
  wire [2:0] rrb_rel_way;
  wire [5:0] rrb_rel_snp_id;
  wire rrb_rel_unique;
  wire [3:0] rrb_rel_age;
  wire rrb_rel_drn_hit;
  wire [7:0] rrb_pin_mask;
  wire [63:0] rrb_pin_ptr;
  wire [31:0] rrb_pin_idx;
  wire [7:0] rrb_pin_slot_busy;
  wire rrb_repl_rel_valid;
  wire [2:0] rrb_repl_rel_mshr;
  wire rrb_empty;
  wire rrb_full;
  wire [7:0] rrb_max_ptr;
  wire rrb_max_ptr_valid;
  wire rrb_group_full;
  wire rrb_rel_pending;
  wire rrb_ev_park;
  wire rrb_ev_full;
  wire rrb_clk_gated;

  // --------------------------------------------------------------------------
  // grf_dpipe outputs
  // --------------------------------------------------------------------------

  wire [1:0] dp_ld_res_valid_s3;
  wire [9:0] dp_ld_res_idx_s3;
  wire [3:0] dp_ld_res_kind_s3;
  wire [5:0] dp_ld_res_cause_s3;
  wire [3:0] dp_ld_res_exc_s3;
  wire [5:0] dp_ld_res_way_s3;
  wire [1:0] dp_ld_res_hit_s3;
  wire [5:0] dp_ld_res_mshr_s3;
  wire [9:0] dp_ld_res_sq_idx_s3;
  wire [1:0] dp_ld_res_fwd_s3;
  wire [15:0] dp_ld_res_fwd_ssn_s3;
  wire [1:0] dp_pf_train_valid_s3;
  wire [87:0] dp_pf_train_addr_s3;
  wire [1:0] dp_pf_train_miss_s3;
  wire [1:0] dp_fwd_valid_s1;
  wire [81:0] dp_fwd_dw_addr_s1;
  wire [15:0] dp_fwd_mask_s1;
  wire [15:0] dp_fwd_ptr_s1;
  wire dp_lkp_ready_t0;
  wire dp_hint_valid_t2;
  wire [4:0] dp_hint_idx_t2;
  wire dp_hint_hit_t2;
  wire [2:0] dp_hint_way_t2;
  wire dp_hint_owned_t2;
  wire dp_drn_ready_d0;
  wire dp_drn_done_valid_d2;
  wire [3:0] dp_drn_done_idx_d2;
  wire dp_drn_done_ok_d2;
  wire dp_drn_done_lost_d2;
  wire dp_snp_line_valid_m1;
  wire [37:0] dp_snp_line_m1;
  wire dp_snp_unique_m1;
  wire dp_snp_line_valid_m2;
  wire [37:0] dp_snp_line_m2;
  wire dp_park_valid_m1;
  wire [3:0] dp_park_idx_m1;
  wire [5:0] dp_park_snp_id_m1;
  wire dp_park_unique_m1;
  wire dp_rel_ready;
  wire dp_fill_valid;
  wire [37:0] dp_fill_line;
  wire [2:0] dp_fill_way;
  wire [1:0] dp_fill_state;
  wire [2:0] dp_fill_mshr;
  wire dp_lost_valid;
  wire [37:0] dp_lost_line;
  wire [1:0] dp_lost_kind;
  wire dp_fill_used_valid;
  wire [2:0] dp_fill_used_mshr;
  wire dp_pf_used_valid;
  wire [3:0] dp_mreq_valid;
  wire [151:0] dp_mreq_line;
  wire [7:0] dp_mreq_kind;
  wire [3:0] dp_mreq_oldest;
  wire [31:0] dp_mreq_ssn;
  wire dp_mpf_ready;
  wire dp_mpf_done;
  wire dp_mpf_drop;
  wire [2:0] dp_mpf_drop_idx;
  wire dp_vic_valid;
  wire [37:0] dp_vic_line;
  wire [511:0] dp_vic_data;
  wire dp_snp_ready;
  wire dp_wbq_valid_m1;
  wire [37:0] dp_wbq_line_m1;
  wire dp_wbq_cancel_m2;
  wire dp_snp_res_valid_m3;
  wire [5:0] dp_snp_res_id_m3;
  wire [2:0] dp_snp_res_resp_m3;
  wire [511:0] dp_snp_res_data_m3;
  wire dp_snp_res_rel_m3;
  wire [4:0] dp_snp_res_age_m3;
  wire dp_vicq_valid_m1;
  wire [5:0] dp_vicq_set_m1;
  wire [2:0] dp_vicq_mshr_m1;
  wire [7:0] dp_vicq_valid_ways_m1;
  wire [6:0] dp_vicq_plru_m1;
  wire dp_vicq_prefetch_m1;
  wire [7:0] dp_vicq_reserved_m1;
  wire dp_mp_ready;
  wire dp_amo_old_valid;
  wire [63:0] dp_amo_old_data;
  wire [1:0] dp_amo_status;
  wire [2:0] dp_amo_mshr;
  wire dp_atom_ld_ready;
  wire dp_pf_ready;
  wire dp_pf_issued;
  wire dp_pf_dropped;
  wire dp_prb_ready;
  wire dp_prb_res_valid;
  wire [3:0] dp_prb_res_idx;
  wire dp_prb_res_owned;
  wire [2:0] dp_prb_res_way;
  wire dp_prb_res_mshr;
  wire dp_prb_res_retry;
  wire [1:0] dp_ev_way_read;
  wire [1:0] dp_ev_mispred;
  wire [1:0] dp_ev_hit;
  wire [7:0] dp_bank_gated;

  // --------------------------------------------------------------------------
  // grf_mshr outputs
  // --------------------------------------------------------------------------

  wire [3:0] mshr_rsp_valid;
  wire [3:0] mshr_rsp_ok;
  wire [11:0] mshr_rsp_idx;
  wire [3:0] mshr_rsp_hazard;
  wire mshr_free_valid;
  wire [3:0] mshr_busy_count;
  wire mshr_fill_ready;
  wire mshr_mpf_valid;
  wire [2:0] mshr_mpf_idx;
  wire [37:0] mshr_mpf_line;
  wire [1:0] mshr_mpf_beat_mask;
  wire [511:0] mshr_mpf_data;
  wire [1:0] mshr_mpf_grant;
  wire mshr_mpf_prefetch;
  wire mshr_wbb_free;
  wire mshr_err_valid;
  wire [2:0] mshr_err_idx;
  wire [37:0] mshr_err_line;
  wire mshr_req_valid;
  wire [1:0] mshr_req_opcode;
  wire [3:0] mshr_req_txn;
  wire [37:0] mshr_req_line;
  wire mshr_wbdat_valid;
  wire [3:0] mshr_wbdat_txn;
  wire mshr_wbdat_beat;
  wire [255:0] mshr_wbdat_data;
  wire mshr_compack_valid;
  wire [3:0] mshr_compack_txn;
  wire mshr_wbq_hit;
  wire mshr_wbq_queued;
  wire [511:0] mshr_wbq_data;
  wire mshr_q_kept;
  wire mshr_q_has_store;
  wire [7:0] mshr_q_store_ssn;
  wire mshr_q_park_spent;
  wire mshr_clk_gated;
  wire mshr_repl_withdraw;
  wire [2:0] mshr_repl_withdraw_idx;
  wire [2:0] mshr_ev_miss;
  wire mshr_ev_full;

  // --------------------------------------------------------------------------
  // grf_coh outputs
  // --------------------------------------------------------------------------

  wire coh_req_ready;
  wire coh_wbdat_ready;
  wire coh_compack_ready;
  wire coh_wback_valid;
  wire [3:0] coh_wback_txn;
  wire coh_fill_valid;
  wire [3:0] coh_fill_txn;
  wire coh_fill_beat;
  wire [1:0] coh_fill_grant;
  wire coh_fill_error;
  wire [255:0] coh_fill_data;
  wire coh_snp_valid;
  wire [5:0] coh_snp_id;
  wire [37:0] coh_snp_line;
  wire coh_snp_unique;
  wire coh_snp_res_ready;
  wire coh_resv_ok;
  wire [5:0] coh_pin_q_set;
  wire [2:0] coh_mshr_q_idx;
  wire coh_vic_valid_m2;
  wire [2:0] coh_vic_way_m2;
  wire coh_vic_park_m2;
  wire coh_vic_drop_m2;
  wire coh_repl_park_valid;
  wire [3:0] coh_repl_park_idx;
  wire [2:0] coh_repl_park_mshr;
  wire [7:0] coh_repl_park_ptr;
  wire coh_park_lat_valid;
  wire [7:0] coh_park_lat;
  wire coh_ev_snoop;

  // --------------------------------------------------------------------------
  // grf_atom outputs
  // --------------------------------------------------------------------------

  wire atom_sq_ready;
  wire atom_done_valid;
  wire [4:0] atom_done_idx;
  wire atom_cpl_valid;
  wire [7:0] atom_cpl_rob;
  wire [1:0] atom_cpl_exc;
  wire [63:0] atom_cpl_data;
  wire [37:0] atom_line_q;
  wire atom_mp_valid;
  wire [2:0] atom_mp_type;
  wire [3:0] atom_mp_amo_op;
  wire [43:0] atom_mp_addr;
  wire [1:0] atom_mp_size;
  wire [63:0] atom_mp_data;
  wire atom_mp_oldest;
  wire [7:0] atom_mp_ssn;
  wire atom_amo_new_valid;
  wire [63:0] atom_amo_new_data;
  wire atom_amo_new_write;
  wire atom_resv_valid;
  wire [37:0] atom_resv_line;
  wire atom_resv_hold;
  wire atom_dev_ready;
  wire atom_dev_done_valid;
  wire [4:0] atom_dev_done_idx;
  wire [1:0] atom_dev_done_exc;
  wire atom_ld_data_valid;
  wire [7:0] atom_ld_data_rob;
  wire [4:0] atom_ld_data_idx;
  wire [63:0] atom_ld_data;
  wire atom_dev_st_open;
  wire atom_err_dev_valid;
  wire [43:0] atom_err_dev_addr;

  // --------------------------------------------------------------------------
  // grf_pf outputs
  // --------------------------------------------------------------------------

  wire pf_req_valid;
  wire [37:0] pf_req_line;
  wire pf_clk_gated;

  // --------------------------------------------------------------------------
  // grf_regs outputs
  // --------------------------------------------------------------------------

  wire [1:0] regs_mode_active;
  wire regs_mode_pending;
  wire regs_en_prefetch;
  wire regs_en_waypred;
  wire regs_en_rrb;
  wire regs_en_clkgate;

  // --------------------------------------------------------------------------
  // grf_lq
  // --------------------------------------------------------------------------

  grf_lq u_lq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .core_ld_alloc_valid(core_ld_alloc_valid),
      .core_ld_alloc_rob(core_ld_alloc_rob),
      .core_st_alloc_valid(core_st_alloc_valid),
      .core_st_alloc_type(core_st_alloc_type),
      .core_st_alloc_pos(core_st_alloc_pos),
      .core_st_alloc_aq(core_st_alloc_aq),
      .core_st_alloc_fence_pred(core_st_alloc_fence_pred),
      .core_st_alloc_fence_succ(core_st_alloc_fence_succ),
      .core_st_alloc_fence_tso(core_st_alloc_fence_tso),
      .sq_ssn_next(sq_ssn_next),
      .lsu_lq_free(lsu_lq_free),
      .lsu_lq_tail(lsu_lq_tail),
      .core_ld_issue_valid(core_ld_issue_valid),
      .core_ld_issue_lq_idx(core_ld_issue_lq_idx),
      .core_ld_issue_addr(core_ld_issue_addr),
      .core_ld_issue_size(core_ld_issue_size),
      .core_ld_issue_signed(core_ld_issue_signed),
      .core_ld_issue_device(core_ld_issue_device),
      .core_retire_ld(core_retire_ld),
      .core_rob_head(core_rob_head),
      .core_flush_valid(core_flush_valid),
      .core_flush_rob(core_flush_rob),
      .lsu_ld_cpl_valid(lsu_ld_cpl_valid),
      .lsu_ld_cpl_rob(lsu_ld_cpl_rob),
      .lsu_ld_cpl_exc(lsu_ld_cpl_exc),
      .lsu_squash_valid(lsu_squash_valid),
      .lsu_squash_rob(lsu_squash_rob),
      .lq_ld_valid_s0(lq_ld_valid_s0),
      .lq_ld_idx_s0(lq_ld_idx_s0),
      .lq_ld_rob_s0(lq_ld_rob_s0),
      .lq_ld_addr_s0(lq_ld_addr_s0),
      .lq_ld_size_s0(lq_ld_size_s0),
      .lq_ld_signed_s0(lq_ld_signed_s0),
      .lq_ld_ptr_s0(lq_ld_ptr_s0),
      .lq_ld_way_known_s0(lq_ld_way_known_s0),
      .lq_ld_way_s0(lq_ld_way_s0),
      .lq_ld_oldest_s0(lq_ld_oldest_s0),
      .dp_ld_res_valid_s3(dp_ld_res_valid_s3),
      .dp_ld_res_idx_s3(dp_ld_res_idx_s3),
      .dp_ld_res_kind_s3(dp_ld_res_kind_s3),
      .dp_ld_res_cause_s3(dp_ld_res_cause_s3),
      .dp_ld_res_exc_s3(dp_ld_res_exc_s3),
      .dp_ld_res_way_s3(dp_ld_res_way_s3),
      .dp_ld_res_mshr_s3(dp_ld_res_mshr_s3),
      .dp_ld_res_sq_idx_s3(dp_ld_res_sq_idx_s3),
      .dp_ld_res_fwd_s3(dp_ld_res_fwd_s3),
      .dp_ld_res_fwd_ssn_s3(dp_ld_res_fwd_ssn_s3),
      .dp_ld_res_hit_s3(dp_ld_res_hit_s3),
      .sq_leave_valid(sq_leave_valid),
      .sq_leave_idx(sq_leave_idx),
      .sq_stdata_valid(sq_stdata_valid),
      .sq_stdata_idx(sq_stdata_idx),
      .mshr_free_valid(mshr_free_valid),
      .dp_fill_valid(dp_fill_valid),
      .dp_fill_mshr(dp_fill_mshr),
      .mshr_err_valid(mshr_err_valid),
      .mshr_err_idx(mshr_err_idx),
      .sb_ssn_oldest(sb_ssn_oldest),
      .sb_ssn_any(sb_ssn_any),
      .sq_noaddr_ssn(sq_noaddr_ssn),
      .sq_noaddr_any(sq_noaddr_any),
      .sq_atomic_ssn(sq_atomic_ssn),
      .sq_atomic_any(sq_atomic_any),
      .sq_flush_valid(sq_flush_valid),
      .sq_flush_ssn(sq_flush_ssn),
      .sq_st_issued_valid(sq_st_issued_valid),
      .sq_st_issued_dw_addr(sq_st_issued_dw_addr),
      .sq_st_issued_mask(sq_st_issued_mask),
      .sq_st_issued_ssn(sq_st_issued_ssn),
      .dp_lost_valid(dp_lost_valid),
      .dp_lost_line(dp_lost_line),
      .dp_lost_kind(dp_lost_kind),
      .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
      .dp_snp_line_m1(dp_snp_line_m1),
      .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
      .dp_snp_line_m2(dp_snp_line_m2),
      .dp_vicq_valid_m1(dp_vicq_valid_m1),
      .dp_vicq_set_m1(dp_vicq_set_m1),
      .lq_rrb_valid(lq_rrb_valid),
      .lq_rrb_held(lq_rrb_held),
      .lq_rrb_line(lq_rrb_line),
      .lq_rrb_way(lq_rrb_way),
      .lq_rrb_ptr(lq_rrb_ptr),
      .rrb_lq_grant(rrb_lq_grant),
      .rrb_group_full(rrb_group_full),
      .sb_bound_valid(sb_bound_valid),
      .sb_bound_ssn(sb_bound_ssn),
      .lq_rrbq_valid(lq_rrbq_valid),
      .lq_rrbq_line(lq_rrbq_line),
      .lq_rrbq_ptr(lq_rrbq_ptr),
      .sq_rrbq_ok(sq_rrbq_ok),
      .sb_rrbq_ok(sb_rrbq_ok),
      .regs_mode_active(regs_mode_active),
      .regs_mode_pending(regs_mode_pending),
      .regs_en_rrb(regs_en_rrb),
      .regs_en_clkgate(regs_en_clkgate),
      .lq_dev_valid(lq_dev_valid),
      .lq_dev_idx(lq_dev_idx),
      .lq_dev_addr(lq_dev_addr),
      .lq_dev_size(lq_dev_size),
      .lq_dev_signed(lq_dev_signed),
      .lq_dev_rob(lq_dev_rob),
      .lq_dev_ptr(lq_dev_ptr),
      .atom_dev_ready(atom_dev_ready),
      .atom_dev_done_valid(atom_dev_done_valid),
      .atom_dev_done_idx(atom_dev_done_idx),
      .atom_dev_done_exc(atom_dev_done_exc),
      .lq_dev_kill(lq_dev_kill),
      .lq_ev_load(lq_ev_load),
      .lq_ev_snp_squash(lq_ev_snp_squash),
      .lq_clk_gated(lq_clk_gated)
  );

  // --------------------------------------------------------------------------
  // grf_sq
  // --------------------------------------------------------------------------

  grf_sq u_sq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .core_st_alloc_valid(core_st_alloc_valid),
      .core_st_alloc_rob(core_st_alloc_rob),
      .core_st_alloc_type(core_st_alloc_type),
      .core_st_alloc_amo_op(core_st_alloc_amo_op),
      .core_st_alloc_aq(core_st_alloc_aq),
      .core_st_alloc_rl(core_st_alloc_rl),
      .core_st_alloc_fence_pred(core_st_alloc_fence_pred),
      .core_st_alloc_fence_succ(core_st_alloc_fence_succ),
      .core_st_alloc_fence_tso(core_st_alloc_fence_tso),
      .core_st_issue_valid(core_st_issue_valid),
      .core_st_issue_sq_idx(core_st_issue_sq_idx),
      .core_st_issue_addr(core_st_issue_addr),
      .core_st_issue_size(core_st_issue_size),
      .core_st_issue_data(core_st_issue_data),
      .core_st_issue_device(core_st_issue_device),
      .core_retire_st(core_retire_st),
      .core_rob_head(core_rob_head),
      .core_flush_valid(core_flush_valid),
      .core_flush_rob(core_flush_rob),
      .lsu_sq_free(lsu_sq_free),
      .lsu_sq_tail(lsu_sq_tail),
      .lsu_ssn_next(lsu_ssn_next),
      .sq_ssn_next(sq_ssn_next),
      .lsu_st_cpl_valid(lsu_st_cpl_valid),
      .lsu_st_cpl_rob(lsu_st_cpl_rob),
      .lsu_st_cpl_exc(lsu_st_cpl_exc),
      .lsu_st_cpl_data(lsu_st_cpl_data),
      .dp_fwd_valid_s1(dp_fwd_valid_s1),
      .dp_fwd_dw_addr_s1(dp_fwd_dw_addr_s1),
      .dp_fwd_mask_s1(dp_fwd_mask_s1),
      .dp_fwd_ptr_s1(dp_fwd_ptr_s1),
      .sq_fwd_mask_s2(sq_fwd_mask_s2),
      .sq_fwd_data_s2(sq_fwd_data_s2),
      .sq_fwd_partial_s2(sq_fwd_partial_s2),
      .sq_fwd_nodata_s2(sq_fwd_nodata_s2),
      .sq_fwd_wait_idx_s2(sq_fwd_wait_idx_s2),
      .sq_fwd_ssn_s2(sq_fwd_ssn_s2),
      .sq_lkp_valid_t0(sq_lkp_valid_t0),
      .sq_lkp_idx_t0(sq_lkp_idx_t0),
      .sq_lkp_line_t0(sq_lkp_line_t0),
      .sq_lkp_ssn_t0(sq_lkp_ssn_t0),
      .dp_lkp_ready_t0(dp_lkp_ready_t0),
      .dp_hint_valid_t2(dp_hint_valid_t2),
      .dp_hint_idx_t2(dp_hint_idx_t2),
      .dp_hint_hit_t2(dp_hint_hit_t2),
      .dp_hint_way_t2(dp_hint_way_t2),
      .dp_hint_owned_t2(dp_hint_owned_t2),
      .dp_fill_valid(dp_fill_valid),
      .dp_fill_line(dp_fill_line),
      .dp_fill_way(dp_fill_way),
      .dp_fill_state(dp_fill_state),
      .dp_lost_valid(dp_lost_valid),
      .dp_lost_line(dp_lost_line),
      .dp_lost_kind(dp_lost_kind),
      .sq_cmt_valid(sq_cmt_valid),
      .sq_cmt_fence(sq_cmt_fence),
      .sq_cmt_dw_addr(sq_cmt_dw_addr),
      .sq_cmt_mask(sq_cmt_mask),
      .sq_cmt_data(sq_cmt_data),
      .sq_cmt_ssn(sq_cmt_ssn),
      .sq_cmt_hint_valid(sq_cmt_hint_valid),
      .sq_cmt_way(sq_cmt_way),
      .sq_cmt_owned(sq_cmt_owned),
      .sb_cmt_ready(sb_cmt_ready),
      .sb_ssn_oldest(sb_ssn_oldest),
      .sb_ssn_any(sb_ssn_any),
      .regs_mode_pending(regs_mode_pending),
      .regs_en_clkgate(regs_en_clkgate),
      .rrb_max_ptr(rrb_max_ptr),
      .rrb_max_ptr_valid(rrb_max_ptr_valid),
      .coh_resv_ok(coh_resv_ok),
      .atom_dev_st_open(atom_dev_st_open),
      .sq_oldest_ssn(sq_oldest_ssn),
      .sq_oldest_any(sq_oldest_any),
      .sq_noaddr_ssn(sq_noaddr_ssn),
      .sq_noaddr_any(sq_noaddr_any),
      .sq_atomic_ssn(sq_atomic_ssn),
      .sq_atomic_any(sq_atomic_any),
      .sq_flush_valid(sq_flush_valid),
      .sq_flush_ssn(sq_flush_ssn),
      .sq_st_issued_valid(sq_st_issued_valid),
      .sq_st_issued_dw_addr(sq_st_issued_dw_addr),
      .sq_st_issued_mask(sq_st_issued_mask),
      .sq_st_issued_ssn(sq_st_issued_ssn),
      .sq_stdata_valid(sq_stdata_valid),
      .sq_stdata_idx(sq_stdata_idx),
      .sq_leave_valid(sq_leave_valid),
      .sq_leave_idx(sq_leave_idx),
      .sq_empty(sq_empty),
      .sq_line_busy(sq_line_busy),
      .atom_line_q(atom_line_q),
      .lq_rrbq_valid(lq_rrbq_valid),
      .lq_rrbq_line(lq_rrbq_line),
      .lq_rrbq_ptr(lq_rrbq_ptr),
      .sq_rrbq_ok(sq_rrbq_ok),
      .sq_atom_valid(sq_atom_valid),
      .sq_atom_idx(sq_atom_idx),
      .sq_atom_type(sq_atom_type),
      .sq_atom_amo_op(sq_atom_amo_op),
      .sq_atom_aq(sq_atom_aq),
      .sq_atom_rl(sq_atom_rl),
      .sq_atom_device(sq_atom_device),
      .sq_atom_addr(sq_atom_addr),
      .sq_atom_size(sq_atom_size),
      .sq_atom_data(sq_atom_data),
      .sq_atom_ssn(sq_atom_ssn),
      .sq_atom_rob(sq_atom_rob),
      .atom_sq_ready(atom_sq_ready),
      .atom_done_valid(atom_done_valid),
      .atom_done_idx(atom_done_idx),
      .atom_cpl_valid(atom_cpl_valid),
      .atom_cpl_rob(atom_cpl_rob),
      .atom_cpl_exc(atom_cpl_exc),
      .atom_cpl_data(atom_cpl_data),
      .sq_cpl_atom_ready(sq_cpl_atom_ready),
      .sq_ev_store(sq_ev_store),
      .sq_pwr_gated(sq_pwr_gated)
  );

  // --------------------------------------------------------------------------
  // grf_sb
  // --------------------------------------------------------------------------

  grf_sb u_sb (
      .clk(clk),
      .rst_n(rst_n_sync),
      .regs_mode_active(regs_mode_active),
      .regs_mode_pending(regs_mode_pending),
      .regs_en_rrb(regs_en_rrb),
      .regs_en_clkgate(regs_en_clkgate),
      .sq_cmt_valid(sq_cmt_valid),
      .sq_cmt_fence(sq_cmt_fence),
      .sq_cmt_dw_addr(sq_cmt_dw_addr),
      .sq_cmt_mask(sq_cmt_mask),
      .sq_cmt_data(sq_cmt_data),
      .sq_cmt_ssn(sq_cmt_ssn),
      .sq_cmt_hint_valid(sq_cmt_hint_valid),
      .sq_cmt_way(sq_cmt_way),
      .sq_cmt_owned(sq_cmt_owned),
      .sb_cmt_ready(sb_cmt_ready),
      .sq_oldest_ssn(sq_oldest_ssn),
      .sq_oldest_any(sq_oldest_any),
      .sb_ssn_oldest(sb_ssn_oldest),
      .sb_ssn_any(sb_ssn_any),
      .sb_empty(sb_empty),
      .atom_line_q(atom_line_q),
      .sb_line_busy(sb_line_busy),
      .sb_drn_valid_d0(sb_drn_valid_d0),
      .sb_drn_idx_d0(sb_drn_idx_d0),
      .sb_drn_line_d0(sb_drn_line_d0),
      .sb_drn_way_d0(sb_drn_way_d0),
      .sb_drn_data_d0(sb_drn_data_d0),
      .sb_drn_mask_d0(sb_drn_mask_d0),
      .sb_drn_ooo_d0(sb_drn_ooo_d0),
      .sb_drn_chain_d0(sb_drn_chain_d0),
      .dp_drn_ready_d0(dp_drn_ready_d0),
      .sb_rrb_valid_d0(sb_rrb_valid_d0),
      .sb_rrb_line_d0(sb_rrb_line_d0),
      .sb_rrb_way_d0(sb_rrb_way_d0),
      .sb_rrb_ptr_d0(sb_rrb_ptr_d0),
      .rrb_sb_grant_d0(rrb_sb_grant_d0),
      .sb_rrb_same_d0(sb_rrb_same_d0),
      .lq_rrb_line(lq_rrb_line),
      .sb_lq_same(sb_lq_same),
      .sb_alloc_vec(sb_alloc_vec),
      .sb_alloc_line(sb_alloc_line),
      .sb_boundary_valid(sb_boundary_valid),
      .sb_bound_valid(sb_bound_valid),
      .sb_bound_ssn(sb_bound_ssn),
      .rrb_group_full(rrb_group_full),
      .rrb_rel_pending(rrb_rel_pending),
      .coh_resv_ok(coh_resv_ok),
      .rrb_max_ptr(rrb_max_ptr),
      .rrb_max_ptr_valid(rrb_max_ptr_valid),
      .dp_drn_done_valid_d2(dp_drn_done_valid_d2),
      .dp_drn_done_idx_d2(dp_drn_done_idx_d2),
      .dp_drn_done_ok_d2(dp_drn_done_ok_d2),
      .dp_drn_done_lost_d2(dp_drn_done_lost_d2),
      .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
      .dp_snp_line_m1(dp_snp_line_m1),
      .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
      .dp_snp_line_m2(dp_snp_line_m2),
      .dp_fill_valid(dp_fill_valid),
      .dp_fill_line(dp_fill_line),
      .dp_fill_way(dp_fill_way),
      .dp_fill_state(dp_fill_state),
      .dp_lost_valid(dp_lost_valid),
      .dp_lost_line(dp_lost_line),
      .sb_prb_valid(sb_prb_valid),
      .sb_prb_idx(sb_prb_idx),
      .sb_prb_line(sb_prb_line),
      .sb_prb_oldest(sb_prb_oldest),
      .sb_prb_ssn(sb_prb_ssn),
      .dp_prb_ready(dp_prb_ready),
      .dp_prb_res_valid(dp_prb_res_valid),
      .dp_prb_res_idx(dp_prb_res_idx),
      .dp_prb_res_owned(dp_prb_res_owned),
      .dp_prb_res_way(dp_prb_res_way),
      .dp_prb_res_mshr(dp_prb_res_mshr),
      .dp_prb_res_retry(dp_prb_res_retry),
      .mshr_err_valid(mshr_err_valid),
      .mshr_err_line(mshr_err_line),
      .sb_err_drop_valid(sb_err_drop_valid),
      .sb_err_drop_line(sb_err_drop_line),
      .dp_fwd_valid_s1(dp_fwd_valid_s1),
      .dp_fwd_dw_addr_s1(dp_fwd_dw_addr_s1),
      .dp_fwd_mask_s1(dp_fwd_mask_s1),
      .sb_fwd_mask_s2(sb_fwd_mask_s2),
      .sb_fwd_data_s2(sb_fwd_data_s2),
      .lq_rrbq_valid(lq_rrbq_valid),
      .lq_rrbq_line(lq_rrbq_line),
      .sb_rrbq_ok(sb_rrbq_ok),
      .sb_ev_drain(sb_ev_drain),
      .sb_clk_gated(sb_clk_gated)
  );

  // --------------------------------------------------------------------------
  // grf_rrb
  // --------------------------------------------------------------------------

  grf_rrb u_rrb (
      .clk(clk),
      .rst_n(rst_n_sync),
      .regs_mode_active(regs_mode_active),
      .regs_mode_pending(regs_mode_pending),
      .regs_en_rrb(regs_en_rrb),
      .regs_en_clkgate(regs_en_clkgate),
      .sb_rrb_valid_d0(sb_rrb_valid_d0),
      .sb_rrb_line_d0(sb_rrb_line_d0),
      .sb_rrb_way_d0(sb_rrb_way_d0),
      .sb_rrb_ptr_d0(sb_rrb_ptr_d0),
      .rrb_sb_grant_d0(rrb_sb_grant_d0),
      .sb_drn_idx_d0(sb_drn_idx_d0),
      .sb_rrb_same_d0(sb_rrb_same_d0),
      .sb_lq_same(sb_lq_same),
      .sb_alloc_vec(sb_alloc_vec),
      .sb_alloc_line(sb_alloc_line),
      .sb_boundary_valid(sb_boundary_valid),
      .sb_bound_valid(sb_bound_valid),
      .sb_bound_ssn(sb_bound_ssn),
      .lq_rrb_valid(lq_rrb_valid),
      .lq_rrb_held(lq_rrb_held),
      .lq_rrb_line(lq_rrb_line),
      .lq_rrb_way(lq_rrb_way),
      .lq_rrb_ptr(lq_rrb_ptr),
      .rrb_lq_grant(rrb_lq_grant),
      .sb_ssn_oldest(sb_ssn_oldest),
      .sb_ssn_any(sb_ssn_any),
      .sq_flush_valid(sq_flush_valid),
      .sq_flush_ssn(sq_flush_ssn),
      .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
      .dp_snp_line_m1(dp_snp_line_m1),
      .dp_snp_unique_m1(dp_snp_unique_m1),
      .rrb_snp_park_m1(rrb_snp_park_m1),
      .rrb_snp_idx_m1(rrb_snp_idx_m1),
      .dp_park_valid_m1(dp_park_valid_m1),
      .dp_park_idx_m1(dp_park_idx_m1),
      .dp_park_snp_id_m1(dp_park_snp_id_m1),
      .dp_park_unique_m1(dp_park_unique_m1),
      .rrb_rel_valid(rrb_rel_valid),
      .rrb_rel_idx(rrb_rel_idx),
      .rrb_rel_line(rrb_rel_line),
      .rrb_rel_way(rrb_rel_way),
      .rrb_rel_snp_id(rrb_rel_snp_id),
      .rrb_rel_unique(rrb_rel_unique),
      .rrb_rel_age(rrb_rel_age),
      .rrb_rel_drn_hit(rrb_rel_drn_hit),
      .dp_rel_ready(dp_rel_ready),
      .dp_snp_res_valid_m3(dp_snp_res_valid_m3),
      .dp_snp_res_rel_m3(dp_snp_res_rel_m3),
      .coh_snp_res_ready(coh_snp_res_ready),
      .dp_vicq_valid_m1(dp_vicq_valid_m1),
      .coh_pin_q_set(coh_pin_q_set),
      .rrb_pin_mask(rrb_pin_mask),
      .rrb_pin_ptr(rrb_pin_ptr),
      .rrb_pin_idx(rrb_pin_idx),
      .rrb_pin_slot_busy(rrb_pin_slot_busy),
      .coh_repl_park_valid(coh_repl_park_valid),
      .coh_repl_park_idx(coh_repl_park_idx),
      .coh_repl_park_mshr(coh_repl_park_mshr),
      .coh_repl_park_ptr(coh_repl_park_ptr),
      .mshr_repl_withdraw(mshr_repl_withdraw),
      .mshr_repl_withdraw_idx(mshr_repl_withdraw_idx),
      .rrb_repl_rel_valid(rrb_repl_rel_valid),
      .rrb_repl_rel_mshr(rrb_repl_rel_mshr),
      .rrb_empty(rrb_empty),
      .rrb_full(rrb_full),
      .rrb_max_ptr(rrb_max_ptr),
      .rrb_max_ptr_valid(rrb_max_ptr_valid),
      .rrb_group_full(rrb_group_full),
      .rrb_rel_pending(rrb_rel_pending),
      .rrb_ev_park(rrb_ev_park),
      .rrb_ev_full(rrb_ev_full),
      .rrb_clk_gated(rrb_clk_gated)
  );

  // --------------------------------------------------------------------------
  // grf_dpipe
  // --------------------------------------------------------------------------

  // Device load data, without that of a load a flush removed
  wire atom_ld_data_live = atom_ld_data_valid & ~lq_dev_kill;

  grf_dpipe u_dpipe (
      .clk(clk),
      .rst_n(rst_n_sync),
      .regs_en_waypred(regs_en_waypred),
      .regs_en_clkgate(regs_en_clkgate),
      .core_flush_valid(core_flush_valid),
      .core_flush_rob(core_flush_rob),
      .lq_ld_valid_s0(lq_ld_valid_s0),
      .lq_ld_idx_s0(lq_ld_idx_s0),
      .lq_ld_rob_s0(lq_ld_rob_s0),
      .lq_ld_addr_s0(lq_ld_addr_s0),
      .lq_ld_size_s0(lq_ld_size_s0),
      .lq_ld_signed_s0(lq_ld_signed_s0),
      .lq_ld_ptr_s0(lq_ld_ptr_s0),
      .lq_ld_way_known_s0(lq_ld_way_known_s0),
      .lq_ld_way_s0(lq_ld_way_s0),
      .lq_ld_oldest_s0(lq_ld_oldest_s0),
      .dp_ld_res_valid_s3(dp_ld_res_valid_s3),
      .dp_ld_res_idx_s3(dp_ld_res_idx_s3),
      .dp_ld_res_kind_s3(dp_ld_res_kind_s3),
      .dp_ld_res_cause_s3(dp_ld_res_cause_s3),
      .dp_ld_res_exc_s3(dp_ld_res_exc_s3),
      .dp_ld_res_way_s3(dp_ld_res_way_s3),
      .dp_ld_res_hit_s3(dp_ld_res_hit_s3),
      .dp_ld_res_mshr_s3(dp_ld_res_mshr_s3),
      .dp_ld_res_sq_idx_s3(dp_ld_res_sq_idx_s3),
      .dp_ld_res_fwd_s3(dp_ld_res_fwd_s3),
      .dp_ld_res_fwd_ssn_s3(dp_ld_res_fwd_ssn_s3),
      .dp_pf_train_valid_s3(dp_pf_train_valid_s3),
      .dp_pf_train_addr_s3(dp_pf_train_addr_s3),
      .dp_pf_train_miss_s3(dp_pf_train_miss_s3),
      .lsu_ld_data_valid(lsu_ld_data_valid),
      .lsu_ld_data_rob(lsu_ld_data_rob),
      .lsu_ld_data_lq_idx(lsu_ld_data_lq_idx),
      .lsu_ld_data(lsu_ld_data),
      .dp_fwd_valid_s1(dp_fwd_valid_s1),
      .dp_fwd_dw_addr_s1(dp_fwd_dw_addr_s1),
      .dp_fwd_mask_s1(dp_fwd_mask_s1),
      .dp_fwd_ptr_s1(dp_fwd_ptr_s1),
      .sq_fwd_mask_s2(sq_fwd_mask_s2),
      .sq_fwd_data_s2(sq_fwd_data_s2),
      .sq_fwd_partial_s2(sq_fwd_partial_s2),
      .sq_fwd_nodata_s2(sq_fwd_nodata_s2),
      .sq_fwd_wait_idx_s2(sq_fwd_wait_idx_s2),
      .sq_fwd_ssn_s2(sq_fwd_ssn_s2),
      .sb_fwd_mask_s2(sb_fwd_mask_s2),
      .sb_fwd_data_s2(sb_fwd_data_s2),
      .sq_lkp_valid_t0(sq_lkp_valid_t0),
      .sq_lkp_idx_t0(sq_lkp_idx_t0),
      .sq_lkp_line_t0(sq_lkp_line_t0),
      .sq_lkp_ssn_t0(sq_lkp_ssn_t0),
      .dp_lkp_ready_t0(dp_lkp_ready_t0),
      .dp_hint_valid_t2(dp_hint_valid_t2),
      .dp_hint_idx_t2(dp_hint_idx_t2),
      .dp_hint_hit_t2(dp_hint_hit_t2),
      .dp_hint_way_t2(dp_hint_way_t2),
      .dp_hint_owned_t2(dp_hint_owned_t2),
      .sb_drn_valid_d0(sb_drn_valid_d0),
      .sb_drn_idx_d0(sb_drn_idx_d0),
      .sb_drn_line_d0(sb_drn_line_d0),
      .sb_drn_way_d0(sb_drn_way_d0),
      .sb_drn_data_d0(sb_drn_data_d0),
      .sb_drn_mask_d0(sb_drn_mask_d0),
      .sb_drn_chain_d0(sb_drn_chain_d0),
      .sb_rrb_valid_d0(sb_rrb_valid_d0),
      .rrb_sb_grant_d0(rrb_sb_grant_d0),
      .dp_drn_ready_d0(dp_drn_ready_d0),
      .dp_drn_done_valid_d2(dp_drn_done_valid_d2),
      .dp_drn_done_idx_d2(dp_drn_done_idx_d2),
      .dp_drn_done_ok_d2(dp_drn_done_ok_d2),
      .dp_drn_done_lost_d2(dp_drn_done_lost_d2),
      .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
      .dp_snp_line_m1(dp_snp_line_m1),
      .dp_snp_unique_m1(dp_snp_unique_m1),
      .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
      .dp_snp_line_m2(dp_snp_line_m2),
      .rrb_snp_park_m1(rrb_snp_park_m1),
      .rrb_snp_idx_m1(rrb_snp_idx_m1),
      .dp_park_valid_m1(dp_park_valid_m1),
      .dp_park_idx_m1(dp_park_idx_m1),
      .dp_park_snp_id_m1(dp_park_snp_id_m1),
      .dp_park_unique_m1(dp_park_unique_m1),
      .rrb_rel_valid(rrb_rel_valid),
      .rrb_rel_line(rrb_rel_line),
      .rrb_rel_snp_id(rrb_rel_snp_id),
      .rrb_rel_unique(rrb_rel_unique),
      .rrb_rel_age(rrb_rel_age),
      .rrb_rel_drn_hit(rrb_rel_drn_hit),
      .dp_rel_ready(dp_rel_ready),
      .dp_fill_valid(dp_fill_valid),
      .dp_fill_line(dp_fill_line),
      .dp_fill_way(dp_fill_way),
      .dp_fill_state(dp_fill_state),
      .dp_fill_mshr(dp_fill_mshr),
      .dp_lost_valid(dp_lost_valid),
      .dp_lost_line(dp_lost_line),
      .dp_lost_kind(dp_lost_kind),
      .dp_fill_used_valid(dp_fill_used_valid),
      .dp_fill_used_mshr(dp_fill_used_mshr),
      .dp_pf_used_valid(dp_pf_used_valid),
      .dp_mreq_valid(dp_mreq_valid),
      .dp_mreq_line(dp_mreq_line),
      .dp_mreq_kind(dp_mreq_kind),
      .dp_mreq_oldest(dp_mreq_oldest),
      .dp_mreq_ssn(dp_mreq_ssn),
      .mshr_rsp_valid(mshr_rsp_valid),
      .mshr_rsp_ok(mshr_rsp_ok),
      .mshr_rsp_idx(mshr_rsp_idx),
      .mshr_rsp_hazard(mshr_rsp_hazard),
      .mshr_mpf_valid(mshr_mpf_valid),
      .mshr_mpf_idx(mshr_mpf_idx),
      .mshr_mpf_line(mshr_mpf_line),
      .mshr_mpf_beat_mask(mshr_mpf_beat_mask),
      .mshr_mpf_data(mshr_mpf_data),
      .mshr_mpf_grant(mshr_mpf_grant),
      .mshr_mpf_prefetch(mshr_mpf_prefetch),
      .dp_mpf_ready(dp_mpf_ready),
      .dp_mpf_done(dp_mpf_done),
      .dp_mpf_drop(dp_mpf_drop),
      .dp_mpf_drop_idx(dp_mpf_drop_idx),
      .dp_vic_valid(dp_vic_valid),
      .dp_vic_line(dp_vic_line),
      .dp_vic_data(dp_vic_data),
      .mshr_wbb_free(mshr_wbb_free),
      .coh_snp_valid(coh_snp_valid),
      .coh_snp_id(coh_snp_id),
      .coh_snp_line(coh_snp_line),
      .coh_snp_unique(coh_snp_unique),
      .dp_snp_ready(dp_snp_ready),
      .dp_wbq_valid_m1(dp_wbq_valid_m1),
      .dp_wbq_line_m1(dp_wbq_line_m1),
      .mshr_wbq_hit(mshr_wbq_hit),
      .mshr_wbq_queued(mshr_wbq_queued),
      .mshr_wbq_data(mshr_wbq_data),
      .dp_wbq_cancel_m2(dp_wbq_cancel_m2),
      .dp_snp_res_valid_m3(dp_snp_res_valid_m3),
      .dp_snp_res_id_m3(dp_snp_res_id_m3),
      .dp_snp_res_resp_m3(dp_snp_res_resp_m3),
      .dp_snp_res_data_m3(dp_snp_res_data_m3),
      .dp_snp_res_rel_m3(dp_snp_res_rel_m3),
      .dp_snp_res_age_m3(dp_snp_res_age_m3),
      .coh_snp_res_ready(coh_snp_res_ready),
      .dp_vicq_valid_m1(dp_vicq_valid_m1),
      .dp_vicq_set_m1(dp_vicq_set_m1),
      .dp_vicq_mshr_m1(dp_vicq_mshr_m1),
      .dp_vicq_valid_ways_m1(dp_vicq_valid_ways_m1),
      .dp_vicq_plru_m1(dp_vicq_plru_m1),
      .dp_vicq_prefetch_m1(dp_vicq_prefetch_m1),
      .dp_vicq_reserved_m1(dp_vicq_reserved_m1),
      .coh_vic_valid_m2(coh_vic_valid_m2),
      .coh_vic_way_m2(coh_vic_way_m2),
      .coh_vic_park_m2(coh_vic_park_m2),
      .coh_vic_drop_m2(coh_vic_drop_m2),
      .atom_mp_valid(atom_mp_valid),
      .atom_mp_type(atom_mp_type),
      .atom_mp_addr(atom_mp_addr),
      .atom_mp_size(atom_mp_size),
      .atom_mp_oldest(atom_mp_oldest),
      .atom_mp_ssn(atom_mp_ssn),
      .dp_mp_ready(dp_mp_ready),
      .dp_amo_old_valid(dp_amo_old_valid),
      .dp_amo_old_data(dp_amo_old_data),
      .dp_amo_status(dp_amo_status),
      .dp_amo_mshr(dp_amo_mshr),
      .atom_amo_new_valid(atom_amo_new_valid),
      .atom_amo_new_data(atom_amo_new_data),
      .atom_amo_new_write(atom_amo_new_write),
      .atom_ld_data_valid(atom_ld_data_live),
      .atom_ld_data_rob(atom_ld_data_rob),
      .atom_ld_data_idx(atom_ld_data_idx),
      .atom_ld_data(atom_ld_data),
      .dp_atom_ld_ready(dp_atom_ld_ready),
      .pf_req_valid(pf_req_valid),
      .pf_req_line(pf_req_line),
      .dp_pf_ready(dp_pf_ready),
      .dp_pf_issued(dp_pf_issued),
      .dp_pf_dropped(dp_pf_dropped),
      .sb_prb_valid(sb_prb_valid),
      .sb_prb_idx(sb_prb_idx),
      .sb_prb_line(sb_prb_line),
      .sb_prb_oldest(sb_prb_oldest),
      .sb_prb_ssn(sb_prb_ssn),
      .dp_prb_ready(dp_prb_ready),
      .dp_prb_res_valid(dp_prb_res_valid),
      .dp_prb_res_idx(dp_prb_res_idx),
      .dp_prb_res_owned(dp_prb_res_owned),
      .dp_prb_res_way(dp_prb_res_way),
      .dp_prb_res_mshr(dp_prb_res_mshr),
      .dp_prb_res_retry(dp_prb_res_retry),
      .dp_ev_way_read(dp_ev_way_read),
      .dp_ev_mispred(dp_ev_mispred),
      .dp_ev_hit(dp_ev_hit),
      .dp_bank_gated(dp_bank_gated)
  );

  // --------------------------------------------------------------------------
  // grf_mshr
  // --------------------------------------------------------------------------

  grf_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n_sync),
      .regs_en_clkgate(regs_en_clkgate),
      .dp_mreq_valid(dp_mreq_valid),
      .dp_mreq_line(dp_mreq_line),
      .dp_mreq_kind(dp_mreq_kind),
      .dp_mreq_oldest(dp_mreq_oldest),
      .dp_mreq_ssn(dp_mreq_ssn),
      .mshr_rsp_valid(mshr_rsp_valid),
      .mshr_rsp_ok(mshr_rsp_ok),
      .mshr_rsp_idx(mshr_rsp_idx),
      .mshr_rsp_hazard(mshr_rsp_hazard),
      .mshr_free_valid(mshr_free_valid),
      .mshr_busy_count(mshr_busy_count),
      .coh_fill_valid(coh_fill_valid),
      .coh_fill_txn(coh_fill_txn),
      .coh_fill_beat(coh_fill_beat),
      .coh_fill_grant(coh_fill_grant),
      .coh_fill_error(coh_fill_error),
      .coh_fill_data(coh_fill_data),
      .mshr_fill_ready(mshr_fill_ready),
      .mshr_mpf_valid(mshr_mpf_valid),
      .mshr_mpf_idx(mshr_mpf_idx),
      .mshr_mpf_line(mshr_mpf_line),
      .mshr_mpf_beat_mask(mshr_mpf_beat_mask),
      .mshr_mpf_data(mshr_mpf_data),
      .mshr_mpf_grant(mshr_mpf_grant),
      .mshr_mpf_prefetch(mshr_mpf_prefetch),
      .dp_mpf_ready(dp_mpf_ready),
      .dp_mpf_done(dp_mpf_done),
      .dp_fill_mshr(dp_fill_mshr),
      .dp_mpf_drop(dp_mpf_drop),
      .dp_mpf_drop_idx(dp_mpf_drop_idx),
      .dp_vic_valid(dp_vic_valid),
      .dp_vic_line(dp_vic_line),
      .dp_vic_data(dp_vic_data),
      .mshr_wbb_free(mshr_wbb_free),
      .mshr_err_valid(mshr_err_valid),
      .mshr_err_idx(mshr_err_idx),
      .mshr_err_line(mshr_err_line),
      .mshr_req_valid(mshr_req_valid),
      .mshr_req_opcode(mshr_req_opcode),
      .mshr_req_txn(mshr_req_txn),
      .mshr_req_line(mshr_req_line),
      .coh_req_ready(coh_req_ready),
      .mshr_wbdat_valid(mshr_wbdat_valid),
      .mshr_wbdat_txn(mshr_wbdat_txn),
      .mshr_wbdat_beat(mshr_wbdat_beat),
      .mshr_wbdat_data(mshr_wbdat_data),
      .coh_wbdat_ready(coh_wbdat_ready),
      .mshr_compack_valid(mshr_compack_valid),
      .mshr_compack_txn(mshr_compack_txn),
      .coh_compack_ready(coh_compack_ready),
      .coh_wback_valid(coh_wback_valid),
      .coh_wback_txn(coh_wback_txn),
      .dp_wbq_valid_m1(dp_wbq_valid_m1),
      .dp_wbq_line_m1(dp_wbq_line_m1),
      .mshr_wbq_hit(mshr_wbq_hit),
      .mshr_wbq_queued(mshr_wbq_queued),
      .mshr_wbq_data(mshr_wbq_data),
      .dp_wbq_cancel_m2(dp_wbq_cancel_m2),
      .coh_mshr_q_idx(coh_mshr_q_idx),
      .mshr_q_kept(mshr_q_kept),
      .mshr_q_has_store(mshr_q_has_store),
      .mshr_q_store_ssn(mshr_q_store_ssn),
      .mshr_q_park_spent(mshr_q_park_spent),
      .coh_repl_park_valid(coh_repl_park_valid),
      .coh_repl_park_mshr(coh_repl_park_mshr),
      .coh_repl_park_ptr(coh_repl_park_ptr),
      .mshr_repl_withdraw(mshr_repl_withdraw),
      .mshr_repl_withdraw_idx(mshr_repl_withdraw_idx),
      .rrb_repl_rel_valid(rrb_repl_rel_valid),
      .rrb_repl_rel_mshr(rrb_repl_rel_mshr),
      .dp_fill_used_valid(dp_fill_used_valid),
      .dp_fill_used_mshr(dp_fill_used_mshr),
      .mshr_ev_miss(mshr_ev_miss),
      .mshr_ev_full(mshr_ev_full),
      .mshr_clk_gated(mshr_clk_gated)
  );

  // --------------------------------------------------------------------------
  // grf_coh
  // --------------------------------------------------------------------------

  grf_coh u_coh (
      .clk(clk),
      .rst_n(rst_n_sync),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_opcode(lsu_req_opcode),
      .lsu_req_txn(lsu_req_txn),
      .lsu_req_addr(lsu_req_addr),
      .home_req_credit(home_req_credit),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_opcode(lsu_rsp_opcode),
      .lsu_rsp_resp(lsu_rsp_resp),
      .lsu_rsp_id(lsu_rsp_id),
      .home_rsp_credit(home_rsp_credit),
      .lsu_dat_valid(lsu_dat_valid),
      .lsu_dat_kind(lsu_dat_kind),
      .lsu_dat_id(lsu_dat_id),
      .lsu_dat_beat(lsu_dat_beat),
      .lsu_dat_data(lsu_dat_data),
      .home_dat_credit(home_dat_credit),
      .home_snp_valid(home_snp_valid),
      .home_snp_opcode(home_snp_opcode),
      .home_snp_id(home_snp_id),
      .home_snp_addr(home_snp_addr),
      .lsu_snp_credit(lsu_snp_credit),
      .home_rspin_valid(home_rspin_valid),
      .home_rspin_opcode(home_rspin_opcode),
      .home_rspin_txn(home_rspin_txn),
      .lsu_rspin_credit(lsu_rspin_credit),
      .home_dat_valid(home_dat_valid),
      .home_dat_txn(home_dat_txn),
      .home_dat_beat(home_dat_beat),
      .home_dat_grant(home_dat_grant),
      .home_dat_error(home_dat_error),
      .home_dat_data(home_dat_data),
      .lsu_datin_credit(lsu_datin_credit),
      .mshr_req_valid(mshr_req_valid),
      .mshr_req_opcode(mshr_req_opcode),
      .mshr_req_txn(mshr_req_txn),
      .mshr_req_line(mshr_req_line),
      .coh_req_ready(coh_req_ready),
      .mshr_wbdat_valid(mshr_wbdat_valid),
      .mshr_wbdat_txn(mshr_wbdat_txn),
      .mshr_wbdat_beat(mshr_wbdat_beat),
      .mshr_wbdat_data(mshr_wbdat_data),
      .coh_wbdat_ready(coh_wbdat_ready),
      .mshr_compack_valid(mshr_compack_valid),
      .mshr_compack_txn(mshr_compack_txn),
      .coh_compack_ready(coh_compack_ready),
      .coh_wback_valid(coh_wback_valid),
      .coh_wback_txn(coh_wback_txn),
      .coh_fill_valid(coh_fill_valid),
      .coh_fill_txn(coh_fill_txn),
      .coh_fill_beat(coh_fill_beat),
      .coh_fill_grant(coh_fill_grant),
      .coh_fill_error(coh_fill_error),
      .coh_fill_data(coh_fill_data),
      .mshr_fill_ready(mshr_fill_ready),
      .coh_snp_valid(coh_snp_valid),
      .coh_snp_id(coh_snp_id),
      .coh_snp_line(coh_snp_line),
      .coh_snp_unique(coh_snp_unique),
      .dp_snp_ready(dp_snp_ready),
      .atom_resv_valid(atom_resv_valid),
      .atom_resv_line(atom_resv_line),
      .atom_resv_hold(atom_resv_hold),
      .dp_snp_res_valid_m3(dp_snp_res_valid_m3),
      .dp_snp_res_id_m3(dp_snp_res_id_m3),
      .dp_snp_res_resp_m3(dp_snp_res_resp_m3),
      .dp_snp_res_data_m3(dp_snp_res_data_m3),
      .dp_snp_res_rel_m3(dp_snp_res_rel_m3),
      .dp_snp_res_age_m3(dp_snp_res_age_m3),
      .coh_snp_res_ready(coh_snp_res_ready),
      .dp_park_valid_m1(dp_park_valid_m1),
      .dp_rel_ready(dp_rel_ready),
      .coh_resv_ok(coh_resv_ok),
      .dp_vicq_valid_m1(dp_vicq_valid_m1),
      .dp_vicq_set_m1(dp_vicq_set_m1),
      .dp_vicq_mshr_m1(dp_vicq_mshr_m1),
      .dp_vicq_valid_ways_m1(dp_vicq_valid_ways_m1),
      .dp_vicq_plru_m1(dp_vicq_plru_m1),
      .dp_vicq_prefetch_m1(dp_vicq_prefetch_m1),
      .dp_vicq_reserved_m1(dp_vicq_reserved_m1),
      .coh_pin_q_set(coh_pin_q_set),
      .coh_mshr_q_idx(coh_mshr_q_idx),
      .rrb_pin_mask(rrb_pin_mask),
      .rrb_pin_ptr(rrb_pin_ptr),
      .rrb_pin_idx(rrb_pin_idx),
      .rrb_pin_slot_busy(rrb_pin_slot_busy),
      .mshr_q_kept(mshr_q_kept),
      .mshr_q_has_store(mshr_q_has_store),
      .mshr_q_store_ssn(mshr_q_store_ssn),
      .mshr_q_park_spent(mshr_q_park_spent),
      .coh_vic_valid_m2(coh_vic_valid_m2),
      .coh_vic_way_m2(coh_vic_way_m2),
      .coh_vic_park_m2(coh_vic_park_m2),
      .coh_vic_drop_m2(coh_vic_drop_m2),
      .coh_repl_park_valid(coh_repl_park_valid),
      .coh_repl_park_idx(coh_repl_park_idx),
      .coh_repl_park_mshr(coh_repl_park_mshr),
      .coh_repl_park_ptr(coh_repl_park_ptr),
      .coh_park_lat_valid(coh_park_lat_valid),
      .coh_park_lat(coh_park_lat),
      .coh_ev_snoop(coh_ev_snoop)
  );

  // --------------------------------------------------------------------------
  // grf_atom
  // --------------------------------------------------------------------------

  grf_atom u_atom (
      .clk(clk),
      .rst_n(rst_n_sync),
      .regs_mode_active(regs_mode_active),
      .regs_mode_pending(regs_mode_pending),
      .sq_atom_valid(sq_atom_valid),
      .sq_atom_idx(sq_atom_idx),
      .sq_atom_type(sq_atom_type),
      .sq_atom_amo_op(sq_atom_amo_op),
      .sq_atom_aq(sq_atom_aq),
      .sq_atom_rl(sq_atom_rl),
      .sq_atom_device(sq_atom_device),
      .sq_atom_addr(sq_atom_addr),
      .sq_atom_size(sq_atom_size),
      .sq_atom_data(sq_atom_data),
      .sq_atom_ssn(sq_atom_ssn),
      .sq_atom_rob(sq_atom_rob),
      .atom_sq_ready(atom_sq_ready),
      .atom_done_valid(atom_done_valid),
      .atom_done_idx(atom_done_idx),
      .atom_cpl_valid(atom_cpl_valid),
      .atom_cpl_rob(atom_cpl_rob),
      .atom_cpl_exc(atom_cpl_exc),
      .atom_cpl_data(atom_cpl_data),
      .sq_cpl_atom_ready(sq_cpl_atom_ready),
      .coh_resv_ok(coh_resv_ok),
      .sb_ssn_oldest(sb_ssn_oldest),
      .sb_ssn_any(sb_ssn_any),
      .sb_line_busy(sb_line_busy),
      .sq_line_busy(sq_line_busy),
      .atom_line_q(atom_line_q),
      .atom_mp_valid(atom_mp_valid),
      .atom_mp_type(atom_mp_type),
      .atom_mp_amo_op(atom_mp_amo_op),
      .atom_mp_addr(atom_mp_addr),
      .atom_mp_size(atom_mp_size),
      .atom_mp_data(atom_mp_data),
      .atom_mp_oldest(atom_mp_oldest),
      .atom_mp_ssn(atom_mp_ssn),
      .dp_mp_ready(dp_mp_ready),
      .dp_amo_old_valid(dp_amo_old_valid),
      .dp_amo_old_data(dp_amo_old_data),
      .dp_amo_status(dp_amo_status),
      .dp_amo_mshr(dp_amo_mshr),
      .atom_amo_new_valid(atom_amo_new_valid),
      .atom_amo_new_data(atom_amo_new_data),
      .atom_amo_new_write(atom_amo_new_write),
      .dp_fill_valid(dp_fill_valid),
      .dp_fill_mshr(dp_fill_mshr),
      .mshr_err_valid(mshr_err_valid),
      .mshr_err_idx(mshr_err_idx),
      .mshr_free_valid(mshr_free_valid),
      .dp_lost_valid(dp_lost_valid),
      .dp_lost_line(dp_lost_line),
      .atom_resv_valid(atom_resv_valid),
      .atom_resv_line(atom_resv_line),
      .atom_resv_hold(atom_resv_hold),
      .lq_dev_valid(lq_dev_valid),
      .lq_dev_idx(lq_dev_idx),
      .lq_dev_addr(lq_dev_addr),
      .lq_dev_size(lq_dev_size),
      .lq_dev_signed(lq_dev_signed),
      .lq_dev_rob(lq_dev_rob),
      .lq_dev_ptr(lq_dev_ptr),
      .atom_dev_ready(atom_dev_ready),
      .atom_dev_done_valid(atom_dev_done_valid),
      .atom_dev_done_idx(atom_dev_done_idx),
      .atom_dev_done_exc(atom_dev_done_exc),
      .atom_ld_data_valid(atom_ld_data_valid),
      .atom_ld_data_rob(atom_ld_data_rob),
      .atom_ld_data_idx(atom_ld_data_idx),
      .atom_ld_data(atom_ld_data),
      .dp_atom_ld_ready(dp_atom_ld_ready),
      .atom_dev_st_open(atom_dev_st_open),
      .atom_err_dev_valid(atom_err_dev_valid),
      .atom_err_dev_addr(atom_err_dev_addr),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  // --------------------------------------------------------------------------
  // grf_pf
  // --------------------------------------------------------------------------

  grf_pf u_pf (
      .clk(clk),
      .rst_n(rst_n_sync),
      .regs_en_prefetch(regs_en_prefetch),
      .regs_en_clkgate(regs_en_clkgate),
      .dp_pf_train_valid_s3(dp_pf_train_valid_s3),
      .dp_pf_train_addr_s3(dp_pf_train_addr_s3),
      .dp_pf_train_miss_s3(dp_pf_train_miss_s3),
      .pf_req_valid(pf_req_valid),
      .pf_req_line(pf_req_line),
      .dp_pf_ready(dp_pf_ready),
      .dp_pf_issued(dp_pf_issued),
      .dp_pf_dropped(dp_pf_dropped),
      .dp_pf_used_valid(dp_pf_used_valid),
      .pf_clk_gated(pf_clk_gated)
  );

  // --------------------------------------------------------------------------
  // grf_regs
  // --------------------------------------------------------------------------

  grf_regs u_regs (
      .clk(clk),
      .rst_n(rst_n_sync),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .lsu_irq(lsu_irq),
      .regs_mode_active(regs_mode_active),
      .regs_mode_pending(regs_mode_pending),
      .regs_en_prefetch(regs_en_prefetch),
      .regs_en_waypred(regs_en_waypred),
      .regs_en_rrb(regs_en_rrb),
      .regs_en_clkgate(regs_en_clkgate),
      .sb_empty(sb_empty),
      .rrb_empty(rrb_empty),
      .sb_err_drop_valid(sb_err_drop_valid),
      .sb_err_drop_line(sb_err_drop_line),
      .atom_err_dev_valid(atom_err_dev_valid),
      .atom_err_dev_addr(atom_err_dev_addr),
      .lq_clk_gated(lq_clk_gated),
      .sq_pwr_gated(sq_pwr_gated),
      .sb_clk_gated(sb_clk_gated),
      .rrb_clk_gated(rrb_clk_gated),
      .pf_clk_gated(pf_clk_gated),
      .dp_bank_gated(dp_bank_gated),
      .mshr_clk_gated(mshr_clk_gated),
      .lq_ev_load(lq_ev_load),
      .sq_ev_store(sq_ev_store),
      .dp_ev_way_read(dp_ev_way_read),
      .dp_ev_mispred(dp_ev_mispred),
      .dp_ev_hit(dp_ev_hit),
      .mshr_ev_miss(mshr_ev_miss),
      .mshr_busy_count(mshr_busy_count),
      .sb_ev_drain(sb_ev_drain),
      .coh_ev_snoop(coh_ev_snoop),
      .dp_park_valid_m1(dp_park_valid_m1),
      .coh_park_lat_valid(coh_park_lat_valid),
      .coh_park_lat(coh_park_lat),
      .lq_ev_snp_squash(lq_ev_snp_squash),
      .sb_ev_rrb_full(rrb_ev_full),
      .mshr_ev_full(mshr_ev_full),
      .dp_pf_issued(dp_pf_issued),
      .dp_pf_used_valid(dp_pf_used_valid)
  );

endmodule
