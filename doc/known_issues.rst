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
   * - top-random4
     - One core stops retiring: an LR at the ROB head waits behind committed
       stores whose lines are requested about 110 times each and lost to the
       other cores' snoops (case tb_bug_7).
   * - top-random4-wmo
     - PARK_WORST reads 9 cycles against the bound of 8 (case tb_bug_2).
   * - top-random-set
     - With every line in one set, fills wait hundreds of cycles for a victim
       and CompAck comes up to 900 cycles after the second beat (case
       tb_bug_3). Progress resumes only after an unrelated snoop, so this may
       be a hang.
   * - top-fig-store
     - Measures 0.447 stores drained per cycle against the target of 0.45
       (see 1.2).
   * - top-fig-lock
     - The unit raises a squash for a load whose completion it reported in
       the cycle before (case tb_bug_4).
   * - top-random4-vlt
     - The Verilator build of the four-core random run takes over 10 minutes
       on two cores and has not completed a run yet.
   * - mshr unit test, seed 8
     - Not a registered seed. The model reports a read passing a queued
       WriteBack of the same line; seen on the committed RTL by a probe run.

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
     - 0.447 (missed)
     - make test-top-fig-store
   * - Line misses in flight in the same run
     - at least 6
     - 6.6 mean, 8 peak
     - make test-top-fig-store
   * - Parked request answered after its last older store
     - within 8 cycles
     - 9 (missed)
     - make test-top-random4-wmo
   * - Snoop squashes, lock hand-off, TSO with RRB over TSO
     - at most 0.5
     - 0.6 (missed; 3 against 5 in a short run)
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
     - Proofs of the store buffer and the agent are in progress; only the RRB
       proofs run (make formal).
   * - make pnr and equivalence of the routed netlist
     - Not written yet.
   * - Gate-level run of the synthesized netlist from X
     - Not run yet.
   * - Clock gating in grf_mshr and grf_coh
     - Neither unit gates its clock.
