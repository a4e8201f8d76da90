# ============================================================================
# snoop.sby : snoop path proofs across the agent, pipe and RRB
# ============================================================================
# once: each snoop is answered once, and within 16 cycles unless it is parked
#       behind an unsatisfied pointer, for 16 cycles from reset
# park: a parked snoop is answered within 8 cycles of the write that
#       satisfies its pointer, for 20 cycles from reset
# cover: the cases the properties are about are reached within 16 cycles, in
#        the park task's environment, which allows fewer runs than once's
# Every task runs with a four-entry snoop queue, two RRB entries in release
# groups of one, so that two groups can be alive, and two sets of two ways.
# The RRB's line-match matrix has rows for two SB entries, one for each line.
# Paths are from the repository root, where make runs sby.

[tasks]
once
park
cover

[options]
once: mode bmc
once: depth 16
park: mode bmc
park: depth 20
cover: mode cover
cover: depth 16
# Cover traces are kept as witness files only, because writing a VCD of each
# took most of the task's time
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
once: read_slang -I . -DGRF_SNPQ_ENTRIES_CFG=4 -DGRF_RRB_ENTRIES_CFG=2 -DGRF_RRB_GROUP_CFG=1 -DGRF_SB_ENTRIES_CFG=2 -DGRF_SETS_CFG=2 -DGRF_SET_W_CFG=1 -DGRF_WAYS_CFG=2 -DGRF_WAY_W_CFG=1 -DGRF_MSHR_ENTRIES_CFG=4 grf_clkgate.v grf_formal_env.sv grf_coh_credit.v grf_coh_snpq.v grf_coh_resv.v grf_fifo.v grf_coh_rsp.v grf_coh_vic.v grf_coh.v grf_dpipe_fill.v grf_dpipe_snprsp.v grf_dpipe_mp_sel.v grf_dpipe_mp_m2.v grf_dpipe_mp_out.v grf_dpipe_mp.v grf_rrb_req.v grf_rrb_state.v grf_rrb_rel.v grf_rrb_pin.v grf_rrb.v grf_snoop_formal.sv --top grf_snoop_formal
park: read_slang -I . -DGRF_SNOOP_PARK_BOUND -DGRF_SNPQ_ENTRIES_CFG=4 -DGRF_RRB_ENTRIES_CFG=2 -DGRF_RRB_GROUP_CFG=1 -DGRF_SB_ENTRIES_CFG=2 -DGRF_SETS_CFG=2 -DGRF_SET_W_CFG=1 -DGRF_WAYS_CFG=2 -DGRF_WAY_W_CFG=1 -DGRF_MSHR_ENTRIES_CFG=4 grf_clkgate.v grf_formal_env.sv grf_coh_credit.v grf_coh_snpq.v grf_coh_resv.v grf_fifo.v grf_coh_rsp.v grf_coh_vic.v grf_coh.v grf_dpipe_fill.v grf_dpipe_snprsp.v grf_dpipe_mp_sel.v grf_dpipe_mp_m2.v grf_dpipe_mp_out.v grf_dpipe_mp.v grf_rrb_req.v grf_rrb_state.v grf_rrb_rel.v grf_rrb_pin.v grf_rrb.v grf_snoop_formal.sv --top grf_snoop_formal
cover: read_slang -I . -DGRF_SNOOP_PARK_BOUND -DGRF_SNPQ_ENTRIES_CFG=4 -DGRF_RRB_ENTRIES_CFG=2 -DGRF_RRB_GROUP_CFG=1 -DGRF_SB_ENTRIES_CFG=2 -DGRF_SETS_CFG=2 -DGRF_SET_W_CFG=1 -DGRF_WAYS_CFG=2 -DGRF_WAY_W_CFG=1 -DGRF_MSHR_ENTRIES_CFG=4 grf_clkgate.v grf_formal_env.sv grf_coh_credit.v grf_coh_snpq.v grf_coh_resv.v grf_fifo.v grf_coh_rsp.v grf_coh_vic.v grf_coh.v grf_dpipe_fill.v grf_dpipe_snprsp.v grf_dpipe_mp_sel.v grf_dpipe_mp_m2.v grf_dpipe_mp_out.v grf_dpipe_mp.v grf_rrb_req.v grf_rrb_state.v grf_rrb_rel.v grf_rrb_pin.v grf_rrb.v grf_snoop_formal.sv --top grf_snoop_formal
prep -flatten -top grf_snoop_formal
memory_map
# Full optimisation and width reduction before the solver took a third off
# the park task's time
opt -full
techmap t:$shiftx
opt -full
wreduce
peepopt
opt -full
opt_dff -sat
opt_clean
setundef -anyseq

[files]
rtl/include/grf_params.vh
rtl/include/grf_defs.vh
dv/formal/common/grf_clkgate.v
dv/formal/common/grf_formal_ssn.vh
dv/formal/common/grf_formal_env.sv
rtl/coh/grf_coh_credit.v
rtl/coh/grf_coh_snpq.v
rtl/coh/grf_coh_resv.v
rtl/common/grf_fifo.v
rtl/coh/grf_coh_rsp.v
rtl/coh/grf_coh_vic.v
rtl/coh/grf_coh.v
rtl/dpipe/grf_dpipe_fill.v
rtl/dpipe/grf_dpipe_snprsp.v
rtl/dpipe/grf_dpipe_mp_sel.v
rtl/dpipe/grf_dpipe_mp_m2.v
rtl/dpipe/grf_dpipe_mp_out.v
rtl/dpipe/grf_dpipe_mp.v
rtl/rrb/grf_rrb_req.v
rtl/rrb/grf_rrb_state.v
rtl/rrb/grf_rrb_rel.v
rtl/rrb/grf_rrb_pin.v
rtl/rrb/grf_rrb.v
dv/formal/snoop/grf_snoop_formal.sv
