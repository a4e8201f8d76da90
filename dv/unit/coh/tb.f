+incdir+rtl/include
rtl/common/grf_fifo.v
rtl/coh/grf_coh_credit.v
rtl/coh/grf_coh_snpq.v
rtl/coh/grf_coh_resv.v
rtl/coh/grf_coh_rsp.v
rtl/coh/grf_coh_vic.v
rtl/coh/grf_coh.v
dv/sva/grf_fifo_sva.sv
dv/sva/grf_coh_sva.sv
dv/unit/coh/tb_grf_coh.sv
