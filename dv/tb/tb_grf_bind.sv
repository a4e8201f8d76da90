// ============================================================================
// tb_grf_bind.sv : checkers that see every unit of the testbench
// ============================================================================

bind tb_grf_top grf_owner_sva #(
    .UNITS (NCORES),
    .LINE_W(38)
) u_grf_owner_sva (.clk(clk));

// The release of a parked snoop against the reservation of grf_coh, which
// only the top sees together with the RRB entries
bind grf_top grf_rrb_resv_sva #(
    .ENTRIES(GRF_RRB_ENTRIES),
    .IDX_W  (GRF_RRB_IDX_W),
    .SSN_W  (GRF_SSN_W)
) u_grf_rrb_resv_sva (
    .clk             (clk),
    .rst_n           (rst_n_sync),
    .coh_resv_ok     (coh_resv_ok),
    .sb_ssn_oldest   (sb_ssn_oldest),
    .sb_ssn_any      (sb_ssn_any),
    .dp_park_valid_m1(dp_park_valid_m1),
    .dp_park_idx_m1  (dp_park_idx_m1),
    .entry_valid     (u_rrb.entry_valid),
    .entry_rel       (u_rrb.entry_rel),
    .entry_home      (u_rrb.entry_home),
    .entry_ptr       (u_rrb.entry_ptr),
    .fwd_a_vec       (u_rrb.fwd_a_vec),
    .fwd_b_vec       (u_rrb.fwd_b_vec)
);
