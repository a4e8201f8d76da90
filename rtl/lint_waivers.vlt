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

// grf_l2_up and grf_l2_coh. Read, miss and CompAck txns have a zero top
// bit, and the index of a home snoop slot a zero top bit, which the bound
// checkers assert. A line for grf_l2_up arrives two cycles after the claim
// that placed it, so its tag is not needed. grf_l2_coh keeps the LSU answer
// line of every snoop itself and does not read the pipe's copy.
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_up.v" -match "*'l2d_d2_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_up_rd.v" -match "*'l2p_t2_rd_txn'\[3\]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_up_rd.v" -match "*'l2p_t2_rsp_txn'\[3\]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_up_rd.v" -match "*'l2m_err_txn'\[3\]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_up_wb.v" -match "*'l2p_t2_wb_txn'\[3\]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_coh.v" -match "*'l2p_t2_snp_adidx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_coh.v" -match "*'l2u_ans_idx'\[3\]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/grf_l2_coh_rsp.v" -match "*'l2m_compack_txn'\[3\]*"
