========================
Griffin-LSU Known Issues
========================

1 List
======

This is the one list of failing tests, missed targets, weaknesses and
features not yet built. Each line gives the reason. Every failing test below
is in the suite and in ``KNOWN_FAILING``, with its reason in
``KNOWN_REASON_NAME`` of the Makefile. It fails ``make test`` if it fails in
any other way, or passes.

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
       lock hand-off is of the spin loop's test load, and every one is a
       load-load squash, which the RRB's rules do not cover (test plan,
       section 5.2). Its trace is checked after the missed target and is
       legal under TSO (seed 42, 119,510 events). The run counts as known
       only while the missed target is its one error.
   * - top-fig-lock-vlt
     - The same program in the Verilator build. Its 640 rounds a mode take
       about 11 minutes of CPU (about 1 s a round), and it ends in $fatal on
       the missed target, which writes no coverage data. make coverage leaves
       it out, and make coverage-lock runs it with 40 rounds (test plan,
       section 6.1). The figure reads 0.923 (24 snoop squashes with the RRB
       against 26 in plain TSO), and the trace is legal (117,131 events).
   * - top-rrb-p3, top-rrb-p3-vlt
     - The case of rule P-3 (a drain cancelled in d1 while a snoop of its
       line is in m1) is never reached, so the test fails as built. The case
       is proved unreachable by the SB proof (make formal-sb, prove task,
       unbounded by k-induction of depth 4): every drain in d1 passes its
       state check (test plan, section 7.2.4). The proof assumes that the
       SQ's commit hint names a held line and way, which is not proved, and
       the maintenance pipe's share is checked in simulation by
       ``a_drain_line_kept``. The trace of the run is checked and is legal
       under TSO.

1.2 Targets
-----------

The targets of the specification that are missed, and the figures measured
now, are listed below. A figure names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 34 16 20 30

   * - Target
     - Figure
     - Measured
     - Make target
   * - Snoop squashes, four-core lock hand-off, TSO with RRB over TSO
     - at most 0.5
     - missed: 1.45 on the RTL that ships (45 with the RRB against 31 in plain
       TSO, 640 rounds a mode, seed 42). Every squash is of the spin loop's
       test load by a SnpUnique. By class of the test plan, section 5.2, with
       the RRB against plain TSO: an older counter load unperformed 26 against
       11, an older shared load 18 against 17, every older load performed 1
       against 3, held by a fence 0 against 0. No squash was prolonged by the
       answer reservation. No snoop waited for it, no drain waited for
       ``coh_resv_ok``, and a copy of the RTL without the reservation gives
       the same trace, so a tighter snoop admission cannot move the figure.
       The figure read 0.90 before the reservation was merged, and earlier
       1.09 and 0.93, but the copy without the reservation reads 1.45 as well.
       With seeds 1 to 5 it reads from 0.68 to 1.62, so it moves with any
       change of timing. Three attempts were made, and the classifications of
       every squash found no squash that the RRB's rules or the reservation
       could avoid. The remedies (a TSO load-load rule that squashes only
       while an older load is unperformed or a fence holds the load, or an RRB
       entry for a load that performed ahead of an older load) change the
       memory model specification. RRB entries for loads that performed ahead
       of an older load were considered and not adopted (design review, DR-26
       to DR-29).
     - make test-top-fig-lock
   * - Clock at the slow corner, 400 MHz, ``grf_l2_top``, before buffering
     - no negative slack register to register, from inputs or to outputs
     - missed: -183.1 ps register to register on the current RTL, from the
       t2 pin mask of grf_l2_chk through the t2 decision to the record row
       of the next op. The worst path from an input has +46.3 ps
       (``lsu_req_txn`` to the WriteBack tracker state of grf_l2_up), no
       path to an output is among the worst, and the forward of a released
       answer has +145.0 ps. The layout estimate is +2.5 ps, from
       ``lsu_rsp_id`` to the answer flags of the park entries. The best
       register-to-register figure reached was -133.0 ps. No layout of the
       L2 has been run.
     - make synth-l2

