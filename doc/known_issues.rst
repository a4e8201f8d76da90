========================
Griffin-LSU Known Issues
========================

1 List
======

This is the one list of failing tests, missed targets, weaknesses and
features not yet built. Each line gives the reason. Every failing test below
is in the suite and in ``KNOWN_FAILING`` of the Makefile, so that it runs but
does not fail ``make test``.

1.1 Failing tests
-----------------

The failing tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - top-fig-lock
     - Misses the snoop-squash target (section 1.2). Every squash of the
       lock hand-off is of the spin loop's test load, and all but one are
       load-load squashes, which the RRB's rules do not cover (test plan,
       section 5.2). The trace check of this test never runs, because the
       test stops on the missed target first.
   * - top-fig-lock-vlt
     - The same program in the Verilator build. Its 640 rounds a mode take
       about 11 minutes of CPU (about 1 s a round), and it ends in $fatal on
       the missed target, which writes no coverage data. make coverage leaves
       it out, and make coverage-lock runs it with 40 rounds (test plan,
       section 6.1).
   * - top-rrb-p3, top-rrb-p3-vlt
     - The case of rule P-3 is not reached, so the test fails as built.
       Over 60 release times of the evicting fill, the out-of-order drain
       of the evicted line never entered d0 within 16 cycles of the victim
       choice of its way (nearest 17). The drain waits while the fill is in
       flight and drains after the line is fetched again, so no drain is
       cancelled in d1 by the eviction. A cancel by a snoop is ruled out by
       the drain's wait on a snoop of its line in m1 or m2. The Verilator
       twin was not run.
   * - top-compack8-starved
     - PARK_WORST of unit 0 reads 32, above the parked-answer bound of 8,
       and ``a_parked_answer`` fires. The home returns RSP-out and DAT-out
       credits 8 to 24 cycles after each flit, and the released answers of
       the group, which carry data, wait for those credits. The bound of the
       memory model specification (section
       3.4) counts every cycle, while the CompAck bound counts only cycles
       with credits, so no design meets it against a home that holds its
       credits. The specification has to say which cycles count. With
       credits returned 2 to 8 cycles after each flit (top-compack8) the
       figure is 8.
   * - top-compack8-starved-vlt
     - The same run in the Verilator build, with the same result
       (PARK_WORST 32).

1.2 Targets
-----------

The targets of the specification and the figures measured now are listed
below. A figure names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 34 16 20 30

   * - Target
     - Figure
     - Measured
     - Make target
   * - Snoop squashes, four-core lock hand-off, TSO with RRB over TSO
     - at most 0.5
     - missed: 1.09 (63 with the RRB against 58 in plain TSO, 640
       rounds); best seen 0.93 (70 against 75) on an earlier state of the
       design. Two attempts made: the classification of every squash
       found no squash that the RRB's rules could avoid. The remedies
       (a TSO load-load rule that squashes only while an older load is
       unperformed or a fence holds the load, or an RRB entry for a load
       that performed ahead of an older load) change the memory model
       specification and are not made.
     - make test-top-fig-lock
   * - Clock at the slow corner, 400 MHz, whole top
     - no negative slack register to register before buffering, and at
       least 250 ps in the layout estimate
     - missed: -173.8 ps register to register, inside grf_rrb from an
       entry's valid bit to the pointer of another entry, then -65.1 ps in
       grf_mshr (from the SB's forwarding stage to an entry's store SSN)
       and -7.8 ps from grf_rrb into the completion port of grf_lq, and
       +57.0 ps in the layout estimate. Every path from or to a port meets
       its budget, the worst by +37.1 ps (core_ld_alloc_valid to the
       same-line matrix of grf_lq). The store issue port and
       core_retire_ld are registered at the port, the LQ entries take the
       load issue a cycle late, and the load pipes' fields are chosen by
       registered state, which removed the port paths of -124 ps to
       -212 ps. The register-to-register figures move by up to 200 ps
       from run to run on unchanged units (grf_pf from +192 ps to -88 ps
       between two runs), so the reg-to-reg figure above is one sample.
       Before rule P-6 was added the best figures were -65.3 ps and
       +81.9 ps.
     - make synth-top
   * - The same criterion for every unit synthesized alone
     - as above
     - missed in most units on paths that cross a unit from port to port,
       which the unit budgets leave no time for (section 1.3). Measured
       alone: grf_sq -212.3 ps (core_rob_head to sq_atom_valid), no longer
       from dp_lost_line, dp_fill_valid or rrb_max_ptr to the commit
       outputs, 694.1 ps register to register; grf_lq -562.8 ps
       (sb_ssn_oldest to lq_rrb_valid), -33.5 ps register to register
       (entry state to the completion port); grf_atom -282.5 ps
       (sb_ssn_oldest to atom_dev_ready), 721.1 ps register to register;
       grf_dpipe -440.3 ps (mshr_mpf_line to dp_pf_ready), 363.2 ps
       register to register. The other units were not run again.
     - make synth-sq, synth-lq, synth-atom, synth-dpipe
   * - CompAck after the second fill beat
     - within GRF_COMPACK_BOUND (128) credit cycles
     - longest seen 62 in make test-top-random-set; the bound is shown for one fill on its own (119
       cycles, microarchitecture section 4.13.1), not with all eight MSHRs
       contending, where offer and CompAck turns can add up to 105 cycles.
       With all eight MSHRs busy and one fill parked for the full limit,
       make test-top-compack8 measured 49 (47 in the Verilator build).
     - checked in every top-level test by the home model;
       make test-top-random-set, make test-top-compack8

