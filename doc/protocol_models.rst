============================
Griffin-LSU Protocol Models
============================

1 Models
========

Three Murphi models, checked with rumur, cover the coherence protocol of the
unit, the pipeline that applies it to the cache and the private L2 of
configuration 1. The message model (``dv/murphi/grf_msg.m``) has two agents, a
directory home and the channels between them, and checks ownership, data, TSO
order and progress. The pipe model (``dv/murphi/grf_pipe.m``) follows one
agent cycle by cycle through the maintenance pipe and the drain path, and
checks that snoops, drains, evictions and RRB entries that meet on one line
keep every store and every snoop answer correct within the 8-cycle bound. Its
home returns RSP-out and DAT-out credits after any delay, and the credit
reservation of section 3.4 keeps the bound against it. The cluster model
(``dv/murphi/grf_l2msg.m``) puts a private inclusive L2 between each of two
agents and the home, with the reorder check at the L2's snoop port, and checks
ownership, inclusion, data, TSO order and progress (section 6).

The message and pipe models were first run with the rules as the architecture
states them. Every failure found is listed in section 5 with the rule it adds
to the specification, and each one is kept as a directed-test description in
``dv/tests/cases/murphi_*.txt``. Each added rule has a switch at the top of
its model, and setting the switch to false brings the failure back. The credit
reservation of the pipe model and its rules R-1 and R-2 have no switch and no
case file yet. They were checked by a fault applied to a copy (section 4.2).
The rules found by the cluster model are listed in section 6.9.

``make model`` builds and runs every model. It is not part of CI.

2 Message model
===============

2.1 Agents
----------

Each agent runs a short program of loads, stores and fences in TSO with the
RRB. Loads perform in any order, from the cache or by forwarding from an
older store of the same line that is not yet written. A load completes when
every older load has performed and no fence holds it, or, while a fence holds
it behind older stores, by making an RRB load entry. That needs every older
load performed (decisions rule 1), every older incomplete store at a lower
line (address rule), the line present and not lost since the load performed,
and an entry to join or a free one. A store enters the SB when every older
load has completed. It is written when its line is held in E or M, either in
order or past older incomplete stores at lower lines with an RRB store entry.
Incomplete stores are all stores not yet written, whether in the SQ or the SB.

A line is lost when an invalidation or an eviction is applied to it, which for
a parked snoop is when it is served. A load of the line is then squashed, with
every younger load, when an older load is unperformed, even if the load has
completed through the RRB. A performed load that has not completed is also
squashed when a fence holds it (rule M-1 of section 5). A squashed load
re-executes, and its RRB entry stays until its older stores complete.

An RRB entry holds the pointer to the youngest older store, the type, a home
slot and a replacement slot. SnpUnique parks on any entry of its line and
SnpShared only on a store entry. The entry is released, and whatever is parked
in it is served, in the same step as the write of the last store up to its
pointer. An eviction of a line that has an entry parks in the replacement slot
and runs on release. Other evictions are voluntary.

In the program of test 5 a fill for loads may also take the way of a line
with an RRB entry as its victim. The fill then parks in that entry's
replacement slot and is installed only when the entry is released, which
first evicts the pinned line. The park limit (memory model, section 4, rule
5) is modelled as a withdrawal that may happen at any time while the fill is
parked. The fill is then installed into another way, the slot is cleared,
and the fill may not park again. Its CompAck follows the install.

A clean line is dropped silently, and a dirty one goes through the
write-back buffer with the states QUEUED, SENT and TRACKED of decisions rule
2. A new miss to a line in the write-back buffer waits until its entry is
freed.

2.2 Home
--------

The home is a directory with one transaction per line at a time. It grants E
to a ReadShared when no other agent holds the line, and E to every
ReadUnique. The first store then makes the line M without a message. For a
ReadShared the home snoops only an exclusive owner, with SnpShared, and for a
ReadUnique it sends SnpUnique to every other holder. The transaction ends on
the requester's CompAck. It takes a WriteBack whatever
the state of the line's transaction (rule M-2) and answers every WriteBack with
WbAck. A snoop response with the flag "data in WriteBack" makes the
transaction wait for that WriteBack's data unless it has already arrived.

2.3 Channels
------------

The channels of the model are listed below. Each carries at most one message
of a kind per agent and line, which the model asserts at every send, so a
channel is a set of slots that the receiver may take in any order. No rule
depends on the order within a channel, so the checks hold for FIFO channels
as well.

============  ===============  ==================================================
Channel       Direction        Messages in the model
============  ===============  ==================================================
REQ           agent to home    ReadShared, ReadUnique, WriteBack with its data
RSP out       agent to home    snoop response (with or without data, or data in
                               WriteBack), CompAck
SNP           home to agent    SnpShared, SnpUnique
RSP in        home to agent    WbAck
DAT in        home to agent    fill with granted state and data
============  ===============  ==================================================

The two data beats of a WriteBack travel with the request, and a snoop's data
travels with its response. SENT and TRACKED then answer a snoop the same way
and are one state in the model.

2.4 Programs
------------

The programs are given in the start states and are listed below. Lines are
numbered in address order (x = 0, y = 1, z = 2) and every location starts at 0.

