+incdir+rtl/include
rtl/common/grf_clkgate.v
rtl/rrb/grf_rrb_req.v
rtl/rrb/grf_rrb_state.v
rtl/rrb/grf_rrb_rel.v
rtl/rrb/grf_rrb_pin.v
rtl/rrb/grf_rrb.v
