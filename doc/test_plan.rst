===============================
Griffin-LSU Top-Level Test Plan
===============================

1 Testbench
===========

The top-level testbench ``tb_grf_top`` (``dv/tb``) places two or four
instances of ``grf_top`` on one clock and drives every port from models. It is
written as plain SystemVerilog classes and runs in the simulator and in a
Verilator build. The number of instances is set with ``+define+TB_NCORES``.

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
              seed, or in order for the ascending-line run, and maps a
              virtual window to the device range (PA[43:40] = 0xF).
Home          Directory MESI over all instances with one transaction a line
              at a time, random latencies, credits on all six channels,
              WriteBack and snoop crossing, error fills, home-initiated
              snoops, and a memory behind it.
AXI device    One device for each instance with random ready and latency and
              SLVERR or DECERR on a chosen share of responses.
APB master    Register reads and writes with setup and access phases.
============  ================================================================

Directed tests of the RRB also watch a few unit-to-unit signals of the
microarchitecture (section 4) through ``tb_rrb_probe``, which is bound into
every ``grf_top``: load hits and their ways, entries made, snoops and
replacements parked, victim choices, drains and snoops in the pipes. The home
can keep a unit's reads of one line out of its directory, or hold them
unstarted, until the test lets them go, so that the order in which units get
a line and the time of each fill are fixed by the test.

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
No result for a removed op             Core model: from the cycle after a flush on, no data,
                                       completion or squash names an op that the flush removed
AMO and SC at the ROB head             Core model at each AMO or SC completion
Free counts, tails and SSNs            Core model each cycle against its own allocations; after
                                       a flush the next SSN is that of the oldest removed op
Credits                                Home: no flit without a credit, no credit returned twice
Single writable copy                   Home: E or M granted only with no other holder; data or a
                                       WriteBack from a unit without a writable copy fails
Snoop answered exactly once            Home: one response, data beats as the response says
WriteBack and read rules               Home: no read of a line while its WriteBack waits for
                                       WbAck, txn encodings, no txn reuse before its end
CompAck timing                         Home: within GRF_COMPACK_BOUND cycles of the second
                                       beat, counting cycles in which the unit holds an RSP-out
                                       and a DAT-out credit, error fills included; a read still
                                       without CompAck past the bound fails at once
Device order and payload               AXI model: one access at a time, loads at the ROB head,
                                       stores after commit in program order, WSTRB and data
Port rules                             ``tb_grf_port_check``: quiet in reset, known outputs,
                                       AXI valid and payload held, single beats, no APB wait
Error status and interrupt             Register reads against dropped stores and device errors
Forward progress                       No retirement for 20,000 cycles in any core fails; a snoop
                                       unanswered for 20,000 cycles fails
=====================================  ===========================================================

A reset of every unit in mid-traffic loses dirty data, so the trace is checked
from that reset on. A reset of one unit alone is made while that unit touches
only its own lines, and the checker is given neither that unit's operations
before the reset nor any record of its lines.

3 Tests
=======

Each test is a make target (``make test-NAME``) that runs the testbench with a
fixed seed and then the reference model on its trace. The tests are listed
below.

========================  =====  ================================================================
Target                    Units  Test
========================  =====  ================================================================
top-litmus-tso            4      Every litmus test, 20 iterations, TSO with in-order drain
top-litmus-rrb            4      The same in TSO with the RRB, set by a MODE write
top-litmus-rvwmo          4      The same in RVWMO
top-random2               2      Random run with device accesses, flushes and home snoops
top-random4               4      Random run with random MODE writes between the TSO modes
top-random4-wmo           4      Random run in RVWMO with MODE writes among all three modes
top-random4-vlt           4      top-random4 in the Verilator build from random initial state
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
top-rrb-group-full        2      Release group full: the next store drains in order and the
                                 fenced load waits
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
========================  =====  ================================================================

The tests ``top-rrb-*`` and ``top-dr19`` run in TSO with the RRB and with the
prefetcher off, except where they turn it on. ``top-rrb-pin7``,
``top-rrb-dr5`` and ``top-rrb-full`` are built with release groups of 16
entries (GRF_RRB_GROUP_CFG), because groups of two never hold more than two
entries at once. On two units the litmus tests with more than two threads
(IRIW, IRIW with fences and the four-unit lock) are left out.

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
P-3     top-rrb-dr3 only: the snoop meets the drains, but no drain is made
        to fail its state check in that cycle
P-5     top-rrb-p5. The nearest park seen is four cycles after the joining
        drain's d0, not in its d1: a snoop timed any closer held the drain
        back instead. The entry's release is swept across the park.
P-6     top-rrb-p6, released snoop and in-order drains of its line
======  ==========================================================================

4 Cover points
==============

The testbench counts its cover points and prints each as a ``COVER`` line at
the end of a run. The port checker adds ``cover property`` statements for the
Verilator coverage build. The cover points are listed below.

===============================  =============================================================
Cover point                      Event
===============================  =============================================================
alloc_two_loads                  Two loads allocated in one cycle
alloc_store_pos0 .. pos2         A store-type op allocated behind 0, 1 or 2 loads of its cycle
issue_two_loads                  Both load issue slots in one cycle
issue_loads_and_store            Load and store issue in one cycle
retire_two_loads_and_store       Two loads and a store-type op retired in one cycle
flush, squash                    Core flush; squash request from the unit
lq_full, sq_full                 Free count of the LQ or SQ at zero
snoop_shared, snoop_unique       Snoop of each kind sent
snoop_resp_0 .. 4                Response I, S, I_D, S_D and I_WB
req_opcode_0 .. 2                ReadShared, ReadUnique and WriteBack sent
fill_grant_1 .. 3                Fill granted S, E and M
fill_error                       Fill with the error flag
req/rsp/dat_credits_empty        The unit holds no credit on REQ, RSP out or DAT out
snp_credits_empty                The home holds no SNP credit
starve_channel_0 .. 5            Each channel starved by the home
starve_all                       All channels starved together
axi_read_error, axi_write_error  SLVERR or DECERR on a device read or write
mode_change_pending              MODE_STAT shows a change pending
first_cycle_alloc                Allocation in the first ready cycle after reset
first_cycle_apb                  APB setup phase in the first ready cycle after reset
===============================  =============================================================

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
==================================  ========================================================  ==========

The parked-answer bound is not measured at the ports, because the time from a
snoop to its response includes the wait for older stores. Only the unit's own
PARK_WORST counter is read.

6 Status
========

Every test runs against ``grf_top``. The failing tests and their causes are
listed in the known issues.

Random initial state is run only in the Verilator build. The simulator's own
option for it needs a hook in the tool make include.