====  =============================  =========================  ====================
Test  Core 0                         Core 1                     Outcome forbidden
====  =============================  =========================  ====================
0     sw x=1; fence; lw y            sw y=1; fence; lw x        both loads 0
1     sw y=1; sw z=1                 sw x=1; fence; lw z; lw y  z=1 and y=0
2     lw z; sw x=1; fence; lw y      sw y=1; sw z=1             z=1 and y=0
3     sw x=1; sw y=1                 sw y=2; sw x=2             final x=1 and y=2
4     sw x=1; fence; lw y; lw x      lw y                       core 0 reads x=0
5     sw x=1; fence; lw z; lw y      sw y=1; fence; lw z; lw x  both last loads 0
====  =============================  =========================  ====================

Test 1 lets both reader loads complete through the RRB and the writer drain
out of order. Test 2 puts a store behind an unperformed load, which is the
case of decisions rule 1. Test 4 exercises forwarding and a downgrade that
passes a load entry. In test 5 each core's load of z makes a load entry, and
each core's last load misses on the line that the other core's store waits
for. Its fill can park behind the z entry, which is the two-core cycle that
the park limit breaks. Voluntary evictions are left out of test 5.

2.5 Sizes and limits
--------------------

The model has 2 agents, 3 lines, programs of up to 4 operations, 2 RRB
entries an agent and data values 0 to 2. It leaves out the following:

* AMO, LR and SC, FENCE.TSO, device accesses and error fills.
* Core flush (decisions rule 3) and mode changes (rule 4).
* Release groups. No program makes more than two entries in one agent, and
  no operation completes past an older store after the second, so a group of
  GRF_RRB_GROUP (two) entries never fills with work behind it and no
  boundary would ever be marked. The pipe model covers release groups.
* Coalescing in the SB and the sizes of the SQ, SB, MSHRs and write-back
  buffer. The buffer has one entry a line, which is all that three lines
  need.
* Victim choice. An eviction is voluntary, one in each run by either agent, and
  parks in the replacement slot of any entry of its line without the MSHR
  conditions or the withdrawal of architecture rule 3. Only the fills of
  test 5 park, only fills for loads, and the withdrawal takes no time.
* Credits and the CompAck timeout. CompAck is sent in the step that installs
  the fill. The home takes it from the channel at any later time, which
  covers every later send, so no behaviour at the home is lost.
* A full RRB, which no program reaches with 2 entries.

3 Pipe model
============

3.1 Stages
----------

The model steps one clock per rule, with every stage working on the state at
the start of the cycle. The work of each stage is listed below.

=====  ===========================================================================
Stage  Work in the model
=====  ===========================================================================
m0     Selection in priority order: a recirculated snoop, released snoops (one a
       cycle), fill writes, new snoops, victims, ownership probes. A victim whose
       line has an RRB entry parks in the replacement slot instead.
m1     State read, with the m2 update of the same cycle visible. A new snoop is
       matched against the RRB entries and against the drain in d1. A released
       snoop uses the way kept in its entry.
m2     State and tag update, data read for a dirty snoop hit or victim, hint
       clear of the line (snoop, victim) or hint set (fill, owned probe).
m3     Snoop result handed to the agent, whose answer leaves on RSP out as in
       section 3.4. A fill's MSHR waits to send its CompAck.
d0     The SB picks any entry whose hint says M or E and that may drain, in
       order or past older incomplete stores. The out-of-order decision is
       taken here.
d1     State of the hinted way from the state flops, with the m2 update of the
       same cycle applied. A drain that passes is written at the end of d1 and
       makes or joins its RRB entry if it is out of order. Otherwise it is
       cancelled and the entry waits for a new hint.
d2     Completion reported. Entries whose stores up to the pointer are all
       reported are released in the next cycle.
=====  ===========================================================================

A released entry keeps its way pinned and refuses joins until its snoop has
been applied in m2, and is then freed. A parked victim may be withdrawn
between any two cycles, as the park limit does, and its request is then
dropped because the fill takes another way. An SB entry without a hint asks for an
ownership probe. The probe sets the hint when the line is held in M or E and
otherwise requests ownership, and the fill sets the hint when it is written.

3.2 Tables and inputs
---------------------

The model holds the state and tag of each way, the SB entries with their
hints and boundary marks, the RRB entries with their home and replacement
slots, an MSHR state per line, and the snoop queue. At most one environment
input arrives in a cycle. The inputs and their budgets in one run are listed
below.

=====================  ===================================================  ==========
Input                  Effect                                               Budget
=====================  ===================================================  ==========
store commits          new SB entry, hint from the state flops at the       3
                       start of the cycle
snoop arrives          SnpShared or SnpUnique into the snoop queue, never   2, or 1
                       while a snoop or a fill of the line is outstanding   with a load
                                                                            or eviction
fill arrives           answer to an ownership request, never while a        no limit
                       snoop of the line is outstanding
load completes         load entry for a line, under the same conditions     1, shared
                       as in the message model                              with
                                                                            evictions
eviction requested     victim for a present line                            as above
=====================  ===================================================  ==========

Credit returns from the home are rules of their own between cycles and are
not counted as inputs (section 3.4).

All three lines start in E, one a way. The model has three start states,
whose budgets are listed below. Groups of 1 entry make release boundaries
reachable with stores alone.

=====  ============  ======  =====================
Start  Release       Snoops  Load completion or
       group size            eviction
=====  ============  ======  =====================
0      2             2       none
1      2             1       1
2      1             2       none
=====  ============  ======  =====================

3.3 Release groups
------------------

