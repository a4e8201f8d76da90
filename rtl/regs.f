+incdir+rtl/include
rtl/regs/grf_regs_cnt.v
rtl/regs/grf_regs.v
