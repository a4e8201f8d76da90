`verilator_config

// The behavioural clock gate holds its enable in a latch while clk is high.
// Synthesis replaces it with the library clock-gate cell.
lint_off -rule LATCH -file "*rtl/common/grf_clkgate.v" -match "*enable_latched*"

// The shared include files declare every size and encoding (GRF_*) as a
// localparam in each module that includes them, and each module uses only a
// few. Verilator reports these against the including file.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'GRF_*'"

// Unit outputs with no consumer at the top level. A released snoop reads its
// tags again, so the kept way and entry index are not used by the pipe. The
// AMO operand and operation stay in grf_atom, which computes the new value.
// The RRB and SQ status and event outputs are observed by the unit tests;
// the counters take the equivalent pulses from grf_sb and grf_dpipe.
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'rrb_rel_idx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'rrb_rel_way'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'atom_mp_amo_op'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'atom_mp_data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'rrb_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'rrb_ev_park'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'rrb_ev_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'sq_empty'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grf_top.v" -match "*'sb_drn_ooo_d0'*"

// The L2 mirror takes the refusal cause of each entry request for the cover
// points of its bound checker alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_chk.v" -match "*'l2p_t2_refuse_cause'*"
