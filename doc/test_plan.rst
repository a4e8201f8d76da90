===============================
Griffin-LSU Top-Level Test Plan
===============================

1 Testbench
===========

The top-level testbench ``tb_grf_top`` (``dv/tb``) places two or four
instances of ``grf_top`` on one clock and drives every port from models. It is
written as plain SystemVerilog classes and runs in the simulator and in a
Verilator build. The number of instances is set with ``+define+TB_NCORES``,
and ``+units=N`` uses only the first N of them. The Verilator build always
holds four instances, and a two-unit test runs in it with ``+units=2``. The
unused instances stay in reset and are attached to neither the home nor the
trace, so a test checks the same things in both builds.

Every model acts once a cycle at the falling clock edge, in a fixed order, and
test sequences change the models only at the rising edge. All random choices
come from seeded generators, one for each model, so a seed gives the same run
in both simulators. The plusarg ``+log`` prints every event at the core ports
and on the coherence channels with its cycle.

The models are listed below.

============  ================================================================
Model         Behaviour
============  ================================================================
Core          Allocates from a micro-op program in program order within the
              free counts, issues out of order after random delays, retires
              in order once complete, flushes at random and answers every
              squash with a flush at or before the squashed load. Registers,
              ALU operations and forward or backward branches are executed,
              so lock loops and dependent addresses work. An exception is
              taken at the ROB head as a flush.
DTLB          Maps virtual pages to physical pages drawn at random from the
              seed, or in order for the ascending-line run, and maps two
              virtual windows to device ranges: PA[43:40] = 0xF, and
              0x8000 to 0xFFFF, below every cacheable page.
Home          Directory MESI over all instances with one transaction a line
              at a time, random latencies, credits on all six channels,
              WriteBack and snoop crossing, error fills, home-initiated
              snoops, and a memory behind it.
AXI device    One device for each instance with random ready and latency and
              SLVERR or DECERR on a chosen share of responses.
APB master    Register reads and writes with setup and access phases.
============  ================================================================

The measurement tests watch the core port and a few unit-to-unit signals
through ``tb_fig_probe``, also bound into every ``grf_top``: the load pipes'
s0 selection and s3 results, the address arrivals and commits of the queues,
the clock-gate status signals of section 4.17 of the microarchitecture, the
MSHRs in use (``mshr_busy_count``) and the RRB entries alive (section 5.7).
For the lock hand-off it also follows the LQ entries, the reads on REQ, the
snoop queue and its admission, parking and the snoop answers, to classify
the snoop squashes (section 5.2).

Directed tests of the RRB also watch a few unit-to-unit signals of the
microarchitecture (section 4) through ``tb_rrb_probe``, which is bound into
every ``grf_top``: load hits and their ways, entries made, snoops and
replacements parked, victim choices, drains and snoops in the pipes, the
outcome of each drain in d2 and the snoop responses on RSP out. The answer
time of a parked snoop is measured from the d1 write of its last older store
to its response flit. The home
can keep a unit's reads of one line out of its directory, or hold them
unstarted, until the test lets them go, so that the order in which units get
a line and the time of each fill are fixed by the test.

Every run starts with ``rst_n`` high at time 0 and drives it low 1 ps later,
before the first rising clock edge. The checks that outputs are low in reset
(``a_reset_quiet`` of the port checker and ``a_quiet_in_reset`` of the agent
and RRB checkers) start one cycle after the first fall of ``rst_n``. A random
start state can leave the output of a unit's reset synchronizer low from
time 0, and a simulated flop with an asynchronous reset then sees no falling
edge and is cleared only by the first clock edge, whereas the flop in silicon
is held by the level. Every later reset, in mid-traffic or not, is checked
from its first clock edge.

Programs come from three sources. Litmus tests are read from
``dv/tests/cases/litmus`` and packed for the testbench by ``dv/tb/tb_litmus.py``.
Random programs mix loads, stores, AMOs, LR/SC pairs, fences, FENCE.TSO and
device accesses over shared hot and warm lines and private lines, with cells
of 1, 2, 4 and 8 bytes in one line. Directed programs cover alignment,
refused atomics, AMO arithmetic and the measured targets.

Every store to a location writes a value that no other store to that
location writes, so the checker can tell which store each load read. AMO adds
go to counter locations and AMO ORs and XORs set a fresh bit, which keeps
their results unique as well. Litmus tests write the same values again, so
each litmus iteration is written to a trace of its own and checked alone.

The trace is written in the reference model's trace format. It holds every
retired memory operation of every core in program order with its address,
size, values, fence sets and AMO operation, the address, data and control
dependencies through registers, and device accesses marked as such, which the
checker skips. The home adds a line record whenever a line's data comes back
to it from a unit, and at the end of each run every line still held in a
cache is snooped out, so the records give the write order of every location.

2 Checks
========

The checks made in every test are listed below. Expected values come from
the reference model, from the testbench's own sequential model of a location
that one core owns, or from the rules of the interface specification.

=====================================  ===========================================================
Check                                  Made by
=====================================  ===========================================================
Legal global order of every run        ``grf_ref.py check`` on the trace (memory model of the run)
Litmus outcome allowed by the mode     ``grf_ref.py outcome`` on every final state
Load data extension, exceptions        Core model at each result and completion
Completion order after a squash        Core model: no completion at or after the squashed load
No result for a removed op             Core model: from the second cycle after a flush on, no
                                       data, completion or squash names an op that the flush
                                       removed, also through a reused ROB tag and LQ index.
                                       Each AXI read is given to the device load that made it.
                                       A device load removed after its issue may still be read
                                       but gets no data, and a device load's data and
                                       completion follow a read of its own
AMO and SC at the ROB head             Core model at each AMO or SC completion
Free counts, tails and SSNs            Core model each cycle against its own allocations; two
                                       cycles after a flush the next SSN is that of the oldest
                                       removed op, and in top-flush-late both tails as well
Credits                                Home: no flit without a credit, no credit returned twice
Single writable copy                   Home: E or M granted only with no other holder; data or a
                                       WriteBack from a unit without a writable copy fails
Snoop answered exactly once            Home: one response, data beats as the response says
WriteBack and read rules               Home: no read of a line while its WriteBack waits for
                                       WbAck, txn encodings, no txn reuse before its end
Snoop answered I_WB                    Home: a WriteBack REQ of the line has left the port after
                                       the line was last granted and no later than the answer,
                                       and its WbAck was not sent before the snoop
CompAck timing                         Home: within GRF_COMPACK_BOUND cycles of the second
                                       beat, counted in cycles with credits (below). Error fills
                                       are included, and a read still without CompAck past the
                                       bound fails at once
Snoop answer timing                    Home: a snoop that could not park (below) is answered on
                                       RSP out within GRF_COMPACK_BOUND cycles of being sent,
                                       counted as for CompAck
SNP credit return                      Home: while snoops wait for an SNP credit, the unit returns
                                       one within GRF_COMPACK_BOUND cycles, counted as for CompAck
Device order and payload               AXI model: one access at a time, loads at the ROB head
                                       or removed by a flush after their issue, stores after
                                       commit in program order, WSTRB and data
Port rules                             ``tb_grf_port_check``: quiet in reset, known outputs,
                                       AXI valid and payload held, single beats, no APB wait
Error status and interrupt             Register reads against dropped stores and device errors
Forward progress                       No retirement for 20,000 cycles in any core fails; a snoop
                                       unanswered for 20,000 cycles fails
Parked-answer bound                    End of every test: PARK_WORST of every unit at most
                                       GRF_PARK_ANSWER_BOUND, read over APB at the end and
                                       before every clear of the counters
=====================================  ===========================================================

A cycle with credits is one in which the unit holds a DAT-out credit and more
RSP-out credits than the largest reservation allowed by the interface
specification, section 5.3. The home takes that reservation from the
channels. The open snoops (sent and not yet answered) that could park reserve
one credit each, up to GRF_RRB_GROUP, and the other open snoops one credit
each, also up to GRF_RRB_GROUP.

A snoop could park only while the three conditions below hold. The home
applies the rule from the send of the snoop to its answer.

* The unit has been written TSO with the RRB on its APB port and has not
  since read back another mode with no change pending.
* The unit has issued a load or store to the line in that spell. If the LQ
  or SQ held ops at the write, every earlier issue counts as well.
* The directory records the unit as owner (SnpShared), or as owner or sharer
  (SnpUnique).

A reset of every unit in mid-traffic loses dirty data, so the trace is checked
from that reset on. A reset of one unit alone is made while that unit touches
only its own lines, and the checker is given neither that unit's operations
before the reset nor any record of its lines.

3 Tests
=======

Each test is a make target (``make test-NAME``) that runs the testbench with a
fixed seed and then the reference model on its trace. The trace is checked
whether the simulation passed or not, and the test fails if either fails. A
test in ``KNOWN_FAILING`` counts as known only when every alternative of
``KNOWN_REASON_NAME`` matches an error line of its log and every error line
matches the reason. A known-failing test that fails in any other way, has no
reason, or passes fails ``make test``. The tests are listed below.

========================  =====  ================================================================
Target                    Units  Test
========================  =====  ================================================================
top-litmus-tso            4      Every litmus test, 20 iterations, TSO with in-order drain
top-litmus-rrb            4      The same in TSO with the RRB, set by a MODE write
top-litmus-rvwmo          4      The same in RVWMO
top-random2               2      Random run with device accesses, flushes and home snoops
top-random4               4      Random run with random MODE writes between the TSO modes
top-random4-wmo           4      Random run in RVWMO with MODE writes among all three modes
top-random-set            2      Random run in TSO with the RRB, every line in one cache set
top-reset                 2      Register reset values; access, snoop and APB transfer in the
                                 first ready cycle; reset of every unit in mid-traffic; reset
                                 of one unit alone while the other runs
top-fill-err              2      Fill errors on loads, stores, AMOs, LR and SC, TSO
top-fill-err-rrb          2      The same in TSO with the RRB
top-fill-err-wmo          2      The same in RVWMO
top-backpressure          2      Each channel starved in turn, then all, with slow devices
top-directed              2      AMO arithmetic, misaligned and refused accesses, device errors,
                                 register writes, TSO
top-directed-wmo          2      The same in RVWMO
top-fig-store             2      Store stream and store hits (section 5)
top-fig-lock              4      Lock hand-off in TSO and in TSO with the RRB (section 5)
top-fig-wayreads          2      Strided, pointer-chasing and random loads (section 5)
top-fig-throughput        2      Two loads and a store issued every cycle to lines in the cache
                                 (section 5.3)
top-fig-latency           2      Load-to-use of predicted hits: a dependent chain, then loads two
                                 a cycle on different banks and on random banks (section 5.4)
top-clock-gate            2      Idle clock gating: the cycle each gate closes, the latency of the
                                 first access after it, and the same port events and trace with
                                 gating on, disabled and forced on (section 5.5)
top-litmus2-tso           2      Every litmus test of at most two threads, 20 iterations, TSO
top-litmus2-rrb           2      The same in TSO with the RRB
top-litmus2-rvwmo         2      The same in RVWMO
top-dr19                  2      Each unit parks a fill behind the other unit's store (DR-19)
top-rrb-snp-load          2      SnpShared of a line with a load entry, then SnpUnique of it
top-rrb-pin7              2      Seven ways of a set pinned: eighth store waits, fill takes the
                                 free way, prefetch with a pinned victim dropped
top-rrb-dr5               2      Seven ways pinned, a store merges into a load miss whose fill
                                 parks (DR-5)
top-rrb-full              2      Sixteen entries made; the next store drains in order and the
                                 fenced loads wait
top-rrb-group-full        2      Release group full: the next store becomes its boundary, the
                                 fenced loads fill the next group and the last one waits
top-rrb-atomic-parked     2      AMO, then LR and SC, on a line with a parked snoop
top-rrb-flush-parked      2      Flush of the store an entry's pointer names, its number
                                 reused by a store that waits, with a snoop parked
top-rrb-mode-change       2      MODE write with SB and RRB entries and a parked snoop
top-rrb-dr1               2      Store buffering with fences behind a full SB (DR-1), 8 runs
top-rrb-dr3               2      SnpUnique swept across two out-of-order drains of its line
top-rrb-p5                2      A drain joins an entry as a SnpShared parks there, C's release
                                 swept around the park
top-rrb-p6                2      Released snoop meeting 1 to 4 in-order drains of its line
top-rrb-load-past         2      Fenced load behind a store that waits for an unperformed load,
                                 two units (memory model 4, rule 1)
top-rrb-groups16          2      Sixteen entries in eight groups of the default size, stores and
                                 fenced loads; in-order drain while full; each parked answer
                                 within 8 cycles of its last older store
top-rrb-dr25              2      A store older than an open boundary drains in order and makes
                                 no entry; one write releases one group (DR-25)
top-rrb-p3                2      An out-of-order drain cancelled by an eviction of its line while
                                 a snoop of the line is in m1 (P-3), a case that the SB proof
                                 shows unreachable (section 7.2.4)
top-rrb-p5-d1             2      A snoop parks in the joining drain's d1 (P-5), swept one cycle
                                 at a time
top-compack8              2      Eight fills in flight, one of them parked for the full limit,
                                 against parked and streamed snoop answers, RSP and DAT credits
                                 returned 2 to 8 cycles after each flit (section 5.6)
top-compack8-starved      2      The same with credits returned 8 to 24 cycles after each flit
top-group-reopen          2      Release group freed by A's fill, then two entries made again
top-flush-late            2      Flushes applied a cycle after the port: issues, retirements and
                                 results in the flush cycle and the next, a second flush, races
                                 with a load completion and a store commit, and a flush over a
                                 parked snoop (section 5.8)
top-compack8-sN           2      top-compack8 at seed N, for N from 1 to 10
top-compack8-starved-sN   2      top-compack8-starved at seed N, for N from 1 to 10
top-release-credits       2      RSP-out and DAT-out credits held back while CompAcks and plain
                                 snoop answers take them and a write releases a group of two
                                 dirty parked snoops, eight rounds (section 5.9)
top-parked-rsp-hold       2      RSP-out credits held back for 384 cycles while a group of two
                                 snoops is parked and CompAcks and plain answers wait for them,
                                 two rounds (section 5.10)
top-release-device        2      A group of two dirty parked snoops released when the device
                                 path takes the device store that the load pointers name,
                                 while the home keeps RSP-out credits back, seven rounds
                                 (section 5.11)
top-release-fence         2      The same with the pointers naming a fence behind the waiting
                                 device store (section 5.11)
top-release-amo           2      Loads behind an AMO that waits for an older store make no
                                 entry, and SnpUniques of their dirty lines are answered at
                                 once (section 5.11)
top-release-sc            2      The same behind LR and SC (section 5.11)
top-fence-device-r        2      Device store, FENCE O,R or IORW,IORW, load of y, TSO, 16
                                 iterations (seed 91). The device takes the store only once
                                 another unit's store of y is at the home, and the load must
                                 return that value and complete after the AW and W handshakes
top-fence-device-r-rrb    2      The same in TSO with the RRB (seed 92)
top-fence-device-r-wmo    2      The same in RVWMO (seed 93)
top-fence-device-w        2      Device store, FENCE O,W or IORW,IORW, store to y, TSO, 16
                                 iterations (seed 94). The other unit loads y while the device
                                 holds the store, and a load that completes before the device
                                 takes it must return the old value
top-fence-device-w-rrb    2      The same in TSO with the RRB (seed 95)
top-fence-device-w-wmo    2      The same in RVWMO (seed 96)
top-fence-device-i        2      Device load held on AR, FENCE I,R or IORW,IORW, load of y, as
                                 top-fence-device-r, TSO (seed 97)
top-fence-device-i-rrb    2      The same in TSO with the RRB (seed 98)
top-fence-device-i-wmo    2      The same in RVWMO (seed 99)
top-wb-snoop-late-credit  2      Unit 0 loads and stores fourteen lines of one set and unit 1
                                 loads them, while the home returns REQ credits 1 to 40 cycles
                                 late and every 2 to 16 cycles recalls a line that its
                                 directory gives to unit 0. Memory must end with the last value
                                 stored to each location. TSO, 1,500 ops (seed 91).
                                 top-wb-snoop-late-credit-rrb is the same in TSO with the RRB
                                 (seed 92), and top-wb-snoop-late-credit-wmo in RVWMO with
                                 4,000 ops (seed 93)
