+define+GRF_SB_ENTRIES_CFG=32
+incdir+rtl/include
+incdir+dv/unit/rrb
rtl/common/grf_clkgate.v
rtl/rrb/grf_rrb_req.v
rtl/rrb/grf_rrb_state.v
rtl/rrb/grf_rrb_rel.v
rtl/rrb/grf_rrb_pin.v
rtl/rrb/grf_rrb.v
dv/sva/grf_rrb_sva.sv
dv/unit/rrb/tb_grf_rrb.sv
