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
     - missed: -134.0 ps register to register, inside grf_pf from the
       training queue head to a stride table entry, then -127.9 ps inside
       grf_mshr between entry phases, and +88.4 ps in the layout estimate.
       The worst path from a port is -161.5 ps (load issue index to the
       violation SSN of a grf_lq entry). No register-to-register path
       through grf_rrb, grf_sb, grf_lq_cpl or the store pipe's drain ready
       misses: the worst end in grf_rrb at +85.2 ps, in grf_lq_cpl at
       +7.9 ps and in grf_sb at +207.1 ps, and the worst leaving grf_rrb
       (the released snoop into the tag read of m0) has +14.3 ps. Before
       the registered line matches, the worst path was -99.8 ps inside
       grf_rrb through the grants. Synthesis draws its cells anew on any
       change of the text, and the grf_pf and grf_mshr paths above, whose
       RTL did not change, measured +221.6 ps and +99.5 ps in that run.
     - make synth-top
   * - The same criterion for every unit synthesized alone
     - as above
     - missed in most units on paths that cross a unit from port to port,
       which the unit budgets leave no time for (section 1.3); register to
       register positive in grf_rrb (+487.1 ps), grf_sb (+290.8 ps) and
       grf_lq (+15.5 ps) in their last runs
     - make synth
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
   * - LQ grant of the RRB
     - The SB grant and rule P-6 read the registered line-match matrix
       (microarchitecture section 4.6), but rrb_lq_grant still compares the
       candidate's line with every entry line. Both are flops, and no path
       through the compare is among the worst of make synth-top, so the
       match is not registered. Registering it needs the candidate a cycle
       earlier, which adds a cycle to a load that completes past older
       stores, or the compare on the LQ's pick path, which has +15.5 ps in
       make synth-lq.
   * - Paths through a unit
     - A core input that crosses a unit into another without a register gets
       no time in the first unit under the unit budgets. The load issue port
       through grf_lq to the load pipes is kept, because registering it would
       add a cycle to load-to-use. In grf_sq, core_rob_head reaches
       sq_atom_valid and a fence allocation reaches sq_cpl_atom_ready. The LQ's request to the RRB
       checks the SB's oldest SSN and the lost line of the same cycle, so
       lq_rrb_valid has -595.4 ps from sb_ssn_oldest in make synth-lq.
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
     - The cross-unit snoop proof holds drains in a store pipe stand-in on
       the RRB's rrb_rel_drn_hit, so it covers the RRB's form of rule P-6
       with an SB of two entries that hold the proof's two lines. The RRB
       proof checks the line-match matrix behind the signal with four SB
       entries and lines drawn from 32, against an SB stand-in whose
       rules the SB proof asserts. The store pipe's use of the signal is
       checked by assertions in the simulator runs.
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