top-flush-device          2      A device load flushed 1 to 4 cycles after its issue, before
                                 its read is on the bus, and with its R beat from F-1 to F+3
                                 of the flush cycle F.
                                 Each flush is followed by the same load held 20 cycles,
                                 another device load or a load of a cached line, which takes
                                 the removed ROB tag and LQ index. TSO, 27 rounds (seed 91)
top-flush-device-wmo      2      The same in RVWMO (seed 92)
top-flush-device-rrb      2      The same in TSO with the RRB (seed 93)
top-flush-device-random   2      Random run with device accesses, flushes at issued device
                                 loads at the ROB head (10 % of their cycles there), random
                                 flushes and home snoops, with at least 100 device-load
                                 flushes (seed 94). top-flush-device-random-rrb is the same in
                                 TSO with the RRB (seed 95)
top-release-groups        2      Stores to every way of one set and to three boundary lines
                                 behind a store to A, whose fill the home holds, a SnpShared
                                 of every line of the set, and A's fill let go after 5 to 7
                                 parks. Four warm and four cold rounds, unit 0 reset between
                                 rounds. In three more warm rounds, with reads answered after
                                 4 cycles and credits 1 to 4 cycles late, unit 0 loads a ninth
                                 line of the set, which waits for a way of the pinned set and
                                 completes before A's fill is let go. The last of them puts
                                 three stores to lines below A after S0, so the release of
                                 S0's group is split. Three short rounds split a group with
                                 2, 3 and 4 stores below A between two pointers, a third
                                 snoop parked in the next group. Each parked answer must
                                 leave within 8 cycles of its last older store (seed 85)
top-release-groups-slow   2      The same with RSP-out and DAT-out credits returned 20 to 80
                                 cycles after each flit, and unit 0 reset before every
                                 ninth-line round (seed 86)
========================  =====  ================================================================

Every test above also runs in the Verilator build as ``top-NAME-vlt``, with
the same seed and plusargs, its own trace folder, and every register and
unknown value started at random from the seed (``+verilator+rand+reset+2``).
A Verilator run goes on past a failed assertion, so that the coverage data
of a failing run is complete, and the test fails when its log holds any
error. The list follows the tests of the simulator. Every Verilator test but
top-fig-lock-vlt (section 6.1) is part of ``make test``, and ``make
coverage`` merges the data of those same runs, so a make that asks for both
runs each test once. Each can also be run alone with its make target. A test
whose sources set any other define than ``TB_NCORES`` would need a build of
its own, so its Verilator test fails without running.

The tests ``top-rrb-*`` and ``top-dr19`` run in TSO with the RRB and with the
prefetcher off, except where they turn it on. Every one of them is built
with the default release groups of two. On two units the litmus tests with
more than two threads (IRIW, IRIW with fences and the four-unit lock) are
left out.

In every litmus iteration the locations are placed on fresh pages, so their
address order changes from one iteration to the next, and some lines are
loaded into some caches first. In half of the iterations each core first
stores to 20 other lines, which fills the store buffer while the test runs.

The fill-error tests poison two lines, whose every fill fails, and make two
lines flaky, whose fills fail at random and which are only loaded. A load, AMO or
LR to a poisoned line must fail with GRF_EXC_ACCESS. An SC to one may instead
complete without an exception as failed (result 1), because an SC without a
reservation needs no fill. ERR_STATUS.ST_DROP must be set exactly in the units
that committed a store to a poisoned line. A load of a
flaky line may fail only when a failed fill of its line reached its unit after
it issued.

The design review findings are covered as listed below.

======  ==========================================================================
Case    Tests
======  ==========================================================================
DR-1    SB+fences in top-litmus-rrb with the store buffer filled first;
        lock hand-off with AMOs waiting in the SQ; top-rrb-dr1, the SB full
        of missing stores
DR-2    MP in top-litmus-rrb, where issue delays leave older loads late
DR-3    Random runs in TSO with the RRB; top-rrb-dr3, which sweeps the snoop
        across the drains and fails unless one snoop reaches m1 while a drain
        of its line is in d1
DR-4    The store-then-AMO litmus test in every mode
DR-5    top-random-set, which pins ways of one set, with the watchdog;
        top-rrb-dr5, seven ways pinned and a store merged into a load miss
DR-6    top-fill-err in every mode
DR-7    top-random-set, which evicts dirty lines under parked requests
DR-8    top-fig-store, 600 ascending lines (4,800 stores)
DR-9    PARK_WORST read in top-fig-lock and in the random runs with the RRB
DR-11   top-fig-wayreads with random page placement
DR-12   top-fig-store, stores alternating between two owned lines
DR-19   top-dr19, fills parked on two units behind each other's stores
MM 4.1  top-rrb-load-past
DR-25   top-rrb-dr25, per-answer bound and in-order drain of the older store
P-3     ``sb.sby`` prove, which shows that no drain fails its state check in
        d1 (section 7.2.4), so a snoop never meets a cancelled drain;
        ``a_drain_not_cancelled`` in every top-level test; top-rrb-p3, which
        tries to build the case and fails
P-5     top-rrb-p5, which sweeps the entry's release across a park four
        cycles after the joining drain's d0, and top-rrb-p5-d1, which fails
        unless a snoop parks in the joining drain's d1
P-6     top-rrb-p6, released snoop and in-order drains of its line
======  ==========================================================================

3.1 Unit tests of the LSU
-------------------------

Each unit of the LSU (grf_lq, grf_sq, grf_sb, grf_rrb, grf_dpipe, grf_mshr,
grf_coh, grf_atom, grf_pf and grf_regs) has a self-checking testbench in
``dv/unit/NAME``, where NAME is the unit's name without ``grf_``. ``make
test-NAME`` runs it in the simulator and ``make test-NAME_vlt`` in Verilator,
each on seeds 1 and 2, with the unit's bound checker. ``make test-mshr`` also
runs seeds 6 and 8. The cases of these testbenches that check device loads,
fences with O and WriteBacks that wait for a REQ credit are listed below.

=========  =================================================================================
Target     Cases and checks
=========  =================================================================================
lq         ``lq_dev_kill`` is checked in every cycle against the model. It must be high
           from the apply cycle of a flush that removes the device load in flight (or from
           its acceptance, if that flush is applied then) until the cycle in which its
           read finishes, and low otherwise. The cases ``t_device_fence`` run TSO and
           RVWMO with FENCE O,R, and TSO with the RRB with FENCE IORW,IORW.
sq         A directed case holds FENCE O,R and FENCE IORW,IORW behind device stores.
atom       Write responses of device stores arrive while the answer reservation is short.
mshr       A directed case sends a snoop to a WriteBack that waits for a REQ credit, in
           ``make test-mshr`` (seeds 1, 2, 6 and 8) and ``make test-mshr_vlt`` (seeds 1
           and 2). With the credit in the cancel cycle, the snoop must find the WriteBack
           QUEUED with its data, and the flit must not leave. With the credit in the check
           cycle, the flit leaves and the snoop finds it sent. The model counts a WriteBack
           as sent only when its REQ flit is taken.
=========  =================================================================================

4 Cover points
==============

Each cover point is a ``cover property`` labelled with its name, either in
the port checker ``tb_grf_port_check`` or in a unit checker of ``dv/sva``.
A label used by more than one unit checker is named as ``module.label`` (for
example ``grf_sb_sva.c_boundary``). ``make coverage`` reads the first column
of every table of this section and reports each cover point as hit or missed
from the Verilator coverage data summed over every instance and run. A cover
point that no run hits fails ``make coverage``. The testbench also counts the
port checker's cover points itself and prints each as a ``COVER`` line at the
end of a run. The cover points are listed below.

======================================  =============================================================
Cover point                             Event
======================================  =============================================================
alloc_two_loads                         Two loads allocated in one cycle
alloc_store_pos0 .. pos2                A store-type op allocated behind 0, 1 or 2 loads of its cycle
issue_two_loads                         Both load issue slots in one cycle
issue_loads_and_store                   Load and store issue in one cycle
retire_two_loads_and_store              Two loads and a store-type op retired in one cycle
flush, squash                           Core flush; squash request from the unit
lq_full, sq_full                        Free count of the LQ or SQ at zero
snoop_shared, snoop_unique              Snoop of each kind sent
snoop_resp_0 .. 4                       Response I, S, I_D, S_D and I_WB
req_opcode_0 .. 2                       ReadShared, ReadUnique and WriteBack sent
fill_grant_1 .. 3                       Fill granted S, E and M
fill_error                              Fill with the error flag
req/rsp/dat_credits_empty               The unit holds no credit on REQ, RSP out or DAT out
snp_credits_empty                       The home holds no SNP credit
starve_channel_0 .. 5                   Each channel starved by the home
starve_all                              All channels starved together
axi_read_error, axi_write_error         SLVERR or DECERR on a device read or write
mode_change_pending                     MODE_STAT shows a change pending
first_cycle_alloc                       Allocation in the first ready cycle after reset
first_cycle_apb                         APB setup phase in the first ready cycle after reset
grf_rrb_sva.rrb_groups_several          Live RRB entries of two or more release groups
grf_rrb_sva.rrb_entries_all             All sixteen RRB entries live
grf_rrb_sva.rrb_set_pins_max            GRF_MAX_PINNED (seven) ways of one set pinned
grf_rrb_sva.rrb_boundary_group_alive    A boundary marked while an entry of an earlier group is
                                        still alive
grf_sb_sva.sb_bound_older_held          An owned SB entry older than the open boundary, behind an
                                        older store, held to in-order drain
rrb_release_resv_short                  A parked entry released by a completion in a cycle in which
                                        ``coh_resv_ok`` is low, which is legal
======================================  =============================================================

5 Targets
=========

The measurement tests read the event counters over APB and print each figure
as a ``FIGURE name value`` line and each comparison with a target as a
``TARGET`` line. A missed target fails the test. The figures are listed below.

==================================  ========================================================  ==========
Figure                              Measurement                                               Target
==================================  ========================================================  ==========
store_drain_per_cycle               STORES over CYCLES, TSO with the RRB, 8 dword stores a    >= 0.45
                                    line to 600 ascending lines, fills 100 cycles after the
                                    read, window ending with the store buffer empty
misses_in_flight_max                MISS_MAX in the same run                                  >= 6
misses_in_flight_mean               MISS_CYCLES over CYCLES in the same run                   reported
reads_in_flight_max_at_port         Most reads between REQ and CompAck, seen by the home      reported
store_hits_per_cycle_alternating    STORES over CYCLES, 2,000 stores alternating between two  >= 0.95
                                    owned lines, TSO
store_hits_per_cycle_coalescing     The same to one line                                      >= 0.95
snoop_squashes_rrb                  SNP_SQUASH summed over four units, lock hand-off in TSO   <= half of
                                    with the RRB, against snoop_squashes_tso, the same in     the TSO
                                    plain TSO                                                 figure
park_worst                          Largest PARK_WORST of any unit                            <= 8
way_reads_per_load                  WAY_READS over LOADS after a warm-up, over strided,       <= 1.25
                                    pointer-chasing and random loads within 32 KiB
loads_completed_per_cycle           Load completions at the core port per cycle in the        >= 1.90
                                    window of section 5.3
stores_completed_per_cycle          Store-type completions at the core port per cycle in      >= 0.95
                                    the same window
stores_committed_per_cycle          STORES over CYCLES in the same window                     >= 0.95
sb_drains_per_cycle                 STORES_DRAINED over CYCLES in the same window             reported
load_to_use_min                     Fewest cycles of a predicted hit from its issue cycle to  = 4
                                    the cycle of its data, both counted (section 5.4)
load_to_use_PHASE_share_4           Share of the predicted hits that entered s0 in their      1.0
                                    issue cycle with a load-to-use of exactly 4, in each
                                    phase
load_to_use_PHASE_waited_share      Share of the predicted hits that waited in the LQ for a   reported
                                    pipe
gate_directed_GATE_idle_min, _max   Idle cycles before the gate's status rose, directed       = 16
                                    accesses, and for the MSHR gate also the random phase
                                    (section 5.5)
load_latency_bankN_added,           Cycles added to an access made after every gate closed,   = 0
store_completion_added,             over the same access with every clock forced on
store_fence_load_added,
rrb_entry_run_added
gate_directed_GATE_closures         Closures in the runs with gating disabled or forced on    = 0
gate_PHASE_mshr_gated_with_request  Cycles with an MSHR request while ``mshr_clk_gated`` is   = 0
                                    high
compack8_compack_worst              Most credit cycles from the second fill beat to the       <= 128
                                    CompAck among the eight fills of top-compack8
compack8_mshrs_busy_max             Most MSHRs in use at once in the same run                 = 8
release_credits_answer_worst        Most cycles from the write of A to a released answer on   <= 8
                                    RSP out in top-release-credits (section 5.9)
release_credits_data_worst          Most cycles from the write of A to the last data beat of  reported
                                    a released answer in the same run
release_credits_rounds_short        Rounds of the same run in which the unit held fewer       >= 1
                                    credits than the group's answers need before A's write
parked_rsp_hold_answer_worst        Most cycles from the write of A to a released answer on   <= 8
                                    RSP out in top-parked-rsp-hold (section 5.10)
parked_rsp_hold_data_worst          Most cycles from the write of A to the last data beat of  reported
                                    a released answer in the same run
release_device_answer_worst         Most cycles from the completion of the device store that  <= 8
                                    the pointers name to a released answer on RSP out, both
                                    seen at the ports, in top-release-device (section 5.11)
release_device_rounds_short         Rounds of the same run in which the unit held no more     >= 1
                                    RSP-out credits than the group's answers need before the
                                    completion
release_fence_answer_worst          The same from the completion of the device store ahead    <= 8
                                    of the fence, in top-release-fence
release_fence_rounds_short          As release_device_rounds_short, in top-release-fence      >= 1
rrb_entries_alive_max               Most RRB entries alive at once in top-fig-store           reported
==================================  ========================================================  ==========

The parked-answer bound is not measured at the ports in general, because the
time from a snoop to its response includes the wait for older stores. The
unit's own PARK_WORST counter is read in every test (section 2), and the
tests of section 5.11 also count the bound at the ports, from a port event
that marks the completion.

5.1 Lock hand-off program
-------------------------

The squash figures come from one program, run first in plain TSO and then in
TSO with the RRB, with the same seed (42) and the same four units. Every unit
runs 640 rounds of the loop below on one lock line, one counter line, four
shared lines and a line of its own. The ten lines are distinct. Each run
draws its own lines, because the trace gives every location one initial
value, and hands them out by the same rank of physical line address, so both
runs see the same order of lines under the address rule.

1. Test: load the lock and spin back to step 1 while its low bit is set.
2. Set: AMO swap with aq (rl clear) of an odd value into the lock. If the old
   value is odd, the lock was taken in between and the unit goes back to
   step 1.
3. Critical section: load the counter, add one and store it, store to shared
   line r mod 4, load shared lines r+1 and r+2 mod 4, and store to the unit's
   own line.
4. Release: a plain store of an even value to the lock, with no fence.
5. After the release, load shared lines r+3 and r mod 4.

Every lock value is written once. The swap takes its value from a register
that steps by two on every attempt from an odd start of its own for each
unit, and each release stores an even value of its own. At the end the
counter must equal 2,560, the number of critical sections. The figure is
SNP_SQUASH summed over the four units, read over APB after each mode's run.
The round count is set so that plain TSO shows at least 50 snoop squashes.
At 80 rounds it showed 7, so the count was raised to 640. The rule that both
runs order their lines alike was added at the same time. The loop itself has
not changed since it was first written down.

Both runs are in TSO modes, so the trace of this test leaves out control
dependencies, which order nothing in TSO that program order does not. Every
spin load feeds a branch, and the lists would otherwise grow with every round
until the trace reached several gigabytes.

