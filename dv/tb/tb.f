+incdir+rtl/include
+incdir+dv/tb
-f rtl/grf_top.f
dv/tb/tb_grf_if.sv
dv/tb/tb_grf_pkg.sv
dv/tb/tb_grf_port_check.sv
dv/tb/tb_grf_top.sv
