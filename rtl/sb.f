+incdir+rtl/include
rtl/common/grf_clkgate.v
rtl/sb/grf_sb_alloc.v
rtl/sb/grf_sb_store.v
rtl/sb/grf_sb_own.v
rtl/sb/grf_sb_drain.v
rtl/sb/grf_sb_fwd.v
rtl/sb/grf_sb.v
