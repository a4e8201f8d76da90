+incdir+rtl/include

// grf_l2_data, grf_l2_mshr and grf_l2_regs
rtl/l2/grf_l2_regs.v
