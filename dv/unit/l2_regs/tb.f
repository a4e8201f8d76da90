+incdir+rtl/include
rtl/l2/grf_l2_regs.v
dv/sva/grf_l2_regs_sva.sv
dv/unit/l2_regs/tb_grf_l2_regs.sv
