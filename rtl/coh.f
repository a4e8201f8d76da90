+incdir+rtl/include
rtl/common/grf_fifo.v
rtl/coh/grf_coh_credit.v
rtl/coh/grf_coh_snpq.v
rtl/coh/grf_coh_resv.v
rtl/coh/grf_coh_rsp.v
rtl/coh/grf_coh_vic.v
rtl/coh/grf_coh.v
