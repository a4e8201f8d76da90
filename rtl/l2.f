+incdir+rtl/include
rtl/common/grf_ram_sp.v
rtl/common/grf_ram_2p.v
rtl/common/grf_clkgate.v
// grf_l2_pipe
rtl/l2/grf_l2_pipe_arb.v
rtl/l2/grf_l2_pipe_array.v
rtl/l2/grf_l2_pipe_vic.v
rtl/l2/grf_l2_pipe_dec.v
rtl/l2/grf_l2_pipe.v
// grf_l2_chk
rtl/l2/grf_l2_chk.v
