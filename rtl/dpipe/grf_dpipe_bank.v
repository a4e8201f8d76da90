// ============================================================================
// grf_dpipe_bank.v : one data bank, eight byte-lane macros
// ============================================================================

module grf_dpipe_bank (
    clk,
    rst_n,
    regs_en_clkgate,
    wake,
    ce,
    we,
    addr,
    wdata,
    rdata,
    gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ROWS = GRF_WAYS * GRF_SETS;
  localparam integer IDLE_W = 5;
  localparam integer IDLE_LIMIT_INT = GRF_IDLE_GATE_CYCLES;
  localparam [IDLE_W-1:0] IDLE_LIMIT = IDLE_LIMIT_INT[IDLE_W-1:0];

  input clk;
  input rst_n;
  input regs_en_clkgate;
  input wake;
  input [GRF_LANES-1:0] ce;
  input [GRF_LANES-1:0] we;
  input [GRF_DATA_ROW_W-1:0] addr;
  input [GRF_LANES*8-1:0] wdata;
  output [GRF_LANES*8-1:0] rdata;
  output gated;

  // --------------------------------------------------------------------------
  // Idle clock gate
  // --------------------------------------------------------------------------

  // The wake input names the banks needed in the next cycle, so the gate is
  // open before the edge that clocks the access and latency is unchanged.
  reg               wake_q;
  reg  [IDLE_W-1:0] idle_count;
  wire              gate_enable;
  wire              clk_bank;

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

  assign gate_enable = wake_q || idle_count != IDLE_LIMIT || !regs_en_clkgate;
  assign gated = !gate_enable;

  grf_clkgate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_bank)
  );

  // --------------------------------------------------------------------------
  // Lane macros
  // --------------------------------------------------------------------------

  genvar lane;

  generate
    for (lane = 0; lane < GRF_LANES; lane = lane + 1) begin : g_lane
      grf_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(8),
          .LANES(1)
      ) u_ram (
          .clk  (clk_bank),
          .ce   (ce[lane]),
          .we   (we[lane]),
          .addr (addr),
          .wdata(wdata[lane*8+:8]),
          .rdata(rdata[lane*8+:8])
      );
    end
  endgenerate

endmodule
