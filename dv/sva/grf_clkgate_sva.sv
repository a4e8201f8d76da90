// ============================================================================
// grf_clkgate_sva.sv
// Bound checker for the clock gate wrapper
// ============================================================================

module grf_clkgate_sva (
    input logic clk,
    input logic enable,
    input logic test_enable,
    input logic clk_gated
);

  a_enable_known :
  assert property (@(posedge clk) !$isunknown({enable, test_enable}))
  else $error("grf_clkgate: enable unknown at the clock edge");

  // Edges of the gated clock follow edges of clk in the same time step.
  // Sampled values would see clk before its edge, so these checks are
  // immediate.
  always @(posedge clk_gated) begin
    a_rise_in_high_phase :
    assert (clk === 1'b1)
    else $error("grf_clkgate: gated clock rose while clk low");
  end

  always @(negedge clk_gated) begin
    a_no_glitch :
    assert (clk === 1'b0)
    else $error("grf_clkgate: gated clock fell while clk high");
  end

endmodule

bind grf_clkgate grf_clkgate_sva u_grf_clkgate_sva (
    .clk        (clk),
    .enable     (enable),
    .test_enable(test_enable),
    .clk_gated  (clk_gated)
);
