// ============================================================================
// grf_ram_sp.v
// Single-port RAM on ASAP7 macros or flops
// ============================================================================

module grf_ram_sp #(
    parameter DEPTH      = 16,
    parameter WIDTH      = 32,
    parameter LANES      = 1,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  input clk;
  input ce;
  input [LANES-1:0] we;
  input [ADDR_WIDTH-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  localparam LANE_WIDTH = WIDTH / LANES;
  localparam FLOP_MAX_BITS = 4096;

  // Simulation leaves read data unknown after a write, as the macros do, so
  // that no reader can depend on it at small sizes.
`ifdef SYNTHESIS
  localparam WRITE_CLOBBERS_READ = 0;
`else
  localparam WRITE_CLOBBERS_READ = 1;
`endif

  localparam SHAPE_512X8 = (DEPTH == 512) && (WIDTH == 8);
  localparam SHAPE_64X256 = (DEPTH == 64) && (WIDTH == 256);
  localparam SHAPE_128X64 = (DEPTH == 128) && (WIDTH == 64);
  localparam SHAPE_256X256 = (DEPTH == 256) && (WIDTH == 256);
  localparam SHAPE_MACRO = SHAPE_512X8 || SHAPE_64X256 || SHAPE_128X64 || SHAPE_256X256;

  // --------------------------------------------------------------------------
  // Parameter checks
  // --------------------------------------------------------------------------

  generate
    if (DEPTH < 2 || ADDR_WIDTH != $clog2(DEPTH)) begin : g_bad_depth
      $error("grf_ram_sp: DEPTH %0d needs ADDR_WIDTH %0d", DEPTH, $clog2(DEPTH));
    end
    if (LANES < 1 || WIDTH % LANES != 0) begin : g_bad_lanes
      $error("grf_ram_sp: WIDTH %0d is not a multiple of LANES %0d", WIDTH, LANES);
    end
    if (SHAPE_MACRO && LANES != 1) begin : g_bad_macro_lanes
      $error("grf_ram_sp: %0dx%0d maps to a macro without write mask", DEPTH, WIDTH);
    end
    if (!SHAPE_MACRO && DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_bad_shape
      $error("grf_ram_sp: no macro for %0dx%0d and too large for flops", DEPTH, WIDTH);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  generate
    if (SHAPE_512X8) begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we[0]),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE_64X256) begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we[0]),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE_128X64) begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we[0]),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE_256X256) begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we[0]),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_flops
      wire write = |we;
      genvar lane;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        reg [LANE_WIDTH-1:0] mem     [0:DEPTH-1];
        reg [LANE_WIDTH-1:0] rdata_q;

        always @(posedge clk) begin
          if (ce && we[lane]) begin
            mem[addr] <= wdata[lane*LANE_WIDTH+:LANE_WIDTH];
          end
        end

        always @(posedge clk) begin
          if (ce && !write) begin
            rdata_q <= mem[addr];
          end else if (ce && WRITE_CLOBBERS_READ) begin
            rdata_q <= {LANE_WIDTH{1'bx}};
          end
        end

        assign rdata[lane*LANE_WIDTH+:LANE_WIDTH] = rdata_q;
      end
    end
  endgenerate

endmodule
