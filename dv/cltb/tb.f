+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/l2tb
+incdir+dv/cltb
dv/sva/grf_ram_sp_sva.sv
dv/sva/grf_ram_2p_sva.sv
dv/sva/grf_clkgate_sva.sv
dv/sva/grf_reset_sync_sva.sv
dv/sva/grf_lq_sva.sv
dv/sva/grf_sq_sva.sv
dv/sva/grf_sb_sva.sv
dv/sva/grf_rrb_sva.sv
dv/sva/grf_dpipe_sva.sv
dv/sva/grf_mshr_sva.sv
dv/sva/grf_coh_sva.sv
dv/sva/grf_atom_sva.sv
dv/sva/grf_pf_sva.sv
dv/sva/grf_regs_sva.sv
dv/sva/grf_top_sva.sv
dv/sva/grf_formal_props_sva.sv
dv/sva/grf_l2_pipe_sva.sv
dv/sva/grf_l2_chk_sva.sv
dv/sva/grf_l2_up_sva.sv
dv/sva/grf_l2_coh_sva.sv
dv/sva/grf_l2_data_sva.sv
dv/sva/grf_l2_mshr_sva.sv
dv/sva/grf_l2_regs_sva.sv
dv/tb/tb_grf_if.sv
dv/tb/tb_rrb_probe.sv
dv/tb/tb_fig_probe.sv
dv/tb/tb_grf_pkg.sv
dv/tb/tb_grf_port_check.sv
dv/l2tb/tb_grf_l2_if.sv
dv/l2tb/tb_l2_port_check.sv
dv/cltb/tb_cl_probe_pkg.sv
dv/cltb/tb_cl_park_probe.sv
dv/cltb/tb_cl_link_check.sv
dv/cltb/tb_cl_array_probe.sv
dv/cltb/tb_cl_l2_ports.sv
dv/cltb/tb_cl_pkg.sv
dv/cltb/tb_grf_cluster.sv
