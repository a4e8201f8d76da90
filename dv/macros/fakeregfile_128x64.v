// ============================================================================
// fakeregfile_128x64.v
// Simulation model of the 128x64 ASAP7 register file
// ============================================================================

module fakeregfile_128x64 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input             wen_in,
    input      [ 6:0] raddr_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    output reg [63:0] rdata_out
);

  localparam WORDS = 128;
  localparam BITS = 64;

  reg     [BITS-1:0] mem                                [0:WORDS-1];
  integer            row;

  wire               raddr_known = (^raddr_in !== 1'bx);
  wire               waddr_known = (^waddr_in !== 1'bx);

  // Masked write. An unknown enable corrupts the addressed row, or every row
  // when the address is unknown too.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && waddr_known) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (waddr_known) begin
        mem[waddr_in] <= {BITS{1'bx}};
      end else begin
        for (row = 0; row < WORDS; row = row + 1) begin
          mem[row] <= {BITS{1'bx}};
        end
      end
    end
  end

  // A read of the row being written returns unknown data
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (!raddr_known || (wen_in !== 1'b0 && (!waddr_known || raddr_in == waddr_in))) begin
        rdata_out <= {BITS{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule
