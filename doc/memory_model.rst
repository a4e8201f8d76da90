===============================================
Griffin-LSU Memory Model and Request Reordering
===============================================

1 Modes
=======

The mode is selected per hart in the MODE register. A write requests a change,
which takes effect in the first cycle in which the SB and the RRB are both
empty. A write of the active mode requests no change and withdraws a pending
one. While a change is pending no RRB entry is made, the SB drains in
order, and committed stores move from the SQ into the SB only up to the
youngest store named by an RRB pointer; younger committed stores wait in the
SQ, where they are still forwarded. The change therefore completes once the
entries left are released.

The rules of the three modes are compared below.

================  ===============================  =======================  =========================
Rule              RVWMO                            TSO, in-order drain      TSO with RRB
================  ===============================  =======================  =========================
SB drain          any owned entry; same-line       head entry only          head entry, or an owned
                  order and fences kept                                     entry whose may-bypass
                                                                            bit is set
Coalescing        into any undrained same-line     tail entry only          tail entry only
                  entry with no fence between
Load-load         a performed, incomplete load is  a performed, incomplete  as TSO
                  squashed when its line is lost   load is squashed when
                  and an older load to the same    its line is lost
                  line is unperformed
Store-load        FENCE W,R and atomics            FENCE W,R and atomics    a load held by a fence
                                                                            may complete past older
                                                                            incomplete plain stores
FENCE.TSO         orders R-RW and W-W              no effect                no effect
AMO, LR, SC       aq and rl as specified           full fence               full fence
================  ===============================  =======================  =========================

In the fence sets a device load is in I and a device store in O, in every
mode. Device accesses are performed one at a time in program order, and only
once every older store-type op is complete and every older load has completed,
so R and W in a predecessor set need no more for a device successor. A fence
with I in its predecessor set holds the younger loads in its successor set
until every older load, a device load included, has returned its data. A fence
with O in its predecessor set is complete only once every older device store
has its write response. Until then it stays at the head of the SQ, so no
younger store-type op is performed or written into the cache, and a younger
load in its successor set (R or I) does not complete.

A line is lost when an invalidating snoop or an eviction is applied to the
cache in the maintenance pipe, not when a snoop is parked. A load held by a
fence that performed early is squashed when its line is lost. A downgrade does
not lose the line for loads. Ownership (ReadUnique) may be requested for any
SQ or SB entry in every mode; only the write into the cache is ordered. In
every mode an AMO, LR or SC waits until no older store to its line is left in
the SQ or the SB. In the TSO modes a failed SC is a full fence as well. The
LR/SC reservation covers one 64-byte line.

An AMO, LR or SC takes the fence rules of the mode in force in the cycle in
which its order check passes, and a pending change counts as TSO there. A
MODE write that arrives later does not withdraw the request, which is already
offered to the maintenance pipe and must be held until taken.

2 Store sequence numbers
========================

Every store-type op takes a store sequence number (SSN) at allocation. An SSN
is incomplete from allocation until its op is written into the cache (store),
dropped after a fill error (store), performed (AMO, LR, SC, device store
accepted by the device queue) or reaches the oldest position (fence). A fence
with O in its predecessor set completes only once, in addition, no older
device store awaits its write response. The SB reports the oldest incomplete
SSN every cycle. A pointer p is satisfied when every SSN up to and including p
is complete.

On a flush, numbers of removed ops are reused. In the flush cycle the SQ
reports the youngest surviving SSN and the RRB moves every pointer that names
a removed op back to it.

3 Request reorder buffer
========================

3.1 Entries
-----------

An RRB entry holds the block address, the way that holds the line, the
pointer (SSN of the youngest store-type op older than the operation), the
type (load or store), the release group, a home slot for one parked snoop and
a replacement slot for one parked eviction. Every entry pins its way.

An entry is made only in TSO with the RRB, only while no mode change is
pending, and only for a line present in the cache:

1. when an SB entry drains into an owned line while an older store is
   incomplete; or
2. when a load that a fence would hold behind older stores completes while
   they are incomplete. This needs every older store-type op to have its
   address, no older AMO, LR or SC to be incomplete, no older fence with O in
   its predecessor set to be in the SQ, every older load to have performed,
   and the load's line not to have been lost since it performed.