Release groups follow the memory model specification, section 3.5. An entry
records whether it belongs to the open group. A new entry joins the open group
and counts there, and so does an entry of an older group whose pointer a join
moves forward. When the open group is full, the oldest SB entry that would
drain past an older incomplete store, whose SSN is after every live pointer
and which is not older than an open boundary, is marked as the boundary. The
next group opens in the same cycle, so the group count returns to zero when
the boundary is marked, not when it completes. A boundary drains only in
order and only while no released request is unanswered, and it stops being
open when it is written in d1. While a boundary is open, an older SB entry
never drains out of order, and an out-of-order drain in d1 that has become
older than an open boundary is retried in order (switch
BOUNDARY_HOLDS_OLDER). Loads are always younger than every store of the
model, so the boundary rule never holds one back.

3.4 Credits and the reservation
-------------------------------

The unit starts with RSP_CREDITS (2) RSP-out credits and DAT_CREDITS (2)
DAT-out credits. One DAT credit stands for the two beats of one line. The
home returns a credit by a rule of its own, which may fire between any two
cycles once a flit has used the credit, and it never waits for the unit. No
rule forces a return, so the home may hold a credit for any number of cycles.

RSP out carries one flit a cycle, a snoop answer or a CompAck. A dirty answer
sends its data in the same cycle and needs a DAT credit as well, and the
WriteBack of a dirty victim needs a DAT credit. Answers of snoops that were
parked go first, then other answers, then CompAcks. A fill's MSHR is freed
when its CompAck leaves, and the home sends no snoop of the line before that.

The reservation rule is listed below. It is counted again every cycle.

* An answer is reserved while it has not left, for every snoop that was
  parked and released and for every parked snoop of the next release group
  (the older group, while one of its entries is unreleased). It takes one RSP
  credit, and one DAT credit if its line is dirty (in M, or with a store
  still to be written to it).
* An RRB entry of the next group with nothing parked reserves one dirty
  answer once all its older stores are written or in the store pipe, because
  a snoop may park in it until its release (rule R-1). A new entry counts
  from the d0 of its out-of-order drain (rule R-2).
* CompAcks, other snoop answers and WriteBacks use only the credits above the
  reservation.
* A drain that completes the last older store of an entry, or that makes an
  entry whose older stores are all written or in the store pipe, goes into d0
  only while the credits held cover the reservation counted with it in
  flight. A load makes such an entry only under the same condition.

The bound timer of a snoop that parks after the write of its entry's last
older store, in the cycle before the release, starts at 1.

3.5 Sizes and limits
--------------------

The model has 1 set of 3 ways, 3 lines, 3 stores, 2 snoops, 2 RRB entries and
release groups of 1 and 2. It leaves out the following:

* The SQ, loads other than their entry-making completion, and the load queue
  squash.
* AMO, LR and SC, prefetches and the anti-starvation counter.
* Data bank conflicts and the fill's blocking write to the tag copies.
* The home's directory and the write-back buffer. Victim data counts as gone
  in m2, and only its WriteBack's DAT credit is modelled.
* The snoop-data buffer of the agent. It has room for the data of both
  snoops, so its share of the reservation never binds. The REQ channel and
  the beat-by-beat timing of DAT out are left out as well.
* Victim choice on a miss. Evictions are requested by the environment.
* A load completion and an eviction in the same run. No failure of section 5
  needs both.
* A load completion or an eviction together with two snoops. Runs with two
  snoops make entries with stores alone, so two parked snoops released by one
  write are still searched, but a SnpUnique parked on a load entry is never
  released together with a second snoop, and a parked victim never shares a
  release with two snoops. This cut took the search from 5.0 million states
  to 1.1 million (section 4.2). With these budgets the 7-cycle worst case of
  section 4.1 is no longer reached.
* The CompAck bound. Fills never choose a victim, so only an eviction writes
  back.
* More than one open boundary, and a join that moves an entry of an older
  group into the open group. Three stores and one load completion cannot
  fill a second group, so design review finding DR-25 (an older store that
  joins the newer group, so that one write releases two groups) needs four
  stores with groups of 1 and is not reached by this model.

4 Properties and results
========================

4.1 Properties
--------------

The properties checked are listed below. A message that its receiver does not
expect in its current state stops either model with an error.

======================================================  =======  =======
Property                                                Message  Pipe
======================================================  =======  =======
At most one agent holds a line in E or M                yes
Every valid copy, fill, WriteBack and load value        yes
equals the latest write of the line
Only TSO outcomes for the programs of 2.4               yes
No snoop or eviction takes data that holds a store      yes      yes
written past an older incomplete store
No line is invalidated under an RRB entry, or           yes      yes
downgraded under a store entry
No store of another agent overwrites a line that an     yes
RRB load entry still protects
RRB entries only for lines in the cache                 yes      yes
No RRB entry outlives its older stores                  yes
Each store is written once, into the way of its line             yes
Each snoop is answered exactly once                     yes      yes
A parked snoop is answered within 8 cycles of the                yes
write of its last older store
One completion releases at most one group of requests            yes
No stuck state with work pending (deadlock)             yes      yes
Every state can reach the end of its program            yes
======================================================  =======  =======

The message model also checks progress as a rumur liveness property. From
every state, the end of both programs with every channel and buffer empty must
be reachable. rumur proves it in a pass after the search, on one thread.
Setting the switch CHECK_PROGRESS to false leaves the property out for a
quick run, which still reports a stuck state as a deadlock but not a cycle
of states from which the end cannot be reached. The pipe model has no cycle other than an idle clock once its
budgets are spent, so it reports as a deadlock any state that no clock or
input can change, except the final one.

