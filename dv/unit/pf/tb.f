+incdir+rtl/include
+incdir+dv/unit/pf
rtl/common/grf_clkgate.v
rtl/pf/grf_pf_table.v
rtl/pf/grf_pf_throttle.v
rtl/pf/grf_pf.v
dv/sva/grf_pf_sva.sv
dv/unit/pf/tb_grf_pf.sv
