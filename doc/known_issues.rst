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
     - missed: -281.7 ps register to register, inside grf_rrb from an
       entry's release bit to the line of another entry, and +113.3 ps in
       the layout estimate. The worst paths from a port, all from core
       inputs, are -211.8 ps (load issue address through the s0 choice of
       grf_lq to the set select of a load pipe), -208.0 ps (store issue
       index to the waiting completions of grf_sq), -196.6 ps (load
       retirement to the R-R barrier and the free count of grf_lq) and
       -124.1 ps (store issue index through the completion ready of grf_sq
       into grf_atom). The flush no longer reaches the RRB from the port.
       The same tree gave -223 ps to -282 ps register to register in three
       runs, so the figure moves by tens of ps from run to run. Before rule
       P-6 was added the best figures were -65.3 ps and +81.9 ps.
     - make synth-top
   * - The same criterion for every unit synthesized alone
     - as above
     - missed in most units on paths that cross a unit from port to port,
       which the unit budgets leave no time for (section 1.4); register to
       register: grf_lq -162.7 ps in its last run, the other units positive
       in their last runs
     - make synth
   * - CompAck after the second fill beat
     - within GRF_COMPACK_BOUND (128) credit cycles
     - longest seen 62 in make test-top-random-set; the bound is shown for one fill on its own (119
       cycles, microarchitecture section 4.13.1), not with all eight MSHRs
       contending, where offer and CompAck turns can add up to 105 cycles
     - checked in every top-level test by the home model;
       make test-top-random-set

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
       add a cycle to load-to-use. The store issue index reaches grf_atom
       through the completion ready of grf_sq.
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
   * - Clock gating in grf_coh
     - grf_coh does not gate its clock. grf_mshr gates its entry lines
       (POWER_STAT bit 13).
