+incdir+rtl/include
rtl/common/grf_ram_sp.v
rtl/common/grf_ram_2p.v
rtl/common/grf_clkgate.v
rtl/common/grf_reset_sync.v
rtl/l2/grf_l2_pipe_arb.v
rtl/l2/grf_l2_pipe_array.v
rtl/l2/grf_l2_pipe_vic.v
rtl/l2/grf_l2_pipe_dec.v
rtl/l2/grf_l2_pipe.v
rtl/l2/grf_l2_chk.v
rtl/l2/grf_l2_arb.v
rtl/l2/grf_l2_up_rd.v
rtl/l2/grf_l2_up_wb.v
rtl/l2/grf_l2_up_ans.v
rtl/l2/grf_l2_up_snpq.v
rtl/l2/grf_l2_up.v
rtl/l2/grf_l2_coh_slot.v
rtl/l2/grf_l2_coh_park.v
rtl/l2/grf_l2_coh_rsp.v
rtl/l2/grf_l2_coh_dat.v
rtl/l2/grf_l2_coh.v
rtl/l2/grf_l2_data_group.v
rtl/l2/grf_l2_data.v
rtl/l2/grf_l2_mshr_pick.v
rtl/l2/grf_l2_mshr_miss.v
rtl/l2/grf_l2_mshr_wbb.v
rtl/l2/grf_l2_mshr.v
rtl/l2/grf_l2_regs.v
rtl/l2/grf_l2_top.v
dv/macros/grf_fakeram_model.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeregfile_128x64.v
dv/sva/grf_ram_sp_sva.sv
dv/sva/grf_ram_2p_sva.sv
dv/sva/grf_clkgate_sva.sv
dv/sva/grf_reset_sync_sva.sv
dv/sva/grf_l2_pipe_sva.sv
dv/sva/grf_l2_chk_sva.sv
dv/sva/grf_l2_up_sva.sv
dv/sva/grf_l2_coh_sva.sv
dv/sva/grf_l2_data_sva.sv
dv/sva/grf_l2_mshr_sva.sv
dv/sva/grf_l2_regs_sva.sv
dv/sva/grf_l2_top_sva.sv
dv/unit/l2_top/tb_grf_l2_top.sv
