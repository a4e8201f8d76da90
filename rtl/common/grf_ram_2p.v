// ============================================================================
// grf_ram_2p.v
// One-read one-write RAM on ASAP7 register files or flops
// ============================================================================

module grf_ram_2p #(
    parameter DEPTH      = 16,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    clk,
    re,
    raddr,
    rdata,
    we,
    waddr,
    wdata
);

  input clk;
  input re;
  input [ADDR_WIDTH-1:0] raddr;
  output [WIDTH-1:0] rdata;
  input we;
  input [ADDR_WIDTH-1:0] waddr;
  input [WIDTH-1:0] wdata;

  localparam FLOP_MAX_BITS = 4096;

  // Simulation leaves the read data unknown when the read and the write name
  // one row in a cycle, as the macro model does, so that no reader can depend
  // on either order.
`ifdef SYNTHESIS
  localparam COLLISION_CLOBBERS_READ = 0;
`else
  localparam COLLISION_CLOBBERS_READ = 1;
`endif

  localparam SHAPE_128X64 = (DEPTH == 128) && (WIDTH == 64);
  localparam SHAPE_MACRO = SHAPE_128X64;

  // --------------------------------------------------------------------------
  // Parameter checks
  // --------------------------------------------------------------------------

  generate
    if (DEPTH < 2 || ADDR_WIDTH != $clog2(DEPTH)) begin : g_bad_depth
      $error("grf_ram_2p: DEPTH %0d needs ADDR_WIDTH %0d", DEPTH, $clog2(DEPTH));
    end
    if (!SHAPE_MACRO && DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_bad_shape
      $error("grf_ram_2p: no macro for %0dx%0d and too large for flops", DEPTH, WIDTH);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  generate
    if (SHAPE_128X64) begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (re),
          .wen_in   (we),
          .raddr_in (raddr),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rdata_out(rdata)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem     [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (re && we && raddr == waddr && COLLISION_CLOBBERS_READ) begin
          rdata_q <= {WIDTH{1'bx}};
        end else if (re) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
