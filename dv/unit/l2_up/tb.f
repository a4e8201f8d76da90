+incdir+rtl/include
rtl/l2/grf_l2_arb.v
rtl/l2/grf_l2_up_rd.v
rtl/l2/grf_l2_up_wb.v
rtl/l2/grf_l2_up_ans.v
rtl/l2/grf_l2_up_snpq.v
rtl/l2/grf_l2_up.v
dv/sva/grf_l2_up_sva.sv
dv/unit/l2_up/tb_grf_l2_up.sv
