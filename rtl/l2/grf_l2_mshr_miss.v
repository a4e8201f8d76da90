// ============================================================================
// grf_l2_mshr_miss.v : one miss to the home with its fill line
// ============================================================================

module grf_l2_mshr_miss (
    clk,
    rst_n,
    alloc,
    alloc_named,
    alloc_line,
    alloc_unique,
    alloc_way,
    alloc_vic,
    alloc_vic_line,
    alloc_block,
    block_set,
    block_clear,
    req_load,
    vic_load,
    vic_done,
    vic_out,
    ans_valid,
    ans_resp,
    ansdat_valid,
    ansdat_line,
    beat_valid,
    beat,
    beat_grant,
    beat_error,
    beat_data,
    fill_load,
    fill_held,
    fill_done,
    err_load,
    compack_load,
    t1_line,
    t1_set,
    line,
    read_unique,
    way,
    vic_line,
    vic_evict,
    vic_ans_valid,
    vic_ans_idx,
    grant,
    data,
    want_req,
    want_vic,
    want_fill,
    want_err,
    want_compack,
    t1_victim,
    t1_recall,
    t1_set_match
);

  `include "grf_params.vh"
  `include "grf_l2_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_defs.vh"

  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer SET_W = GRF_L2_SET_W;
  localparam integer WAY_W = GRF_L2_WAY_W;
  localparam integer WBT = GRF_L2_WBT_ENTRIES;
  localparam integer ANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer LINE_W = GRF_LINE_W;
  localparam integer BEAT_W = GRF_BEAT_W;

  // Victim of the miss
  localparam integer VIC_STATE_W = 2;
  localparam [VIC_STATE_W-1:0] VIC_GONE = 2'd0;  // none, or left the L2
  localparam [VIC_STATE_W-1:0] VIC_RECALL = 2'd1;  // recall pass to come
  localparam [VIC_STATE_W-1:0] VIC_SENT = 2'd2;  // recall out at the LSU
  localparam [VIC_STATE_W-1:0] VIC_EVICT = 2'd3;  // answered, eviction pass to come

  input clk;
  input rst_n;

  // Miss pass
  input alloc;
  input alloc_named;
  input [LW-1:0] alloc_line;
  input alloc_unique;
  input [WAY_W-1:0] alloc_way;
  input [GRF_L2_VIC_W-1:0] alloc_vic;
  input [LW-1:0] alloc_vic_line;
  input [WBT-1:0] alloc_block;
  input [WBT-1:0] block_set;
  input [WBT-1:0] block_clear;
  input req_load;

  // Victim passes and the LSU's answer to the recall
  input vic_load;
  input vic_done;
  input [GRF_L2_VIC_W-1:0] vic_out;
  input ans_valid;
  input [GRF_SNPRESP_W-1:0] ans_resp;
  input ansdat_valid;
  input [ANS_W-1:0] ansdat_line;

  // Fill
  input beat_valid;
  input beat;
  input [GRF_GRANT_W-1:0] beat_grant;
  input beat_error;
  input [BEAT_W-1:0] beat_data;
  input fill_load;
  input fill_held;
  input fill_done;
  input err_load;
  input compack_load;

  // Busy checks of the op in t1
  input [LW-1:0] t1_line;
  input [SET_W-1:0] t1_set;

  output reg [LW-1:0] line;
  output reg read_unique;
  output reg [WAY_W-1:0] way;
  output reg [LW-1:0] vic_line;
  output vic_evict;
  output vic_ans_valid;
  output reg [ANS_W-1:0] vic_ans_idx;
  output reg [GRF_GRANT_W-1:0] grant;
  output reg [LINE_W-1:0] data;
  output want_req;
  output want_vic;
  output want_fill;
  output want_err;
  output want_compack;
  output t1_victim;
  output t1_recall;
  output t1_set_match;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  reg valid;
  reg req_wait;
  reg [WBT-1:0] block;
  reg [VIC_STATE_W-1:0] vic_state;
  reg vic_busy;
  reg ans_seen;
  reg ans_data;
  reg dat_seen;
  reg [GRF_BEATS-1:0] beats;
  reg error;
  reg fill_busy;
  reg compack;

  wire answered = ans_seen && (!ans_data || dat_seen);
  wire resp_has_data = (ans_resp == GRF_SNPRESP_I_D) || (ans_resp == GRF_SNPRESP_S_D);

  reg [VIC_STATE_W-1:0] alloc_state;

  always @(*) begin
    case (alloc_vic)
      GRF_L2_VIC_RECALL: alloc_state = VIC_RECALL;
      GRF_L2_VIC_SENT:   alloc_state = VIC_SENT;
      default:           alloc_state = VIC_GONE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid       <= 1'b0;
      req_wait    <= 1'b0;
      block       <= {WBT{1'b0}};
      vic_state   <= VIC_GONE;
      vic_busy    <= 1'b0;
      ans_seen    <= 1'b0;
      ans_data    <= 1'b0;
      dat_seen    <= 1'b0;
      vic_ans_idx <= {ANS_W{1'b0}};
      beats       <= {GRF_BEATS{1'b0}};
      grant       <= {GRF_GRANT_W{1'b0}};
      error       <= 1'b0;
      fill_busy   <= 1'b0;
      compack     <= 1'b0;
    end else begin

      // Miss pass
      if (alloc) begin
        valid     <= 1'b1;
        req_wait  <= 1'b1;
        block     <= alloc_block;
        vic_state <= alloc_state;
        vic_busy  <= 1'b0;
        ans_seen  <= 1'b0;
        ans_data  <= 1'b0;
        dat_seen  <= 1'b0;
        beats     <= {GRF_BEATS{1'b0}};
        error     <= 1'b0;
        fill_busy <= 1'b0;
      end else begin
        block <= (block | block_set) & ~block_clear;
        if (req_load) req_wait <= 1'b0;
      end

      // Victim passes. A held pass keeps its state and is offered again.
      if (vic_load) vic_busy <= 1'b1;
      if (vic_done) begin
        vic_busy <= 1'b0;
        if (vic_out == GRF_L2_VIC_GONE) begin
          vic_state <= VIC_GONE;
        end else if (vic_out == GRF_L2_VIC_SENT) begin
          vic_state <= VIC_SENT;
          ans_seen  <= 1'b0;
          ans_data  <= 1'b0;
          dat_seen  <= 1'b0;
        end
      end else if (vic_state == VIC_SENT && answered) begin
        vic_state <= VIC_EVICT;
      end

      // The answer flit and its data come in either order
      if (ans_valid) begin
        ans_seen <= 1'b1;
        ans_data <= resp_has_data;
      end
      if (ansdat_valid) begin
        dat_seen    <= 1'b1;
        vic_ans_idx <= ansdat_line;
      end

      // Fill beats and passes
      if (beat_valid) begin
        beats[beat] <= 1'b1;
        grant       <= beat_grant;
        error       <= error | beat_error;
      end
      if (fill_load) fill_busy <= 1'b1;
      if (fill_held) fill_busy <= 1'b0;
      if (fill_done || err_load) begin
        valid     <= 1'b0;
        fill_busy <= 1'b0;
      end

      // CompAck of the last install, owed until it is loaded for the home
      if (fill_done || err_load) begin
        compack <= 1'b1;
      end else if (compack_load) begin
        compack <= 1'b0;
      end
    end
  end

  // The line, way and victim are loaded whenever t2 names the free miss, and
  // so also in its miss pass. This keeps the late miss decision off their
  // enables, and nothing reads them while the miss is free.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line        <= {LW{1'b0}};
      read_unique <= 1'b0;
      way         <= {WAY_W{1'b0}};
      vic_line    <= {LW{1'b0}};
    end else if (!valid && alloc_named) begin
      line        <= alloc_line;
      read_unique <= alloc_unique;
      way         <= alloc_way;
      vic_line    <= alloc_vic_line;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) data[beat*BEAT_W+:BEAT_W] <= beat_data;
  end

  // --------------------------------------------------------------------------
  // Requests and checks
  // --------------------------------------------------------------------------

  wire fill_in = &beats;
  wire vic_left = (vic_state == VIC_GONE);

  // A read waits for the CompAck of the txn's last read and for every
  // WriteBack of its line
  assign want_req = valid && req_wait && !compack && ((block | block_set) == {WBT{1'b0}});
  assign want_vic = valid && !vic_busy && (vic_state == VIC_RECALL || vic_state == VIC_EVICT);
  assign want_fill = valid && fill_in && !error && vic_left && !fill_busy;
  assign want_err = valid && fill_in && error && vic_left;
  assign want_compack = compack;

  assign vic_evict = (vic_state == VIC_EVICT);
  assign vic_ans_valid = ans_data && dat_seen;

  assign t1_victim = valid && !vic_left && (vic_line == t1_line);
  assign t1_recall = t1_victim && (vic_state == VIC_SENT) && !ans_seen;
  assign t1_set_match = valid && (line[SET_W-1:0] == t1_set);

endmodule
