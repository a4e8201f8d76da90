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
       testbench assume. Two causes were found: the victim query does not
       exclude ways reserved by an unfinished fill, so such fills are aborted
       and retried, and a fill whose eviction legally parks in an RRB
       replacement slot waits about 200 cycles for the entry's release. The
       first has a fix that was not landed because it disturbed the agent's
       Verilator unit test; the second needs the interface either to exclude
       parked fills from the bound or to limit how long a park may last.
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
     - -789 ps before buffering, +101 ps layout estimate (see 1.3)
     - make synth-top

1.3 Timing
----------

Synthesis of the whole top level at the slow corner (``make synth-top``)
gives 298,013 cells, 47,970 registers, 68 macros and 58,114 um2. Timed on the
netlist before any buffering, with an ideal clock, the worst slack is -789 ps
(from ``core_rob_head`` into the LQ's age vectors) and -262 ps from register
to register (from the SB's live vector into the LQ's RRB candidate). The
synthesis tool's layout estimate, which adds buffers, wires and the clock
tree, gives +101 ps. The clock is therefore not yet shown to be met: that
needs place and route (make pnr, not written), and the paths above are the
first to shorten in the RTL. Each unit synthesized alone with 40 % of the
clock given to every port (``make synth``) misses by up to 714 ps, which is
pessimistic for paths between units.

1.4 Not yet built or run
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Coverage target (make coverage)
     - Not written yet.
   * - make formal in CI
     - The proofs of the RRB, the store buffer and the agent pass (make
       formal, about 6 minutes) but are not yet part of CI. Proofs of the
       other units, and a top-level proof that every snoop is answered
       exactly once, are not written.
   * - Directed top-level tests named in the review table
     - Not written yet: store buffering with fences and a full SB (DR-1), a
       snoop and an out-of-order drain to one line in adjacent cycles (DR-3),
       a set with 7 ways pinned and a store merging into a load miss (DR-5),
       and the two-core case of DR-13. The random and litmus runs, unit tests
       and protocol models named in the review table cover the rules so far.
   * - Pipe-model rules P-3, P-5 and P-6 in the RTL
     - The pipe model's rules that a snoop counts a d1 drain only if it passes
       its state check, that d1 repeats the RRB entry check, and that a d0
       drain waits for a released snoop of its line in m0 are in the
       specification, but no directed test shows them in the RTL yet.
   * - make pnr and equivalence of the routed netlist
     - Not written yet.
   * - Gate-level run of the synthesized netlist from X
     - Not run yet.
   * - Clock gating in grf_mshr and grf_coh
     - Neither unit gates its clock.
