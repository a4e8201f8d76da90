+incdir+rtl/include
rtl/common/grf_clkgate.v
rtl/pf/grf_pf_table.v
rtl/pf/grf_pf_throttle.v
rtl/pf/grf_pf.v
