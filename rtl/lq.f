+incdir+rtl/include
rtl/common/grf_clkgate.v
rtl/lq/grf_lq_older.v
rtl/lq/grf_lq_pick2.v
rtl/lq/grf_lq_alloc.v
rtl/lq/grf_lq_cam.v
rtl/lq/grf_lq_state.v
rtl/lq/grf_lq_sel.v
rtl/lq/grf_lq_cpl.v
rtl/lq/grf_lq.v
