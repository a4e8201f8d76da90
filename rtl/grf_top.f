+incdir+rtl/include
rtl/common/grf_ram_sp.v
rtl/common/grf_clkgate.v
rtl/common/grf_reset_sync.v
rtl/common/grf_fifo.v
rtl/lq/grf_lq_older.v
rtl/lq/grf_lq_pick2.v
rtl/lq/grf_lq_alloc.v
rtl/lq/grf_lq_cam.v
rtl/lq/grf_lq_state.v
rtl/lq/grf_lq_sel.v
rtl/lq/grf_lq_cpl.v
rtl/lq/grf_lq.v
rtl/sq/grf_sq_pick.v
rtl/sq/grf_sq_data.v
rtl/sq/grf_sq_issue.v
rtl/sq/grf_sq_fwd.v
rtl/sq/grf_sq_hint.v
rtl/sq/grf_sq_cpl.v
rtl/sq/grf_sq_rrbq.v
rtl/sq/grf_sq_ptr.v
rtl/sq/grf_sq_entry.v
rtl/sq/grf_sq_head.v
rtl/sq/grf_sq_status.v
rtl/sq/grf_sq.v
rtl/sb/grf_sb_alloc.v
rtl/sb/grf_sb_store.v
rtl/sb/grf_sb_own.v
rtl/sb/grf_sb_drain.v
rtl/sb/grf_sb_fwd.v
rtl/sb/grf_sb.v
rtl/rrb/grf_rrb_req.v
rtl/rrb/grf_rrb_state.v
rtl/rrb/grf_rrb_rel.v
rtl/rrb/grf_rrb_pin.v
rtl/rrb/grf_rrb.v
rtl/dpipe/grf_dpipe_state.v
rtl/dpipe/grf_dpipe_pfm.v
rtl/dpipe/grf_dpipe_tags.v
rtl/dpipe/grf_dpipe_bank.v
rtl/dpipe/grf_dpipe_data.v
rtl/dpipe/grf_dpipe_ld.v
rtl/dpipe/grf_dpipe_st.v
rtl/dpipe/grf_dpipe_fill.v
rtl/dpipe/grf_dpipe_snprsp.v
rtl/dpipe/grf_dpipe_mp_sel.v
rtl/dpipe/grf_dpipe_mp_m2.v
rtl/dpipe/grf_dpipe_mp_out.v
rtl/dpipe/grf_dpipe_mp.v
rtl/dpipe/grf_dpipe.v
rtl/mshr/grf_mshr_entry.v
rtl/mshr/grf_mshr_alloc.v
rtl/mshr/grf_mshr_wbb.v
rtl/mshr/grf_mshr.v
rtl/coh/grf_coh_credit.v
rtl/coh/grf_coh_snpq.v
rtl/coh/grf_coh_resv.v
rtl/coh/grf_coh_rsp.v
rtl/coh/grf_coh_vic.v
rtl/coh/grf_coh.v
rtl/atom/grf_atom_alu.v
rtl/atom/grf_atom_seq.v
rtl/atom/grf_atom_dev.v
rtl/atom/grf_atom.v
rtl/pf/grf_pf_table.v
rtl/pf/grf_pf_throttle.v
rtl/pf/grf_pf.v
rtl/regs/grf_regs_cnt.v
rtl/regs/grf_regs.v
rtl/grf_top.v