The bound counter starts in the cycle in which the last store up to an
entry's pointer is written (its d1) and is read in the cycle in which the
snoop answer leaves RSP out. An invariant also checks it in every state, so
an answer that waits for a credit fails as soon as it passes the bound.
With the rules of section 5, a released snoop that finds m0 free answers 6
cycles after that write. The worst case is 7
cycles, when a recirculated snoop or a second snoop released by the same
store takes m0 first. A run with the bound set to 7 passed, and one with the
bound set to 6 failed, before the cut of section 3.5. With the cut, a run
with the bound set to 6 also passed (1,094,576 states, before the credits of
section 3.4), so the worst case
searched now is 6 cycles. A run of the uncut budgets with the bound set to 6
was stopped without a result after 1.35 million of its 4.65 million states.

4.2 Results
-----------

Both models now follow the release-group rule of the memory model
specification, section 3.5, and pass. The results are listed below. They were
built with ``make model``, which runs rumur's verifier on 2 threads
(``MODEL_THREADS``) with states stored unpacked, on a shared machine whose
load average was between 30 and 45. The user CPU time is the figure to
compare between runs, because the wall time under that load was two to three
times the CPU time.

=======  ==========  ============  ========  ========  ============================
Model    States      Rules fired   Wall      CPU       Result
=======  ==========  ============  ========  ========  ============================
Message  790,826     3,659,457     388 s     122 s     no error, 19 covers reached
Pipe     2,853,958   7,229,746     144 s     221 s     no error, 22 covers reached
=======  ==========  ============  ========  ========  ============================

The pipe model's row is from ``make model-grf_pipe`` with the credits and the
reservation of section 3.4, at a load average of 12 to 30. The credits took
its search from 1,094,576 states (74 s of CPU) to 2,853,958. Each start state
with two snoops has about 1.02 million states and the one with a load
completion or an eviction 0.80 million, from runs of one start state at a
time. The same search took 494 s of wall time (222 s of CPU) at a load
average of 60 to 75, which is past the limit of ``make model``.

The message model was run from a binary built with the flags of ``make model``
and its progress property, and its liveness pass took most of the wall time.
With CHECK_PROGRESS set to false, ``make model`` searched the same 790,826
states in 124 s (68 s of CPU) with no error.
Before this work the message model searched 3,048,109 states in 482 s of CPU
and the pipe model 5,131,320 states in 414 s, both with 8 threads and packed
states. The message model lost three quarters of its states when CompAck was
sent with the install and evictions were limited to one a run (section 2.5).
The pipe model lost four fifths when runs with a load or an eviction were
limited to one snoop (section 3.5). The release-group rule itself changed
little, and the old budgets searched 4,996,930 states with it.

The switch runs below were made before the release-group rule and the cuts,
and have not been repeated.

Each rule of section 5 was checked by a run with only its switch set to
false. The results are listed below. Every such run fails, and the trace it
prints is the case of section 5. The number of states searched before the
failure varies from run to run with the order in which the threads work.

=========================  =====  ==============================================  =========
Switch set to false        Rule   First failure                                   States
=========================  =====  ==============================================  =========
LOADS_PERFORMED_FIRST      M-3    deadlock in test 2                              1,884,644
SQUASH_HELD_LOADS          M-1    store buffering outcome in test 0               135,322
HOME_TAKES_WRITEBACK       M-2    deadlock in test 0                              80,148
VICTIM_INTERLOCK           P-1    data leaves with a bypassing store              556,405
LOAD_ENTRY_INTERLOCK       P-2    load entry made for a line lost in the same     336,086
                                  cycle (the m2 form of the race)
PARK_ON_WRITING_DRAIN      P-3    snoop counts a cancelled drain as an entry      88,913
HINT_WRITE_SEES_CLEAR      P-4    store written into another line                 167,036
D1_RECHECKS_ENTRY          P-5    group overflow                                  3,156
RELEASED_LINE_HELD         P-6    parked snoop answered past the bound            776,859
PARK_LIMITED               M-4    deadlock in test 5 (run with test 5 only)       1,745,532
=========================  =====  ==============================================  =========

The credit reservation of section 3.4 has no switch. It was checked by a
deliberate model fault, applied by hand to a copy of the pipe model in which
the reservation counts nothing, so that plain traffic may use every credit
and no drain waits for one. The run and its result are listed below.

===================================  ====================================  =========  =========
Model fault                          First failure                         States     CPU
===================================  ====================================  =========  =========
Reservation counts nothing           parked snoop answered past the        1,711,130  116 s
                                     bound (start state 0)
===================================  ====================================  =========  =========

The copy was built and run with the flags of ``make model``. In its trace a
SnpShared answer takes one RSP credit, and the home keeps it. A store drains
out of order and makes an entry, and a SnpShared of its line parks there.
The fill for the older store then arrives, and its CompAck takes the last
RSP credit as the older store goes into d0. The released answer reaches the
agent 6 cycles after that store's write and finds no credit, so the bound
invariant fails at 9 cycles. A run of the same copy on one thread failed
after 2,779,917 states in a case of rule R-1.

Rules R-1 and R-2 of section 5.1 were found on the way, by runs with the
flags of ``make model``. With the reservation as first stated, for parked
requests only and checked by the drain that completes the last older store
of a parked request, the bound failed after 1,716,491 states in the case of
R-1. With R-1 added, it failed after 2,068,547 states when an out-of-order
drain made its entry in d1 after the releasing drain had gone into d0, and
after 1,846,789 states when a drain that makes an entry was picked while the
entry's only older store was already in the store pipe. Both are the case of
R-2.

