+incdir+rtl/include
+incdir+dv/unit/l2_mshr
rtl/l2/grf_l2_mshr_pick.v
rtl/l2/grf_l2_mshr_miss.v
rtl/l2/grf_l2_mshr_wbb.v
rtl/l2/grf_l2_mshr.v
dv/sva/grf_l2_mshr_sva.sv
dv/unit/l2_mshr/tb_grf_l2_mshr.sv