A second operation to a line that has an entry moves the pointer to the
younger of the two and upgrades the type to store, unless the entry holds a
parked request, in which case the operation waits. An operation also waits
when no entry is free, when its set already has GRF_MAX_PINNED pinned ways,
when its release group is full, or when it is older than an open boundary
(section 3.5). A load that waits stays incomplete; an SB
entry that waits drains in order later.

3.2 Address rule
----------------

An operation x may complete past an incomplete store y only if the block
address of x is greater than that of y. The SB keeps a greater-than matrix
that is written when an entry is allocated; each cycle every row is ANDed over
the older incomplete entries to give that entry's may-bypass bit. A load uses
the same compare against the incomplete store-type ops in the SQ and the SB.

3.3 Parking
-----------

Snoops are matched in the maintenance pipe's m1 stage against every entry and
against a drain in d1 to the same line. A SnpUnique that matches any entry,
or a SnpShared that matches a store entry, moves into the entry's home slot,
and the snoop queue goes on with the next snoop. A SnpShared that matches
only a load entry is served at once.

3.4 Release
-----------

An entry is released in the cycle after its pointer is satisfied. A released
snoop enters the maintenance pipe ahead of every other source, one per cycle,
and uses the kept way instead of a tag lookup. A released replacement restarts
its MSHR's fill. An entry with nothing parked is freed on release.

A parked request is answered within 8 cycles, counted from the cycle its last
older store is written into the cache to the cycle its response flit leaves on
RSP out.

3.5 Release groups
------------------

One store's completion can satisfy many pointers at once, but RSP out carries
one response per cycle and DAT out one line per two cycles. The group limit
GRF_RRB_GROUP (two by default) therefore bounds the parked requests that one
write can release, not the number of live entries. The rules are:

1. Entries are made in release groups of at most GRF_RRB_GROUP entries. A new
   entry joins the open group. An operation that moves an existing entry's
   pointer forward moves that entry into the open group, where it counts.
2. When the open group is full, the next SB entry that would drain past an
   older incomplete store, and whose SSN is after the pointer of every live
   entry, becomes the boundary of that group. A new group opens in the same
   cycle, before the boundary drains, so several groups and all sixteen
   entries can be alive.
3. A boundary drains only in order, and only after every request released
   before it has been answered.
4. A boundary is open from the cycle it is marked until it is written into
   the cache. While a boundary is open, an operation older than the youngest
   open boundary makes no entry and joins none. Such an SB entry drains only
   in order, and such a load stays incomplete and completes later in the
   ordinary way.

A load that would make an entry while the open group is full waits. If no SB
entry qualifies as a boundary, the full group reopens once none of its
entries is left and every release has been answered.

Rule 4 closes the case of design review finding DR-25. With groups of two,
stores A to E in program order and A incomplete, B and C drain past A and form
group 0, and E becomes its boundary. If D, older than E and above A, could
then drain and join group 1 with pointer C, snoops parked on B, C and D would
all be released by the write of A, and six dirty beats would leave after the
8-cycle bound.

The bound of section 3.4 follows from the rules. A group is closed by a
boundary whose SSN is after every pointer in the group, and by rule 4 every
pointer of the next group is at or after that boundary. The write that
satisfies a pointer of group g+1 therefore comes no earlier than the write of
boundary g, and by rule 3 that write waits until every request released before
it has been answered. One write thus releases requests of one group only, at
most GRF_RRB_GROUP parked snoops and as many replacements, and none of an
earlier group is still unanswered. Released replacements restart fills and
send nothing on RSP out. The released snoops enter the maintenance pipe ahead
of every other source, one per cycle, so with two of them the second response
leaves within the 8 cycles. The largest parked-answer latency kept by the
block (PARK_WORST) must stay at most 8 in every test.

3.6 Answer reservation
----------------------

The 8 cycles leave no time to wait for the home, so a released answer must
find an RSP-out credit and room in grf_coh when it leaves the maintenance
pipe. The unit reserves both before the store that releases it is written:

1. Every snoop that can still become a released answer of the next release
   group holds an RSP-out credit. These are the snoops in the RRB home slots,
   those in the maintenance pipe and the one offered by the snoop queue,
   counted up to GRF_RRB_GROUP, and in addition every released snoop between
   its grant into the pipe and its flit on RSP out. CompAcks and plain snoop
   answers use only the credits above this reservation.
2. Released answers have their own response and data buffers of
   GRF_RRB_GROUP entries each, which the reservation of rule 1 also counts,
   and they leave RSP out and DAT out ahead of every other flit.
