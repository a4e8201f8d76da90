// ============================================================================
// grf_l2_up.v : LSU-facing home of the L2
// ============================================================================

module grf_l2_up (
    clk,
    rst_n,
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
    l2u_rd_valid,
    l2u_rd_txn,
    l2u_rd_line,
    l2u_rd_unique,
    l2u_wb_valid,
    l2u_wb_txn,
    l2u_wb_line,
    l2u_t2_wb_data,
    l2u_t2_ans_data,
    l2u_t2_unacked,
    l2u_t2_wbpend,
    l2u_rsp_room,
    l2u_snpq_room,
    l2u_ans_valid,
    l2u_ans_kind,
    l2u_ans_idx,
    l2u_ans_resp,
    l2u_ansdat_valid,
    l2u_ansdat_kind,
    l2u_ansdat_idx,
    l2u_ansdat_line,
    l2u_fwd_valid,
    l2u_fwd_entry,
    l2u_fwd_resp,
    l2u_ansbuf_data,
    l2u_compack_valid,
    l2u_proto_valid,
    l2u_proto_line,
    l2p_rd_ready,
    l2p_wb_ready,
    l2p_t1_valid,
    l2p_t1_line,
    l2p_t1_ans_idx,
    l2p_t2_rsp_valid,
    l2p_t2_rsp_txn,
    l2p_t2_rsp_grant,
    l2p_t2_rd_done,
    l2p_t2_rd_held,
    l2p_t2_rd_txn,
    l2p_t2_wb_done,
    l2p_t2_wb_txn,
    l2p_t2_usnp_valid,
    l2p_t2_usnp_unique,
    l2p_t2_usnp_line,
    l2p_t2_usnp_kind,
    l2p_t2_usnp_idx,
    l2p_t2_ans_release,
    l2d_d2_valid,
    l2d_d2_dest,
    l2d_d2_tag,
    l2d_d2_data,
    l2m_err_valid,
    l2m_err_txn,
    l2c_ansbuf_idx,
    l2c_ans_release,
    l2c_ans_release_idx
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer KIND_W = GRF_L2_UP_SNP_KIND_W;
  localparam integer SIDX_W = GRF_L2_UP_SNP_IDX_W;
  localparam integer RD_IDX_W = GRF_MSHR_IDX_W;
  localparam integer WB_IDX_W = GRF_WBT_IDX_W;
  localparam integer ANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer BEATQ = GRF_DAT_CREDITS;
  localparam integer BEATQ_PTR_W = (BEATQ > 4) ? 3 : (BEATQ > 2) ? 2 : 1;
  localparam integer BEATQ_CNT_W = BEATQ_PTR_W + 1;
  localparam integer BEATQ_LAST_INT = BEATQ - 1;

  localparam [BEATQ_PTR_W-1:0] BEATQ_LAST = BEATQ_LAST_INT[BEATQ_PTR_W-1:0];

  integer i;

  input clk;
  input rst_n;

  // LSU side
  input lsu_req_valid;
  input [GRF_REQ_OPCODE_W-1:0] lsu_req_opcode;
  input [GRF_TXN_W-1:0] lsu_req_txn;
  input [GRF_LINE_ADDR_W-1:0] lsu_req_addr;
  output reg up_req_credit;
  input lsu_rsp_valid;
  input lsu_rsp_opcode;
  input [GRF_SNPRESP_W-1:0] lsu_rsp_resp;
  input [GRF_SNP_ID_W-1:0] lsu_rsp_id;
  output reg up_rsp_credit;
  input lsu_dat_valid;
  input lsu_dat_kind;
  input [GRF_SNP_ID_W-1:0] lsu_dat_id;
  input lsu_dat_beat;
  input [GRF_BEAT_W-1:0] lsu_dat_data;
  output reg up_dat_credit;
  output up_snp_valid;
  output up_snp_opcode;
  output [GRF_SNP_ID_W-1:0] up_snp_id;
  output [GRF_LINE_ADDR_W-1:0] up_snp_addr;
  output up_snp_mark;
  output [GRF_L2_MIRROR_IDX_W-1:0] up_snp_entry;
  input lsu_snp_credit;
  output up_rspin_valid;
  output up_rspin_opcode;
  output [GRF_TXN_W-1:0] up_rspin_txn;
  input lsu_rspin_credit;
  output up_dat_valid;
  output [GRF_TXN_W-1:0] up_dat_txn;
  output up_dat_beat;
  output [GRF_GRANT_W-1:0] up_dat_grant;
  output up_dat_error;
  output [GRF_BEAT_W-1:0] up_dat_data;
  input lsu_datin_credit;

  // to the other units
  output l2u_rd_valid;
  output [GRF_TXN_W-1:0] l2u_rd_txn;
  output [GRF_LINE_ADDR_W-1:0] l2u_rd_line;
  output l2u_rd_unique;
  output l2u_wb_valid;
  output [GRF_TXN_W-1:0] l2u_wb_txn;
  output [GRF_LINE_ADDR_W-1:0] l2u_wb_line;
  output [GRF_LINE_W-1:0] l2u_t2_wb_data;
  output [GRF_LINE_W-1:0] l2u_t2_ans_data;
  output l2u_t2_unacked;
  output l2u_t2_wbpend;
  output l2u_rsp_room;
  output l2u_snpq_room;
  output l2u_ans_valid;
  output [KIND_W-1:0] l2u_ans_kind;
  output [SIDX_W-1:0] l2u_ans_idx;
  output [GRF_SNPRESP_W-1:0] l2u_ans_resp;
  output l2u_ansdat_valid;
  output [KIND_W-1:0] l2u_ansdat_kind;
  output [SIDX_W-1:0] l2u_ansdat_idx;
  output [ANS_W-1:0] l2u_ansdat_line;
  output l2u_fwd_valid;
  output [GRF_L2_MIRROR_IDX_W-1:0] l2u_fwd_entry;
  output [GRF_SNPRESP_W-1:0] l2u_fwd_resp;
  output [GRF_LINE_W-1:0] l2u_ansbuf_data;
  output l2u_compack_valid;
  output reg l2u_proto_valid;
  output reg [GRF_LINE_ADDR_W-1:0] l2u_proto_line;

  // from the other units
  input l2p_rd_ready;
  input l2p_wb_ready;
  input l2p_t1_valid;
  input [GRF_LINE_ADDR_W-1:0] l2p_t1_line;
  input [ANS_W-1:0] l2p_t1_ans_idx;
  input l2p_t2_rsp_valid;
  input [GRF_TXN_W-1:0] l2p_t2_rsp_txn;
  input [GRF_GRANT_W-1:0] l2p_t2_rsp_grant;
  input l2p_t2_rd_done;
  input l2p_t2_rd_held;
  input [GRF_TXN_W-1:0] l2p_t2_rd_txn;
  input l2p_t2_wb_done;
  input [GRF_TXN_W-1:0] l2p_t2_wb_txn;
  input l2p_t2_usnp_valid;
  input l2p_t2_usnp_unique;
  input [GRF_LINE_ADDR_W-1:0] l2p_t2_usnp_line;
  input [KIND_W-1:0] l2p_t2_usnp_kind;
  input [SIDX_W-1:0] l2p_t2_usnp_idx;
  input l2p_t2_ans_release;
  input l2d_d2_valid;
  input [GRF_L2_DEST_W-1:0] l2d_d2_dest;
  input [GRF_L2_TAG_IDX_W-1:0] l2d_d2_tag;
  input [GRF_LINE_W-1:0] l2d_d2_data;
  input l2m_err_valid;
  input [GRF_TXN_W-1:0] l2m_err_txn;
  input [ANS_W-1:0] l2c_ansbuf_idx;
  input l2c_ans_release;
  input [ANS_W-1:0] l2c_ans_release_idx;

  // --------------------------------------------------------------------------
  // REQ and RSP flits
  // --------------------------------------------------------------------------

  wire req_is_wb = lsu_req_txn[GRF_TXN_W-1];
  wire req_read = lsu_req_valid && !req_is_wb &&
                  ((lsu_req_opcode == GRF_REQ_RD_SHARED) || (lsu_req_opcode == GRF_REQ_RD_UNIQUE));
  wire req_wb = lsu_req_valid && req_is_wb && (lsu_req_opcode == GRF_REQ_WRITEBACK);
  wire req_bad = lsu_req_valid && !req_read && !req_wb;

  wire rsp_answer = lsu_rsp_valid && (lsu_rsp_opcode == GRF_RSP_SNPRESP);
  wire rsp_compack_id_ok = (lsu_rsp_id[GRF_SNP_ID_W-1:RD_IDX_W] == {(GRF_SNP_ID_W - RD_IDX_W) {1'b0}});
  wire rsp_compack = lsu_rsp_valid && (lsu_rsp_opcode == GRF_RSP_COMPACK) && rsp_compack_id_ok;
  wire rsp_bad = lsu_rsp_valid && (lsu_rsp_opcode == GRF_RSP_COMPACK) && !rsp_compack_id_ok;

  // --------------------------------------------------------------------------
  // DAT beats from the LSU
  // --------------------------------------------------------------------------

  // Every beat waits here until it enters a line, and its credit goes back
  // only then, because a beat can arrive while every line is taken.
  reg [BEATQ-1:0] bq_kind_q;
  reg [GRF_SNP_ID_W-1:0] bq_id_q[0:BEATQ-1];
  reg [BEATQ-1:0] bq_beat_q;
  reg [GRF_BEAT_W-1:0] bq_data_q[0:BEATQ-1];
  reg [BEATQ_PTR_W-1:0] bq_head_q;
  reg [BEATQ_PTR_W-1:0] bq_tail_q;
  reg [BEATQ_CNT_W-1:0] bq_count_q;

  wire wb_beat_accept;
  wire ans_beat_accept;

  wire head_valid = (bq_count_q != {BEATQ_CNT_W{1'b0}});
  wire head_kind = bq_kind_q[bq_head_q];
  wire [GRF_SNP_ID_W-1:0] head_id = bq_id_q[bq_head_q];
  wire head_beat = bq_beat_q[bq_head_q];
  wire [GRF_BEAT_W-1:0] head_data = bq_data_q[bq_head_q];
  wire                         head_wb_id_ok = (head_id[GRF_SNP_ID_W-1:WB_IDX_W] ==
                                                {{(GRF_SNP_ID_W - GRF_TXN_W) {1'b0}}, 1'b1});
  wire head_wb = head_valid && (head_kind == GRF_DAT_WB) && head_wb_id_ok;
  wire head_answer = head_valid && (head_kind == GRF_DAT_SNP);
  wire head_bad = head_valid && (head_kind == GRF_DAT_WB) && !head_wb_id_ok;
  wire bq_pop = head_bad || (head_wb && wb_beat_accept) || (head_answer && ans_beat_accept);

  function [BEATQ_PTR_W-1:0] bq_next;
    input [BEATQ_PTR_W-1:0] pointer;
    begin
      bq_next = (pointer == BEATQ_LAST) ? {BEATQ_PTR_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_kind_q     <= {BEATQ{1'b0}};
      bq_beat_q     <= {BEATQ{1'b0}};
      bq_head_q     <= {BEATQ_PTR_W{1'b0}};
      bq_tail_q     <= {BEATQ_PTR_W{1'b0}};
      bq_count_q    <= {BEATQ_CNT_W{1'b0}};
      up_req_credit <= 1'b0;
      up_rsp_credit <= 1'b0;
      up_dat_credit <= 1'b0;
      for (i = 0; i < BEATQ; i = i + 1) begin
        bq_id_q[i] <= {GRF_SNP_ID_W{1'b0}};
      end
    end else begin
      up_req_credit <= lsu_req_valid;
      up_rsp_credit <= lsu_rsp_valid;
      up_dat_credit <= bq_pop;
      bq_count_q <= bq_count_q + {{BEATQ_PTR_W{1'b0}}, lsu_dat_valid} -
          {{BEATQ_PTR_W{1'b0}}, bq_pop};
      if (lsu_dat_valid) begin
        bq_kind_q[bq_tail_q] <= lsu_dat_kind;
        bq_id_q[bq_tail_q]   <= lsu_dat_id;
        bq_beat_q[bq_tail_q] <= lsu_dat_beat;
        bq_tail_q            <= bq_next(bq_tail_q);
      end
      if (bq_pop) begin
        bq_head_q <= bq_next(bq_head_q);
      end
    end
  end

  always @(posedge clk) begin
    if (lsu_dat_valid) begin
      bq_data_q[bq_tail_q] <= lsu_dat_data;
    end
  end

  // --------------------------------------------------------------------------
  // Parts
  // --------------------------------------------------------------------------

  wire                       rd_proto_valid;
  wire [GRF_LINE_ADDR_W-1:0] rd_proto_line;
  wire                       wb_proto_valid;
  wire [GRF_LINE_ADDR_W-1:0] wb_proto_line;
  wire                       ans_proto_valid;
  wire [GRF_LINE_ADDR_W-1:0] ans_proto_line;
  wire                       compack_stray;
  wire                       rsp_stray;
  wire [GRF_LINE_ADDR_W-1:0] snoop_head_line;
  wire                       snoop_head_unacked;

  grf_l2_up_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_read),
      .req_idx          (lsu_req_txn[RD_IDX_W-1:0]),
      .req_line         (lsu_req_addr),
      .req_unique       (lsu_req_opcode == GRF_REQ_RD_UNIQUE),
      .compack_valid    (rsp_compack),
      .compack_idx      (lsu_rsp_id[RD_IDX_W-1:0]),
      .l2u_rd_valid     (l2u_rd_valid),
      .l2u_rd_txn       (l2u_rd_txn),
      .l2u_rd_line      (l2u_rd_line),
      .l2u_rd_unique    (l2u_rd_unique),
      .l2p_rd_ready     (l2p_rd_ready),
      .l2p_t1_valid     (l2p_t1_valid),
      .l2p_t1_line      (l2p_t1_line),
      .l2u_t2_unacked   (l2u_t2_unacked),
      .l2p_t2_rd_done   (l2p_t2_rd_done),
      .l2p_t2_rd_held   (l2p_t2_rd_held),
      .l2p_t2_rd_txn    (l2p_t2_rd_txn),
      .l2p_t2_rsp_valid (l2p_t2_rsp_valid),
      .l2p_t2_rsp_txn   (l2p_t2_rsp_txn),
      .l2p_t2_rsp_grant (l2p_t2_rsp_grant),
      .l2u_rsp_room     (l2u_rsp_room),
      .line_valid_d2    (l2d_d2_valid && (l2d_d2_dest == GRF_L2_DEST_UP)),
      .line_data_d2     (l2d_d2_data),
      .l2m_err_valid    (l2m_err_valid),
      .l2m_err_txn      (l2m_err_txn),
      .up_dat_valid     (up_dat_valid),
      .up_dat_txn       (up_dat_txn),
      .up_dat_beat      (up_dat_beat),
      .up_dat_grant     (up_dat_grant),
      .up_dat_error     (up_dat_error),
      .up_dat_data      (up_dat_data),
      .lsu_datin_credit (lsu_datin_credit),
      .l2u_compack_valid(l2u_compack_valid),
      .snoop_line       (snoop_head_line),
      .snoop_unacked    (snoop_head_unacked),
      .proto_valid      (rd_proto_valid),
      .proto_line       (rd_proto_line),
      .compack_stray    (compack_stray)
  );

  grf_l2_up_wb u_wb (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_wb),
      .req_idx         (lsu_req_txn[WB_IDX_W-1:0]),
      .req_line        (lsu_req_addr),
      .beat_valid      (head_wb),
      .beat_idx        (head_id[WB_IDX_W-1:0]),
      .beat_num        (head_beat),
      .beat_data       (head_data),
      .beat_accept     (wb_beat_accept),
      .l2u_wb_valid    (l2u_wb_valid),
      .l2u_wb_txn      (l2u_wb_txn),
      .l2u_wb_line     (l2u_wb_line),
      .l2p_wb_ready    (l2p_wb_ready),
      .l2u_t2_wb_data  (l2u_t2_wb_data),
      .l2p_t2_wb_done  (l2p_t2_wb_done),
      .l2p_t2_wb_txn   (l2p_t2_wb_txn),
      .l2p_t1_valid    (l2p_t1_valid),
      .l2p_t1_line     (l2p_t1_line),
      .l2u_t2_wbpend   (l2u_t2_wbpend),
      .up_rspin_valid  (up_rspin_valid),
      .up_rspin_opcode (up_rspin_opcode),
      .up_rspin_txn    (up_rspin_txn),
      .lsu_rspin_credit(lsu_rspin_credit),
      .proto_valid     (wb_proto_valid),
      .proto_line      (wb_proto_line)
  );

  grf_l2_up_ans u_ans (
      .clk                (clk),
      .rst_n              (rst_n),
      .rsp_valid          (rsp_answer),
      .rsp_id             (lsu_rsp_id),
      .rsp_resp           (lsu_rsp_resp),
      .l2u_ans_valid      (l2u_ans_valid),
      .l2u_ans_kind       (l2u_ans_kind),
      .l2u_ans_idx        (l2u_ans_idx),
      .l2u_ans_resp       (l2u_ans_resp),
      .l2u_fwd_valid      (l2u_fwd_valid),
      .l2u_fwd_entry      (l2u_fwd_entry),
      .l2u_fwd_resp       (l2u_fwd_resp),
      .push_valid         (l2p_t2_usnp_valid),
      .push_kind          (l2p_t2_usnp_kind),
      .push_idx           (l2p_t2_usnp_idx),
      .beat_valid         (head_answer),
      .beat_id            (head_id),
      .beat_num           (head_beat),
      .beat_data          (head_data),
      .beat_accept        (ans_beat_accept),
      .l2u_ansdat_valid   (l2u_ansdat_valid),
      .l2u_ansdat_kind    (l2u_ansdat_kind),
      .l2u_ansdat_idx     (l2u_ansdat_idx),
      .l2u_ansdat_line    (l2u_ansdat_line),
      .l2p_t1_valid       (l2p_t1_valid),
      .l2p_t1_ans_idx     (l2p_t1_ans_idx),
      .l2u_t2_ans_data    (l2u_t2_ans_data),
      .l2p_t2_ans_release (l2p_t2_ans_release),
      .l2c_ansbuf_idx     (l2c_ansbuf_idx),
      .l2u_ansbuf_data    (l2u_ansbuf_data),
      .l2c_ans_release    (l2c_ans_release),
      .l2c_ans_release_idx(l2c_ans_release_idx),
      .proto_valid        (ans_proto_valid),
      .proto_line         (ans_proto_line),
      .rsp_stray          (rsp_stray)
  );

  grf_l2_up_snpq u_snpq (
      .clk               (clk),
      .rst_n             (rst_n),
      .l2p_t2_usnp_valid (l2p_t2_usnp_valid),
      .l2p_t2_usnp_unique(l2p_t2_usnp_unique),
      .l2p_t2_usnp_line  (l2p_t2_usnp_line),
      .l2p_t2_usnp_kind  (l2p_t2_usnp_kind),
      .l2p_t2_usnp_idx   (l2p_t2_usnp_idx),
      .l2u_snpq_room     (l2u_snpq_room),
      .up_snp_valid      (up_snp_valid),
      .up_snp_opcode     (up_snp_opcode),
      .up_snp_id         (up_snp_id),
      .up_snp_addr       (up_snp_addr),
      .up_snp_mark       (up_snp_mark),
      .up_snp_entry      (up_snp_entry),
      .lsu_snp_credit    (lsu_snp_credit),
      .head_line         (snoop_head_line),
      .head_unacked      (snoop_head_unacked)
  );

  // --------------------------------------------------------------------------
  // Flits that match no transaction
  // --------------------------------------------------------------------------

  // An RSP flit that matches no transaction is found by a lookup of its id
  // at the port, so it is registered first and reported a cycle later. One
  // error a cycle is reported, because the status bit is the same for all.
  reg rsp_proto_q;
  reg [GRF_SNP_ID_W-1:0] rsp_proto_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_proto_q    <= 1'b0;
      rsp_proto_id_q <= {GRF_SNP_ID_W{1'b0}};
    end else begin
      rsp_proto_q <= compack_stray || rsp_stray || rsp_bad;
      if (lsu_rsp_valid) begin
        rsp_proto_id_q <= lsu_rsp_id;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2u_proto_valid <= 1'b0;
      l2u_proto_line  <= {GRF_LINE_ADDR_W{1'b0}};
    end else begin
      l2u_proto_valid <= rd_proto_valid || wb_proto_valid || ans_proto_valid || req_bad || head_bad ||
          rsp_proto_q;
      if (rd_proto_valid) begin
        l2u_proto_line <= rd_proto_line;
      end else if (wb_proto_valid) begin
        l2u_proto_line <= wb_proto_line;
      end else if (ans_proto_valid) begin
        l2u_proto_line <= ans_proto_line;
      end else if (req_bad) begin
        l2u_proto_line <= lsu_req_addr;
      end else if (head_bad) begin
        l2u_proto_line <= {{(GRF_LINE_ADDR_W - GRF_SNP_ID_W) {1'b0}}, head_id};
      end else if (rsp_proto_q) begin
        l2u_proto_line <= {{(GRF_LINE_ADDR_W - GRF_SNP_ID_W) {1'b0}}, rsp_proto_id_q};
      end
    end
  end

endmodule
