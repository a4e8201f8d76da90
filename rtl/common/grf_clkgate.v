// ============================================================================
// grf_clkgate.v
// Latch-based clock gate
// ============================================================================

module grf_clkgate (
    clk,
    enable,
    test_enable,
    clk_gated
);

  input clk;
  input enable;
  input test_enable;
  output clk_gated;

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(clk_gated)
  );
`else
  reg enable_latched;

  always @(*) begin
    if (!clk) begin
      enable_latched = enable | test_enable;
    end
  end

  assign clk_gated = clk & enable_latched;
`endif

endmodule
