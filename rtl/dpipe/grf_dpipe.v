// ============================================================================
// grf_dpipe.v : load, store and maintenance pipes with the arrays
// ============================================================================

module grf_dpipe (
    clk,
    rst_n,
    regs_en_waypred,
    regs_en_clkgate,
    core_flush_valid,
    core_flush_rob,
    lq_ld_valid_s0,
    lq_ld_idx_s0,
    lq_ld_rob_s0,
    lq_ld_addr_s0,
    lq_ld_size_s0,
    lq_ld_signed_s0,
    lq_ld_ptr_s0,
    lq_ld_way_known_s0,
    lq_ld_way_s0,
    lq_ld_oldest_s0,
    dp_ld_res_valid_s3,
    dp_ld_res_idx_s3,
    dp_ld_res_kind_s3,
    dp_ld_res_cause_s3,
    dp_ld_res_exc_s3,
    dp_ld_res_way_s3,
    dp_ld_res_hit_s3,
    dp_ld_res_mshr_s3,
    dp_ld_res_sq_idx_s3,
    dp_ld_res_fwd_s3,
    dp_ld_res_fwd_ssn_s3,
    dp_pf_train_valid_s3,
    dp_pf_train_addr_s3,
    dp_pf_train_miss_s3,
    lsu_ld_data_valid,
    lsu_ld_data_rob,
    lsu_ld_data_lq_idx,
    lsu_ld_data,
    dp_fwd_valid_s1,
    dp_fwd_dw_addr_s1,
    dp_fwd_mask_s1,
    dp_fwd_ptr_s1,
    sq_fwd_mask_s2,
    sq_fwd_data_s2,
    sq_fwd_partial_s2,
    sq_fwd_nodata_s2,
    sq_fwd_wait_idx_s2,
    sq_fwd_ssn_s2,
    sb_fwd_mask_s2,
    sb_fwd_data_s2,
    sq_lkp_valid_t0,
    sq_lkp_idx_t0,
    sq_lkp_line_t0,
    sq_lkp_ssn_t0,
    dp_lkp_ready_t0,
    dp_hint_valid_t2,
    dp_hint_idx_t2,
    dp_hint_hit_t2,
    dp_hint_way_t2,
    dp_hint_owned_t2,
    sb_drn_valid_d0,
    sb_drn_idx_d0,
    sb_drn_line_d0,
    sb_drn_way_d0,
    sb_drn_data_d0,
    sb_drn_mask_d0,
    sb_drn_chain_d0,
    sb_rrb_valid_d0,
    rrb_sb_grant_d0,
    dp_drn_ready_d0,
    dp_drn_done_valid_d2,
    dp_drn_done_idx_d2,
    dp_drn_done_ok_d2,
    dp_drn_done_lost_d2,
    dp_snp_line_valid_m1,
    dp_snp_line_m1,
    dp_snp_unique_m1,
    dp_snp_line_valid_m2,
    dp_snp_line_m2,
    rrb_snp_park_m1,
    rrb_snp_idx_m1,
    dp_park_valid_m1,
    dp_park_idx_m1,
    dp_park_snp_id_m1,
    dp_park_unique_m1,
    rrb_rel_valid,
    rrb_rel_line,
    rrb_rel_snp_id,
    rrb_rel_unique,
    rrb_rel_age,
    rrb_rel_drn_hit,
    dp_rel_ready,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_way,
    dp_fill_state,
    dp_fill_mshr,
    dp_lost_valid,
    dp_lost_line,
    dp_lost_kind,
    dp_fill_used_valid,
    dp_fill_used_mshr,
    dp_pf_used_valid,
    dp_mreq_valid,
    dp_mreq_line,
    dp_mreq_kind,
    dp_mreq_oldest,
    dp_mreq_ssn,
    mshr_rsp_valid,
    mshr_rsp_ok,
    mshr_rsp_idx,
    mshr_rsp_hazard,
    mshr_mpf_valid,
    mshr_mpf_idx,
    mshr_mpf_line,
    mshr_mpf_beat_mask,
    mshr_mpf_data,
    mshr_mpf_grant,
    mshr_mpf_prefetch,
    dp_mpf_ready,
    dp_mpf_done,
    dp_mpf_drop,
    dp_mpf_drop_idx,
    dp_vic_valid,
    dp_vic_line,
    dp_vic_data,
    mshr_wbb_free,
    coh_snp_valid,
    coh_snp_id,
    coh_snp_line,
    coh_snp_unique,
    dp_snp_ready,
    dp_wbq_valid_m1,
    dp_wbq_line_m1,
    mshr_wbq_hit,
    mshr_wbq_queued,
    mshr_wbq_data,
    dp_wbq_cancel_m2,
    dp_snp_res_valid_m3,
    dp_snp_res_id_m3,
    dp_snp_res_resp_m3,
    dp_snp_res_data_m3,
    dp_snp_res_rel_m3,
    dp_snp_res_age_m3,
    coh_snp_res_ready,
    dp_vicq_valid_m1,
    dp_vicq_set_m1,
    dp_vicq_mshr_m1,
    dp_vicq_valid_ways_m1,
    dp_vicq_plru_m1,
    dp_vicq_prefetch_m1,
    dp_vicq_reserved_m1,
    coh_vic_valid_m2,
    coh_vic_way_m2,
    coh_vic_park_m2,
    coh_vic_drop_m2,
    atom_mp_valid,
    atom_mp_type,
    atom_mp_addr,
    atom_mp_size,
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
    atom_ld_data_valid,
    atom_ld_data_rob,
    atom_ld_data_idx,
    atom_ld_data,
    dp_atom_ld_ready,
    pf_req_valid,
    pf_req_line,
    dp_pf_ready,
    dp_pf_issued,
    dp_pf_dropped,
    sb_prb_valid,
    sb_prb_idx,
    sb_prb_line,
    sb_prb_oldest,
    sb_prb_ssn,
    dp_prb_ready,
    dp_prb_res_valid,
    dp_prb_res_idx,
    dp_prb_res_owned,
    dp_prb_res_way,
    dp_prb_res_mshr,
    dp_prb_res_retry,
    dp_ev_way_read,
    dp_ev_mispred,
    dp_ev_hit,
    dp_bank_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PIPES = GRF_LD_PORTS;
  localparam integer PORTS = 4;
  localparam integer ROW_W = GRF_WAYS * GRF_TAG_W;
  localparam integer ENTRIES = GRF_SETS * GRF_WAYS;
  localparam integer COPY_ST = 2;
  localparam integer COPY_MP = 3;
  localparam integer PORT_ST = 2;
  localparam integer PORT_MP = 3;

  input clk;
  input rst_n;
  input regs_en_waypred;
  input regs_en_clkgate;

  // Load issue (s0)
  input [PIPES-1:0] lq_ld_valid_s0;
  input [PIPES*GRF_LQ_IDX_W-1:0] lq_ld_idx_s0;
  input [PIPES*GRF_ROB_TAG_W-1:0] lq_ld_rob_s0;
  input core_flush_valid;
  input [GRF_ROB_TAG_W-1:0] core_flush_rob;
  input [PIPES*GRF_PA_W-1:0] lq_ld_addr_s0;
  input [PIPES*2-1:0] lq_ld_size_s0;
  input [PIPES-1:0] lq_ld_signed_s0;
  input [PIPES*GRF_SSN_W-1:0] lq_ld_ptr_s0;
  input [PIPES-1:0] lq_ld_way_known_s0;
  input [PIPES*GRF_WAY_W-1:0] lq_ld_way_s0;
  input [PIPES-1:0] lq_ld_oldest_s0;

  // Load result (s3)
  output [PIPES-1:0] dp_ld_res_valid_s3;
  output [PIPES*GRF_LQ_IDX_W-1:0] dp_ld_res_idx_s3;
  output [PIPES*2-1:0] dp_ld_res_kind_s3;
  output [PIPES*3-1:0] dp_ld_res_cause_s3;
  output [PIPES*2-1:0] dp_ld_res_exc_s3;
  output [PIPES*GRF_WAY_W-1:0] dp_ld_res_way_s3;
  output [PIPES-1:0] dp_ld_res_hit_s3;
  output [PIPES*GRF_MSHR_IDX_W-1:0] dp_ld_res_mshr_s3;
  output [PIPES*GRF_SQ_IDX_W-1:0] dp_ld_res_sq_idx_s3;
  output [PIPES-1:0] dp_ld_res_fwd_s3;
  output [PIPES*GRF_SSN_W-1:0] dp_ld_res_fwd_ssn_s3;
  output [PIPES-1:0] dp_pf_train_valid_s3;
  output [PIPES*GRF_PA_W-1:0] dp_pf_train_addr_s3;
  output [PIPES-1:0] dp_pf_train_miss_s3;
  output [PIPES-1:0] lsu_ld_data_valid;
  output [PIPES*GRF_ROB_TAG_W-1:0] lsu_ld_data_rob;
  output [PIPES*GRF_LQ_IDX_W-1:0] lsu_ld_data_lq_idx;
  output [PIPES*GRF_DATA_W-1:0] lsu_ld_data;

  // Forwarding
  output [PIPES-1:0] dp_fwd_valid_s1;
  output [PIPES*GRF_DW_ADDR_W-1:0] dp_fwd_dw_addr_s1;
  output [PIPES*GRF_DW_BYTES-1:0] dp_fwd_mask_s1;
  output [PIPES*GRF_SSN_W-1:0] dp_fwd_ptr_s1;
  input [PIPES*GRF_DW_BYTES-1:0] sq_fwd_mask_s2;
  input [PIPES*GRF_DATA_W-1:0] sq_fwd_data_s2;
  input [PIPES-1:0] sq_fwd_partial_s2;
  input [PIPES-1:0] sq_fwd_nodata_s2;
  input [PIPES*GRF_SQ_IDX_W-1:0] sq_fwd_wait_idx_s2;
  input [PIPES*GRF_SSN_W-1:0] sq_fwd_ssn_s2;
  input [PIPES*GRF_DW_BYTES-1:0] sb_fwd_mask_s2;
  input [PIPES*GRF_DATA_W-1:0] sb_fwd_data_s2;

  // Store lookup
  input sq_lkp_valid_t0;
  input [GRF_SQ_IDX_W-1:0] sq_lkp_idx_t0;
  input [GRF_LINE_ADDR_W-1:0] sq_lkp_line_t0;
  input [GRF_SSN_W-1:0] sq_lkp_ssn_t0;
  output dp_lkp_ready_t0;
  output dp_hint_valid_t2;
  output [GRF_SQ_IDX_W-1:0] dp_hint_idx_t2;
  output dp_hint_hit_t2;
  output [GRF_WAY_W-1:0] dp_hint_way_t2;
  output dp_hint_owned_t2;

  // Drain
  input sb_drn_valid_d0;
  input [GRF_SB_IDX_W-1:0] sb_drn_idx_d0;
  input [GRF_LINE_ADDR_W-1:0] sb_drn_line_d0;
  input [GRF_WAY_W-1:0] sb_drn_way_d0;
  input [GRF_LINE_W-1:0] sb_drn_data_d0;
  input [GRF_LINE_BYTES-1:0] sb_drn_mask_d0;
  input sb_drn_chain_d0;
  input sb_rrb_valid_d0;
  input rrb_sb_grant_d0;
  output dp_drn_ready_d0;
  output dp_drn_done_valid_d2;
  output [GRF_SB_IDX_W-1:0] dp_drn_done_idx_d2;
  output dp_drn_done_ok_d2;
  output dp_drn_done_lost_d2;

  // RRB
  output dp_snp_line_valid_m1;
  output [GRF_LINE_ADDR_W-1:0] dp_snp_line_m1;
  output dp_snp_unique_m1;
  output dp_snp_line_valid_m2;
  output [GRF_LINE_ADDR_W-1:0] dp_snp_line_m2;
  input rrb_snp_park_m1;
  input [GRF_RRB_IDX_W-1:0] rrb_snp_idx_m1;
  output dp_park_valid_m1;
  output [GRF_RRB_IDX_W-1:0] dp_park_idx_m1;
  output [GRF_SNP_ID_W-1:0] dp_park_snp_id_m1;
  output dp_park_unique_m1;
  input rrb_rel_valid;
  input [GRF_LINE_ADDR_W-1:0] rrb_rel_line;
  input [GRF_SNP_ID_W-1:0] rrb_rel_snp_id;
  input rrb_rel_unique;
  input [3:0] rrb_rel_age;
  input rrb_rel_drn_hit;
  output dp_rel_ready;

  // Broadcasts
  output dp_fill_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_fill_line;
  output [GRF_WAY_W-1:0] dp_fill_way;
  output [1:0] dp_fill_state;
  output [GRF_MSHR_IDX_W-1:0] dp_fill_mshr;
  output dp_lost_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_lost_line;
  output [1:0] dp_lost_kind;
  output dp_fill_used_valid;
  output [GRF_MSHR_IDX_W-1:0] dp_fill_used_mshr;
  output dp_pf_used_valid;

  // MSHR requests
  output [PORTS-1:0] dp_mreq_valid;
  output [PORTS*GRF_LINE_ADDR_W-1:0] dp_mreq_line;
  output [PORTS*2-1:0] dp_mreq_kind;
  output [PORTS-1:0] dp_mreq_oldest;
  output [PORTS*GRF_SSN_W-1:0] dp_mreq_ssn;
  input [PORTS-1:0] mshr_rsp_valid;
  input [PORTS-1:0] mshr_rsp_ok;
  input [PORTS*GRF_MSHR_IDX_W-1:0] mshr_rsp_idx;
  input [PORTS-1:0] mshr_rsp_hazard;

  // Fills, victims and write-backs
  input mshr_mpf_valid;
  input [GRF_MSHR_IDX_W-1:0] mshr_mpf_idx;
  input [GRF_LINE_ADDR_W-1:0] mshr_mpf_line;
  input [GRF_BEATS-1:0] mshr_mpf_beat_mask;
  input [GRF_LINE_W-1:0] mshr_mpf_data;
  input [1:0] mshr_mpf_grant;
  input mshr_mpf_prefetch;
  output dp_mpf_ready;
  output dp_mpf_done;
  output dp_mpf_drop;
  output [GRF_MSHR_IDX_W-1:0] dp_mpf_drop_idx;
  output dp_vic_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_vic_line;
  output [GRF_LINE_W-1:0] dp_vic_data;
  input mshr_wbb_free;

  // Snoops
  input coh_snp_valid;
  input [GRF_SNP_ID_W-1:0] coh_snp_id;
  input [GRF_LINE_ADDR_W-1:0] coh_snp_line;
  input coh_snp_unique;
  output dp_snp_ready;
  output dp_wbq_valid_m1;
  output [GRF_LINE_ADDR_W-1:0] dp_wbq_line_m1;
  input mshr_wbq_hit;
  input mshr_wbq_queued;
  input [GRF_LINE_W-1:0] mshr_wbq_data;
  output dp_wbq_cancel_m2;
  output dp_snp_res_valid_m3;
  output [GRF_SNP_ID_W-1:0] dp_snp_res_id_m3;
  output [2:0] dp_snp_res_resp_m3;
  output [GRF_LINE_W-1:0] dp_snp_res_data_m3;
  output dp_snp_res_rel_m3;
  output [4:0] dp_snp_res_age_m3;
  input coh_snp_res_ready;

  // Victim choice
  output dp_vicq_valid_m1;
  output [GRF_SET_W-1:0] dp_vicq_set_m1;
  output [GRF_MSHR_IDX_W-1:0] dp_vicq_mshr_m1;
  output [GRF_WAYS-1:0] dp_vicq_valid_ways_m1;
  output [GRF_PLRU_W-1:0] dp_vicq_plru_m1;
  output dp_vicq_prefetch_m1;
  output [GRF_WAYS-1:0] dp_vicq_reserved_m1;
  input coh_vic_valid_m2;
  input [GRF_WAY_W-1:0] coh_vic_way_m2;
  input coh_vic_park_m2;
  input coh_vic_drop_m2;

  // Atomics and device loads
  input atom_mp_valid;
  input [2:0] atom_mp_type;
  input [GRF_PA_W-1:0] atom_mp_addr;
  input [1:0] atom_mp_size;
  input atom_mp_oldest;
  input [GRF_SSN_W-1:0] atom_mp_ssn;
  output dp_mp_ready;
  output dp_amo_old_valid;
  output [GRF_DATA_W-1:0] dp_amo_old_data;
  output [1:0] dp_amo_status;
  output [GRF_MSHR_IDX_W-1:0] dp_amo_mshr;
  input atom_amo_new_valid;
  input [GRF_DATA_W-1:0] atom_amo_new_data;
  input atom_amo_new_write;
  input atom_ld_data_valid;
  input [GRF_ROB_TAG_W-1:0] atom_ld_data_rob;
  input [GRF_LQ_IDX_W-1:0] atom_ld_data_idx;
  input [GRF_DATA_W-1:0] atom_ld_data;
  output dp_atom_ld_ready;

  // Probes
  input pf_req_valid;
  input [GRF_LINE_ADDR_W-1:0] pf_req_line;
  output dp_pf_ready;
  output dp_pf_issued;
  output dp_pf_dropped;
  input sb_prb_valid;
  input [GRF_SB_IDX_W-1:0] sb_prb_idx;
  input [GRF_LINE_ADDR_W-1:0] sb_prb_line;
  input sb_prb_oldest;
  input [GRF_SSN_W-1:0] sb_prb_ssn;
  output dp_prb_ready;
  output dp_prb_res_valid;
  output [GRF_SB_IDX_W-1:0] dp_prb_res_idx;
  output dp_prb_res_owned;
  output [GRF_WAY_W-1:0] dp_prb_res_way;
  output dp_prb_res_mshr;
  output dp_prb_res_retry;

  // Events and power
  output [PIPES-1:0] dp_ev_way_read;
  output [PIPES-1:0] dp_ev_mispred;
  output [PIPES-1:0] dp_ev_hit;
  output [GRF_BANKS-1:0] dp_bank_gated;

  // --------------------------------------------------------------------------
  // Arrays
  // --------------------------------------------------------------------------

  wire [               ENTRIES*2-1:0] mesi_q;
  wire [     ENTRIES*GRF_WPRED_W-1:0] hash_q;
  wire [     GRF_SETS*GRF_PLRU_W-1:0] plru_q;
  wire [                 ENTRIES-1:0] pfm_q;

  wire [          GRF_TAG_COPIES-1:0] tag_rd_ce;
  wire [GRF_TAG_COPIES*GRF_SET_W-1:0] tag_rd_set;
  wire [    GRF_TAG_COPIES*ROW_W-1:0] tag_rd_row;
  wire                                tag_wr_valid;
  wire [               GRF_SET_W-1:0] tag_wr_set;
  wire [                   ROW_W-1:0] tag_wr_row;
  wire [               GRF_WAY_W-1:0] tag_wr_way;
  wire [               GRF_TAG_W-1:0] tag_wr_tag;
  wire                                tag_busy;
  wire                                snoop_lost_valid;
  wire [         GRF_LINE_ADDR_W-1:0] snoop_lost_line;
  wire                                evict_valid;
  wire [               GRF_SET_W-1:0] evict_set;
  wire [               GRF_WAY_W-1:0] evict_way;

  grf_dpipe_tags u_tags (
      .clk     (clk),
      .rd_ce   (tag_rd_ce),
      .rd_set  (tag_rd_set),
      .wr_valid(tag_wr_valid),
      .wr_set  (tag_wr_set),
      .wr_row  (tag_wr_row),
      .rd_row  (tag_rd_row)
  );

  wire                       mp_wr_valid_m2;
  wire [      GRF_SET_W-1:0] mp_wr_set_m2;
  wire [      GRF_WAY_W-1:0] mp_wr_way_m2;
  wire [                1:0] mp_wr_state_m2;
  wire                       mp_wr_valid_m3;
  wire [      GRF_SET_W-1:0] mp_wr_set_m3;
  wire [      GRF_WAY_W-1:0] mp_wr_way_m3;
  wire [                1:0] mp_wr_state_m3;
  wire [    GRF_WPRED_W-1:0] mp_wr_hash_m3;
  wire                       mp_wr_prefetch_m3;
  wire                       mp_wr_valid_m4;
  wire [      GRF_SET_W-1:0] mp_wr_set_m4;
  wire [      GRF_WAY_W-1:0] mp_wr_way_m4;
  wire                       st_wr_valid;
  wire [      GRF_SET_W-1:0] st_wr_set;
  wire [      GRF_WAY_W-1:0] st_wr_way;
  wire [          PIPES-1:0] ld_use_valid;
  wire [PIPES*GRF_SET_W-1:0] ld_use_set;
  wire [PIPES*GRF_WAY_W-1:0] ld_use_way;
  wire                       amo_use_valid;
  wire [      GRF_SET_W-1:0] amo_use_set;
  wire [      GRF_WAY_W-1:0] amo_use_way;

  // Prefetched lines: the first demand use in a cycle is reported and cleared
  wire                       pf_clr_valid;
  wire [      GRF_SET_W-1:0] pf_clr_set;
  wire [      GRF_WAY_W-1:0] pf_clr_way;

  grf_dpipe_pfm u_pfm (
      .clk      (clk),
      .rst_n    (rst_n),
      .use_valid({amo_use_valid, st_wr_valid, ld_use_valid}),
      .use_set  ({amo_use_set, st_wr_set, ld_use_set}),
      .use_way  ({amo_use_way, st_wr_way, ld_use_way}),
      .pfm_q    (pfm_q),
      .clr_valid(pf_clr_valid),
      .clr_set  (pf_clr_set),
      .clr_way  (pf_clr_way)
  );

  assign dp_pf_used_valid = pf_clr_valid;

  grf_dpipe_state u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .mp_wr_valid_m2   (mp_wr_valid_m2),
      .mp_wr_set_m2     (mp_wr_set_m2),
      .mp_wr_way_m2     (mp_wr_way_m2),
      .mp_wr_state_m2   (mp_wr_state_m2),
      .mp_wr_valid_m3   (mp_wr_valid_m3),
      .mp_wr_set_m3     (mp_wr_set_m3),
      .mp_wr_way_m3     (mp_wr_way_m3),
      .mp_wr_state_m3   (mp_wr_state_m3),
      .mp_wr_hash_m3    (mp_wr_hash_m3),
      .mp_wr_prefetch_m3(mp_wr_prefetch_m3),
      .mp_wr_valid_m4   (mp_wr_valid_m4),
      .mp_wr_set_m4     (mp_wr_set_m4),
      .mp_wr_way_m4     (mp_wr_way_m4),
      .drn_wr_valid_d1  (st_wr_valid),
      .drn_wr_set_d1    (st_wr_set),
      .drn_wr_way_d1    (st_wr_way),
      .plru_up_valid    ({ld_use_valid, st_wr_valid, mp_wr_valid_m3}),
      .plru_up_set      ({ld_use_set, st_wr_set, mp_wr_set_m3}),
      .plru_up_way      ({ld_use_way, st_wr_way, mp_wr_way_m3}),
      .pfm_clr_valid    (pf_clr_valid),
      .pfm_clr_set      (pf_clr_set),
      .pfm_clr_way      (pf_clr_way),
      .mesi_q           (mesi_q),
      .hash_q           (hash_q),
      .plru_q           (plru_q),
      .pfm_q            (pfm_q)
  );

  // --------------------------------------------------------------------------
  // Data banks
  // --------------------------------------------------------------------------

  wire    [           GRF_BANKS-1:0] mp_bank;
  wire    [      GRF_LINE_BYTES-1:0] mp_ce_lane;
  wire    [      GRF_LINE_BYTES-1:0] mp_we_lane;
  wire    [      GRF_DATA_ROW_W-1:0] mp_row;
  wire    [          GRF_LINE_W-1:0] mp_wdata;
  wire    [           GRF_BANKS-1:0] mp_bank_next;
  wire    [           GRF_BANKS-1:0] dr_bank;
  wire    [      GRF_LINE_BYTES-1:0] dr_we_lane;
  wire    [      GRF_DATA_ROW_W-1:0] dr_row;
  wire    [          GRF_LINE_W-1:0] dr_wdata;
  wire    [           GRF_BANKS-1:0] st_wake;
  wire    [               PIPES-1:0] ld_bank_req;
  wire    [    PIPES*GRF_BANK_W-1:0] ld_bank_sel;
  wire    [PIPES*GRF_DATA_ROW_W-1:0] ld_bank_row;
  wire    [               PIPES-1:0] ld_bank_gnt;
  wire    [               PIPES-1:0] ld_wake_valid;
  wire    [    PIPES*GRF_BANK_W-1:0] ld_wake_bank;
  wire    [          GRF_LINE_W-1:0] bank_rdata;
  reg     [           GRF_BANKS-1:0] bank_wake;
  integer                            wake_pipe;

  always @(*) begin
    bank_wake = mp_bank_next | st_wake;
    for (wake_pipe = 0; wake_pipe < PIPES; wake_pipe = wake_pipe + 1) begin
      if (ld_wake_valid[wake_pipe]) begin
        bank_wake[ld_wake_bank[wake_pipe*GRF_BANK_W+:GRF_BANK_W]] = 1'b1;
      end
    end
  end

  grf_dpipe_data u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_en_clkgate(regs_en_clkgate),
      .mp_bank        (mp_bank),
      .mp_ce_lane     (mp_ce_lane),
      .mp_we_lane     (mp_we_lane),
      .mp_row         (mp_row),
      .mp_wdata       (mp_wdata),
      .dr_bank        (dr_bank),
      .dr_we_lane     (dr_we_lane),
      .dr_row         (dr_row),
      .dr_wdata       (dr_wdata),
      .ld_req         (ld_bank_req),
      .ld_bank        (ld_bank_sel),
      .ld_row         (ld_bank_row),
      .ld_gnt         (ld_bank_gnt),
      .ld_read        (dp_ev_way_read),
      .wake           (bank_wake),
      .rdata          (bank_rdata),
      .bank_gated     (dp_bank_gated)
  );

  // --------------------------------------------------------------------------
  // Load pipes
  // --------------------------------------------------------------------------

  wire [PIPES-1:0] ld_use_fresh;
  wire [PIPES-1:0] ld_alt_ready;

  assign dp_atom_ld_ready = ld_alt_ready[PIPES-1];

  // The flush is applied one cycle after the port, in the same cycle as in
  // the LQ and the SQ.
  reg                     flush_valid_q;
  reg [GRF_ROB_TAG_W-1:0] flush_rob_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
      flush_rob_q   <= {GRF_ROB_TAG_W{1'b0}};
    end else begin
      flush_valid_q <= core_flush_valid;
      flush_rob_q   <= core_flush_rob;
    end
  end

  genvar pipe;

  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_pipe
      // Device load data shares the result register of the last pipe
      wire alt_valid = (pipe == PIPES - 1) ? atom_ld_data_valid : 1'b0;

      grf_dpipe_ld u_ld (
          .clk               (clk),
          .rst_n             (rst_n),
          .regs_en_waypred   (regs_en_waypred),
          .ld_valid_s0       (lq_ld_valid_s0[pipe]),
          .ld_idx_s0         (lq_ld_idx_s0[pipe*GRF_LQ_IDX_W+:GRF_LQ_IDX_W]),
          .ld_rob_s0         (lq_ld_rob_s0[pipe*GRF_ROB_TAG_W+:GRF_ROB_TAG_W]),
          .flush_valid       (flush_valid_q),
          .flush_rob         (flush_rob_q),
          .ld_addr_s0        (lq_ld_addr_s0[pipe*GRF_PA_W+:GRF_PA_W]),
          .ld_size_s0        (lq_ld_size_s0[pipe*2+:2]),
          .ld_signed_s0      (lq_ld_signed_s0[pipe]),
          .ld_ptr_s0         (lq_ld_ptr_s0[pipe*GRF_SSN_W+:GRF_SSN_W]),
          .ld_way_known_s0   (lq_ld_way_known_s0[pipe]),
          .ld_way_s0         (lq_ld_way_s0[pipe*GRF_WAY_W+:GRF_WAY_W]),
          .ld_oldest_s0      (lq_ld_oldest_s0[pipe]),
          .tag_block         (tag_wr_valid),
          .tag_rd_ce         (tag_rd_ce[pipe]),
          .tag_rd_set        (tag_rd_set[pipe*GRF_SET_W+:GRF_SET_W]),
          .tag_row           (tag_rd_row[pipe*ROW_W+:ROW_W]),
          .mesi_q            (mesi_q),
          .hash_q            (hash_q),
          .bank_req          (ld_bank_req[pipe]),
          .bank_sel          (ld_bank_sel[pipe*GRF_BANK_W+:GRF_BANK_W]),
          .bank_row          (ld_bank_row[pipe*GRF_DATA_ROW_W+:GRF_DATA_ROW_W]),
          .bank_gnt          (ld_bank_gnt[pipe]),
          .bank_rdata        (bank_rdata),
          .fwd_valid_s1      (dp_fwd_valid_s1[pipe]),
          .fwd_dw_addr_s1    (dp_fwd_dw_addr_s1[pipe*GRF_DW_ADDR_W+:GRF_DW_ADDR_W]),
          .fwd_mask_s1       (dp_fwd_mask_s1[pipe*GRF_DW_BYTES+:GRF_DW_BYTES]),
          .fwd_ptr_s1        (dp_fwd_ptr_s1[pipe*GRF_SSN_W+:GRF_SSN_W]),
          .sq_fwd_mask_s2    (sq_fwd_mask_s2[pipe*GRF_DW_BYTES+:GRF_DW_BYTES]),
          .sq_fwd_data_s2    (sq_fwd_data_s2[pipe*GRF_DATA_W+:GRF_DATA_W]),
          .sq_fwd_partial_s2 (sq_fwd_partial_s2[pipe]),
          .sq_fwd_nodata_s2  (sq_fwd_nodata_s2[pipe]),
          .sq_fwd_wait_idx_s2(sq_fwd_wait_idx_s2[pipe*GRF_SQ_IDX_W+:GRF_SQ_IDX_W]),
          .sq_fwd_ssn_s2     (sq_fwd_ssn_s2[pipe*GRF_SSN_W+:GRF_SSN_W]),
          .sb_fwd_mask_s2    (sb_fwd_mask_s2[pipe*GRF_DW_BYTES+:GRF_DW_BYTES]),
          .sb_fwd_data_s2    (sb_fwd_data_s2[pipe*GRF_DATA_W+:GRF_DATA_W]),
          .snoop_lost_valid  (snoop_lost_valid),
          .snoop_lost_line   (snoop_lost_line),
          .evict_valid       (evict_valid),
          .evict_set         (evict_set),
          .evict_way         (evict_way),
          .fill_valid        (dp_fill_valid),
          .fill_line         (dp_fill_line),
          .mreq_valid        (dp_mreq_valid[pipe]),
          .mreq_line         (dp_mreq_line[pipe*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]),
          .mreq_oldest       (dp_mreq_oldest[pipe]),
          .mrsp_valid        (mshr_rsp_valid[pipe]),
          .mrsp_ok           (mshr_rsp_ok[pipe]),
          .mrsp_idx          (mshr_rsp_idx[pipe*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W]),
          .mrsp_hazard       (mshr_rsp_hazard[pipe]),
          .use_valid         (ld_use_valid[pipe]),
          .use_set           (ld_use_set[pipe*GRF_SET_W+:GRF_SET_W]),
          .use_way           (ld_use_way[pipe*GRF_WAY_W+:GRF_WAY_W]),
          .use_fresh         (ld_use_fresh[pipe]),
          .alt_valid         (alt_valid),
          .alt_rob           (atom_ld_data_rob),
          .alt_idx           (atom_ld_data_idx),
          .alt_data          (atom_ld_data),
          .alt_ready         (ld_alt_ready[pipe]),
          .res_valid         (dp_ld_res_valid_s3[pipe]),
          .res_idx           (dp_ld_res_idx_s3[pipe*GRF_LQ_IDX_W+:GRF_LQ_IDX_W]),
          .res_kind          (dp_ld_res_kind_s3[pipe*2+:2]),
          .res_cause         (dp_ld_res_cause_s3[pipe*3+:3]),
          .res_exc           (dp_ld_res_exc_s3[pipe*2+:2]),
          .res_way           (dp_ld_res_way_s3[pipe*GRF_WAY_W+:GRF_WAY_W]),
          .res_hit           (dp_ld_res_hit_s3[pipe]),
          .res_mshr          (dp_ld_res_mshr_s3[pipe*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W]),
          .res_sq_idx        (dp_ld_res_sq_idx_s3[pipe*GRF_SQ_IDX_W+:GRF_SQ_IDX_W]),
          .res_fwd           (dp_ld_res_fwd_s3[pipe]),
          .res_fwd_ssn       (dp_ld_res_fwd_ssn_s3[pipe*GRF_SSN_W+:GRF_SSN_W]),
          .train_valid       (dp_pf_train_valid_s3[pipe]),
          .train_addr        (dp_pf_train_addr_s3[pipe*GRF_PA_W+:GRF_PA_W]),
          .train_miss        (dp_pf_train_miss_s3[pipe]),
          .data_valid        (lsu_ld_data_valid[pipe]),
          .data_rob          (lsu_ld_data_rob[pipe*GRF_ROB_TAG_W+:GRF_ROB_TAG_W]),
          .data_idx          (lsu_ld_data_lq_idx[pipe*GRF_LQ_IDX_W+:GRF_LQ_IDX_W]),
          .data              (lsu_ld_data[pipe*GRF_DATA_W+:GRF_DATA_W]),
          .ev_mispred        (dp_ev_mispred[pipe]),
          .ev_hit            (dp_ev_hit[pipe]),
          .wake_valid        (ld_wake_valid[pipe]),
          .wake_bank         (ld_wake_bank[pipe*GRF_BANK_W+:GRF_BANK_W])
      );

      assign dp_mreq_kind[pipe*2+:2] = GRF_MREQ_LOAD;
      assign dp_mreq_ssn[pipe*GRF_SSN_W+:GRF_SSN_W] = {GRF_SSN_W{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Store pipe
  // --------------------------------------------------------------------------

  wire                       drn_valid_d1;
  wire [GRF_LINE_ADDR_W-1:0] drn_line_d1;
  wire                       hold_valid;
  wire [GRF_LINE_ADDR_W-1:0] hold_line;

  grf_dpipe_st u_st (
      .clk            (clk),
      .rst_n          (rst_n),
      .sq_lkp_valid_t0(sq_lkp_valid_t0),
      .sq_lkp_idx_t0  (sq_lkp_idx_t0),
      .sq_lkp_line_t0 (sq_lkp_line_t0),
      .sq_lkp_ssn_t0  (sq_lkp_ssn_t0),
      .dp_lkp_ready_t0(dp_lkp_ready_t0),
      .tag_busy       (tag_busy),
      .tag_block      (tag_wr_valid),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_way     (tag_wr_way),
      .tag_wr_tag     (tag_wr_tag),
      .tag_rd_ce      (tag_rd_ce[COPY_ST]),
      .tag_rd_set     (tag_rd_set[COPY_ST*GRF_SET_W+:GRF_SET_W]),
      .tag_row        (tag_rd_row[COPY_ST*ROW_W+:ROW_W]),
      .mesi_q         (mesi_q),
      .hash_q         (hash_q),
      .fill_valid     (dp_fill_valid),
      .fill_line_next (dp_snp_line_m2),
      .fill_way       (dp_fill_way),
      .fill_state     (dp_fill_state),
      .hint_valid     (dp_hint_valid_t2),
      .hint_idx       (dp_hint_idx_t2),
      .hint_hit       (dp_hint_hit_t2),
      .hint_way       (dp_hint_way_t2),
      .hint_owned     (dp_hint_owned_t2),
      .sb_prb_valid   (sb_prb_valid),
      .mreq_valid     (dp_mreq_valid[PORT_ST]),
      .mreq_line      (dp_mreq_line[PORT_ST*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]),
      .mreq_ssn       (dp_mreq_ssn[PORT_ST*GRF_SSN_W+:GRF_SSN_W]),
      .sb_drn_valid_d0(sb_drn_valid_d0),
      .sb_drn_idx_d0  (sb_drn_idx_d0),
      .sb_drn_line_d0 (sb_drn_line_d0),
      .sb_drn_way_d0  (sb_drn_way_d0),
      .sb_drn_data_d0 (sb_drn_data_d0),
      .sb_drn_mask_d0 (sb_drn_mask_d0),
      .sb_drn_chain_d0(sb_drn_chain_d0),
      .sb_rrb_valid_d0(sb_rrb_valid_d0),
      .rrb_sb_grant_d0(rrb_sb_grant_d0),
      .dp_drn_ready_d0(dp_drn_ready_d0),
      .mp_bank_next   (mp_bank_next),
      .mp_upd_valid_m2(mp_wr_valid_m2),
      .mp_upd_set_m2  (mp_wr_set_m2),
      .mp_upd_way_m2  (mp_wr_way_m2),
      .mp_upd_state_m2(mp_wr_state_m2),
      .hold_valid     (hold_valid),
      .hold_line      (hold_line),
      .rrb_rel_drn_hit(rrb_rel_drn_hit),
      .drn_valid_d1   (drn_valid_d1),
      .drn_line_d1    (drn_line_d1),
      .dr_bank        (dr_bank),
      .dr_we_lane     (dr_we_lane),
      .dr_row         (dr_row),
      .dr_wdata       (dr_wdata),
      .wr_valid       (st_wr_valid),
      .wr_set         (st_wr_set),
      .wr_way         (st_wr_way),
      .done_valid     (dp_drn_done_valid_d2),
      .done_idx       (dp_drn_done_idx_d2),
      .done_ok        (dp_drn_done_ok_d2),
      .done_lost      (dp_drn_done_lost_d2),
      .wake           (st_wake)
  );

  assign dp_mreq_kind[PORT_ST*2+:2] = GRF_MREQ_STORE;
  assign dp_mreq_oldest[PORT_ST] = 1'b0;

  // The lookup's ownership request is best effort, so its answer is dropped
  wire unused_lookup_rsp = &{
    mshr_rsp_valid[PORT_ST],
    mshr_rsp_ok[PORT_ST],
    mshr_rsp_idx[PORT_ST*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W],
    mshr_rsp_hazard[PORT_ST],
    mshr_rsp_hazard[PORT_MP],
    ld_alt_ready[0]
  };

  // --------------------------------------------------------------------------
  // Maintenance pipe
  // --------------------------------------------------------------------------

  grf_dpipe_mp u_mp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rrb_rel_valid        (rrb_rel_valid),
      .rrb_rel_line         (rrb_rel_line),
      .rrb_rel_snp_id       (rrb_rel_snp_id),
      .rrb_rel_unique       (rrb_rel_unique),
      .rrb_rel_age          (rrb_rel_age),
      .dp_rel_ready         (dp_rel_ready),
      .mshr_mpf_valid       (mshr_mpf_valid),
      .mshr_mpf_idx         (mshr_mpf_idx),
      .mshr_mpf_line        (mshr_mpf_line),
      .mshr_mpf_beat_mask   (mshr_mpf_beat_mask),
      .mshr_mpf_data        (mshr_mpf_data),
      .mshr_mpf_grant       (mshr_mpf_grant),
      .mshr_mpf_prefetch    (mshr_mpf_prefetch),
      .dp_mpf_ready         (dp_mpf_ready),
      .coh_snp_valid        (coh_snp_valid),
      .coh_snp_id           (coh_snp_id),
      .coh_snp_line         (coh_snp_line),
      .coh_snp_unique       (coh_snp_unique),
      .dp_snp_ready         (dp_snp_ready),
      .atom_mp_valid        (atom_mp_valid),
      .atom_mp_type         (atom_mp_type),
      .atom_mp_addr         (atom_mp_addr),
      .atom_mp_size         (atom_mp_size),
      .atom_mp_oldest       (atom_mp_oldest),
      .atom_mp_ssn          (atom_mp_ssn),
      .dp_mp_ready          (dp_mp_ready),
      .pf_req_valid         (pf_req_valid),
      .pf_req_line          (pf_req_line),
      .dp_pf_ready          (dp_pf_ready),
      .sb_prb_valid         (sb_prb_valid),
      .sb_prb_idx           (sb_prb_idx),
      .sb_prb_line          (sb_prb_line),
      .sb_prb_oldest        (sb_prb_oldest),
      .sb_prb_ssn           (sb_prb_ssn),
      .dp_prb_ready         (dp_prb_ready),
      .tag_rd_ce            (tag_rd_ce[COPY_MP]),
      .tag_rd_set           (tag_rd_set[COPY_MP*GRF_SET_W+:GRF_SET_W]),
      .tag_row              (tag_rd_row[COPY_MP*ROW_W+:ROW_W]),
      .tag_wr_valid         (tag_wr_valid),
      .tag_wr_set           (tag_wr_set),
      .tag_wr_row           (tag_wr_row),
      .tag_wr_way           (tag_wr_way),
      .tag_wr_tag           (tag_wr_tag),
      .tag_busy             (tag_busy),
      .mesi_q               (mesi_q),
      .plru_q               (plru_q),
      .mp_wr_valid_m2       (mp_wr_valid_m2),
      .mp_wr_set_m2         (mp_wr_set_m2),
      .mp_wr_way_m2         (mp_wr_way_m2),
      .mp_wr_state_m2       (mp_wr_state_m2),
      .mp_wr_valid_m3       (mp_wr_valid_m3),
      .mp_wr_set_m3         (mp_wr_set_m3),
      .mp_wr_way_m3         (mp_wr_way_m3),
      .mp_wr_state_m3       (mp_wr_state_m3),
      .mp_wr_hash_m3        (mp_wr_hash_m3),
      .mp_wr_prefetch_m3    (mp_wr_prefetch_m3),
      .mp_wr_valid_m4       (mp_wr_valid_m4),
      .mp_wr_set_m4         (mp_wr_set_m4),
      .mp_wr_way_m4         (mp_wr_way_m4),
      .use_valid            ({st_wr_valid, ld_use_valid}),
      .use_set              ({st_wr_set, ld_use_set}),
      .use_way              ({st_wr_way, ld_use_way}),
      .use_fresh            (ld_use_fresh),
      .used_valid           (dp_fill_used_valid),
      .used_mshr            (dp_fill_used_mshr),
      .amo_use_valid        (amo_use_valid),
      .amo_use_set          (amo_use_set),
      .amo_use_way          (amo_use_way),
      .rrb_snp_park_m1      (rrb_snp_park_m1),
      .rrb_snp_idx_m1       (rrb_snp_idx_m1),
      .dp_snp_line_valid_m1 (dp_snp_line_valid_m1),
      .dp_snp_line_m1       (dp_snp_line_m1),
      .dp_snp_unique_m1     (dp_snp_unique_m1),
      .dp_snp_line_valid_m2 (dp_snp_line_valid_m2),
      .dp_snp_line_m2       (dp_snp_line_m2),
      .dp_park_valid_m1     (dp_park_valid_m1),
      .dp_park_idx_m1       (dp_park_idx_m1),
      .dp_park_snp_id_m1    (dp_park_snp_id_m1),
      .dp_park_unique_m1    (dp_park_unique_m1),
      .drn_valid_d1         (drn_valid_d1),
      .drn_line_d1          (drn_line_d1),
      .drn_written_d2       (dp_drn_done_ok_d2),
      .hold_valid           (hold_valid),
      .hold_line            (hold_line),
      .dp_wbq_valid_m1      (dp_wbq_valid_m1),
      .dp_wbq_line_m1       (dp_wbq_line_m1),
      .mshr_wbq_hit         (mshr_wbq_hit),
      .mshr_wbq_queued      (mshr_wbq_queued),
      .mshr_wbq_data        (mshr_wbq_data),
      .dp_wbq_cancel_m2     (dp_wbq_cancel_m2),
      .dp_vicq_valid_m1     (dp_vicq_valid_m1),
      .dp_vicq_set_m1       (dp_vicq_set_m1),
      .dp_vicq_mshr_m1      (dp_vicq_mshr_m1),
      .dp_vicq_valid_ways_m1(dp_vicq_valid_ways_m1),
      .dp_vicq_plru_m1      (dp_vicq_plru_m1),
      .dp_vicq_prefetch_m1  (dp_vicq_prefetch_m1),
      .dp_vicq_reserved_m1  (dp_vicq_reserved_m1),
      .coh_vic_valid_m2     (coh_vic_valid_m2),
      .coh_vic_way_m2       (coh_vic_way_m2),
      .coh_vic_park_m2      (coh_vic_park_m2),
      .coh_vic_drop_m2      (coh_vic_drop_m2),
      .mshr_wbb_free        (mshr_wbb_free),
      .dp_vic_valid         (dp_vic_valid),
      .dp_vic_line          (dp_vic_line),
      .dp_vic_data          (dp_vic_data),
      .dp_fill_valid        (dp_fill_valid),
      .dp_fill_line         (dp_fill_line),
      .dp_fill_way          (dp_fill_way),
      .dp_fill_state        (dp_fill_state),
      .dp_fill_mshr         (dp_fill_mshr),
      .dp_mpf_done          (dp_mpf_done),
      .dp_mpf_drop          (dp_mpf_drop),
      .dp_mpf_drop_idx      (dp_mpf_drop_idx),
      .dp_lost_valid        (dp_lost_valid),
      .dp_lost_line         (dp_lost_line),
      .dp_lost_kind         (dp_lost_kind),
      .snoop_lost_valid     (snoop_lost_valid),
      .snoop_lost_line      (snoop_lost_line),
      .evict_valid          (evict_valid),
      .evict_set            (evict_set),
      .evict_way            (evict_way),
      .mreq_valid           (dp_mreq_valid[PORT_MP]),
      .mreq_line            (dp_mreq_line[PORT_MP*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]),
      .mreq_kind            (dp_mreq_kind[PORT_MP*2+:2]),
      .mreq_oldest          (dp_mreq_oldest[PORT_MP]),
      .mreq_ssn             (dp_mreq_ssn[PORT_MP*GRF_SSN_W+:GRF_SSN_W]),
      .mrsp_valid           (mshr_rsp_valid[PORT_MP]),
      .mrsp_ok              (mshr_rsp_ok[PORT_MP]),
      .mrsp_idx             (mshr_rsp_idx[PORT_MP*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W]),
      .coh_snp_res_ready    (coh_snp_res_ready),
      .dp_snp_res_valid_m3  (dp_snp_res_valid_m3),
      .dp_snp_res_id_m3     (dp_snp_res_id_m3),
      .dp_snp_res_resp_m3   (dp_snp_res_resp_m3),
      .dp_snp_res_data_m3   (dp_snp_res_data_m3),
      .dp_snp_res_rel_m3    (dp_snp_res_rel_m3),
      .dp_snp_res_age_m3    (dp_snp_res_age_m3),
      .dp_amo_old_valid     (dp_amo_old_valid),
      .dp_amo_old_data      (dp_amo_old_data),
      .dp_amo_status        (dp_amo_status),
      .dp_amo_mshr          (dp_amo_mshr),
      .atom_amo_new_valid   (atom_amo_new_valid),
      .atom_amo_new_data    (atom_amo_new_data),
      .atom_amo_new_write   (atom_amo_new_write),
      .dp_pf_issued         (dp_pf_issued),
      .dp_pf_dropped        (dp_pf_dropped),
      .dp_prb_res_valid     (dp_prb_res_valid),
      .dp_prb_res_idx       (dp_prb_res_idx),
      .dp_prb_res_owned     (dp_prb_res_owned),
      .dp_prb_res_way       (dp_prb_res_way),
      .dp_prb_res_mshr      (dp_prb_res_mshr),
      .dp_prb_res_retry     (dp_prb_res_retry),
      .bank_rdata           (bank_rdata),
      .mp_bank              (mp_bank),
      .mp_ce_lane           (mp_ce_lane),
      .mp_we_lane           (mp_we_lane),
      .mp_row               (mp_row),
      .mp_wdata             (mp_wdata),
      .mp_bank_next         (mp_bank_next)
  );

endmodule