5.2 Squash classes of the lock hand-off
---------------------------------------

The figure probe classifies every snoop squash of ``make
test-top-fig-lock``. When a snoop takes the line of a load, the probe keeps
the state of that load and of the older loads in its LQ, and when the LQ
raises the squash it files the load under one class. The core model tells
the probe which location each LQ entry loads, because a load that is not yet
issued has no address in the LQ. The probe also logs every read on REQ and
every snoop, with the cycles the snoop waited in the snoop queue and why, and
the cycles it stayed parked. The test prints the classes and the waits after
each mode's run. The counts below are those of seed 42.

Every squashed load, in both modes, was the spin loop's test load of the
lock, which the core issues before the loads of the round ahead of it have
performed, and every squash was made by a SnpUnique. The classes are listed
below, by the state of the squashed load when its line was lost.

=====  ==========================================================  =========  ========
Class  State of the squashed load                                  Plain TSO  TSO, RRB
=====  ==========================================================  =========  ========
A1     oldest older load not yet performed reads the counter              11        26
A2     oldest older load not yet performed reads a shared line            17        18
B      every older load performed, no fence holding it, not yet            3         1
       complete
C      every older load performed, held by a fence or AMO behind           0         0
       an older incomplete store
Total                                                                     31        45
=====  ==========================================================  =========  ========

The state of the oldest older load that had not performed, in classes A1 and
A2, is given below.

===============================================  =========  ========
State of the oldest unperformed older load       Plain TSO  TSO, RRB
===============================================  =========  ========
its read open at the home                                5        11
replayed for a bank conflict or a fill                   4        13
issued, no result yet                                    8         6
not yet issued by the core                              11        14
===============================================  =========  ========

Only class C is the case of the request reorder buffer: such a load makes an
entry and a snoop to its line parks in it. In classes A1 and A2 no entry can
be made, because an entry needs every older load to have performed (Memory
Model and Request Reordering, section 3.1), and the TSO load-load rule
squashes the load. In class B the load needed no entry and was squashed by
the same rule before it completed.

No squash of either run was prolonged by the answer reservation. For every
read open at the home, the probe looked at the snoops of its line at the
other units and at their reads of it while it was open. None was parked,
held for the reservation, or answered late for want of a credit, and no
CompAck of the line waited. Such a read waited only for the home, which
serves one transaction a line at a time with random latencies. The waits of
all snoops are listed below.

============================================================  =========  ========
Figure                                                        Plain TSO  TSO, RRB
============================================================  =========  ========
Cycles of the run                                               325,698   317,472
Snoops                                                            8,808     9,040
Snoops parked                                                         0        24
Cycles parked, all snoops                                             0       137
Snoop cycles in the queue behind a hold for the reservation           0         0
Snoop cycles in the queue behind full plain answer buffers           88       110
Snoop cycles in the queue, offered but not taken by the pipe        158       211
Answers held in grf_coh for more than a cycle                         0         0
Cycles a CompAck waited for RSP out                                   2         3
Cycles with ``coh_resv_ok`` low while the SB held stores              0         0
============================================================  =========  ========

Two copies of the RTL confirmed that the reservation acts on nothing in this
test. In one, the snoop admission checks only the plain buffers. In the
other, the drain hold and the credits held back were taken out as well. Both
gave a trace identical to that of the RTL for seed 42, and the first also for
seed 5. A tighter admission, which would reserve only for a snoop that can
park, therefore changes no squash of these runs, and the admission was
left as it is.

At seed 42 the squashes that TSO with the RRB adds are in class A1, behind
the load of the counter, and its run is 2.5 % shorter. The ratio moves with the seed, which also draws the
lines and their order under the address rule, as the runs below show (``make
test-top-fig-lock TB_LOCK_SEED=N``). The target is taken at seed 42.

====  =========  ========  =====
Seed  Plain TSO  TSO, RRB  Ratio
====  =========  ========  =====
1            34        33   0.97
2            38        26   0.68
3            33        40   1.21
4            32        39   1.22
5            26        42   1.62
42           31        45   1.45
====  =========  ========  =====

5.3 Throughput
--------------

The interface takes two loads and one store-type op per cycle, and the unit
must sustain that rate on hits. The test first loads 16 lines and takes
ownership of 4 more, then runs 3,000 groups of two loads and a store with a
core that allocates, issues and retires at full rate within the free counts.
The two loads of a group read banks 0 to 5 of the loaded lines and the store
writes bank 6 or 7 of an owned line, so no access or drain waits for a bank.
The window opens 300 cycles after the first group and lasts 2,000 cycles,
and it must close while groups are still allocated. A loss of 5 % of the
peak is allowed, so the targets are 1.90 loads and 0.95 stores per cycle.
The issue and data rates at the port are printed as well.

5.4 Load-to-use
---------------

A load issued in cycle t (``core_ld_issue_valid``) enters s0 in cycle t when
no replay takes its pipe, and a predicted hit has its data on
``lsu_ld_data`` in s3, cycle t + 3. The load-to-use time counts the cycles
from t to the cycle of the data, both included, so a predicted hit takes
exactly 4. A load is a predicted hit when its first result in s3 after its
issue is done with a hit (``dp_ld_res_kind_s3``, ``dp_ld_res_hit_s3``). A
load that the LQ did not select in its issue cycle (``lq_ld_valid_s0``,
``lq_ld_idx_s0``) has waited for a pipe. Its time is printed in the
histogram but is not part of the share, because the wait comes from the
load rate and not from the pipe.

The test runs three phases over 32 lines present in the cache. In the first,
each load takes its address from the data of the previous one, so that only
one load is in flight. In the second, 2,000 independent loads go two a cycle
to different banks, and in the third to random dwords.

5.5 Idle clock gating
---------------------

The microarchitecture defines idle only for the MSHR gate, which a request
on any port opens in its own cycle (section 4.10). For the other domains the
test reads the requirement that the queue CAMs lose their enables after
GRF_IDLE_GATE_CYCLES idle cycles as follows. A CAM needs its clock only when an address is
written into it, so a queue is busy only in those cycles. A domain is idle in
every other cycle, and its status signal must rise in the first cycle after
exactly 16 idle cycles. The cycles in which each domain is taken as busy are
listed below.

========  =================================================================
Domain    Busy in the cycle
========  =================================================================
LQ        after a load issues at the port (its address is written)
SQ        in which a store's address arrives (``sq_st_issued_valid``)
SB        of a commit (``sq_cmt_valid`` with ``sb_cmt_ready``)
RRB       in which an entry is made or updated by a drain or a load
PF        of a training event from a load pipe, a prefetch probe offered, or
          a probe's result (``dp_pf_issued``, ``dp_pf_dropped``)
Bank n    in which a load in s1 reads the bank or a drain in d1 writes it
MSHR      in which any port makes a request (``dp_mreq_valid``)
========  =================================================================

A fill or a snoop also uses the banks, in stages that the ports do not show,
so a bank closure less than 8 cycles after a fill beat or a snoop arrived is
counted apart and has no target. The first closure after reset is counted
apart as well. The test also counts the cycles in which a queue's gate is
closed while the queue holds entries, which this reading allows.

After a warm-up the test waits until every gate has closed and reads
POWER_STAT, whose bits 0 to 13 must match the status signals. It then makes one load to
each bank, a store, a store with a fence and a load, and an RRB entry in TSO
with the RRB, each made only once every gate has closed again. The same
accesses are repeated with POWER bit 0 set, and each must take as many cycles
as before. A phase of misses that wait 60 cycles for their fills and eight
random bursts separated by idle gaps follow. Their closures are printed
without a target, because allocations without an issue, replays and fills
also use the LQ and the banks in cycles that the reading above does not
count. The MSHR gate, whose idle cycles the microarchitecture defines, keeps
its target of 16 in these phases.

The test runs three times with the same seed: with gating on, with ENABLE
bit 3 clear, and with POWER bit 0 set. In the last two no gate may close.
The port events of the three runs (``+log``) and their traces must be
identical, cycle for cycle.

5.6 CompAck bound with every MSHR busy
--------------------------------------

The test builds the worst case of section 4.13.1 of the microarchitecture on
unit 0, in TSO with the RRB and with the prefetcher off. Unit 0 first owns
two lines P0 and P1 and 40 lines S, and fills set 5 with P0 and seven other
lines, all in plain TSO so that the release group under test is the first of
the run. It then runs a store to A, a line below every random page, the stores
to P0 and P1, a load of LP (a ninth line of set 5) and six loads to lines of
six other sets. The home holds the reads of all eight lines. The store to A
issues only once the seven loads hold MSHRs, so that it takes the MSHR kept
for the oldest operation, and all eight MSHRs are then busy. LP's load is
flushed and not run again, so that nothing uses its fill. P0 and P1 drain past
A and make one release group, and loads of the seven other ways of set 5
leave P0's way least recently used. Unit 1 then stores to P0 and loads P1,
whose snoops park, and loads the S lines, whose reads the home hides.

The home lets LP's fill go first and alone. Its victim is P0's pinned way, so
it parks. The six other load fills and unit 1's reads of the S lines follow
during the park, and A's fill only after the park is withdrawn, which
releases the group. From LP's fill on, the home returns RSP and DAT credits
2 to 8 cycles after each flit, or 8 to 24 in top-compack8-starved.

The test fails unless eight MSHRs were busy at once, both snoops and LP's fill
parked, the park was withdrawn and unit 0 answered snoops before the eighth
CompAck. The home checks the CompAck bound of every read as in every test. The
figures are listed below.

========================  ======  ===================  ===========================
Figure                    Target  make test-top-       make test-top-
                                  compack8             compack8-starved
========================  ======  ===================  ===========================
compack8_compack_worst    <= 128  8                    8
PARK_WORST of unit 0      <= 8    7                    7
========================  ======  ===================  ===========================

The CompAck figure counts only the cycles in which the unit holds a DAT-out
credit and more RSP-out credits than the largest reservation the home allows
from the channels (section 2). While both snoops could park, that allowance
is every RSP-out credit, so few cycles of these tests count.

Both tests also run at seeds 1 to 10 as top-compack8-sN and
top-compack8-starved-sN, with their Verilator twins. PARK_WORST of unit 0 read
7 in every one of these 40 runs, and in the Verilator twins of the two tests
above. The CompAck figure read 8 in 36 of them, 9 in three (seed 8) and 10 in
one (seed 7, top-compack8-s7-vlt), within the bound of 128. The figures are
those of the ``bash .ci/run`` of the final tree (README, section 5).

5.7 RRB entries alive
---------------------

No signal of the microarchitecture gives the number of RRB entries in use, so
``tb_fig_probe`` follows them. An entry is taken to be alive from the cycle
after its grant (``rrb_sb_grant_d0``, ``rrb_lq_grant``) until the cycle after
its pointer is satisfied (``sb_ssn_oldest``, ``sb_ssn_any``), with the flush
clamp of ``sq_flush_ssn``. An entry that holds a parked snoop lives until the
snoop is handed back (``rrb_rel_valid`` with ``dp_rel_ready``). Parked
replacements are not followed. The probe counts the cycles in which this view
disagrees with ``rrb_empty`` or ``rrb_full``, and every test prints that count.

In top-fig-store the fills return in the order of their reads, so every drain
is in order and no entry is made. The figure reads 0 there, with no cycle of
disagreement.

5.8 Flush applied a cycle after the port
----------------------------------------

The test follows the rules of the interface specification (section 3.4) for
the flush cycle F and the apply cycle F+1 on unit 0, in TSO with the RRB. Its
program holds a load X0 and two stores Y0 and Y1, which are complete before
the flush, a load X1, a store Y2 and a load X2, all older than the flush tag,
and the removed ops: the load Z0 that the flush names, a store Z1 and loads Z2
and Z3. The core restarts behind them with a load of Z1, which must return
the value from before the program, and a load of Y2. The core retires nothing
before F. In F it retires X0 and commits Y0, so that a store commit races the
flush, and in F+1 it commits Y1. The four runs of the program are listed
below.

============  ==============================================================
Run           Flush cycle and issues
============  ==============================================================
issue         X1 and Z0 issue in F, and Y2, X2 and Z2 in F+1
race_removed  F is the cycle that shows Z0's completion; Z1 and Z2 issue in
              F+1
race_kept     F is the cycle that shows X2's completion; Z0 and Z1 issue in
              F
second        a second flush at X1 in F+1
============  ==============================================================

The core model checks that from F+2 on no result names a removed op and that
the LQ tail, the SQ tail and the next SSN reflect the flush, and from F+3 on
after a second flush. The test fails unless the core allocated first in F+2,
or in F+3 after a second flush, retired a store in F and, without a second
flush, in F+1, and issued the ops that each run names.

In the last part unit 0 stores to A, whose fill the home holds, and to B, and
runs a fenced load of Q, above both, which makes an RRB entry whose pointer is
B's number. Unit 1 stores to Q, and its snoop parks. Unit 0 then flushes from
B on while B is not retired and commits A in F. The test fails unless the RRB
clamps the pointer, the snoop stays parked and the run ends once A's fill
releases it. PARK_WORST is checked at the end as in every test.

5.9 Release against held credits
---------------------------------

top-release-credits builds the case in which CompAcks and plain snoop answers
take the RSP-out and DAT-out credits just before a write releases a group, on
unit 0 in TSO with the RRB and with the prefetcher off. Each of its eight
rounds uses fresh lines. In plain TSO unit 0 first makes P0, P1, three lines E
and three lines S dirty. In TSO with the RRB it then runs a store to A, a line
below every random page, the stores to P0 and P1 and loads of six lines L,
while the home holds the reads of A and of the L lines. P0 and P1 drain past A
into one release group, and unit 1 stores to P0 and loads P1, whose snoops
park on dirty lines.

While the group waits, the home snoops the E lines and lets two L fills go.
Those answers and CompAcks must leave within 4 x GRF_COMPACK_BOUND cycles
while the two snoops stay parked. Once every credit is back, the home keeps RSP-out
and DAT-out credits back for 40 cycles, snoops the S lines, lets the four
other L fills go and lets A's fill go at an offset of -6, -3, 0, 2, 4, 6, 9
or 12 cycles, one offset a round. The write of A releases the group, and both
released answers carry data.

Each released answer must leave RSP out within GRF_PARK_ANSWER_BOUND cycles
of the write of A, as ``tb_rrb_probe`` sees them, and PARK_WORST is checked at
the end as in every test. The test also fails unless both snoops parked in
every round, every E and S snoop was answered, and in at least one round the
unit held fewer than two RSP-out or four DAT-out credits between the release
of the traffic and the write of A, so that the credits were taken before the
release.

On the RTL of release 1.0 the test fails in both builds (about 13 s in the
simulator). The unit held fewer credits than the group needs before the
write in seven of the eight rounds, the released answers left 18 to 31
cycles after the write of A (release_credits_answer_worst 31, PARK_WORST 30),
and their last data beats up to 36 cycles after it. Only the round in which
A's write came first (offset -3) met the bound. The snoops that did not park
waited at most 24 cycles with credits.

5.10 RSP-out credits kept back while a group waits
--------------------------------------------------

top-parked-rsp-hold parks the group of section 5.9 in each of two rounds. With
the group parked, the home keeps RSP-out credits back for three times
GRF_COMPACK_BOUND cycles and returns DAT-out credits as usual. It snoops the
three E lines and the three S lines and lets all six L fills go. The six
CompAcks and six answers need more RSP-out credits than the unit holds, so
some of them wait for the end of the hold. The home counts their wait over the
cycles in which the unit holds a DAT-out credit and more RSP-out credits than
the largest reservation allowed (section 2), and fails a CompAck or a snoop
that could not park once the count passes GRF_COMPACK_BOUND (section 2). A's
fill goes once all of them have left, and each released answer must then leave
RSP out within GRF_PARK_ANSWER_BOUND cycles of the write of A. The test fails
unless a CompAck or an answer was still waiting two thirds into the hold.

