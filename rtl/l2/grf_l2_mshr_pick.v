// ============================================================================
// grf_l2_mshr_pick.v : round-robin pick among requesting entries
// ============================================================================

module grf_l2_mshr_pick #(
    parameter N = 8,
    parameter W = 3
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
  input [N-1:0] request;
  input advance;
  output found;
  output reg [W-1:0] index;

  localparam [W-1:0] LAST = N[W-1:0] - 1'b1;

  // The search starts at the entry after the last one taken
  reg [W-1:0] start_q;
  reg [N-1:0] ahead;
  reg ahead_found;
  reg [W-1:0] ahead_index;
  reg [W-1:0] first_index;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      ahead[entry] = request[entry] && (entry[W-1:0] >= start_q);
    end
    ahead_found = |ahead;
    ahead_index = {W{1'b0}};
    first_index = {W{1'b0}};
    for (entry = N - 1; entry >= 0; entry = entry - 1) begin
      if (ahead[entry]) ahead_index = entry[W-1:0];
      if (request[entry]) first_index = entry[W-1:0];
    end
    index = ahead_found ? ahead_index : first_index;
  end

  assign found = |request;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= {W{1'b0}};
    end else if (advance && found) begin
      start_q <= (index == LAST) ? {W{1'b0}} : index + 1'b1;
    end
  end

endmodule