1.3 Weaknesses found by tests, proofs and reasoning
---------------------------------------------------

The weaknesses below are known and not fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - CI time
     - ``bash .ci/run`` took 779 s on eight cores (README, section 5). It
       was not measured held to two cores on the current tree.
   * - Releases after a flush
     - A flush that removes every incomplete store older than an entry's
       pointer moves the pointer back to a complete store, and the entry is
       released with no store written. The flush is not held for the answer
       reservation, so a parked snoop released this way waits for the home
       when the reservation is short (memory model specification, section
       3.6). No test builds this case. Such a release has no completion, so
       ``a_release_reserved`` does not judge it, and the cover point
       ``rrb_release_parked_by_flush`` counts it.
   * - Reservation checker
     - ``a_release_reserved`` judges a release by the completion events that
       it lists (test plan, section 7.1.3), so a legal completion missing
       from that list would make it fire. Releases of a parked entry while
       ``coh_resv_ok`` is low are reached where stores to lines below the
       held line are written in order between two pointers of one release
       group, in top-release-groups (cover point
       ``rrb_release_resv_short``).
   * - CompAcks while requests are parked
     - The CompAck and plain-answer bounds count only the cycles in which
       the unit holds more RSP-out credits than the largest reservation
       allowed by the interface specification, section 5.3, which the home
       takes from the channels. With four RSP-out credits and groups of two,
       that allowance is every credit once two snoops that could park and
       two others are open. A home that returns the unreserved credits
       slowly while requests are parked therefore delays CompAcks for as
       long as it keeps them (design review, DR-31).
   * - Parked snoops seen from the home
     - The channels do not show a park. Every snoop that could park by the
       memory model specification, sections 3.1 and 3.3, is exempt from the
       plain-answer bound and is held only by the watchdog and PARK_WORST
       (2,022 and 2,067 snoops in top-random-set). The specification gives
       no channel-level sign of a park and no bound on a parked answer
       counted from the channels. The plain snoop-answer bound is stated in
       the test plan only, not in the interface specification.
   * - Fences and the trace checker
     - The trace checker skips device accesses, so fences between device
       and memory accesses are checked only by the fence tests' own value
       and order checks.
   * - Fences with only I or O successors
     - A fence with I or O as its only successors (for example FENCE W,I)
       also holds younger memory loads, because the LQ treats I as R. This
       is stricter than the fence needs.
   * - Cancelled WriteBacks
     - Nothing at the ports shows a cancelled WriteBack, so no test
       measures how often a snoop meets a WriteBack that still waits for
       its credit.
   * - Unused grant of a type change
     - A grant that would turn a load entry into a store entry and that the
       LSU can no longer use is reported on ``lsu_ent_free_*`` like any
       unused grant (interface specification, section 9.3, rule 3). The L2
       then clears the mirror entry of a load entry that is still valid in
       the LSU, so a later SnpUnique of its line goes to the LSU unmarked and
       is served at once, and the load's ordering is lost (design review,
       DR-43). The rule is stated for configuration 1 of the LSU, which is
       not built, and no test builds the case.
   * - WriteBack flit of the L2 held by ops of its line
     - In the L2, any t1 op on the line of a WriteBack loaded in the REQ
       register holds the flit off the port for a cycle, so an op on that
       line every cycle could keep it off the port.
   * - Reservation rule in the pipe model
     - The pipe model needed two rules beyond the reservation as first
       stated (R-1 and R-2, protocol models document, section 5.1): an entry
       whose release is coming reserves an answer even with nothing parked,
       and a request that makes an entry while its older store is in flight
       waits for the reservation. The RTL admits a snoop only with room for
       its answer either way, which covers both cases, but no proof compares
       the two.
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
       through the compare is among the worst of make synth-top.
   * - Rule P-3
     - Its case is proved unreachable rather than built (section 1.1). The
       proof assumes that the SQ's commit hint names a held line and way.
   * - Protocol model run time
     - The pipe model with the credit-withholding home has 2.85 million
       states and takes 221 s of CPU on two threads (144 s wall at a load
       average of 12 to 30, 494 s at 60 to 75, past the 300 s limit of make
       model). The message model takes 122 s of CPU. The pipe model was not
       cut down. make model is outside CI.
   * - Parked-answer figure of the testbench
     - When a released answer waited for a credit, PARK_WORST read one cycle
       less than the cycles counted at the port (top-release-credits on the
       RTL before the reservation: 30 against 31). With the reservation no
       released answer waits, and the figures agree.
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
       entries and lines drawn from 32, against an SB stand-in whose rules
       the SB proof asserts. The store pipe's use of the signal is checked
       by assertions in the simulator runs.
   * - Rules the proofs assume
     - The RRB and snoop path proofs assume that a flush never removes an
       open boundary or one marked in the same cycle, and that every RRB
       request pointer lies at or after the oldest incomplete store within
       the SSN window. These rules depend on the SQ and the SB together and
       are checked only in simulation (``a_flush_keeps_bound``,
       ``a_flush_keeps_mark``, ``a_request_in_window``).
   * - Agent cover point
     - The deepest plain-answer wait covered by the agent proof is
       ``RSP_BOUND - 3`` (6 of the bound of 9). A wait of ``RSP_BOUND - 2``
       is reached only in step 22, after several minutes a step, and one of
       ``RSP_BOUND - 1`` was not reached through step 23 of a search to 32
       steps, so it is either out of reach or deeper than the task's 24
       cycles (test plan, section 7.2).
   * - Equivalence with the pulse rule off
     - The whole top is proved equal to the RTL with the checker's rule for
       glitches on clocks and resets turned off. The registers of the reset
       synchronizer drive the clears, and in the cell library's flip-flop
       model they hold the complement of their input, so the rule cannot
       pair them and ends without an answer. The check instead requires
       every clock of the netlist to pass only buffers and clock gates and
       every clear to come from one input or synchronizer (tools/README.rst,
       section 4).
   * - Dry runs of the check targets
     - ``make -n`` (or ``-q``, ``-p``) of test, coverage, formal, ci or pnr
       runs their recipes, because they call make, and overwrites results
       or wipes a layout folder.
   * - Load-to-use convention
     - The figure of 4 counts the issue cycle and the cycle of the data on
       the port. Data is on the port three cycles after the issue cycle.

