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
    .ENTRIES   (GRF_RRB_ENTRIES),
    .IDX_W     (GRF_RRB_IDX_W),
    .SSN_W     (GRF_SSN_W),
    .SB_ENTRIES(GRF_SB_ENTRIES),
    .SB_IDX_W  (GRF_SB_IDX_W)
) u_grf_rrb_resv_sva (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .coh_resv_ok        (coh_resv_ok),
    .sb_ssn_oldest      (sb_ssn_oldest),
    .sb_ssn_any         (sb_ssn_any),
    .dp_park_valid_m1   (dp_park_valid_m1),
    .dp_park_idx_m1     (dp_park_idx_m1),
    .entry_valid        (u_rrb.entry_valid),
    .entry_rel          (u_rrb.entry_rel),
    .entry_home         (u_rrb.entry_home),
    .entry_ptr          (u_rrb.entry_ptr),
    .fwd_a_vec          (u_rrb.fwd_a_vec),
    .fwd_b_vec          (u_rrb.fwd_b_vec),
    .sb_drn_valid_d0    (sb_drn_valid_d0),
    .dp_drn_ready_d0    (dp_drn_ready_d0),
    .sb_drn_ooo_d0      (sb_drn_ooo_d0),
    .sb_drn_idx_d0      (sb_drn_idx_d0),
    .sb_entry_ssn_old   (u_sb.entry_ssn_old),
    .sb_entry_drop      (u_sb.entry_drop),
    .atom_mp_valid      (atom_mp_valid),
    .atom_mp_ssn        (atom_mp_ssn),
    .atom_sc_fail_early (u_atom.u_seq.sc_fail_early),
    .atom_seq_ssn       (u_atom.u_seq.ssn_q),
    .sq_atom_valid      (sq_atom_valid),
    .sq_atom_device     (sq_atom_device),
    .atom_sq_ready      (atom_sq_ready),
    .sq_atom_ssn        (sq_atom_ssn),
    .sq_leave_fire      (u_sq.leave_fire),
    .sq_cmt_valid       (sq_cmt_valid),
    .sb_cmt_ready       (sb_cmt_ready),
    .sq_cmt_fence       (sq_cmt_fence),
    .sq_cmt_ssn         (sq_cmt_ssn),
    .core_st_alloc_valid(core_st_alloc_valid),
    .lsu_ssn_next       (lsu_ssn_next)
);