3. A snoop leaves the snoop queue only when its answer has room either way,
   in the plain buffers if it is answered at once and under rule 1 if it
   parks. grf_coh therefore takes every answer from the pipe in the cycle it
   arrives, and no released answer waits behind a plain one.
4. A pointer is satisfied only when the oldest incomplete store-type op
   completes, and an out-of-order drain never completes it. Every event that
   can complete the oldest incomplete op takes place only while the unit
   holds the credits and the buffer room reserved under rules 1 and 2
   (``coh_resv_ok``).

The events that complete an SSN, and where each waits for ``coh_resv_ok``,
are listed below. A fence completes when it becomes the oldest op, by the
drain in order or the leave of the SQ head that makes it so, and waits with
that event. A fence with O in its predecessor set may instead complete at
the SQ head when the last older device store has its write response.
grf_atom withdraws its report of a device store awaiting its response only
while ``coh_resv_ok`` is high, so this completion waits as well.

==========================================  ========  ==========================================
Event                                       Unit      Held
==========================================  ========  ==========================================
Store written by a drain in order           grf_sb    offer of the drain in d0
Store dropped after a fill error            grf_sb    drop, the entry kept until then
AMO, LR or SC performed                     grf_atom  offer to the maintenance pipe
SC failed before the pipe                   grf_atom  order check
Device store taken by the device queue      grf_atom  taking it
Fence with O at the SQ head, when the last  grf_atom  withdrawal of the report of a device
older device store has its write response             store awaiting its write response
Fence, performed op or op with an           grf_sq    leave of the op ahead of it from the SQ
exception at the SQ head                              head, except a store's commit into the SB
==========================================  ========  ==========================================

No RRB pointer names a fence with O in its predecessor set, or a younger op,
while that fence is in the SQ. No load behind it makes an entry, and no
younger store leaves the SQ before it. Its wait for the device therefore
holds back no parked request, and the bound of section 3.4 holds.

Rule 1 counts every snoop that may park, the snoop on offer included, so a
snoop that parks between the releasing drain and its write is covered as
well. The count is capped at GRF_RRB_GROUP because a write releases one group
only, and by rule 3 of section 3.5 the next group is released only after the
answers of the one before have reached grf_coh. A home that returns credits
slowly therefore holds back the releasing store, never the answer, and the
bound of section 3.4 holds for every credit return time.

No wait cycle is added that could close a cycle of waits. An event held by
rule 4, a snoop held by rule 3, and a CompAck or plain answer held by rule 1
each wait only for credits to come back from the home, or for released
answers and data that already hold their credits and leave first. A released
answer needs only the maintenance pipe, which it enters ahead of every other
source, and its reserved credit, so no held event is on its way. While one
group is answered and more snoops than GRF_RRB_GROUP are parked or in the
pipe, the reservation reads short until those answers have left. The home
returns every credit without waiting on this unit, and the reservation never
exceeds the credits the unit owns (at most GRF_RRB_GROUP answers owed and
GRF_RRB_GROUP reserved, four with the default group of two). While no release
is in flight, at most GRF_RRB_GROUP credits are reserved, so CompAcks, plain
answers and the snoop queue keep moving while requests are parked.
Write-backs and plain snoop data are never held for a released answer,
because the 8 cycles end at the RSP-out flit and the released data has its
own buffer, so DAT-out credits are not reserved.

A flush can satisfy a pointer without completing any op: it moves the
pointer back to the youngest surviving store, which may already be
complete. A flush is not held, because the core does not wait for it.
Such a release follows no store write, so the bound of section 3.4 does
not apply to it, and its answer waits for the home when the reservation is
short.

4 Deadlock and forward progress
===============================

The address rule prevents a cycle of parked requests between cores, because
every wait-for edge goes to a strictly greater block address. The rules
below close the remaining cycles.

1. A load completes past older stores only after every older load has
   performed. Otherwise a store that waits for an older load to retire could
   close a cycle outside the address rule.
2. One MSHR is kept for the oldest operation: the oldest incomplete store-type
   op, or the oldest load when there is none. Prefetches never use the last
   two free MSHRs.
3. At most GRF_MAX_PINNED ways of a set are pinned; an operation that would
   pin another waits.