5 Rules found and decisions
===========================

5.1 Counterexamples
-------------------

Each failure found with the rules as first stated is listed below with the
rule that fixes it. Both models pass with every rule of the list in place.

.. list-table::
   :header-rows: 1
   :widths: 6 40 34 20

   * - ID
     - Failing case
     - Rule added
     - Case
   * - M-1
     - A load held by a fence performed early, its line was invalidated, and
       it completed with the stale value once its older stores completed.
       Store buffering with fences returned 0 on both cores.
     - A performed load that a fence holds behind older stores is squashed
       when its line is lost, as if an older load were unperformed.
     - ``murphi_fenced_load_lost``
   * - M-2
     - A snoop crossed a WriteBack of its line and was answered "data in
       WriteBack". The home held the WriteBack behind the open transaction of
       that line, which waited for the WriteBack's data.
     - The home takes and answers a WriteBack whatever the state of its line,
       and a transaction waiting for "data in WriteBack" takes the data from
       it. The same holds for a WriteBack that overtakes its writer's CompAck.
     - ``murphi_home_writeback_busy``
   * - M-3
     - With decisions rule 1 removed, a load completed past an older store
       that waited behind an unperformed older load, and two cores deadlocked.
       The run confirms rule 1.
     - Decisions rule 1, unchanged.
     - ``murphi_load_waits_older_load``
   * - M-4
     - With parks that last until release, each core's fill for a load
       parked behind its load entry for z. Each entry waited for a store
       whose ReadUnique waited at the home for the other core's CompAck, and
       both cores stopped. The address rule does not order the two lines.
     - A parked replacement is withdrawn after GRF_REPL_PARK_LIMIT cycles and
       the fill takes the next unpinned way without parking again, so no
       CompAck waits on an RRB release.
     - ``murphi_parked_fill_cycle``
   * - P-1
     - A victim was selected before its line had an entry. An out-of-order
       drain to the line wrote in d1 while the victim was in m1, and the
       victim then took the line with the bypassing store.
     - A victim in m1 is matched against the RRB entries and against an
       out-of-order drain of its line in d1 like a snoop, and parks in the
       replacement slot.
     - ``murphi_victim_drain_race``
   * - P-2
     - A load made its entry in the cycle a SnpUnique of its line was in m1.
       The snoop found no entry and invalidated the line under the new entry.
     - A load may not make or join an entry while a snoop or a victim of its
       line is in m1 or m2.
     - ``murphi_load_entry_snoop_race``
   * - P-3
     - A snoop in m1 parked on an out-of-order drain in d1 that failed its
       state check in the same cycle, so no entry was made and the snoop was
       never answered.
     - A snoop parks on a drain in d1, or recirculates behind one, only when
       the drain passes its state check. In the RTL no drain fails that
       check, which the SB proof shows (test plan, section 7.2.4), so the
       case does not arise there.
     - ``murphi_snoop_parks_on_cancelled_drain``
   * - P-4
     - A store committed in the cycle a snoop in m2 cleared the hints of its
       line. Its hint, read from the flops at the start of the cycle, stayed.
       The way was refilled with another line and the store was written into
       it.
     - A hint written in the same cycle as a clear of its line is written
       cleared.
     - ``murphi_stale_hint_wrong_line``
   * - P-5
     - The d0 decision of an out-of-order drain went stale by d1. A snoop
       parked in the entry, which was then released, and the drain joined it,
       so the released snoop returned the bypassing store. In another run a
       load took the last entry of the group in the d0 cycle, and one
       completion released two requests from a group of one.
     - In d1 an out-of-order drain repeats the entry check (an entry that holds
       nothing parked and is not released, or a free entry in the open
       group). If it fails, the drain is retried in order with its hint kept.
     - ``murphi_drain_joins_held_entry``
   * - P-6
     - In-order drains to the line of a released snoop entered d0 while the
       snoop was in m0. Each met it in m1 and sent it back to m0, and the
       response left 10 cycles after the last older store was written.
     - A drain in d0 also waits while a released snoop of its line is in m0.
       A released snoop then never recirculates.
     - ``murphi_released_snoop_recirculation``
   * - R-1
     - With credits reserved only for parked snoops, a drain of the last
       older store of an entry went into d0 while no snoop was parked, and a
       CompAck took the last RSP credit in that cycle. A SnpShared then
       parked in the entry as the drain wrote, and its answer waited for a
       credit that the home held past the bound.
     - An entry of the next group with nothing parked reserves one dirty
       answer once every older store is written or in the store pipe, and a
       drain that completes the last older store of any entry waits for the
       reservation.
     - none written
   * - R-2
     - An out-of-order drain went into d0 after the drain of its only older
       store, so its entry's release was already coming when the entry was
       made in d1, and a CompAck took the last credit before it. A snoop
       parked in the new entry and its answer waited past the bound.
     - A request that makes an entry whose older stores are all written or in
       the store pipe waits for the reservation counted with that entry, and
       the entry counts from the d0 of its drain.
     - none written

5.2 Decisions
-------------

The points that the architecture leaves open and that the models had to
settle are listed below. Each is a rule of the specification.

* A downgrade is not a loss. Only an applied invalidation or eviction of a
  line squashes loads.
* The home sends SnpShared only to an exclusive owner. A downgrade that finds
  the line shared is an error.
