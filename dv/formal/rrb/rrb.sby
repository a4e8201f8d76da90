# ============================================================================
# rrb.sby : proofs of the RRB at two entries, two sets of two ways
# ============================================================================
# bmc: every property up to 20 cycles from reset
# prove: the same properties unbounded, by property-directed reachability
# cover: the cases the properties are about can be reached
# Release groups hold one entry, so both entries can sit in two groups behind
# an open boundary. The line-match matrix has rows for four SB entries. The
# SSN keeps its full width, since it has no _CFG define. Paths are from the
# repository root, where make runs sby.

[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 24
# Cover traces are kept as witness files only, because writing a VCD of each
# took most of the task's time
cover: vcd off

[engines]
bmc: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . -DGRF_RRB_ENTRIES_CFG=2 -DGRF_RRB_GROUP_CFG=1 -DGRF_SB_ENTRIES_CFG=4 -DGRF_SETS_CFG=2 -DGRF_SET_W_CFG=1 -DGRF_WAYS_CFG=2 -DGRF_WAY_W_CFG=1 -DGRF_MSHR_ENTRIES_CFG=4 grf_clkgate.v grf_formal_env.sv grf_rrb_req.v grf_rrb_state.v grf_rrb_rel.v grf_rrb_pin.v grf_rrb.v grf_rrb_formal.sv --top grf_rrb_formal
prep -flatten -top grf_rrb_formal
memory_map
opt -fast

[files]
rtl/include/grf_params.vh
rtl/include/grf_defs.vh
dv/formal/common/grf_clkgate.v
dv/formal/common/grf_formal_ssn.vh
dv/formal/common/grf_formal_env.sv
rtl/rrb/grf_rrb_req.v
rtl/rrb/grf_rrb_state.v
rtl/rrb/grf_rrb_rel.v
rtl/rrb/grf_rrb_pin.v
rtl/rrb/grf_rrb.v
dv/formal/rrb/grf_rrb_formal.sv
