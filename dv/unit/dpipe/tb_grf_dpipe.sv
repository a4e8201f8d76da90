// ============================================================================
// tb_grf_dpipe.sv : data pipe unit test against a cache model
// ============================================================================

module tb_grf_dpipe;

  import tb_grf_dpipe_pkg::*;

  localparam int PIPES = GRF_LD_PORTS;
  localparam int PORTS = 4;
  localparam int ROW_W = GRF_WAYS * GRF_TAG_W;
  localparam int SLOTS = 8;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int SNOOP_IDS = 1 << GRF_SNP_ID_W;
  localparam int RRB_STUB_ENTRIES = 4;
  localparam int WBB_STUB_ENTRIES = 8;
  localparam int PORT_ST = 2;
  localparam int PORT_MP = 3;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic regs_en_waypred;
  logic regs_en_clkgate;
  logic [PIPES-1:0] lq_ld_valid_s0;
  logic [PIPES*GRF_LQ_IDX_W-1:0] lq_ld_idx_s0;
  logic [PIPES*GRF_ROB_TAG_W-1:0] lq_ld_rob_s0;
  // The unit test never flushes; the top-level tests cover flushed loads.
  wire core_flush_valid = 1'b0;
  wire [GRF_ROB_TAG_W-1:0] core_flush_rob = '0;
  logic [PIPES*GRF_PA_W-1:0] lq_ld_addr_s0;
  logic [PIPES*2-1:0] lq_ld_size_s0;
  logic [PIPES-1:0] lq_ld_signed_s0;
  logic [PIPES*GRF_SSN_W-1:0] lq_ld_ptr_s0;
  logic [PIPES-1:0] lq_ld_way_known_s0;
  logic [PIPES*GRF_WAY_W-1:0] lq_ld_way_s0;
  logic [PIPES-1:0] lq_ld_oldest_s0;
  logic [PIPES-1:0] dp_ld_res_valid_s3;
  logic [PIPES*GRF_LQ_IDX_W-1:0] dp_ld_res_idx_s3;
  logic [PIPES*2-1:0] dp_ld_res_kind_s3;
  logic [PIPES*3-1:0] dp_ld_res_cause_s3;
  logic [PIPES*2-1:0] dp_ld_res_exc_s3;
  logic [PIPES*GRF_WAY_W-1:0] dp_ld_res_way_s3;
  logic [PIPES-1:0] dp_ld_res_hit_s3;
  logic [PIPES*GRF_MSHR_IDX_W-1:0] dp_ld_res_mshr_s3;
  logic [PIPES*GRF_SQ_IDX_W-1:0] dp_ld_res_sq_idx_s3;
  logic [PIPES-1:0] dp_ld_res_fwd_s3;
  logic [PIPES*GRF_SSN_W-1:0] dp_ld_res_fwd_ssn_s3;
  logic [PIPES-1:0] dp_pf_train_valid_s3;
  logic [PIPES*GRF_PA_W-1:0] dp_pf_train_addr_s3;
  logic [PIPES-1:0] dp_pf_train_miss_s3;
  logic [PIPES-1:0] lsu_ld_data_valid;
  logic [PIPES*GRF_ROB_TAG_W-1:0] lsu_ld_data_rob;
  logic [PIPES*GRF_LQ_IDX_W-1:0] lsu_ld_data_lq_idx;
  logic [PIPES*GRF_DATA_W-1:0] lsu_ld_data;
  logic [PIPES-1:0] dp_fwd_valid_s1;
  logic [PIPES*GRF_DW_ADDR_W-1:0] dp_fwd_dw_addr_s1;
  logic [PIPES*GRF_DW_BYTES-1:0] dp_fwd_mask_s1;
  logic [PIPES*GRF_SSN_W-1:0] dp_fwd_ptr_s1;
  logic [PIPES*GRF_DW_BYTES-1:0] sq_fwd_mask_s2;
  logic [PIPES*GRF_DATA_W-1:0] sq_fwd_data_s2;
  logic [PIPES-1:0] sq_fwd_partial_s2;
  logic [PIPES-1:0] sq_fwd_nodata_s2;
  logic [PIPES*GRF_SQ_IDX_W-1:0] sq_fwd_wait_idx_s2;
  logic [PIPES*GRF_SSN_W-1:0] sq_fwd_ssn_s2;
  logic [PIPES*GRF_DW_BYTES-1:0] sb_fwd_mask_s2;
  logic [PIPES*GRF_DATA_W-1:0] sb_fwd_data_s2;
  logic sq_lkp_valid_t0;
  logic [GRF_SQ_IDX_W-1:0] sq_lkp_idx_t0;
  logic [GRF_LINE_ADDR_W-1:0] sq_lkp_line_t0;
  logic [GRF_SSN_W-1:0] sq_lkp_ssn_t0;
  logic dp_lkp_ready_t0;
  logic dp_hint_valid_t2;
  logic [GRF_SQ_IDX_W-1:0] dp_hint_idx_t2;
  logic dp_hint_hit_t2;
  logic [GRF_WAY_W-1:0] dp_hint_way_t2;
  logic dp_hint_owned_t2;
  logic sb_drn_valid_d0;
  logic [GRF_SB_IDX_W-1:0] sb_drn_idx_d0;
  logic [GRF_LINE_ADDR_W-1:0] sb_drn_line_d0;
  logic [GRF_WAY_W-1:0] sb_drn_way_d0;
  logic [GRF_LINE_W-1:0] sb_drn_data_d0;
  logic [GRF_LINE_BYTES-1:0] sb_drn_mask_d0;
  logic sb_drn_chain_d0;
  logic sb_rrb_valid_d0;
  logic rrb_sb_grant_d0;
  logic dp_drn_ready_d0;
  logic dp_drn_done_valid_d2;
  logic [GRF_SB_IDX_W-1:0] dp_drn_done_idx_d2;
  logic dp_drn_done_ok_d2;
  logic dp_drn_done_lost_d2;
  logic dp_snp_line_valid_m1;
  logic [GRF_LINE_ADDR_W-1:0] dp_snp_line_m1;
  logic dp_snp_unique_m1;
  logic dp_snp_line_valid_m2;
  logic [GRF_LINE_ADDR_W-1:0] dp_snp_line_m2;
  logic rrb_snp_park_m1;
  logic [GRF_RRB_IDX_W-1:0] rrb_snp_idx_m1;
  logic dp_park_valid_m1;
  logic [GRF_RRB_IDX_W-1:0] dp_park_idx_m1;
  logic [GRF_SNP_ID_W-1:0] dp_park_snp_id_m1;
  logic dp_park_unique_m1;
  logic rrb_rel_valid;
  logic [GRF_LINE_ADDR_W-1:0] rrb_rel_line;
  logic rrb_rel_drn_hit;
  logic [GRF_SNP_ID_W-1:0] rrb_rel_snp_id;
  logic rrb_rel_unique;
  logic [3:0] rrb_rel_age;
  logic dp_rel_ready;
  logic dp_fill_valid;
  logic [GRF_LINE_ADDR_W-1:0] dp_fill_line;
  logic [GRF_WAY_W-1:0] dp_fill_way;
  logic [1:0] dp_fill_state;
  logic [GRF_MSHR_IDX_W-1:0] dp_fill_mshr;
  logic dp_lost_valid;
  logic [GRF_LINE_ADDR_W-1:0] dp_lost_line;
  logic [1:0] dp_lost_kind;
  logic dp_fill_used_valid;
  logic [GRF_MSHR_IDX_W-1:0] dp_fill_used_mshr;
  logic dp_pf_used_valid;
  logic [PORTS-1:0] dp_mreq_valid;
  logic [PORTS*GRF_LINE_ADDR_W-1:0] dp_mreq_line;
  logic [PORTS*2-1:0] dp_mreq_kind;
  logic [PORTS-1:0] dp_mreq_oldest;
  logic [PORTS*GRF_SSN_W-1:0] dp_mreq_ssn;
  logic [PORTS-1:0] mshr_rsp_valid;
  logic [PORTS-1:0] mshr_rsp_ok;
  logic [PORTS*GRF_MSHR_IDX_W-1:0] mshr_rsp_idx;
  logic [PORTS-1:0] mshr_rsp_hazard;
  logic mshr_mpf_valid;
  logic [GRF_MSHR_IDX_W-1:0] mshr_mpf_idx;
  logic [GRF_LINE_ADDR_W-1:0] mshr_mpf_line;
  logic [GRF_BEATS-1:0] mshr_mpf_beat_mask;
  logic [GRF_LINE_W-1:0] mshr_mpf_data;
  logic [1:0] mshr_mpf_grant;
  logic mshr_mpf_prefetch;
  logic dp_mpf_ready;
  logic dp_mpf_done;
  logic dp_mpf_drop;
  logic [GRF_MSHR_IDX_W-1:0] dp_mpf_drop_idx;
  logic dp_vic_valid;
  logic [GRF_LINE_ADDR_W-1:0] dp_vic_line;
  logic [GRF_LINE_W-1:0] dp_vic_data;
  logic mshr_wbb_free;
  logic coh_snp_valid;
  logic [GRF_SNP_ID_W-1:0] coh_snp_id;
  logic [GRF_LINE_ADDR_W-1:0] coh_snp_line;
  logic coh_snp_unique;
  logic dp_snp_ready;
  logic dp_wbq_valid_m1;
  logic [GRF_LINE_ADDR_W-1:0] dp_wbq_line_m1;
  logic mshr_wbq_hit;
  logic mshr_wbq_queued;
  logic [GRF_LINE_W-1:0] mshr_wbq_data;
  logic dp_wbq_cancel_m2;
  logic dp_snp_res_valid_m3;
  logic [GRF_SNP_ID_W-1:0] dp_snp_res_id_m3;
  logic [2:0] dp_snp_res_resp_m3;
  logic [GRF_LINE_W-1:0] dp_snp_res_data_m3;
  logic dp_snp_res_rel_m3;
  logic [4:0] dp_snp_res_age_m3;
  logic coh_snp_res_ready;
  logic dp_vicq_valid_m1;
  logic [GRF_SET_W-1:0] dp_vicq_set_m1;
  logic [GRF_MSHR_IDX_W-1:0] dp_vicq_mshr_m1;
  logic [GRF_WAYS-1:0] dp_vicq_valid_ways_m1;
  logic [GRF_PLRU_W-1:0] dp_vicq_plru_m1;
  logic dp_vicq_prefetch_m1;
  logic coh_vic_valid_m2;
  logic [GRF_WAY_W-1:0] coh_vic_way_m2;
  logic coh_vic_park_m2;
  logic coh_vic_drop_m2;
  logic atom_mp_valid;
  logic [2:0] atom_mp_type;
  logic [GRF_PA_W-1:0] atom_mp_addr;
  logic [1:0] atom_mp_size;
  logic atom_mp_oldest;
  logic [GRF_SSN_W-1:0] atom_mp_ssn;
  logic dp_mp_ready;
  logic dp_amo_old_valid;
  logic [GRF_DATA_W-1:0] dp_amo_old_data;
  logic [1:0] dp_amo_status;
  logic [GRF_MSHR_IDX_W-1:0] dp_amo_mshr;
  logic atom_amo_new_valid;
  logic [GRF_DATA_W-1:0] atom_amo_new_data;
  logic atom_amo_new_write;
  logic atom_ld_data_valid;
  logic [GRF_ROB_TAG_W-1:0] atom_ld_data_rob;
  logic [GRF_LQ_IDX_W-1:0] atom_ld_data_idx;
  logic [GRF_DATA_W-1:0] atom_ld_data;
  logic dp_atom_ld_ready;
  logic pf_req_valid;
  logic [GRF_LINE_ADDR_W-1:0] pf_req_line;
  logic dp_pf_ready;
  logic dp_pf_issued;
  logic dp_pf_dropped;
  logic sb_prb_valid;
  logic [GRF_SB_IDX_W-1:0] sb_prb_idx;
  logic [GRF_LINE_ADDR_W-1:0] sb_prb_line;
  logic sb_prb_oldest;
  logic [GRF_SSN_W-1:0] sb_prb_ssn;
  logic dp_prb_ready;
  logic dp_prb_res_valid;
  logic [GRF_SB_IDX_W-1:0] dp_prb_res_idx;
  logic dp_prb_res_owned;
  logic [GRF_WAY_W-1:0] dp_prb_res_way;
  logic dp_prb_res_mshr;
  logic dp_prb_res_retry;
  logic [PIPES-1:0] dp_ev_way_read;
  logic [PIPES-1:0] dp_ev_mispred;
  logic [PIPES-1:0] dp_ev_hit;
  logic [GRF_BANKS-1:0] dp_bank_gated;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_dpipe u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_en_waypred(regs_en_waypred),
      .regs_en_clkgate(regs_en_clkgate),
      .lq_ld_valid_s0(lq_ld_valid_s0),
      .lq_ld_idx_s0(lq_ld_idx_s0),
      .lq_ld_rob_s0(lq_ld_rob_s0),
      .core_flush_valid(core_flush_valid),
      .core_flush_rob(core_flush_rob),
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
      .rrb_rel_drn_hit(rrb_rel_drn_hit),
      .rrb_rel_snp_id(rrb_rel_snp_id),
      .rrb_rel_unique(rrb_rel_unique),
      .rrb_rel_age(rrb_rel_age),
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
      .atom_ld_data_valid(atom_ld_data_valid),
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
  // Common state
  // --------------------------------------------------------------------------

  rng_t       rng;
  cache_model model;
  line_data_t memory        [line_addr_t];
  longint     now;
  int         errors;
  int         checks;
  longint     last_progress;
  bit         random_mode;

  // Random-mode knobs
  int         load_rate;
  int         fwd_rate;
  int         snoop_rate;
  int         drain_rate;
  int         lookup_rate;
  int         atom_rate;
  int         probe_rate;
  int         device_rate;
  int         rrb_rate;
  int         ready_rate;
  line_addr_t pool          [          $];

  function automatic line_data_t mem_read(line_addr_t line);
    if (!memory.exists(line)) memory[line] = memory_pattern(line);
    return memory[line];
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", now, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void progress();
    last_progress = now;
  endfunction

  function automatic logic [GRF_PA_W-1:0] line_to_pa(line_addr_t line);
    return {line, 6'd0};
  endfunction

  // --------------------------------------------------------------------------
  // Stub state: loads (LQ, SQ and SB forwarding)
  // --------------------------------------------------------------------------

  typedef struct {
    int                  id;
    logic [GRF_PA_W-1:0] addr;
    logic [1:0]          size;
    bit                  is_signed;
    bit                  way_known;
    int                  way;
    bit                  oldest;
    bit                  force_fwd;
    logic [7:0]          sq_mask;
    logic [63:0]         sq_data;
    logic [7:0]          sb_mask;
    logic [63:0]         sb_data;
    bit                  partial;
    bit                  nodata;
    longint              ready;
    int                  wait_mshr;
    bit                  wait_free;
    longint              issued;
    int                  tries;
    bit                  asked;
    bit                  rsp_ok;
    bit                  rsp_hazard;
    int                  rsp_idx;
    bit                  overtaken;
    bit                  tag_blocked;
  } load_t;

  typedef struct {
    bit          valid;
    logic [1:0]  kind;
    logic [2:0]  cause;
    logic [63:0] data;
    int          way;
    bit          hit;
    longint      issued;
    longint      finished;
    int          tries;
  } load_result_t;

  load_t        ld_pending    [    $];
  load_t        ld_slot       [PIPES] [SLOTS];
  bit           ld_slot_v     [PIPES] [SLOTS];
  load_result_t ld_result     [int];
  int           ld_next_id;
  int           ld_done_count;
  int           ld_cache_done;
  int           ld_replays    [    8];
  int           ld_fwd_hit;
  int           ld_fwd_miss;
  int           ld_fwd_raced;
  int           way_reads;

  // --------------------------------------------------------------------------
  // Stub state: MSHRs and write-back buffer
  // --------------------------------------------------------------------------

  typedef struct {
    bit         valid;
    line_addr_t line;
    bit         has_store;
    bit         pf_only;
    int         phase;
    longint     beat_at[2];
    logic [1:0] arrived;
    bit         granted;
    logic [1:0] grant;
    line_data_t data;
    longint     free_at;
    bit         parked;
    longint     unpark_at;
    int         fill_way;
  } mshr_t;

  mshr_t       ms             [GRF_MSHR_ENTRIES];
  int          ms_offer;
  int          ms_refuse;
  int          ms_lat_min;
  int          ms_lat_max;
  int          ms_grant_force;
  bit          ms_free_pulse;
  logic  [1:0] ms_grant_store;

  typedef struct {
    bit         valid;
    line_addr_t line;
    line_data_t data;
    int         phase;
    longint     next_at;
  } wbb_t;

  wbb_t wb[WBB_STUB_ENTRIES];
  bit vic_expect;
  bit vic_next;
  int vic_next_mshr;
  int vic_next_way;
  bit vic_next_park;
  bit vic_next_drop;
  line_addr_t vic_expect_line;
  line_data_t vic_expect_data;

  // --------------------------------------------------------------------------
  // Stub state: snoops, victim choice and RRB
  // --------------------------------------------------------------------------

  typedef struct {
    bit         valid;
    line_addr_t line;
    bit         is_unique;
    bit         expected;
    logic [2:0] resp;
    line_data_t data;
    bit         parked;
    bit         released;
  } snoop_t;

  typedef struct {
    line_addr_t line;
    bit         is_unique;
  } snoop_req_t;

  snoop_t     sn             [SNOOP_IDS];
  snoop_req_t sn_pending     [        $];
  int         sn_next_id;
  int         sn_answered;
  int         sn_resp_count  [        8];
  int         park_count;
  int         vic_force_park;
  int         vic_force_drop;
  int         vic_force_way;
  int         wb_delay;

  typedef struct {
    bit         valid;
    line_addr_t line;
    int         way;
    bit         is_store;
    bit         parked;
    int         id;
    bit         is_unique;
    longint     release_at;
    longint     free_at;
  } rrb_t;

  rrb_t rb[RRB_STUB_ENTRIES];
  int rel_offer;
  int rrb_force_park;

  // --------------------------------------------------------------------------
  // Stub state: drains, lookups, atomics, probes, device data
  // --------------------------------------------------------------------------

  typedef struct {
    int          id;
    line_addr_t  line;
    int          way;
    logic [63:0] mask;
    line_data_t  data;
    bit          ooo;
    bit          chain;
    bit          grant;
  } drain_t;

  drain_t drq                   [    $];
  drain_t dr_slot               [SLOTS];
  bit     dr_slot_v             [SLOTS];
  bit     dr_offer_v;
  drain_t dr_offer;
  int     dr_next_id;
  bit     dr_grant_force;
  int     dr_ok_count;
  int     dr_lost_count;
  bit     dr_result             [int];
  bit     dr_lost_result        [int];
  bit     dr_prev_cancel;
  int     dr_chain_cancel_count;
  int     dr_chain_rate;

  typedef struct {
    line_addr_t line;
    int         idx;
    int         ssn;
  } lookup_t;

  lookup_t lk_slot     [SLOTS];
  bit      lk_slot_v   [SLOTS];
  bit      lk_slot_prb [SLOTS];
  int      lk_deferred;
  bit      lk_offer_v;
  lookup_t lk_offer;
  int      lk_count;

  typedef struct {
    logic [GRF_PA_W-1:0] addr;
    logic [1:0]          size;
    int                  kind;
    logic [63:0]         operand;
    bit                  oldest;
    bit                  sc_pass;
  } atom_req_t;

  localparam int ATOM_ADD = 0;
  localparam int ATOM_LR = 1;
  localparam int ATOM_SWAP = 2;
  localparam int ATOM_SC = 3;

  atom_req_t        at_pending       [$];
  bit               at_busy;
  atom_req_t        at_cur;
  bit               at_offer_v;
  int               at_wait_mshr;
  longint           at_ready;
  bit               at_write_next;
  longint           at_write_at;
  logic      [63:0] at_new_value;
  bit               at_new_write;
  int               at_sc_fail_count;
  int               at_done_count;
  logic      [63:0] at_last_old;
  int               at_last_status;

  typedef struct {
    bit         is_pf;
    line_addr_t line;
    int         idx;
    bit         oldest;
  } probe_t;

  probe_t         pr_pending      [               $];
  bit             pf_offer_v;
  probe_t         pf_cur;
  bit             prb_offer_v;
  probe_t         prb_cur;
  bit             pf_busy;
  bit             prb_busy;
  int             pr_done_count;
  bit             pr_last_owned;
  bit             pr_last_issued;

  longint         dr_take_log     [               $];
  logic    [ 2:0] sn_last_resp    [     line_addr_t];
  int             mispred_count;
  int             retry_count;
  int             hold_wb;
  lookup_t        lk_pending      [               $];

  bit             dev_offer_v;
  logic    [63:0] dev_data;
  logic    [ 7:0] dev_rob;
  logic    [ 4:0] dev_idx;
  bit             dev_expect;
  logic    [63:0] dev_expect_data;
  logic    [ 7:0] dev_expect_rob;
  int             dev_count;

  // --------------------------------------------------------------------------
  // Combinational stub answers
  // --------------------------------------------------------------------------

  // Copies taken at the end of each step, so that a combinational answer never
  // changes at the clock edge the design samples it on
  wbb_t           wb_q            [WBB_STUB_ENTRIES];
  rrb_t           rb_q            [RRB_STUB_ENTRIES];
  drain_t         dr_offer_q;
  bit             dr_offer_v_q;

  always_comb begin
    mshr_wbq_hit    = 1'b0;
    mshr_wbq_queued = 1'b0;
    mshr_wbq_data   = '0;
    for (int index = 0; index < WBB_STUB_ENTRIES; index++) begin
      if (wb_q[index].valid && wb_q[index].line == dp_wbq_line_m1) begin
        mshr_wbq_hit    = 1'b1;
        mshr_wbq_queued = wb_q[index].phase == 0;
        mshr_wbq_data   = wb_q[index].data;
      end
    end
  end

  always_comb begin
    rrb_snp_park_m1 = 1'b0;
    rrb_snp_idx_m1  = '0;
    for (int index = 0; index < RRB_STUB_ENTRIES; index++) begin
      if (dp_snp_line_valid_m1 && rb_q[index].valid && !rb_q[index].parked &&
          rb_q[index].line == dp_snp_line_m1 && (dp_snp_unique_m1 || rb_q[index].is_store)) begin
        rrb_snp_park_m1 = 1'b1;
        rrb_snp_idx_m1  = GRF_RRB_IDX_W'(index);
      end
    end
  end

  // The SB never offers a drain whose line a snoop holds in m1 or m2
  // The SB never offers a drain whose line a snoop holds in m1 or m2, nor a
  // chained drain in a cycle that reports a cancellation
  assign sb_drn_valid_d0 = dr_offer_v_q &&
      !(dp_snp_line_valid_m1 && dp_snp_line_m1 == dr_offer_q.line) &&
      !(dp_snp_line_valid_m2 && dp_snp_line_m2 == dr_offer_q.line) &&
      !(dr_offer_q.chain && dp_drn_done_valid_d2 && !dp_drn_done_ok_d2);
  assign sb_drn_chain_d0 = sb_drn_valid_d0 && dr_offer_q.chain;
  assign sb_drn_idx_d0 = GRF_SB_IDX_W'(dr_offer_q.id);
  assign sb_drn_line_d0 = dr_offer_q.line;

  // The RRB's rule P-6 match for the offered drain
  assign rrb_rel_drn_hit = rrb_rel_valid && rrb_rel_line == sb_drn_line_d0;
  assign sb_drn_way_d0 = GRF_WAY_W'(dr_offer_q.way);
  assign sb_drn_data_d0 = dr_offer_q.data;
  assign sb_drn_mask_d0 = dr_offer_q.mask;
  assign sb_rrb_valid_d0 = sb_drn_valid_d0 && dr_offer_q.ooo;
  assign rrb_sb_grant_d0 = dr_offer_q.grant;

  // --------------------------------------------------------------------------
  // Model helpers
  // --------------------------------------------------------------------------

  function automatic int mshr_of(line_addr_t line);
    for (int index = 0; index < GRF_MSHR_ENTRIES; index++) begin
      if (ms[index].valid && ms[index].line == line) return index;
    end
    return -1;
  endfunction

  function automatic int wbb_of(line_addr_t line);
    for (int index = 0; index < WBB_STUB_ENTRIES; index++) begin
      if (wb[index].valid && wb[index].line == line) return index;
    end
    return -1;
  endfunction

  function automatic int rrb_of(line_addr_t line);
    for (int index = 0; index < RRB_STUB_ENTRIES; index++) begin
      if (rb[index].valid && rb[index].line == line) return index;
    end
    return -1;
  endfunction

  function automatic bit snoop_open(line_addr_t line);
    for (int index = 0; index < SNOOP_IDS; index++) begin
      if (sn[index].valid && sn[index].line == line) return 1'b1;
    end
    foreach (sn_pending[index]) if (sn_pending[index].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit drain_open(line_addr_t line);
    foreach (drq[index]) if (drq[index].line == line) return 1'b1;
    if (dr_offer_v && dr_offer.line == line) return 1'b1;
    for (int index = 0; index < SLOTS; index++) begin
      if (dr_slot_v[index] && dr_slot[index].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit atom_line(line_addr_t line);
    if (at_busy && at_cur.addr[GRF_PA_W-1:6] == line) return 1'b1;
    foreach (at_pending[index]) if (at_pending[index].addr[GRF_PA_W-1:6] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [GRF_WAYS-1:0] reserved_ways(int set, int except);
    logic [GRF_WAYS-1:0] ways = '0;
    for (int index = 0; index < GRF_MSHR_ENTRIES; index++) begin
      if (index != except && ms[index].valid && ms[index].phase == 1 &&
          ms[index].fill_way >= 0 && set_of(
              ms[index].line
          ) == set) begin
        ways[ms[index].fill_way] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic logic [GRF_WAYS-1:0] pinned_ways(int set);
    logic [GRF_WAYS-1:0] ways = '0;
    for (int index = 0; index < RRB_STUB_ENTRIES; index++) begin
      if (rb[index].valid && set_of(rb[index].line) == set) ways[rb[index].way] = 1'b1;
    end
    return ways;
  endfunction

  function automatic int wbb_count();
    int count = 0;
    for (int index = 0; index < WBB_STUB_ENTRIES; index++) begin
      if (wb[index].valid && wb[index].phase < 2) count++;
    end
    return count;
  endfunction

  function automatic bit rrb_add(line_addr_t line, int way, bit is_store);
    int slot = rrb_of(line);
    if (slot >= 0) begin
      if (rb[slot].parked) return 1'b0;
      rb[slot].is_store |= is_store;
      rb[slot].free_at = now + 4 + rng.below(20);
      return 1'b1;
    end
    for (int index = 0; index < RRB_STUB_ENTRIES; index++) begin
      if (!rb[index].valid) begin
        rb[index] = '{
            valid: 1'b1,
            line: line,
            way: way,
            is_store: is_store,
            parked: 1'b0,
            id: 0,
            is_unique: 1'b0,
            release_at: 0,
            free_at: now + 4 + rng.below(20)
        };
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // MSHR stub
  // --------------------------------------------------------------------------

  function automatic void mshr_request(line_addr_t line, logic [1:0] kind, bit oldest,
                                       output bit ok, output bit hazard, output int idx);
    int free_count = 0;
    int need;
    ok = 1'b0;
    hazard = 1'b0;
    idx = 0;
    idx = mshr_of(line);
    if (idx >= 0 && ms[idx].phase == 2) begin
      // Installed and waiting for CompAck: the line may already be gone again,
      // so a new miss waits instead of merging into a fill that is over
      hazard = 1'b1;
      idx = 0;
      return;
    end
    if (idx >= 0) begin
      ok = 1'b1;
      if (kind == GRF_MREQ_STORE || kind == GRF_MREQ_ATOMIC) ms[idx].has_store = 1'b1;
      if (kind != GRF_MREQ_PREFETCH) ms[idx].pf_only = 1'b0;
      return;
    end
    idx = 0;
    if (wbb_of(line) >= 0) begin
      hazard = 1'b1;
      return;
    end
    for (int index = 0; index < GRF_MSHR_ENTRIES; index++) if (!ms[index].valid) free_count++;
    need = (kind == GRF_MREQ_PREFETCH) ? 3 : oldest ? 1 : 2;
    if (ms_refuse > 0) begin
      ms_refuse--;
      return;
    end
    if (free_count < need) return;
    for (int index = 0; index < GRF_MSHR_ENTRIES; index++) begin
      if (!ms[index].valid) begin
        int latency = ms_lat_min + rng.below(ms_lat_max - ms_lat_min + 1);
        ms[index].valid = 1'b1;
        ms[index].line = line;
        ms[index].has_store = kind == GRF_MREQ_STORE || kind == GRF_MREQ_ATOMIC;
        ms[index].pf_only = kind == GRF_MREQ_PREFETCH;
        ms[index].phase = 1;
        ms[index].beat_at[0] = now + latency + rng.below(3);
        ms[index].beat_at[1] = now + latency + rng.below(3);
        ms[index].arrived = 2'b00;
        ms[index].granted = 1'b0;
        ms[index].parked = 1'b0;
        ms[index].fill_way = -1;
        ok = 1'b1;
        idx = index;
        return;
      end
    end
  endfunction

  function automatic void mshr_free(int idx);
    ms[idx].valid = 1'b0;
    ms_free_pulse = 1'b1;
    foreach (ld_pending[index]) ld_pending[index].wait_free = 1'b0;
  endfunction

  function automatic void mshr_tick();
    for (int index = 0; index < GRF_MSHR_ENTRIES; index++) begin
      if (!ms[index].valid) continue;
      if (ms[index].phase == 1) begin
        for (int beat = 0; beat < 2; beat++) begin
          if (!ms[index].arrived[beat] && now >= ms[index].beat_at[beat]) begin
            ms[index].arrived[beat] = 1'b1;
          end
        end
        if (ms[index].arrived != 2'b00 && !ms[index].granted) begin
          ms[index].granted = 1'b1;
          ms[index].data = mem_read(ms[index].line);
          if (ms_grant_force >= 0) ms[index].grant = 2'(ms_grant_force);
          else if (ms[index].has_store) ms[index].grant = rng.chance(60) ? GRF_MESI_M : GRF_MESI_E;
          else if (ms[index].pf_only) ms[index].grant = GRF_MESI_E;
          else ms[index].grant = rng.chance(25) ? GRF_MESI_S : GRF_MESI_E;
          if (ms[index].has_store && ms[index].grant == GRF_MESI_S) ms[index].grant = GRF_MESI_E;
        end
        if (ms[index].parked && now >= ms[index].unpark_at) ms[index].parked = 1'b0;
      end else if (ms[index].phase == 2 && now >= ms[index].free_at) begin
        mshr_free(index);
      end
    end
  endfunction

  function automatic bit mshr_offerable(int idx);
    return idx >= 0 && ms[idx].valid && ms[idx].phase == 1 && ms[idx].arrived != 2'b00 &&
        !ms[idx].parked;
  endfunction

  // --------------------------------------------------------------------------
  // Monitors, in the order their effects happen
  // --------------------------------------------------------------------------

  // Answers driven for the next cycle
  bit rsp_v    [PORTS];
  bit rsp_ok_n [PORTS];
  bit rsp_haz_n[PORTS];
  int rsp_idx_n[PORTS];

  // Maintenance pipe ops taken in m0, found again in m2 and m3
  typedef struct {
    int         kind;
    line_addr_t line;
    bit         asked;
    bit         ok;
    int         idx;
    bit         owned_m1;
    bit         owned_m2;
    bit         present_m1;
    bit         present_m2;
  } mp_op_t;

  localparam int MP_NONE = 0;
  localparam int MP_AMO = 1;
  localparam int MP_PF = 2;
  localparam int MP_PRB = 3;

  mp_op_t mp_slot[SLOTS];

  task automatic mon_drains();
    int     slot = int'((now - 2) % SLOTS);
    drain_t entry;
    bit     expect_owned;
    bit     expect_ok;
    bit     chain_cancel;
    if (dp_drn_done_valid_d2) begin
      check(dr_slot_v[slot], "drain result without a drain two cycles earlier");
      entry = dr_slot[slot];
      dr_slot_v[slot] = 1'b0;
      check(dp_drn_done_idx_d2 == GRF_SB_IDX_W'(entry.id), "drain result index");
      expect_owned = model.present(entry.line) && model.way_of[entry.line] == entry.way &&
          model.owned(entry.line);

      // A chained drain behind the drain cancelled last cycle is cancelled too
      chain_cancel = entry.chain && dr_prev_cancel;
      expect_ok = expect_owned && !chain_cancel;
      check(dp_drn_done_ok_d2 == expect_ok, $sformatf(
            "drain of line %h way %0d chain %0b ok=%0b, model says %0b",
            entry.line,
            entry.way,
            entry.chain,
            dp_drn_done_ok_d2,
            expect_ok
            ));
      check(dp_drn_done_lost_d2 == !expect_owned, "drain lost flag");
      if (dp_drn_done_ok_d2 && expect_ok) begin
        model.write(entry.line, entry.mask, entry.data, now);
        dr_ok_count++;
      end else if (chain_cancel && expect_owned) begin
        dr_chain_cancel_count++;
      end else begin
        dr_lost_count++;
      end
      dr_result[entry.id] = dp_drn_done_ok_d2;
      dr_lost_result[entry.id] = dp_drn_done_lost_d2;
      dr_prev_cancel = !dp_drn_done_ok_d2;
      progress();
    end else begin
      dr_prev_cancel = 1'b0;
      if (dr_slot_v[slot]) begin
        fail("drain taken but no result in d2");
        dr_slot_v[slot] = 1'b0;
      end
    end
  endtask

  task automatic mon_drain_take();
    int slot = int'(now % SLOTS);
    if (sb_drn_valid_d0 && dp_drn_ready_d0 && (!sb_rrb_valid_d0 || rrb_sb_grant_d0)) begin
      check(!(dp_snp_line_valid_m1 && dp_snp_line_m1 == dr_offer.line),
            "drain taken under a snoop");
      dr_slot[slot]   = dr_offer;
      dr_slot_v[slot] = 1'b1;
      dr_take_log.push_back(now);
      if (sb_rrb_valid_d0) void'(rrb_add(dr_offer.line, dr_offer.way, 1'b1));
      dr_offer_v = 1'b0;
    end else if (dr_offer_v && sb_rrb_valid_d0 && !rrb_sb_grant_d0) begin
      // An SB entry refused by the RRB drains in order later
      dr_offer.ooo = 1'b0;
    end
  endtask

  task automatic mon_lookups();
    int      slot2 = int'((now - 2) % SLOTS);
    int      slot1 = int'((now - 1) % SLOTS);
    lookup_t entry;
    bit      hit;
    int      way;
    bit      owned;
    if (dp_hint_valid_t2) begin
      check(lk_slot_v[slot2], "hint without a lookup");
      entry = lk_slot[slot2];
      lk_slot_v[slot2] = 1'b0;
      if (dp_fill_valid && dp_fill_line == entry.line) begin
        hit   = 1'b1;
        way   = int'(dp_fill_way);
        owned = dp_fill_state == GRF_MESI_E || dp_fill_state == GRF_MESI_M;
      end else begin
        hit   = model.present(entry.line);
        way   = hit ? model.way_of[entry.line] : 0;
        owned = model.owned(entry.line);
      end
      check(dp_hint_idx_t2 == GRF_SQ_IDX_W'(entry.idx), "hint index");
      check(dp_hint_hit_t2 == hit && (!hit || dp_hint_way_t2 == way) && dp_hint_owned_t2 == owned,
            $sformatf(
            "hint for line %h: hit %0b way %0d owned %0b, model %0b %0d %0b",
            entry.line,
            dp_hint_hit_t2,
            dp_hint_way_t2,
            dp_hint_owned_t2,
            hit,
            way,
            owned
            ));
      lk_count++;
      progress();
    end
    if (lk_slot_v[slot1]) begin
      entry = lk_slot[slot1];
      // A lookup taken while the SB offered a probe leaves the MSHRs to it
      check(dp_mreq_valid[PORT_ST] == (!model.owned(entry.line) && !lk_slot_prb[slot1]), $sformatf(
            "lookup ownership request for line %h", entry.line));
      if (!model.owned(entry.line) && lk_slot_prb[slot1]) lk_deferred++;
      if (dp_mreq_valid[PORT_ST]) begin
        check(dp_mreq_line[PORT_ST*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] == entry.line,
              "lookup request line");
        check(dp_mreq_kind[PORT_ST*2+:2] == GRF_MREQ_STORE, "lookup request kind");
        check(dp_mreq_ssn[PORT_ST*GRF_SSN_W+:GRF_SSN_W] == GRF_SSN_W'(entry.ssn),
              "lookup request ssn");
        mshr_request(entry.line, GRF_MREQ_STORE, 1'b0, rsp_ok_n[PORT_ST], rsp_haz_n[PORT_ST],
                     rsp_idx_n[PORT_ST]);
        rsp_v[PORT_ST] = 1'b1;
      end
    end else begin
      check(!dp_mreq_valid[PORT_ST], "store-pipe request without a lookup");
    end
    if (sq_lkp_valid_t0 && dp_lkp_ready_t0) begin
      lk_slot[int'(now%SLOTS)] = lk_offer;
      lk_slot_v[int'(now%SLOTS)] = 1'b1;
      lk_slot_prb[int'(now%SLOTS)] = sb_prb_valid;
      lk_offer_v = 1'b0;
    end
  endtask

  // Expected load outcome against the model window of the load
  task automatic finish_load(int pipe, load_t entry);
    logic       [ 7:0] mask = size_bytes_mask(entry.size) << entry.addr[2:0];
    line_addr_t        line = entry.addr[GRF_PA_W-1:6];
    int                dword = int'(entry.addr[5:3]);
    logic       [ 1:0] kind = dp_ld_res_kind_s3[pipe*2+:2];
    logic       [ 2:0] cause = dp_ld_res_cause_s3[pipe*3+:3];
    int                way = int'(dp_ld_res_way_s3[pipe*GRF_WAY_W+:GRF_WAY_W]);
    logic       [63:0] data = lsu_ld_data[pipe*64+:64];
    bit                hit = dp_ld_res_hit_s3[pipe];
    bit                absent;
    logic       [63:0] merged;
    bit                matched;
    bit                complete = 1'b0;
    snap_t             found                                                   [$];

    check(dp_ld_res_idx_s3[pipe*GRF_LQ_IDX_W+:GRF_LQ_IDX_W] == GRF_LQ_IDX_W'(entry.id),
          "result index");
    check(lsu_ld_data_valid[pipe] == (kind == GRF_LDRES_DONE), "data valid with the result");
    check(!hit || kind == GRF_LDRES_DONE, "line hit flagged on a result that is not done");
    if (kind == GRF_LDRES_DONE) begin
      check(lsu_ld_data_rob[pipe*8+:8] == 8'(entry.id), "data rob tag");
      check(lsu_ld_data_lq_idx[pipe*GRF_LQ_IDX_W+:GRF_LQ_IDX_W] == GRF_LQ_IDX_W'(entry.id),
            "data index");
    end

    if (crosses_dword(entry.addr[2:0], entry.size)) begin
      check(kind == GRF_LDRES_FAULT && dp_ld_res_exc_s3[pipe*2+:2] == GRF_EXC_MISALIGN,
            "dword-crossing load must fault as misaligned");
      complete = 1'b1;
    end else if (entry.partial) begin
      ld_replays[GRF_RPL_PARTIAL]++;
      check(kind == GRF_LDRES_REPLAY && cause == GRF_RPL_PARTIAL, "partial overlap must replay");
      check(dp_ld_res_sq_idx_s3[pipe*GRF_SQ_IDX_W+:GRF_SQ_IDX_W] == GRF_SQ_IDX_W'(entry.id),
            "partial wait index");
    end else if (entry.nodata) begin
      ld_replays[GRF_RPL_STDATA]++;
      check(kind == GRF_LDRES_REPLAY && cause == GRF_RPL_STDATA, "missing store data must replay");
    end else if (((entry.sq_mask | entry.sb_mask) & mask) == mask) begin
      for (int index = 0; index < 8; index++) begin
        merged[index*8+:8] = entry.sq_mask[index] ? entry.sq_data[index*8+:8] : entry.sb_data[index*8+:8];
      end
      check(kind == GRF_LDRES_DONE, "fully forwarded load must complete");
      check(data == load_value(merged, entry.addr[2:0], entry.size, entry.is_signed), $sformatf(
            "forwarded data %h", data));
      check(dp_ld_res_fwd_s3[pipe] == |(entry.sq_mask & mask), "forwarded-from-SQ flag");
      check(!entry.asked, "fully forwarded load asked for an MSHR");

      // The line may come or go while the load is in the pipe: a hit must
      // name a way that held the line, and a line never present is no hit
      model.window(line, entry.issued, now, found);
      matched = 1'b0;
      absent  = 1'b1;
      foreach (found[index]) begin
        if (found[index].state != GRF_MESI_I && found[index].way == way) matched = 1'b1;
        if (found[index].state != GRF_MESI_I) absent = 1'b0;
      end
      check(
          !hit || matched, $sformatf(
          "forwarded load of %h flags a hit in way %0d that did not hold the line", entry.addr, way
          ));
      check(!(hit && absent), $sformatf("forwarded load of absent line %h flags a hit", entry.addr
            ));

      // Seen from outside: a loss or fill of the line in s1 or s2, or a tag
      // write in s0, leaves the flag low; otherwise a line held in one way
      // all along must be flagged
      check(!hit || !(entry.overtaken || entry.tag_blocked), $sformatf(
            "forwarded load of %h flags a hit though its line moved or its tag read was blocked",
            entry.addr
            ));
      if (!entry.overtaken && !entry.tag_blocked && found.size() > 0 &&
          found[0].state != GRF_MESI_I) begin
        bit steady = 1'b1;
        foreach (found[index]) begin
          if (found[index].state == GRF_MESI_I || found[index].way != found[0].way) steady = 1'b0;
        end
        if (steady)
          check(hit && way == found[0].way, $sformatf(
                "forwarded load of %h held in way %0d: hit %0b way %0d",
                entry.addr,
                found[0].way,
                hit,
                way
                ));
      end
      if (entry.overtaken) ld_fwd_raced++;
      if (hit) ld_fwd_hit++;
      else ld_fwd_miss++;
      complete = 1'b1;
    end else begin
      model.window(line, entry.issued, now, found);
      case (kind)
        GRF_LDRES_DONE: begin
          matched = 1'b0;
          foreach (found[index]) begin
            if (found[index].state != GRF_MESI_I && found[index].way == way) begin
              for (int lane = 0; lane < 8; lane++) begin
                merged[lane*8+:8] = entry.sq_mask[lane] ? entry.sq_data[lane*8+:8] :
                    entry.sb_mask[lane] ? entry.sb_data[lane*8+:8] :
                    found[index].data[(dword*8+lane)*8+:8];
              end
              if (data === load_value(merged, entry.addr[2:0], entry.size, entry.is_signed)) begin
                matched = 1'b1;
              end
            end
          end
          check(matched, $sformatf(
                "load %0d of %h way %0d returned %h, no model version matches",
                entry.id,
                entry.addr,
                way,
                data
                ));
          check(!entry.asked, "hit asked for an MSHR");
          check(hit, $sformatf(
                "load %0d of %h hit the cache without the hit flag", entry.id, entry.addr));
          ld_cache_done++;
          complete = 1'b1;
        end
        GRF_LDRES_REPLAY: begin
          ld_replays[cause]++;
          case (cause)
            GRF_RPL_WAY: begin
              matched = 1'b0;
              foreach (found[index]) begin
                if (found[index].state != GRF_MESI_I && found[index].way == way) matched = 1'b1;
              end
              check(matched, $sformatf(
                    "way replay of %h to way %0d not in the model", entry.addr, way));
            end
            GRF_RPL_BANK: ;
            GRF_RPL_FILL, GRF_RPL_MSHR_FULL, GRF_RPL_HAZARD: begin
              matched = 1'b0;
              foreach (found[index]) if (found[index].state == GRF_MESI_I) matched = 1'b1;
              check(matched, $sformatf("miss of %h while the model holds it", entry.addr));
              check(entry.asked, "miss without an MSHR request");
              check(
                  cause == (entry.rsp_ok ? GRF_RPL_FILL : entry.rsp_hazard ? GRF_RPL_HAZARD :
                              GRF_RPL_MSHR_FULL),
                  "miss cause against the MSHR answer");
              if (cause == GRF_RPL_FILL) begin
                check(
                    dp_ld_res_mshr_s3[pipe*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] == GRF_MSHR_IDX_W'(entry.rsp_idx),
                    "fill wait index");
              end
            end
            default: fail($sformatf("unexpected replay cause %0d", cause));
          endcase
        end
        default: fail("load fault without a reason");
      endcase
    end

    if (complete) begin
      ld_result[entry.id] = '{
          valid: 1'b1,
          kind: kind,
          cause: cause,
          data: data,
          way: way,
          hit: hit,
          issued: entry.issued,
          finished: now,
          tries: entry.tries
      };
      ld_done_count++;
      progress();
    end else begin
      entry.tries++;
      entry.asked = 1'b0;
      entry.wait_mshr = -1;
      entry.wait_free = 1'b0;
      entry.ready = now + 1;
      if (kind == GRF_LDRES_REPLAY) begin
        case (cause)
          GRF_RPL_WAY: begin
            entry.way_known = 1'b1;
            entry.way = way;
          end
          GRF_RPL_PARTIAL, GRF_RPL_STDATA: begin
            entry.partial = 1'b0;
            entry.nodata  = 1'b0;
            entry.ready   = now + 2;
          end
          GRF_RPL_FILL: entry.wait_mshr = entry.rsp_idx;
          GRF_RPL_MSHR_FULL: entry.wait_free = 1'b1;
          GRF_RPL_HAZARD: entry.ready = now + 4;
          default: ;
        endcase
        if (cause != GRF_RPL_WAY) entry.way_known = 1'b0;
      end
      ld_pending.push_back(entry);
    end
  endtask

  function automatic bit moved(line_addr_t line);
    return (dp_lost_valid && dp_lost_kind != 2'd2 && dp_lost_line == line) ||
        (dp_fill_valid && dp_fill_line == line);
  endfunction

  task automatic mon_loads();
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      int    slot3 = int'((now - 3) % SLOTS);
      int    slot2 = int'((now - 2) % SLOTS);
      int    slot1 = int'((now - 1) % SLOTS);
      load_t entry;

      // s3
      if (dp_ld_res_valid_s3[pipe]) begin
        check(ld_slot_v[pipe][slot3], "load result without a load three cycles earlier");
        entry = ld_slot[pipe][slot3];
        ld_slot_v[pipe][slot3] = 1'b0;
        finish_load(pipe, entry);
      end else begin
        check(!ld_slot_v[pipe][slot3], "load issued but no result in s3");
        ld_slot_v[pipe][slot3] = 1'b0;
        if (pipe == PIPES - 1 && dev_expect) begin
          check(
              lsu_ld_data_valid[pipe] && lsu_ld_data[pipe*64+:64] == dev_expect_data &&
                lsu_ld_data_rob[pipe*8+:8] == dev_expect_rob,
              "device load data on port 1");
          dev_count++;
        end else begin
          check(!lsu_ld_data_valid[pipe], "load data without a result");
        end
      end
      if (pipe == PIPES - 1) dev_expect = 1'b0;

      // Line movements the load pipe must notice
      begin
        int slot0 = int'(now % SLOTS);
        if (ld_slot_v[pipe][slot0] && u_dut.tag_wr_valid) ld_slot[pipe][slot0].tag_blocked = 1'b1;
        if (ld_slot_v[pipe][slot1] && moved(ld_slot[pipe][slot1].addr[GRF_PA_W-1:6]))
          ld_slot[pipe][slot1].overtaken = 1'b1;
        if (ld_slot_v[pipe][slot2] && moved(ld_slot[pipe][slot2].addr[GRF_PA_W-1:6]))
          ld_slot[pipe][slot2].overtaken = 1'b1;
      end

      // s2: miss request
      if (dp_mreq_valid[pipe]) begin
        check(ld_slot_v[pipe][slot2], "MSHR request without a load in s2");
        entry = ld_slot[pipe][slot2];
        check(dp_mreq_line[pipe*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] == entry.addr[GRF_PA_W-1:6],
              "load request line");
        check(dp_mreq_kind[pipe*2+:2] == GRF_MREQ_LOAD, "load request kind");
        check(dp_mreq_oldest[pipe] == entry.oldest, "load request oldest flag");
        check(!model.present(entry.addr[GRF_PA_W-1:6]), $sformatf(
              "load asked for an MSHR for line %h that is present", entry.addr[GRF_PA_W-1:6]));
        mshr_request(entry.addr[GRF_PA_W-1:6], GRF_MREQ_LOAD, entry.oldest, rsp_ok_n[pipe],
                     rsp_haz_n[pipe], rsp_idx_n[pipe]);
        rsp_v[pipe] = 1'b1;
        ld_slot[pipe][slot2].asked = 1'b1;
        ld_slot[pipe][slot2].rsp_ok = rsp_ok_n[pipe];
        ld_slot[pipe][slot2].rsp_hazard = rsp_haz_n[pipe];
        ld_slot[pipe][slot2].rsp_idx = rsp_idx_n[pipe];
      end

      // s1: forwarding lookup, answered in s2
      sq_fwd_mask_s2[pipe*8+:8] <= '0;
      sb_fwd_mask_s2[pipe*8+:8] <= '0;
      sq_fwd_partial_s2[pipe] <= 1'b0;
      sq_fwd_nodata_s2[pipe] <= 1'b0;
      if (ld_slot_v[pipe][slot1]) begin
        entry = ld_slot[pipe][slot1];
        if (!crosses_dword(entry.addr[2:0], entry.size)) begin
          check(dp_fwd_valid_s1[pipe], "forwarding lookup missing in s1");
          check(
              dp_fwd_dw_addr_s1[pipe*GRF_DW_ADDR_W+:GRF_DW_ADDR_W] == entry.addr[GRF_PA_W-1:3] &&
                dp_fwd_mask_s1[pipe*8+:8] == (size_bytes_mask(
              entry.size) << entry.addr[2:0]) && dp_fwd_ptr_s1[pipe*8+:8] == 8'(entry.id * 3),
              "forwarding lookup fields");
          if (!entry.force_fwd && random_mode && rng.chance(fwd_rate)) begin
            logic [7:0] mask = size_bytes_mask(entry.size) << entry.addr[2:0];
            entry.sq_mask = 8'(rng.next()) & mask;
            entry.sb_mask = 8'(rng.next()) & mask;
            entry.sq_data = rng.word();
            entry.sb_data = rng.word();
            entry.partial = (entry.tries == 0) && rng.chance(8);
            entry.nodata  = (entry.tries == 0) && rng.chance(8);
          end else if (!entry.force_fwd) begin
            entry.sq_mask = '0;
            entry.sb_mask = '0;
            entry.partial = 1'b0;
            entry.nodata  = 1'b0;
          end
          ld_slot[pipe][slot1] = entry;
          sq_fwd_mask_s2[pipe*8+:8] <= entry.sq_mask;
          sq_fwd_data_s2[pipe*64+:64] <= entry.sq_data;
          sb_fwd_mask_s2[pipe*8+:8] <= entry.sb_mask;
          sb_fwd_data_s2[pipe*64+:64] <= entry.sb_data;
          sq_fwd_partial_s2[pipe] <= entry.partial;
          sq_fwd_nodata_s2[pipe] <= entry.nodata;
          sq_fwd_wait_idx_s2[pipe*GRF_SQ_IDX_W+:GRF_SQ_IDX_W] <= GRF_SQ_IDX_W'(entry.id);
          sq_fwd_ssn_s2[pipe*8+:8] <= 8'(entry.id + 1);
        end else begin
          check(!dp_fwd_valid_s1[pipe], "misaligned load looked up for forwarding");
        end
      end else begin
        check(!dp_fwd_valid_s1[pipe], "forwarding lookup without a load");
      end
    end
    way_reads += int'(dp_ev_way_read[0]) + int'(dp_ev_way_read[1]);
  endtask

  // --------------------------------------------------------------------------
  // Maintenance pipe monitors
  // --------------------------------------------------------------------------

  int fill_slot[SLOTS];
  bit vic_check;
  // Write-back buffer room of the previous cycle, which the pipe samples in m1
  bit wbb_free_m1 = 1'b1;
  int vic_check_mshr;
  int vic_check_way;
  bit vic_check_park;
  bit vic_check_drop;

  task automatic mon_snoops();
    int               id;
    line_addr_t       line;
    logic       [1:0] state;
    int               slot;

    // m1: parking
    if (dp_park_valid_m1) begin
      slot = int'(dp_park_idx_m1);
      check(rb[slot].valid && !rb[slot].parked && rb[slot].line == dp_snp_line_m1,
            "park into an RRB entry of another line");
      id = int'(dp_park_snp_id_m1);
      check(sn[id].valid && sn[id].line == dp_snp_line_m1 && !sn[id].expected,
            "parked snoop unknown");
      rb[slot].parked = 1'b1;
      rb[slot].id = id;
      rb[slot].is_unique = dp_park_unique_m1;
      rb[slot].release_at = now + 2 + rng.below(12);
      sn[id].parked = 1'b1;
      park_count++;
      progress();
    end

    // m2: expected answer from the model state at the start of this cycle
    if (dp_snp_line_valid_m2) begin
      line = dp_snp_line_m2;
      id   = -1;
      for (int index = 0; index < SNOOP_IDS; index++) begin
        if (sn[index].valid && sn[index].line == line && !sn[index].expected) id = index;
      end
      check(id >= 0, $sformatf("snoop of line %h in m2 is not outstanding", line));
      if (id >= 0) begin
        bit cancel = 1'b0;
        state = model.state_of(line);
        sn[id].expected = 1'b1;
        if (state != GRF_MESI_I) begin
          if (state == GRF_MESI_M) begin
            sn[id].resp = sn[id].is_unique ? GRF_SNPRESP_I_D : GRF_SNPRESP_S_D;
            sn[id].data = model.data[line];
          end else begin
            sn[id].resp = sn[id].is_unique ? GRF_SNPRESP_I : GRF_SNPRESP_S;
          end
          if (sn[id].is_unique || state != GRF_MESI_S) begin
            check(
                dp_lost_valid && dp_lost_line == line &&
                  dp_lost_kind == (sn[id].is_unique ? 2'd1 : 2'd2),
                "snoop line-lost broadcast");
            model.set_state(line, sn[id].is_unique ? GRF_MESI_I : GRF_MESI_S, now + 1);
          end else begin
            check(!dp_lost_valid, "snoop broadcast without a state change");
          end
        end else begin
          slot = wbb_of(line);
          check(!dp_lost_valid, "snoop of an absent line broadcast a loss");
          if (slot >= 0 && wb[slot].phase == 0) begin
            sn[id].resp = GRF_SNPRESP_I_D;
            sn[id].data = wb[slot].data;
            cancel = 1'b1;
            wb[slot].valid = 1'b0;
          end else if (slot >= 0) begin
            sn[id].resp = GRF_SNPRESP_I_WB;
          end else begin
            sn[id].resp = GRF_SNPRESP_I;
          end
        end
        check(dp_wbq_cancel_m2 == cancel, "write-back cancel");
      end
    end else begin
      check(!dp_wbq_cancel_m2, "write-back cancel without a snoop");
    end

    // m3: answer taken by coh
    if (dp_snp_res_valid_m3 && coh_snp_res_ready) begin
      id = int'(dp_snp_res_id_m3);
      check(sn[id].valid && sn[id].expected, $sformatf("answer for snoop %0d not expected", id));
      if (sn[id].valid && sn[id].expected) begin
        check(dp_snp_res_resp_m3 == sn[id].resp, $sformatf(
              "snoop %0d of line %h answered %0d, model %0d",
              id,
              sn[id].line,
              dp_snp_res_resp_m3,
              sn[id].resp
              ));
        if (sn[id].resp == GRF_SNPRESP_I_D || sn[id].resp == GRF_SNPRESP_S_D) begin
          check(dp_snp_res_data_m3 == sn[id].data, "snoop data");
          memory[sn[id].line] = dp_snp_res_data_m3;
        end
        check(dp_snp_res_rel_m3 == sn[id].parked, "released-snoop flag");
        if (sn[id].parked) check(dp_snp_res_age_m3 >= 5'd3, "released-snoop age");
        sn_resp_count[sn[id].resp]++;
        sn_last_resp[sn[id].line] = dp_snp_res_resp_m3;
      end
      sn[id].valid = 1'b0;
      sn_answered++;
      progress();
    end

    // Release taken
    if (rrb_rel_valid && dp_rel_ready) begin
      check(rel_offer >= 0 && rb[rel_offer].valid && rb[rel_offer].parked, "release taken");
      if (rel_offer >= 0) begin
        sn[rb[rel_offer].id].released = 1'b1;
        sn[rb[rel_offer].id].expected = 1'b0;
        rb[rel_offer].valid = 1'b0;
      end
      rel_offer = -1;
    end else begin
      check(!dp_rel_ready, "release ready without a release");
    end
  endtask

  // Victim query in m1, against the state at the start of the cycle
  task automatic mon_vicq();
    int                  idx;
    int                  set;
    int                  way;
    logic [GRF_WAYS-1:0] model_ways;
    logic [GRF_WAYS-1:0] reserved;
    logic [GRF_WAYS-1:0] pinned;
    // A first pass with no victim query writes into the way holding the line
    idx = fill_slot[int'((now-1)%SLOTS)];
    if (!dp_vicq_valid_m1 && idx >= 0 && ms[idx].valid && ms[idx].fill_way < 0 && model.present(
            ms[idx].line
        )) begin
      ms[idx].fill_way = model.way_of[ms[idx].line];
    end

    // m1 victim query, answered in m2
    coh_vic_valid_m2 <= 1'b0;
    coh_vic_park_m2  <= 1'b0;
    coh_vic_drop_m2  <= 1'b0;
    if (dp_vicq_valid_m1) begin
      idx = int'(dp_vicq_mshr_m1);
      check(ms[idx].valid && set_of(ms[idx].line) == int'(dp_vicq_set_m1), "victim query MSHR");
      set = int'(dp_vicq_set_m1);
      model_ways = model.valid_ways(set);
      reserved = reserved_ways(set, idx);
      check(
          (dp_vicq_valid_ways_m1 & model_ways) == model_ways &&
            (dp_vicq_valid_ways_m1 & ~model_ways & ~reserved) == '0,
          $sformatf(
          "victim query ways %b, model %b reserved %b, set %0d mshr %0d line %h",
          dp_vicq_valid_ways_m1,
          model_ways,
          reserved,
          set,
          idx,
          ms[idx].line
          ));
      pinned = pinned_ways(set);
      way = -1;
      for (int index = GRF_WAYS - 1; index >= 0; index--) begin
        if (!dp_vicq_valid_ways_m1[index]) way = index;
      end
      if (way < 0) begin
        bit avoid_reserved = !(random_mode && rng.chance(30));
        way = plru_victim(dp_vicq_plru_m1);
        for (
            int step = 0;
            step < GRF_WAYS && (pinned[way] || (avoid_reserved && reserved[way]));
            step++
        ) begin
          way = (way + 1) % GRF_WAYS;
        end
      end
      if (vic_force_way >= 0 && !pinned[vic_force_way]) begin
        way = vic_force_way;
        vic_force_way = -1;
      end
      vic_next = 1'b1;
      vic_next_mshr = idx;
      vic_next_way = way;
      vic_next_park = !dp_vicq_prefetch_m1 &&
          (vic_force_park > 0 || (random_mode && rng.chance(4)));
      vic_next_drop = dp_vicq_prefetch_m1 &&
          (vic_force_drop > 0 || (random_mode && rng.chance(20)));
      if (vic_next_park && vic_force_park > 0) vic_force_park--;
      if (vic_next_drop && vic_force_drop > 0) vic_force_drop--;
      if (vic_next_park) begin
        ms[idx].parked = 1'b1;
        ms[idx].unpark_at = now + 5 + rng.below(15);
      end
      coh_vic_valid_m2 <= 1'b1;
      coh_vic_way_m2   <= GRF_WAY_W'(way);
      coh_vic_park_m2  <= vic_next_park;
      coh_vic_drop_m2  <= vic_next_drop;
    end

  endtask

  task automatic mon_fills();
    int                        idx;
    int                        set;
    int                        way;
    line_addr_t                line;
    logic       [GRF_WAYS-1:0] model_ways;
    logic       [GRF_WAYS-1:0] reserved;
    logic       [GRF_WAYS-1:0] pinned;

    // m0 take
    fill_slot[int'(now%SLOTS)] = -1;
    if (dp_mpf_ready) begin
      check(mshr_mpf_valid, "fill taken without an offer");
      fill_slot[int'(now%SLOTS)] = int'(mshr_mpf_idx);
    end

    // Dirty victim data, one cycle after its eviction
    if (dp_vic_valid) begin
      check(vic_expect && dp_vic_line == vic_expect_line && dp_vic_data == vic_expect_data,
            $sformatf("dirty victim %h", dp_vic_line));
      for (int index = 0; index < WBB_STUB_ENTRIES; index++) begin
        if (!wb[index].valid) begin
          wb[index] = '{
              valid: 1'b1,
              line: dp_vic_line,
              data: dp_vic_data,
              phase: 0,
              next_at: now + 2 + rng.below(wb_delay)
          };
          break;
        end
      end
      memory[dp_vic_line] = dp_vic_data;
    end else begin
      check(!vic_expect, $sformatf("dirty victim %h not written back", vic_expect_line));
    end
    vic_expect = 1'b0;

    // m2 of a fill pass: victim outcome
    if (vic_check) begin
      bit abort;
      idx = vic_check_mshr;
      line = ms[idx].line;
      set = set_of(line);
      way = vic_check_way;
      reserved = reserved_ways(set, idx);
      abort = vic_check_park || vic_check_drop || reserved[way] ||
          (model.way_taken(set, way) && model.state_of(model.owner[set][way]) == GRF_MESI_M &&
           !wbb_free_m1);
      check(dp_mpf_drop == vic_check_drop, "prefetch fill drop");
      if (dp_mpf_drop) begin
        check(dp_mpf_drop_idx == GRF_MSHR_IDX_W'(idx), "dropped fill");
        // A demand miss merged since the query keeps the MSHR, which offers again
        if (ms[idx].pf_only) mshr_free(idx);
      end
      if (!abort) begin
        ms[idx].fill_way = way;
        if (model.way_taken(set, way)) begin
          line_addr_t victim = model.owner[set][way];
          check(
              dp_lost_valid && !dp_snp_line_valid_m2 && dp_lost_line == victim &&
                dp_lost_kind == 2'd0,
              $sformatf("eviction of line %h from way %0d", victim, way));
          if (model.state_of(victim) == GRF_MESI_M) begin
            vic_expect = 1'b1;
            vic_expect_line = victim;
            vic_expect_data = model.data[victim];
          end
          model.set_state(victim, GRF_MESI_I, now + 1);
        end else begin
          check(!(dp_lost_valid && !dp_snp_line_valid_m2), "eviction of an invalid way");
        end
      end else begin
        check(!(dp_lost_valid && !dp_snp_line_valid_m2), "eviction by an aborted fill");
      end
      vic_check = 1'b0;
    end else begin
      check(!dp_mpf_drop, "fill drop without a victim answer");
      check(!(dp_lost_valid && !dp_snp_line_valid_m2), "eviction without a fill");
    end

    // m3: install
    check(dp_mpf_done == dp_fill_valid, "fill done with the broadcast");
    if (dp_fill_valid) begin
      idx  = int'(dp_fill_mshr);
      line = dp_fill_line;
      set  = set_of(line);
      way  = int'(dp_fill_way);
      check(ms[idx].valid && ms[idx].phase == 1 && ms[idx].line == line && ms[idx].arrived == 2'b11,
            $sformatf("fill of line %h from MSHR %0d", line, idx));
      check(dp_fill_state == ms[idx].grant, "fill state");
      check(way == ms[idx].fill_way, $sformatf("fill way %0d, chosen %0d", way, ms[idx].fill_way));
      if (model.present(line)) begin
        check(model.way_of[line] == way && model.state_of(line) == GRF_MESI_S,
              "fill of a present line must upgrade it in place");
      end else begin
        check(!model.way_taken(set, way), "fill into a way that holds another line");
      end
      model.install(line, way, ms[idx].grant, ms[idx].data, now + 1);
      ms[idx].phase   = 2;
      ms[idx].free_at = now + GRF_COMPACK_TIMEOUT;
      foreach (ld_pending[index]) begin
        if (ld_pending[index].wait_mshr == idx) ld_pending[index].wait_mshr = -1;
      end
      if (at_wait_mshr == idx) begin
        at_wait_mshr = -1;
        at_ready = now + 1;
      end
      progress();
    end

    if (dp_fill_used_valid) begin
      idx = int'(dp_fill_used_mshr);
      check(ms[idx].valid && ms[idx].phase == 2, "first use of a line not just filled");
      if (ms[idx].valid && ms[idx].phase == 2) ms[idx].free_at = now + 1;
    end
  endtask

  // AMO write in m4, applied last so that every other check of the cycle sees
  // the state at the start of the cycle
  task automatic mon_amo_write();
    line_addr_t line;
    if (at_write_next && now == at_write_at) begin
      line = at_cur.addr[GRF_PA_W-1:6];
      if (at_new_write) begin
        logic [63:0] mask = 64'((at_cur.size == GRF_SIZE_D) ? 8'hFF : 8'h0F) << at_cur.addr[5:0];
        line_data_t value = line_data_t'(at_new_value) << (8 * at_cur.addr[5:0]);
        model.write(line, mask, value, now + 1);
      end
      at_write_next = 1'b0;
      at_busy = 1'b0;
      at_done_count++;
      progress();
    end

  endtask

  // AMO, prefetch and ownership probes through m0 to m3
  task automatic mon_mp_ops();
    int         slot0 = int'(now % SLOTS);
    int         slot1 = int'((now - 1) % SLOTS);
    int         slot2 = int'((now - 2) % SLOTS);
    int         slot3 = int'((now - 3) % SLOTS);
    mp_op_t     op;
    bit         expect_ask;
    bit         done;
    line_addr_t line;

    // m3
    op = mp_slot[slot3];
    mp_slot[slot3].kind = MP_NONE;
    if (op.kind == MP_AMO) begin
      bit aligned = (at_cur.size == GRF_SIZE_D && at_cur.addr[2:0] == 0) ||
          (at_cur.size == GRF_SIZE_W && at_cur.addr[1:0] == 0);
      check(dp_amo_old_valid, "AMO result missing in m3");
      done = aligned && op.present_m1 && op.owned_m2;
      at_last_status = int'(dp_amo_status);
      if (aligned && !done && at_cur.kind == ATOM_SC) begin
        // grf_atom fails an SC without ownership at once, so no MSHR is asked
        check(dp_amo_status == 2'd2, "SC without ownership must report retry");
        check(!op.asked, "SC without ownership asked for an MSHR");
        at_busy = 1'b0;
        at_offer_v = 1'b0;
        at_done_count++;
        at_sc_fail_count++;
        progress();
      end else if (!aligned) begin
        check(dp_amo_status == 2'd3, "misaligned AMO must fault");
        at_busy = 1'b0;
        at_done_count++;
      end else if (done) begin
        logic [63:0] dword = model.data[op.line][at_cur.addr[5:3]*64+:64];
        logic [63:0] expect_old = load_value(dword, at_cur.addr[2:0], at_cur.size, 1'b1);
        check(dp_amo_status == 2'd0, "owned AMO must complete");
        check(dp_amo_old_data == expect_old, $sformatf(
              "AMO old value %h, model %h", dp_amo_old_data, expect_old));
        at_last_old = dp_amo_old_data;
        case (at_cur.kind)
          ATOM_ADD: at_new_value = dp_amo_old_data + at_cur.operand;
          ATOM_SWAP, ATOM_SC: at_new_value = at_cur.operand;
          default: at_new_value = dp_amo_old_data;
        endcase
        at_new_write = at_cur.kind == ATOM_SC ? at_cur.sc_pass : at_cur.kind != ATOM_LR;
        atom_amo_new_valid <= 1'b1;
        atom_amo_new_data  <= at_new_value;
        atom_amo_new_write <= at_new_write;
        at_write_next = 1'b1;
        at_write_at   = now + 1;
      end else begin
        check(dp_amo_status == (op.ok ? 2'd1 : 2'd2), "AMO miss status");
        if (op.ok) begin
          check(dp_amo_mshr == GRF_MSHR_IDX_W'(op.idx), "AMO miss MSHR");
          at_wait_mshr = op.idx;
          at_ready = 64'h7FFF_FFFF_FFFF;
        end else begin
          at_ready = now + 3;
        end
        at_offer_v = 1'b0;
      end
    end else begin
      check(!dp_amo_old_valid, "AMO result without an AMO");
    end
    if (op.kind == MP_PF) begin
      bit present = op.present_m1 && op.present_m2;
      check(dp_pf_issued == (!present && op.ok) && dp_pf_dropped == (present || !op.ok), $sformatf(
            "prefetch probe of %h: issued %0b dropped %0b", op.line, dp_pf_issued, dp_pf_dropped));
      pr_last_issued = dp_pf_issued;
      pf_busy = 1'b0;
      pr_done_count++;
      progress();
    end else begin
      check(!dp_pf_issued && !dp_pf_dropped, "prefetch result without a probe");
    end
    if (op.kind == MP_PRB) begin
      bit owned = op.present_m1 && op.owned_m2;
      check(dp_prb_res_valid && dp_prb_res_idx == GRF_SB_IDX_W'(prb_cur.idx), "probe result");
      check(dp_prb_res_owned == owned, $sformatf(
            "probe of %h owned %0b, model %0b", op.line, dp_prb_res_owned, owned));
      if (owned) check(dp_prb_res_way == GRF_WAY_W'(model.way_of[op.line]), "probe way");
      check(dp_prb_res_mshr == (!owned && op.ok) && dp_prb_res_retry == (!owned && !op.ok),
            "probe MSHR outcome");
      pr_last_owned = dp_prb_res_owned;
      prb_busy = 1'b0;
      pr_done_count++;
      progress();
    end else begin
      check(!dp_prb_res_valid, "probe result without a probe");
    end

    // m2: state check and MSHR request
    op = mp_slot[slot2];
    if (op.kind != MP_NONE) begin
      op.present_m2 = model.present(op.line);
      op.owned_m2   = model.owned(op.line);
      case (op.kind)
        MP_AMO:
        expect_ask = ((at_cur.size == GRF_SIZE_D && at_cur.addr[2:0] == 0) ||
                              (at_cur.size == GRF_SIZE_W && at_cur.addr[1:0] == 0)) &&
            !(op.present_m1 && op.owned_m2) && at_cur.kind != ATOM_SC;
        MP_PF: expect_ask = !(op.present_m1 && op.present_m2);
        default: expect_ask = !(op.present_m1 && op.owned_m2);
      endcase
      check(dp_mreq_valid[PORT_MP] == expect_ask, $sformatf("maintenance request for %h", op.line));
      if (dp_mreq_valid[PORT_MP]) begin
        logic [1:0] kind = (op.kind == MP_AMO) ? GRF_MREQ_ATOMIC :
            (op.kind == MP_PF) ? GRF_MREQ_PREFETCH : GRF_MREQ_STORE;
        check(
            dp_mreq_line[PORT_MP*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] == op.line &&
              dp_mreq_kind[PORT_MP*2+:2] == kind,
            "maintenance request fields");
        mshr_request(op.line, kind, dp_mreq_oldest[PORT_MP], rsp_ok_n[PORT_MP], rsp_haz_n[PORT_MP],
                     rsp_idx_n[PORT_MP]);
        rsp_v[PORT_MP] = 1'b1;
        op.asked = 1'b1;
        op.ok = rsp_ok_n[PORT_MP];
        op.idx = rsp_idx_n[PORT_MP];
      end
      mp_slot[slot2] = op;
    end else begin
      check(!dp_mreq_valid[PORT_MP], "maintenance request without a probe or AMO");
    end

    // m1
    if (mp_slot[slot1].kind != MP_NONE) begin
      mp_slot[slot1].present_m1 = model.present(mp_slot[slot1].line);
      mp_slot[slot1].owned_m1   = model.owned(mp_slot[slot1].line);
    end

    // m0
    mp_slot[slot0] = '{
        kind: MP_NONE,
        line: '0,
        asked: 1'b0,
        ok: 1'b0,
        idx: 0,
        owned_m1: 1'b0,
        owned_m2: 1'b0,
        present_m1: 1'b0,
        present_m2: 1'b0
    };
    check(
        int'(dp_mp_ready) + int'(dp_pf_ready) + int'(dp_prb_ready) + int'(dp_snp_ready) +
          int'(dp_rel_ready) + int'(dp_mpf_ready) <= 1,
        "two maintenance sources taken at once");
    if (dp_mp_ready) begin
      check(at_offer_v, "AMO taken without an offer");
      mp_slot[slot0].kind = MP_AMO;
      mp_slot[slot0].line = at_cur.addr[GRF_PA_W-1:6];
      at_offer_v = 1'b0;
    end
    if (dp_pf_ready) begin
      check(pf_offer_v, "prefetch taken without an offer");
      mp_slot[slot0].kind = MP_PF;
      mp_slot[slot0].line = pf_cur.line;
      pf_offer_v = 1'b0;
    end
    if (dp_prb_ready) begin
      check(prb_offer_v, "probe taken without an offer");
      mp_slot[slot0].kind = MP_PRB;
      mp_slot[slot0].line = prb_cur.line;
      prb_offer_v = 1'b0;
    end
    if (dp_snp_ready) begin
      check(coh_snp_valid, "snoop taken without an offer");
    end
    if (atom_amo_new_valid) atom_amo_new_valid <= 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus for the next cycle
  // --------------------------------------------------------------------------

  int sn_offer;
  bit at_in_pipe;

  // The state flops against the model, every cycle
  task automatic mon_state();
    for (int set = 0; set < GRF_SETS; set++) begin
      for (int way = 0; way < GRF_WAYS; way++) begin
        logic [1:0] held = u_dut.mesi_q[(set*GRF_WAYS+way)*2+:2];
        logic [1:0] expect_state = model.way_taken(
            set, way
        ) ? model.state_of(
            model.owner[set][way]
        ) : GRF_MESI_I;
        if (held != expect_state) begin
          fail($sformatf(
               "set %0d way %0d holds state %0d, model %0d (line %h)",
               set,
               way,
               held,
               expect_state,
               model.owner.exists(
                   set
               ) && model.owner[set].exists(
                   way
               ) ? model.owner[set][way] : '0
               ));
        end
      end
    end
  endtask

  task automatic mon_device();
    if (atom_ld_data_valid && dp_atom_ld_ready) begin
      dev_expect = 1'b1;
      dev_expect_data = dev_data;
      dev_expect_rob = dev_rob;
      dev_offer_v = 1'b0;
    end
    if (dp_mp_ready) at_in_pipe = 1'b1;
    if (dp_amo_old_valid) at_in_pipe = 1'b0;
  endtask

  function automatic line_addr_t pick_line();
    return pool[rng.below(pool.size())];
  endfunction

  function automatic load_t new_load(logic [GRF_PA_W-1:0] addr, logic [1:0] size, bit is_signed);
    load_t entry;
    entry = '{default: '0};
    entry.id = ld_next_id;
    ld_next_id = (ld_next_id + 1) % 256;
    entry.addr = addr;
    entry.size = size;
    entry.is_signed = is_signed;
    entry.wait_mshr = -1;
    entry.ready = now + 1;
    return entry;
  endfunction

  function automatic void random_load();
    line_addr_t       line = pick_line();
    logic       [1:0] size = 2'(rng.below(4));
    logic       [5:0] offset = 6'(rng.below(64));
    load_t            entry;
    if (!rng.chance(4)) offset = offset & ~6'((1 << size) - 1);
    entry = new_load({line, offset}, size, rng.chance(50));
    entry.oldest = rng.chance(20);
    ld_pending.push_back(entry);
  endfunction

  task automatic drive_loads();
    int taken = 0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      int    slot = int'((now + 1) % SLOTS);
      int    pick = -1;
      load_t entry;
      lq_ld_valid_s0[pipe] <= 1'b0;
      if (random_mode && rng.chance(100 - load_rate)) continue;
      foreach (ld_pending[index]) begin
        if (pick < 0 && ld_pending[index].ready <= now + 1 && ld_pending[index].wait_mshr < 0 &&
            !ld_pending[index].wait_free) begin
          pick = index;
        end
      end
      if (pick < 0) continue;
      entry = ld_pending[pick];
      ld_pending.delete(pick);
      entry.issued = now + 1;
      entry.overtaken = 1'b0;
      entry.tag_blocked = 1'b0;
      ld_slot[pipe][slot] = entry;
      ld_slot_v[pipe][slot] = 1'b1;
      lq_ld_valid_s0[pipe] <= 1'b1;
      lq_ld_idx_s0[pipe*GRF_LQ_IDX_W+:GRF_LQ_IDX_W] <= GRF_LQ_IDX_W'(entry.id);
      lq_ld_rob_s0[pipe*8+:8] <= 8'(entry.id);
      lq_ld_addr_s0[pipe*GRF_PA_W+:GRF_PA_W] <= entry.addr;
      lq_ld_size_s0[pipe*2+:2] <= entry.size;
      lq_ld_signed_s0[pipe] <= entry.is_signed;
      lq_ld_ptr_s0[pipe*8+:8] <= 8'(entry.id * 3);
      lq_ld_way_known_s0[pipe] <= entry.way_known;
      lq_ld_way_s0[pipe*GRF_WAY_W+:GRF_WAY_W] <= GRF_WAY_W'(entry.way);
      lq_ld_oldest_s0[pipe] <= entry.oldest;
    end
    if (random_mode && ld_pending.size() < 12 && rng.chance(load_rate)) random_load();
  endtask

  task automatic drive_mshr();
    for (int port = 0; port < PORTS; port++) begin
      mshr_rsp_valid[port] <= rsp_v[port];
      mshr_rsp_ok[port] <= rsp_v[port] && rsp_ok_n[port];
      mshr_rsp_hazard[port] <= rsp_v[port] && rsp_haz_n[port];
      mshr_rsp_idx[port*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] <= GRF_MSHR_IDX_W'(rsp_idx_n[port]);
      rsp_v[port] = 1'b0;
    end
    mshr_tick();
    if (!mshr_offerable(ms_offer) || rng.chance(30)) begin
      int candidates[$];
      for (int index = 0; index < GRF_MSHR_ENTRIES; index++) begin
        if (mshr_offerable(index)) candidates.push_back(index);
      end
      ms_offer = candidates.size() ? candidates[rng.below(candidates.size())] : -1;
    end
    mshr_mpf_valid <= ms_offer >= 0;
    if (ms_offer >= 0) begin
      line_data_t value = ms[ms_offer].data;
      if (!ms[ms_offer].arrived[0]) value[0+:GRF_BEAT_W] = 'x;
      if (!ms[ms_offer].arrived[1]) value[GRF_BEAT_W+:GRF_BEAT_W] = 'x;
      mshr_mpf_idx <= GRF_MSHR_IDX_W'(ms_offer);
      mshr_mpf_line <= ms[ms_offer].line;
      mshr_mpf_beat_mask <= ms[ms_offer].arrived;
      mshr_mpf_data <= value;
      mshr_mpf_grant <= ms[ms_offer].grant;
      mshr_mpf_prefetch <= ms[ms_offer].pf_only;
    end

    // Write-back buffer: an entry checked in m1 keeps its phase until m2
    for (int index = 0; index < WBB_STUB_ENTRIES; index++) begin
      if (wb[index].valid && now >= wb[index].next_at && hold_wb == 0 &&
          !(dp_wbq_valid_m1 && dp_wbq_line_m1 == wb[index].line)) begin
        if (wb[index].phase == 2) wb[index].valid = 1'b0;
        else wb[index].phase++;
        wb[index].next_at = now + 3 + rng.below(wb_delay);
      end
    end
    mshr_wbb_free <= wbb_count() < GRF_WBB_ENTRIES;
  endtask

  task automatic drive_snoops();
    if (sn_offer >= 0 && dp_snp_ready) sn_offer = -1;
    if (sn_offer < 0) begin
      snoop_req_t request;
      bit         found = 1'b0;
      if (sn_pending.size() > 0) begin
        request = sn_pending.pop_front();
        found   = 1'b1;
      end else if (random_mode && rng.chance(snoop_rate)) begin
        request.line = (rng.chance(15) && wb[0].valid) ? wb[0].line : pick_line();
        request.is_unique = rng.chance(50);
        found = mshr_of(request.line) < 0 && !snoop_open(request.line) && !atom_line(request.line);
      end
      if (found) begin
        for (int step = 0; step < SNOOP_IDS && sn_offer < 0; step++) begin
          int id = (sn_next_id + step) % SNOOP_IDS;
          if (!sn[id].valid) sn_offer = id;
        end
        sn_next_id = (sn_offer + 1) % SNOOP_IDS;
        sn[sn_offer] = '{
            valid: 1'b1,
            line: request.line,
            is_unique: request.is_unique,
            expected: 1'b0,
            resp: 3'd0,
            data: '0,
            parked: 1'b0,
            released: 1'b0
        };
      end
    end
    coh_snp_valid <= sn_offer >= 0;
    if (sn_offer >= 0) begin
      coh_snp_id <= GRF_SNP_ID_W'(sn_offer);
      coh_snp_line <= sn[sn_offer].line;
      coh_snp_unique <= sn[sn_offer].is_unique;
    end
    coh_snp_res_ready <= !random_mode || rng.chance(ready_rate);

    // Released snoops and RRB entries
    if (rel_offer < 0) begin
      for (int index = 0; index < RRB_STUB_ENTRIES && rel_offer < 0; index++) begin
        if (rb[index].valid && rb[index].parked && now + 1 >= rb[index].release_at)
          rel_offer = index;
      end
    end
    rrb_rel_valid <= rel_offer >= 0;
    if (rel_offer >= 0) begin
      rrb_rel_line <= rb[rel_offer].line;
      rrb_rel_snp_id <= GRF_SNP_ID_W'(rb[rel_offer].id);
      rrb_rel_unique <= rb[rel_offer].is_unique;
      rrb_rel_age <= 4'(rng.below(3));
    end
    for (int index = 0; index < RRB_STUB_ENTRIES; index++) begin
      if (rb[index].valid && !rb[index].parked && now >= rb[index].free_at && rrb_force_park == 0) begin
        rb[index].valid = 1'b0;
      end
    end
    if (random_mode && rng.chance(rrb_rate)) begin
      line_addr_t line = pick_line();
      if (model.present(line) && !snoop_open(line) && mshr_of(line) < 0) begin
        void'(rrb_add(line, model.way_of[line], rng.chance(50)));
      end
    end
  endtask

  task automatic drive_store_side();
    // Lookups
    if (!lk_offer_v && lk_pending.size() > 0) begin
      lk_offer   = lk_pending.pop_front();
      lk_offer_v = 1'b1;
    end else if (!lk_offer_v && random_mode && rng.chance(lookup_rate)) begin
      lk_offer   = '{line: pick_line(), idx: rng.below(GRF_SQ_ENTRIES), ssn: rng.below(256)};
      lk_offer_v = 1'b1;
    end
    sq_lkp_valid_t0 <= lk_offer_v;
    sq_lkp_idx_t0   <= GRF_SQ_IDX_W'(lk_offer.idx);
    sq_lkp_line_t0  <= lk_offer.line;
    sq_lkp_ssn_t0   <= GRF_SSN_W'(lk_offer.ssn);

    // Drains
    if (drq.size() < 2 && random_mode && rng.chance(drain_rate)) begin
      line_addr_t line = pick_line();
      if (model.owned(line) && !atom_line(line)) begin
        drain_t entry;
        int     start = rng.below(64);
        int     length = 1 << rng.below(4);
        entry.id   = dr_next_id;
        entry.line = line;
        entry.way  = model.way_of[line];
        entry.mask = '0;
        if (rng.chance(20)) entry.mask = {rng.next(), rng.next()} | 64'h1;
        else
          for (int index = start & ~(length - 1); index < (start & ~(length - 1)) + length; index++)
          entry.mask[index] = 1'b1;
        entry.data  = rng.line();
        entry.ooo   = rng.chance(rrb_rate > 0 ? 30 : 0);
        entry.chain = !entry.ooo && rng.chance(dr_chain_rate);
        dr_next_id  = (dr_next_id + 1) % GRF_SB_ENTRIES;
        drq.push_back(entry);
      end
    end
    if (!dr_offer_v && drq.size() > 0 && !atom_line(drq[0].line)) begin
      int slot;
      dr_offer = drq.pop_front();
      slot = rrb_of(dr_offer.line);
      if (slot >= 0 && rb[slot].parked) dr_offer.ooo = 1'b0;
      dr_offer.grant = dr_grant_force || rng.chance(70);
      if (slot >= 0) begin
        dr_offer.grant &= !rb[slot].parked;
      end else begin
        bit room = 1'b0;
        for (int index = 0; index < RRB_STUB_ENTRIES; index++) room |= !rb[index].valid;
        dr_offer.grant &= room;
      end
      dr_offer_v = 1'b1;
    end
  endtask

  task automatic drive_atoms_probes();
    // AMO, LR and SC
    if (!at_busy) begin
      bit start = 1'b0;
      if (at_pending.size() > 0 && !drain_open(at_pending[0].addr[GRF_PA_W-1:6])) begin
        at_cur = at_pending.pop_front();
        start  = 1'b1;
      end else if (random_mode && rng.chance(atom_rate)) begin
        line_addr_t line = pick_line();
        if (!drain_open(line)) begin
          at_cur.size = rng.chance(50) ? GRF_SIZE_D : GRF_SIZE_W;
          at_cur.addr = {line, 6'(rng.below(64))};
          at_cur.addr[2:0] = (at_cur.size == GRF_SIZE_D) ? 3'd0 : {at_cur.addr[2], 2'd0};
          if (rng.chance(3)) at_cur.addr[1:0] = 2'd2;
          at_cur.kind = rng.below(4);
          at_cur.sc_pass = rng.chance(70);
          at_cur.operand = rng.word();
          at_cur.oldest = rng.chance(50);
          start = 1'b1;
        end
      end
      if (start) begin
        at_busy = 1'b1;
        at_offer_v = 1'b1;
        at_wait_mshr = -1;
        at_ready = now + 1;
      end
    end else if (!at_offer_v && !at_in_pipe && !at_write_next && at_wait_mshr < 0 &&
                 now + 1 >= at_ready) begin
      at_offer_v = 1'b1;
    end
    atom_mp_valid <= at_offer_v;
    case (at_cur.kind)
      ATOM_LR: atom_mp_type <= GRF_SOP_LR;
      ATOM_SC: atom_mp_type <= GRF_SOP_SC;
      default: atom_mp_type <= GRF_SOP_AMO;
    endcase
    atom_mp_addr <= at_cur.addr;
    atom_mp_size <= at_cur.size;
    atom_mp_oldest <= at_cur.oldest;
    atom_mp_ssn <= 8'h5A;

    // Prefetch and ownership probes
    if (!pf_busy && pr_pending.size() > 0 && pr_pending[0].is_pf) begin
      pf_cur = pr_pending.pop_front();
      pf_busy = 1'b1;
      pf_offer_v = 1'b1;
    end else if (!pf_busy && random_mode && rng.chance(probe_rate)) begin
      pf_cur = '{is_pf: 1'b1, line: pick_line(), idx: 0, oldest: 1'b0};
      pf_busy = 1'b1;
      pf_offer_v = 1'b1;
    end
    if (!prb_busy && pr_pending.size() > 0 && !pr_pending[0].is_pf) begin
      prb_cur = pr_pending.pop_front();
      prb_busy = 1'b1;
      prb_offer_v = 1'b1;
    end else if (!prb_busy && random_mode && rng.chance(probe_rate)) begin
      prb_cur = '{
          is_pf: 1'b0,
          line: pick_line(),
          idx: rng.below(GRF_SB_ENTRIES),
          oldest: rng.chance(30)
      };
      prb_busy = 1'b1;
      prb_offer_v = 1'b1;
    end
    pf_req_valid <= pf_offer_v;
    pf_req_line <= pf_cur.line;
    sb_prb_valid <= prb_offer_v;
    sb_prb_idx <= GRF_SB_IDX_W'(prb_cur.idx);
    sb_prb_line <= prb_cur.line;
    sb_prb_oldest <= prb_cur.oldest;
    sb_prb_ssn <= 8'(prb_cur.idx + 7);

    // Device load data for port 1
    if (!dev_offer_v && random_mode && rng.chance(device_rate)) begin
      dev_offer_v = 1'b1;
      dev_data = rng.word();
      dev_rob = 8'(rng.below(256));
      dev_idx = 5'(rng.below(32));
    end
    atom_ld_data_valid <= dev_offer_v;
    atom_ld_data <= dev_data;
    atom_ld_data_rob <= dev_rob;
    atom_ld_data_idx <= dev_idx;
  endtask

  task automatic drive_idle();
    lq_ld_valid_s0 <= '0;
    sq_fwd_mask_s2 <= '0;
    sq_fwd_partial_s2 <= '0;
    sq_fwd_nodata_s2 <= '0;
    sb_fwd_mask_s2 <= '0;
    sq_lkp_valid_t0 <= 1'b0;
    rrb_rel_valid <= 1'b0;
    mshr_rsp_valid <= '0;
    mshr_mpf_valid <= 1'b0;
    mshr_wbb_free <= 1'b1;
    coh_snp_valid <= 1'b0;
    coh_snp_res_ready <= 1'b1;
    coh_vic_valid_m2 <= 1'b0;
    coh_vic_park_m2 <= 1'b0;
    coh_vic_drop_m2 <= 1'b0;
    atom_mp_valid <= 1'b0;
    atom_amo_new_valid <= 1'b0;
    atom_ld_data_valid <= 1'b0;
    pf_req_valid <= 1'b0;
    sb_prb_valid <= 1'b0;
    dr_offer_v_q <= 1'b0;
  endtask

  function automatic void clear_env();
    ld_pending.delete();
    drq.delete();
    at_pending.delete();
    pr_pending.delete();
    sn_pending.delete();
    model.clear();
    for (int index = 0; index < SLOTS; index++) begin
      for (int pipe = 0; pipe < PIPES; pipe++) ld_slot_v[pipe][index] = 1'b0;
      dr_slot_v[index] = 1'b0;
      lk_slot_v[index] = 1'b0;
      mp_slot[index].kind = MP_NONE;
      fill_slot[index] = -1;
    end
    for (int index = 0; index < GRF_MSHR_ENTRIES; index++) ms[index].valid = 1'b0;
    for (int index = 0; index < WBB_STUB_ENTRIES; index++) wb[index].valid = 1'b0;
    for (int index = 0; index < RRB_STUB_ENTRIES; index++) rb[index].valid = 1'b0;
    for (int index = 0; index < SNOOP_IDS; index++) sn[index].valid = 1'b0;
    for (int port = 0; port < PORTS; port++) rsp_v[port] = 1'b0;
    ms_offer = -1;
    sn_offer = -1;
    rel_offer = -1;
    dr_offer_v = 1'b0;
    lk_offer_v = 1'b0;
    at_busy = 1'b0;
    at_offer_v = 1'b0;
    at_in_pipe = 1'b0;
    at_write_next = 1'b0;
    at_wait_mshr = -1;
    pf_busy = 1'b0;
    prb_busy = 1'b0;
    pf_offer_v = 1'b0;
    prb_offer_v = 1'b0;
    dev_offer_v = 1'b0;
    dev_expect = 1'b0;
    vic_check = 1'b0;
    vic_next = 1'b0;
    vic_expect = 1'b0;
    dr_prev_cancel = 1'b0;
  endfunction

  function automatic bit busy();
    bit any = ld_pending.size() > 0 || drq.size() > 0 || dr_offer_v || at_busy || pf_busy ||
        prb_busy || sn_offer >= 0 || sn_pending.size() > 0 || lk_offer_v || lk_pending.size() > 0;
    for (int index = 0; index < GRF_MSHR_ENTRIES; index++)
    any |= ms[index].valid && ms[index].phase == 1;
    for (int index = 0; index < SLOTS; index++) begin
      any |= ld_slot_v[0][index] | ld_slot_v[1][index] | dr_slot_v[index] | lk_slot_v[index];
    end
    for (int index = 0; index < SNOOP_IDS; index++) any |= sn[index].valid;
    return any;
  endfunction

  // tb_start runs one step at time 0, so that every input is known at the
  // first clock edge
  bit tb_start;

  always @(posedge clk or posedge tb_start) begin
    if (!rst_n || !clk) begin
      drive_idle();
      last_progress = now;
    end else begin
      mon_drains();
      mon_state();
      mon_drain_take();
      mon_lookups();
      mon_mp_ops();
      mon_vicq();
      mon_loads();
      mon_device();
      mon_snoops();
      mon_fills();
      mon_amo_write();
      drive_loads();
      drive_mshr();
      drive_snoops();
      drive_store_side();
      drive_atoms_probes();
      vic_check = vic_next;
      vic_check_mshr = vic_next_mshr;
      vic_check_way = vic_next_way;
      vic_check_park = vic_next_park;
      vic_check_drop = vic_next_drop;
      vic_next = 1'b0;
      wbb_free_m1 = mshr_wbb_free;
      wb_q <= wb;
      rb_q <= rb;
      dr_offer_q <= dr_offer;
      dr_offer_v_q <= dr_offer_v;
      if (!busy()) last_progress = now;
      if (now - last_progress > WATCHDOG_CYCLES) begin
        $fatal(1,
               "watchdog: no progress for %0d cycles (loads pending %0d, drains %0d, snoops %0d)",
               WATCHDOG_CYCLES, ld_pending.size(), drq.size(), sn_offer);
      end
    end
    if (clk) now++;
  end

  // --------------------------------------------------------------------------
  // Test helpers
  // --------------------------------------------------------------------------


  // Internal events, counted to show that the random traffic reaches them
  int cover_wbb_abort;
  int cover_reserved_abort;
  int cover_tag_block;
  int cover_overtaken;
  int cover_drain_bypass;
  int cover_answer_queued;
  int cover_boost;
  int cover_split_fill;
  int cover_upgrade;

  always @(posedge clk) begin
    if (rst_n) begin
      mispred_count += int'(dp_ev_mispred[0]) + int'(dp_ev_mispred[1]);
      retry_count += int'(u_dut.u_mp.mp_retry_m1);
      cover_wbb_abort += int'(u_dut.u_mp.mp_is_fill_m2 && u_dut.u_mp.mp_victim_m2 &&
                              u_dut.u_mp.mp_vic_dirty_m2 && !u_dut.u_mp.u_m2.mp_wbb_free_m2);
      cover_reserved_abort += int'(u_dut.u_mp.mp_is_fill_m2 && u_dut.u_mp.mp_victim_m2 &&
                                   u_dut.u_mp.u_m2.mp_reserved_m2[u_dut.u_mp.u_m2.mp_vic_way_m2]);
      cover_tag_block += int'(u_dut.tag_wr_valid && lq_ld_valid_s0 != 0);
      cover_overtaken += int'(u_dut.g_pipe[0].u_ld.ld_valid_s2 && u_dut.g_pipe[0].u_ld.ld_overtaken_now_s2);
      cover_drain_bypass += int'(u_dut.u_st.drn_valid_d1 && u_dut.u_st.drn_bypass_d1);
      cover_answer_queued += int'(u_dut.u_mp.resp_count != 0);
      cover_boost += int'((u_dut.u_mp.u_sel.class_req & u_dut.u_mp.u_sel.starving) != 0 && !u_dut.u_mp.u_sel.block);
      cover_split_fill += int'(u_dut.u_mp.mp_is_fill_m2 && !u_dut.u_mp.mp_first_m2);
      cover_upgrade += int'(u_dut.u_mp.mp_is_fill_m2 && u_dut.u_mp.mp_first_m2 && !u_dut.u_mp.mp_victim_m2);
    end
  end

  function automatic line_addr_t make_line(logic [GRF_TAG_W-1:0] tag, int set);
    return {tag, 6'(set)};
  endfunction

  task automatic settle(int limit = 4000);
    longint start = now;
    while (busy()) begin
      @(negedge clk);
      if (now - start > limit) begin
        fail("test did not settle");
        return;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic load_now(logic [GRF_PA_W-1:0] addr, logic [1:0] size, bit is_signed,
                          output load_result_t result);
    load_t entry = new_load(addr, size, is_signed);
    ld_pending.push_back(entry);
    while (!ld_result.exists(entry.id)) @(negedge clk);
    result = ld_result[entry.id];
    ld_result.delete(entry.id);
  endtask

  task automatic load_forced(logic [GRF_PA_W-1:0] addr, logic [1:0] size, logic [7:0] sq_mask,
                             logic [63:0] sq_data, logic [7:0] sb_mask, logic [63:0] sb_data,
                             bit partial, bit nodata, output load_result_t result);
    load_t entry = new_load(addr, size, 1'b0);
    entry.force_fwd = 1'b1;
    entry.sq_mask = sq_mask;
    entry.sq_data = sq_data;
    entry.sb_mask = sb_mask;
    entry.sb_data = sb_data;
    entry.partial = partial;
    entry.nodata = nodata;
    ld_pending.push_back(entry);
    while (!ld_result.exists(entry.id)) @(negedge clk);
    result = ld_result[entry.id];
    ld_result.delete(entry.id);
  endtask

  task automatic drain_now(line_addr_t line, logic [63:0] mask, line_data_t data, bit ooo,
                           output bit ok);
    drain_t entry;
    entry.id   = dr_next_id;
    dr_next_id = (dr_next_id + 1) % GRF_SB_ENTRIES;
    entry.line = line;
    entry.way  = model.way_of.exists(line) ? model.way_of[line] : 0;
    entry.mask = mask;
    entry.data = data;
    entry.ooo  = ooo;
    dr_result.delete(entry.id);
    drq.push_back(entry);
    while (!dr_result.exists(entry.id)) @(negedge clk);
    ok = dr_result[entry.id];
  endtask

  function automatic int drain_queue(line_addr_t line, int way, logic [63:0] mask, line_data_t data,
                                     bit chain);
    drain_t entry;
    entry.id    = dr_next_id;
    dr_next_id  = (dr_next_id + 1) % GRF_SB_ENTRIES;
    entry.line  = line;
    entry.way   = way;
    entry.mask  = mask;
    entry.data  = data;
    entry.ooo   = 1'b0;
    entry.chain = chain;
    entry.grant = 1'b0;
    dr_result.delete(entry.id);
    dr_lost_result.delete(entry.id);
    drq.push_back(entry);
    return entry.id;
  endfunction

  task automatic install(line_addr_t line, logic [1:0] state);
    load_result_t result;
    bit           ok;
    ms_grant_force = (state == GRF_MESI_S) ? GRF_MESI_S : GRF_MESI_E;
    load_now({line, 6'd0}, GRF_SIZE_D, 1'b0, result);
    ms_grant_force = -1;
    check(model.state_of(line) == ((state == GRF_MESI_S) ? GRF_MESI_S : GRF_MESI_E), $sformatf(
          "install of line %h", line));
    if (state == GRF_MESI_M) begin
      drain_now(line, 64'h0000_0000_0000_0F00, rng.line(), 1'b0, ok);
      check(ok && model.state_of(line) == GRF_MESI_M, "drain to make a line dirty");
    end
  endtask

  task automatic snoop_now(line_addr_t line, bit is_unique, output logic [2:0] resp);
    sn_last_resp.delete(line);
    sn_pending.push_back('{line: line, is_unique: is_unique});
    while (!sn_last_resp.exists(line)) @(negedge clk);
    resp = sn_last_resp[line];
  endtask

  task automatic amo_now(logic [GRF_PA_W-1:0] addr, logic [1:0] size, int kind,
                         logic [63:0] operand, output logic [63:0] old);
    at_pending.push_back('{addr: addr, size: size, kind: kind, operand: operand, oldest: 1'b1,
                         sc_pass: 1'b1});
    while (at_pending.size() > 0 || at_busy) @(negedge clk);
    old = at_last_old;
  endtask

  task automatic probe_now(bit is_pf, line_addr_t line);
    pr_pending.push_back('{is_pf: is_pf, line: line, idx: 3, oldest: 1'b1});
    while (pr_pending.size() > 0 || pf_busy || prb_busy) @(negedge clk);
  endtask

  function automatic logic [63:0] mem_dword(line_addr_t line, int dword);
    return model.present(line) ? model.data[line][dword*64+:64] : mem_read(line) [dword*64+:64];
  endfunction

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------

  line_addr_t line_a;
  line_addr_t line_b;

  task automatic test_fill_and_latency();
    load_result_t result;
    line_a = make_line(32'h0001_2345, 5);
    load_now({line_a, 6'h08}, GRF_SIZE_D, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE && result.data == mem_read(line_a
          ) [64+:64] && result.tries >= 1, "first load of a line misses, then hits");

    // Load-to-use of a predicted hit, from banks gated after the idle time
    repeat (GRF_IDLE_GATE_CYCLES + 8) @(negedge clk);
    check(dp_bank_gated == '1, "idle banks are gated");
    load_now({line_a, 6'h08}, GRF_SIZE_D, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE && result.tries == 0, "predicted hit completes at once");
    check(result.finished - result.issued + 1 == 4, $sformatf(
          "load-to-use %0d cycles", result.finished - result.issued + 1));
    $display("FIGURE load_to_use_cycles %0d", result.finished - result.issued + 1);

    // Signed and unsigned sizes at every offset of a dword
    for (int offset = 0; offset < 8; offset++) begin
      for (int size = 0; size < 4; size++) begin
        if (crosses_dword(3'(offset), 2'(size))) continue;
        load_now({line_a, 3'd2, 3'(offset)}, 2'(size), offset[0], result);
        check(result.kind == GRF_LDRES_DONE && result.data == load_value(
              mem_read(line_a) [128+:64], 3'(offset), 2'(size), offset[0]), $sformatf(
              "aligned value, offset %0d size %0d", offset, size));
      end
    end
    load_now({line_a, 6'h0D}, GRF_SIZE_W, 1'b0, result);
    check(result.kind == GRF_LDRES_FAULT, "dword-crossing load faults");
    settle();
  endtask

  task automatic test_load_throughput();
    int           count = 200;
    int           first_id = ld_next_id;
    int           reads_before = way_reads;
    longint       first;
    longint       last;
    int           replays = 0;
    load_result_t result;
    load_t        entry;

    for (int index = 0; index < count; index++) begin
      entry = new_load({line_a, 3'(index % 8), 3'd0}, GRF_SIZE_D, 1'b0);
      ld_pending.push_back(entry);
    end
    settle();
    first = 64'h7FFF_FFFF;
    last  = 0;
    for (int index = 0; index < count; index++) begin
      int id = (first_id + index) % 256;
      check(ld_result.exists(id), "throughput load finished");
      if (!ld_result.exists(id)) continue;
      if (ld_result[id].issued < first) first = ld_result[id].issued;
      if (ld_result[id].finished > last) last = ld_result[id].finished;
      replays += ld_result[id].tries;
      ld_result.delete(id);
    end
    check(replays == 0, "hits to different banks never replay");
    check(way_reads - reads_before == count, "one way read per hit");
    $display("FIGURE loads_per_cycle %0.2f", real'(count) / real'(last - 3 - first + 1));
    check(real'(count) / real'(last - 3 - first + 1) >= 1.95, "two loads per cycle");

    // Two loads of one dword share one read
    reads_before = way_reads;
    for (int index = 0; index < 20; index++) begin
      entry = new_load({line_a, 3'd4, 3'd0}, GRF_SIZE_D, 1'b0);
      ld_pending.push_back(entry);
    end
    settle();
    check(way_reads - reads_before == 10, $sformatf(
          "shared reads: %0d for 20 loads", way_reads - reads_before));
    ld_result.delete();

    // Same bank, other row: one of the pair loses the bank and replays
    line_b = make_line(32'h0005_4321, 9);
    load_now({line_b, 6'h18}, GRF_SIZE_D, 1'b0, result);
    reads_before = ld_replays[GRF_RPL_BANK];
    ld_pending.push_back(new_load({line_a, 6'h18}, GRF_SIZE_D, 1'b0));
    ld_pending.push_back(new_load({line_b, 6'h18}, GRF_SIZE_D, 1'b0));
    settle();
    check(ld_replays[GRF_RPL_BANK] == reads_before + 1, "bank conflict replays the second load");
    ld_result.delete();
  endtask

  task automatic test_drain_throughput();
    line_addr_t   lines                   [4];
    int           count = 64;
    longint       first;
    longint       last;
    int           ok_before = dr_ok_count;
    load_result_t result;

    for (int index = 0; index < 4; index++) begin
      lines[index] = make_line(32'h0000_0700 + index, 20 + index);
      install(lines[index], GRF_MESI_E);
    end
    dr_take_log.delete();
    for (int index = 0; index < count; index++) begin
      drain_t entry;
      int     size = index % 3;
      int     offset = 16 + ((index * (1 << size)) % 8);
      entry.id   = dr_next_id;
      dr_next_id = (dr_next_id + 1) % GRF_SB_ENTRIES;
      entry.line = lines[index%4];
      entry.way  = model.way_of[entry.line];
      entry.mask = ((64'h1 << (1 << size)) - 1) << offset;
      entry.data = rng.line();
      entry.ooo  = 1'b0;
      drq.push_back(entry);
    end
    settle();
    first = dr_take_log[0];
    last  = dr_take_log[dr_take_log.size()-1];
    check(dr_ok_count - ok_before == count, "every owned drain writes");
    $display("FIGURE drains_per_cycle %0.2f", real'(count) / real'(last - first + 1));
    check(last - first + 1 == count, "one sub-dword drain per cycle into one bank");
    for (int index = 0; index < 4; index++) begin
      load_now({lines[index], 6'h10}, GRF_SIZE_D, 1'b0, result);
      check(result.kind == GRF_LDRES_DONE && result.data == model.data[lines[index]][128+:64],
            "drained bytes read back");
    end
  endtask

  task automatic test_snoops();
    line_addr_t         lines    [8];
    logic         [2:0] resp;
    load_result_t       result;
    int                 set = 33;

    for (int index = 0; index < 4; index++)
      lines[index] = make_line(32'h0000_0900 + index, 40 + index);
    install(lines[0], GRF_MESI_S);
    install(lines[1], GRF_MESI_E);
    install(lines[2], GRF_MESI_M);
    install(lines[3], GRF_MESI_M);
    snoop_now(lines[0], 1'b0, resp);
    check(resp == GRF_SNPRESP_S, "SnpShared of an S line");
    snoop_now(lines[0], 1'b1, resp);
    check(resp == GRF_SNPRESP_I, "SnpUnique of an S line");
    snoop_now(lines[1], 1'b0, resp);
    check(resp == GRF_SNPRESP_S, "SnpShared of an E line");
    snoop_now(lines[2], 1'b0, resp);
    check(resp == GRF_SNPRESP_S_D, "SnpShared of an M line");
    snoop_now(lines[3], 1'b1, resp);
    check(resp == GRF_SNPRESP_I_D, "SnpUnique of an M line");
    snoop_now(make_line(32'h0000_0999, 40), 1'b1, resp);
    check(resp == GRF_SNPRESP_I, "snoop of an absent line");
    load_now({lines[3], 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(result.tries >= 1 && result.data == memory[lines[3]][0+:64],
          "line refetched after SnpUnique");

    // Dirty victims: a full set of M lines and one more miss
    for (int way = 0; way < GRF_WAYS; way++)
      install(make_line(32'h0000_0A00 + way, set), GRF_MESI_M);
    hold_wb = 1;
    load_now({make_line(32'h0000_0AFF, set), 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(wb[0].valid && wb[0].phase == 0, "dirty victim queued for write-back");
    snoop_now(wb[0].line, 1'b1, resp);
    check(resp == GRF_SNPRESP_I_D, "snoop of a queued write-back returns its data");
    load_now({make_line(32'h0000_0AFE, set), 6'h00}, GRF_SIZE_D, 1'b0, result);
    for (int index = 0; index < WBB_STUB_ENTRIES; index++) if (wb[index].valid) wb[index].phase = 1;
    snoop_now(wb[0].valid ? wb[0].line : wb[1].line, 1'b0, resp);
    check(resp == GRF_SNPRESP_I_WB, "snoop of a sent write-back");
    hold_wb = 0;
    settle();
    load_now({make_line(32'h0000_0A00, set), 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE, "evicted dirty line read back from memory");
  endtask

  task automatic test_atomics();
    line_addr_t line = make_line(32'h0000_0B00, 50);
    line_addr_t far = make_line(32'h0000_0B01, 51);
    logic [63:0] old;
    logic [63:0] earlier;
    load_result_t result;

    install(line, GRF_MESI_E);
    earlier = model.data[line][3*64+:64];
    amo_now({line, 6'h18}, GRF_SIZE_D, ATOM_ADD, 64'd5, old);
    check(at_last_status == 0 && old == earlier, "AMO add returns the old value");
    load_now({line, 6'h18}, GRF_SIZE_D, 1'b0, result);
    check(result.data == earlier + 64'd5 && model.state_of(line) == GRF_MESI_M, "AMO add written");
    amo_now({line, 6'h24}, GRF_SIZE_W, ATOM_SWAP, 64'h0000_0000_8000_0001, old);
    load_now({line, 6'h24}, GRF_SIZE_W, 1'b1, result);
    check(result.data == 64'hFFFF_FFFF_8000_0001, "AMO swap of a word");
    amo_now({line, 6'h10}, GRF_SIZE_D, ATOM_LR, 64'd0, old);
    check(at_last_status == 0 && old == model.data[line][2*64+:64], "LR reads the dword");
    amo_now({far, 6'h08}, GRF_SIZE_D, ATOM_ADD, 64'd1, old);
    check(at_last_status == 0 && model.owned(far), "AMO on an absent line misses, then completes");
    amo_now({far, 6'h0A}, GRF_SIZE_W, ATOM_ADD, 64'd1, old);
    check(at_last_status == 3, "misaligned AMO faults");
    install(make_line(32'h0000_0B02, 52), GRF_MESI_S);
    amo_now({make_line(32'h0000_0B02, 52), 6'h00}, GRF_SIZE_D, ATOM_ADD, 64'd1, old);
    check(at_last_status == 0 && model.state_of(make_line(32'h0000_0B02, 52)) == GRF_MESI_M,
          "AMO on a shared line upgrades it in place");

    // SC: written when owned; without ownership it fails at once and asks
    // for no MSHR, whether the line is shared or absent
    amo_now({line, 6'h30}, GRF_SIZE_D, ATOM_SC, 64'h5C5C_0000_1234_5678, old);
    load_now({line, 6'h30}, GRF_SIZE_D, 1'b0, result);
    check(at_last_status == 0 && result.data == 64'h5C5C_0000_1234_5678, "SC to an owned line");
    install(make_line(32'h0000_0B03, 53), GRF_MESI_S);
    earlier = model.data[make_line(32'h0000_0B03, 53)][0+:64];
    amo_now({make_line(32'h0000_0B03, 53), 6'h00}, GRF_SIZE_D, ATOM_SC, 64'd7, old);
    check(at_last_status == 2 && mshr_of(make_line(32'h0000_0B03, 53)) < 0 && model.state_of(
          make_line(32'h0000_0B03, 53)) == GRF_MESI_S, "SC to a shared line fails without an MSHR");
    load_now({make_line(32'h0000_0B03, 53), 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(result.data == earlier, "failed SC leaves the line");
    amo_now({make_line(32'h0000_0B04, 54), 6'h08}, GRF_SIZE_W, ATOM_SC, 64'd9, old);
    check(at_last_status == 2 && mshr_of(make_line(32'h0000_0B04, 54)) < 0 && !model.present(
          make_line(32'h0000_0B04, 54)), "SC to an absent line fails without an MSHR");
    amo_now({make_line(32'h0000_0B04, 54), 6'h08}, GRF_SIZE_W, ATOM_LR, 64'd0, old);
    check(at_last_status == 0 && model.owned(make_line(32'h0000_0B04, 54)),
          "LR to an absent line still misses and completes");
  endtask

  // Chained drains behind a cancelled drain
  task automatic test_drain_chain();
    line_addr_t          line_x = make_line(32'h0000_1200, 25);
    line_addr_t          line_y = make_line(32'h0000_1201, 26);
    int                  cancels = dr_chain_cancel_count;
    int                  first;
    int                  second;
    int                  third;
    logic         [63:0] kept;
    load_result_t        result;

    install(line_x, GRF_MESI_E);
    install(line_y, GRF_MESI_E);
    kept   = model.data[line_y][0+:64];

    // X through a way that holds nothing: cancelled as lost. The chained
    // drain of Y right behind it is cancelled with its line still owned.
    // The next chained drain is held back by the SB until the cancellations
    // have been reported, and then written.
    first  = drain_queue(line_x, (model.way_of[line_x] + 1) % GRF_WAYS, 64'hFF, rng.line(), 1'b0);
    second = drain_queue(line_y, model.way_of[line_y], 64'hFF, rng.line(), 1'b1);
    third  = drain_queue(line_y, model.way_of[line_y], 64'hFF00, rng.line(), 1'b1);
    settle();
    check(dr_result.exists(first) && !dr_result[first] && dr_lost_result[first],
          "drain through an empty way is lost");
    check(dr_result.exists(second) && !dr_result[second] && !dr_lost_result[second],
          "chained drain behind a cancelled drain is cancelled, not lost");
    check(dr_result.exists(third) && dr_result[third], "later chained drain is written");
    check(dr_chain_cancel_count == cancels + 1, "one chained cancellation");
    load_now({line_y, 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE && result.data == kept,
          "cancelled chained drain wrote nothing");

    // Behind a written drain a chained drain is written too
    first  = drain_queue(line_x, model.way_of[line_x], 64'hFF, rng.line(), 1'b0);
    second = drain_queue(line_y, model.way_of[line_y], 64'hFF, rng.line(), 1'b1);
    settle();
    check(dr_result[first] && dr_result[second], "chained drain behind a written drain");
    check(dr_chain_cancel_count == cancels + 1, "no chained cancellation behind a write");
  endtask

  task automatic test_interlocks();
    line_addr_t       line_p = make_line(32'h0000_0C00, 12);
    line_addr_t       line_q = make_line(32'h0000_0C01, 13);
    line_addr_t       line_r = make_line(32'h0000_0C02, 14);
    logic       [2:0] resp;
    bit               ok;
    int               parks = park_count;

    // Out-of-order drain makes an entry, so the snoop parks and sees the write
    install(line_p, GRF_MESI_E);
    dr_grant_force = 1'b1;
    drain_now(line_p, 64'hFF, rng.line(), 1'b1, ok);
    dr_grant_force = 1'b0;
    check(ok && rrb_of(line_p) >= 0, "out-of-order drain made an RRB entry");
    rrb_force_park = 1;
    snoop_now(line_p, 1'b1, resp);
    rrb_force_park = 0;
    check(park_count == parks + 1 && resp == GRF_SNPRESP_I_D, "snoop parked behind the drain");

    // A downgrade passes a load-only entry, an invalidation parks
    install(line_q, GRF_MESI_E);
    void'(rrb_add(line_q, model.way_of[line_q], 1'b0));
    rrb_force_park = 1;
    snoop_now(line_q, 1'b0, resp);
    check(park_count == parks + 1 && resp == GRF_SNPRESP_S, "SnpShared passes a load entry");
    snoop_now(line_q, 1'b1, resp);
    check(park_count == parks + 2 && resp == GRF_SNPRESP_I, "SnpUnique parks on a load entry");
    rrb_force_park = 0;

    // In-order drains streaming into a line while it is snooped
    for (int round = 0; round < 6; round++) begin
      install(line_r, GRF_MESI_M);
      for (int index = 0; index < 12; index++) begin
        drain_t entry;
        entry.id   = dr_next_id;
        dr_next_id = (dr_next_id + 1) % GRF_SB_ENTRIES;
        entry.line = line_r;
        entry.way  = model.way_of[line_r];
        entry.mask = 64'hFF << (8 * (index % 8));
        entry.data = rng.line();
        entry.ooo  = 1'b0;
        drq.push_back(entry);
      end
      repeat (round) @(negedge clk);
      snoop_now(line_r, 1'b1, resp);
      settle();
    end
    check(retry_count > 0, "a snoop met an in-order drain in d1 and went around");
  endtask

  task automatic test_forwarding();
    line_addr_t          line = make_line(32'h0000_0D00, 30);
    line_addr_t          gone = make_line(32'h0000_0D01, 31);
    load_result_t        result;
    logic         [63:0] cache;
    int                  misses;

    install(line, GRF_MESI_E);
    cache = model.data[line][0+:64];
    load_forced({line, 6'h00}, GRF_SIZE_D, 8'h0F, 64'h1111_1111_1111_1111, 8'h3C,
                64'h2222_2222_2222_2222, 1'b0, 1'b0, result);
    check(result.data == {cache[63:48], 16'h2222, 32'h1111_1111}, "SQ over SB over cache");
    check(result.hit && result.way == model.way_of[line], "merged load flags its line and way");
    load_forced({line, 6'h08}, GRF_SIZE_W, 8'h0F, 64'h3333_3333, 8'h00, '0, 1'b0, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE && result.hit && result.way == model.way_of[line],
          "fully forwarded load of a present line flags its line and way");
    load_forced({line, 6'h00}, GRF_SIZE_W, 8'h03, '0, 8'h00, '0, 1'b1, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE && result.tries == 1, "partial overlap replays once");
    load_forced({line, 6'h00}, GRF_SIZE_W, 8'h0F, '0, 8'h00, '0, 1'b0, 1'b1, result);
    check(result.kind == GRF_LDRES_DONE && result.tries == 1, "store without data replays once");
    misses = ld_replays[GRF_RPL_FILL];
    load_forced({gone, 6'h04}, GRF_SIZE_W, 8'hF0, 64'hABCD_EF01_0000_0000, 8'h00, '0, 1'b0, 1'b0,
                result);
    check(
        result.kind == GRF_LDRES_DONE && result.tries == 0 && result.data == 64'hABCD_EF01 &&
          ld_replays[GRF_RPL_FILL] == misses && mshr_of(
        gone) < 0, "fully forwarded load of an absent line needs no MSHR");
    check(!result.hit, "fully forwarded load of an absent line flags no hit");

    // Fully forwarded loads racing a SnpUnique of their line: the flag is
    // checked against the broadcasts seen in finish_load
    for (int delay = 0; delay < 8; delay++) begin
      load_t entry;
      install(line, GRF_MESI_E);
      sn_pending.push_back('{line: line, is_unique: 1'b1});
      repeat (delay) @(negedge clk);
      entry = new_load({line, 6'h10}, GRF_SIZE_D, 1'b0);
      entry.force_fwd = 1'b1;
      entry.sq_mask = 8'hFF;
      entry.sq_data = 64'h0F0F_0F0F_0F0F_0F0F;
      ld_pending.push_back(entry);
      while (!ld_result.exists(entry.id)) @(negedge clk);
      ld_result.delete(entry.id);
      settle();
    end
    check(ld_fwd_raced > 0, "a forwarded load met the loss of its line in the pipe");
  endtask

  task automatic test_lookups_probes();
    line_addr_t lines            [4];
    int         hints = lk_count;
    for (int index = 0; index < 3; index++)
      lines[index] = make_line(32'h0000_0E00 + index, 60 + index);
    lines[3] = make_line(32'h0000_0E03, 63);
    install(lines[0], GRF_MESI_S);
    install(lines[1], GRF_MESI_E);
    install(lines[2], GRF_MESI_M);
    for (int index = 0; index < 4; index++) begin
      lk_pending.push_back('{line: lines[index], idx: index, ssn: index});
    end
    settle();
    check(lk_count == hints + 4, "four hints");
    probe_now(1'b1, lines[1]);
    check(!pr_last_issued, "prefetch of a present line is dropped");
    probe_now(1'b1, make_line(32'h0000_0E04, 60));
    check(pr_last_issued, "prefetch of an absent line is issued");
    probe_now(1'b0, lines[2]);
    check(pr_last_owned, "ownership probe of an M line");
    install(make_line(32'h0000_0E05, 61), GRF_MESI_S);
    probe_now(1'b0, make_line(32'h0000_0E05, 61));
    check(!pr_last_owned, "ownership probe of an S line asks for ownership");
    settle();
    check(model.owned(make_line(32'h0000_0E05, 61)), "ownership probe brought the line in E or M");
  endtask

  task automatic test_way_prediction();
    line_addr_t   first = make_line(32'h0000_0001, 44);
    line_addr_t   second = make_line(32'h0000_0100, 44);
    load_result_t result;
    int           earlier;

    install(first, GRF_MESI_E);
    install(second, GRF_MESI_E);
    earlier = mispred_count;
    load_now({second, 6'h00}, GRF_SIZE_D, 1'b0, result);
    load_now({first, 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(mispred_count == earlier + 1, "aliased hashes mispredict once");

    regs_en_waypred = 1'b0;
    load_now({first, 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE && result.tries == 1, "no prediction: replay with the way");
    regs_en_waypred = 1'b1;
    load_now({first, 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(result.tries == 0, "prediction back on");
  endtask

  task automatic test_split_fill_and_device();
    line_addr_t   line = make_line(32'h0000_0F00, 3);
    load_result_t result;
    int           aborts;
    int           earlier = dev_count;
    ms_lat_min = 20;
    ms_lat_max = 20;
    ld_pending.push_back(new_load({line, 6'h00}, GRF_SIZE_D, 1'b0));
    repeat (12) @(negedge clk);
    for (int index = 0; index < GRF_MSHR_ENTRIES; index++) begin
      if (ms[index].valid && ms[index].line == line)
        ms[index].beat_at[1] = ms[index].beat_at[0] + 60;
    end
    aborts = cover_reserved_abort;
    for (int wait_cycle = 0; wait_cycle < 40 && vic_force_way < 0; wait_cycle++) begin
      for (int index = 0; index < GRF_MSHR_ENTRIES; index++) begin
        if (ms[index].valid && ms[index].line == line) vic_force_way = ms[index].fill_way;
      end
      if (vic_force_way < 0) @(negedge clk);
    end
    check(vic_force_way >= 0, "first pass of a split fill has its way");
    ms_lat_min = 3;
    ms_lat_max = 5;
    ld_pending.push_back(new_load({make_line(32'h0000_0F01, 3), 6'h00}, GRF_SIZE_D, 1'b0));
    load_now({line, 6'h28}, GRF_SIZE_D, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE && result.tries >= 1, "load of the second beat waits");
    settle();
    check(cover_reserved_abort > aborts, "a victim on a way held by a fill in progress aborts");
    ms_lat_min = 2;
    ms_lat_max = 12;
    settle();
    ld_result.delete();

    dev_offer_v = 1'b1;
    dev_data = 64'hD00D_F00D_1234_5678;
    dev_rob = 8'h77;
    dev_idx = 5'd9;
    repeat (4) @(negedge clk);
    check(dev_count == earlier + 1 && !dev_offer_v, "device load data on port 1");
  endtask

  // Drains streaming into a line that a fill evicts
  task automatic test_drain_eviction();
    int           set = 17;
    int           lost = dr_lost_count;
    line_addr_t   target = make_line(32'h0000_1100, set);
    load_result_t result;
    for (int way = 0; way < GRF_WAYS; way++)
      install(make_line(32'h0000_1100 + way, set), GRF_MESI_E);
    for (int index = 0; index < 64; index++) begin
      drain_t entry;
      entry.id   = dr_next_id;
      dr_next_id = (dr_next_id + 1) % GRF_SB_ENTRIES;
      entry.line = target;
      entry.way  = model.way_of[target];
      entry.mask = 64'h1 << index;
      entry.data = rng.line();
      entry.ooo  = 1'b0;
      drq.push_back(entry);
    end
    repeat (4) @(negedge clk);
    vic_force_way = model.way_of[target];
    load_now({make_line(32'h0000_11FF, set), 6'h00}, GRF_SIZE_D, 1'b0, result);
    vic_force_way = -1;
    settle();
    check(dr_lost_count > lost && !model.present(target),
          "drains behind an eviction are cancelled");
    load_now({target, 6'h00}, GRF_SIZE_D, 1'b0, result);
    check(result.kind == GRF_LDRES_DONE && result.data == memory[target][0+:64],
          "written bytes went out with the dirty victim");
  endtask

  // A stream of snoops must not starve a probe
  task automatic test_starvation();
    int answered = sn_answered;
    for (int index = 0; index < 48; index++) begin
      sn_pending.push_back('{line: make_line(32'h0000_1200 + index, index % GRF_SETS),
                           is_unique: 1'b1});
    end
    repeat (3) @(negedge clk);
    pr_pending.push_back('{is_pf: 1'b1, line: make_line(32'h0000_12FF, 1), idx: 0, oldest: 1'b0
                         });
    while (pr_pending.size() > 0 || pf_busy) @(negedge clk);
    check(sn_answered - answered < 40, $sformatf(
          "probe waited for %0d snoops", sn_answered - answered));
    settle();
  endtask

  // A load issued in the first cycle after reset
  task automatic test_reset_first_cycle();
    load_result_t result;
    load_t        entry;
    line_addr_t   line = make_line(32'h0000_1300, 2);
    @(negedge clk);
    rst_n = 1'b0;
    clear_env();
    repeat (3) @(negedge clk);
    entry = new_load({line, 6'h10}, GRF_SIZE_D, 1'b0);
    entry.ready = 0;
    ld_pending.push_back(entry);
    rst_n = 1'b1;
    @(negedge clk);
    @(negedge clk);
    check(ld_slot_v[0][int'((now-1)%SLOTS)] || ld_slot_v[0][int'((now-2)%SLOTS)],
          "load issued in the first cycle after reset");
    while (!ld_result.exists(entry.id)) @(negedge clk);
    result = ld_result[entry.id];
    ld_result.delete(entry.id);
    check(result.kind == GRF_LDRES_DONE && result.data == mem_read(line) [128+:64],
          "load from the first cycle after reset");
  endtask

  // Data-way reads per load over 32 KiB on eight pages placed at random
  localparam int PLACEMENTS = 4;

  task automatic test_way_reads();
    logic [GRF_TAG_W-1:0] pages[GRF_WAYS];
    int    loads[3] = '{0, 0, 0};
    int    reads[3] = '{0, 0, 0};
    int    load_start;
    int    read_start;
    int    aliased = 0;
    real   ratio[3];
    real   average;
    string names[3] = '{"strided", "chase", "random"};
    load_result_t result;

    for (int placement = 0; placement < PLACEMENTS; placement++) begin
      do_reset();
      for (int page = 0; page < GRF_WAYS; page++) begin
        pages[page] = GRF_TAG_W'(rng.next());
        for (int other = 0; other < page; other++) begin
          if (pages[other] == pages[page]) pages[page]++;
          if (fold(pages[other]) == fold(pages[page])) aliased++;
        end
      end
      ms_lat_min = 2;
      ms_lat_max = 4;
      for (int page = 0; page < GRF_WAYS; page++) begin
        for (int set = 0; set < GRF_SETS; set++) begin
          ld_pending.push_back(new_load({make_line(pages[page], set), 6'h00}, GRF_SIZE_D, 1'b0));
        end
        settle(20000);
      end
      ld_result.delete();
      for (int pattern = 0; pattern < 3; pattern++) begin
        load_start = ld_cache_done;
        read_start = way_reads;
        for (int step = 0; step < GRF_SETS * GRF_WAYS; step++) begin
          logic [GRF_PA_W-1:0] addr;
          case (pattern)
            0:
            addr = {
              make_line(pages[(step*2/GRF_SETS)%GRF_WAYS], (step * 2) % GRF_SETS),
              6'(8 * (step % 8))
            };
            1:
            addr = {
              make_line(pages[rng.below(GRF_WAYS)], rng.below(GRF_SETS)), 6'(8 * rng.below(8))
            };
            default:
            addr = {
              make_line(pages[rng.below(GRF_WAYS)], rng.below(GRF_SETS)), 6'(rng.below(64) & 6'h38)
            };
          endcase
          if (pattern == 1) begin
            load_now(addr, GRF_SIZE_D, 1'b0, result);
          end else begin
            ld_pending.push_back(new_load(addr, GRF_SIZE_D, 1'b0));
            if (ld_pending.size() > 8) @(negedge clk);
          end
        end
        settle();
        ld_result.delete();
        loads[pattern] += ld_cache_done - load_start;
        reads[pattern] += way_reads - read_start;
      end
    end
    average = 0.0;
    for (int pattern = 0; pattern < 3; pattern++) begin
      ratio[pattern] = real'(reads[pattern]) / real'(loads[pattern]);
      average += ratio[pattern] / 3.0;
      $display("FIGURE way_reads_per_load_%s %0.3f", names[pattern], ratio[pattern]);
    end
    $display("FIGURE way_reads_per_load %0.3f (%0d placements, %0d aliased page pairs)", average,
             PLACEMENTS, aliased);
    check(average <= 1.25, "data-way reads per load at most 1.25");
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  task automatic test_random(int cycles, bit with_reset);
    pool.delete();
    for (int set = 0; set < 3; set++) begin
      for (int way = 0; way < GRF_WAYS + 2; way++)
      pool.push_back(make_line(32'h0010_0000 + way, 8 + set));
    end
    for (int index = 0; index < 10; index++)
      pool.push_back(make_line(32'h0020_0000 + index, rng.below(GRF_SETS)));
    load_rate = 60;
    fwd_rate = 15;
    snoop_rate = 6;
    drain_rate = 40;
    lookup_rate = 20;
    atom_rate = 4;
    probe_rate = 5;
    device_rate = 3;
    rrb_rate = 3;
    ready_rate = 75;
    dr_chain_rate = 50;
    ms_lat_min = 2;
    ms_lat_max = 25;
    random_mode = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (with_reset && cycle == cycles / 2) begin
        do_reset();
        wb_delay = 60;
      end
      if (ld_result.size() > 64) ld_result.delete();
    end
    random_mode = 1'b0;
    dr_chain_rate = 0;
    wb_delay = 20;
    settle(8000);
    ld_result.delete();
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    clear_env();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    int random_cycles;
    seed = 1;
    random_cycles = 6000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", random_cycles));
    rng = new(longint'(seed));
    model = new();
    now = 0;
    errors = 0;
    ms_grant_force = -1;
    vic_force_way = -1;
    wb_delay = 20;
    ms_lat_min = 2;
    ms_lat_max = 12;
    ld_next_id = 0;
    dr_chain_rate = 0;
    dr_chain_cancel_count = 0;
    at_sc_fail_count = 0;
    ld_fwd_hit = 0;
    ld_fwd_miss = 0;
    ld_fwd_raced = 0;
    regs_en_waypred = 1'b1;
    regs_en_clkgate = 1'b1;
    random_mode = 1'b0;
    rst_n = 1'b0;
    clear_env();
    tb_start = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_fill_and_latency();
    test_load_throughput();
    test_drain_throughput();
    test_snoops();
    test_atomics();
    test_interlocks();
    test_drain_chain();
    test_forwarding();
    test_lookups_probes();
    test_way_prediction();
    test_split_fill_and_device();
    test_drain_eviction();
    test_starvation();
    test_reset_first_cycle();
    test_random(random_cycles, 1'b1);
    test_way_reads();

    $display(
        "summary: %0d checks, loads %0d (cache %0d), drains ok %0d lost %0d, snoops %0d parked %0d, retries %0d",
        checks, ld_done_count, ld_cache_done, dr_ok_count, dr_lost_count, sn_answered, park_count,
        retry_count);
    $display(
        "summary: replays bank %0d way %0d partial %0d stdata %0d full %0d fill %0d hazard %0d",
        ld_replays[GRF_RPL_BANK], ld_replays[GRF_RPL_WAY], ld_replays[GRF_RPL_PARTIAL],
        ld_replays[GRF_RPL_STDATA], ld_replays[GRF_RPL_MSHR_FULL], ld_replays[GRF_RPL_FILL],
        ld_replays[GRF_RPL_HAZARD]);
    $display(
        "summary: snoop answers I %0d S %0d I_D %0d S_D %0d I_WB %0d, AMOs %0d, probes %0d, device %0d",
        sn_resp_count[0], sn_resp_count[1], sn_resp_count[2], sn_resp_count[3], sn_resp_count[4],
        at_done_count, pr_done_count, dev_count);
    $display(
        "summary: events wbb-abort %0d reserved-abort %0d tag-block %0d overtaken %0d drain-bypass %0d answer-queued %0d boost %0d split-fill %0d upgrade %0d",
        cover_wbb_abort, cover_reserved_abort, cover_tag_block, cover_overtaken,
        cover_drain_bypass, cover_answer_queued, cover_boost, cover_split_fill, cover_upgrade);
    $display(
        "summary: chained cancels %0d, failed SCs %0d, forwarded loads hit %0d miss %0d raced %0d",
        dr_chain_cancel_count, at_sc_fail_count, ld_fwd_hit, ld_fwd_miss, ld_fwd_raced);
    check(dr_chain_cancel_count > 0 && at_sc_fail_count > 2 && ld_fwd_hit > 0 && ld_fwd_miss > 0,
          "chained cancels, failed SCs and forwarded hits and misses all reached");
    check(lk_deferred > 0, "a lookup miss deferred to an SB probe");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

endmodule
