+incdir+rtl/include
rtl/common/grf_ram_sp.v
rtl/common/grf_clkgate.v
rtl/l2/grf_l2_data_group.v
rtl/l2/grf_l2_data.v
dv/sva/grf_ram_sp_sva.sv
dv/sva/grf_clkgate_sva.sv
dv/sva/grf_l2_data_sva.sv
dv/unit/l2_data/tb_grf_l2_data.sv
