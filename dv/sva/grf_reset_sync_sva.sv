// ============================================================================
// grf_reset_sync_sva.sv
// Bound checker for the reset synchronizer
// ============================================================================

module grf_reset_sync_sva (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  // Input and output history
  logic rst_n_in_q1;
  logic rst_n_in_q2;
  logic rst_n_out_q1;

  always_ff @(posedge clk) begin
    rst_n_in_q1  <= rst_n_in;
    rst_n_in_q2  <= rst_n_in_q1;
    rst_n_out_q1 <= rst_n_out;
  end

  wire released = rst_n_out && !rst_n_out_q1;
  wire held_two = rst_n_in && rst_n_in_q1 && rst_n_in_q2;

  a_assert_passes :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out)
  else $error("grf_reset_sync: output released while input asserted");

  a_release_after_two :
  assert property (@(posedge clk) released |-> held_two)
  else $error("grf_reset_sync: release faster than two clocks");

endmodule

bind grf_reset_sync grf_reset_sync_sva u_grf_reset_sync_sva (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);
