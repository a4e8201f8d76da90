+incdir+rtl/include
rtl/common/grf_clkgate.v
rtl/mshr/grf_mshr_entry.v
rtl/mshr/grf_mshr_alloc.v
rtl/mshr/grf_mshr_wbb.v
rtl/mshr/grf_mshr.v