* The home grants E to a ReadShared when no other agent holds the line.
* A released entry keeps its way pinned and refuses joins until its snoop has
  been applied, and is freed then. A parked eviction restarts after that.
* The out-of-order decision of a drain is taken in d0. A drain whose older
  stores are all written by d1 still makes its entry, which is released one
  cycle after the older store's completion report.
* m1 and d1 both see the m2 update of the same cycle.
* A recirculated snoop goes to m0 ahead of released snoops.
* Release groups are counted as section 3.3 describes. The boundary is the
  oldest SB entry that qualifies in the cycle the group is full, and one
  boundary at most is marked a cycle.
* An SB entry without a hint asks for an ownership probe through the
  maintenance pipe. A fill reuses the way of its line if the line is present
  and otherwise takes a free way that no fill in flight has taken.

6 Cluster model
===============

6.1 Design
----------

The cluster model (``dv/murphi/grf_l2msg.m``) places a private inclusive L2
between the L1 of each of two cores and the home, as configuration 1 does.
The L1 is the agent of the message model, with its program, SB and RRB
entries and their home slots. The L2 is the home of its L1 and the agent of
the home. It keeps an inclusion record for each line (I, S, or E and M
together), the mirror of the L1's RRB entries, the home snoop in service and
the recall of its victim. The home is the directory of the message model,
with the two L2s as its agents.

6.2 Entries and the reorder check
---------------------------------

An operation that would make an entry asks the L2 first. The L1 allocates
the entry in an asked state, with its pointer and type, and the operation
waits for the answer. The L2 takes the request in order with home snoops and
grants it when all of the following hold:

* The inclusion record says that the L1 holds the line, in E or M for a
  store.
* No home snoop or recall of the line is in service in the L2.
* The L1 has acknowledged its last fill of the line (rule C-1).

Room in the L2 set is taken as given. On a grant the L2 writes its mirror
entry, and the L1 makes the entry and writes the store or completes the
load. A refused operation does not ask again, so a refused store drains in
order and a refused load waits for its fence. An operation that joins an
entry without changing its type needs no request. The L1 reports every entry
it frees, and the L2 then clears the mirror entry.

A home snoop that matches a mirror entry (SnpUnique any entry, SnpShared a
store entry) on a line that the record says the L1 holds is sent to the L1
marked (rule C-2). The L1 parks a marked snoop in the home slot of its entry
for the line, whether the entry is made or only asked for (rule C-4), and
serves it at once when it has no entry. The release is that of the message
model. When the L2 sends a marked snoop it reads its own data if its line is
dirty. A home snoop that matches no entry goes to the L1 only where the
record says the L1 holds the line (any state for SnpUnique, E or M for
SnpShared). Otherwise the L2 answers it alone.

The L1 reports the free of an entry no earlier than the answer of the snoop
parked in it, and ahead of any answer that it sends later. The L2 records
for each marked snoop whether the free of its entry has arrived since the
snoop's first pass, and so tells a released answer from one served at once
(rule C-5). A released answer is forwarded as the L2 specification lists
(section 5.3), with the L1's data, else with the data read at park, else
with none, and a released SnpShared goes to the home as S or S_D whatever
the L1 answered. An answer served at once is completed as for a plain snoop.
The completion pass answers from the L1's answer and the L2 line as they are
then (L2 specification, section 4.4), and for an answer "data in WriteBack"
it first waits for that WriteBack.

6.3 The L2 as home of the L1
----------------------------

The L2 serves one L1 request per line at a time. It fills the L1 from its
own line when it holds the line with the permission asked for, in E when it
owns the line and in S otherwise. Otherwise it first sends ReadShared or
ReadUnique to the home. The L1 fill and the L2's CompAck leave in the step
that installs the home's fill. The L2 gives the L1 the guarantees of the
home. It sends no snoop or recall of a line whose L1 fill is unacknowledged,
never two at a time, and it neither takes an L1 request nor fills the L1
while a snoop or recall of the line is in service. It takes every L1
WriteBack whatever the state of the line, as the home does under rule M-2,
and answers it with WbAck.

The L1 drops clean lines without a message, and the L2 clears its record when
the L1 asks for the line again. The L1 never evicts a line that has an entry,
made or asked for (rule C-3). The L2 chooses its victim among lines without a
mirror entry, so it never parks its own replacement. When the record says the
L1 holds the victim, the L2 recalls it with an unmarked SnpUnique, and a home
snoop of the line waits until the recall is answered. The WriteBack of a
dirty L2 victim leaves in the step that evicts it.

6.4 Channels
------------

The messages of the model are listed below. As in the message model, each
kind has one slot per core and line, and the receiver takes the slots in any
order. The free report and the entry request of one line travel in order, as
on one REQ channel, so a new request never overtakes the free report of the
previous entry. The free report and the snoop answer of one line are also
taken in the order in which they were sent.

============  =============================================================
Direction     Messages in the model
============  =============================================================
L1 to L2      ReadShared, ReadUnique, WriteBack with its data, entry request
              (load or store), free report, snoop answer, CompAck
L2 to L1      SnpShared or SnpUnique (marked or unmarked, a recall is an
              unmarked SnpUnique), fill, WbAck, entry grant or refusal
L2 to home    ReadShared, ReadUnique, WriteBack with its data, snoop answer,
              CompAck
home to L2    SnpShared, SnpUnique, fill, WbAck
============  =============================================================

6.5 Programs
------------

