=========================
Griffin-LSU Design Review
=========================

1 Findings
==========

The plan was reviewed by working concrete cases through it: operations that
meet on the same state, full queues, errors and resets in mid-operation, and
the budgets recomputed. Each finding that held is listed below with its fix
and the test or run that covers it. A test named here that does not exist yet
is listed in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A load behind a fence was checked against the SB alone while an older
       store to a lower line waited committed in a full SQ. The load completed
       with stale data and its entry was released early, so store buffering
       with fences gave 0 on both cores. The same held with an AMO in the SQ.
     - high
     - Store sequence numbers for every store-type op at allocation; the SQ
       counts as incomplete; no load completes past an incomplete AMO, LR or
       SC.
     - Litmus SB+fences and the lock hand-offs in TSO with the RRB
       (make test-top-litmus-rrb); store buffering with fences and a full
       SB (make test-top-rrb-dr1)
   * - DR-2
     - A parked snoop turned off the load-load squash. In message passing the
       reader's younger load hit old data while the older load was late; the
       writer's invalidation parked, and the older load later read the new
       flag.
     - high
     - A line is lost when a snoop is applied, not when it parks; the squash
       check runs when a parked snoop is served.
     - Litmus MP and MP+fences in TSO with the RRB (make
       test-top-litmus-rrb); LQ unit test, snoop squash cases (make
       test-lq); message model (make model)
   * - DR-3
     - A snoop matched against the RRB before the pipe missed a drain already
       in flight to its line. It either answered with data of a store that had
       bypassed an older one, or the drain wrote after the invalidation.
     - high
     - Match in the maintenance pipe's m1 stage against entries and drains in
       d1, with a same-line snoop and drain interlock.
     - Pipe model (make model); SB and dpipe unit tests of the interlock
       (make test-sb, make test-dpipe); snoops against drains of one line in
       adjacent cycles at the top (make test-top-rrb-dr3)
   * - DR-4
     - In RVWMO an AMO overtook an older store to the same word that was
       waiting for ownership, so x ended 1 instead of 2.
     - high
     - AMO, LR and SC wait until no older store to their line is in the SQ or
       SB, in every mode.
     - Litmus dr4_store_amo in all three modes (make test-top-litmus-tso,
       -rrb, -rvwmo); atom unit test of the wait (make test-atom)
   * - DR-5
     - A parked eviction on a load's MSHR deadlocked once an older store
       merged into that MSHR.
     - high
     - The parking is withdrawn when a store at or older than the entry's
       pointer merges.
     - MSHR unit test, parking and withdrawal (make test-mshr); one-set
       random run (make test-top-random-set); seven pinned ways and a store
       merging into a load miss (make test-top-rrb-dr5)
   * - DR-6
     - An AMO or SC whose ownership fill failed was dropped and the core
       waited forever.
     - high
     - AMO, LR and SC complete with an access fault; only committed stores are
       dropped and recorded.
     - make test-top-fill-err, -fill-err-rrb, -fill-err-wmo; atom unit
       test, fill error (make test-atom)
   * - DR-7
     - Parked snoops held all four write-back entries, so the oldest store
       found no write-back entry.
     - high
     - Every RRB entry pins its way; entries only for lines in the cache;
       write-back data freed after its beats, address kept in the tracker.
     - One-set random run with dirty evictions and recalls (make
       test-top-random-set); message model with the tracker (make model)
   * - DR-8
     - Write-back entries held until WbAck capped an ascending store stream at
       0.31 stores per cycle.
     - high
     - Write-back data freed after its beats; the tracker holds the address.
     - make test-top-fig-store (0.483 stores a cycle past 512 lines)
   * - DR-9
     - The 8-cycle answer bound failed for a released snoop behind a fill and
       for several snoops released by one store.
     - high
     - Released snoops first in the maintenance pipe, using the kept way;
       release groups bound the burst (see DR-17).
     - RRB unit burst test (make test-rrb); PARK_WORST target in the
       random runs (make test-top-random4-wmo); bounded proof at 2 entries
       (make formal)
   * - DR-10
     - Stage s0 held selection, address mux, partial-tag compare, way pick
       and 32 macro enables, about 3.2 ns against 2.5 ns.
     - high
     - Way prediction moves to s1 beside the tag read; data macros are
       clocked at the end of s1; load-to-use stays 4.
     - Load-to-use in the dpipe unit test (make test-dpipe); slow-corner
       timing per unit (make synth) still misses, see the known issues
   * - DR-11
     - A 4-bit partial tag from PA[15:12] aliased under random page
       placement, giving more than 1.25 data-way reads per load for half of
       the placements.
     - medium
     - 8-bit XOR fold of PA[43:12] per way.
     - Data-way reads with random page placement (make test-dpipe,
       make test-top-fig-wayreads)
   * - DR-12
     - In TSO without coalescing every drain used a maintenance slot with a
       tag lookup, so one store per cycle could not be sustained.
     - medium
     - A store pipe with its own tag copy; ownership hints in SQ and SB
       entries; drains write their bank directly.
     - Alternating-line drains in the dpipe, SB and top-level store tests
       (make test-dpipe, make test-sb, make test-top-fig-store)
   * - DR-13
     - Two cores deadlocked when a load completed past a store that itself
       waited for an older load to retire: the wait from store to older load
       lies outside the address rule.
     - high
     - A load completes past older stores only after every older load has
       performed.
     - Message model, case murphi_load_waits_older_load (make model); LQ
       unit test of the RRB grant conditions (make test-lq); two-core
       directed case (make test-top-rrb-load-past)
   * - DR-14
     - A stale WriteBack overwrote newer data after a snoop had been answered
       from the write-back buffer, and a new miss could overtake the
       WriteBack.
     - high
     - A snoop cancels a WriteBack not yet sent and takes its data; a sent one
       is answered with data in the WriteBack; a new miss to a line in the
       buffer or tracker waits for WbAck.
     - MSHR unit test, cancels and hazards (make test-mshr); message model
       (make model); crossing WriteBacks in the top-level random runs
   * - DR-15
     - After a flush an RRB pointer named a removed store whose number a new
       store then took, closing a cycle between two cores.
     - high
     - In the flush cycle every pointer that names a removed store moves back
       to the youngest surviving store.
     - RRB unit test, flush clamping with a reused number (make
       test-rrb)
   * - DR-16
     - A mode change hung: an RRB entry waited for a store held in the SQ by
       the pending change.
     - high
     - While a change is pending, committed stores still move into the SB up
       to the youngest store named by an RRB pointer.
     - SQ unit test, mode-pending hold (make test-sq); mode switches in the
       random runs (make test-top-random4)
   * - DR-17
     - One store's completion released 16 parked snoops, answered one per
       cycle against the 8-cycle bound.
     - high
     - Release groups of at most two entries, separated by a boundary store
       that drains in order after the earlier group is answered.
     - RRB unit group-burst test (make test-rrb); SB unit test, at most
       two released at once (make test-sb); pipe model bound (make model)
   * - DR-18
     - Stores smaller than a dword to one bank and way drained at half rate,
       because the macros have no write mask and each store needed a read.
     - medium
     - The data array moves to byte-lane macros (fakeram_512x8), eight lanes
       a bank with their own write enables, banks by PA[5:3].
     - Sub-dword drains into one bank at one a cycle (make test-dpipe)
   * - DR-19
     - A parked replacement hung two cores. Core 0 parked the eviction of
       line B's fill behind an entry waiting for an older store to line C,
       core 1 parked C's fill behind an older store to B, and the home held
       each line until the other core's CompAck. The address rule does not
       order B and C.
     - high
     - Victim choice skips ways reserved by unfinished fills; a parked
       replacement is withdrawn after GRF_REPL_PARK_LIMIT cycles and takes
       the next unpinned way without parking again; CompAcks use the RSP
       credits above the answer reservation (memory model specification,
       section 3.6); CompAck within GRF_COMPACK_BOUND credit cycles of the
       second beat.
     - Two-core directed case (make test-top-dr19); one-set random run (make
       test-top-random-set); CompAck bound checked by the home model in
       every top-level test; agent and MSHR unit tests (make test-coh,
       make test-mshr); message model program 5 (make model)

