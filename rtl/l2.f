+incdir+rtl/include

// Wrappers
rtl/common/grf_ram_sp.v
rtl/common/grf_clkgate.v

// grf_l2_data, grf_l2_mshr and grf_l2_regs
rtl/l2/grf_l2_data_group.v
rtl/l2/grf_l2_data.v
rtl/l2/grf_l2_mshr_pick.v
rtl/l2/grf_l2_mshr_miss.v
rtl/l2/grf_l2_mshr_wbb.v
rtl/l2/grf_l2_mshr.v
rtl/l2/grf_l2_regs.v
