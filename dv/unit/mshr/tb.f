+incdir+rtl/include
rtl/common/grf_clkgate.v
rtl/mshr/grf_mshr_entry.v
rtl/mshr/grf_mshr_alloc.v
rtl/mshr/grf_mshr_wbb.v
rtl/mshr/grf_mshr.v
dv/sva/grf_mshr_sva.sv
dv/unit/mshr/tb_grf_mshr_model.sv
dv/unit/mshr/tb_grf_mshr.sv
