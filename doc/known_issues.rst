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
     - The same run in the Verilator build did not finish within 35
       minutes and was stopped, so it has no figure there. It is listed
       because it runs the program that misses the target in the simulator.
       make coverage leaves it out.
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
     - With the default GRF_RRB_GROUP of two, at most two RRB entries live
       at once, so the sixteen entries, a full RRB and seven pinned ways of
       one set are reached only in a build with GRF_RRB_GROUP_CFG=16. The
       tests top-rrb-pin7, top-rrb-dr5 and top-rrb-full use that build.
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
   * - Pipe-model rules P-3 and P-5 at the top
     - No top-level test builds P-3 (a snoop counts a d1 drain only if the
       drain passes its state check); top-rrb-p5 parks 4 cycles after the
       joining drain's d0, not in its d1.
   * - Protocol model run time
     - On a loaded machine both models ran past the 300 s limit of make
       model. Run without the limit, the message model took 482 s of CPU
       (3,048,109 states) and the pipe model 414 s (5,131,320 states), with
       no error. make model is outside CI.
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
