+incdir+rtl/include
rtl/common/grf_ram_sp.v
rtl/common/grf_ram_2p.v
rtl/common/grf_clkgate.v
rtl/common/grf_reset_sync.v
// grf_l2_pipe
rtl/l2/grf_l2_pipe_arb.v
rtl/l2/grf_l2_pipe_array.v
rtl/l2/grf_l2_pipe_vic.v
rtl/l2/grf_l2_pipe_dec.v
rtl/l2/grf_l2_pipe.v
// grf_l2_chk
rtl/l2/grf_l2_chk.v
// grf_l2_up and grf_l2_coh
rtl/l2/grf_l2_arb.v
rtl/l2/grf_l2_up_rd.v
rtl/l2/grf_l2_up_wb.v
rtl/l2/grf_l2_up_ans.v
rtl/l2/grf_l2_up_snpq.v
rtl/l2/grf_l2_up.v
rtl/l2/grf_l2_coh_slot.v
rtl/l2/grf_l2_coh_park.v
rtl/l2/grf_l2_coh_rsp.v
rtl/l2/grf_l2_coh_dat.v
rtl/l2/grf_l2_coh.v
// grf_l2_data, grf_l2_mshr and grf_l2_regs
rtl/l2/grf_l2_data_group.v
rtl/l2/grf_l2_data.v
rtl/l2/grf_l2_mshr_pick.v
rtl/l2/grf_l2_mshr_miss.v
rtl/l2/grf_l2_mshr_wbb.v
rtl/l2/grf_l2_mshr.v
rtl/l2/grf_l2_regs.v
// grf_l2_top
rtl/l2/grf_l2_top.v
