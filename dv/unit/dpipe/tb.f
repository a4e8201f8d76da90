+incdir+rtl/include
-f rtl/dpipe.f
dv/macros/grf_fakeram_model.v
dv/macros/fakeram_512x8.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_128x64.v
dv/macros/ICGx1_ASAP7_75t_R.v
dv/sva/grf_ram_sp_sva.sv
dv/sva/grf_clkgate_sva.sv
dv/sva/grf_dpipe_sva.sv
dv/unit/dpipe/tb_grf_dpipe_pkg.sv
dv/unit/dpipe/tb_grf_dpipe.sv