1.4 Not run
-----------

The runs below were not made.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Message model after the answer reservation
     - The message model models no release groups and no reservation, so
       only the pipe model, with the credit-withholding home, checks the
       reservation. make model ran all three models and they passed.
   * - Cluster tests (test plan, section 9.2)
     - grf_cluster and the GRF_L2 parameter of grf_top are not in the
       tree, so the cluster testbench does not build (``rtl/cluster.f`` is
       missing). Its tests have not run, and none of their figures is
       measured. They are in CL_TESTS and are kept out of TESTS until they
       run. Its link checker still expects every marked answer but
       GRF_SNPRESP_I_WB to be forwarded, and the response of a released
       answer without data to follow the LSU's answer rather than the
       snoop's type, which the Griffin-L2 specification, section 5.3, no
       longer says.

1.5 Not built
-------------

The features below are specified and not yet built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Private L2 and configuration 1 of the LSU
     - Specified in the Griffin-L2 specification and its microarchitecture
       document. The seven L2 units and ``grf_l2_top`` are written. The units
       pass their unit tests (test plan, sections 9.3, 9.5 and 9.6), and
       ``grf_l2_top`` passes its own testbench (test plan, section 9.7) and
       a directed run (section 9.8). The GRF_L2 parameter of ``grf_top`` and
       ``grf_cluster`` are not in the tree, so the cluster tests of section
       9.2, among them the tests named for DR-32 to DR-36 in the design
       review, are written and have not run (section 1.4), and the cover
       points of section 9.4 do not exist yet.