4. Victim choice takes the PLRU way among invalid ways first, then unpinned
   ways. If the PLRU way is pinned, the eviction parks in that entry's
   replacement slot only when every operation waiting on the MSHR is a load
   or a store younger than the entry's pointer and the MSHR is not the kept
   one; otherwise the next unpinned way in PLRU order is taken. If a store at
   or older than the pointer later merges into that MSHR, the parking is
   withdrawn and the next unpinned way is taken. A fill parks only while no
   other read of the unit holds fill data (from its first beat to its
   CompAck), so at most one fill is parked at a time. A prefetch whose victim
   would be pinned is dropped. Ways reserved by another unfinished fill are
   never chosen.
5. A replacement stays parked for at most GRF_REPL_PARK_LIMIT cycles. If its
   entry has not been released by then, the parking is withdrawn and the fill
   takes the next unpinned way in PLRU order without parking again. No
   CompAck and no answer to the home therefore waits on an RRB release.
   Otherwise two cores can hang: a fill of line B on core 0 parks behind an
   entry that waits for an older store to line C, while core 1 parks a fill of
   C behind an older store to B, and the home holds each line until the other
   core's CompAck. The address rule does not order B and C.
6. A write-back buffer entry frees its data once its two beats are sent and
   keeps its address in the tracker until WbAck. A line with an RRB entry is
   never evicted unparked, so the write-back buffer never waits on a parked
   request.
7. Parked snoops leave the snoop queue, so the queue keeps draining and its
   credits keep returning. A snoop waits in the queue only for room for its
   answer (section 3.6), which the home's credit returns make.
8. A fill's CompAck is sent after the operation that caused the miss has used
   the line, or after 16 cycles. Fills are served and CompAcks sent oldest
   first, so no fill waits for a younger one.
9. After an LR, a snoop to the reserved line waits in the snoop queue for at
   most 64 cycles, counted from the cycle in which the LR sets its
   reservation, while other snoops pass it.
10. Snoop responses and CompAcks travel on RSP out, which never waits for REQ.
11. A flush moves RRB pointers that name removed stores back to the youngest
    surviving store.
12. A pending mode change keeps moving committed stores into the SB up to the
    youngest store named by an RRB pointer.

5 Configuration 1
=================

5.1 Where the reorder check is made
-----------------------------------

With GRF_L2 = 1 the unit connects to the private L2, and the reorder check
of section 3.3 is made at the L2's snoop port against a mirror of the RRB
entries. The maintenance pipe no longer matches snoops against the RRB
entries or against out-of-order drains in m1. A snoop parks only when the L2
has marked it. The same-line interlock of a snoop and an in-order drain
(interface specification, section 4) stays, and so do the RRB, its
pointers, release groups, pins, replacement slot and release timing.

5.2 Entry requests
------------------

In TSO with the RRB the unit asks the L2 before it makes an entry in either
case of section 3.1, and before a second operation turns a load entry into a
store entry. An operation that moves a pointer without changing the type
needs no request. The unit checks its own conditions first (a free or
matching entry, the pin cap, the release group and the open boundary of
section 3.5) and then waits for the answer. The L2 grants the request only
if the L1 holds the line (as owner for a store entry) by its record, no
snoop or recall of the line is in progress in the L2, and the L2 set has
fewer than seven pinned ways. A grant and every later snoop of the line are
ordered in the L2's pipeline, so a snoop either finds the mirror entry or
was finished before the grant.

A refused SB entry drains in order later, and a refused load stays
incomplete and completes later in the ordinary way. Neither makes an entry.

5.3 Marked snoops
-----------------

An invalidation that matches any entry, or a downgrade that matches a store
entry, reaches the unit marked with its entry index. The unit puts it into
that entry's home slot without a match of its own. A marked snoop that
arrives after its entry was released (the entry is free, or holds another
line) is served at once, which is correct because its older stores are
complete. Every other snoop is served at once.

5.4 Release and the bound
-------------------------

Release and the answer are as in section 3.4. The answer goes to the L2,
which forwards it to the home in the next cycle, with the L2's own data
when its copy is dirty and the L1 answered without data. The bound of 8
cycles is counted from the cycle in which the last older store is written
to the cycle in which the answer leaves the L2 for the home, so the unit's
share is at most 7 cycles. The answer reservation of section 3.6 is kept at
both levels. In rule 4 of that section an in-order drain also waits for the
L2's reservation flag.

5.5 Deadlock
------------

The rules of section 4 hold unchanged. The L2 adds its own: it never parks
its own replacement, it never recalls a pinned line, it answers every
request of the unit through a tracker of its own, and it gives the unit the
guarantees of the home.
