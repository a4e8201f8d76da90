# ============================================================================
# sb.sby : proofs of the SB at four entries
# ============================================================================
# prove: every property unbounded, by k-induction of depth 4
# cover: the cases the properties are about are reached within 16 cycles
# The SSN keeps its full width, since it has no _CFG define. Paths are from
# the repository root, where make runs sby.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
# Cover traces are kept as witness files only, because writing a VCD of each
# took most of the task's time
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I . -DGRF_SB_ENTRIES_CFG=4 grf_clkgate.v grf_sb_alloc.v grf_sb_store.v grf_sb_own.v grf_sb_drain.v grf_sb_fwd.v grf_sb.v grf_sb_formal.sv --top grf_sb_formal
prep -flatten -top grf_sb_formal
memory_map
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/include/grf_params.vh
rtl/include/grf_defs.vh
dv/formal/common/grf_clkgate.v
dv/formal/common/grf_formal_ssn.vh
rtl/sb/grf_sb_alloc.v
rtl/sb/grf_sb_store.v
rtl/sb/grf_sb_own.v
rtl/sb/grf_sb_drain.v
rtl/sb/grf_sb_fwd.v
rtl/sb/grf_sb.v
dv/formal/sb/grf_sb_formal.sv
