+incdir+rtl/include
rtl/common/grf_ram_sp.v
rtl/common/grf_clkgate.v
rtl/dpipe/grf_dpipe_state.v
rtl/dpipe/grf_dpipe_pfm.v
rtl/dpipe/grf_dpipe_tags.v
rtl/dpipe/grf_dpipe_bank.v
rtl/dpipe/grf_dpipe_data.v
rtl/dpipe/grf_dpipe_ld.v
rtl/dpipe/grf_dpipe_st.v
rtl/dpipe/grf_dpipe_fill.v
rtl/dpipe/grf_dpipe_snprsp.v
rtl/dpipe/grf_dpipe_mp_sel.v
rtl/dpipe/grf_dpipe_mp_m2.v
rtl/dpipe/grf_dpipe_mp_out.v
rtl/dpipe/grf_dpipe_mp.v
rtl/dpipe/grf_dpipe.v
