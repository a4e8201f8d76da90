// ============================================================================
// grf_l2_up_wb.v : LSU write-back trackers and line buffers
// ============================================================================

module grf_l2_up_wb (
    clk,
    rst_n,
    req_valid,
    req_idx,
    req_line,
    beat_valid,
    beat_idx,
    beat_num,
    beat_data,
    beat_accept,
    l2u_wb_valid,
    l2u_wb_txn,
    l2u_wb_line,
    l2p_wb_ready,
    l2u_t2_wb_data,
    l2p_t2_wb_done,
    l2p_t2_wb_txn,
    l2p_t1_valid,
    l2p_t1_line,
    l2u_t2_wbpend,
    up_rspin_valid,
    up_rspin_opcode,
    up_rspin_txn,
    lsu_rspin_credit,
    proto_valid,
    proto_line
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer WBS = GRF_L2_UP_WB;
  localparam integer IDX_W = GRF_WBT_IDX_W;
  localparam integer TXN_PAD_W = GRF_TXN_W - IDX_W - 1;
  localparam integer STATE_W = 3;
  localparam integer BUFS = GRF_L2_UP_WB_LINES;
  localparam integer BUF_W = GRF_L2_UP_WB_LINE_W;

  localparam [GRF_CREDIT_W-1:0] RSPIN_CREDITS = GRF_L2_UP_RSPIN_CREDITS[GRF_CREDIT_W-1:0];

  localparam [STATE_W-1:0] WB_FREE = 3'd0;
  localparam [STATE_W-1:0] WB_OPEN = 3'd1;  // REQ in, beats to come
  localparam [STATE_W-1:0] WB_READY = 3'd2;  // both beats in, offered to the pipe
  localparam [STATE_W-1:0] WB_PIPE = 3'd3;  // write-back pass granted
  localparam [STATE_W-1:0] WB_ACK = 3'd4;  // written, WbAck to send

  input clk;
  input rst_n;

  // LSU WriteBacks
  input req_valid;
  input [IDX_W-1:0] req_idx;
  input [GRF_LINE_ADDR_W-1:0] req_line;
  input beat_valid;
  input [IDX_W-1:0] beat_idx;
  input beat_num;
  input [GRF_BEAT_W-1:0] beat_data;
  output beat_accept;

  // pipe
  output l2u_wb_valid;
  output [GRF_TXN_W-1:0] l2u_wb_txn;
  output [GRF_LINE_ADDR_W-1:0] l2u_wb_line;
  input l2p_wb_ready;
  output reg [GRF_LINE_W-1:0] l2u_t2_wb_data;
  input l2p_t2_wb_done;
  input [GRF_TXN_W-1:0] l2p_t2_wb_txn;
  input l2p_t1_valid;
  input [GRF_LINE_ADDR_W-1:0] l2p_t1_line;
  output reg l2u_t2_wbpend;

  // WbAck
  output reg up_rspin_valid;
  output up_rspin_opcode;
  output reg [GRF_TXN_W-1:0] up_rspin_txn;
  input lsu_rspin_credit;

  // errors
  output proto_valid;
  output [GRF_LINE_ADDR_W-1:0] proto_line;

  integer                       i;

  // --------------------------------------------------------------------------
  // Trackers and line buffers
  // --------------------------------------------------------------------------

  reg     [        STATE_W-1:0] state_q                                               [ 0:WBS-1];
  reg     [GRF_LINE_ADDR_W-1:0] line_q                                                [ 0:WBS-1];
  reg     [          BUF_W-1:0] buf_q                                                 [ 0:WBS-1];
  reg     [            WBS-1:0] has_buf_q;
  reg     [            WBS-1:0] beat0_q;
  reg     [            WBS-1:0] beat1_q;
  reg     [           BUFS-1:0] buf_used_q;
  reg     [     GRF_LINE_W-1:0] buf_data_q                                            [0:BUFS-1];

  wire    [          IDX_W-1:0] done_idx = l2p_t2_wb_txn[IDX_W-1:0];
  wire                          req_take = req_valid && (state_q[req_idx] == WB_FREE);

  // --------------------------------------------------------------------------
  // Beats into line buffers
  // --------------------------------------------------------------------------

  // A WriteBack takes the lowest free buffer with its first beat. A beat
  // that finds no free buffer waits at the head of the DAT queue.
  reg                           free_found;
  reg     [          BUF_W-1:0] free_pick;

  always @(*) begin
    free_found = 1'b0;
    free_pick  = {BUF_W{1'b0}};
    for (i = BUFS - 1; i >= 0; i = i - 1) begin
      if (!buf_used_q[i]) begin
        free_found = 1'b1;
        free_pick  = i[BUF_W-1:0];
      end
    end
  end

  wire beat_seen = beat_num ? beat1_q[beat_idx] : beat0_q[beat_idx];
  wire beat_open = (state_q[beat_idx] == WB_OPEN) && !beat_seen;
  wire beat_new_buf = !has_buf_q[beat_idx];
  wire beat_write = beat_valid && beat_open && (!beat_new_buf || free_found);
  wire beat_stray = beat_valid && !beat_open;
  wire [BUF_W-1:0] beat_buf = beat_new_buf ? free_pick : buf_q[beat_idx];
  wire beat_last = beat_num ? beat0_q[beat_idx] : beat1_q[beat_idx];

  assign beat_accept = beat_write || beat_stray;

  always @(posedge clk) begin
    if (beat_write) begin
      buf_data_q[beat_buf][beat_num*GRF_BEAT_W+:GRF_BEAT_W] <= beat_data;
    end
  end

  // --------------------------------------------------------------------------
  // Offer to the pipe
  // --------------------------------------------------------------------------

  reg                        offer_valid_q;
  reg  [          IDX_W-1:0] offer_idx_q;
  reg  [GRF_LINE_ADDR_W-1:0] offer_line_q;
  reg  [            WBS-1:0] ready;

  wire                       pick_found;
  wire [          IDX_W-1:0] pick_idx;
  wire                       offer_taken = offer_valid_q && l2p_wb_ready;
  wire                       offer_free = !offer_valid_q || offer_taken;

  always @(*) begin
    for (i = 0; i < WBS; i = i + 1) begin
      ready[i] = (state_q[i] == WB_READY) && !(offer_valid_q && offer_idx_q == i[IDX_W-1:0]);
    end
  end

  grf_l2_arb #(
      .COUNT  (WBS),
      .INDEX_W(IDX_W)
  ) u_offer_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ready),
      .advance(offer_free),
      .found  (pick_found),
      .index  (pick_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_idx_q   <= {IDX_W{1'b0}};
      offer_line_q  <= {GRF_LINE_ADDR_W{1'b0}};
    end else if (offer_free) begin
      offer_valid_q <= pick_found;
      if (pick_found) begin
        offer_idx_q  <= pick_idx;
        offer_line_q <= line_q[pick_idx];
      end
    end
  end

  assign l2u_wb_valid = offer_valid_q;
  assign l2u_wb_txn   = {1'b1, {TXN_PAD_W{1'b0}}, offer_idx_q};
  assign l2u_wb_line  = offer_line_q;

  // --------------------------------------------------------------------------
  // Line of the write-back pass, two cycles after its grant
  // --------------------------------------------------------------------------

  reg             wb_valid_t1_q;
  reg [BUF_W-1:0] wb_buf_t1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_t1_q <= 1'b0;
      wb_buf_t1_q   <= {BUF_W{1'b0}};
    end else begin
      wb_valid_t1_q <= offer_taken;
      if (offer_taken) begin
        wb_buf_t1_q <= buf_q[offer_idx_q];
      end
    end
  end

  always @(posedge clk) begin
    if (wb_valid_t1_q) begin
      l2u_t2_wb_data <= buf_data_q[wb_buf_t1_q];
    end
  end

  // --------------------------------------------------------------------------
  // WbAck
  // --------------------------------------------------------------------------

  reg [GRF_CREDIT_W-1:0] credit_q;
  reg                    ack_found;
  reg [       IDX_W-1:0] ack_pick;

  always @(*) begin
    ack_found = 1'b0;
    ack_pick  = {IDX_W{1'b0}};
    for (i = WBS - 1; i >= 0; i = i - 1) begin
      if (state_q[i] == WB_ACK) begin
        ack_found = 1'b1;
        ack_pick  = i[IDX_W-1:0];
      end
    end
  end

  wire ack_send = ack_found && (credit_q != {GRF_CREDIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q       <= RSPIN_CREDITS;
      up_rspin_valid <= 1'b0;
      up_rspin_txn   <= {GRF_TXN_W{1'b0}};
    end else begin
      credit_q <= credit_q - {{(GRF_CREDIT_W - 1) {1'b0}}, ack_send} +
          {{(GRF_CREDIT_W - 1) {1'b0}}, lsu_rspin_credit};
      up_rspin_valid <= ack_send;
      if (ack_send) begin
        up_rspin_txn <= {1'b1, {TXN_PAD_W{1'b0}}, ack_pick};
      end
    end
  end

  assign up_rspin_opcode = GRF_RSPIN_WBACK;

  // --------------------------------------------------------------------------
  // Tracker states
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_buf_q  <= {WBS{1'b0}};
      beat0_q    <= {WBS{1'b0}};
      beat1_q    <= {WBS{1'b0}};
      buf_used_q <= {BUFS{1'b0}};
      for (i = 0; i < WBS; i = i + 1) begin
        state_q[i] <= WB_FREE;
        line_q[i]  <= {GRF_LINE_ADDR_W{1'b0}};
        buf_q[i]   <= {BUF_W{1'b0}};
      end
    end else begin
      if (beat_write && beat_new_buf) begin
        buf_used_q[free_pick] <= 1'b1;
      end
      if (l2p_t2_wb_done && state_q[done_idx] == WB_PIPE) begin
        buf_used_q[buf_q[done_idx]] <= 1'b0;
      end

      for (i = 0; i < WBS; i = i + 1) begin
        case (state_q[i])
          WB_FREE: begin
            if (req_valid && req_idx == i[IDX_W-1:0]) begin
              state_q[i]   <= WB_OPEN;
              line_q[i]    <= req_line;
              has_buf_q[i] <= 1'b0;
              beat0_q[i]   <= 1'b0;
              beat1_q[i]   <= 1'b0;
            end
          end
          WB_OPEN: begin
            if (beat_write && beat_idx == i[IDX_W-1:0]) begin
              has_buf_q[i] <= 1'b1;
              buf_q[i]     <= beat_buf;
              if (beat_num) begin
                beat1_q[i] <= 1'b1;
              end else begin
                beat0_q[i] <= 1'b1;
              end
              if (beat_last) begin
                state_q[i] <= WB_READY;
              end
            end
          end
          WB_READY: begin
            if (offer_taken && offer_idx_q == i[IDX_W-1:0]) begin
              state_q[i] <= WB_PIPE;
            end
          end
          WB_PIPE: begin
            if (l2p_t2_wb_done && done_idx == i[IDX_W-1:0]) begin
              state_q[i]   <= WB_ACK;
              has_buf_q[i] <= 1'b0;
            end
          end
          default: begin
            if (ack_send && ack_pick == i[IDX_W-1:0]) begin
              state_q[i] <= WB_FREE;
            end
          end
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // WriteBacks not yet written, for the pipe's t2
  // --------------------------------------------------------------------------

  reg [WBS-1:0] pend_match;

  always @(*) begin
    for (i = 0; i < WBS; i = i + 1) begin
      pend_match[i] = ((state_q[i] == WB_OPEN) || (state_q[i] == WB_READY) ||
                       (state_q[i] == WB_PIPE)) && (line_q[i] == l2p_t1_line);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2u_t2_wbpend <= 1'b0;
    end else begin
      l2u_t2_wbpend <= l2p_t1_valid && |pend_match;
    end
  end

  // --------------------------------------------------------------------------
  // Flits that match no transaction
  // --------------------------------------------------------------------------

  wire req_busy = req_valid && !req_take;

  assign proto_valid = req_busy || beat_stray;
  assign proto_line = req_busy ? req_line :
      {{(GRF_LINE_ADDR_W - IDX_W - 1) {1'b0}}, 1'b1, beat_idx};

endmodule
