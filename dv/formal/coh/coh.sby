# ============================================================================
# coh.sby : proofs of the coherence channels with small snoop queues
# ============================================================================
# prove: every property unbounded, by k-induction of depth 4, with a
#        four-entry snoop queue
# prove2: the same with a two-entry snoop queue
# cover: the cases the properties are about are reached within 24 cycles
# Paths are from the repository root, where make runs sby.

[tasks]
prove
prove2
cover

[options]
prove: mode prove
prove: depth 4
prove2: mode prove
prove2: depth 4
cover: mode cover
cover: depth 24
# Cover traces are kept as witness files only, because writing a VCD of each
# took most of the task's time
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . -DGRF_SNPQ_ENTRIES_CFG=4 grf_formal_env.sv grf_coh_credit.v grf_coh_snpq.v grf_coh_resv.v grf_fifo.v grf_coh_rsp.v grf_coh_vic.v grf_coh.v grf_coh_formal.sv --top grf_coh_formal
prove2: read_slang -I . -DGRF_SNPQ_ENTRIES_CFG=2 grf_formal_env.sv grf_coh_credit.v grf_coh_snpq.v grf_coh_resv.v grf_fifo.v grf_coh_rsp.v grf_coh_vic.v grf_coh.v grf_coh_formal.sv --top grf_coh_formal
cover: read_slang -I . -DGRF_SNPQ_ENTRIES_CFG=4 grf_formal_env.sv grf_coh_credit.v grf_coh_snpq.v grf_coh_resv.v grf_fifo.v grf_coh_rsp.v grf_coh_vic.v grf_coh.v grf_coh_formal.sv --top grf_coh_formal
prep -flatten -top grf_coh_formal
memory_map
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/include/grf_params.vh
rtl/include/grf_defs.vh
dv/formal/common/grf_formal_ssn.vh
dv/formal/common/grf_formal_env.sv
rtl/coh/grf_coh_credit.v
rtl/coh/grf_coh_snpq.v
rtl/coh/grf_coh_resv.v
rtl/common/grf_fifo.v
rtl/coh/grf_coh_rsp.v
rtl/coh/grf_coh_vic.v
rtl/coh/grf_coh.v
dv/formal/coh/grf_coh_formal.sv