The programs are given in the start states and are listed below. Line x is
below line y, and both start at 0. Core 0 starts with y in M in its L1 and in
E in its L2, with the home recording core 0 as the owner, so that its entry
request, a home snoop and its L1 WriteBack can meet on y.

====  ======================  ======================  ====================
Test  Core 0                  Core 1                  Outcome forbidden
====  ======================  ======================  ====================
0     sw x=1; sw y=1          lw y; lw x              y=1 and x=0
1     sw x=1; fence; lw y     sw y=1; fence; lw x     both loads 0
====  ======================  ======================  ====================

In test 0 the store to y asks for a store entry while x misses, and the
SnpShared caused by core 1's ReadShared of y parks on it. In test 1 core 0's
load of y asks for a load entry, and the SnpUnique caused by core 1's
ReadUnique of y parks on it. Each run has one eviction, of an L1 line or of
an L2 line, in either core.

6.6 Sizes and limits
--------------------

The model has 2 cores, 2 lines, programs of up to 3 operations, 1 RRB entry
per core, data values 0 and 1, and one eviction a run. Only y can have an
entry, because an entry needs an older incomplete store at a lower line. The
model leaves out the following:

* Everything that the message model leaves out (section 2.5), and the L1's
  replacement slot. Evictions are voluntary and no fill parks.
* Cycles, the 8-cycle bound, credits and the answer reservation at either
  level.
* An L1 answer I to a released SnpShared. A store entry keeps its line in E
  or M at the L1, so the L1 answers S or S_D, and the forward of an answer I
  as S is not reached. A SnpShared served at once is answered I.
* Room in the L2 set. The grant takes it as given, and the L2 victim is
  voluntary, so the pinned-way case of design review finding DR-35 is not
  reached.
* A load entry that a store turns into a store entry, which needs a request
  of its own. A store to a line with a load entry drains in order, and no
  program reaches the case.
* A second entry for a line, and an entry index reused for another line, so
  a marked snoop of an earlier entry never reaches a later one.
* The L2's queued WriteBack and the home's wait for the L2's CompAck. Both
  leave in the step that makes them, and the home's later steps can still be
  delayed at will, so no behaviour of the cores is lost.
* Fill errors and the hold of a snoop after an LR.

6.7 Properties
--------------

The properties checked are listed below. A message that its receiver does not
expect in its current state stops the model with an error.

==============================================================  ===========
Property                                                        Checked by
==============================================================  ===========
At most one core holds a line in E or M, in its L1 or its L2    invariant
The L2 holds every line of its L1, in E or M when the L1 does,  invariants
and its record covers the L1 state
Every valid L1 copy, fill, WriteBack, snoop answer and load     invariants,
value equals the latest write of the line. An L2 copy does so   assertions
whenever the L1 cannot hold newer data
Only TSO outcomes for the programs of section 6.5               invariants
No snoop or eviction takes data that holds a store written      assertion
past an older incomplete store
No line is invalidated under an RRB entry, or downgraded under  assertion
a store entry
Every RRB entry is mirrored with its type, covers a line held   invariants
by the L1 and the L2, and has an older incomplete store
A grant finds the line held by the L1, as owner for a store     assertion
The L2 never evicts a line with a mirror entry                  assertion
The home records every L2 copy, and holds the latest value of   invariants
a line that no L2 owns
A released answer finds the L2 line as it was at park, and its  assertions
forward equals the answer of the completion pass
No stuck state with work pending (deadlock)                     search
Every state can reach the end of both programs                  liveness
==============================================================  ===========

The liveness property runs in rumur's pass after the search, on one thread,
and CHECK_PROGRESS set to false leaves it out.

6.8 Results
-----------

The model passes with the rules of section 6.9 in place. The result of
``make model-grf_l2msg`` is listed below. It was run on 2 threads at a load
average of 3 to 5.

=======  ==========  ============  ========  ========  ============================
Model    States      Rules fired   Wall      CPU       Result
=======  ==========  ============  ========  ========  ============================
Cluster  1,210,537   5,095,358     131 s     184 s     no error, all covers reached
=======  ==========  ============  ========  ========  ============================

In a run of the whole ``make model`` at a load average of 3 to 10 the same
search took 136 s of wall time (191 s of CPU), and the liveness pass was part
of both runs.

Rules C-1 and C-2 were found by the search. Rules C-3, C-4 and C-5 were
written into the model before its first run, from the architecture's
description of the check, and the runs below show the failure each one
prevents. Each rule was checked by a run with only its switch set to false,
with CHECK_PROGRESS set to false and the flags of ``make model``. Every such
run fails, and the trace it prints is the case of section 6.9, for C-4 in
its form with a SnpShared in test 0. The number of states varies by a few
percent from run to run, because two threads share the search.

========================  =====  ============================================  =========
Switch set to false       Rule   First failure                                 States
========================  =====  ============================================  =========
GRANT_AFTER_COMPACK       C-1    grant for a line the L1 does not own, after   16,094
                                 a recall (test 0)
MARK_WHERE_HELD           C-2    deadlock in test 0                            650,927
ENTRY_REQUEST_PINS        C-3    grant for a line the L1 does not own, after   265
                                 an L1 eviction (test 0)
MARKED_PARKS_ON_REQUEST   C-4    grant for a line the L1 does not own, after   2,629
                                 a marked snoop overtook the grant (test 0)
AT_ONCE_AS_PLAIN_SNOOP    C-5    the home holds a stale value of a line that   155,525
                                 no L2 owns (test 0)