2 Later findings
================

The findings below came from the top-level tests, the proofs and the
timing work on the landed design.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-20
     - RRB_FULL stayed 0 while four loads waited for an entry with all
       sixteen entries in use, because only refused SB drains were counted.
     - low
     - The RRB counts every refused request of either port, every boundary,
       and every cycle in which the LQ holds a candidate back because the
       open release group is full.
     - make test-top-rrb-full; RRB unit test of the refusal counts (make
       test-rrb)
   * - DR-21
     - One write released two parked snoops. The second met an in-order drain
       of its line entering d0 while it was in m0, went round the
       maintenance pipe again, and was answered 9 cycles after the write.
     - medium
     - A drain in d0 waits while a released snoop of its line is offered to
       m0 (the pipe model's rule P-6), and a released snoop never goes round
       the pipe again.
     - Cross-unit proof of the parked-answer bound (make formal-snoop, park
       task, depth 20); drain and release assertions in
       make test-dpipe; parked-answer assertion in every top-level test
   * - DR-22
     - The SB's oldest-SSN report, ranked a cycle ahead for timing, could
       name a store that merged into an open entry or whose commit was
       refused.
     - low
     - A commit is ranked only when a slot is free; a merged store never
       shows, because its entry is open and cannot drain in the next cycle.
     - Ranking invariants in the SB proof (make formal-sb); report
       assertions in make test-sb and every top-level test
   * - DR-23
     - With the LQ's RRB request formed from registered address and atomic
       checks, a load made its entry a cycle after its older stores were
       written, and a snoop parked on it was answered 9 cycles after the
       write.
     - high
     - The request uses the address and atomic checks and the W-R barrier of
       its own cycle.
     - make test-top-random4 (PARK_WORST target and parked-answer assertion)
   * - DR-24
     - The prefetcher's clock gate closed 14 to 18 cycles after its last use,
       because its use was not defined.
     - low
     - Use is a training input, a probe offered or a probe result, and the
       gate closes exactly 16 idle cycles after the last one.
     - make test-top-clock-gate; gate assertions in make test-pf
   * - DR-25
     - With groups of two, B and C drained past an incomplete A and formed
       group 0, and E became its boundary. D, older than E and above A, then
       drained and joined group 1 with pointer C. SnpUnique to B, C and D
       parked, the write of A released all three, and six dirty beats left
       after cycle 8.
     - high
     - While a boundary is open, nothing older than the youngest one makes or
       joins an entry. The SB reports that boundary's SSN from a flop, its
       older entries drain only in order, the LQ holds older loads back and
       the RRB refuses both ports (memory model specification, section 3.5).
     - make test-top-rrb-dr25; make test-top-rrb-groups16; RRB and SB
       boundary assertions in make test-rrb, make test-sb and every
       top-level test; the rrb and snoop proofs of make formal, with two
       release groups
   * - DR-26 to DR-29
     - RRB entries for loads that complete past an older unperformed load
       (load-load reordering) were considered.
     - high
     - Not adopted. Such an entry would park a snoop with no older incomplete
       store behind it, against the invariant that every entry waits for an
       older store and against the parked-answer bound, and it opens new
       deadlock cases between cores.
     - None needed. Rule 1 of section 4 of the memory model specification
       keeps every older load performed first (make test-top-rrb-load-past).
   * - DR-30
     - CompAcks and plain snoop answers took the RSP-out credits, or plain
       answers filled the snoop data buffer, just before a release. With
       eight fills in flight and credits returned 2 to 8 cycles after each
       flit, the released answers waited for the home: PARK_WORST 9 to 15 at
       four seeds of top-compack8, 12 in the Verilator build, and 23 to 38
       with credits returned 8 to 24 cycles late.
     - high
     - grf_coh reserves the RSP credits that the answers of the next release
       group need and gives released answers their own response and data
       buffers, which go first. A snoop leaves the snoop queue only with room
       for its answer either way, and an in-order SB drain, the only drain
       that can satisfy a pointer, waits for the reservation. The CompAck
       patience, chains and release warning are removed (memory model
       specification, section 3.6).
     - make test-top-compack8-s1 to -s10 and make
       test-top-compack8-starved-s1 to -s10 with their Verilator twins; make
       test-top-release-credits (credits held back just before a release);
       reservation assertions in make test-coh, make test-sb and every
       top-level test; pipe model with a home that withholds credits (make
       model)
   * - DR-31
     - With the reservation, a home that keeps the unreserved RSP-out credits
       back while snoops are parked holds up CompAcks and plain snoop
       answers, while the unit still holds its reserved credits. In
       top-parked-rsp-hold (RSP credits held for 384 cycles) six CompAcks
       and three plain answers passed 128 cycles in the count of the
       interface specification as it stood, which counted every cycle with a
       credit held.
     - medium
     - The CompAck and plain-answer bounds count only the cycles in which
       the unit holds an RSP-out credit above the reservation (interface
       specification, section 5.3). No cycle waits on a release, because the
       reservation is at most one release group plus the released answers
       not yet sent, and the home returns credits without waiting on the
       unit.
     - make test-top-parked-rsp-hold and its Verilator twin, with the home
       model and grf_coh's CompAck assertion in the new count

   * - DR-37
     - Only an in-order SB drain waited for the answer reservation. A
       store-type operation that completes without a drain (a device store,
       or a fence that is the last older operation of a pointer) could
       release a parked snoop while the home held the reserved RSP-out
       credits, and the answer would then wait for the home.
     - medium
     - Every completion that can satisfy an RRB pointer waits for
       ``coh_resv_ok``: SQ head leaves other than a store's commit into the
       SB, device stores, AMOs, LR and SC, and stores dropped after a fill
       error (memory model specification, section 3.6, rule 4). An AMO or SC
       can never be the last older operation of a pointer, because no entry
       is made behind one. The tests below build the device and fence cases
       with the home holding every RSP-out credit, and they also pass on the
       RTL before the fix, because rule 1 of the reservation already held
       the credits of the parked answers in every case built. The checker
       ``a_release_reserved`` holds the rule in every top-level test.
     - make test-top-release-device, -fence, -amo and -sc and their
       Verilator twins

3 Findings on the private L2
============================

The plan of the private L2 was reviewed in a first form, in which the RRB
moved whole into the L2, the L2 pulled the L1's dirty data when a snoop
parked, and a released invalidation named a recorded L1 way. The findings
DR-32 to DR-36 led to the present form, in which the check is made at the
L2's snoop port and the release stays in the LSU (Griffin-L2
specification). Their tests are cluster tests (test plan, section 9.2),
which have not run because grf_cluster is not in the tree, and they are
listed in the known-issues list. DR-38 to DR-43 were found in the answers
to marked snoops after ``grf_l2_top`` was written, and their tests run in
the L2's own testbench (test plan, section 9.7).

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-32
     - A released downgrade was answered from the L2 before its own pull of
       the L1 data returned. St B misses; St A (A above B) is written under
       an entry; SnpShared A parks and St B is written in the same cycle.
       The release answered from the L2's copy, which lacked St A, and the
       pulled data landed after the home had taken A as clean, so St A was
       lost.
     - high
     - No pull. The L2 sends the parked snoop to the LSU marked with its
       entry, the LSU answers it at release from the L1, and the L2 forwards
       the answer (Griffin-L2 specification, section 5.3).
     - Downgrade parked in the cycle its last older store is written, store
       data checked in the home's memory (make test-cl-dr32)
   * - DR-33
     - A released invalidation named a stale L1 way. After the pull, A
       (clean) was evicted silently and C filled the same L1 way under its
       own entry; the release dropped C and its store.
     - high
     - The LSU keeps its pins and the way in its entry, so the way stays
       valid until release (memory model specification, section 5.1).
     - A line with a parked invalidation and a younger store to another line
       of its L1 set (make test-cl-dr33)
   * - DR-34
     - The 8-cycle bound could not be met through two blocks. A pull waited
       behind the 64-cycle LR hold, and the count left out the L2's tag
       stage, the inclusion read and the LSU's snoop queue, for at least 10
       cycles.
     - high
     - Release stays in the LSU at the first priority of its maintenance
       pipe; the L2 forwards the answer in one cycle with data read when the
       snoop parked; the LSU's share is at most 7 cycles, and the L2 keeps
       its own answer reservation (Griffin-L2 specification, sections 5.4
       and 7.2).
     - Parked-answer bound at the L2's home port in every cluster test;
       release with an LR on the line (make test-cl-dr34-lr) and with the
       home withholding RSP credits (make test-cl-dr34-credits)
   * - DR-35
     - The L2 could not apply rule 3 of the memory model specification,
       section 4, because request flits carry no age and no kept-MSHR flag.
       St B and St A (A above B) map to one L2 set; St A's entry pins its L2
       way; B's fill names that way; a parked L2 eviction waits for St B,
       which waits for the fill. Two cores hang.
     - high
     - The L2 never parks its own replacement. Its victim choice skips
       pinned ways, and the cap of seven pins leaves an unpinned way in every
       set (Griffin-L2 specification, section 4.5).
     - The case on two clusters with the PLRU pointing at the pinned way and
       a cycle watchdog (make test-cl-dr35)
   * - DR-36
     - "First beat within 8 cycles, one request a cycle" could not hold. A
       line takes two beats on one 256-bit channel, so request 7 of a burst
       of 8 waits at least 11 cycles, and a record read-modify-write in a
       single-port RAM halves the rate.
     - medium
     - First beat within 8 cycles at an idle L2, hits streaming at one line
       per two cycles, and the state record in 1R1W register files with a
       two-deep bypass (Griffin-L2 specification, section 7.1; L2
       microarchitecture, section 2.2).
     - Hit latency and streaming rate at the cluster (make
       test-cl-fig-l2hit)
   * - DR-38
     - A released SnpShared that the LSU answered I was forwarded to the
       home as I, or I_D when the L2 was dirty at park, while the completion
       pass left the L2 in S. The home let another agent write the line with
       no snoop, and the L2 then filled the LSU from its old copy.
     - high
     - A released answer without data is forwarded by the snoop's type, so
       a SnpShared answered I or S goes to the home as S, or S_D with the
       park data. The outcomes of the completion pass are one table, which
       the forward follows (Griffin-L2 specification, sections 4.4 and 5.3).
     - make test-l2-marked-shared-i, and the home's kept-copy check in
       every L2 test
   * - DR-39
     - A marked snoop reached the LSU after its entry was freed and the line
       written back. The L2 absorbed the WriteBack and sent WbAck, the LSU
       answered I, and the forward, which used the L2 copy of the park,
       sent I without data, or I_D with data older than the WriteBack. The
       LSU's write was lost.
     - high
     - An answer served at once is not forwarded. The completion pass
       answers the home from the LSU's answer and the L2 line in that pass,
       after any write-back pass of the line, and write-back passes are
       never held (sections 4.1, 5.3 and 6).
     - make test-l2-marked-wb-race
   * - DR-40
     - An answer served at once used the one-cycle forward, which counts on
       the reservation. With ``l2_resv_ok`` low and no RSP-out credit it
       waited in the park entry for a credit, and ``a_released_has_credit``
       fired.
     - medium
     - Answers served at once leave after their completion pass, on credits
       above the reservation of the other marked snoops, behind released
       answers and ahead of CompAcks. Rule 6 of the interface specification,
       section 9.3, bounds them as unmarked snoops (Griffin-L2
       specification, section 5.4).
     - make test-l2-marked-atonce-credit
   * - DR-41
     - The L2 tells an answer served at once from a released one by the
       free of the entry, but rule 3 let the LSU report a free late, so an
       at-once answer could arrive before the free and be forwarded from the
       park copy. A free that arrives in the t1 or t2 cycle of the marking
       pass also misses the mirror compare.
     - high
     - Rule 4 of the interface specification, section 9.3: an answer served
       at once leaves in a later cycle than the free of its entry. The L2
       counts every free from the t1 cycle of the marking pass to the cycle
       before the answer (Griffin-L2 specification, section 5.3), and the
       LSU model of the L2's testbench keeps the rule.
     - make test-l2-marked-atonce-credit (snoops decided around the free)
       and make test-l2_coh (frees in the cycle before the park, in the
       park's cycle and in the answer's cycle)
   * - DR-42
     - The reservation as stated counted only the marked snoops and a flop
       of the credits. A drain issued in the cycle in which the last
       released answer of the previous group is at ``lsu_rsp_*`` sees the
       flag of the counts before that answer, and its group can meet a
       short reservation.
     - medium
     - The Griffin-L2 specification, section 5.4, states the count as built
       (snoops in their first pass included, next-cycle counts), and rule 7
       of the interface specification, section 9.3, issues a drain only
       after every answer released by earlier drains has left.
     - none: the rule binds configuration 1 of the LSU, which is not built
       (known issues, section 1.5)
   * - DR-43
     - An unused grant that would turn a load entry into a store entry is
       reported as a free, and the L2 clears the mirror entry of a load
       entry that is still valid, so a later SnpUnique of the line is not
       marked.
     - high
     - none yet (known issues, section 1.3)
     - none

4 Runs
======

Every test and proof named in the tables above was run by ``bash .ci/run``
on a clean clone of the final tree, except the following. The cluster
tests of DR-32 to DR-36 have not run (section 3). The protocol models of
``make model`` were run outside CI, and all three passed: the pipe model
with the release-group rule and the credit-withholding home of DR-30, the
message model, and the L2's message model with the answer rules of DR-38
to DR-41. The timing rows (DR-10 and the later
timing findings) rest on ``make synth-top`` and ``make pnr`` of the RTL
that ships, whose synthesis misses are in the known issues. top-rrb-p3 does
not reach the case of rule P-3, which the SB proof shows unreachable, and
fails as listed in the known issues.
