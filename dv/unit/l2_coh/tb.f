+incdir+rtl/include
rtl/l2/grf_l2_arb.v
rtl/l2/grf_l2_coh_slot.v
rtl/l2/grf_l2_coh_park.v
rtl/l2/grf_l2_coh_rsp.v
rtl/l2/grf_l2_coh_dat.v
rtl/l2/grf_l2_coh.v
dv/sva/grf_l2_coh_sva.sv
dv/unit/l2_coh/tb_grf_l2_coh.sv
