// ============================================================================
// grf_coh_rsp.v : RSP-out and DAT-out channels
// ============================================================================

module grf_coh_rsp (
    clk,
    rst_n,
    snp_res_valid,
    snp_res_id,
    snp_res_resp,
    snp_res_data,
    snp_res_rel,
    snp_res_age,
    snp_res_ready,
    compack_valid,
    compack_txn,
    compack_ready,
    wbdat_valid,
    wbdat_txn,
    wbdat_beat,
    wbdat_data,
    wbdat_ready,
    rsp_credit,
    dat_credit,
    rsp_keep,
    rsp_count,
    rsp_send,
    plain_resp_count,
    plain_data_count,
    rel_resp_count,
    rel_data_count,
    rsp_valid,
    rsp_opcode,
    rsp_resp,
    rsp_id,
    dat_valid,
    dat_kind,
    dat_id,
    dat_beat,
    dat_data,
    park_lat_valid,
    park_lat
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer RESP_ENTRIES = 4;
  localparam integer RESP_IDX_W = 2;
  localparam integer DATA_ENTRIES = 2;
  localparam integer DATA_IDX_W = 1;
  localparam integer REL_ENTRIES = GRF_RRB_GROUP;
  localparam integer REL_IDX_W = (GRF_RRB_GROUP > 2) ? 2 : 1;
  localparam integer COUNT_W = 4;
  localparam integer NEED_W = 6;
  localparam integer AGE_W = 5;
  localparam integer LAT_W = 8;

  localparam [LAT_W-1:0] LAT_MAX = {LAT_W{1'b1}};

  input clk;
  input rst_n;
  input snp_res_valid;
  input [GRF_SNP_ID_W-1:0] snp_res_id;
  input [2:0] snp_res_resp;
  input [GRF_LINE_W-1:0] snp_res_data;
  input snp_res_rel;
  input [AGE_W-1:0] snp_res_age;
  output snp_res_ready;
  input compack_valid;
  input [GRF_TXN_W-1:0] compack_txn;
  output compack_ready;
  input wbdat_valid;
  input [GRF_TXN_W-1:0] wbdat_txn;
  input wbdat_beat;
  input [GRF_BEAT_W-1:0] wbdat_data;
  output wbdat_ready;
  input rsp_credit;
  input dat_credit;
  input [NEED_W-1:0] rsp_keep;
  output [GRF_CREDIT_W-1:0] rsp_count;
  output rsp_send;
  output [COUNT_W-1:0] plain_resp_count;
  output [COUNT_W-1:0] plain_data_count;
  output [COUNT_W-1:0] rel_resp_count;
  output [COUNT_W-1:0] rel_data_count;
  output reg rsp_valid;
  output reg rsp_opcode;
  output reg [2:0] rsp_resp;
  output reg [GRF_SNP_ID_W-1:0] rsp_id;
  output reg dat_valid;
  output reg dat_kind;
  output reg [GRF_SNP_ID_W-1:0] dat_id;
  output reg dat_beat;
  output reg [GRF_BEAT_W-1:0] dat_data;
  output reg park_lat_valid;
  output reg [LAT_W-1:0] park_lat;

  function has_data;
    input [2:0] code;
    begin
      has_data = (code == GRF_SNPRESP_I_D) || (code == GRF_SNPRESP_S_D);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  wire dat_send;
  wire rsp_available;
  wire dat_available;
  wire [GRF_CREDIT_W-1:0] dat_count_unused;

  grf_coh_credit #(
      .CREDITS(GRF_RSP_CREDITS),
      .WIDTH  (GRF_CREDIT_W)
  ) u_rsp_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (rsp_send),
      .give     (rsp_credit),
      .available(rsp_available),
      .count    (rsp_count)
  );

  grf_coh_credit #(
      .CREDITS(GRF_DAT_CREDITS),
      .WIDTH  (GRF_CREDIT_W)
  ) u_dat_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (dat_send),
      .give     (dat_credit),
      .available(dat_available),
      .count    (dat_count_unused)
  );

  // Credits above the reservation, for CompAcks and plain answers
  wire rsp_free = {{(NEED_W - GRF_CREDIT_W) {1'b0}}, rsp_count} > rsp_keep;

  // --------------------------------------------------------------------------
  // Answer queues
  // --------------------------------------------------------------------------

  localparam integer RESP_W = GRF_SNP_ID_W + 3;
  localparam integer DATA_W = GRF_LINE_W + GRF_SNP_ID_W;

  wire push_plain;
  wire push_rel;
  wire push_sdat;
  wire push_rdat;
  wire send_plain_queued;
  wire send_rel_queued;
  wire snp_line_sent;
  wire rel_line_sent;

  // Plain answers
  wire [RESP_W-1:0] resp_head;
  wire [RESP_IDX_W:0] resp_count;
  wire resp_empty;
  wire resp_full;
  wire [RESP_IDX_W-1:0] resp_head_idx_unused;
  wire [RESP_IDX_W-1:0] resp_tail_idx_unused;

  grf_fifo #(
      .WIDTH(RESP_W),
      .DEPTH(RESP_ENTRIES),
      .IDX_W(RESP_IDX_W)
  ) u_plain_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_plain),
      .push_data({snp_res_id, snp_res_resp}),
      .pop      (send_plain_queued),
      .head_data(resp_head),
      .head_idx (resp_head_idx_unused),
      .tail_idx (resp_tail_idx_unused),
      .count    (resp_count),
      .empty    (resp_empty),
      .full     (resp_full)
  );

  // Plain snoop data
  wire [DATA_W-1:0] sdat_head;
  wire [DATA_IDX_W:0] sdat_count;
  wire sdat_empty_unused;
  wire sdat_full;
  wire [DATA_IDX_W-1:0] sdat_head_idx_unused;
  wire [DATA_IDX_W-1:0] sdat_tail_idx_unused;

  grf_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_ENTRIES),
      .IDX_W(DATA_IDX_W)
  ) u_plain_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_sdat),
      .push_data({snp_res_data, snp_res_id}),
      .pop      (snp_line_sent),
      .head_data(sdat_head),
      .head_idx (sdat_head_idx_unused),
      .tail_idx (sdat_tail_idx_unused),
      .count    (sdat_count),
      .empty    (sdat_empty_unused),
      .full     (sdat_full)
  );

  // Released answers, one release group. The latency of each slot is kept
  // beside the queue, because every slot ages each cycle.
  wire [RESP_W-1:0] rel_head;
  wire [REL_IDX_W:0] rel_count;
  wire rel_empty;
  wire rel_full;
  wire [REL_IDX_W-1:0] rel_head_idx;
  wire [REL_IDX_W-1:0] rel_tail_idx;

  grf_fifo #(
      .WIDTH(RESP_W),
      .DEPTH(REL_ENTRIES),
      .IDX_W(REL_IDX_W)
  ) u_rel_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_rel),
      .push_data({snp_res_id, snp_res_resp}),
      .pop      (send_rel_queued),
      .head_data(rel_head),
      .head_idx (rel_head_idx),
      .tail_idx (rel_tail_idx),
      .count    (rel_count),
      .empty    (rel_empty),
      .full     (rel_full)
  );

  // Released snoop data
  wire [DATA_W-1:0] rdat_head;
  wire [REL_IDX_W:0] rdat_count;
  wire rdat_empty_unused;
  wire rdat_full;
  wire [REL_IDX_W-1:0] rdat_head_idx_unused;
  wire [REL_IDX_W-1:0] rdat_tail_idx_unused;

  grf_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(REL_ENTRIES),
      .IDX_W(REL_IDX_W)
  ) u_rel_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_rdat),
      .push_data({snp_res_data, snp_res_id}),
      .pop      (rel_line_sent),
      .head_data(rdat_head),
      .head_idx (rdat_head_idx_unused),
      .tail_idx (rdat_tail_idx_unused),
      .count    (rdat_count),
      .empty    (rdat_empty_unused),
      .full     (rdat_full)
  );

  wire [GRF_SNP_ID_W-1:0] resp_head_id = resp_head[3+:GRF_SNP_ID_W];
  wire [2:0] resp_head_code = resp_head[2:0];
  wire [GRF_SNP_ID_W-1:0] rel_head_id = rel_head[3+:GRF_SNP_ID_W];
  wire [2:0] rel_head_code = rel_head[2:0];
  wire [GRF_LINE_W-1:0] sdat_head_data = sdat_head[GRF_SNP_ID_W+:GRF_LINE_W];
  wire [GRF_SNP_ID_W-1:0] sdat_head_id = sdat_head[GRF_SNP_ID_W-1:0];
  wire [GRF_LINE_W-1:0] rdat_head_data = rdat_head[GRF_SNP_ID_W+:GRF_LINE_W];
  wire [GRF_SNP_ID_W-1:0] rdat_head_id = rdat_head[GRF_SNP_ID_W-1:0];

  reg [DATA_IDX_W:0] sdat_sendable_q;
  reg sdat_beat_q;
  reg [REL_IDX_W:0] rdat_sendable_q;
  reg rdat_beat_q;
  reg [LAT_W-1:0] rel_lat_q[0:REL_ENTRIES-1];

  integer k;

  wire in_has_data = has_data(snp_res_resp);

  // Both are always ready while the reservation holds
  wire plain_room = !resp_full && !sdat_full;
  wire rel_room = !rel_full && !rdat_full;

  assign snp_res_ready = snp_res_rel ? rel_room : plain_room;

  wire accept_plain = snp_res_valid && !snp_res_rel && plain_room;
  wire accept_rel = snp_res_valid && snp_res_rel && rel_room;

  assign plain_resp_count = {{(COUNT_W - RESP_IDX_W - 1) {1'b0}}, resp_count};
  assign plain_data_count = {{(COUNT_W - DATA_IDX_W - 1) {1'b0}}, sdat_count};
  assign rel_resp_count   = {{(COUNT_W - REL_IDX_W - 1) {1'b0}}, rel_count};
  assign rel_data_count   = {{(COUNT_W - REL_IDX_W - 1) {1'b0}}, rdat_count};

  // --------------------------------------------------------------------------
  // RSP-out selection
  // --------------------------------------------------------------------------

  // A released answer goes first and always finds a credit. CompAcks and
  // plain answers share the credits above the reservation and take turns
  // when both wait.
  reg ck_turn_q;

  wire rel_waiting = !rel_empty || accept_rel;
  wire plain_waiting = !resp_empty || accept_plain;
  wire plain_slot = rsp_free && !rel_waiting;

  assign send_rel_queued = rsp_available && !rel_empty;
  wire send_rel_bypass = rsp_available && rel_empty && accept_rel;
  wire ck_first = !plain_waiting || ck_turn_q;

  assign compack_ready = plain_slot && ck_first;

  wire send_compack = compack_ready && compack_valid;
  wire send_plain = plain_slot && plain_waiting && !send_compack;
  assign send_plain_queued = send_plain && !resp_empty;
  wire send_plain_bypass = send_plain && resp_empty;

  assign rsp_send = send_rel_queued || send_rel_bypass || send_compack || send_plain;

  wire plain_sent_data = (send_plain_queued && has_data(resp_head_code)) ||
                         (send_plain_bypass && in_has_data);
  wire rel_sent_data = (send_rel_queued && has_data(rel_head_code)) ||
                       (send_rel_bypass && in_has_data);
  assign push_plain = accept_plain && !send_plain_bypass;
  assign push_rel   = accept_rel && !send_rel_bypass;

  wire [LAT_W-1:0] in_lat = {{(LAT_W - AGE_W) {1'b0}}, snp_res_age} + 1'b1;
  wire [LAT_W-1:0] rel_head_lat = rel_lat_q[rel_head_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid      <= 1'b0;
      rsp_opcode     <= GRF_RSP_SNPRESP;
      rsp_resp       <= GRF_SNPRESP_I;
      rsp_id         <= {GRF_SNP_ID_W{1'b0}};
      park_lat_valid <= 1'b0;
      park_lat       <= {LAT_W{1'b0}};
      ck_turn_q      <= 1'b0;
    end else begin
      rsp_valid      <= rsp_send;
      park_lat_valid <= send_rel_queued || send_rel_bypass;

      if (send_compack) begin
        ck_turn_q <= 1'b0;
      end else if (send_plain && compack_valid) begin
        ck_turn_q <= 1'b1;
      end

      if (send_rel_queued) begin
        rsp_opcode <= GRF_RSP_SNPRESP;
        rsp_resp   <= rel_head_code;
        rsp_id     <= rel_head_id;
        park_lat   <= (rel_head_lat == LAT_MAX) ? LAT_MAX : rel_head_lat + 1'b1;
      end else if (send_rel_bypass) begin
        rsp_opcode <= GRF_RSP_SNPRESP;
        rsp_resp   <= snp_res_resp;
        rsp_id     <= snp_res_id;
        park_lat   <= in_lat;
      end else if (send_compack) begin
        rsp_opcode <= GRF_RSP_COMPACK;
        rsp_resp   <= GRF_SNPRESP_I;
        rsp_id     <= {{(GRF_SNP_ID_W - GRF_TXN_W) {1'b0}}, compack_txn};
      end else if (send_plain_queued) begin
        rsp_opcode <= GRF_RSP_SNPRESP;
        rsp_resp   <= resp_head_code;
        rsp_id     <= resp_head_id;
      end else if (send_plain_bypass) begin
        rsp_opcode <= GRF_RSP_SNPRESP;
        rsp_resp   <= snp_res_resp;
        rsp_id     <= snp_res_id;
      end
    end
  end

  // Latency of each released answer; an answer waits here a cycle at most
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < REL_ENTRIES; k = k + 1) begin
        rel_lat_q[k] <= {LAT_W{1'b0}};
      end
    end else begin
      for (k = 0; k < REL_ENTRIES; k = k + 1) begin
        if (rel_lat_q[k] != LAT_MAX) begin
          rel_lat_q[k] <= rel_lat_q[k] + 1'b1;
        end
      end
      if (push_rel) begin
        rel_lat_q[rel_tail_idx] <= in_lat;
      end
    end
  end

  // --------------------------------------------------------------------------
  // DAT-out selection
  // --------------------------------------------------------------------------

  // Released data goes first. Otherwise a line's second beat follows its
  // first when it can, and plain snoop data and write-back data take turns.
  reg  last_wb_q;
  wire rel_ready = (rdat_sendable_q != {(REL_IDX_W + 1) {1'b0}});
  wire snp_ready = (sdat_sendable_q != {(DATA_IDX_W + 1) {1'b0}});
  wire rel_wins = rel_ready;
  wire snp_wins = !rel_wins && snp_ready &&
                  (sdat_beat_q || !wbdat_valid || (!wbdat_beat && last_wb_q));
  wire wb_wins = !rel_wins && !snp_wins && wbdat_valid;

  assign wbdat_ready = dat_available && wb_wins;
  assign dat_send    = dat_available && (rel_wins || snp_wins || wb_wins);

  wire rel_beat_sent = dat_available && rel_wins;
  wire snp_beat_sent = dat_available && snp_wins;

  assign rel_line_sent = rel_beat_sent && rdat_beat_q;
  assign snp_line_sent = snp_beat_sent && sdat_beat_q;
  assign push_sdat     = accept_plain && in_has_data;
  assign push_rdat     = accept_rel && in_has_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_valid       <= 1'b0;
      dat_kind        <= GRF_DAT_WB;
      dat_id          <= {GRF_SNP_ID_W{1'b0}};
      dat_beat        <= 1'b0;
      last_wb_q       <= 1'b0;
      sdat_sendable_q <= {(DATA_IDX_W + 1) {1'b0}};
      sdat_beat_q     <= 1'b0;
      rdat_sendable_q <= {(REL_IDX_W + 1) {1'b0}};
      rdat_beat_q     <= 1'b0;
    end else begin
      dat_valid <= dat_send;
      if (rel_beat_sent) begin
        dat_kind    <= GRF_DAT_SNP;
        dat_id      <= rdat_head_id;
        dat_beat    <= rdat_beat_q;
        rdat_beat_q <= !rdat_beat_q;
      end else if (snp_beat_sent) begin
        dat_kind    <= GRF_DAT_SNP;
        dat_id      <= sdat_head_id;
        dat_beat    <= sdat_beat_q;
        sdat_beat_q <= !sdat_beat_q;
        last_wb_q   <= 1'b0;
      end else if (wbdat_ready) begin
        dat_kind  <= GRF_DAT_WB;
        dat_id    <= {{(GRF_SNP_ID_W - GRF_TXN_W) {1'b0}}, wbdat_txn};
        dat_beat  <= wbdat_beat;
        last_wb_q <= 1'b1;
      end

      // Lines whose answer has left RSP out
      sdat_sendable_q <= sdat_sendable_q + {{DATA_IDX_W{1'b0}}, plain_sent_data} -
          {{DATA_IDX_W{1'b0}}, snp_line_sent};
      rdat_sendable_q <= rdat_sendable_q + {{REL_IDX_W{1'b0}}, rel_sent_data} -
          {{REL_IDX_W{1'b0}}, rel_line_sent};
    end
  end

  // --------------------------------------------------------------------------
  // Data register
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rel_beat_sent) begin
      dat_data <= rdat_head_data[rdat_beat_q*GRF_BEAT_W+:GRF_BEAT_W];
    end else if (snp_beat_sent) begin
      dat_data <= sdat_head_data[sdat_beat_q*GRF_BEAT_W+:GRF_BEAT_W];
    end else if (wbdat_ready) begin
      dat_data <= wbdat_data;
    end
  end

endmodule
