+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/l2tb
dv/l2tb/tb_grf_l2_if.sv
dv/l2tb/tb_l2_pkg.sv
dv/l2tb/tb_l2_port_check.sv
dv/l2tb/tb_grf_l2_top.sv