1.3 Weaknesses found by tests, proofs and reasoning
---------------------------------------------------

The weaknesses below are known and not fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Release groups of two
     - With the default GRF_RRB_GROUP of two, a boundary store follows every
       two entries and younger drains must pass it under the address rule.
       At most four live entries were seen (make test-top-random4 and make
       test-top-rrb-full), and no test yet reaches sixteen live entries or
       seven pinned ways of one set in the default build. make
       test-top-fig-store makes no entry at all, because its fills return in
       order and no store drains past an older incomplete one.
   * - RRB grants
     - rrb_lq_grant and rrb_sb_grant_d0 are formed combinationally through
       about 650 and 580 ps of logic, mostly the 38-bit line compare.
       Registering them changes the LQ and SB interfaces. Two attempts at
       restructuring them made no gain.
   * - Paths through a unit
     - A core input that crosses a unit into another without a register gets
       no time in the first unit under the unit budgets. The load issue port
       through grf_lq to the load pipes is kept, because registering it would
       add a cycle to load-to-use. In grf_sq, core_rob_head reaches
       sq_atom_valid and a fence allocation reaches sq_cpl_atom_ready.
   * - Pipe-model rule P-3 at the top
     - No top-level test builds P-3 (a snoop counts a d1 drain only if the
       drain passes its state check). top-rrb-p3 tries and fails (section
       1.1). Rule P-5 is built by top-rrb-p5-d1, which parks a snoop in the
       joining drain's d1 in one of its 40 runs.
   * - Protocol model run time
     - The message model takes 122 s of CPU and the pipe model 74 s (make
       model, protocol models document, section 4.2), but on a machine with
       a load average near 40 the message model's wall time (388 s) passed
       the 300 s limit of make model. The pipe model's cut no longer reaches
       the 7-cycle worst case of the parked-answer bound. make model is
       outside CI.
   * - Coverage figures
     - Verilator places line points only in procedural blocks, and toggle
       coverage is not counted, so the line and branch figures are coarse.
   * - Release groups in the proofs
     - The proofs run with two RRB entries in groups of one. At that size
       the parked-answer proof cannot show a breach of rule 4 of the memory
       model specification, section 3.5, because the failing case of DR-25
       needs three parked snoops. Rules 3 and 4 are proved by their own
       assertions (test plan, section 7.2.2). The proof environment keeps
       at most two open boundaries.
   * - Rule P-6 in the proof
     - The cross-unit snoop proof replaces the store pipe with a stand-in
       that has its own copy of rule P-6, so the proof shows the rule's
       effect, not grf_dpipe_st's implementation of it. The implementation
       is checked by assertions in the simulator runs.
   * - Drain ready after rule P-6
     - The compare of a drain's line against the released snoop offered to
       m0 adds a path from rrb_rel_line to dp_drn_ready_d0 that is -264 ps
       against the unit budgets. A registered per-entry match in the RRB
       would remove it.
   * - Cases that passed without a fix aimed at them
     - top-random4-vlt showed PARK_WORST 10 (case tb_bug_13) and
       top-random-set-vlt a core without retirement for 20,000 cycles (case
       tb_bug_14) before the last retiming merges. Both pass now, but their
       causes were not found, so they may only be hidden. The firings of the
       atomic checker in top-random4-wmo-vlt (case tb_bug_12) were a checker
       fault and are gone with its fix.
   * - Load-to-use convention
     - The figure of 4 counts the issue cycle and the cycle of the data on
       the port. Data is on the port three cycles after the issue cycle.

1.4 Not yet built or run
------------------------

The items below are not built or not run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - make pnr and equivalence of the routed netlist
     - Not written yet.
   * - Gate-level run of the synthesized netlist from X
     - Not run yet.
