// ============================================================================
// tb_grf_bind.sv : checkers that see every unit of the testbench
// ============================================================================

bind tb_grf_top grf_owner_sva #(
    .UNITS (NCORES),
    .LINE_W(38)
) u_grf_owner_sva (.clk(clk));