========================  =====  ============================================  =========

The first form of the model allowed one L1 and one L2 eviction in every run,
and its search had passed 6.4 million states after 300 s without an end. The
two tests searched one at a time, with one kind of eviction each, came to 5.0
million states together. Taking the L1's request at the L2 in the same step as
the fill or the request to the home, one eviction a run of either kind, and
the L2's WriteBack and CompAck sent in the steps that make them brought the
search to its present size.

6.9 Rules found
---------------

Each failure found with the check as first described is listed below with
the rule that fixes it. The cluster tests named are written (test plan,
section 9.2) and have not run, because grf_cluster is not in the tree.

.. list-table::
   :header-rows: 1
   :widths: 6 40 34 20

   * - ID
     - Failing case
     - Rule added
     - Cluster test
   * - C-1
     - Core 0's store to y asked for a store entry while y was in M. The L2
       chose y as its victim and recalled it, the L1 answered with its data,
       and the store's ReadUnique brought y back through the home. The entry
       request was still in flight. It reached the L2 after the new L1 fill
       had left and set the record to E, and it was granted before the L1 had
       installed the fill.
     - The L2 refuses an entry request while the L1's fill of the line is
       unacknowledged.
     - ``test-cl-entry-request-after-refill``
   * - C-2
     - Core 0's store entry for y was released and freed, and the L1 wrote y
       back. The L2 took the WriteBack before the free report, so the mirror
       entry was still there when core 1's ReadShared caused a SnpShared. The
       L2 marked it and sent it to the L1, which answered "data in
       WriteBack". The L2 waited for a WriteBack it had already taken, and
       both cores stopped.
     - A home snoop is marked only where the inclusion record says the L1
       holds the line. Otherwise the L2 answers it alone, from the data the
       WriteBack brought.
     - ``test-cl-snoop-after-free-and-writeback``
   * - C-3
     - Core 0's store to y asked for a store entry, and the L1 then evicted
       y, which was dirty. The L2 granted the request before the WriteBack
       arrived, because its record still said E, and the grant reached an L1
       that no longer held y.
     - A line with an asked entry is pinned like one with a made entry. The
       L1 neither evicts it nor drops it.
     - ``test-cl-evict-during-entry-request``
   * - C-4
     - Core 0's load of y asked for a load entry, which was granted. Core
       1's ReadUnique of y caused a SnpUnique, which the L2 marked and which
       overtook the grant. The L1 had no entry yet, so it served the snoop at
       once and lost y. The grant then made an entry for a line the L1 no
       longer held.
     - A marked snoop parks in the home slot of an asked entry as in a made
       one. A refusal serves whatever is parked in the entry.
     - ``test-cl-marked-snoop-before-grant``
   * - C-5
     - Core 0's store entry for y was released with nothing parked, and the
       L1 wrote y=1 back. Core 1's SnpShared of y was marked because the free
       report had not yet arrived, and the L2 read no data because its line
       was clean. The L2 took the WriteBack, and the L1, which no longer held
       y, answered I once its WbAck was back, or "data in WriteBack" before.
       The L2 forwarded the answer from its line as it was at park, as S
       without data, so the home kept y=0. Had the forward passed the L1's I
       on, the home would also have dropped core 0 while its L2 kept y in S.
     - The L1 reports the free of an entry no earlier than the answer of the
       snoop parked in it. An answer that reaches the L2 after the free of
       its entry was served at once, and the L2 completes it as a plain
       snoop, from the L1's answer and its own line after any WriteBack of
       the line. Only a released answer is forwarded from the state at park.
     - ``test-cl-marked-answer-in-writeback``

6.10 Decisions
--------------

The points that the architecture leaves open for the L2 and that the model
had to settle are listed below.

* The L1 allocates its entry when it asks, with the pointer and type, and
  the operation neither drains nor completes in order until the answer
  arrives.
* A refused operation does not ask again.
* An operation that joins an entry without changing its type does not ask.
* The free report and the entry request of one line travel in order.
* The L2 grants E to a ReadShared of the L1 when the L2 owns the line.
* The L1 fill and the L2's CompAck leave in the step that installs the home's
  fill.
* The L2 takes an L1 WriteBack whatever the state of the line, and a snoop or
  recall that waits for it is finished with its data.
* The free of an entry with a parked snoop leaves in the step of its answer,
  and the forward of a released answer and its completion pass are one step.
* A recall is an unmarked SnpUnique, never for a line with a mirror entry,
  and a home snoop of the line waits until it is answered.
* A home snoop that must reach the L1 waits while the L1's fill of the line
  is unacknowledged.
* The L2 neither takes an L1 request nor fills the L1 while a snoop or recall
  of the line is in service.
* A clean L1 line is dropped without a message, and the L2 clears its record
  when the L1 asks for the line again.

7 Running
=========

``make model`` builds each model into ``build/``, compiles the C output with
``-O2 -mcx16`` and runs it on ``MODEL_THREADS`` threads (2 by default) with
rumur's default deadlock detection, under a limit of 300 s of wall time. On a
heavily loaded machine the message model can reach that limit (section 4.2).
Every model toggles a ghost bit in its final state, so that only a state with
work left can count as a deadlock. A model passes when rumur reports no error,
every cover point is reached and the verifier exits with status 0. rumur
counts an unreached cover point as an error. To see a counterexample of
section 5 or 6.9 again, set its switch to false and run the model once more.
rumur prints the trace of the first failure.
