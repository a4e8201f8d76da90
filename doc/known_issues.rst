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
     - missed: -224.3 ps register to register, from an RRB entry's valid
       bit to the pointer of another entry. The path appeared when rule P-6
       added the drain's compare against the released snoop's line, which
       feeds the drain's ready and so the RRB grant; the full path report
       was not read. +127.5 ps in
       the layout estimate; worst from a port -282.3 ps (core issue and
       flush ports into grf_sq, grf_rrb and grf_lq). Before rule P-6 was
       added the best figures were -65.3 ps and +81.9 ps. Before this work:
       -262.2 ps, +101.3 ps and -788.8 ps with 40 % port budgets. Two
       attempts were made on the paths of each unit.
     - make synth-top
   * - The same criterion for every unit synthesized alone
     - as above
     - missed in most units on paths that cross a unit from port to port,
       which the unit budgets leave no time for (section 1.4); register to
       register: grf_lq -162.7 ps in its last run, the other units positive
       in their last runs
     - make synth
   * - Layout of every unit at 400 MHz, WC and BC
     - every net routed, no router DRC violation, no negative setup or hold
       slack at WC or BC, with a maximum and a minimum delay on every port
     - missed in 9 of 10 units, grf_regs passes. Every net is routed and no
       DRC violation is left in any unit, and the setup slack between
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
     - A core input that crosses a unit into another without a register (the
       load issue port through grf_lq to the load pipes, core_flush_rob
       through grf_sq to the RRB's pointer clamp) gets no time in the first
       unit under the unit budgets. Registering it would add a cycle to
       load-to-use or move the flush clamp a cycle.
   * - Prefetcher alone
     - make synth-pf: -189.8 ps from dp_pf_ready into the training queue's
       entry writes, which depend on a same-cycle pop when the queue is
       full.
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
   * - Port declarations
     - rtl/dpipe declares ports as ``input wire`` and ``output wire``, and
       grf_coh_credit has an ANSI port list, while the other units use
       plain ``input`` and ``output``.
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
   * - Clock gating in grf_coh
     - grf_coh does not gate its clock. grf_mshr gates its entry lines
       (POWER_STAT bit 13).
