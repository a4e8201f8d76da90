+incdir+rtl/include
+incdir+dv/tb
dv/tb/stub/grf_top_stub.v
dv/tb/tb_grf_if.sv
dv/tb/tb_grf_pkg.sv
dv/tb/tb_grf_port_check.sv
dv/tb/tb_grf_top.sv
