// ============================================================================
// grf_l2_top.v : private L2 of the Griffin-LSU
// ============================================================================

module grf_l2_top (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    l2_irq,
    l2_req_valid,
    l2_req_opcode,
    l2_req_txn,
    l2_req_addr,
    home_req_credit,
    l2_rsp_valid,
    l2_rsp_opcode,
    l2_rsp_resp,
    l2_rsp_id,
    home_rsp_credit,
    l2_dat_valid,
    l2_dat_kind,
    l2_dat_id,
    l2_dat_beat,
    l2_dat_data,
    home_dat_credit,
    home_snp_valid,
    home_snp_opcode,
    home_snp_id,
    home_snp_addr,
    l2_snp_credit,
    home_rspin_valid,
    home_rspin_opcode,
    home_rspin_txn,
    l2_rspin_credit,
    home_dat_valid,
    home_dat_txn,
    home_dat_beat,
    home_dat_grant,
    home_dat_error,
    home_dat_data,
    l2_datin_credit,
    lsu_req_valid,
    lsu_req_opcode,
    lsu_req_txn,
    lsu_req_addr,
    up_req_credit,
    lsu_rsp_valid,
    lsu_rsp_opcode,
    lsu_rsp_resp,
    lsu_rsp_id,
    up_rsp_credit,
    lsu_dat_valid,
    lsu_dat_kind,
    lsu_dat_id,
    lsu_dat_beat,
    lsu_dat_data,
    up_dat_credit,
    up_snp_valid,
    up_snp_opcode,
    up_snp_id,
    up_snp_addr,
    up_snp_mark,
    up_snp_entry,
    lsu_snp_credit,
    up_rspin_valid,
    up_rspin_opcode,
    up_rspin_txn,
    lsu_rspin_credit,
    up_dat_valid,
    up_dat_txn,
    up_dat_beat,
    up_dat_grant,
    up_dat_error,
    up_dat_data,
    lsu_datin_credit,
    lsu_ent_req_valid,
    lsu_ent_req_idx,
    lsu_ent_req_line,
    lsu_ent_req_store,
    l2_ent_rsp_valid,
    l2_ent_rsp_idx,
    l2_ent_rsp_grant,
    lsu_ent_free_valid,
    lsu_ent_free_idx,
    l2_resv_ok
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer LINE_ADDR_W = GRF_LINE_ADDR_W;
  localparam integer LINE_W = GRF_LINE_W;
  localparam integer BEAT_W = GRF_BEAT_W;
  localparam integer TXN_W = GRF_TXN_W;
  localparam integer SNP_ID_W = GRF_SNP_ID_W;
  localparam integer SET_W = GRF_L2_SET_W;
  localparam integer WAYS = GRF_L2_WAYS;
  localparam integer WAY_W = GRF_L2_WAY_W;
  localparam integer GROUPS = GRF_L2_DATA_GROUPS;
  localparam integer ENTRIES = GRF_L2_MIRROR;
  localparam integer ENTRY_W = GRF_L2_MIRROR_IDX_W;
  localparam integer MISS_W = GRF_L2_MSHR_IDX_W;
  localparam integer SLOT_W = GRF_L2_SNPQ_IDX_W;
  localparam integer UANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer KIND_W = GRF_L2_UP_SNP_KIND_W;
  localparam integer USNP_IDX_W = GRF_L2_UP_SNP_IDX_W;
  localparam integer TAG_IDX_W = GRF_L2_TAG_IDX_W;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  input clk;
  input rst_n;

  // Registers
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [GRF_APB_ADDR_W-1:0] apb_paddr;
  input [GRF_APB_DATA_W-1:0] apb_pwdata;
  output [GRF_APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output l2_irq;

  // Home side
  output l2_req_valid;
  output [GRF_REQ_OPCODE_W-1:0] l2_req_opcode;
  output [TXN_W-1:0] l2_req_txn;
  output [LINE_ADDR_W-1:0] l2_req_addr;
  input home_req_credit;
  output l2_rsp_valid;
  output l2_rsp_opcode;
  output [GRF_SNPRESP_W-1:0] l2_rsp_resp;
  output [SNP_ID_W-1:0] l2_rsp_id;
  input home_rsp_credit;
  output l2_dat_valid;
  output l2_dat_kind;
  output [SNP_ID_W-1:0] l2_dat_id;
  output l2_dat_beat;
  output [BEAT_W-1:0] l2_dat_data;
  input home_dat_credit;
  input home_snp_valid;
  input home_snp_opcode;
  input [SNP_ID_W-1:0] home_snp_id;
  input [LINE_ADDR_W-1:0] home_snp_addr;
  output l2_snp_credit;
  input home_rspin_valid;
  input home_rspin_opcode;
  input [TXN_W-1:0] home_rspin_txn;
  output l2_rspin_credit;
  input home_dat_valid;
  input [TXN_W-1:0] home_dat_txn;
  input home_dat_beat;
  input [GRF_GRANT_W-1:0] home_dat_grant;
  input home_dat_error;
  input [BEAT_W-1:0] home_dat_data;
  output l2_datin_credit;

  // LSU side
  input lsu_req_valid;
  input [GRF_REQ_OPCODE_W-1:0] lsu_req_opcode;
  input [TXN_W-1:0] lsu_req_txn;
  input [LINE_ADDR_W-1:0] lsu_req_addr;
  output up_req_credit;
  input lsu_rsp_valid;
  input lsu_rsp_opcode;
  input [GRF_SNPRESP_W-1:0] lsu_rsp_resp;
  input [SNP_ID_W-1:0] lsu_rsp_id;
  output up_rsp_credit;
  input lsu_dat_valid;
  input lsu_dat_kind;
  input [SNP_ID_W-1:0] lsu_dat_id;
  input lsu_dat_beat;
  input [BEAT_W-1:0] lsu_dat_data;
  output up_dat_credit;
  output up_snp_valid;
  output up_snp_opcode;
  output [SNP_ID_W-1:0] up_snp_id;
  output [LINE_ADDR_W-1:0] up_snp_addr;
  output up_snp_mark;
  output [ENTRY_W-1:0] up_snp_entry;
  input lsu_snp_credit;
  output up_rspin_valid;
  output up_rspin_opcode;
  output [TXN_W-1:0] up_rspin_txn;
  input lsu_rspin_credit;
  output up_dat_valid;
  output [TXN_W-1:0] up_dat_txn;
  output up_dat_beat;
  output [GRF_GRANT_W-1:0] up_dat_grant;
  output up_dat_error;
  output [BEAT_W-1:0] up_dat_data;
  input lsu_datin_credit;

  // Configuration-1 sideband
  input lsu_ent_req_valid;
  input [ENTRY_W-1:0] lsu_ent_req_idx;
  input [LINE_ADDR_W-1:0] lsu_ent_req_line;
  input lsu_ent_req_store;
  output l2_ent_rsp_valid;
  output [ENTRY_W-1:0] l2_ent_rsp_idx;
  output l2_ent_rsp_grant;
  input lsu_ent_free_valid;
  input [ENTRY_W-1:0] lsu_ent_free_idx;
  output l2_resv_ok;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  wire rst_n_sync;

  grf_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // --------------------------------------------------------------------------
  // Port readiness
  // --------------------------------------------------------------------------

  // The units leave reset a cycle before apb_pready rises, as the LSU's do
  // before lsu_core_ready. Every transfer and credit return at the ports is
  // dropped in that cycle, so that the L2 counts from the same cycle as its
  // neighbours.
  reg port_ready;

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      port_ready <= 1'b0;
    end else begin
      port_ready <= 1'b1;
    end
  end

  wire in_apb_psel;
  wire in_home_req_credit;
  wire in_home_rsp_credit;
  wire in_home_dat_credit;
  wire in_home_snp_valid;
  wire in_home_rspin_valid;
  wire in_home_dat_valid;
  wire in_lsu_req_valid;
  wire in_lsu_rsp_valid;
  wire in_lsu_dat_valid;
  wire in_lsu_snp_credit;
  wire in_lsu_rspin_credit;
  wire in_lsu_datin_credit;
  wire in_lsu_ent_req_valid;
  wire in_lsu_ent_free_valid;

  assign in_apb_psel = apb_psel & port_ready;
  assign in_home_req_credit = home_req_credit & port_ready;
  assign in_home_rsp_credit = home_rsp_credit & port_ready;
  assign in_home_dat_credit = home_dat_credit & port_ready;
  assign in_home_snp_valid = home_snp_valid & port_ready;
  assign in_home_rspin_valid = home_rspin_valid & port_ready;
  assign in_home_dat_valid = home_dat_valid & port_ready;
  assign in_lsu_req_valid = lsu_req_valid & port_ready;
  assign in_lsu_rsp_valid = lsu_rsp_valid & port_ready;
  assign in_lsu_dat_valid = lsu_dat_valid & port_ready;
  assign in_lsu_snp_credit = lsu_snp_credit & port_ready;
  assign in_lsu_rspin_credit = lsu_rspin_credit & port_ready;
  assign in_lsu_datin_credit = lsu_datin_credit & port_ready;
  assign in_lsu_ent_req_valid = lsu_ent_req_valid & port_ready;
  assign in_lsu_ent_free_valid = lsu_ent_free_valid & port_ready;

  // --------------------------------------------------------------------------
  // Pipe outputs
  // --------------------------------------------------------------------------

  wire l2p_fill_ready;
  wire l2p_wb_ready;
  wire l2p_rd_ready;
  wire l2p_ent_ready;
  wire l2p_snp_ready;
  wire l2p_vic_ready;
  wire l2p_t1_valid;
  wire [LINE_ADDR_W-1:0] l2p_t1_line;
  wire [SET_W-1:0] l2p_t1_set;
  wire [GROUPS-1:0] l2p_t1_group_use;
  wire [UANS_W-1:0] l2p_t1_ans_idx;
  wire l2p_t2_valid;
  wire [LINE_ADDR_W-1:0] l2p_t2_line;
  wire [SET_W-1:0] l2p_t2_set;
  wire l2p_t2_acc;
  wire [SET_W-1:0] l2p_t2_acc_set;
  wire [WAY_W-1:0] l2p_t2_acc_way;
  wire l2p_t2_wr;
  wire [GRF_L2_WSRC_W-1:0] l2p_t2_wsrc;
  wire l2p_t2_out;
  wire l2p_t2_out_src;
  wire [GRF_L2_DEST_W-1:0] l2p_t2_out_dest;
  wire [TAG_IDX_W-1:0] l2p_t2_out_tag;
  wire l2p_t2_rsp_valid;
  wire [TXN_W-1:0] l2p_t2_rsp_txn;
  wire [GRF_GRANT_W-1:0] l2p_t2_rsp_grant;
  wire l2p_t2_rd_done;
  wire l2p_t2_rd_held;
  wire [TXN_W-1:0] l2p_t2_rd_txn;
  wire l2p_t2_wb_done;
  wire [TXN_W-1:0] l2p_t2_wb_txn;
  wire l2p_t2_usnp_valid;
  wire l2p_t2_usnp_unique;
  wire [LINE_ADDR_W-1:0] l2p_t2_usnp_line;
  wire [KIND_W-1:0] l2p_t2_usnp_kind;
  wire [USNP_IDX_W-1:0] l2p_t2_usnp_idx;
  wire l2p_t2_ans_release;
  wire l2p_t2_snp_valid;
  wire [SLOT_W-1:0] l2p_t2_snp_slot;
  wire l2p_t2_snp_done;
  wire l2p_t2_snp_marked;
  wire [GRF_L2_SNPOUT_W-1:0] l2p_t2_snp_out;
  wire [ENTRY_W-1:0] l2p_t2_snp_entry;
  wire l2p_t2_snp_dirty;
  wire [GRF_SNPRESP_W-1:0] l2p_t2_snp_resp;
  wire [GRF_L2_ADSRC_W-1:0] l2p_t2_snp_adsrc;
  wire [TAG_IDX_W-1:0] l2p_t2_snp_adidx;
  wire l2p_t2_ans_claim;
  wire l2p_t2_miss_valid;
  wire [MISS_W-1:0] l2p_t2_miss_idx;
  wire [LINE_ADDR_W-1:0] l2p_t2_miss_line;
  wire l2p_t2_miss_unique;
  wire [WAY_W-1:0] l2p_t2_miss_way;
  wire [GRF_L2_VIC_W-1:0] l2p_t2_miss_vic;
  wire [LINE_ADDR_W-1:0] l2p_t2_miss_vic_line;
  wire l2p_t2_vic_valid;
  wire [MISS_W-1:0] l2p_t2_vic_idx;
  wire [GRF_L2_VIC_W-1:0] l2p_t2_vic_out;
  wire l2p_t2_wbb_claim;
  wire l2p_t2_wbb_dirty;
  wire l2p_t2_wbq_cancel;
  wire l2p_t2_fill_done;
  wire [MISS_W-1:0] l2p_t2_fill_idx;
  wire l2p_t2_grant_valid;
  wire l2p_t2_grant;
  wire [ENTRY_W-1:0] l2p_t2_grant_idx;
  wire [WAY_W-1:0] l2p_t2_grant_way;
  wire l2p_t2_grant_store;
  wire [GRF_L2_REFUSE_W-1:0] l2p_t2_refuse_cause;
  wire l2p_t2_park_valid;
  wire [ENTRY_W-1:0] l2p_t2_park_idx;
  wire l2p_t2_parkdone_valid;
  wire [ENTRY_W-1:0] l2p_t2_parkdone_idx;
  wire l2p_ev_hit;
  wire l2p_ev_snp_filter;
  wire l2p_ev_snp_to_lsu;
  wire l2p_ev_parked;
  wire l2p_ev_recall;
  wire l2p_ev_wb_in;
  wire l2p_ev_ent_grant;
  wire l2p_ev_ent_refuse;
  wire l2p_proto_valid;
  wire [LINE_ADDR_W-1:0] l2p_proto_line;

  // --------------------------------------------------------------------------
  // Data unit outputs
  // --------------------------------------------------------------------------

  wire l2d_d2_valid;
  wire [GRF_L2_DEST_W-1:0] l2d_d2_dest;
  wire [TAG_IDX_W-1:0] l2d_d2_tag;
  wire [LINE_W-1:0] l2d_d2_data;
  wire [GROUPS-1:0] l2d_group_gated;

  // --------------------------------------------------------------------------
  // Up unit outputs
  // --------------------------------------------------------------------------

  wire l2u_rd_valid;
  wire [TXN_W-1:0] l2u_rd_txn;
  wire [LINE_ADDR_W-1:0] l2u_rd_line;
  wire l2u_rd_unique;
  wire l2u_wb_valid;
  wire [TXN_W-1:0] l2u_wb_txn;
  wire [LINE_ADDR_W-1:0] l2u_wb_line;
  wire [LINE_W-1:0] l2u_t2_wb_data;
  wire [LINE_W-1:0] l2u_t2_ans_data;
  wire l2u_t2_unacked;
  wire l2u_t2_wbpend;
  wire l2u_rsp_room;
  wire l2u_snpq_room;
  wire l2u_ans_valid;
  wire [KIND_W-1:0] l2u_ans_kind;
  wire [USNP_IDX_W-1:0] l2u_ans_idx;
  wire [GRF_SNPRESP_W-1:0] l2u_ans_resp;
  wire l2u_ansdat_valid;
  wire [KIND_W-1:0] l2u_ansdat_kind;
  wire [USNP_IDX_W-1:0] l2u_ansdat_idx;
  wire [UANS_W-1:0] l2u_ansdat_line;
  wire l2u_fwd_valid;
  wire [ENTRY_W-1:0] l2u_fwd_entry;
  wire [GRF_SNPRESP_W-1:0] l2u_fwd_resp;
  wire [LINE_W-1:0] l2u_ansbuf_data;
  wire l2u_compack_valid;
  wire l2u_proto_valid;
  wire [LINE_ADDR_W-1:0] l2u_proto_line;

  // --------------------------------------------------------------------------
  // Home-side agent outputs
  // --------------------------------------------------------------------------

  wire l2c_snp_valid;
  wire [SLOT_W-1:0] l2c_snp_slot;
  wire [ENTRY_W-1:0] l2c_snp_entry;
  wire [LINE_ADDR_W-1:0] l2c_snp_line;
  wire l2c_snp_unique;
  wire l2c_snp_done;
  wire l2c_snp_marked;
  wire [GRF_SNPRESP_W-1:0] l2c_snp_lsu_resp;
  wire l2c_snp_ans_valid;
  wire [UANS_W-1:0] l2c_snp_ans_idx;
  wire l2c_snp_released;
  wire l2c_t2_busy;
  wire [ENTRIES-1:0] l2c_park_used;
  wire l2c_ans_room;
  wire [UANS_W-1:0] l2c_ansbuf_idx;
  wire l2c_ans_release;
  wire [UANS_W-1:0] l2c_ans_release_idx;
  wire l2c_req_ready;
  wire l2c_wbdat_ready;
  wire l2c_compack_ready;
  wire [GRF_L2_MSHR_ENTRIES-1:0] l2c_compack_owed;
  wire l2c_fill_valid;
  wire [TXN_W-1:0] l2c_fill_txn;
  wire l2c_fill_beat;
  wire [GRF_GRANT_W-1:0] l2c_fill_grant;
  wire l2c_fill_error;
  wire [BEAT_W-1:0] l2c_fill_data;
  wire l2c_wback_valid;
  wire [TXN_W-1:0] l2c_wback_txn;
  wire l2c_ev_snoop;

  // --------------------------------------------------------------------------
  // Miss unit outputs
  // --------------------------------------------------------------------------

  wire l2m_fill_valid;
  wire [MISS_W-1:0] l2m_fill_idx;
  wire [LINE_ADDR_W-1:0] l2m_fill_line;
  wire [WAY_W-1:0] l2m_fill_way;
  wire [GRF_GRANT_W-1:0] l2m_fill_grant;
  wire [LINE_W-1:0] l2m_t2_fill_data;
  wire l2m_vic_valid;
  wire [MISS_W-1:0] l2m_vic_idx;
  wire [LINE_ADDR_W-1:0] l2m_vic_line;
  wire [WAY_W-1:0] l2m_vic_way;
  wire l2m_vic_evict;
  wire l2m_vic_ans_valid;
  wire [UANS_W-1:0] l2m_vic_ans_idx;
  wire l2m_t2_victim;
  wire l2m_t2_recall_out;
  wire [WAYS-1:0] l2m_t2_reserved;
  wire l2m_t2_wbq_hit;
  wire l2m_t2_wbq_queued;
  wire [LINE_W-1:0] l2m_t2_wbb_data;
  wire l2m_wbb_room;
  wire l2m_req_valid;
  wire [GRF_REQ_OPCODE_W-1:0] l2m_req_opcode;
  wire [TXN_W-1:0] l2m_req_txn;
  wire [LINE_ADDR_W-1:0] l2m_req_line;
  wire l2m_wbdat_valid;
  wire [TXN_W-1:0] l2m_wbdat_txn;
  wire l2m_wbdat_beat;
  wire [BEAT_W-1:0] l2m_wbdat_data;
  wire l2m_compack_valid;
  wire [TXN_W-1:0] l2m_compack_txn;
  wire l2m_fill_beat_ready;
  wire l2m_err_valid;
  wire [TXN_W-1:0] l2m_err_txn;
  wire [LINE_ADDR_W-1:0] l2m_err_line;
  wire l2m_ev_miss;
  wire l2m_ev_wb_out;

  // --------------------------------------------------------------------------
  // Mirror and register outputs
  // --------------------------------------------------------------------------

  wire l2k_ent_valid;
  wire [ENTRY_W-1:0] l2k_ent_idx;
  wire [LINE_ADDR_W-1:0] l2k_ent_line;
  wire l2k_ent_store;
  wire l2k_t2_match;
  wire [ENTRY_W-1:0] l2k_t2_match_idx;
  wire l2k_t2_match_store;
  wire [WAYS-1:0] l2k_t2_pin_mask;
  wire l2k_t2_pins_full;
  wire l2k_clk_gated;

  wire l2r_en_grant;
  wire l2r_en_clkgate;
  wire l2r_force_on;

  // --------------------------------------------------------------------------
  // Tag pipeline
  // --------------------------------------------------------------------------

  grf_l2_pipe u_pipe (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .l2u_rd_valid         (l2u_rd_valid),
      .l2u_rd_txn           (l2u_rd_txn),
      .l2u_rd_line          (l2u_rd_line),
      .l2u_rd_unique        (l2u_rd_unique),
      .l2u_wb_valid         (l2u_wb_valid),
      .l2u_wb_txn           (l2u_wb_txn),
      .l2u_wb_line          (l2u_wb_line),
      .l2u_t2_unacked       (l2u_t2_unacked),
      .l2u_t2_wbpend        (l2u_t2_wbpend),
      .l2u_rsp_room         (l2u_rsp_room),
      .l2u_snpq_room        (l2u_snpq_room),
      .l2c_snp_valid        (l2c_snp_valid),
      .l2c_snp_slot         (l2c_snp_slot),
      .l2c_snp_entry        (l2c_snp_entry),
      .l2c_snp_line         (l2c_snp_line),
      .l2c_snp_unique       (l2c_snp_unique),
      .l2c_snp_done         (l2c_snp_done),
      .l2c_snp_marked       (l2c_snp_marked),
      .l2c_snp_lsu_resp     (l2c_snp_lsu_resp),
      .l2c_snp_ans_valid    (l2c_snp_ans_valid),
      .l2c_snp_ans_idx      (l2c_snp_ans_idx),
      .l2c_snp_released     (l2c_snp_released),
      .l2c_t2_busy          (l2c_t2_busy),
      .l2c_park_used        (l2c_park_used),
      .l2c_ans_room         (l2c_ans_room),
      .l2m_fill_valid       (l2m_fill_valid),
      .l2m_fill_idx         (l2m_fill_idx),
      .l2m_fill_line        (l2m_fill_line),
      .l2m_fill_way         (l2m_fill_way),
      .l2m_fill_grant       (l2m_fill_grant),
      .l2m_vic_valid        (l2m_vic_valid),
      .l2m_vic_idx          (l2m_vic_idx),
      .l2m_vic_line         (l2m_vic_line),
      .l2m_vic_way          (l2m_vic_way),
      .l2m_vic_evict        (l2m_vic_evict),
      .l2m_vic_ans_valid    (l2m_vic_ans_valid),
      .l2m_vic_ans_idx      (l2m_vic_ans_idx),
      .l2m_t2_victim        (l2m_t2_victim),
      .l2m_t2_recall_out    (l2m_t2_recall_out),
      .l2m_t2_reserved      (l2m_t2_reserved),
      .l2m_t2_wbq_hit       (l2m_t2_wbq_hit),
      .l2m_t2_wbq_queued    (l2m_t2_wbq_queued),
      .l2m_wbb_room         (l2m_wbb_room),
      .l2k_ent_valid        (l2k_ent_valid),
      .l2k_ent_idx          (l2k_ent_idx),
      .l2k_ent_line         (l2k_ent_line),
      .l2k_ent_store        (l2k_ent_store),
      .l2k_t2_match         (l2k_t2_match),
      .l2k_t2_match_idx     (l2k_t2_match_idx),
      .l2k_t2_match_store   (l2k_t2_match_store),
      .l2k_t2_pin_mask      (l2k_t2_pin_mask),
      .l2k_t2_pins_full     (l2k_t2_pins_full),
      .l2r_en_grant         (l2r_en_grant),
      .l2p_fill_ready       (l2p_fill_ready),
      .l2p_wb_ready         (l2p_wb_ready),
      .l2p_rd_ready         (l2p_rd_ready),
      .l2p_ent_ready        (l2p_ent_ready),
      .l2p_snp_ready        (l2p_snp_ready),
      .l2p_vic_ready        (l2p_vic_ready),
      .l2p_t1_valid         (l2p_t1_valid),
      .l2p_t1_line          (l2p_t1_line),
      .l2p_t1_set           (l2p_t1_set),
      .l2p_t1_group_use     (l2p_t1_group_use),
      .l2p_t1_ans_idx       (l2p_t1_ans_idx),
      .l2p_t2_valid         (l2p_t2_valid),
      .l2p_t2_line          (l2p_t2_line),
      .l2p_t2_set           (l2p_t2_set),
      .l2p_t2_acc           (l2p_t2_acc),
      .l2p_t2_acc_set       (l2p_t2_acc_set),
      .l2p_t2_acc_way       (l2p_t2_acc_way),
      .l2p_t2_wr            (l2p_t2_wr),
      .l2p_t2_wsrc          (l2p_t2_wsrc),
      .l2p_t2_out           (l2p_t2_out),
      .l2p_t2_out_src       (l2p_t2_out_src),
      .l2p_t2_out_dest      (l2p_t2_out_dest),
      .l2p_t2_out_tag       (l2p_t2_out_tag),
      .l2p_t2_rsp_valid     (l2p_t2_rsp_valid),
      .l2p_t2_rsp_txn       (l2p_t2_rsp_txn),
      .l2p_t2_rsp_grant     (l2p_t2_rsp_grant),
      .l2p_t2_rd_done       (l2p_t2_rd_done),
      .l2p_t2_rd_held       (l2p_t2_rd_held),
      .l2p_t2_rd_txn        (l2p_t2_rd_txn),
      .l2p_t2_wb_done       (l2p_t2_wb_done),
      .l2p_t2_wb_txn        (l2p_t2_wb_txn),
      .l2p_t2_usnp_valid    (l2p_t2_usnp_valid),
      .l2p_t2_usnp_unique   (l2p_t2_usnp_unique),
      .l2p_t2_usnp_line     (l2p_t2_usnp_line),
      .l2p_t2_usnp_kind     (l2p_t2_usnp_kind),
      .l2p_t2_usnp_idx      (l2p_t2_usnp_idx),
      .l2p_t2_ans_release   (l2p_t2_ans_release),
      .l2p_t2_snp_valid     (l2p_t2_snp_valid),
      .l2p_t2_snp_slot      (l2p_t2_snp_slot),
      .l2p_t2_snp_done      (l2p_t2_snp_done),
      .l2p_t2_snp_marked    (l2p_t2_snp_marked),
      .l2p_t2_snp_out       (l2p_t2_snp_out),
      .l2p_t2_snp_entry     (l2p_t2_snp_entry),
      .l2p_t2_snp_dirty     (l2p_t2_snp_dirty),
      .l2p_t2_snp_resp      (l2p_t2_snp_resp),
      .l2p_t2_snp_adsrc     (l2p_t2_snp_adsrc),
      .l2p_t2_snp_adidx     (l2p_t2_snp_adidx),
      .l2p_t2_ans_claim     (l2p_t2_ans_claim),
      .l2p_t2_miss_valid    (l2p_t2_miss_valid),
      .l2p_t2_miss_idx      (l2p_t2_miss_idx),
      .l2p_t2_miss_line     (l2p_t2_miss_line),
      .l2p_t2_miss_unique   (l2p_t2_miss_unique),
      .l2p_t2_miss_way      (l2p_t2_miss_way),
      .l2p_t2_miss_vic      (l2p_t2_miss_vic),
      .l2p_t2_miss_vic_line (l2p_t2_miss_vic_line),
      .l2p_t2_vic_valid     (l2p_t2_vic_valid),
      .l2p_t2_vic_idx       (l2p_t2_vic_idx),
      .l2p_t2_vic_out       (l2p_t2_vic_out),
      .l2p_t2_wbb_claim     (l2p_t2_wbb_claim),
      .l2p_t2_wbb_dirty     (l2p_t2_wbb_dirty),
      .l2p_t2_wbq_cancel    (l2p_t2_wbq_cancel),
      .l2p_t2_fill_done     (l2p_t2_fill_done),
      .l2p_t2_fill_idx      (l2p_t2_fill_idx),
      .l2p_t2_grant_valid   (l2p_t2_grant_valid),
      .l2p_t2_grant         (l2p_t2_grant),
      .l2p_t2_grant_idx     (l2p_t2_grant_idx),
      .l2p_t2_grant_way     (l2p_t2_grant_way),
      .l2p_t2_grant_store   (l2p_t2_grant_store),
      .l2p_t2_refuse_cause  (l2p_t2_refuse_cause),
      .l2p_t2_park_valid    (l2p_t2_park_valid),
      .l2p_t2_park_idx      (l2p_t2_park_idx),
      .l2p_t2_parkdone_valid(l2p_t2_parkdone_valid),
      .l2p_t2_parkdone_idx  (l2p_t2_parkdone_idx),
      .l2p_ev_hit           (l2p_ev_hit),
      .l2p_ev_snp_filter    (l2p_ev_snp_filter),
      .l2p_ev_snp_to_lsu    (l2p_ev_snp_to_lsu),
      .l2p_ev_parked        (l2p_ev_parked),
      .l2p_ev_recall        (l2p_ev_recall),
      .l2p_ev_wb_in         (l2p_ev_wb_in),
      .l2p_ev_ent_grant     (l2p_ev_ent_grant),
      .l2p_ev_ent_refuse    (l2p_ev_ent_refuse),
      .l2p_proto_valid      (l2p_proto_valid),
      .l2p_proto_line       (l2p_proto_line)
  );

  // --------------------------------------------------------------------------
  // Data array
  // --------------------------------------------------------------------------

  grf_l2_data u_data (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .l2p_t1_group_use(l2p_t1_group_use),
      .l2p_t2_acc      (l2p_t2_acc),
      .l2p_t2_acc_set  (l2p_t2_acc_set),
      .l2p_t2_acc_way  (l2p_t2_acc_way),
      .l2p_t2_wr       (l2p_t2_wr),
      .l2p_t2_wsrc     (l2p_t2_wsrc),
      .l2p_t2_out      (l2p_t2_out),
      .l2p_t2_out_src  (l2p_t2_out_src),
      .l2p_t2_out_dest (l2p_t2_out_dest),
      .l2p_t2_out_tag  (l2p_t2_out_tag),
      .l2m_t2_fill_data(l2m_t2_fill_data),
      .l2m_t2_wbb_data (l2m_t2_wbb_data),
      .l2u_t2_wb_data  (l2u_t2_wb_data),
      .l2u_t2_ans_data (l2u_t2_ans_data),
      .l2r_en_clkgate  (l2r_en_clkgate),
      .l2r_force_on    (l2r_force_on),
      .l2d_d2_valid    (l2d_d2_valid),
      .l2d_d2_dest     (l2d_d2_dest),
      .l2d_d2_tag      (l2d_d2_tag),
      .l2d_d2_data     (l2d_d2_data),
      .l2d_group_gated (l2d_group_gated)
  );

  // --------------------------------------------------------------------------
  // LSU side
  // --------------------------------------------------------------------------

  grf_l2_up u_up (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .lsu_req_valid      (in_lsu_req_valid),
      .lsu_req_opcode     (lsu_req_opcode),
      .lsu_req_txn        (lsu_req_txn),
      .lsu_req_addr       (lsu_req_addr),
      .up_req_credit      (up_req_credit),
      .lsu_rsp_valid      (in_lsu_rsp_valid),
      .lsu_rsp_opcode     (lsu_rsp_opcode),
      .lsu_rsp_resp       (lsu_rsp_resp),
      .lsu_rsp_id         (lsu_rsp_id),
      .up_rsp_credit      (up_rsp_credit),
      .lsu_dat_valid      (in_lsu_dat_valid),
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
      .lsu_snp_credit     (in_lsu_snp_credit),
      .up_rspin_valid     (up_rspin_valid),
      .up_rspin_opcode    (up_rspin_opcode),
      .up_rspin_txn       (up_rspin_txn),
      .lsu_rspin_credit   (in_lsu_rspin_credit),
      .up_dat_valid       (up_dat_valid),
      .up_dat_txn         (up_dat_txn),
      .up_dat_beat        (up_dat_beat),
      .up_dat_grant       (up_dat_grant),
      .up_dat_error       (up_dat_error),
      .up_dat_data        (up_dat_data),
      .lsu_datin_credit   (in_lsu_datin_credit),
      .l2u_rd_valid       (l2u_rd_valid),
      .l2u_rd_txn         (l2u_rd_txn),
      .l2u_rd_line        (l2u_rd_line),
      .l2u_rd_unique      (l2u_rd_unique),
      .l2u_wb_valid       (l2u_wb_valid),
      .l2u_wb_txn         (l2u_wb_txn),
      .l2u_wb_line        (l2u_wb_line),
      .l2u_t2_wb_data     (l2u_t2_wb_data),
      .l2u_t2_ans_data    (l2u_t2_ans_data),
      .l2u_t2_unacked     (l2u_t2_unacked),
      .l2u_t2_wbpend      (l2u_t2_wbpend),
      .l2u_rsp_room       (l2u_rsp_room),
      .l2u_snpq_room      (l2u_snpq_room),
      .l2u_ans_valid      (l2u_ans_valid),
      .l2u_ans_kind       (l2u_ans_kind),
      .l2u_ans_idx        (l2u_ans_idx),
      .l2u_ans_resp       (l2u_ans_resp),
      .l2u_ansdat_valid   (l2u_ansdat_valid),
      .l2u_ansdat_kind    (l2u_ansdat_kind),
      .l2u_ansdat_idx     (l2u_ansdat_idx),
      .l2u_ansdat_line    (l2u_ansdat_line),
      .l2u_fwd_valid      (l2u_fwd_valid),
      .l2u_fwd_entry      (l2u_fwd_entry),
      .l2u_fwd_resp       (l2u_fwd_resp),
      .l2u_ansbuf_data    (l2u_ansbuf_data),
      .l2u_compack_valid  (l2u_compack_valid),
      .l2u_proto_valid    (l2u_proto_valid),
      .l2u_proto_line     (l2u_proto_line),
      .l2p_rd_ready       (l2p_rd_ready),
      .l2p_wb_ready       (l2p_wb_ready),
      .l2p_t1_valid       (l2p_t1_valid),
      .l2p_t1_line        (l2p_t1_line),
      .l2p_t1_ans_idx     (l2p_t1_ans_idx),
      .l2p_t2_rsp_valid   (l2p_t2_rsp_valid),
      .l2p_t2_rsp_txn     (l2p_t2_rsp_txn),
      .l2p_t2_rsp_grant   (l2p_t2_rsp_grant),
      .l2p_t2_rd_done     (l2p_t2_rd_done),
      .l2p_t2_rd_held     (l2p_t2_rd_held),
      .l2p_t2_rd_txn      (l2p_t2_rd_txn),
      .l2p_t2_wb_done     (l2p_t2_wb_done),
      .l2p_t2_wb_txn      (l2p_t2_wb_txn),
      .l2p_t2_usnp_valid  (l2p_t2_usnp_valid),
      .l2p_t2_usnp_unique (l2p_t2_usnp_unique),
      .l2p_t2_usnp_line   (l2p_t2_usnp_line),
      .l2p_t2_usnp_kind   (l2p_t2_usnp_kind),
      .l2p_t2_usnp_idx    (l2p_t2_usnp_idx),
      .l2p_t2_ans_release (l2p_t2_ans_release),
      .l2d_d2_valid       (l2d_d2_valid),
      .l2d_d2_dest        (l2d_d2_dest),
      .l2d_d2_tag         (l2d_d2_tag),
      .l2d_d2_data        (l2d_d2_data),
      .l2m_err_valid      (l2m_err_valid),
      .l2m_err_txn        (l2m_err_txn),
      .l2c_ansbuf_idx     (l2c_ansbuf_idx),
      .l2c_ans_release    (l2c_ans_release),
      .l2c_ans_release_idx(l2c_ans_release_idx)
  );

  // --------------------------------------------------------------------------
  // Home side
  // --------------------------------------------------------------------------

  grf_l2_coh u_coh (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .l2_req_valid       (l2_req_valid),
      .l2_req_opcode      (l2_req_opcode),
      .l2_req_txn         (l2_req_txn),
      .l2_req_addr        (l2_req_addr),
      .home_req_credit    (in_home_req_credit),
      .l2_rsp_valid       (l2_rsp_valid),
      .l2_rsp_opcode      (l2_rsp_opcode),
      .l2_rsp_resp        (l2_rsp_resp),
      .l2_rsp_id          (l2_rsp_id),
      .home_rsp_credit    (in_home_rsp_credit),
      .l2_dat_valid       (l2_dat_valid),
      .l2_dat_kind        (l2_dat_kind),
      .l2_dat_id          (l2_dat_id),
      .l2_dat_beat        (l2_dat_beat),
      .l2_dat_data        (l2_dat_data),
      .home_dat_credit    (in_home_dat_credit),
      .home_snp_valid     (in_home_snp_valid),
      .home_snp_opcode    (home_snp_opcode),
      .home_snp_id        (home_snp_id),
      .home_snp_addr      (home_snp_addr),
      .l2_snp_credit      (l2_snp_credit),
      .home_rspin_valid   (in_home_rspin_valid),
      .home_rspin_opcode  (home_rspin_opcode),
      .home_rspin_txn     (home_rspin_txn),
      .l2_rspin_credit    (l2_rspin_credit),
      .home_dat_valid     (in_home_dat_valid),
      .home_dat_txn       (home_dat_txn),
      .home_dat_beat      (home_dat_beat),
      .home_dat_grant     (home_dat_grant),
      .home_dat_error     (home_dat_error),
      .home_dat_data      (home_dat_data),
      .l2_datin_credit    (l2_datin_credit),
      .l2_resv_ok         (l2_resv_ok),
      .lsu_ent_free_valid (in_lsu_ent_free_valid),
      .lsu_ent_free_idx   (lsu_ent_free_idx),
      .l2c_snp_valid      (l2c_snp_valid),
      .l2c_snp_slot       (l2c_snp_slot),
      .l2c_snp_entry      (l2c_snp_entry),
      .l2c_snp_line       (l2c_snp_line),
      .l2c_snp_unique     (l2c_snp_unique),
      .l2c_snp_done       (l2c_snp_done),
      .l2c_snp_marked     (l2c_snp_marked),
      .l2c_snp_lsu_resp   (l2c_snp_lsu_resp),
      .l2c_snp_ans_valid  (l2c_snp_ans_valid),
      .l2c_snp_ans_idx    (l2c_snp_ans_idx),
      .l2c_snp_released   (l2c_snp_released),
      .l2c_t2_busy        (l2c_t2_busy),
      .l2c_park_used      (l2c_park_used),
      .l2c_ans_room       (l2c_ans_room),
      .l2c_ansbuf_idx     (l2c_ansbuf_idx),
      .l2c_ans_release    (l2c_ans_release),
      .l2c_ans_release_idx(l2c_ans_release_idx),
      .l2c_req_ready      (l2c_req_ready),
      .l2c_wbdat_ready    (l2c_wbdat_ready),
      .l2c_compack_ready  (l2c_compack_ready),
      .l2c_compack_owed   (l2c_compack_owed),
      .l2c_fill_valid     (l2c_fill_valid),
      .l2c_fill_txn       (l2c_fill_txn),
      .l2c_fill_beat      (l2c_fill_beat),
      .l2c_fill_grant     (l2c_fill_grant),
      .l2c_fill_error     (l2c_fill_error),
      .l2c_fill_data      (l2c_fill_data),
      .l2c_wback_valid    (l2c_wback_valid),
      .l2c_wback_txn      (l2c_wback_txn),
      .l2c_ev_snoop       (l2c_ev_snoop),
      .l2p_snp_ready      (l2p_snp_ready),
      .l2p_t1_valid       (l2p_t1_valid),
      .l2p_t1_line        (l2p_t1_line),
      .l2p_t2_snp_valid   (l2p_t2_snp_valid),
      .l2p_t2_snp_slot    (l2p_t2_snp_slot),
      .l2p_t2_snp_done    (l2p_t2_snp_done),
      .l2p_t2_snp_marked  (l2p_t2_snp_marked),
      .l2p_t2_snp_out     (l2p_t2_snp_out),
      .l2p_t2_snp_entry   (l2p_t2_snp_entry),
      .l2p_t2_snp_dirty   (l2p_t2_snp_dirty),
      .l2p_t2_snp_resp    (l2p_t2_snp_resp),
      .l2p_t2_snp_adsrc   (l2p_t2_snp_adsrc),
      .l2p_t2_snp_adidx   (l2p_t2_snp_adidx),
      .l2p_t2_ans_claim   (l2p_t2_ans_claim),
      .l2d_d2_valid       (l2d_d2_valid),
      .l2d_d2_dest        (l2d_d2_dest),
      .l2d_d2_tag         (l2d_d2_tag),
      .l2d_d2_data        (l2d_d2_data),
      .l2u_ans_valid      (l2u_ans_valid),
      .l2u_ans_kind       (l2u_ans_kind),
      .l2u_ans_idx        (l2u_ans_idx),
      .l2u_ans_resp       (l2u_ans_resp),
      .l2u_ansdat_valid   (l2u_ansdat_valid),
      .l2u_ansdat_kind    (l2u_ansdat_kind),
      .l2u_ansdat_idx     (l2u_ansdat_idx),
      .l2u_ansdat_line    (l2u_ansdat_line),
      .l2u_fwd_valid      (l2u_fwd_valid),
      .l2u_fwd_entry      (l2u_fwd_entry),
      .l2u_fwd_resp       (l2u_fwd_resp),
      .l2u_ansbuf_data    (l2u_ansbuf_data),
      .l2m_req_valid      (l2m_req_valid),
      .l2m_req_opcode     (l2m_req_opcode),
      .l2m_req_txn        (l2m_req_txn),
      .l2m_req_line       (l2m_req_line),
      .l2m_wbdat_valid    (l2m_wbdat_valid),
      .l2m_wbdat_txn      (l2m_wbdat_txn),
      .l2m_wbdat_beat     (l2m_wbdat_beat),
      .l2m_wbdat_data     (l2m_wbdat_data),
      .l2m_compack_valid  (l2m_compack_valid),
      .l2m_compack_txn    (l2m_compack_txn),
      .l2m_fill_beat_ready(l2m_fill_beat_ready)
  );

  // --------------------------------------------------------------------------
  // Misses and write-backs to the home
  // --------------------------------------------------------------------------

  grf_l2_mshr u_mshr (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .l2p_fill_ready      (l2p_fill_ready),
      .l2p_vic_ready       (l2p_vic_ready),
      .l2p_t1_valid        (l2p_t1_valid),
      .l2p_t1_line         (l2p_t1_line),
      .l2p_t1_set          (l2p_t1_set),
      .l2p_t2_miss_valid   (l2p_t2_miss_valid),
      .l2p_t2_miss_idx     (l2p_t2_miss_idx),
      .l2p_t2_miss_line    (l2p_t2_miss_line),
      .l2p_t2_miss_unique  (l2p_t2_miss_unique),
      .l2p_t2_miss_way     (l2p_t2_miss_way),
      .l2p_t2_miss_vic     (l2p_t2_miss_vic),
      .l2p_t2_miss_vic_line(l2p_t2_miss_vic_line),
      .l2p_t2_vic_valid    (l2p_t2_vic_valid),
      .l2p_t2_vic_idx      (l2p_t2_vic_idx),
      .l2p_t2_vic_out      (l2p_t2_vic_out),
      .l2p_t2_wbb_claim    (l2p_t2_wbb_claim),
      .l2p_t2_wbb_dirty    (l2p_t2_wbb_dirty),
      .l2p_t2_wbq_cancel   (l2p_t2_wbq_cancel),
      .l2p_t2_fill_done    (l2p_t2_fill_done),
      .l2p_t2_fill_idx     (l2p_t2_fill_idx),
      .l2d_d2_valid        (l2d_d2_valid),
      .l2d_d2_dest         (l2d_d2_dest),
      .l2d_d2_tag          (l2d_d2_tag),
      .l2d_d2_data         (l2d_d2_data),
      .l2u_ans_valid       (l2u_ans_valid),
      .l2u_ans_kind        (l2u_ans_kind),
      .l2u_ans_idx         (l2u_ans_idx),
      .l2u_ans_resp        (l2u_ans_resp),
      .l2u_ansdat_valid    (l2u_ansdat_valid),
      .l2u_ansdat_kind     (l2u_ansdat_kind),
      .l2u_ansdat_idx      (l2u_ansdat_idx),
      .l2u_ansdat_line     (l2u_ansdat_line),
      .l2c_req_ready       (l2c_req_ready),
      .l2c_wbdat_ready     (l2c_wbdat_ready),
      .l2c_compack_ready   (l2c_compack_ready),
      .l2c_compack_owed    (l2c_compack_owed),
      .l2c_fill_valid      (l2c_fill_valid),
      .l2c_fill_txn        (l2c_fill_txn),
      .l2c_fill_beat       (l2c_fill_beat),
      .l2c_fill_grant      (l2c_fill_grant),
      .l2c_fill_error      (l2c_fill_error),
      .l2c_fill_data       (l2c_fill_data),
      .l2c_wback_valid     (l2c_wback_valid),
      .l2c_wback_txn       (l2c_wback_txn),
      .l2m_fill_valid      (l2m_fill_valid),
      .l2m_fill_idx        (l2m_fill_idx),
      .l2m_fill_line       (l2m_fill_line),
      .l2m_fill_way        (l2m_fill_way),
      .l2m_fill_grant      (l2m_fill_grant),
      .l2m_t2_fill_data    (l2m_t2_fill_data),
      .l2m_vic_valid       (l2m_vic_valid),
      .l2m_vic_idx         (l2m_vic_idx),
      .l2m_vic_line        (l2m_vic_line),
      .l2m_vic_way         (l2m_vic_way),
      .l2m_vic_evict       (l2m_vic_evict),
      .l2m_vic_ans_valid   (l2m_vic_ans_valid),
      .l2m_vic_ans_idx     (l2m_vic_ans_idx),
      .l2m_t2_victim       (l2m_t2_victim),
      .l2m_t2_recall_out   (l2m_t2_recall_out),
      .l2m_t2_reserved     (l2m_t2_reserved),
      .l2m_t2_wbq_hit      (l2m_t2_wbq_hit),
      .l2m_t2_wbq_queued   (l2m_t2_wbq_queued),
      .l2m_t2_wbb_data     (l2m_t2_wbb_data),
      .l2m_wbb_room        (l2m_wbb_room),
      .l2m_req_valid       (l2m_req_valid),
      .l2m_req_opcode      (l2m_req_opcode),
      .l2m_req_txn         (l2m_req_txn),
      .l2m_req_line        (l2m_req_line),
      .l2m_wbdat_valid     (l2m_wbdat_valid),
      .l2m_wbdat_txn       (l2m_wbdat_txn),
      .l2m_wbdat_beat      (l2m_wbdat_beat),
      .l2m_wbdat_data      (l2m_wbdat_data),
      .l2m_compack_valid   (l2m_compack_valid),
      .l2m_compack_txn     (l2m_compack_txn),
      .l2m_fill_beat_ready (l2m_fill_beat_ready),
      .l2m_err_valid       (l2m_err_valid),
      .l2m_err_txn         (l2m_err_txn),
      .l2m_err_line        (l2m_err_line),
      .l2m_ev_miss         (l2m_ev_miss),
      .l2m_ev_wb_out       (l2m_ev_wb_out)
  );

  // --------------------------------------------------------------------------
  // Mirror of the RRB
  // --------------------------------------------------------------------------

  grf_l2_chk u_chk (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .lsu_ent_req_valid    (in_lsu_ent_req_valid),
      .lsu_ent_req_idx      (lsu_ent_req_idx),
      .lsu_ent_req_line     (lsu_ent_req_line),
      .lsu_ent_req_store    (lsu_ent_req_store),
      .l2_ent_rsp_valid     (l2_ent_rsp_valid),
      .l2_ent_rsp_idx       (l2_ent_rsp_idx),
      .l2_ent_rsp_grant     (l2_ent_rsp_grant),
      .lsu_ent_free_valid   (in_lsu_ent_free_valid),
      .lsu_ent_free_idx     (lsu_ent_free_idx),
      .l2k_ent_valid        (l2k_ent_valid),
      .l2k_ent_idx          (l2k_ent_idx),
      .l2k_ent_line         (l2k_ent_line),
      .l2k_ent_store        (l2k_ent_store),
      .l2p_ent_ready        (l2p_ent_ready),
      .l2p_t1_line          (l2p_t1_line),
      .l2p_t2_valid         (l2p_t2_valid),
      .l2p_t2_line          (l2p_t2_line),
      .l2p_t2_set           (l2p_t2_set),
      .l2p_t2_grant_valid   (l2p_t2_grant_valid),
      .l2p_t2_grant         (l2p_t2_grant),
      .l2p_t2_grant_idx     (l2p_t2_grant_idx),
      .l2p_t2_grant_way     (l2p_t2_grant_way),
      .l2p_t2_grant_store   (l2p_t2_grant_store),
      .l2p_t2_refuse_cause  (l2p_t2_refuse_cause),
      .l2p_t2_park_valid    (l2p_t2_park_valid),
      .l2p_t2_park_idx      (l2p_t2_park_idx),
      .l2p_t2_parkdone_valid(l2p_t2_parkdone_valid),
      .l2p_t2_parkdone_idx  (l2p_t2_parkdone_idx),
      .l2k_t2_match         (l2k_t2_match),
      .l2k_t2_match_idx     (l2k_t2_match_idx),
      .l2k_t2_match_store   (l2k_t2_match_store),
      .l2k_t2_pin_mask      (l2k_t2_pin_mask),
      .l2k_t2_pins_full     (l2k_t2_pins_full),
      .l2r_en_clkgate       (l2r_en_clkgate),
      .l2r_force_on         (l2r_force_on),
      .l2k_clk_gated        (l2k_clk_gated)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  grf_l2_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .apb_psel         (in_apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .l2_irq           (l2_irq),
      .l2r_en_grant     (l2r_en_grant),
      .l2r_en_clkgate   (l2r_en_clkgate),
      .l2r_force_on     (l2r_force_on),
      .l2p_ev_hit       (l2p_ev_hit),
      .l2m_ev_miss      (l2m_ev_miss),
      .l2c_ev_snoop     (l2c_ev_snoop),
      .l2p_ev_snp_filter(l2p_ev_snp_filter),
      .l2p_ev_snp_to_lsu(l2p_ev_snp_to_lsu),
      .l2p_ev_parked    (l2p_ev_parked),
      .l2p_ev_recall    (l2p_ev_recall),
      .l2p_ev_wb_in     (l2p_ev_wb_in),
      .l2m_ev_wb_out    (l2m_ev_wb_out),
      .l2p_ev_ent_grant (l2p_ev_ent_grant),
      .l2p_ev_ent_refuse(l2p_ev_ent_refuse),
      .l2p_proto_valid  (l2p_proto_valid),
      .l2p_proto_line   (l2p_proto_line),
      .l2u_proto_valid  (l2u_proto_valid),
      .l2u_proto_line   (l2u_proto_line),
      .l2u_compack_valid(l2u_compack_valid),
      .l2m_err_valid    (l2m_err_valid),
      .l2m_err_txn      (l2m_err_txn),
      .l2m_err_line     (l2m_err_line),
      .l2d_group_gated  (l2d_group_gated),
      .l2k_clk_gated    (l2k_clk_gated)
  );

endmodule
