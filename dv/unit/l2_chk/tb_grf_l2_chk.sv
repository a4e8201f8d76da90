// ============================================================================
// tb_grf_l2_chk.sv : unit testbench for grf_l2_chk with grf_l2_pipe
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_l2_chk;

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam int LINE_W = GRF_LINE_ADDR_W;
  localparam int SET_W = GRF_L2_SET_W;
  localparam int WAYS = GRF_L2_WAYS;
  localparam int WAY_W = GRF_L2_WAY_W;
  localparam int ENTRIES = GRF_L2_MIRROR;
  localparam int IDX_W = GRF_L2_MIRROR_IDX_W;
  localparam int TXNS = GRF_L2_MSHR_ENTRIES;
  localparam int SLOTS = GRF_L2_SNPQ_ENTRIES;
  localparam int WBB = GRF_L2_WBB_ENTRIES;
  localparam int RSP_LINES = GRF_L2_UP_RSP_LINES;
  localparam int SNPQ = GRF_L2_UP_SNPQ_ENTRIES;
  localparam int ANS_LINES = GRF_L2_COH_ANS_LINES;

  // Lines of the test: a few tags in three sets, two of them in one tag bank
  // and record bank, so that victims, pins and record bypasses meet.
  localparam int SETS_USED = 3;
  localparam int TAGS_USED = 12;
  localparam int LINES = SETS_USED * TAGS_USED;
  localparam logic [SET_W-1:0] SET_LIST[SETS_USED] = '{10'h005, 10'h105, 10'h006};

  localparam int RANDOM_CYCLES = 30000;
  localparam int RESET_CYCLE = 14000;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int MAX_ERRORS = 20;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int seed;
  int cycle;
  int errors;
  int checks;

  logic lsu_ent_req_valid;
  logic [IDX_W-1:0] lsu_ent_req_idx;
  logic [LINE_W-1:0] lsu_ent_req_line;
  logic lsu_ent_req_store;
  logic l2_ent_rsp_valid;
  logic [IDX_W-1:0] l2_ent_rsp_idx;
  logic l2_ent_rsp_grant;
  logic lsu_ent_free_valid;
  logic [IDX_W-1:0] lsu_ent_free_idx;

  logic l2u_rd_valid;
  logic [GRF_TXN_W-1:0] l2u_rd_txn;
  logic [LINE_W-1:0] l2u_rd_line;
  logic l2u_rd_unique;
  logic l2u_wb_valid;
  logic [GRF_TXN_W-1:0] l2u_wb_txn;
  logic [LINE_W-1:0] l2u_wb_line;
  logic l2u_t2_unacked;
  logic l2u_t2_wbpend;
  logic l2u_rsp_room;
  logic l2u_snpq_room;
  logic l2c_snp_valid;
  logic [GRF_L2_SNPQ_IDX_W-1:0] l2c_snp_slot;
  logic [IDX_W-1:0] l2c_snp_entry;
  logic [LINE_W-1:0] l2c_snp_line;
  logic l2c_snp_unique;
  logic l2c_snp_done;
  logic l2c_snp_marked;
  logic [GRF_SNPRESP_W-1:0] l2c_snp_lsu_resp;
  logic l2c_snp_ans_valid;
  logic [GRF_L2_UP_ANS_LINE_W-1:0] l2c_snp_ans_idx;
  logic l2c_snp_released;
  logic l2c_t2_busy;
  logic [ENTRIES-1:0] l2c_park_used;
  logic l2c_ans_room;
  logic l2m_fill_valid;
  logic [GRF_L2_MSHR_IDX_W-1:0] l2m_fill_idx;
  logic [LINE_W-1:0] l2m_fill_line;
  logic [WAY_W-1:0] l2m_fill_way;
  logic [GRF_GRANT_W-1:0] l2m_fill_grant;
  logic l2m_vic_valid;
  logic [GRF_L2_MSHR_IDX_W-1:0] l2m_vic_idx;
  logic [LINE_W-1:0] l2m_vic_line;
  logic [WAY_W-1:0] l2m_vic_way;
  logic l2m_vic_evict;
  logic l2m_vic_ans_valid;
  logic [GRF_L2_UP_ANS_LINE_W-1:0] l2m_vic_ans_idx;
  logic l2m_t2_victim;
  logic l2m_t2_recall_out;
  logic [WAYS-1:0] l2m_t2_reserved;
  logic l2m_t2_wbq_hit;
  logic l2m_t2_wbq_queued;
  logic l2m_wbb_room;
  logic l2r_en_grant;
  logic l2r_en_clkgate;
  logic l2r_force_on;

  logic l2k_ent_valid;
  logic [IDX_W-1:0] l2k_ent_idx;
  logic [LINE_W-1:0] l2k_ent_line;
  logic l2k_ent_store;
  logic l2k_t2_match;
  logic [IDX_W-1:0] l2k_t2_match_idx;
  logic l2k_t2_match_store;
  logic [WAYS-1:0] l2k_t2_pin_mask;
  logic l2k_t2_pins_full;
  logic l2k_clk_gated;

  logic l2p_fill_ready;
  logic l2p_wb_ready;
  logic l2p_rd_ready;
  logic l2p_ent_ready;
  logic l2p_snp_ready;
  logic l2p_vic_ready;
  logic l2p_t1_valid;
  logic [LINE_W-1:0] l2p_t1_line;
  logic [SET_W-1:0] l2p_t1_set;
  logic [GRF_L2_DATA_GROUPS-1:0] l2p_t1_group_use;
  logic [GRF_L2_UP_ANS_LINE_W-1:0] l2p_t1_ans_idx;
  logic l2p_t2_valid;
  logic [LINE_W-1:0] l2p_t2_line;
  logic [SET_W-1:0] l2p_t2_set;
  logic l2p_t2_acc;
  logic [SET_W-1:0] l2p_t2_acc_set;
  logic [WAY_W-1:0] l2p_t2_acc_way;
  logic l2p_t2_wr;
  logic [GRF_L2_WSRC_W-1:0] l2p_t2_wsrc;
  logic l2p_t2_out;
  logic l2p_t2_out_src;
  logic [GRF_L2_DEST_W-1:0] l2p_t2_out_dest;
  logic [GRF_L2_TAG_IDX_W-1:0] l2p_t2_out_tag;
  logic l2p_t2_rsp_valid;
  logic [GRF_TXN_W-1:0] l2p_t2_rsp_txn;
  logic [GRF_GRANT_W-1:0] l2p_t2_rsp_grant;
  logic l2p_t2_rd_done;
  logic l2p_t2_rd_held;
  logic [GRF_TXN_W-1:0] l2p_t2_rd_txn;
  logic l2p_t2_wb_done;
  logic [GRF_TXN_W-1:0] l2p_t2_wb_txn;
  logic l2p_t2_usnp_valid;
  logic l2p_t2_usnp_unique;
  logic [LINE_W-1:0] l2p_t2_usnp_line;
  logic [GRF_L2_UP_SNP_KIND_W-1:0] l2p_t2_usnp_kind;
  logic [GRF_L2_UP_SNP_IDX_W-1:0] l2p_t2_usnp_idx;
  logic l2p_t2_ans_release;
  logic l2p_t2_snp_valid;
  logic [GRF_L2_SNPQ_IDX_W-1:0] l2p_t2_snp_slot;
  logic l2p_t2_snp_done;
  logic l2p_t2_snp_marked;
  logic [GRF_L2_SNPOUT_W-1:0] l2p_t2_snp_out;
  logic [IDX_W-1:0] l2p_t2_snp_entry;
  logic l2p_t2_snp_dirty;
  logic [GRF_SNPRESP_W-1:0] l2p_t2_snp_resp;
  logic [GRF_L2_ADSRC_W-1:0] l2p_t2_snp_adsrc;
  logic [GRF_L2_TAG_IDX_W-1:0] l2p_t2_snp_adidx;
  logic l2p_t2_ans_claim;
  logic l2p_t2_miss_valid;
  logic [GRF_L2_MSHR_IDX_W-1:0] l2p_t2_miss_idx;
  logic [LINE_W-1:0] l2p_t2_miss_line;
  logic l2p_t2_miss_unique;
  logic [WAY_W-1:0] l2p_t2_miss_way;
  logic [GRF_L2_VIC_W-1:0] l2p_t2_miss_vic;
  logic [LINE_W-1:0] l2p_t2_miss_vic_line;
  logic l2p_t2_vic_valid;
  logic [GRF_L2_MSHR_IDX_W-1:0] l2p_t2_vic_idx;
  logic [GRF_L2_VIC_W-1:0] l2p_t2_vic_out;
  logic l2p_t2_wbb_claim;
  logic l2p_t2_wbb_dirty;
  logic l2p_t2_wbq_cancel;
  logic l2p_t2_fill_done;
  logic [GRF_L2_MSHR_IDX_W-1:0] l2p_t2_fill_idx;
  logic l2p_t2_grant_valid;
  logic l2p_t2_grant;
  logic [IDX_W-1:0] l2p_t2_grant_idx;
  logic [WAY_W-1:0] l2p_t2_grant_way;
  logic l2p_t2_grant_store;
  logic [GRF_L2_REFUSE_W-1:0] l2p_t2_refuse_cause;
  logic l2p_t2_park_valid;
  logic [IDX_W-1:0] l2p_t2_park_idx;
  logic l2p_t2_parkdone_valid;
  logic [IDX_W-1:0] l2p_t2_parkdone_idx;
  logic l2p_ev_hit;
  logic l2p_ev_snp_filter;
  logic l2p_ev_snp_to_lsu;
  logic l2p_ev_parked;
  logic l2p_ev_recall;
  logic l2p_ev_wb_in;
  logic l2p_ev_ent_grant;
  logic l2p_ev_ent_refuse;
  logic l2p_proto_valid;
  logic [LINE_W-1:0] l2p_proto_line;

  // --------------------------------------------------------------------------
  // Units under test
  // --------------------------------------------------------------------------

  grf_l2_chk u_chk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lsu_ent_req_valid    (lsu_ent_req_valid),
      .lsu_ent_req_idx      (lsu_ent_req_idx),
      .lsu_ent_req_line     (lsu_ent_req_line),
      .lsu_ent_req_store    (lsu_ent_req_store),
      .l2_ent_rsp_valid     (l2_ent_rsp_valid),
      .l2_ent_rsp_idx       (l2_ent_rsp_idx),
      .l2_ent_rsp_grant     (l2_ent_rsp_grant),
      .lsu_ent_free_valid   (lsu_ent_free_valid),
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

  grf_l2_pipe u_pipe (
      .clk                  (clk),
      .rst_n                (rst_n),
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
  // Clock and errors
  // --------------------------------------------------------------------------

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL: %0d errors", errors);
  endtask

  `include "tb_grf_l2_chk_world.svh"
  `include "tb_grf_l2_chk_ref.svh"
  `include "tb_grf_l2_chk_tests.svh"

endmodule
