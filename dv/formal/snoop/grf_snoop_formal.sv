// ============================================================================
// grf_snoop_formal.sv : snoop path through agent, maintenance pipe and RRB
// ============================================================================

module grf_snoop_formal (
    input clk,
    input rst_n,
    // home
    input home_rsp_credit_free,
    input home_dat_credit_free,
    input home_snp_valid,
    input home_snp_opcode,
    input [5:0] home_snp_id,
    input [37:0] home_snp_addr,
    input mshr_compack_valid,
    input [3:0] mshr_compack_txn,
    // cache contents seen by the maintenance pipe
    input [127:0] tag_row,
    input [15:0] mesi_q,
    input [7:0] plru_q,
    input mshr_wbq_hit,
    input mshr_wbq_queued,
    input mshr_wbb_free,
    // drains
    input drain_valid,
    input [37:0] drain_line,
    input drain_ooo,
    input drain_pass,
    input [7:0] drain_ptr,
    // loads completing past stores, store progress and flushes
    input lq_rrb_valid,
    input [37:0] lq_rrb_line,
    input [7:0] lq_rrb_way,
    input [7:0] lq_rrb_ptr,
    input [7:0] sb_ssn_oldest,
    input sb_ssn_any,
    input sq_flush_valid,
    input [7:0] sq_flush_ssn,
    // release-group boundaries
    input sb_boundary_valid,
    input drain_bound
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_formal_ssn.vh"

  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer ID_W = GRF_SNP_ID_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer IDX_W = GRF_RRB_IDX_W;
  localparam integer RRB = GRF_RRB_ENTRIES;
  localparam integer IDS = 4;
  localparam integer WAIT_W = 6;
  localparam integer ROW_W = GRF_WAYS * GRF_TAG_W;

  // A snoop taken by the maintenance pipe, from the queue or from the RRB,
  // parks or reaches m3 within this many cycles, going round once behind a
  // drain in d1. Its answer then leaves RSP out within RSP_BOUND cycles.
  localparam [WAIT_W-1:0] PIPE_BOUND = 6'd8;
  localparam [WAIT_W-1:0] RSP_BOUND = 6'd8;

  // A parked snoop's response leaves at most 8 cycles after the write that
  // satisfies its pointer, which is 7 after the first cycle the pointer is
  // seen satisfied. The counter reaches PARK_BOUND one cycle past that.
  localparam [WAIT_W-1:0] PARK_BOUND = 6'd8;

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  // Agent outputs
  wire lsu_req_valid;
  wire [1:0] lsu_req_opcode;
  wire [GRF_TXN_W-1:0] lsu_req_txn;
  wire [LINE_W-1:0] lsu_req_addr;
  wire lsu_rsp_valid;
  wire lsu_rsp_opcode;
  wire [2:0] lsu_rsp_resp;
  wire [ID_W-1:0] lsu_rsp_id;
  wire lsu_dat_valid;
  wire lsu_dat_kind;
  wire [ID_W-1:0] lsu_dat_id;
  wire lsu_dat_beat;
  wire [GRF_BEAT_W-1:0] lsu_dat_data;
  wire lsu_snp_credit;
  wire lsu_rspin_credit;
  wire lsu_datin_credit;
  wire coh_req_ready;
  wire coh_wbdat_ready;
  wire coh_compack_ready;
  wire coh_wback_valid;
  wire [GRF_TXN_W-1:0] coh_wback_txn;
  wire coh_fill_valid;
  wire [GRF_TXN_W-1:0] coh_fill_txn;
  wire coh_fill_beat;
  wire [1:0] coh_fill_grant;
  wire coh_fill_error;
  wire [GRF_BEAT_W-1:0] coh_fill_data;
  wire coh_snp_valid;
  wire [ID_W-1:0] coh_snp_id;
  wire [LINE_W-1:0] coh_snp_line;
  wire coh_snp_unique;
  wire coh_snp_res_ready;
  wire [GRF_SET_W-1:0] coh_pin_q_set;
  wire [GRF_MSHR_IDX_W-1:0] coh_mshr_q_idx;
  wire coh_vic_valid_m2;
  wire [GRF_WAY_W-1:0] coh_vic_way_m2;
  wire coh_vic_park_m2;
  wire coh_vic_drop_m2;
  wire coh_repl_park_valid;
  wire [IDX_W-1:0] coh_repl_park_idx;
  wire [GRF_MSHR_IDX_W-1:0] coh_repl_park_mshr;
  wire [SSN_W-1:0] coh_repl_park_ptr;
  wire coh_park_lat_valid;
  wire [7:0] coh_park_lat;
  wire coh_ev_snoop;

  // Maintenance pipe outputs
  wire dp_rel_ready;
  wire coh_resv_ok;
  wire dp_mpf_ready;
  wire dp_snp_ready;
  wire dp_mp_ready;
  wire dp_pf_ready;
  wire dp_prb_ready;
  wire tag_rd_ce;
  wire [GRF_SET_W-1:0] tag_rd_set;
  wire tag_wr_valid;
  wire [GRF_SET_W-1:0] tag_wr_set;
  wire [ROW_W-1:0] tag_wr_row;
  wire [GRF_WAY_W-1:0] tag_wr_way;
  wire [GRF_TAG_W-1:0] tag_wr_tag;
  wire m2_wr_valid;
  wire [GRF_SET_W-1:0] m2_wr_set;
  wire [GRF_WAY_W-1:0] m2_wr_way;
  wire [1:0] m2_wr_state;
  wire m3_wr_valid;
  wire [GRF_SET_W-1:0] m3_wr_set;
  wire [GRF_WAY_W-1:0] m3_wr_way;
  wire [1:0] m3_wr_state;
  wire [GRF_WPRED_W-1:0] m3_wr_hash;
  wire m3_wr_prefetch;
  wire m4_wr_valid;
  wire [GRF_SET_W-1:0] m4_wr_set;
  wire [GRF_WAY_W-1:0] m4_wr_way;
  wire [GRF_LD_PORTS-1:0] use_fresh;
  wire used_valid;
  wire [GRF_MSHR_IDX_W-1:0] used_mshr;
  wire amo_use_valid;
  wire [GRF_SET_W-1:0] amo_use_set;
  wire [GRF_WAY_W-1:0] amo_use_way;
  wire dp_snp_line_valid_m1;
  wire [LINE_W-1:0] dp_snp_line_m1;
  wire dp_snp_unique_m1;
  wire dp_snp_line_valid_m2;
  wire [LINE_W-1:0] dp_snp_line_m2;
  wire dp_park_valid_m1;
  wire [IDX_W-1:0] dp_park_idx_m1;
  wire [ID_W-1:0] dp_park_snp_id_m1;
  wire dp_park_unique_m1;
  wire hold_valid;
  wire [LINE_W-1:0] hold_line;
  wire dp_wbq_valid_m1;
  wire [LINE_W-1:0] dp_wbq_line_m1;
  wire dp_wbq_cancel_m2;
  wire dp_vicq_valid_m1;
  wire [GRF_SET_W-1:0] dp_vicq_set_m1;
  wire [GRF_MSHR_IDX_W-1:0] dp_vicq_mshr_m1;
  wire [GRF_WAYS-1:0] dp_vicq_valid_ways_m1;
  wire [GRF_WAYS-1:0] dp_vicq_reserved_m1;
  wire [GRF_PLRU_W-1:0] dp_vicq_plru_m1;
  wire dp_vicq_prefetch_m1;
  wire dp_vic_valid;
  wire [LINE_W-1:0] dp_vic_line;
  wire [GRF_LINE_W-1:0] dp_vic_data;
  wire dp_fill_valid;
  wire [LINE_W-1:0] dp_fill_line;
  wire [GRF_WAY_W-1:0] dp_fill_way;
  wire [1:0] dp_fill_state;
  wire [GRF_MSHR_IDX_W-1:0] dp_fill_mshr;
  wire dp_mpf_done;
  wire dp_mpf_drop;
  wire [GRF_MSHR_IDX_W-1:0] dp_mpf_drop_idx;
  wire dp_lost_valid;
  wire [LINE_W-1:0] dp_lost_line;
  wire [1:0] dp_lost_kind;
  wire mreq_valid;
  wire [LINE_W-1:0] mreq_line;
  wire [1:0] mreq_kind;
  wire mreq_oldest;
  wire [SSN_W-1:0] mreq_ssn;
  wire dp_snp_res_valid_m3;
  wire [ID_W-1:0] dp_snp_res_id_m3;
  wire [2:0] dp_snp_res_resp_m3;
  wire [GRF_LINE_W-1:0] dp_snp_res_data_m3;
  wire dp_snp_res_rel_m3;
  wire [4:0] dp_snp_res_age_m3;
  wire dp_amo_old_valid;
  wire [GRF_DATA_W-1:0] dp_amo_old_data;
  wire [1:0] dp_amo_status;
  wire [GRF_MSHR_IDX_W-1:0] dp_amo_mshr;
  wire dp_pf_issued;
  wire dp_pf_dropped;
  wire dp_prb_res_valid;
  wire [GRF_SB_IDX_W-1:0] dp_prb_res_idx;
  wire dp_prb_res_owned;
  wire [GRF_WAY_W-1:0] dp_prb_res_way;
  wire dp_prb_res_mshr;
  wire dp_prb_res_retry;
  wire [GRF_BANKS-1:0] mp_bank;
  wire [GRF_LINE_BYTES-1:0] mp_ce_lane;
  wire [GRF_LINE_BYTES-1:0] mp_we_lane;
  wire [GRF_DATA_ROW_W-1:0] mp_row;
  wire [GRF_LINE_W-1:0] mp_wdata;
  wire [GRF_BANKS-1:0] mp_bank_next;

  // RRB outputs
  wire rrb_sb_grant_d0;
  wire rrb_lq_grant;
  wire rrb_snp_park_m1;
  wire [IDX_W-1:0] rrb_snp_idx_m1;
  wire rrb_rel_valid;
  wire [IDX_W-1:0] rrb_rel_idx;
  wire [LINE_W-1:0] rrb_rel_line;
  wire [GRF_WAY_W-1:0] rrb_rel_way;
  wire [ID_W-1:0] rrb_rel_snp_id;
  wire rrb_rel_unique;
  wire [3:0] rrb_rel_age;
  wire rrb_rel_drn_hit;
  wire [GRF_WAYS-1:0] rrb_pin_mask;
  wire [GRF_WAYS*SSN_W-1:0] rrb_pin_ptr;
  wire [GRF_WAYS*IDX_W-1:0] rrb_pin_idx;
  wire [GRF_WAYS-1:0] rrb_pin_slot_busy;
  wire rrb_repl_rel_valid;
  wire [GRF_MSHR_IDX_W-1:0] rrb_repl_rel_mshr;
  wire rrb_empty;
  wire rrb_full;
  wire [SSN_W-1:0] rrb_max_ptr;
  wire rrb_max_ptr_valid;
  wire rrb_group_full;
  wire rrb_rel_pending;
  wire rrb_ev_park;
  wire rrb_ev_full;
  wire rrb_clk_gated;

  // SB boundary report, from the environment
  wire sb_bound_valid;
  wire [SSN_W-1:0] sb_bound_ssn;
  wire [SSN_W-1:0] bound_oldest_ssn;

  // SB stand-in for the RRB's line-match rows. SB entry 0 holds line 0 and
  // entry 1 line 1, and one of them is allocated again every cycle, so its
  // row is rewritten with the same line.
  localparam integer SB_ENTRIES = GRF_SB_ENTRIES;
  localparam integer SB_IDX_W = GRF_SB_IDX_W;

  reg sb_turn = 1'b0;
  reg [SB_ENTRIES-1:0] sb_alloc_last = {SB_ENTRIES{1'b0}};
  reg [SB_ENTRIES-1:0] sb_written = {SB_ENTRIES{1'b0}};
  wire [SB_ENTRIES-1:0] sb_alloc_vec = {{(SB_ENTRIES - 1) {1'b0}}, 1'b1} << sb_turn;
  wire [LINE_W-1:0] sb_alloc_line = {{(LINE_W - 1) {1'b0}}, sb_turn};
  wire [SB_ENTRIES-1:0] sb_rrb_same_d0 = {{(SB_ENTRIES - 1) {1'b0}}, 1'b1} << drain_line[0];
  wire [SB_ENTRIES-1:0] sb_lq_same = {{(SB_ENTRIES - 1) {1'b0}}, 1'b1} << lq_rrb_line[0];

  always @(posedge clk) begin
    sb_turn       <= !sb_turn;
    sb_alloc_last <= rst_n ? sb_alloc_vec : {SB_ENTRIES{1'b0}};
    sb_written    <= sb_written | sb_alloc_last;
  end

  // Store pipe stand-in: a drain offered in d0 is taken unless a snoop holds
  // its line or the RRB holds a released snoop of its line still to be
  // handed out (rrb_rel_drn_hit), as in grf_dpipe_st. It is written at the
  // end of d1 if it passes the state check, and is reported in d2.
  reg d1_valid;
  reg d1_bound;
  reg [LINE_W-1:0] d1_line;
  reg d2_written;
  reg d2_bound;

  wire snoop_holds_line = (hold_valid && hold_line == drain_line) ||
      (dp_snp_line_valid_m1 && dp_snp_line_m1 == drain_line) ||
      (dp_snp_line_valid_m2 && dp_snp_line_m2 == drain_line) ||
      rrb_rel_drn_hit;
  wire drain_offer = drain_valid && !snoop_holds_line;
  wire sb_rrb_valid_d0 = drain_offer && drain_ooo;
  wire drain_take = drain_offer && (!drain_ooo || rrb_sb_grant_d0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid   <= 1'b0;
      d1_bound   <= 1'b0;
      d1_line    <= {LINE_W{1'b0}};
      d2_written <= 1'b0;
      d2_bound   <= 1'b0;
    end else begin
      d1_valid   <= drain_take;
      d1_bound   <= drain_take && drain_bound;
      d1_line    <= drain_line;
      d2_written <= d1_valid && drain_pass;
      d2_bound   <= d1_bound;
    end
  end

  // The home returns each RSP and DAT credit one cycle after the flit, and
  // may return a credit it holds at any time
  reg rsp_flit_last;
  reg dat_flit_last;
  reg [3:0] rsp_held;
  reg [3:0] dat_held;

  wire home_rsp_credit = rsp_flit_last || home_rsp_credit_free;
  wire home_dat_credit = dat_flit_last || home_dat_credit_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_flit_last <= 1'b0;
      dat_flit_last <= 1'b0;
      rsp_held      <= 4'd0;
      dat_held      <= 4'd0;
    end else begin
      rsp_flit_last <= lsu_rsp_valid;
      dat_flit_last <= lsu_dat_valid;
      rsp_held      <= rsp_held + lsu_rsp_valid - home_rsp_credit;
      dat_held      <= dat_held + lsu_dat_valid - home_dat_credit;
    end
  end

  grf_coh u_coh (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lsu_req_valid        (lsu_req_valid),
      .lsu_req_opcode       (lsu_req_opcode),
      .lsu_req_txn          (lsu_req_txn),
      .lsu_req_addr         (lsu_req_addr),
      .home_req_credit      (1'b0),
      .lsu_rsp_valid        (lsu_rsp_valid),
      .lsu_rsp_opcode       (lsu_rsp_opcode),
      .lsu_rsp_resp         (lsu_rsp_resp),
      .lsu_rsp_id           (lsu_rsp_id),
      .home_rsp_credit      (home_rsp_credit),
      .lsu_dat_valid        (lsu_dat_valid),
      .lsu_dat_kind         (lsu_dat_kind),
      .lsu_dat_id           (lsu_dat_id),
      .lsu_dat_beat         (lsu_dat_beat),
      .lsu_dat_data         (lsu_dat_data),
      .home_dat_credit      (home_dat_credit),
      .home_snp_valid       (home_snp_valid),
      .home_snp_opcode      (home_snp_opcode),
      .home_snp_id          (home_snp_id),
      .home_snp_addr        (home_snp_addr),
      .lsu_snp_credit       (lsu_snp_credit),
      .home_rspin_valid     (1'b0),
      .home_rspin_opcode    (1'b0),
      .home_rspin_txn       ({GRF_TXN_W{1'b0}}),
      .lsu_rspin_credit     (lsu_rspin_credit),
      .home_dat_valid       (1'b0),
      .home_dat_txn         ({GRF_TXN_W{1'b0}}),
      .home_dat_beat        (1'b0),
      .home_dat_grant       (2'd0),
      .home_dat_error       (1'b0),
      .home_dat_data        ({GRF_BEAT_W{1'b0}}),
      .lsu_datin_credit     (lsu_datin_credit),
      .mshr_req_valid       (1'b0),
      .mshr_req_opcode      (2'd0),
      .mshr_req_txn         ({GRF_TXN_W{1'b0}}),
      .mshr_req_line        ({LINE_W{1'b0}}),
      .coh_req_ready        (coh_req_ready),
      .mshr_wbdat_valid     (1'b0),
      .mshr_wbdat_txn       ({GRF_TXN_W{1'b0}}),
      .mshr_wbdat_beat      (1'b0),
      .mshr_wbdat_data      ({GRF_BEAT_W{1'b0}}),
      .coh_wbdat_ready      (coh_wbdat_ready),
      .mshr_compack_valid   (mshr_compack_valid),
      .mshr_compack_txn     (mshr_compack_txn),
      .coh_compack_ready    (coh_compack_ready),
      .coh_wback_valid      (coh_wback_valid),
      .coh_wback_txn        (coh_wback_txn),
      .coh_fill_valid       (coh_fill_valid),
      .coh_fill_txn         (coh_fill_txn),
      .coh_fill_beat        (coh_fill_beat),
      .coh_fill_grant       (coh_fill_grant),
      .coh_fill_error       (coh_fill_error),
      .coh_fill_data        (coh_fill_data),
      .mshr_fill_ready      (1'b1),
      .coh_snp_valid        (coh_snp_valid),
      .coh_snp_id           (coh_snp_id),
      .coh_snp_line         (coh_snp_line),
      .coh_snp_unique       (coh_snp_unique),
      .dp_snp_ready         (dp_snp_ready),
      .atom_resv_valid      (1'b0),
      .atom_resv_line       ({LINE_W{1'b0}}),
      .atom_resv_hold       (1'b0),
      .dp_snp_res_valid_m3  (dp_snp_res_valid_m3),
      .dp_snp_res_id_m3     (dp_snp_res_id_m3),
      .dp_snp_res_resp_m3   (dp_snp_res_resp_m3),
      .dp_snp_res_data_m3   ({GRF_LINE_W{1'b0}}),
      .dp_snp_res_rel_m3    (dp_snp_res_rel_m3),
      .dp_snp_res_age_m3    (dp_snp_res_age_m3),
      .coh_snp_res_ready    (coh_snp_res_ready),
      .dp_park_valid_m1     (dp_park_valid_m1),
      .dp_rel_ready         (dp_rel_ready),
      .coh_resv_ok          (coh_resv_ok),
      .dp_vicq_valid_m1     (dp_vicq_valid_m1),
      .dp_vicq_set_m1       (dp_vicq_set_m1),
      .dp_vicq_mshr_m1      (dp_vicq_mshr_m1),
      .dp_vicq_valid_ways_m1(dp_vicq_valid_ways_m1),
      .dp_vicq_plru_m1      (dp_vicq_plru_m1),
      .dp_vicq_prefetch_m1  (dp_vicq_prefetch_m1),
      .dp_vicq_reserved_m1  (dp_vicq_reserved_m1),
      .coh_pin_q_set        (coh_pin_q_set),
      .coh_mshr_q_idx       (coh_mshr_q_idx),
      .rrb_pin_mask         (rrb_pin_mask),
      .rrb_pin_ptr          (rrb_pin_ptr),
      .rrb_pin_idx          (rrb_pin_idx),
      .rrb_pin_slot_busy    (rrb_pin_slot_busy),
      .mshr_q_kept          (1'b0),
      .mshr_q_has_store     (1'b0),
      .mshr_q_store_ssn     ({SSN_W{1'b0}}),
      .mshr_q_park_spent    (1'b0),
      .coh_vic_valid_m2     (coh_vic_valid_m2),
      .coh_vic_way_m2       (coh_vic_way_m2),
      .coh_vic_park_m2      (coh_vic_park_m2),
      .coh_vic_drop_m2      (coh_vic_drop_m2),
      .coh_repl_park_valid  (coh_repl_park_valid),
      .coh_repl_park_idx    (coh_repl_park_idx),
      .coh_repl_park_mshr   (coh_repl_park_mshr),
      .coh_repl_park_ptr    (coh_repl_park_ptr),
      .coh_park_lat_valid   (coh_park_lat_valid),
      .coh_park_lat         (coh_park_lat),
      .coh_ev_snoop         (coh_ev_snoop)
  );

  grf_dpipe_mp u_mp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rrb_rel_valid        (rrb_rel_valid),
      .rrb_rel_line         (rrb_rel_line),
      .rrb_rel_snp_id       (rrb_rel_snp_id),
      .rrb_rel_unique       (rrb_rel_unique),
      .rrb_rel_age          (rrb_rel_age),
      .dp_rel_ready         (dp_rel_ready),
      .mshr_mpf_valid       (1'b0),
      .mshr_mpf_idx         ({GRF_MSHR_IDX_W{1'b0}}),
      .mshr_mpf_line        ({LINE_W{1'b0}}),
      .mshr_mpf_beat_mask   ({GRF_BEATS{1'b0}}),
      .mshr_mpf_data        ({GRF_LINE_W{1'b0}}),
      .mshr_mpf_grant       (2'd0),
      .mshr_mpf_prefetch    (1'b0),
      .dp_mpf_ready         (dp_mpf_ready),
      .coh_snp_valid        (coh_snp_valid),
      .coh_snp_id           (coh_snp_id),
      .coh_snp_line         (coh_snp_line),
      .coh_snp_unique       (coh_snp_unique),
      .dp_snp_ready         (dp_snp_ready),
      .atom_mp_valid        (1'b0),
      .atom_mp_type         (3'd0),
      .atom_mp_addr         ({GRF_PA_W{1'b0}}),
      .atom_mp_size         (2'd0),
      .atom_mp_oldest       (1'b0),
      .atom_mp_ssn          ({SSN_W{1'b0}}),
      .dp_mp_ready          (dp_mp_ready),
      .pf_req_valid         (1'b0),
      .pf_req_line          ({LINE_W{1'b0}}),
      .dp_pf_ready          (dp_pf_ready),
      .sb_prb_valid         (1'b0),
      .sb_prb_idx           ({GRF_SB_IDX_W{1'b0}}),
      .sb_prb_line          ({LINE_W{1'b0}}),
      .sb_prb_oldest        (1'b0),
      .sb_prb_ssn           ({SSN_W{1'b0}}),
      .dp_prb_ready         (dp_prb_ready),
      .tag_rd_ce            (tag_rd_ce),
      .tag_rd_set           (tag_rd_set),
      .tag_row              (tag_row[ROW_W-1:0]),
      .tag_wr_valid         (tag_wr_valid),
      .tag_wr_set           (tag_wr_set),
      .tag_wr_row           (tag_wr_row),
      .tag_wr_way           (tag_wr_way),
      .tag_wr_tag           (tag_wr_tag),
      .mesi_q               (mesi_q[GRF_SETS*GRF_WAYS*2-1:0]),
      .plru_q               (plru_q[GRF_SETS*GRF_PLRU_W-1:0]),
      .mp_wr_valid_m2       (m2_wr_valid),
      .mp_wr_set_m2         (m2_wr_set),
      .mp_wr_way_m2         (m2_wr_way),
      .mp_wr_state_m2       (m2_wr_state),
      .mp_wr_valid_m3       (m3_wr_valid),
      .mp_wr_set_m3         (m3_wr_set),
      .mp_wr_way_m3         (m3_wr_way),
      .mp_wr_state_m3       (m3_wr_state),
      .mp_wr_hash_m3        (m3_wr_hash),
      .mp_wr_prefetch_m3    (m3_wr_prefetch),
      .mp_wr_valid_m4       (m4_wr_valid),
      .mp_wr_set_m4         (m4_wr_set),
      .mp_wr_way_m4         (m4_wr_way),
      .use_valid            (3'd0),
      .use_set              ({(3 * GRF_SET_W) {1'b0}}),
      .use_way              ({(3 * GRF_WAY_W) {1'b0}}),
      .use_fresh            (use_fresh),
      .used_valid           (used_valid),
      .used_mshr            (used_mshr),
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
      .drn_valid_d1         (d1_valid),
      .drn_line_d1          (d1_line),
      .drn_written_d2       (d2_written),
      .hold_valid           (hold_valid),
      .hold_line            (hold_line),
      .dp_wbq_valid_m1      (dp_wbq_valid_m1),
      .dp_wbq_line_m1       (dp_wbq_line_m1),
      .mshr_wbq_hit         (mshr_wbq_hit),
      .mshr_wbq_queued      (mshr_wbq_queued),
      .mshr_wbq_data        ({GRF_LINE_W{1'b0}}),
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
      .mreq_valid           (mreq_valid),
      .mreq_line            (mreq_line),
      .mreq_kind            (mreq_kind),
      .mreq_oldest          (mreq_oldest),
      .mreq_ssn             (mreq_ssn),
      .mrsp_valid           (1'b0),
      .mrsp_ok              (1'b0),
      .mrsp_idx             ({GRF_MSHR_IDX_W{1'b0}}),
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
      .atom_amo_new_valid   (1'b0),
      .atom_amo_new_data    ({GRF_DATA_W{1'b0}}),
      .atom_amo_new_write   (1'b0),
      .dp_pf_issued         (dp_pf_issued),
      .dp_pf_dropped        (dp_pf_dropped),
      .dp_prb_res_valid     (dp_prb_res_valid),
      .dp_prb_res_idx       (dp_prb_res_idx),
      .dp_prb_res_owned     (dp_prb_res_owned),
      .dp_prb_res_way       (dp_prb_res_way),
      .dp_prb_res_mshr      (dp_prb_res_mshr),
      .dp_prb_res_retry     (dp_prb_res_retry),
      .bank_rdata           ({GRF_LINE_W{1'b0}}),
      .mp_bank              (mp_bank),
      .mp_ce_lane           (mp_ce_lane),
      .mp_we_lane           (mp_we_lane),
      .mp_row               (mp_row),
      .mp_wdata             (mp_wdata),
      .mp_bank_next         (mp_bank_next)
  );

  grf_rrb u_rrb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_mode_active      (GRF_MODE_TSO_RRB),
      .regs_mode_pending     (1'b0),
      .regs_en_rrb           (1'b1),
      .regs_en_clkgate       (1'b0),
      .sb_rrb_valid_d0       (sb_rrb_valid_d0),
      .sb_rrb_line_d0        (drain_line),
      .sb_rrb_way_d0         ({GRF_WAY_W{1'b0}}),
      .sb_rrb_ptr_d0         (drain_ptr[SSN_W-1:0]),
      .rrb_sb_grant_d0       (rrb_sb_grant_d0),
      .sb_drn_idx_d0         ({{(SB_IDX_W - 1) {1'b0}}, drain_line[0]}),
      .sb_rrb_same_d0        (sb_rrb_same_d0),
      .sb_lq_same            (sb_lq_same),
      .sb_alloc_vec          (sb_alloc_vec),
      .sb_alloc_line         (sb_alloc_line),
      .sb_boundary_valid     (sb_boundary_valid),
      .sb_bound_valid        (sb_bound_valid),
      .sb_bound_ssn          (sb_bound_ssn),
      .lq_rrb_valid          (lq_rrb_valid),
      .lq_rrb_held           (1'b0),
      .lq_rrb_line           (lq_rrb_line),
      .lq_rrb_way            (lq_rrb_way[GRF_WAY_W-1:0]),
      .lq_rrb_ptr            (lq_rrb_ptr[SSN_W-1:0]),
      .rrb_lq_grant          (rrb_lq_grant),
      .sb_ssn_oldest         (sb_ssn_oldest[SSN_W-1:0]),
      .sb_ssn_any            (sb_ssn_any),
      .sq_flush_valid        (sq_flush_valid),
      .sq_flush_ssn          (sq_flush_ssn[SSN_W-1:0]),
      .dp_snp_line_valid_m1  (dp_snp_line_valid_m1),
      .dp_snp_line_m1        (dp_snp_line_m1),
      .dp_snp_unique_m1      (dp_snp_unique_m1),
      .rrb_snp_park_m1       (rrb_snp_park_m1),
      .rrb_snp_idx_m1        (rrb_snp_idx_m1),
      .dp_park_valid_m1      (dp_park_valid_m1),
      .dp_park_idx_m1        (dp_park_idx_m1),
      .dp_park_snp_id_m1     (dp_park_snp_id_m1),
      .dp_park_unique_m1     (dp_park_unique_m1),
      .rrb_rel_valid         (rrb_rel_valid),
      .rrb_rel_idx           (rrb_rel_idx),
      .rrb_rel_line          (rrb_rel_line),
      .rrb_rel_way           (rrb_rel_way),
      .rrb_rel_snp_id        (rrb_rel_snp_id),
      .rrb_rel_unique        (rrb_rel_unique),
      .rrb_rel_age           (rrb_rel_age),
      .rrb_rel_drn_hit       (rrb_rel_drn_hit),
      .dp_rel_ready          (dp_rel_ready),
      .dp_snp_res_valid_m3   (dp_snp_res_valid_m3),
      .dp_snp_res_rel_m3     (dp_snp_res_rel_m3),
      .coh_snp_res_ready     (coh_snp_res_ready),
      .dp_vicq_valid_m1      (dp_vicq_valid_m1),
      .coh_pin_q_set         (coh_pin_q_set),
      .rrb_pin_mask          (rrb_pin_mask),
      .rrb_pin_ptr           (rrb_pin_ptr),
      .rrb_pin_idx           (rrb_pin_idx),
      .rrb_pin_slot_busy     (rrb_pin_slot_busy),
      .coh_repl_park_valid   (coh_repl_park_valid),
      .coh_repl_park_idx     (coh_repl_park_idx),
      .coh_repl_park_mshr    (coh_repl_park_mshr),
      .coh_repl_park_ptr     (coh_repl_park_ptr),
      .mshr_repl_withdraw    (1'b0),
      .mshr_repl_withdraw_idx({GRF_MSHR_IDX_W{1'b0}}),
      .rrb_repl_rel_valid    (rrb_repl_rel_valid),
      .rrb_repl_rel_mshr     (rrb_repl_rel_mshr),
      .rrb_empty             (rrb_empty),
      .rrb_full              (rrb_full),
      .rrb_max_ptr           (rrb_max_ptr),
      .rrb_max_ptr_valid     (rrb_max_ptr_valid),
      .rrb_group_full        (rrb_group_full),
      .rrb_rel_pending       (rrb_rel_pending),
      .rrb_ev_park           (rrb_ev_park),
      .rrb_ev_full           (rrb_ev_full),
      .rrb_clk_gated         (rrb_clk_gated)
  );

  // ==========================================================================
  // Snoops the home has out
  // ==========================================================================

  reg [2:0] snp_credits;
  reg [IDS-1:0] id_line;
  reg [IDS-1:0] id_parked;
  reg [IDX_W-1:0] id_entry[0:IDS-1];
  reg [IDS-1:0] id_data_due;
  reg [IDS-1:0] id_in_pipe;
  reg [IDS-1:0] id_result;
  reg [WAIT_W-1:0] id_wait[0:IDS-1];
  reg [WAIT_W-1:0] id_rsp_wait[0:IDS-1];
  reg [WAIT_W-1:0] id_sat_wait[0:IDS-1];
  reg [IDS-1:0] id_sat_seen;

  wire snp_sent = home_snp_valid;
  wire [1:0] sent_id = home_snp_id[1:0];
  wire rsp_snoop = lsu_rsp_valid && lsu_rsp_opcode == GRF_RSP_SNPRESP;
  wire [1:0] rsp_id = lsu_rsp_id[1:0];
  wire rsp_data = lsu_rsp_resp == GRF_SNPRESP_I_D || lsu_rsp_resp == GRF_SNPRESP_S_D;
  wire dat_snoop = lsu_dat_valid && lsu_dat_kind == GRF_DAT_SNP;
  wire [1:0] dat_id = lsu_dat_id[1:0];
  wire handed = rrb_rel_valid && dp_rel_ready;
  wire [1:0] coh_id = coh_snp_id[1:0];
  wire [1:0] park_id = dp_park_snp_id_m1[1:0];
  wire [1:0] res_id = dp_snp_res_id_m3[1:0];
  wire result_taken = dp_snp_res_valid_m3 && coh_snp_res_ready;

  // ==========================================================================
  // Environment
  // ==========================================================================

  wire started;
  wire [IDS-1:0] id_out;
  wire [RRB-1:0] entry_satisfied;

  // Two release groups alive, each with a parked snoop
  wire [RRB-1:0] entry_valid = u_rrb.entry_valid;
  wire [RRB-1:0] entry_open = u_rrb.entry_open;
  wire [RRB-1:0] entry_home = u_rrb.entry_home;
  wire [RRB*SSN_W-1:0] entry_ptr = u_rrb.entry_ptr;
  wire two_groups_parked = sb_bound_valid && |(entry_valid & entry_open & entry_home) &&
      |(entry_valid & ~entry_open & entry_home);
  reg two_groups_seen;

  // Reset once, four snoop ids and both RRB entries
  grf_formal_env #(
      .RESET_ONCE(1),
      .ID_BITS   (2),
      .ENTRIES   (RRB)
  ) env (
      .clk              (clk),
      .rst_n            (rst_n),
      .started          (started),
      .home_snp_valid   (snp_sent),
      .home_snp_id      (sent_id),
      .rsp_close_valid  (rsp_snoop && !rsp_data),
      .rsp_close_id     (rsp_id),
      .dat_close_valid  (dat_snoop && lsu_dat_beat),
      .dat_close_id     (dat_id),
      .id_out           (id_out),
      .id_closing       (),
      .entry_ptr        (entry_ptr),
      .sb_ssn_oldest    (sb_ssn_oldest[SSN_W-1:0]),
      .sb_ssn_any       (sb_ssn_any),
      .rrb_group_full   (rrb_group_full),
      .rrb_max_ptr      (rrb_max_ptr),
      .rrb_max_ptr_valid(rrb_max_ptr_valid),
      .sq_flush_valid   (sq_flush_valid),
      .sq_flush_ssn     (sq_flush_ssn[SSN_W-1:0]),
      .sb_boundary_valid(sb_boundary_valid),
      .boundary_ssn     (drain_ptr[SSN_W-1:0] + 1'b1),
      .boundary_written (d2_written && d2_bound),
      .satisfied        (entry_satisfied),
      .bound_valid      (sb_bound_valid),
      .bound_ssn        (sb_bound_ssn),
      .bound_oldest_ssn (bound_oldest_ssn)
  );

  integer id;

  reg ck_last;
  reg ck_taken_last;
  reg [3:0] ck_txn_last;
  reg [SSN_W-1:0] oldest_last;
  reg oldest_seen;
  reg any_last;
  reg [SSN_W-1:0] report_last;

  always @(*) begin
    // Four snoop ids and two lines, one in each set
    assume (home_snp_id[ID_W-1:2] == 0);
    assume (home_snp_addr[LINE_W-1:1] == 0);
    assume (drain_line[LINE_W-1:1] == 0);
    assume (lq_rrb_line[LINE_W-1:1] == 0);

    // Credits, fresh ids, and one snoop per line until it is answered
    if (snp_sent) begin
      assume (snp_credits != 3'd0);
      assume (!id_out[sent_id]);
      for (id = 0; id < IDS; id = id + 1) begin
        if (id_out[id]) assume (id_line[id] != home_snp_addr[0]);
      end
    end

    // The home returns no credit it does not hold. Without this the unit's
    // counters wrap to zero and every answer stalls.
    if (home_rsp_credit_free && !rsp_flit_last) assume (rsp_held != 4'd0);
    if (home_dat_credit_free && !dat_flit_last) assume (dat_held != 4'd0);

    // A write-back buffer hit is queued only if it hits
    if (mshr_wbq_queued) assume (mshr_wbq_hit);

    // No drain before both match rows are written
    if (drain_valid) assume (&sb_written);

    // The SB offers a drain in order only with the answer reservation, and
    // every drain of this model may complete the oldest store
    if (drain_valid) assume (coh_resv_ok);

    // An RRB request is made only past an incomplete store, so its pointer
    // is at or after the oldest incomplete SSN and within the SSN window
    if (sb_rrb_valid_d0)
      assume (sb_ssn_any && ssn_at_or_before(sb_ssn_oldest[SSN_W-1:0], drain_ptr[SSN_W-1:0]));
    if (lq_rrb_valid)
      assume (sb_ssn_any && ssn_at_or_before(sb_ssn_oldest[SSN_W-1:0], lq_rrb_ptr[SSN_W-1:0]));

    // A load makes no entry for a line under a snoop in m1 or m2
    if (lq_rrb_valid) begin
      assume (!(dp_snp_line_valid_m1 && dp_snp_line_m1 == lq_rrb_line));
      assume (!(dp_snp_line_valid_m2 && dp_snp_line_m2 == lq_rrb_line));
    end

    // Stores complete in order, a few at a time, and a flush keeps every
    // store that is already complete
    if (sb_ssn_any && oldest_seen) begin
      assume (!ssn_before(sb_ssn_oldest[SSN_W-1:0], oldest_last));
      assume (sb_ssn_oldest[SSN_W-1:0] - oldest_last < 4);
    end
    if (sq_flush_valid) assume (!ssn_before(sq_flush_ssn[SSN_W-1:0], oldest_last - 1'b1));

`ifdef GRF_SNOOP_PARK_BOUND
    // The bound is counted from a store's write. The SB reports a completion
    // in the cycle after the write (d2), so the report moves only then and
    // the count starts one cycle after the write.
    if (started && rst_n && (sb_ssn_any != any_last || sb_ssn_oldest[SSN_W-1:0] != report_last))
      assume (d2_written);
`endif

    // A boundary is marked in the d0 slot of a drain that would pass an older
    // incomplete store, and takes the drain's pointer. It drains later in
    // order, one at a time, once every released request has been answered.
    if (sb_boundary_valid) begin
      assume (!drain_valid);
      assume (sb_ssn_any && ssn_before(sb_ssn_oldest[SSN_W-1:0], drain_ptr[SSN_W-1:0] + 1'b1));
    end
    if (drain_bound) begin
      assume (drain_valid && !drain_ooo && !d1_bound && !d2_bound);
      assume (sb_bound_valid && sb_ssn_oldest[SSN_W-1:0] == bound_oldest_ssn);
      assume (!rrb_rel_pending);
    end

    // CompAck is held until taken
    if (started && ck_last && !ck_taken_last)
      assume (mshr_compack_valid && mshr_compack_txn == ck_txn_last);
  end

  always @(posedge clk) begin
    ck_last       <= rst_n && mshr_compack_valid;
    ck_taken_last <= coh_compack_ready;
    ck_txn_last   <= mshr_compack_txn;
    any_last      <= sb_ssn_any;
    report_last   <= sb_ssn_oldest[SSN_W-1:0];
    if (!rst_n) begin
      oldest_seen <= 1'b0;
      oldest_last <= {SSN_W{1'b0}};
    end else if (sb_ssn_any) begin
      oldest_seen <= 1'b1;
      oldest_last <= sb_ssn_oldest[SSN_W-1:0];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_credits <= GRF_SNP_CREDITS[2:0];
      id_parked <= {IDS{1'b0}};
      id_data_due <= {IDS{1'b0}};
      id_sat_seen <= {IDS{1'b0}};
      id_in_pipe <= {IDS{1'b0}};
      id_result <= {IDS{1'b0}};
      two_groups_seen <= 1'b0;
      for (id = 0; id < IDS; id = id + 1) begin
        id_wait[id]     <= {WAIT_W{1'b0}};
        id_rsp_wait[id] <= {WAIT_W{1'b0}};
        id_sat_wait[id] <= {WAIT_W{1'b0}};
      end
    end else begin
      snp_credits <= snp_credits - snp_sent + lsu_snp_credit;

      // The queue hands each snoop to the pipe once, and the pipe gives one
      // result for each snoop it holds
      if (coh_snp_valid && dp_snp_ready) begin
        assert (coh_snp_id[ID_W-1:2] == 0);
        assert (id_out[coh_id] && !id_in_pipe[coh_id] && !id_parked[coh_id] && !id_result[coh_id]);
      end
      if (result_taken) begin
        assert (dp_snp_res_id_m3[ID_W-1:2] == 0);
        assert (id_in_pipe[res_id] && !id_result[res_id]);
      end

      // Every response and data beat answers a snoop that is out, once
      if (rsp_snoop) begin
        assert (lsu_rsp_id[ID_W-1:2] == 0);
        assert (id_out[rsp_id] && !id_data_due[rsp_id] && id_result[rsp_id]);
      end
      if (dat_snoop) begin
        assert (lsu_dat_id[ID_W-1:2] == 0);
        assert (id_out[dat_id] && id_data_due[dat_id]);
      end

      // Parked once and handed back once, with its own id
      if (dp_park_valid_m1) begin
        assert (dp_park_snp_id_m1[ID_W-1:2] == 0);
        assert (id_in_pipe[park_id] && !id_parked[park_id]);
      end
      if (handed) assert (id_out[rrb_rel_snp_id[1:0]] && id_parked[rrb_rel_snp_id[1:0]]);

      for (id = 0; id < IDS; id = id + 1) begin
        // The pipe parks or answers a snoop it took within the bound, and the
        // agent sends the answer within the bound
        if (id_in_pipe[id]) begin
          id_wait[id] <= id_wait[id] + 1'b1;
        end else begin
          id_wait[id] <= {WAIT_W{1'b0}};
        end
        if (id_result[id]) begin
          id_rsp_wait[id] <= id_rsp_wait[id] + 1'b1;
        end else begin
          id_rsp_wait[id] <= {WAIT_W{1'b0}};
        end
`ifndef GRF_SNOOP_PARK_BOUND
        assert (id_wait[id] < PIPE_BOUND);
        assert (id_rsp_wait[id] < RSP_BOUND);
`endif

        // A parked snoop is answered soon after its pointer is satisfied
        if (id_sat_seen[id] && id_out[id] && !id_data_due[id]) begin
          id_sat_wait[id] <= id_sat_wait[id] + 1'b1;
        end else begin
          id_sat_wait[id] <= {WAIT_W{1'b0}};
        end
`ifdef GRF_SNOOP_PARK_BOUND
        assert (id_sat_wait[id] < PARK_BOUND);
`endif

        if (id_parked[id] && entry_satisfied[id_entry[id]]) id_sat_seen[id] <= 1'b1;
      end

      // Book-keeping
      if (coh_snp_valid && dp_snp_ready) id_in_pipe[coh_id] <= 1'b1;
      if (handed) id_in_pipe[rrb_rel_snp_id[1:0]] <= 1'b1;
      if (dp_park_valid_m1) id_in_pipe[park_id] <= 1'b0;
      if (result_taken) begin
        id_in_pipe[res_id] <= 1'b0;
        id_result[res_id]  <= 1'b1;
      end
      if (rsp_snoop) id_result[rsp_id] <= 1'b0;
      if (dp_park_valid_m1) begin
        id_parked[dp_park_snp_id_m1[1:0]] <= 1'b1;
        id_entry[dp_park_snp_id_m1[1:0]]  <= dp_park_idx_m1;
      end
      if (handed) id_parked[rrb_rel_snp_id[1:0]] <= 1'b0;
      if (rsp_snoop) begin
        if (rsp_data) id_data_due[rsp_id] <= 1'b1;
        id_sat_seen[rsp_id] <= 1'b0;
      end
      if (dat_snoop && lsu_dat_beat) id_data_due[dat_id] <= 1'b0;
      if (snp_sent) id_line[sent_id] <= home_snp_addr[0];

      // Nothing older than the youngest open boundary makes or joins an
      // entry, so every pointer of the open group is at or after it
      if (sb_bound_valid && sb_rrb_valid_d0 && rrb_sb_grant_d0)
        assert (!ssn_before(drain_ptr[SSN_W-1:0], sb_bound_ssn));
      if (sb_bound_valid && lq_rrb_valid && rrb_lq_grant)
        assert (!ssn_before(lq_rrb_ptr[SSN_W-1:0], sb_bound_ssn));
      for (id = 0; id < RRB; id = id + 1) begin
        if (sb_bound_valid && entry_valid[id] && entry_open[id])
          assert (!ssn_before(entry_ptr[id*SSN_W+:SSN_W], sb_bound_ssn));
      end

      if (two_groups_parked) two_groups_seen <= 1'b1;

      // Reachable cases, so that the proof is not empty
      cover (rsp_snoop && dp_park_valid_m1);
      cover (rsp_snoop && id_sat_seen[rsp_id]);
      cover (rsp_snoop && lsu_rsp_resp == GRF_SNPRESP_I_D);
      cover (id_parked[0] && id_parked[1]);
      cover (two_groups_parked);
      cover (rsp_snoop && id_sat_seen[rsp_id] && two_groups_seen);
    end
  end

endmodule
