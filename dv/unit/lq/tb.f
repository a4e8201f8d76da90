-f rtl/lq.f
+incdir+dv/unit/lq
dv/sva/grf_lq_sva.sv
dv/unit/lq/tb_grf_lq.sv
