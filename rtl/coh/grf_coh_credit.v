// ============================================================================
// grf_coh_credit.v : credit counter for one outgoing channel
// ============================================================================

module grf_coh_credit #(
    parameter integer CREDITS = 4,
    parameter integer WIDTH   = 4
) (
    clk,
    rst_n,
    take,
    give,
    available,
    count
);

  input clk;
  input rst_n;
  input take;
  input give;
  output available;
  output [WIDTH-1:0] count;

  localparam [WIDTH-1:0] RESET_COUNT = CREDITS[WIDTH-1:0];

  reg [WIDTH-1:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= RESET_COUNT;
    end else if (take && !give) begin
      count_q <= count_q - 1'b1;
    end else if (give && !take) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign available = (count_q != {WIDTH{1'b0}});
  assign count     = count_q;

endmodule
