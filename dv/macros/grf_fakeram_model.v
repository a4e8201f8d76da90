// ============================================================================
// grf_fakeram_model.v
// Behavioural single-port SRAM shared by the fakeram models
// ============================================================================

module grf_fakeram_model #(
    parameter WORDS      = 64,
    parameter BITS       = 8,
    parameter ADDR_WIDTH = $clog2(WORDS)
) (
    input                       clk,
    input                       ce_in,
    input                       we_in,
    input      [ADDR_WIDTH-1:0] addr_in,
    input      [      BITS-1:0] wd_in,
    output reg [      BITS-1:0] rd_out
);

  reg     [BITS-1:0] mem                              [0:WORDS-1];
  integer            row;

  wire               addr_known = (^addr_in !== 1'bx);

  // A write leaves rd_out unknown. An unknown enable corrupts the addressed
  // row, or every row when the address is unknown too.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= addr_known ? mem[addr_in] : {BITS{1'bx}};
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      if (addr_known) begin
        mem[addr_in] <= wd_in;
      end else begin
        for (row = 0; row < WORDS; row = row + 1) begin
          mem[row] <= {BITS{1'bx}};
        end
      end
      rd_out <= {BITS{1'bx}};
    end else if (ce_in !== 1'b0) begin
      if (addr_known) begin
        mem[addr_in] <= {BITS{1'bx}};
      end else begin
        for (row = 0; row < WORDS; row = row + 1) begin
          mem[row] <= {BITS{1'bx}};
        end
      end
      rd_out <= {BITS{1'bx}};
    end
  end

endmodule