With the answer reservation the unit keeps two RSP-out credits for the
parked group through the hold. In the earlier count, which took every cycle
with a credit held, six CompAcks and three plain answers passed 128 cycles
and the test failed. In the count of the interface specification it passes
in the simulator and in the Verilator build, and the released answers leave
7 cycles after the write of A (design review, DR-31).

5.11 Release outside the SB drain
---------------------------------

A parked request may be released by a store-type op that completes without
an SB drain, and the in-order drain is the only completion held for the
answer reservation (memory model specification, section 3.6, rule 4). The
tests of this section build each such completion on unit 0 in TSO with the
RRB, with the prefetcher off, and count the parked-answer bound at the
ports.

Committed stores move from the SQ into the SB in order, and device stores
never enter the SB, so no SB entry ever drains past an incomplete device
store. A load behind a FENCE RW,RW can complete past one, and makes a load
entry, when its line is above the device store's address. The DTLB model
therefore has a device window below every cacheable page (section 1). The
AXI device takes no transfer while the test fills the device path with
device stores, so that the last one waits in the SQ and is incomplete. The
fence and, in top-release-device, one more device store follow it. Two loads
of dirty lines Y0 and Y1, above the device window, then make one release
group. Their pointers name the last device store in top-release-device and
the fence in top-release-fence.

The home sends a SnpUnique of each Y line, and both park. It then keeps every
RSP-out credit back and snoops four lines that the unit does not hold. Their
plain answers spend every credit above the reservation, so the unit is left
with the two credits of the group. The snoops go 24, 6 or 3 cycles before the
AXI device starts taking writes, at its start, or 2, 4 or 7 cycles after it,
one offset a round, each round on fresh lines. Each taken device store leaves
the SQ, and the credits come back 64 cycles after the completion.

A device store is complete once the device path takes it, which has no port
event of its own. The tests count from the cycle in which ``lsu_sq_free``
shows the device store gone from the SQ. The count is registered, so the
fall follows the completion by at least a cycle, and a port count can be
short by that much. A fence is complete once it reaches the oldest position,
which has no port event either. In top-release-fence the count therefore
starts at the leave of the device store just ahead of the fence, the last
older store of the memory model's bound, section 3.4. Each released answer
must leave RSP out within GRF_PARK_ANSWER_BOUND cycles of that cycle, must be
GRF_SNPRESP_I_D, and the home's memory must hold the data the unit stored.
The test fails unless the unit held no more than two credits before the
completion in at least one round.

An AMO, LR or SC can never be the last older store-type op of an RRB pointer.
It completes, and may retire, only once performed, so no younger store is
committed before it. In TSO it waits for every older store, and no load
completes past it or makes an entry while it is incomplete (memory model
specification, section 3.1). top-release-amo and top-release-sc check that
edge. Unit 0 stores to C, whose read the home keeps back, then runs an AMO
swap to Z, or LR and SC to Z, and loads of the dirty lines Y0 and Y1. The
home sends a SnpUnique of each Y line while C is held. No load entry may be
made, no snoop may park, and both must be answered at once with the dirty
data. Once C's read is let go, the AMO or SC must complete before either
load.

The results on the RTL of this tree are listed below. They are the same in
the simulator and in the Verilator build (``top-NAME-vlt``).

=====================  ======================================================  ===============
Test                   Measured                                                Result
=====================  ======================================================  ===============
top-release-device     Answers 5 cycles after the port fall in all seven       pass
                       rounds, credits down to 2 before the completion in
                       all seven, PARK_WORST 7
top-release-fence      Answers 6 cycles after the port fall of the device      pass
                       store ahead of the fence, credits down to 2 in all
                       seven rounds, PARK_WORST 7
top-release-amo        No entry, no park, both snoops answered while C was     pass
                       held, AMO complete before the loads
top-release-sc         The same with LR and SC                                 pass
=====================  ======================================================  ===============

A snoop leaves the snoop queue only with room for its answer under the
reservation (memory model specification, section 3.6, rule 3), so a parked
snoop of the next group holds its credit whatever completion releases it. A
released answer could only wait for the home if one completion released more
parked snoops than the reservation covers, and by the release-group rules
the snoops of a later group are released only after the write of its
boundary, an in-order drain that is held for the reservation. None of the
four tests has shown a released answer waiting for the home.

6 Coverage
==========

``make coverage`` takes the data of the Verilator tests of ``make test``,
those of the units (``NAME_vlt``) and the top-level ones (``top-NAME-vlt``),
merges it with ``verilator_coverage`` and reports line and branch coverage of
``rtl/`` for each unit and overall. It runs no test of its own.
Every Verilator build counts line and branch points (``--coverage-line``) and
cover properties (``--coverage-user``). Toggle coverage is not counted.

A line point is one block of statements or one ``case`` item, as Verilator
places them, and a branch point is one arm of an ``if`` or one side of a
conditional operator. A point counts as hit when any instance in any run reached it.
The goal is at least 90 % of line points and 90 % of branch points overall.
The target fails below either figure, on a missing or unparsed data file of a
test that is not known to fail, on a cover point of section 4 that has no
cover property or that no run hits, on a test left out without a reason, and
on an exclusion that matches no point or test.

Points and tests left out are listed, each with its reason, in
``dv/coverage/exclusions.tsv``, and the report repeats every row with its
reason and the number of points it matched. The report is written to
``build/coverage``. The files are listed below.

===================  ============================================================
File                 Contents
===================  ============================================================
report.txt           Line and branch figures of each unit, and every cover point
uncovered.txt        Every point not hit, by unit, with its source line
excluded.txt         Every point left out, with the reason
annotated/           Sources annotated by ``verilator_coverage``
merged.dat           Merged data of every run
lock/compare.txt     Points that only the shortened lock hand-off reaches
===================  ============================================================

6.1 Lock hand-off
-----------------

``top-fig-lock-vlt`` is the one Verilator test left out. It misses its
snoop-squash target (Known Issues, section 1.1), and a Verilator run that ends
in ``$fatal`` exits before it writes coverage data, so the run would add no
points however fast it were. The run is not slow for any one reason. A run of
40 rounds a mode took 42 s of CPU, 37.5 s with assertions off
(``+verilator+noassert``) and 40 s without the trace, and 10 rounds took
12.4 s, so the time grows in proportion to the rounds and the 640 rounds of
the test take about 11 minutes of CPU before the load of a full run.

``make coverage-lock`` checks that leaving it out loses nothing. It links the
shared Verilator build with a runtime that writes the coverage data before a
failed run exits (``dv/coverage/vlt_stop.cpp``), runs the test with
``+rounds=40`` (``COVERAGE_LOCK_ROUNDS``), and lists every line and branch
point and cover property that this run reaches and the merged data of the last
``make coverage`` does not. It fails on any error other than the missed
target.

It was run against the merged data of six counted tests only
(``top-random2-vlt``, ``top-random4-vlt``, ``top-random-set-vlt``,
``top-litmus-rrb-vlt``, ``top-directed-vlt`` and ``top-fig-wayreads-vlt``),
because the full ``make coverage`` was not run. The 40 rounds took 68 s of CPU
and reached no line or branch point and no cover property that those six did
not, so the left-out test adds nothing to the counted runs.

7 Invariants and proofs
=======================

7.1 Invariant checkers
----------------------

Two bound checkers are compiled into every top-level test. ``grf_top_sva`` is
bound to every ``grf_top`` and checks one unit. ``grf_owner_sva`` is bound to the
testbench and sees every unit, so it checks the rule that spans them. Both
are listed in ``dv/tb/tb.f`` and use only concurrent assertions. They read
the unit-to-unit signals of the microarchitecture specification (section 4),
and in addition the MESI state flops, the SB entries' lines, oldest SSNs and
live bits, and the RRB entries' lines, pointers and slots.

7.1.1 Single writable copy
^^^^^^^^^^^^^^^^^^^^^^^^^^

A unit holds a writable copy of a line in one of four places. The table below
gives the cycle in which each holder starts and the cycle after which it
ends.

==================  ================================================  ================================================
Holder              Starts                                            Ends
==================  ================================================  ================================================
Fill                first fill beat taken (``coh_fill_valid`` with    install of its MSHR (``dp_mpf_done``), or drop
                    ``mshr_fill_ready``) with grant E or M and no     of a prefetch fill (``dp_mpf_drop``)
                    error; the line is that of the read request
Cache way           install write with state E or M                   state write of a snoop or an eviction in m2
                    (``dp_fill_valid``, m3 of the last pass)
Victim in m3        ``dp_vic_valid``                                  the same cycle
Write-back buffer   ``dp_vic_valid``                                  second DAT-out beat of its WriteBack, or
                                                                      ``dp_wbq_cancel_m2`` of a snoop that takes the
                                                                      queued data
==================  ================================================  ================================================

The install ends the fill and starts the cache way at the same clock edge.
An eviction ends the cache way at the end of m2 and the victim is held in m3
and then by the write-back buffer, so ownership passes without a gap and
without a second holder. A snoop ends the copy with its m2 state write. Data
that has left in a snoop response or a WriteBack belongs to the home, which
grants the line to another unit only after it has that data.

A second holder can only appear when some unit gains a copy, that is at an
owned fill beat, an install, or a victim entering the write-back buffer.
``a_single_writer`` therefore checks, in the cycle of every gain, that no
other unit holds the line in any of the four places. Checking at the gains is
the same as checking every cycle. The verdict is registered and reported one
cycle after the gain. ``a_fill_single`` checks that an owned fill
beat finds the line neither writable in the unit's own cache nor in its
write-back buffer. A unit in reset holds nothing.

7.1.2 Stores visible in SSN order
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The rule applies when the active mode (MODE_STAT) was TSO or TSO with the RRB
in the drain's d0 cycle. Let s be the oldest SSN held by a drained SB entry; a
coalesced entry holds several SSNs and is written at once. When the drain
reports a write (``dp_drn_done_ok_d2``), either every SSN before s is complete
(``sb_ssn_any`` is low or ``sb_ssn_oldest`` is not before s), or the drain was
out of order, the mode was TSO with the RRB, and a valid RRB entry of the same
line has a pointer at or after s - 1. In the second case other units see the
line only after that entry is released, which is after every SSN before s is
complete. An AMO or SC that writes the cache in m4
(``atom_amo_new_write``) follows the same rule with its own SSN, taken from
``atom_mp_ssn`` when the maintenance pipe accepted it.

7.1.3 Parked requests
^^^^^^^^^^^^^^^^^^^^^

A request may stay parked in an RRB entry only while the entry's pointer is
unsatisfied. ``a_park_released`` counts the cycles in which an entry holds a
parked snoop or replacement and its pointer is satisfied, and fails when the
count reaches 8, the parked-answer bound of the memory model specification.
``a_parked_answer`` applies the same bound end to end: the response flit of a
parked snoop must leave RSP out at most 7 cycles after the first cycle in
which its entry's pointer is satisfied. The SB reports a write in the cycle
after it, so this is the bound of 8 cycles from the releasing write.

``a_release_reserved`` (``grf_rrb_resv_sva``, bound to ``grf_top`` in every
top-level test) checks the answer reservation of each release of an entry
that holds a parked snoop. Every event that can complete the oldest
incomplete op marks the SSN it completes with ``coh_resv_ok`` of the cycle in
which the event was allowed. For the offer to the maintenance pipe that is
the flag of the cycle before the offer. The events and the SSNs they mark
are listed below.

=====================================================  ===============================
Event                                                  SSN marked
=====================================================  ===============================
In-order drain offer in d0                             oldest SSN of the SB entry
Drop of an SB entry after a fill error                 oldest SSN of the SB entry
Offer of an AMO, LR or SC to the maintenance pipe      SSN of the op
Early failure of an SC                                 SSN of the SC
Device queue taking a device store                     SSN of the store
Leave of the SQ head other than a store's commit       SSN of the head and the next one
=====================================================  ===============================

A mark is cleared when its SSN is allocated again. When a completion first
satisfies an entry's pointer, the SSN named by the report of the cycle before
must carry a mark taken with the flag high. A release after a flush that
moved the pointer back to a complete store has no completion and is counted
by the cover point ``rrb_release_parked_by_flush``.
Each unit checks its own events against the flag: ``a_release_drain_resv``
and ``a_drop_resv`` in grf_sb, ``a_mp_resv``, ``a_device_store_resv`` and
``a_st_open_falls_resv`` in grf_atom, and ``a_leave_resv`` in grf_sq.

7.1.4 Snoops answered once and the load address rule
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``a_snoop_answer_once`` and ``a_snoop_data_once`` accept a snoop response
only for an id that the home has out and that has not been answered, and
data beats only for a response that announced data. ``a_snoop_fresh_id``
checks that the home reuses no id before its answer. The hand-offs of the
snoop proof (7.2.1) are checked as well: the pipe takes each snoop from the
queue once (``a_snoop_taken_once``), parks only a snoop it holds
(``a_snoop_park_held``), gets back from the RRB only a parked snoop
(``a_snoop_release_parked``), passes one m3 result for each snoop it holds,
counted when ``coh_snp_res_ready`` takes it (``a_snoop_result_held``), and a
response follows its m3 result (``a_snoop_rsp_after_result``). The cycle
bounds of the proof are not checked at the top level, where fills, AMOs and
starved channels can lengthen each stage. ``a_load_address_rule``
checks that a load that completes past older stores (``lq_rrb_valid`` with
``rrb_lq_grant``) has a greater line than every undrained SB entry. Older
stores still in the SQ are not covered by this check. ``a_drain_not_cancelled``
checks that every drain reported in d2 was written, which is the property of
section 7.2.4 for the whole unit.

7.1.5 Load data of removed loads
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``a_ld_data_live`` (``grf_top_sva``) keeps for each LQ index the ROB tag given
at allocation and whether its load has issued since. The apply cycle of a
flush clears the issued mark of every index whose tag is at or after the flush
tag, so load data that names such an index from the second cycle after the
flush fails until the index is allocated and issued again (interface
specification, section 3.4). Data for a removed load that arrives after its LQ
index has been allocated and issued again is not told apart by this check.

7.1.6 WriteBacks waiting for a REQ credit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``grf_mshr_sva`` and ``grf_l2_mshr_sva`` check that a snoop check answers
queued exactly until the WriteBack's REQ flit is taken. They also check that
no WriteBack is taken after the check that found it queued, and in the L2
that none is loaded during that check. An offered WriteBack flit must belong
to a LOADED tracker of its line, and no cancel may hit a WriteBack whose flit
has left. The REQ flit stays unchanged until taken, except for the one-cycle
hold or the withdrawal of a WriteBack flit. The cover points
``c_wb_withdrawn`` and ``c_wb_sent_at_check`` of the LSU and ``c_withdraw``
and ``c_sent_at_check`` of the L2 count the withdrawal of a WriteBack flit
and a WriteBack sent in the cycle of its check.

7.1.7 Fences with O in the predecessor set
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``grf_atom_sva`` checks that ``atom_dev_st_open`` is high from the take of
every device store until its write response (``a_st_open_covers``), and
falls only in a cycle after one with ``coh_resv_ok`` high
(``a_st_open_falls_resv``). It also checks that the flag is low once every
device store is answered and the reservation held (``a_st_open_falls``).

``grf_sq_sva`` checks three rules of a fence with O in its predecessor set.
Such a fence leaves the SQ head only while the flag is low
(``a_fence_o_stays``). It is reported as the oldest incomplete op while held
(``a_fence_o_incomplete``). It is reported with the atomics while it is in the
SQ (``a_fence_o_with_atomics``).

``grf_lq_sva`` follows each such fence with R or I in its successor set. It
fails a load behind the fence that completes before the fence's SSN is
complete, unless the load completes through the RRB after the fence has left
the SQ (``a_fence_o_holds_load``).

7.1.8 Checkers against planted bugs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each invariant was shown to fire on a planted bug, applied to a copy by
``make mutants``. The assertion column names the checker whose failure was
read in the test log. The rows are in ``dv/mutants/mutants.tsv`` and the results
below are from ``make mutants MUTANT_UNITS="dpipe sb rrb"``.

