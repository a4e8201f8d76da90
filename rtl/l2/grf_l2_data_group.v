// ============================================================================
// grf_l2_data_group.v : one data group, its macros and clock gate
// ============================================================================

module grf_l2_data_group (
    clk,
    rst_n,
    en_clkgate,
    force_on,
    wake,
    ce,
    we,
    row,
    wdata,
    rdata,
    gated
);

  `include "grf_params.vh"
  `include "grf_l2_params.vh"

  localparam integer ROWS = GRF_L2_DATA_ROWS;
  localparam integer ROW_W = GRF_L2_DATA_ROW_W;
  localparam integer WAYS = GRF_L2_WAYS;
  localparam integer LINE_W = GRF_LINE_W;
  localparam integer BEAT_W = GRF_BEAT_W;
  localparam integer IDLE_W = 5;
  localparam integer IDLE_LIMIT_INT = GRF_L2_IDLE_GATE_CYCLES;
  localparam [IDLE_W-1:0] IDLE_LIMIT = IDLE_LIMIT_INT[IDLE_W-1:0];

  input clk;
  input rst_n;
  input en_clkgate;
  input force_on;
  input wake;
  input [WAYS-1:0] ce;
  input we;
  input [ROW_W-1:0] row;
  input [LINE_W-1:0] wdata;
  output [WAYS*LINE_W-1:0] rdata;
  output gated;

  // --------------------------------------------------------------------------
  // Idle clock gate
  // --------------------------------------------------------------------------

  // wake comes from t1, a cycle ahead of the edge that clocks the access, so
  // the gate is open for that edge and the latency does not change.
  reg wake_q;
  reg [IDLE_W-1:0] idle_count;
  wire gate_enable;
  wire clk_group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q     <= 1'b0;
      idle_count <= {IDLE_W{1'b0}};
    end else begin
      wake_q <= wake;
      if (wake_q) begin
        idle_count <= {IDLE_W{1'b0}};
      end else if (idle_count != IDLE_LIMIT) begin
        idle_count <= idle_count + 1'b1;
      end
    end
  end

  assign gate_enable = wake_q || idle_count != IDLE_LIMIT || !en_clkgate || force_on;
  assign gated = !gate_enable;

  grf_clkgate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_group)
  );

  // --------------------------------------------------------------------------
  // Beat macros of each way
  // --------------------------------------------------------------------------

  genvar way;
  genvar beat;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      for (beat = 0; beat < GRF_BEATS; beat = beat + 1) begin : g_beat
        grf_ram_sp #(
            .DEPTH(ROWS),
            .WIDTH(BEAT_W),
            .LANES(1)
        ) u_ram (
            .clk  (clk_group),
            .ce   (ce[way]),
            .we   (we),
            .addr (row),
            .wdata(wdata[beat*BEAT_W+:BEAT_W]),
            .rdata(rdata[way*LINE_W+beat*BEAT_W+:BEAT_W])
        );
      end
    end
  endgenerate

endmodule
