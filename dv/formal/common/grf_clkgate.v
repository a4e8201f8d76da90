// ============================================================================
// grf_clkgate.v : always-open clock gate for the proofs
// ============================================================================

// The proofs run on one clock, so the gated clock is replaced by clk. This
// is exact as long as the gated registers change only with the gate open,
// which each proof's harness asserts.
module grf_clkgate (
    input  clk,
    input  enable,
    input  test_enable,
    output clk_gated
);

  assign clk_gated = clk;

endmodule