=====  ==========================================  ================  ========================  ======
Row    Planted bug                                 Test              Assertion                 Result
=====  ==========================================  ================  ========================  ======
m31    a SnpUnique or eviction leaves the way in   test-top-random2  a_single_writer           killed
       E instead of I
m32    the SB drain sees no older live entry, so   test-top-random2  a_drain_ssn_order         killed
       any owned entry drains
m33    an RRB entry with a parked snoop is never   test-top-random4  a_park_released,          killed
       released                                                      a_parked_answer
m34    a parked snoop also continues down the      test-top-random4  a_snoop_result_held,      killed
       maintenance pipe                                              a_snoop_answer_once
m35    an AMO, LR or SC goes to the maintenance    test-top-random2  a_amo_ssn_order           killed
       pipe in TSO with older stores incomplete
=====  ==========================================  ================  ========================  ======

The SB's own checker also fires on m32, the RRB's own checker on m33, the
agent's own checker on m34 and the atomic unit's own checker on m35.
``make mutants MUTANT_UNITS="dpipe sb rrb atom"`` ran the 17 rows of those
units in 9 min 30 s with two jobs, and every row was killed. The once task of the
snoop proof fails at step 6, in 12 s, when the m34 change is applied to its
copy of ``grf_dpipe_mp``.

7.1.9 Drawn faults
^^^^^^^^^^^^^^^^^^

The other rows of ``dv/mutants/mutants.tsv`` are one-line faults on lines drawn
with ``shuf`` by ``dv/mutants/draw.py``, which gives each line a fault from a
fixed list of operators, chosen by the seed. Thirty drawn rows must be live,
spread across the units and half in control logic. Rows below the table's
header and below a ``# draw seed`` line are drawn, and rows below any other
comment are planted by hand, as m31 to m35 are. A row whose line is gone, or
whose mutant does not build, is replaced by a ``# retired`` comment
(``draw.py --retire``).

A later draw (``make mutants-draw MUTANT_SEED=N``) counts the live drawn rows
and draws only the lines needed to bring them back to 30. It needs a seed of
its own, takes at least one line from ``MUTANT_DRAW_FILES`` (the release group
logic of ``rtl/rrb`` and ``rtl/sb/grf_sb_drain.v``), gives each row to a unit
with the fewest live rows and keeps half of the drawn rows in control logic.
The draw for release 1.0, with seed 20261221 on the final RTL, found 29 live
drawn rows (14 in control logic) and wrote one row, m36, on
``rtl/sb/grf_sb_drain.v`` line 212 (control, ``bitand_to_or``), so that 30
drawn rows are live and 15 of them are in control logic. The table was
committed before the row was run. The timing work and the answer reservation
then removed the lines of m12, m26 and m27, which were retired. A draw with
seed 20261222 found 27 live drawn rows (13 in control logic) and wrote m37
(``rtl/rrb/grf_rrb.v`` line 301, control, ``invert_condition``), m38
(``rtl/pf/grf_pf.v`` line 148, control, ``invert_condition``) and m39
(``rtl/pf/grf_pf.v`` line 250, datapath, ``stuck_at_0``), so that 30 drawn
rows are live again and 15 of them are in control logic. The table was
committed before the three rows were run. The answer queues of
``grf_coh_rsp`` then became instances of ``grf_fifo``, which removed the
line of m11. A draw with seed 20261223 found 29 live drawn rows (14 in
control logic) and wrote m40 (``rtl/sb/grf_sb_drain.v`` line 255, control,
``bitand_to_or``), so that 30 drawn rows are live and 15 of them are in
control logic. The draw prints the rows and writes them, under a ``# draw seed N`` line, only with
``MUTANT_WRITE=1``. ``make mutants`` reports a row whose line is gone as
retired, neither killed nor survived, and such a row does not fail the target.

7.1.10 Drawn faults of the L2 units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The seven L2 units share ``rtl/l2/`` and are named by their files in
``dv/mutants/table.py``. ``grf_l2_arb`` serves both grf_l2_up and grf_l2_coh
and ``grf_l2_top`` only connects the units, so neither gives rows. The rows
of grf_l2_pipe run ``test-l2_chk``, whose testbench holds the pipe, and the
others run the unit's own simulator target. A later draw counts only the
live drawn rows of the units it draws from, so the L2 units keep a count of
their own (14) beside the 30 of the LSU units. The draw with seed 20261224
(``make mutants-draw MUTANT_SEED=20261224 MUTANT_COUNT=14
MUTANT_DRAW_UNITS="l2_pipe l2_chk l2_up l2_coh l2_data l2_mshr l2_regs"
MUTANT_DRAW_FILES= MUTANT_WRITE=1``) wrote two rows per unit, seven of them in
control logic, and the table was committed before any row was run.

The results of ``make mutants MUTANT_UNITS="l2_pipe l2_chk l2_up l2_coh
l2_data l2_mshr l2_regs" MUTANT_JOBS=2`` are listed below. The failure column
gives the first check that failed in the test log.

=====  ==========================================  ============  ===========================================  ======
Row    Planted bug                                 Test          Failure                                      Result
=====  ==========================================  ============  ===========================================  ======
m41    a stray answer beat is not reported         test-l2_up    no protocol error for the beat's id          killed
m42    a WriteBack tracker counts as done in       test-l2_mshr  WriteBack loaded for a free tracker          killed
       every state but DONE
m43    a parked entry records set 0                test-l2_chk   miss way of a read differs                   killed
m44    a parked snoop completes in every state     test-l2_coh   completion pass of an entry differs          killed
       but DONE
m45    APB reads return zero, writes return data   test-l2_regs  ID register reads zero                       killed
m46    the entry request class never asks for      test-l2_chk   traffic does not drain (cycle watchdog)      killed
       the pipe
m47    every data access goes to group 0           test-l2_data  ``grf_l2_data_sva``, access not announced    killed
m48    an LSU snoop id never opens                 test-l2_up    answer not reported after its flit           killed
m49    a parked entry records way 0                test-l2_chk   miss way of a read differs                   killed
m50    home RSP credits are subtracted on return   test-l2_coh   cycle watchdog                               killed
m51    a miss tag carries ones above the index     test-l2_chk   fill tag differs                             killed
m52    a WriteBack claim holds reads of its line   test-l2_mshr  read sent behind a WriteBack                 killed
       on tracker 0
m53    a data group's idle count counts down       test-l2_data  ``grf_l2_data_sva``, idle count past 16      killed
m54    events are never counted                    test-l2_regs  counter reads zero                           killed
=====  ==========================================  ============  ===========================================  ======

m41 and m52 survived the first run and are killed by tests added for them.
The up testbench sends an answer beat for a snoop id that has no snoop out,
after the random traffic so that the traffic keeps its schedule. The MSHR
testbench has a phase in which a miss pass gives a dirty victim on the line
of a read that waits at a slow REQ port. The claim holds a read only from
the cycle after its pass, so the testbench keeps the full REQ flop in the
claiming cycle. The pipe holds a read of a line that is a victim, so this
stimulus goes beyond what grf_l2_pipe sends. The L2 rows have no waiver.

7.2 Proofs
----------

The proofs run in ``make formal`` with SymbiYosys, at small sizes set with
the ``_CFG`` defines: a four-entry SB and snoop queue, two RRB entries, two
sets of two ways and release groups of one entry (``GRF_RRB_GROUP_CFG=1``).
With groups of one, the two RRB entries can be alive in two release groups
behind an open boundary. The RRB's line-match matrix has rows for four SB
entries in the RRB proof and for two in the snoop path proof (section
7.2.3). The agent proof also runs with a two-entry snoop queue. The four
properties of the requirements and the proofs that cover them are listed
below.

========================================  ======================================  ==============  ===================
Property                                  Proof (file, task)                      Engine          Depth
========================================  ======================================  ==============  ===================
Out-of-order drains keep the address      ``dv/formal/sb/sb.sby``, prove          smtbmc          unbounded,
rule                                                                              bitwuzla        k-induction 4
Every snoop answered exactly once,        ``dv/formal/snoop/snoop.sby``, once     smtbmc          bounded, 16 cycles
across grf_coh, grf_dpipe_mp, grf_rrb                                             bitwuzla
Every snoop answered exactly once, the    ``dv/formal/coh/coh.sby``, prove and    smtbmc          unbounded,
agent alone                               prove2                                  bitwuzla        k-induction 4
Parked request leaves the RRB within the  ``dv/formal/rrb/rrb.sby``, prove        abc pdr         unbounded
bound once its pointer is satisfied
Parked snoop answered within 8 cycles of  ``dv/formal/snoop/snoop.sby``, park     smtbmc          bounded, 20 cycles
the releasing write, two release groups                                           bitwuzla
alive
Each store drains exactly once            ``dv/formal/sb/sb.sby``, prove          smtbmc          unbounded,
                                                                                  bitwuzla        k-induction 4
A drain in d1 passes its state check      ``dv/formal/sb/sb.sby``, prove          smtbmc          unbounded,
(rule P-3)                                                                        bitwuzla        k-induction 4
========================================  ======================================  ==============  ===================

The other tasks check the same properties more shallowly or show that their
cases are reached. They are listed below.

=============================  ==============  ==================
Task                           Engine          Depth
=============================  ==============  ==================
``coh.sby`` cover              smtbmc          24 cycles
                               bitwuzla
``rrb.sby`` bmc                smtbmc yices    bounded, 20 cycles
``rrb.sby`` cover              smtbmc yices    24 cycles
``sb.sby`` cover               smtbmc          16 cycles
                               bitwuzla
``snoop.sby`` cover            smtbmc          16 cycles
                               bitwuzla
=============================  ==============  ==================

Every cover point of the cover tasks was reached:
10 of the RRB, 12 of the SB and 6 of the snoop path, and 8 of the agent.
The agent's deepest point, a plain answer that leaves after ``RSP_BOUND -
3`` free credit cycles, is reached in step 18. The point as first written,
``RSP_BOUND - 1`` for the earlier bound of 5 plus the MSHR count, was not
reached through step 23 of a search to 32 steps, and ``RSP_BOUND - 2`` was
reached only in step 22, with each step from step 20 on taking the solver
several minutes. The point was therefore moved three below the bound when
the answer reservation set the bound to 9 (known issues). A cover task keeps each
trace as a witness file and a Verilog testbench (``trace*.yw`` and
``trace*_tb.v`` under ``engine_0``) and writes no VCD.

Each proof has a make target of its own, listed below.

=========================  ===========================================================
Target                     Tasks
=========================  ===========================================================
make formal-coh            ``coh.sby`` prove, prove2 and cover
make formal-rrb            ``rrb.sby`` bmc, prove and cover
make formal-sb             ``sb.sby`` prove and cover
make formal-snoop          ``snoop.sby`` once, park and cover
make formal-snoop-park     ``snoop.sby`` park alone
=========================  ===========================================================

``make formal`` runs every task of every proof as a make job of its own, so
that under ``make -j`` the tasks run side by side, each under a wall-clock
limit. The limit is ``FORMAL_LIMIT`` (1500 s) unless the proof's
``formal.mk`` sets ``FORMAL_LIMIT_PROOF.TASK``, and a task that runs out of
time fails. Every limit is at least three times the longest time measured
for its task on the shared machine. The script of the snoop path proof
optimises the netlist fully (``opt -full``, ``wreduce`` and ``opt_dff
-sat``) before the solver, which took the park task from 625 s to 456 s
alone at a load average of about 17.

The times of each task are listed below in wall-clock seconds. The first
column is from ``make formal``, two tasks at a time, on the eight-core
machine at a load average of 12 to 24 from other work. The others are from
the proofs of ``bash .ci/run`` on a clean clone, held to two cores
(``taskset -c 0,1``) and on all eight, at the load given in section 8.
smtbmc runs the base case and the induction step of a prove task side by
side, so a task can take more CPU time than wall-clock time.

====================  ===========  ===========  ===========  ======
Task                  make formal  CI, 2 cores  CI, 8 cores  Limit
====================  ===========  ===========  ===========  ======
TASKTABLE
====================  ===========  ===========  ===========  ======

The address rule is proved for drains only. For a load that completes past
older stores it is checked in simulation by ``a_load_address_rule`` against
the SB's entries, and older stores still in the SQ are not covered by a proof.
The RRB proof bounds the time from a satisfied pointer to the hand-back at
five cycles with two entries, assuming that the pipe takes a released snoop
at least every other cycle.

7.2.1 Snoop path proof
^^^^^^^^^^^^^^^^^^^^^^

The harness ``grf_snoop_formal`` instantiates ``grf_coh``, the maintenance
pipe ``grf_dpipe_mp`` and ``grf_rrb`` with a four-entry snoop queue, two RRB
entries in release groups of one and two sets of two ways, and connects them
as ``grf_top`` does. The
tag macro and the MESI and PLRU flops are replaced by free inputs, so every
lookup may return any tag row and any state. The store pipe is replaced by a
model that takes a drain in d0 unless a snoop holds its line or has it in m1
or m2, asks the RRB for an entry when the drain is out of order, and writes
in d1 when a free input says that the state check passes. Fills, AMOs,
prefetches, ownership probes and the LR hold are tied off. The snoop ids are
limited to four and the snoop lines to two, one in each set.

The environment keeps the rules of the interface specification that the
snoop path depends on. They are listed below.

* The home sends a snoop only with an SNP credit, with an id that is not
  out, and to a line that has no snoop out.
* The home returns each RSP-out and DAT-out credit one cycle after the flit,
  and may return a credit it holds earlier, but never one it does not hold.
  CompAck is held until it is sent.
* The oldest incomplete SSN only moves forward, by at most three a cycle. A
  flush keeps every complete store.
* An SB or LQ request to the RRB names a pointer at or after the oldest
  incomplete SSN and within the SSN window, since it is made only past an
  incomplete store.
* A load makes no RRB entry for a line under a snoop in m1 or m2.
* The SB marks a boundary only with the open group full, in the d0 slot of a
  drain that would pass an older incomplete store, after every RRB pointer
  and after every open boundary. The boundary takes the drain's pointer plus
  one as its SSN.
* A boundary drains only in order, as the oldest incomplete store, one at a
  time and while ``rrb_rel_pending`` is low. The oldest incomplete SSN never
  passes an open boundary before its write, and no flush removes one, nor
  a boundary marked in the flush cycle.

The properties of each task are listed below.

==========  ========================================================================
Task        Properties
==========  ========================================================================
once        The queue hands each snoop to the pipe once. The pipe parks a snoop or
            gives its m3 result only while it holds it, and the RRB hands back only
            a parked snoop. Each RSP-out response and each DAT-out beat answers a
            snoop that is out, after its m3 result, once. A snoop taken by the pipe
            parks or reaches m3 within 8 cycles, and its response leaves within 8
            cycles of m3.
park        The response of a parked snoop leaves at most 8 cycles after the drain
            write that satisfies its entry's pointer.
once, park  No request older than the youngest open boundary is granted, and every
            pointer of the open group is at or after it (section 7.2.2).
cover       A snoop parks, a parked snoop is answered after its pointer is
            satisfied, an I_D response leaves, both RRB entries hold a parked
            snoop, the two entries are in two release groups with a parked snoop
            in each, and a parked snoop is answered after that. The task runs in
            the environment of park, which allows fewer runs than that of once.
==========  ========================================================================

Together with the agent proof, which shows that a queued snoop reaches the
pipe within its bound, and the RRB proof, which shows that a parked snoop is
handed back once its pointer is satisfied, every stage of the path is covered.
The once task is bounded at 16 cycles from reset, so it shows no loss or
repetition within that depth and is not a proof for longer runs.

