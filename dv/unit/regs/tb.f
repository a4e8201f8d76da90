+incdir+rtl/include
+incdir+dv/unit/regs
rtl/regs/grf_regs_cnt.v
rtl/regs/grf_regs.v
dv/sva/grf_regs_sva.sv
dv/unit/regs/tb_grf_regs.sv
