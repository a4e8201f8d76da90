+incdir+rtl/include
+incdir+dv/tb
-f rtl/grf_top.f
dv/sva/grf_ram_sp_sva.sv
dv/sva/grf_clkgate_sva.sv
dv/sva/grf_reset_sync_sva.sv
dv/sva/grf_lq_sva.sv
dv/sva/grf_sq_sva.sv
dv/sva/grf_sb_sva.sv
dv/sva/grf_rrb_sva.sv
dv/sva/grf_dpipe_sva.sv
dv/sva/grf_mshr_sva.sv
dv/sva/grf_fifo_sva.sv
dv/sva/grf_coh_sva.sv
dv/sva/grf_atom_sva.sv
dv/sva/grf_pf_sva.sv
dv/sva/grf_regs_sva.sv
dv/sva/grf_top_sva.sv
dv/sva/grf_owner_sva.sv
dv/sva/grf_formal_props_sva.sv
dv/tb/tb_grf_if.sv
dv/tb/tb_rrb_probe.sv
dv/tb/tb_fig_probe.sv
dv/tb/tb_grf_pkg.sv
dv/tb/tb_grf_port_check.sv
dv/tb/tb_grf_top.sv
dv/tb/tb_grf_bind.sv
