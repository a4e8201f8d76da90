+incdir+rtl/include
+incdir+dv/unit/l2_chk
rtl/common/grf_ram_sp.v
rtl/common/grf_ram_2p.v
rtl/common/grf_clkgate.v
rtl/l2/grf_l2_pipe_arb.v
rtl/l2/grf_l2_pipe_array.v
rtl/l2/grf_l2_pipe_vic.v
rtl/l2/grf_l2_pipe_dec.v
rtl/l2/grf_l2_pipe.v
rtl/l2/grf_l2_chk.v
dv/macros/grf_fakeram_model.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeregfile_128x64.v
dv/sva/grf_ram_sp_sva.sv
dv/sva/grf_ram_2p_sva.sv
dv/sva/grf_clkgate_sva.sv
dv/sva/grf_l2_pipe_sva.sv
dv/sva/grf_l2_chk_sva.sv
dv/unit/l2_chk/tb_grf_l2_chk.sv
