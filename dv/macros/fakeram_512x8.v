// ============================================================================
// fakeram_512x8.v
// Simulation model of the 512x8 ASAP7 SRAM macro
// ============================================================================

module fakeram_512x8 (
    input        clk,
    input        ce_in,
    input        we_in,
    input  [8:0] addr_in,
    input  [7:0] wd_in,
    output [7:0] rd_out
);

  grf_fakeram_model #(
      .WORDS(512),
      .BITS (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
