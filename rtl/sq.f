+incdir+rtl/include
rtl/common/grf_clkgate.v
rtl/sq/grf_sq_pick.v
rtl/sq/grf_sq_data.v
rtl/sq/grf_sq_issue.v
rtl/sq/grf_sq_fwd.v
rtl/sq/grf_sq_hint.v
rtl/sq/grf_sq_cpl.v
rtl/sq/grf_sq_rrbq.v
rtl/sq/grf_sq_ptr.v
rtl/sq/grf_sq_entry.v
rtl/sq/grf_sq_head.v
rtl/sq/grf_sq_status.v
rtl/sq/grf_sq.v
