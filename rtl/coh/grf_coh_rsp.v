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
    rel_soon,
    rel_taken,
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
  localparam integer AGE_W = 5;
  localparam integer LAT_W = 8;

  localparam integer CK_WAIT_W = 3;
  localparam integer CHAIN_W = 3;
  localparam integer PASS_W = 2;

  localparam [LAT_W-1:0] LAT_MAX = {LAT_W{1'b1}};
  localparam [CK_WAIT_W-1:0] CK_PATIENCE = 3'd4;
  localparam integer CHAIN_LAST_INT = GRF_MSHR_ENTRIES - 1;
  localparam [CHAIN_W-1:0] CHAIN_LAST = CHAIN_LAST_INT[CHAIN_W-1:0];
  localparam [PASS_W-1:0] REL_PASS_MAX = GRF_RRB_GROUP[PASS_W-1:0];

  input clk;
  input rst_n;
  input snp_res_valid;
  input [GRF_SNP_ID_W-1:0] snp_res_id;
  input [2:0] snp_res_resp;
  input [GRF_LINE_W-1:0] snp_res_data;
  input snp_res_rel;
  input [AGE_W-1:0] snp_res_age;
  output snp_res_ready;
  input rel_soon;
  input rel_taken;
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

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  wire rsp_send;
  wire dat_send;
  wire rsp_available;
  wire rsp_spare;
  wire dat_available;

  grf_coh_credit #(
      .CREDITS(GRF_RSP_CREDITS),
      .WIDTH  (GRF_CREDIT_W)
  ) u_rsp_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (rsp_send),
      .give     (rsp_credit),
      .available(rsp_available),
      .spare    (rsp_spare)
  );

  wire dat_spare_unused;

  grf_coh_credit #(
      .CREDITS(GRF_DAT_CREDITS),
      .WIDTH  (GRF_CREDIT_W)
  ) u_dat_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (dat_send),
      .give     (dat_credit),
      .available(dat_available),
      .spare    (dat_spare_unused)
  );

  // --------------------------------------------------------------------------
  // Snoop responses waiting for RSP out
  // --------------------------------------------------------------------------

  reg [GRF_SNP_ID_W-1:0] resp_id_q[0:RESP_ENTRIES-1];
  reg [2:0] resp_code_q[0:RESP_ENTRIES-1];
  reg resp_rel_q[0:RESP_ENTRIES-1];
  reg [LAT_W-1:0] resp_lat_q[0:RESP_ENTRIES-1];
  reg [RESP_IDX_W-1:0] resp_head_q;
  reg [RESP_IDX_W-1:0] resp_tail_q;
  reg [RESP_IDX_W:0] resp_count_q;

  // snoop data lines, in response order
  reg [GRF_LINE_W-1:0] sdat_data_q[0:DATA_ENTRIES-1];
  reg [GRF_SNP_ID_W-1:0] sdat_id_q[0:DATA_ENTRIES-1];
  reg [DATA_IDX_W-1:0] sdat_head_q;
  reg [DATA_IDX_W-1:0] sdat_tail_q;
  reg [DATA_IDX_W:0] sdat_count_q;
  reg [DATA_IDX_W:0] sdat_sendable_q;
  reg sdat_beat_q;

  integer k;

  wire resp_empty = (resp_count_q == {(RESP_IDX_W + 1) {1'b0}});
  wire resp_full = (resp_count_q == RESP_ENTRIES[RESP_IDX_W:0]);
  wire sdat_full = (sdat_count_q == DATA_ENTRIES[DATA_IDX_W:0]);
  wire in_has_data = (snp_res_resp == GRF_SNPRESP_I_D) || (snp_res_resp == GRF_SNPRESP_S_D);

  assign snp_res_ready = !resp_full && !sdat_full;

  wire accept = snp_res_valid && snp_res_ready;

  // --------------------------------------------------------------------------
  // RSP-out selection: queued snoop response, then a fresh one, then CompAck
  // --------------------------------------------------------------------------

  // A CompAck that has lost CK_PATIENCE cycles in a row goes ahead of the
  // snoop responses, so that a stream of snoops cannot hold it back. The
  // urgency passes to the CompAck loaded right behind it, up to
  // GRF_MSHR_ENTRIES CompAcks in a row, so that CompAcks queued in the MSHR
  // do not each wait their own CK_PATIENCE cycles. It does not pass while a
  // released snoop is in the pipe or waits in the queue, so that a release
  // group meets one urgent CompAck at most. A released parked snoop at the
  // head still goes first, because its answer time is bounded. At most one
  // release group is waiting at a time, so an urgent CompAck lets at most
  // one group's worth of released responses pass and then goes regardless.
  // The cap never acts while the RRB keeps its group rule, and it bounds the
  // CompAck inside this unit.
  //
  // A CompAck that is not yet urgent leaves the last credit to the snoop
  // responses, and takes no credit at all while a release is coming
  // (rel_soon) or a released snoop is in the pipe. Otherwise CompAcks and
  // plain answers can hold every credit when the released answers reach
  // RSP out, which then wait for the home.
  reg [CK_WAIT_W-1:0] ck_wait_q;
  reg [CHAIN_W-1:0] ck_chain_q;
  reg [PASS_W-1:0] rel_passed_q;
  reg [RESP_IDX_W:0] rel_count_q;
  reg [RESP_IDX_W:0] rel_pipe_q;

  wire rel_in_pipe = (rel_pipe_q != {(RESP_IDX_W + 1) {1'b0}}) || rel_taken;
  wire rel_coming = rel_soon || rel_in_pipe;
  wire ck_urgent = compack_valid && (ck_wait_q == CK_PATIENCE);
  wire rel_queued = (rel_count_q != {(RESP_IDX_W + 1) {1'b0}}) || (accept && snp_res_rel);
  wire ck_carry = ck_urgent && (ck_chain_q != CHAIN_LAST) && !rel_queued && !rel_in_pipe;
  wire rel_waiting = resp_empty ? (accept && snp_res_rel) : resp_rel_q[resp_head_q];
  wire rel_first = rel_waiting && (rel_passed_q != REL_PASS_MAX);
  wire snoop_turn = !ck_urgent || rel_first;
  wire ck_spare = rsp_spare && !rel_coming;
  wire ck_turn = (ck_urgent && !rel_first) || (resp_empty && !accept && (ck_urgent || ck_spare));

  wire send_queued = rsp_available && snoop_turn && !resp_empty;
  wire send_bypass = rsp_available && snoop_turn && resp_empty && accept;
  wire send_compack = rsp_available && ck_turn && compack_valid;

  assign compack_ready = rsp_available && ck_turn;
  assign rsp_send      = send_queued || send_bypass || send_compack;

  wire [2:0] head_code = resp_code_q[resp_head_q];
  wire sent_data = (send_queued && (head_code == GRF_SNPRESP_I_D || head_code == GRF_SNPRESP_S_D)) ||
                   (send_bypass && in_has_data);
  wire push_resp = accept && !send_bypass;

  wire [LAT_W-1:0] in_lat = {{(LAT_W - AGE_W) {1'b0}}, snp_res_age} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid      <= 1'b0;
      rsp_opcode     <= GRF_RSP_SNPRESP;
      rsp_resp       <= GRF_SNPRESP_I;
      rsp_id         <= {GRF_SNP_ID_W{1'b0}};
      park_lat_valid <= 1'b0;
      park_lat       <= {LAT_W{1'b0}};
      ck_wait_q      <= {CK_WAIT_W{1'b0}};
      ck_chain_q     <= {CHAIN_W{1'b0}};
      rel_passed_q   <= {PASS_W{1'b0}};
      rel_count_q    <= {(RESP_IDX_W + 1) {1'b0}};
      rel_pipe_q     <= {(RESP_IDX_W + 1) {1'b0}};
      resp_head_q    <= {RESP_IDX_W{1'b0}};
      resp_tail_q    <= {RESP_IDX_W{1'b0}};
      resp_count_q   <= {(RESP_IDX_W + 1) {1'b0}};
      for (k = 0; k < RESP_ENTRIES; k = k + 1) begin
        resp_id_q[k]   <= {GRF_SNP_ID_W{1'b0}};
        resp_code_q[k] <= GRF_SNPRESP_I;
        resp_rel_q[k]  <= 1'b0;
        resp_lat_q[k]  <= {LAT_W{1'b0}};
      end
    end else begin
      rsp_valid      <= rsp_send;
      park_lat_valid <= 1'b0;
      if (!compack_valid) begin
        ck_wait_q  <= {CK_WAIT_W{1'b0}};
        ck_chain_q <= {CHAIN_W{1'b0}};
      end else if (send_compack) begin
        ck_wait_q  <= ck_carry ? CK_PATIENCE : {CK_WAIT_W{1'b0}};
        ck_chain_q <= ck_carry ? ck_chain_q + 1'b1 : {CHAIN_W{1'b0}};
      end else if (rsp_available && !ck_urgent) begin
        ck_wait_q <= ck_wait_q + 1'b1;
      end
      if (!ck_urgent || send_compack) begin
        rel_passed_q <= {PASS_W{1'b0}};
      end else if (send_queued || send_bypass) begin
        rel_passed_q <= rel_passed_q + 1'b1;
      end
      if (send_queued) begin
        rsp_opcode <= GRF_RSP_SNPRESP;
        rsp_resp <= head_code;
        rsp_id <= resp_id_q[resp_head_q];
        park_lat_valid <= resp_rel_q[resp_head_q];
        park_lat <= (resp_lat_q[resp_head_q] == LAT_MAX) ? LAT_MAX : resp_lat_q[resp_head_q] + 1'b1;
      end else if (send_bypass) begin
        rsp_opcode     <= GRF_RSP_SNPRESP;
        rsp_resp       <= snp_res_resp;
        rsp_id         <= snp_res_id;
        park_lat_valid <= snp_res_rel;
        park_lat       <= in_lat;
      end else if (send_compack) begin
        rsp_opcode <= GRF_RSP_COMPACK;
        rsp_resp   <= GRF_SNPRESP_I;
        rsp_id     <= {{(GRF_SNP_ID_W - GRF_TXN_W) {1'b0}}, compack_txn};
      end

      // waiting responses age by one cycle
      for (k = 0; k < RESP_ENTRIES; k = k + 1) begin
        if (resp_lat_q[k] != LAT_MAX) begin
          resp_lat_q[k] <= resp_lat_q[k] + 1'b1;
        end
      end

      if (push_resp) begin
        resp_id_q[resp_tail_q]   <= snp_res_id;
        resp_code_q[resp_tail_q] <= snp_res_resp;
        resp_rel_q[resp_tail_q]  <= snp_res_rel;
        resp_lat_q[resp_tail_q]  <= in_lat;
        resp_tail_q              <= resp_tail_q + 1'b1;
      end
      if (send_queued) begin
        resp_head_q <= resp_head_q + 1'b1;
      end
      resp_count_q <= resp_count_q + {{RESP_IDX_W{1'b0}}, push_resp} -
          {{RESP_IDX_W{1'b0}}, send_queued};
      rel_count_q <= rel_count_q + {{RESP_IDX_W{1'b0}}, push_resp && snp_res_rel} -
          {{RESP_IDX_W{1'b0}}, send_queued && resp_rel_q[resp_head_q]};
      rel_pipe_q <= rel_pipe_q + {{RESP_IDX_W{1'b0}}, rel_taken} -
          {{RESP_IDX_W{1'b0}}, accept && snp_res_rel};
    end
  end

  // --------------------------------------------------------------------------
  // DAT-out selection
  // --------------------------------------------------------------------------

  // A line's second beat follows its first when it can; otherwise snoop data
  // and write-back data take turns.
  reg  last_wb_q;
  wire snp_ready = (sdat_sendable_q != {(DATA_IDX_W + 1) {1'b0}});
  wire snp_wins = snp_ready && (sdat_beat_q || !wbdat_valid || (!wbdat_beat && last_wb_q));
  wire wb_wins = wbdat_valid && !snp_wins;

  assign wbdat_ready = dat_available && wb_wins;
  assign dat_send    = dat_available && (snp_wins || wb_wins);

  wire snp_beat_sent = dat_available && snp_wins;
  wire snp_line_sent = snp_beat_sent && sdat_beat_q;
  wire push_sdat = accept && in_has_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_valid       <= 1'b0;
      dat_kind        <= GRF_DAT_WB;
      dat_id          <= {GRF_SNP_ID_W{1'b0}};
      dat_beat        <= 1'b0;
      last_wb_q       <= 1'b0;
      sdat_head_q     <= {DATA_IDX_W{1'b0}};
      sdat_tail_q     <= {DATA_IDX_W{1'b0}};
      sdat_count_q    <= {(DATA_IDX_W + 1) {1'b0}};
      sdat_sendable_q <= {(DATA_IDX_W + 1) {1'b0}};
      sdat_beat_q     <= 1'b0;
      for (k = 0; k < DATA_ENTRIES; k = k + 1) begin
        sdat_id_q[k] <= {GRF_SNP_ID_W{1'b0}};
      end
    end else begin
      dat_valid <= dat_send;
      if (snp_beat_sent) begin
        dat_kind    <= GRF_DAT_SNP;
        dat_id      <= sdat_id_q[sdat_head_q];
        dat_beat    <= sdat_beat_q;
        sdat_beat_q <= !sdat_beat_q;
        last_wb_q   <= 1'b0;
      end else if (wbdat_ready) begin
        dat_kind  <= GRF_DAT_WB;
        dat_id    <= {{(GRF_SNP_ID_W - GRF_TXN_W) {1'b0}}, wbdat_txn};
        dat_beat  <= wbdat_beat;
        last_wb_q <= 1'b1;
      end

      if (push_sdat) begin
        sdat_id_q[sdat_tail_q] <= snp_res_id;
        sdat_tail_q            <= sdat_tail_q + 1'b1;
      end
      if (snp_line_sent) begin
        sdat_head_q <= sdat_head_q + 1'b1;
      end
      sdat_count_q <= sdat_count_q + {{DATA_IDX_W{1'b0}}, push_sdat} -
          {{DATA_IDX_W{1'b0}}, snp_line_sent};
      sdat_sendable_q <= sdat_sendable_q + {{DATA_IDX_W{1'b0}}, sent_data} -
          {{DATA_IDX_W{1'b0}}, snp_line_sent};
    end
  end

  // --------------------------------------------------------------------------
  // Data registers
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (push_sdat) begin
      sdat_data_q[sdat_tail_q] <= snp_res_data;
    end
    if (snp_beat_sent) begin
      dat_data <= sdat_data_q[sdat_head_q][sdat_beat_q*GRF_BEAT_W+:GRF_BEAT_W];
    end else if (wbdat_ready) begin
      dat_data <= wbdat_data;
    end
  end

endmodule
