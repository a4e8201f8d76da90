// ============================================================================
// grf_sq_data.v : store address and data registers, clock gated
// ============================================================================

module grf_sq_data (
    clk,
    rst_n,
    regs_en_clkgate,
    issue_valid,
    write_enable,
    write_addr,
    write_size,
    write_mask,
    write_data,
    write_device,
    entry_addr,
    entry_size,
    entry_mask,
    entry_data,
    entry_device,
    clock_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer AW = GRF_PA_W;
  localparam integer XW = GRF_DATA_W;
  localparam integer IDLE_W = 5;
  localparam [IDLE_W-1:0] IDLE_LIMIT = GRF_IDLE_GATE_CYCLES[IDLE_W-1:0];

  input clk;
  input rst_n;
  input regs_en_clkgate;
  input issue_valid;
  input [N-1:0] write_enable;
  input [AW-1:0] write_addr;
  input [1:0] write_size;
  input [7:0] write_mask;
  input [XW-1:0] write_data;
  input write_device;
  output [N*AW-1:0] entry_addr;
  output [N*2-1:0] entry_size;
  output [N*8-1:0] entry_mask;
  output [N*XW-1:0] entry_data;
  output [N-1:0] entry_device;
  output reg clock_gated;

  // --------------------------------------------------------------------------
  // Idle counter and clock gate
  // --------------------------------------------------------------------------

  // These registers change only on a store issue, so the enable follows the
  // issue strobe in the same cycle and the gate never adds latency.
  reg  [IDLE_W-1:0] idle_count;
  wire              idle_long = (idle_count == IDLE_LIMIT);
  wire              gate_enable = issue_valid | ~idle_long | ~regs_en_clkgate;
  wire              clk_cam;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count  <= {IDLE_W{1'b0}};
      clock_gated <= 1'b0;
    end else begin
      if (issue_valid) begin
        idle_count <= {IDLE_W{1'b0}};
      end else if (!idle_long) begin
        idle_count <= idle_count + 1'b1;
      end
      clock_gated <= ~gate_enable;
    end
  end

  grf_clkgate u_clkgate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_cam)
  );

  // --------------------------------------------------------------------------
  // Entry registers
  // --------------------------------------------------------------------------

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      reg [AW-1:0] addr_q;
      reg [   1:0] size_q;
      reg [   7:0] mask_q;
      reg [XW-1:0] data_q;
      reg          device_q;

      always @(posedge clk_cam) begin
        if (write_enable[entry]) begin
          addr_q   <= write_addr;
          size_q   <= write_size;
          mask_q   <= write_mask;
          data_q   <= write_data;
          device_q <= write_device;
        end
      end

      assign entry_addr[entry*AW+:AW] = addr_q;
      assign entry_size[entry*2+:2]   = size_q;
      assign entry_mask[entry*8+:8]   = mask_q;
      assign entry_data[entry*XW+:XW] = data_q;
      assign entry_device[entry]      = device_q;
    end
  endgenerate

endmodule
