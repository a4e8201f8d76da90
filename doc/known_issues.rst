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
   * - top-compack8-vlt
     - PARK_WORST of unit 0 reads 12 in the Verilator build, above the
       parked-answer bound of 8 (section 1.2). The simulator run at the
       test's own seed passes with 7.
   * - top-compack8-starved, top-compack8-starved-vlt
     - The home returns RSP-out and DAT-out credits 8 to 24 cycles after
       each flit, and the released answers of a group, which carry data,
       wait for those credits. PARK_WORST of unit 0 reads 23 and
       ``a_parked_answer`` fires. The parked-answer bound counts every
       cycle, so no design meets it against a home that holds its credits
       that long.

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
     - missed: 0.90 on the final design (35 with the RRB against 39 in
       plain TSO, 640 rounds). Earlier figures were 1.09 (63 against 58) and
       0.93 (70 against 75). Two attempts made: the classification of every
       squash found no squash that the RRB's rules could avoid. The remedies
       (a TSO load-load rule that squashes only while an older load is
       unperformed or a fence holds the load, or an RRB entry for a load
       that performed ahead of an older load) change the memory model
       specification. RRB entries for loads that performed ahead of an older
       load were considered and not adopted (design review, DR-26 to DR-29):
       such an entry would park a snoop with no older incomplete store,
       against the invariant and the park bound of the specification.
     - make test-top-fig-lock
   * - Parked request answered after its last older store
     - within 8 cycles
     - missed under credit contention. With eight fills in flight and RSP
       and DAT credits returned 2 to 8 cycles after each flit, a released
       answer can find no credit, because CompAcks and plain snoop answers
       took the credits just before the release, or plain data answers
       filled the snoop data buffer. make test-top-compack8 reads 7 at its
       own seed, but 9, 11, 15 and 10 at seeds 6, 8, 9 and 10, and 12 in
       the Verilator build. Every other top-level test stays at 8 or below.
       Two attempts were made (new snoops, fills and AMOs wait while a
       release is coming, and non-urgent CompAcks leave RSP out to a coming
       release). The remedies not made are a warning of the release earlier
       than the releasing drain's d1, stopping urgent CompAck chains while
       a release is coming (which the CompAck bound must then allow for),
       and room in the snoop data buffer and DAT out kept for released
       answers.
     - make test-top-compack8, make test-top-compack8-vlt
   * - Clock at the slow corner, 400 MHz, whole top
     - no negative slack register to register before buffering, and at
       least 250 ps in the layout estimate
     - missed: -80.0 ps register to register, from a data macro to the
       AMO result of grf_atom, then -24.0 ps from the LQ entry state to
       lsu_ld_cpl_rob. From a port: -41.2 ps, core_ld_alloc_valid to the
       LQ entry state. The layout estimate is +61.7 ps. The run before the
       last change of grf_coh read -139.5 ps (from the SB's forwarding stage
       to the entry state of grf_mshr), +26.6 ps from the ports and
       +121.3 ps in the layout estimate, so paths in unchanged units move by
       up to 200 ps from run to run and each figure is one sample. The RRB
       grants, the drain ready of rule P-6, the flush and the store issue
       and load retirement ports were registered in two attempts, which
       removed the paths of -99.8 ps to -281.7 ps through grf_rrb and of
       -124 ps to -212 ps from the core ports.
     - make synth-top
   * - The same criterion for every unit synthesized alone
     - as above
     - missed in most units on paths that cross a unit from port to port,
       which the unit budgets leave no time for (section 1.3); register to
       register positive in grf_rrb (+487.1 ps), grf_sb (+290.8 ps) and
       grf_lq (+15.5 ps) in their last runs
     - make synth
   * - Layout of every unit at 400 MHz, WC and BC
     - every net routed, no router DRC violation, no negative setup or hold
       slack at WC or BC, with a maximum and a minimum delay on every port
     - missed in 9 of 10 units, grf_regs passes, on the RTL before this
       release's timing, RRB and CompAck changes (not measured again). Every
       net is routed and no DRC violation is left in any unit, and the setup slack between
       registers at WC is positive in every unit (least +104.0 ps, in
       grf_dpipe). The setup misses, worst -669.1 ps in grf_sq, are on paths
       from a port to a port or to a register, which the unit budgets leave
       no time for (section 1.3, Paths through a unit). The hold misses,
       worst -552.8 ps in grf_dpipe, are on inputs to registers (section
       1.3, Port timing of a unit laid out alone). The first attempt took
       the unit budgets as derived. The second timed the ports on a virtual
       clock that follows the tree in every unit and passed 2 of 10. It cut the
       worst hold miss to -174.7 ps (grf_dpipe, where hold repair stopped at
       its buffer limit, as in grf_sb at -155.3 ps and grf_mshr at
       -128.4 ps), left grf_sq, grf_lq and grf_atom within 16 ps of hold,
       met hold in grf_rrb and passed grf_pf (+57.7 ps setup, +7.3 ps hold
       at BC). Setup on paths through a unit lost the spread of the tree
       instead (grf_sq -819.2 ps). Best figures: setup -669.1 ps (grf_sq,
       first attempt), hold -174.7 ps (grf_dpipe, second attempt).
     - make pnr; make pnr PNR_PORT_CLOCK=clk_ports
   * - CompAck after the second fill beat
     - within GRF_COMPACK_BOUND (128) credit cycles
     - met: 53 in make test-top-random-set and 50 in make
       test-top-compack8 (eight MSHRs busy, one fill parked for the full
       limit). The bound is derived with all eight MSHRs contending in
       microarchitecture section 4.13.1 (128 for a fill that parks, 127 for
       one behind seven older fills), with no margin.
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
   * - Store-stream figure and the RRB
     - make test-top-fig-store makes no RRB entry, because its fills return
       in order and no store drains past an older incomplete one, so the
       stream figures are measured without out-of-order drains. Sixteen
       live entries and seven pinned ways are reached by make
       test-top-rrb-groups16 and make test-top-rrb-pin7.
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
   * - CI run time
     - bash .ci/run on a clean clone took 53 minutes on eight cores, over
       the half-hour aim of the requirements. make formal took 18 minutes
       of it (the snoop proofs 695 s) and make coverage, which runs every
       top-level test again in the Verilator build, most of the rest.
   * - Load-to-use convention
     - The figure of 4 counts the issue cycle and the cycle of the data on
       the port. Data is on the port three cycles after the issue cycle.
   * - Port timing of a unit laid out alone
     - The unit budgets time every port against clk itself. Once the clock
       tree is built, an input arrives 0.02 T after the ideal edge while its
       register sees the clock 150 to 550 ps later, so hold repair spends
       8,000 to 16,000 buffers in a large unit and stops at its limit. Port
       delays on a virtual clock that the router aligns with the tree remove
       most of the hold miss but lose the early-to-late spread of the tree
       on paths through a unit. Putting the port delays of
       ``syn/grf_top.sdc`` and ``syn/unit_budgets.py`` on such a clock is a
       change to the constraints and is not made here.

1.4 Not yet built or run
------------------------

The items below are not built or not run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of the whole top
     - make pnr-top lays out grf_top with its own SDC and was not run. At
       about 300,000 cells the block is laid out unit by unit (README,
       section 4).
   * - Gate-level runs of the routed netlists
     - Only the synthesized netlist of the top runs in the simulator (make
       gate). The routed netlists are proved equal to the RTL instead (make
       eq).
   * - A planted fault in the reset run from x
     - The reset run of make gate was not shown to fail on a netlist with a
       control register left without reset.
