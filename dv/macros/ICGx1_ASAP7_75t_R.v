// ============================================================================
// ICGx1_ASAP7_75t_R.v
// Simulation model of the ASAP7 integrated clock gate
// ============================================================================

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_latched;

  always @(*) begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latched;

endmodule
