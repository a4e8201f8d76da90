// ============================================================================
// grf_l2_arb.v : round-robin picker
// ============================================================================

module grf_l2_arb #(
    parameter integer COUNT   = 8,
    parameter integer INDEX_W = 3
) (
    clk,
    rst_n,
    request,
    advance,
    found,
    index
);

  input clk;
  input rst_n;
  input [COUNT-1:0] request;
  input advance;
  output found;
  output reg [INDEX_W-1:0] index;

  localparam integer LAST_INT = COUNT - 1;
  localparam [INDEX_W-1:0] LAST = LAST_INT[INDEX_W-1:0];

  reg     [INDEX_W-1:0] start_q;
  reg     [  COUNT-1:0] upper;
  reg                   upper_found;
  reg     [INDEX_W-1:0] upper_index;
  reg     [INDEX_W-1:0] lower_index;

  integer               k;

  // --------------------------------------------------------------------------
  // First request at or above the start, else the first of all
  // --------------------------------------------------------------------------

  always @(*) begin
    upper_found = 1'b0;
    upper_index = {INDEX_W{1'b0}};
    lower_index = {INDEX_W{1'b0}};
    for (k = COUNT - 1; k >= 0; k = k - 1) begin
      upper[k] = request[k] && (k[INDEX_W-1:0] >= start_q);
      if (upper[k]) begin
        upper_found = 1'b1;
        upper_index = k[INDEX_W-1:0];
      end
      if (request[k]) begin
        lower_index = k[INDEX_W-1:0];
      end
    end
    index = upper_found ? upper_index : lower_index;
  end

  assign found = |request;

  // --------------------------------------------------------------------------
  // Start moves past the last pick
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= {INDEX_W{1'b0}};
    end else if (advance && found) begin
      start_q <= (index == LAST) ? {INDEX_W{1'b0}} : index + 1'b1;
    end
  end

endmodule