The park task lets the oldest-SSN report move only in the cycle after a
drain's write, as the SB reports it, so its count starts one cycle after the
releasing write and a response may leave at most 7 cycles after the first
satisfied cycle. The store pipe stand-in keeps rule P-6 of the protocol models
as the store pipe does, by holding a drain in d0 on the RRB's
``rrb_rel_drn_hit``, which is set while a released snoop of the drain's line
is still to be handed out. The RRB reads it from its line-match matrix, whose
rows the harness writes for two SB entries that hold the two lines. With the
rule taken out of a copy of the harness the task fails at step 14. A released
snoop is offered to m0 while a retried snoop holds the pipe, and an in-order
drain to its line enters d0 in that cycle and in the next, when the snoop is
granted. The snoop meets the second drain in m1 and goes round the pipe again,
so its response leaves past the bound. The task passes to depth 20
(``make formal-snoop-park``). The proof covers the
RRB's form of the rule, and the store pipe's use of it is checked in
simulation by ``a_drain_not_under_release`` and ``a_release_no_retry``.
``a_parked_answer`` did not fire in test-top-random4 or test-top-litmus-rrb.

7.2.2 Release groups
^^^^^^^^^^^^^^^^^^^^

The RRB and snoop path proofs share the environment
``dv/formal/common/grf_formal_env.sv``, which models the SB's open
boundaries. It keeps at most two open boundaries, the oldest first, takes a
new one from each mark and drops the oldest at its write. It drives
``sb_bound_valid`` and ``sb_bound_ssn`` as the SB does, from the cycle after
the mark of the youngest boundary to the cycle after its write. In the RRB
proof the writes are a free input, and in the snoop path proof they are the
boundary drains of the store pipe stand-in. The SB proof asserts the mark,
the in-order drain of a boundary and the oldest-SSN report that the
environment assumes. The limit of two open boundaries and one boundary drain
in flight at a time are assumed only. The rule that no flush removes a
boundary, open or marked in the flush cycle, and the rule that a request's
pointer lies at or after the oldest incomplete SSN and within the SSN window
are assumed in the proofs and checked in simulation by ``a_flush_keeps_bound``,
``a_flush_keeps_mark`` and ``a_request_in_window`` in the RRB's checker.

The flush rule is written as "at or after the boundary". Written as "not
before the boundary", it let through a flush point exactly half the SSN range
behind it, which is before the boundary in neither order. The park task then
failed at step 16: the flush pulled the pointer of the younger group back
past the older boundary to a complete SSN, both groups were released in the
same cycle, and the second released answer found the single release buffer
of ``grf_coh`` still full. Without the window rule the task failed at step
18: an out-of-order drain's pointer lay after the youngest boundary and more
than half the SSN range after the oldest incomplete SSN, and so was also
before it and released at once. Neither case can occur in the design, where a
flush removes only uncommitted ops and every live SSN lies within the window.

The properties of the release-group rules of the memory model specification
(section 3.5) are listed below.

============================================================  ======================================
Property                                                      Proof
============================================================  ======================================
No SB or LQ request whose pointer is before the youngest      ``rrb.sby`` prove, ``snoop.sby`` once
open boundary is granted (rule 4, DR-25)                      and park
Every pointer of the open group is at or after the youngest   ``rrb.sby`` prove, ``snoop.sby`` once
open boundary                                                 and park
A boundary is marked with the open group full, in place of    ``sb.sby`` prove
a drain and after every RRB pointer (rule 2)
A boundary drains only as the oldest store and while          ``sb.sby`` prove
``rrb_rel_pending`` is low (rule 3)
Nothing older than the youngest open boundary drains out of   ``sb.sby`` prove
order (rule 4)
The oldest incomplete SSN stays at or before the youngest     ``sb.sby`` prove
open boundary until it is written or dropped
Two release groups alive, with a parked snoop in each         ``rrb.sby`` cover, ``snoop.sby`` cover
(cover)
============================================================  ======================================

At two entries the parked-answer proof cannot show a breach of rule 4. A
group of two may release two requests with one write, so two releases at
once are within the bound, and the failing case of DR-25 needs three parked
snoops. Rules 3 and 4 are therefore proved by their own assertions,
and their effect on the bound with sixteen entries is checked in simulation
by ``a_one_group_released`` and the PARK_WORST target. Two planted bugs were
applied to copies of the RTL. With the RRB granting every SB request
regardless of the open boundary, the bmc task of ``rrb.sby`` fails at step 4
on the grant assertion. With the SB draining a boundary while
``rrb_rel_pending`` is high, the induction of the prove task of ``sb.sby``
fails on the in-order assertion. Its base case, 4 cycles deep, is too short
to reach a boundary, so the task ends undecided, which ``make formal``
counts as a failure.

The same properties are written as concurrent assertions for simulation.
``a_bound_sb``, ``a_bound_lq`` and ``a_one_group_released`` are in the RRB's
checker, ``a_boundary_mark``, ``a_boundary_drain``, ``a_bound_entry`` and
``a_bound_in_order`` in the SB's checker, and ``a_bound_open_group``,
``a_boundary_after_ptrs`` and ``a_bound_report`` in the checkers of
``dv/sva/grf_formal_props_sva.sv``, bound to ``grf_rrb`` and ``grf_sb``. That
file is not yet in the testbench's file list (known issues).

7.2.3 Line-match matrix
^^^^^^^^^^^^^^^^^^^^^^^

The RRB grants an SB drain and holds it under rule P-6 from its registered
matrix of SB entries by RRB entries, so the proofs check the matrix against
the lines it stands for. In the RRB proof a stand-in of four SB entries
keeps the line of each allocation and computes the same-line vectors as the
SB does. A drain is of an entry allocated at least two cycles before, and
the SB and the LQ offer no request to the line of a snoop in m1. The lines
are drawn from 32, sixteen in each set. The RRB only compares lines and
reads their set bits, and at most nine lines are held at once, so every
pattern of equal and differing lines is reached. With full-width lines,
before the row checks below were added, the prove task was still undecided
on the drain's row after four minutes and was stopped. The SB proof asserts
each rule that the stand-in assumes of the SB. The LQ's hold on the line of
a snoop is assumed and not proved. The properties are listed below.

============================================================  ======================
Property                                                      Proof
============================================================  ======================
The drain's row names the valid RRB entries of its line and   ``rrb.sby`` prove
no others
``rrb_rel_drn_hit`` is set when, and only when, a released    ``rrb.sby`` prove
entry with a parked snoop has the drain's line (rule P-6)
Every written row, and the same-line vector of an entry made  ``rrb.sby`` prove
in the last cycle, agrees with the lines
The drain's same-line vector names the live SB entries of     ``sb.sby`` prove
its line
An SB entry holds the line sent with its allocation and does  ``sb.sby`` prove
not drain in the cycle after it
No drain is offered to the line of a snoop in m1 or m2        ``sb.sby`` prove
A drain held by ``rrb_rel_drn_hit``, and a granted drain      ``rrb.sby`` cover
whose row names a valid entry (cover)
============================================================  ======================

7.2.4 Drain state check
^^^^^^^^^^^^^^^^^^^^^^^

Rule P-3 of the protocol models lets a snoop in m1 count a drain of its line
in d1 only if the drain passes its state check. In this design no drain
fails that check, so the rule never applies. The SB proof shows it for one
line chosen freely at reset (``watch_line``), and so for every line. The
harness follows the cache's hold on that line (``watch_owned`` and
``watch_way``) and assumes of the rest of the unit what the specification
states. The assumptions are listed below.

* The hold lasts, in its way, until a loss of the line in m2
  (``dp_lost_valid``), which takes effect at the end of its cycle. A fill of
  the line with grant M or E holds it from the next cycle.
* The SQ's commit hint says M or E only for a held line and names its way. A
  probe result says so only for a held line, or after a loss of the line
  while the probe was out.
* A loss in m2 comes from a snoop of the line or from a fill pass that may
  choose a victim, in m1 a cycle earlier. While such a fill pass is in m1 the
  store pipe takes no drain, because the pass holds every bank in m2.

The property and the invariants that make it inductive are listed below.

===============================================================  ==========================
Property                                                         Proof
===============================================================  ==========================
A drain of the line in d1 finds it held in the hinted way, with  ``sb.sby`` prove
no loss of it in m2 in that cycle
Every SB entry of the line whose hint says M or E names the way  ``sb.sby`` prove
that holds it
A probe out across a loss of the line is marked stale in the SB  ``sb.sby`` prove
A drain of the line reaches d1 out of order, and the line is     ``sb.sby`` cover
lost while an entry of it holds an owned hint (cover)
===============================================================  ==========================

The SB keeps its share by offering a drain only from an owned hint, by
re-reading that hint in the offer cycle, and by holding the offer while a
loss of the line (``dp_lost_valid``) or a snoop of it in m1 or m2 is seen.
The maintenance pipe's share, that no loss of a drain's line reaches m2 in
the drain's d1, is checked in simulation by ``a_drain_line_kept`` in the
checker bound to ``grf_dpipe``. The SQ's hint is not proved. With no cancel
by the state check, no drain is cancelled behind one either, and
``a_drain_not_cancelled`` in ``grf_top_sva`` checks both in every top-level
test. The cancel path of the store pipe (``dp_drn_done_lost_d2``) stays in
the RTL as a guard. Only the unit test of ``grf_dpipe`` reaches it, because
its SB model may offer a drain from a stale hint.

A planted bug was applied to a copy of ``grf_sb_drain.v``, in which the SB no
longer holds an offer on a loss of its line in the same cycle. The induction
step of the prove task then fails on the d1 assertion, while its 4-cycle base
case passes, so the task ends undecided, which ``make formal`` counts as a
failure.

8 Status
========

Every test runs against ``grf_top``. The failing tests and their causes are
listed in the known issues.

Random initial state is run only in the Verilator build. The simulator's own
option for it needs a hook in the tool make include.

The final tree was checked by ``bash .ci/run`` on a clean clone, which runs
``make lint test elab mutants coverage formal``. In that run
``make test`` passed 265 tests, with top-fig-lock, top-rrb-p3 and
top-rrb-p3-vlt failing for their listed reasons alone (known issues, section
1.1). ``make mutants`` killed 47 rows and left the two waived survivors m23
and m30, and every proof task passed. The protocol models (``make model``),
synthesis (``make synth-top``) and the layout, equivalence and gate-level runs
are outside CI. Synthesis, layout, equivalence and the gate-level runs of
``grf_top`` were made on the RTL that ships, and ``make synth-l2`` on the
RTL of ``grf_l2_top`` in the tree. ``make model`` ran the three protocol
models and they passed.

The coverage measured by ``make coverage`` in that run is listed below. It
covered every unit test in Verilator and every top-level test of sections 3
and 9.7 in the Verilator builds except top-fig-lock-vlt (section 6.1).
top-rrb-p3-vlt failed as known and left no data.

============================  ===========  =======================
Figure                        Goal         Measured
============================  ===========  =======================
Line points of ``rtl/``       >= 90 %      99.5 % (1158 of 1164)
Branch points of ``rtl/``     >= 90 %      99.4 % (2030 of 2042)
Cover points of section 4     all hit      47 of 47 hit
============================  ===========  =======================

Verilator places line points only in procedural blocks, so continuous
assignments are not counted, and toggle coverage is not measured.

9 Private L2
============

The tests of this section are for configuration 1 (Griffin-L2
specification). The unit tests of sections 9.3 to 9.6 and the testbench of
``grf_l2_top`` (section 9.7) check the L2 at its own ports. The cluster
testbench and its tests (sections 9.1 and 9.2) check the LSU and the L2
together. They are written, but ``grf_cluster`` is not in the tree, so none
of them has run, and they are listed in the known issues until they do.

9.1 Cluster testbench
---------------------

The cluster testbench ``tb_grf_cluster`` (``dv/cltb``) places two or four
instances of ``grf_cluster`` on one clock where the testbench of section 1
places ``grf_top``. It includes the classes, probes and port checker of
``dv/tb`` and uses them unchanged: the core, DTLB, AXI device and APB
models, the home model, the trace writer and ``tb_grf_port_check``. The home
side of each cluster (``l2_*`` and ``home_*``) is connected to the coherence
signals of the instance's port bundle, so the home model plays the home of
the L2 exactly as it plays the home of a unit. A second bundle carries the
L2's APB port and ``l2_irq``, with an APB master of its own. ``+units=N``
and ``+define+TB_NCORES=4`` work as in section 1, and every test sequence of
section 3 runs on the clusters by its name.

The environment ``tb_cl_tests`` extends the test classes of section 3. Its
home model differs from that of section 1 in the points listed below.

=====================================  ===========================================================
Point                                  Cluster home
=====================================  ===========================================================
CompAck bound                          GRF_L2_COMPACK_BOUND (256) cycles with credits after the
                                       second fill beat
Reservation in the CompAck count       min(P, GRF_RRB_GROUP) RSP-out credits, where P counts the
                                       marked snoops seen at ``up_snp_*`` whose answer has not
                                       reached ``l2_rsp_*``
Snoop answer and SNP credit return     no bound, because the specification gives none for the
                                       L2; the 20,000-cycle watchdog holds, and the worst wait is
                                       reported
Parked home snoop                      a home snoop that the L2 has sent to the LSU marked
=====================================  ===========================================================

Directed tests place lines by L2 set. The colour of a physical page is
PA[15:12], so the L2 set of a line is its colour and its L1 set. The plusarg
``+l2_colors=N`` maps the pages of a random program to N colours, which
crowds the L2 sets behind each L1 set, so that the L2 evicts, recalls and
meets pinned ways.

The checkers are listed below. Each is bound into every instance of the
block named.

=========================================  =============  ====================================================
Checker                                    Bound into     Checks
=========================================  =============  ====================================================
``tb_grf_port_check``                      testbench      section 2, on the core, AXI, APB and home-side
                                                          ports of the cluster
``tb_l2_port_check`` (``tb_cl_l2_ports``)  grf_l2_top     the port rules of section 9.7, on both sides
``tb_cl_link_check``                       grf_l2_top     the rules of the next table, from the L2's ports
``tb_cl_park_probe``                       grf_top        parked snoops and the write that releases each
``tb_cl_data_mark``, ``tb_cl_ram_probe``   grf_l2_data,   reads of the L2 data macros
                                           grf_ram_sp
``tb_rrb_probe``, ``tb_fig_probe`` and     grf_top and    as in section 1
the unit checkers of ``dv/sva``            the units
=========================================  =============  ====================================================

``grf_owner_sva`` is left out, because it reaches into the hierarchy of
``tb_grf_top``. The home model checks the single writable copy across the
clusters. The rules of ``tb_cl_link_check`` are listed below. Every failure
is also counted into the test's result.

=====================================  ===========================================================
Rule                                   Check
=====================================  ===========================================================
Home's guarantees toward the LSU       no second snoop or recall of a line before the first is
                                       answered, none while a fill of the line waits for the
                                       LSU's CompAck, snoop ids reused only after their answer,
                                       WbAck only after the WriteBack's REQ and both beats
Credits                                no LSU flit on RSP or DAT, and no L2 flit on RSP out,
                                       without a credit
Entry requests                         one open at a time, answered for its own index; an index
                                       asked for again only after its free, or as the upgrade of
                                       its load entry; a free only of a granted index, and not
                                       before the answer of the snoop parked in the entry
C-1                                    no grant for a line while a fill of it to the LSU waits
                                       for the LSU's CompAck
C-3                                    no WriteBack from the LSU of a line whose entry is asked
                                       for, or granted and not yet released as
                                       ``tb_cl_park_probe`` follows it, and no read of it other
                                       than a ReadUnique on a load entry
Marks and C-4                          a marked snoop names an entry granted for its line before
                                       the cycle in which it reaches ``up_snp_*``, as a store
                                       entry for a SnpShared, and a home snoop of the line is open
Recalls                                no recall of a line that an entry pins
Forward and C-5                        the LSU's answer to a marked snoop is at ``l2_rsp_*`` in
                                       the next cycle with the home's id and the response of the
                                       specification, section 5.3; one answered "data in
                                       WriteBack" reaches the home later, with data
Reservation                            an RSP-out flit that answers no marked snoop leaves at
                                       least min(P, GRF_RRB_GROUP) credits
LSU bounds                             an unmarked snoop or recall answered within
                                       GRF_L2_LSU_ANSWER_BOUND (128), and a fill acknowledged
                                       within GRF_COMPACK_BOUND (128), cycles in which the LSU
                                       holds a DAT credit and an RSP credit above its reservation
                                       (read from ``tb_rrb_probe``)
