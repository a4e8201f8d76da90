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

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - top-fig-lock
     - Misses the snoop-squash target: in the four-core lock hand-off run
       (12 rounds) TSO with the RRB squashed 6 loads against 2 in plain TSO,
       and a 48-round run of the same test by hand gave 15 against 9. The RRB
       path cannot help loads behind the lock's AMO, which it may never pass,
       and why it squashes more has not been studied yet.
   * - top-random-set
     - With every line in one set, CompAck comes up to 280 cycles after the
       second fill beat, past the 200 cycles that the interface lets a
       testbench assume. Fills wait for a victim while ways are pinned and
       reserved by other fills; the victim query does not yet exclude ways
       reserved by an unfinished fill.
   * - top-random4-vlt (not registered)
     - The Verilator build of the four-core random run takes over ten
       minutes, so it is run by hand with make test-top-random4-vlt and has
       not completed a run yet.
   * - mshr unit test, seed 8
     - Not a registered seed. The model reports a read passing a queued
       WriteBack of the same line; seen on the RTL by a probe run and not yet
       explained.

1.2 Targets
-----------

The targets of the specification and the figures measured so far are listed
below. A figure names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 34 16 20 30

   * - Target
     - Figure
     - Measured
     - Make target
   * - Load-to-use of a predicted hit
     - 4 cycles
     - 4 cycles
     - make test-dpipe
   * - Data-way reads per load, strided, pointer-chasing, random
     - at most 1.25
     - 1.000 to 1.065
     - make test-dpipe
   * - Stores drained per cycle on hits, coalescing off
     - 1
     - 1.00
     - make test-dpipe, make test-sb
   * - Stores drained per cycle, 100-cycle home, 8 stores a line
     - at least 0.45
     - 0.483
     - make test-top-fig-store
   * - Line misses in flight in the same run
     - at least 6
     - 6.9 mean, 7 peak
     - make test-top-fig-store
   * - Parked request answered after its last older store
     - within 8 cycles
     - at most 8 in every random run that uses the RRB and in the lock
       run (PARK_WORST, checked as a target)
     - make test-top-random4, make test-top-random4-wmo,
       make test-top-random-set, make test-top-fig-lock
   * - Snoop squashes, lock hand-off, TSO with RRB over TSO
     - at most 0.5
     - 3.0 (missed; 6 against 2 in a short run)
     - make test-top-fig-lock
   * - Clock at the slow corner
     - 400 MHz
     - not met per unit (see 1.3)
     - make synth

1.3 Timing
----------

Synthesis of each unit at the slow corner with 40 % of the clock given to
every port (``make synth``) misses 2.5 ns. The worst figures before layout
were lq -714 ps, rrb -519 ps, dpipe -486 ps, mshr -171 ps after one round of
fixes, sb -258 ps, sq -175 ps, atom -140 ps, regs -123 ps, pf -40 ps and
coh -25 ps. Register-to-register paths miss in rrb and dpipe. The port budget
is pessimistic for paths between units, and the full top level has not yet
been synthesized, so the true top-level figure is not known.

1.4 Not yet built or run
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Coverage target (make coverage)
     - Not written yet.
   * - Formal proofs other than the RRB
     - Only the RRB proofs run (make formal); proofs of the store buffer and
       the agent are not yet in the build. make formal is not part of CI.
   * - Directed top-level tests named in the review table
     - Not written yet: store buffering with fences and a full SB (DR-1), a
       snoop and an out-of-order drain to one line in adjacent cycles (DR-3),
       a set with 7 ways pinned and a store merging into a load miss (DR-5),
       and the two-core case of DR-13. The random and litmus runs, unit tests
       and protocol models named in the review table cover the rules so far.
   * - make pnr and equivalence of the routed netlist
     - Not written yet.
   * - Gate-level run of the synthesized netlist from X
     - Not run yet.
   * - Clock gating in grf_mshr and grf_coh
     - Neither unit gates its clock.