Parked-answer bound                    section 9.1.1
End of test                            once the home is idle: no entry request, snoop, WriteBack,
                                       answer to forward, read or park left open
=====================================  ===========================================================

9.1.1 Parked-answer bound
^^^^^^^^^^^^^^^^^^^^^^^^^

The bound is checked in every cluster test, for every snoop that the LSU
parks. It is counted from the cycle W in which the last older store of the
snoop's entry is written, to the cycle in which the answer flit is at
``l2_rsp_*`` (at most GRF_PARK_ANSWER_BOUND, 8) and to the cycle in which it
is at ``lsu_rsp_*`` (the LSU's share, at most GRF_L2_LSU_PARK_SHARE, 7). No
counter of either block is read. A cycle is the one that ends at the rising
edge where the event is sampled, and the events are taken as listed below.

=====================================  ===========================================================
Event                                  Taken as
=====================================  ===========================================================
Entry and its pointer                  ``sb_rrb_valid_d0`` with ``rrb_sb_grant_d0``, or
                                       ``lq_rrb_valid`` with ``rrb_lq_grant``, with the line and
                                       pointer (microarchitecture, sections 4.6 and 4.7); a grant
                                       to a live entry moves its pointer to the younger, and
                                       ``sq_flush_valid`` moves a pointer after ``sq_flush_ssn``
                                       back to it
Park                                   ``dp_park_valid_m1``, with ``dp_park_snp_id_m1`` and
                                       ``dp_snp_line_m1``
Cycle W                                the cycle before the first cycle in which the entry's
                                       pointer is satisfied by ``sb_ssn_oldest`` and
                                       ``sb_ssn_any`` (microarchitecture, section 4.8), because a
                                       store written in d1 is reported complete in d2
Answer at the LSU's port               ``lsu_rsp_valid`` with GRF_RSP_SNPRESP and the park's id
Answer at the home port                ``l2_rsp_valid`` with GRF_RSP_SNPRESP and the id of the
                                       home snoop of the line that the L2 sent to the LSU marked
=====================================  ===========================================================

The signals of the first three rows are those of release 1.0. A park for
which no granted entry is known, or an answer before the pointer of its
entry is satisfied, fails the test, so a change of their meaning in
configuration 1 shows at the first park. The worst figures of both counts
are printed as ``FIGURE park_answer_at_l2_rsp`` and
``FIGURE park_answer_lsu_share`` at the end of every test, and PARK_WORST of
every LSU must stay at most 7 as well.

9.2 Cluster tests
-----------------

Each test is a make target (``make test-cl-NAME``) in the simulator, with a
fixed seed, followed by the reference model on its trace, as in section 3.
Each also runs in a Verilator build of four clusters as
``test-cl-NAME-vlt``, with the plumbing of section 3. The tests are in
``CL_TESTS`` of ``dv/cltb/cltb.mk`` and not in TESTS, because
``grf_cluster`` is not in the tree. ``CL_RTL`` names the file list of the
cluster (``rtl/cluster.f``), and a test fails when the list is missing.
``make cltb-lint`` compiles the testbench with slang for two and four
clusters, and ``make cltb-build`` elaborates it in the simulator. The tests
are listed below.

===================================  ========  ================================================================
Target                               Clusters  Test
===================================  ========  ================================================================
cl-litmus-tso                        4         Every litmus test, 20 iterations, TSO with in-order drain
cl-litmus-rrb                        4         The same in TSO with the RRB
cl-litmus-rvwmo                      4         The same in RVWMO
cl-litmus2-tso, -rrb, -rvwmo         2         Every litmus test of two threads in each mode
cl-smoke                             1         Random run on one L1 set and two L2 sets: hits, misses,
                                               write-backs, victims and recalls, TSO
cl-random2                           2         Random run with device accesses, flushes and home snoops
cl-random4                           4         Random run with MODE writes between the TSO modes
cl-random4-wmo                       4         Random run in RVWMO with MODE writes among all three modes
cl-random-set                        2         Random run in TSO with the RRB, every line in one L2 set
cl-reset                             2         The sequence of top-reset, with an L2 register read in the
                                               first cycle after every reset and the L2's reset values
cl-fill-err, -rrb, -wmo              2         Fill errors in each mode; FILL_ERR, ERR_ADDR and ``l2_irq``
                                               of the L2, and the error on both beats of every LSU fill
cl-backpressure                      2         Each home channel starved in turn, then all, which withholds
                                               the credits of each
cl-regs                              1         L2 reset values, access types, PSLVERR, and every event
                                               counter against the events at the L2's ports
cl-ent-refuse                        1         ENABLE.GRANT clear: every request refused, the store drains
                                               in order, the fenced load waits, RRB_FULL counts; then set
cl-rrb-snp-load                      2         top-rrb-snp-load: a downgrade against a load-only entry,
                                               then an invalidation
cl-rrb-pin7                          2         top-rrb-pin7: seven pinned ways in an L1 set
cl-pin7                              2         Seven pinned ways in an L2 set: no request for the eighth, and
                                               a miss into the set served while the pins hold
cl-rrb-full                          2         top-rrb-full: a full RRB falls back to in-order drain
cl-rrb-atomic-parked                 2         top-rrb-atomic-parked: AMO, then LR and SC, on a line with a
                                               parked snoop
cl-rrb-flush-parked                  2         top-rrb-flush-parked: a flush while a snoop is parked
cl-dr32                              2         DR-32: SnpShared of A and the release of B's read swept over
                                               32 cycles across the write of B; the home must hold St A
                                               after every downgrade
cl-dr33                              2         DR-33: a parked invalidation of A while ten loads and a store
                                               to X fill and evict around A's way in its L1 set
cl-dr34-lr                           2         DR-34: release 0 to 40 cycles after the park, with an LR held
                                               on the line; the SC must fail
cl-dr34-credits                      2         DR-34: a group of two dirty parked snoops released while the
                                               home holds back the L2's RSP-out credits, four hold lengths
cl-dr35                              2         DR-35 on both clusters at once: an L2 set whose PLRU points at
                                               a pinned way, a load miss into it after the pin and a store
                                               miss before it, with the watchdog
cl-entry-request-after-refill        2         C-1: Y recalled by an L2 miss and brought back by its store,
                                               whose drain asks for an entry; six home latencies
cl-snoop-after-free-and-writeback    2         C-2: Y's entry freed, Y written back to a dirty L2 copy and
                                               read by the other cluster, swept over 24 rounds
cl-evict-during-entry-request        2         C-3: twelve loads of Y's L1 set placed around the store that
                                               asks for Y's entry
cl-marked-snoop-before-grant         2         C-4: the other cluster's store to Y started 0 to 23 cycles
                                               after a fenced load of Y asks for a load entry
cl-marked-answer-in-writeback        2         C-5: as C-2 with the L2's copy of Y clean
cl-fig-store                         2         top-fig-store behind the L2, home latency 100 cycles
cl-fig-lock                          4         top-fig-lock on four clusters
cl-fig-l2hit                         1         First beat of a hit at an idle L2, then eight hits asked for
                                               back to back (DR-36)
cl-fig-wayreads                      1         top-fig-wayreads, then L2 data-way reads over 64 L2 hits
===================================  ========  ================================================================

A test that names a top-level test runs its sequence unchanged, with every
check of this section added. The lines that cl-fig-l2hit and
cl-fig-wayreads read from the L2 are loaded first and then pushed out of
the L1 by loads of twelve lines of the same L1 set in other L2 sets. A
directed test that must reach its case fails when no round reaches it:
cl-dr32 when no downgrade parks within 2 cycles before B is written or no
round comes too late to park, cl-dr34-credits when no release falls inside
the hold, and cl-marked-snoop-before-grant when no marked snoop reaches the
LSU within 4 cycles of its grant.

The figures of configuration 1 are listed below. None has been measured.

=====================================  ===========  ==========================================
Figure                                 Target       Make target
=====================================  ===========  ==========================================
Parked answer at ``l2_rsp_*`` after    <= 8         every cluster test
the last older store (LSU share)       (<= 7)
Store stream: stores drained per       >= 0.45      make test-cl-fig-store
cycle, misses in flight                >= 6
Snoop squashes, RRB over plain TSO     <= 0.5       make test-cl-fig-lock
First beat of a hit at an idle L2      <= 8 cycles  make test-cl-fig-l2hit
Eight hits streaming                   <= 2 cycles  make test-cl-fig-l2hit
                                       a line
L2 data-way reads per hit              <= 1         make test-cl-fig-wayreads
=====================================  ===========  ==========================================

The L2 data-way reads count the reads of the data macros below
``grf_l2_data`` (two macros to a way), taken over a window in which every
LSU read hits and no read goes to the home. The streaming rate counts from
the first beat of the first hit at ``up_dat_*`` to the second beat of the
last.

The channels between the LSU and the L2 are inside ``grf_cluster``, so the
testbench cannot hold their credits back. They are starved only through the
home side, by cl-backpressure and cl-dr34-credits, and held back directly
in the L2 testbench (section 9.7). An entry request in the first cycle
after reset cannot be made at the cluster, because the mode resets to TSO
with in-order drain, and it is tested at the L2's ports by l2-reset. The
planned tests cl-ent-free, cl-pairs, cl-recall, cl-snoop-filter and
cl-clock-gate are not written. Their cases are tested at the L2's ports by
l2-park, l2-ent-order, l2-recall and l2-snoop (section 9.7) and by the unit
test of grf_l2_data (section 9.6).

The testbench was compiled with slang and elaborated in the simulator, with
two and four clusters, and linted by Verilator, against port-only stand-ins
of ``grf_cluster``, ``grf_top`` with the ports of configuration 1 and
``grf_l2_top``, kept outside the tree. ``grf_top_sva`` was left out of that
compile, because it reaches into the hierarchy of ``grf_top``.

Configuration 0 is checked by the tests of section 3, which must keep
passing, and by the equivalence checker on ``grf_top`` with GRF_L2 = 0
against the RTL of release 1.0 (make eq-cfg0).

9.3 Unit testbench of grf_l2_chk and grf_l2_pipe
------------------------------------------------

``make test-l2_chk`` (the simulator) and ``make test-l2_chk_vlt``
(Verilator) run grf_l2_chk and grf_l2_pipe together, each on seeds 1 and 2,
with behavioural models of grf_l2_up, grf_l2_coh and grf_l2_mshr that offer
reads, write-backs, entry requests, snoops, completions, victims and fills
with random timing, and with the data accesses checked at the pipe's ports.
Directed cases come first: an entry request and a home snoop of one line
in adjacent cycles, in both orders, with no LSU write-back, with one in
flight and with one already passed, each against the outcome of the
specification, section 6; then the pin cap and ENABLE.GRANT. A random run
of 30,000 cycles with a reset in mid-traffic follows.
A reference model written from the specification keeps the tags, states,
records, PLRU, mirror and busy lines and checks every t2 decision. Its
checks are listed below.

=====================================  ===========================================================
Check                                  Rule
=====================================  ===========================================================
Grant                                  a grant only when every condition of section 5.1 of the
                                       specification holds, and a refusal with the first failing
                                       cause otherwise
Mark                                   SnpUnique on any mirror entry and SnpShared on a store
                                       entry park; nothing else parks
Order                                  a snoop decided after a grant of its line finds the entry;
                                       a grant after a snoop's first pass is refused until its
                                       completion
Pins                                   at most 7 pinned ways in a set; no victim and no recall of
                                       a pinned way
Record bypass                          the record used in t2 equals the reference after the two
                                       previous writes, for every pair of sets
Tag hold                               no grant of a fill's tag bank in the two cycles after it
One snoop per line at the LSU          no home snoop, marked snoop or recall of a line while
                                       another is out or its fill is unacknowledged
Held ops                               a held op changes no state and is offered again
=====================================  ===========================================================

9.4 Cover points of the L2
--------------------------

The cover points below are planned for the cluster port checker and the L2
unit checkers. They join section 4 when their tests land.

======================================  =============================================================
Cover point                             Event
======================================  =============================================================
l2_ent_refuse_record .. disabled        An entry request refused for each GRF_L2_REFUSE_* cause
l2_ent_upgrade                          A load entry turned into a store entry
l2_park_unique_load                     SnpUnique parked on a load entry
l2_park_shared_store                    SnpShared parked on a store entry
l2_fwd_shared_load_entry                SnpShared on a load entry sent unmarked
l2_snp_filtered                         Home snoop answered without the LSU
l2_marked_after_release                 Marked snoop served at once by the LSU
l2_fwd_park_data                        Released answer sent with the park line's data
l2_fwd_i_wb                             Marked snoop answered GRF_SNPRESP_I_WB
l2_recall_i, l2_recall_i_d,             Recall answered I, I_D and I_WB
l2_recall_i_wb
l2_resv_low_parked                      ``l2_resv_ok`` low with a marked snoop out
l2_tag_bank_hold                        An op refused at t0 by a fill's tag bank hold
l2_record_bypass_1, _2                  Record taken from the write one and two ops ahead
l2_set_pins_max                         Seven ways of one L2 set pinned
l2_miss_no_victim                       A miss held with no victim way
l2_hit_stream                           Hits granted in consecutive cycles
l2_first_cycle_access                   Request, entry request and APB access in the first cycle
======================================  =============================================================

9.5 Unit testbenches of grf_l2_up and grf_l2_coh
------------------------------------------------

``make test-l2_up`` and ``make test-l2_coh`` run each unit alone, in the
simulator on seeds 1 and 2 and in Verilator (``_vlt``), with its bound
checker. Behavioural models play the LSU, the home, the pipe, the data unit
and the miss unit, and a reference written from the specification keeps the
trackers, snoops, answer lines, park entries and credits. Each run has its
directed cases, 20,000 cycles of random traffic with the rates changed every
4,000 cycles, a reset in mid-traffic, and traffic from the first cycle after
reset. The checks are listed below.

=====================================  ===========================================================
Check                                  Rule
=====================================  ===========================================================
Hit at an idle unit (up)               first beat at ``up_dat_*`` 6 cycles after the REQ flit
Hits streaming (up)                    a burst of 8 hits leaves at one line per two cycles
Offers and busy answers (up)           read and write-back offers carry their txn; unacked and
                                       wbpend equal the reference for every op in t1
Fills and WbAcks (up)                  each fill's beats, grant and error flag as claimed; one
                                       WbAck per WriteBack; write-back data in t2
Snoops to the LSU (up)                 queued order and fields, ids, the home's guarantees
                                       toward the LSU, answers reported the cycle after their flit
Answer lines (up)                      data as sent by the LSU, each line given again only after
                                       every user released it
Flits of no transaction (up)           stray CompAck, answer, answer beat and write-back beat
                                       reported
Answers to the home (coh)              response and data of every snoop as the pipe and the LSU
                                       decided them, data after the RSP flit
Released answers (coh)                 at ``l2_rsp_*`` in the cycle after the LSU's answer, while
                                       the LSU releases one group per drain on ``l2_resv_ok``
Answers served at once (coh)           with frees of the entry in the cycle before the park, in
                                       the park's cycle, while parked and in the answer's cycle,
                                       an answer after a free is not forwarded and leaves after
                                       its completion pass, on credits above the reservation of
                                       the other marked snoops; the run fails if any of these
                                       free timings is not reached
Reservation (coh)                      no CompAck or plain answer on a credit reserved for parked
                                       snoops, with the home holding back RSP credits for 600
                                       cycles
Passes and busy lines (coh)            offers carry their snoop and LSU answer; busy equals the
                                       reference; no PARK on an entry in use
Channels (coh)                         REQ, WriteBack beats, fills, CompAcks and WbAcks passed on
                                       with every credit returned
=====================================  ===========================================================

9.6 Unit testbenches of grf_l2_data, grf_l2_mshr and grf_l2_regs
-----------------------------------------------------------------

Each of these units has a self-checking testbench in ``dv/unit/l2_NAME``,
run by ``make test-l2_NAME`` in the simulator and ``make test-l2_NAME_vlt``
in Verilator, each on seeds 1 and 2. The unit's bound checker is part of
every run. The testbenches are listed below.

=========  =================================================================================
Target     Stimulus and checks
=========  =================================================================================
l2_data    Pipe model with one op in t1 and one in t2 each cycle: reads, writes from each
           source, fills that write and deliver, and deliveries of a source line alone,
           in bursts with idle stretches, on random and on a few hot sets. A line model
           checks every delivery (destination, tag and data), and a gate model checks
           ``l2d_group_gated`` every cycle and that no gated group's clock ticks. The run
           covers every way of a set in each group, a read of a macro in the cycle after
           its write, gating off and forced on, and a reset between ops after which the
           macros keep their lines.
l2_mshr    Pipe, home, LSU and data models around the unit. Misses with every victim kind,
           recall passes and eviction passes that are held at random, fills that are
           held, recall answers I, I_D and I_WB with their data before or after the flit,
           error fills, snoop checks in t1 that cancel queued WriteBacks, WriteBacks held
           in the REQ flop for credits (REQ ready 5 %) while ops check and cancel their
           lines, reads of lines whose WriteBack waits for its WbAck, dirty victims on the
           lines of reads that wait at a slow REQ port, and early WbAcks. The home starves
           REQ, DAT out and CompAck in turn, and the pipe starves the offers. A model of
           the misses and trackers checks every offer, every flit and beat, the t2
           answers, the room flag and the events, and a drain after each phase checks that
           every miss completes. A reset lands in the middle of traffic. The model counts
           a WriteBack as sent only when its REQ flit is taken, and checks that no
           WriteBack is taken in t2 of a check that found it unsent. The run fails unless
           a loaded WriteBack is withdrawn and one is sent in the t1 cycle of its check.
l2_regs    APB master with random gaps and back-to-back transfers. Reset values against
           the specification, unmapped and unaligned addresses, writes to read-only
           registers, W1C with errors in the same cycle, the first error's line, the
           interrupt, counters stopped, cleared and carried into the high half, and a
           reset in the middle of an access followed by an access in the first cycle.
=========  =================================================================================

The data unit has no flow control, so its testbench varies the load with
bursts and idle stretches instead of backpressure.

9.7 Testbench of grf_l2_top
---------------------------

``tb_grf_l2_top`` (``dv/l2tb``) drives ``grf_l2_top`` alone, between an LSU
model on the LSU-side channels and sideband and a home model on the home-side
channels. Both models are written from the Griffin-L2 specification and the
interface specification, section 5, and every expected value comes from
them.

The LSU model keeps an L1 shadow of line states and data. It reads with
ReadShared and ReadUnique, upgrades lines it holds in S, stores into lines it
owns, drops clean lines silently and writes dirty ones back, holding some
WriteBacks queued before their REQ flit. The beats of a WriteBack leave no
earlier than its REQ flit. It answers snoops and recalls from
the shadow within a few cycles, cancelling a queued WriteBack or answering
GRF_SNPRESP_I_WB for a sent one. It asks for RRB entries on the sideband with
its own pin cap of seven per L1 set, makes each granted entry in the next
cycle or returns the grant unused, and frees entries at a random age. A new
request goes out no earlier than the cycle after the answer to the last. A
marked snoop parks in its entry when the entry holds the line and is served
at once otherwise, as a plain snoop, in a cycle after the free of its entry
has left. A release writes the store of a store entry and then
sends the parked answer within 6 cycles. Releases start only while
``l2_resv_ok`` is high, with at most GRF_RRB_GROUP released answers in
flight, as the in-order drain of configuration 1 allows.

The home model keeps memory and a directory of the L2's copy. It grants S or
E for ReadShared and E or M for ReadUnique, fails the fills of poisoned
lines, answers every WriteBack with WbAck and keeps the home's guarantees.
Other cores of the home read and write lines, snooping the L2 when the
directory says it holds them and sometimes when it does not. Latencies and
credit returns are random. Credit returns can be held for a set time or
starved in windows.

Reset is asserted before the first clock edge. The testbench takes the
first cycle in which ``apb_pready`` is high as the first cycle after reset.
The checks are listed below.

=====================================  ===========================================================
Check                                  Rule
=====================================  ===========================================================
Data                                   every fill to the LSU, and every answer or WriteBack with
                                       data to the home, carries the latest data of the line; at
                                       the end of each test another core takes every line, and
                                       memory must then hold the latest data of each
Single writer                          the LSU is granted E only while the home has given the L2
                                       E or M; when the L2 answers a SnpUnique the L1 holds
                                       nothing, and after a SnpShared at most S
Home's guarantees at the LSU           no second snoop or recall of a line while one is out, none
                                       while a fill of the line waits for the LSU's CompAck, no
                                       fill of a line while a snoop of it is out, snoop ids reused
                                       only after their answer, WbAck only after both beats
Misses                                 the first read of a line after reset, and any read sent
                                       after the L2 gave the line up (WriteBack, answer I, recall
                                       or SnpUnique at the LSU), goes to the home; a read goes to
                                       the home as txn n for LSU read n with its opcode, and its
                                       fill is passed on with its error and with S as S and E or M
                                       as E
Marked snoops                          a marked snoop names an entry granted for its line before
                                       it, as a store entry for a SnpShared; no SnpUnique, recall,
                                       or SnpShared of a store entry reaches the LSU unmarked while
                                       the mirror must hold an entry of the line
Grants                                 none with ENABLE.GRANT clear, while a snoop of the line is
                                       in progress at the LSU, while a fill of the line waits for
                                       the LSU's CompAck, or while the L1 record must be below the
                                       type asked for (after a WbAck, a SnpUnique or recall, a
                                       SnpShared for a store entry, or a fill error) until the
                                       next read or fill of the line
Forward                                a released answer to a marked snoop is at ``l2_rsp_*`` in
                                       the cycle after it arrives, with the response of the
                                       specification, section 5.3; an answer served at once is
                                       not forwarded and reaches the home after its completion
                                       pass
Kept copy                              a SnpShared that the LSU answered I or S reaches the home
                                       as S or S_D, whether it was released, served at once or
                                       plain
Reservation                            ``l2_resv_ok`` high only with min(P, GRF_RRB_GROUP) RSP-out
                                       credits held; an RSP-out flit that answers no marked snoop
                                       leaves at least that many
Agent rules at the home                legal flits, read txns reused only after CompAck and
                                       WriteBack txns only after WbAck, no read of a line whose
                                       WriteBack waits for WbAck, CompAck within
                                       GRF_L2_COMPACK_BOUND cycles with credits
Answer I_WB                            a WriteBack REQ of the line has left ``l2_req_*`` after
                                       the line was last granted and no later than the answer,
                                       and its WbAck was not sent before the snoop
Credits                                no flit without a credit and no credit returned that was
                                       not used, on all twelve counters; every credit back at the
                                       end of each test
Reset                                  no valid, credit or ready output high in reset; inputs
                                       toggling at random in reset are ignored; a read, a home
                                       snoop, an entry request and an APB read in the first cycle
                                       after reset are accepted
Counters                               each event counter equals the events seen at the ports at
                                       the end of each test, SNP_FILTER as the home snoops that
                                       never reached the LSU
=====================================  ===========================================================

P counts the marked snoops seen at the LSU port whose answer the LSU has not
sent, which the L2 must count as well. Rules about one line at two ports
allow for the cycles between a decision and the port, so that they fail only
on an order the specification forbids.

Each test is a make target, ``make test-l2-NAME`` in the simulator and
``make test-l2-NAME-vlt`` in a shared Verilator build, on a fixed seed. The
tests are listed below.

=======================  ===========================================================================
Target                   Test
=======================  ===========================================================================
l2-read                  Hits and misses under each grant of the home, an upgrade from S, a read
                         after another core's write, eight reads in flight
l2-writeback             WriteBack absorbed with WbAck, an entry request then refused and a snoop
                         answered by the L2 alone; hits on written-back lines; eight WriteBacks in
                         flight
l2-snoop                 Snoops answered with the LSU's data, with the L2's data and without data;
                         queued and sent WriteBacks; a line never held; an LSU read and a home
                         snoop of one line from 4 cycles apart in one order to 4 in the other
l2-recall                Recalls answered I, I_D and I_WB; a victim whose LSU fill waits for its
                         CompAck
l2-ent-order             Entry answer 4 cycles after a request at an idle L2; free and request of
                         one index in one cycle; request and snoop of one line from 8 cycles apart
                         in one order to 8 in the other, for SnpUnique and SnpShared on load and
                         store entries
l2-park                  Each row of the answer table of section 5.3 of the specification; a
                         downgrade on a load entry; the free of an entry against its snoop; an
                         entry index reused while its marked snoop waits for a SNP credit
l2-dr32                  Downgrade parked in the cycle the store of its entry is written, with the
                         L2 copy clean and dirty (DR-32)
l2-dr33                  Parked invalidation while lines of its L1 and L2 sets are read, stored
                         and evicted (DR-33)
l2-dr34-credits          Releases while the home holds RSP-out credits back, with two and three
                         marked snoops (DR-34)
l2-dr35                  Seven pins in one L2 set: an eighth request refused (one that the LSU's
                         own pin cap keeps a correct LSU from sending), a store entry on a pinned
                         way granted, a miss into the set recalling the unpinned line (DR-35)
l2-fig-hit               First beat of a hit at an idle L2, and eight hits requested in
                         consecutive cycles (DR-36)
l2-reset                 Random traffic with three resets, inputs toggling in reset and one
                         transfer of each kind in the first cycle after
l2-fill-err              Fill errors on a miss, an upgrade and a miss with a recalled victim;
                         ERR_STATUS, ERR_ADDR and ``l2_irq``
l2-regs                  Reset values, access types, PSLVERR, ENABLE.GRANT, UP_PROTO from a
                         CompAck and an answer that match nothing, counters stopped and cleared
l2-random                30,000 cycles on 60 lines in six L2 sets, 3 % of fills failing
l2-random-set            The same on 16 lines of one L2 set
l2-backpressure          As l2-random without fill errors, with every credit return of the home
                         and of the LSU starved in windows, and slow answers and CompAcks
l2-wb-snoop-late-credit  30,000 cycles on 14 lines of one L2 set, REQ credits returned 1 to 40
                         cycles late, and a snoop every 2 to 16 cycles of a line the directory
                         gives to the L2 (seed 141)
l2-marked-wb-race        Marked snoops served at once after their entry's free and the line's
                         WriteBack, for SnpUnique and SnpShared with the L2 copy clean and dirty
                         at park, the snoop just ahead of or behind the WriteBack, and the LSU
                         answering I after its WbAck or I_WB before it. The home must get I_D or
                         S_D with the written-back data, memory must hold it and the next read
                         must return it (seed 142, DR-39)
l2-marked-shared-i       Marked SnpShared answered I by the LSU, released with the L2 copy clean
                         and dirty at park and served at once after the entry's free. The home
                         must get S, or S_D with the L2's data, and a read after another
                         agent's write must return the home's data (seed 151, DR-38)
l2-marked-atonce-credit  111 rounds with RSP-out credits returned 10 to 60 cycles late, marked
                         snoops decided from 12 cycles before to 2 after their entry's free,
                         beside two parked snoops released in the same window and eight misses
                         whose CompAcks wait for credits. Released answers must be forwarded in
                         one cycle within the 8-cycle bound, and answers served at once must
                         leave only on credits above the reservation of the other marked
                         snoops. The run fails unless it reaches a snoop in the free's cycle, one
                         more than 6 cycles after it, an answer served at once that meets no
                         spare credit and one that meets no credit with ``l2_resv_ok`` low
                         (seed 152, DR-40, DR-41)
=======================  ===========================================================================

Every test of ``L2TB_TESTS`` is in TESTS. Its Verilator twin is named in
``L2TB_VLT_IN_TEST``, which puts it in TESTS as well, and every twin is in
the coverage set. ``L2TB_RTL`` names the file list of the block
(``rtl/l2.f``), and a test fails when the list is missing. ``make
l2tb-lint`` compiles the testbench with slang.

The results against ``grf_l2_top`` of the tree are listed below. The last
column counts the released answers whose forward was checked.

=======================  =========  =========  ========  ========
Target                   Simulator  Verilator  Cycles    Forwards
=======================  =========  =========  ========  ========
l2-read                  pass       pass       758       0
l2-writeback             pass       pass       736       0
l2-snoop                 pass       pass       1,968     0
l2-recall                pass       pass       2,128     0
l2-ent-order             pass       pass       8,560     30
l2-park                  pass       pass       2,170     5
l2-dr32                  pass       pass       923       8
l2-dr33                  pass       pass       2,595     4
l2-dr34-credits          pass       pass       1,513     5
l2-dr35                  pass       pass       684       0
l2-fig-hit               pass       pass       804       0
l2-reset                 pass       pass       9,838     33
l2-fill-err              pass       pass       996       0
l2-regs                  pass       pass       623       0
l2-random                pass       pass       31,174    78
l2-random-set            pass       pass       30,363    75
l2-backpressure          pass       pass       32,009    64
l2-wb-snoop-late-credit  pass       pass       30,315    131
l2-marked-wb-race        pass       pass       5,661     0
l2-marked-shared-i       pass       pass       1,037     2
l2-marked-atonce-credit  pass       pass       60,966    234
=======================  =========  =========  ========  ========


The figures measured are listed below. Both builds gave the same figures.

=============================  ==============================  ============================  ======================
Figure                         Specification                   Measured                      Make target
=============================  ==============================  ============================  ======================
First beat of a hit at an      at most GRF_L2_HIT_LATENCY (8)  6 cycles                      ``make test-l2-fig-hit``
idle L2                        cycles after the request
Eight hits requested in        one line per 2 cycles           2.0 cycles a line, first      ``make test-l2-fig-hit``
consecutive cycles                                             beat 6 cycles after the
                                                               first request
Released answer at             the cycle after it is at        the next cycle for all 669    ``make test-l2-random``
``l2_rsp_*``                   ``lsu_rsp_*``                   answers of the tests          and the other tests with
                                                                                             forwards
Entry answer at an idle L2     4 cycles after the request      4 cycles                      ``make test-l2-ent-order``
=============================  ==============================  ============================  ======================


9.8 Directed run of grf_l2_top
------------------------------

``make test-l2_top`` (the simulator) and ``make test-l2_top_vlt``
(Verilator) run ``grf_l2_top`` with every unit checker and the port checker
``grf_l2_top_sva`` bound, on seed 1. The testbench drives the LSU and the
home ports in turn from one script, returns every credit in the cycle after
its flit, and keeps the data of every line as a pattern, both the latest
copy and the home's memory. It is a sanity run of the wiring and does not
replace the cluster tests of section 9.2. Its steps are listed below.

=========================  ===========================================================
Step                       Checks
=========================  ===========================================================
Read miss                  ReadShared to the home with the LSU's txn, fill granted E,
                           both CompAcks
Read hit                   fill granted E from the L2's copy, first beat 6 cycles
                           after the request (at most GRF_L2_HIT_LATENCY), nothing
                           sent to the home
Write-back                 WbAck of the LSU's WriteBack
Filtered snoop             SnpShared of a line the L1 no longer holds, answered
                           GRF_SNPRESP_S_D with the written-back data, no snoop to
                           the LSU
Forwarded snoop            SnpUnique of a line the LSU holds, sent unmarked, the
                           LSU's GRF_SNPRESP_I_D and data passed to the home
Marked snoop               store entry granted 4 cycles after its request, SnpUnique
                           marked with the entry, no answer before the release, the
                           released answer at ``l2_rsp_*`` one cycle after it is at
                           ``lsu_rsp_*``
Eviction in the miss pass  a ninth read into a set of eight written-back lines: the
                           victim leaves with a WriteBack of its latest data, and a
                           read of it returns that data from the home
Eviction by recall         a ninth read into a set of eight lines the LSU holds: one
                           recall, answered GRF_SNPRESP_I_D with new data, which the
                           WriteBack and a later read of the line carry
End                        ERR_STATUS reads zero and no flit is left unexpected
=========================  ===========================================================
