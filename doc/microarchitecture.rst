=============================
Griffin-LSU Microarchitecture
=============================

1 Units
=======

Griffin-LSU is built from ten units under ``grf_top``. The units talk only
through ``grf_top`` and every unit-to-unit signal is listed in section 4. Sizes
and encodings come from ``rtl/include/grf_params.vh`` and
``rtl/include/grf_defs.vh``, and a signal width given below as a name refers to
those files.

The units and their main storage are listed in the following table.

=========  =========================================================  ==============================
Unit       Job                                                        Main storage
=========  =========================================================  ==============================
grf_lq     load allocation, issue and replay selection, completion,   32 entries, line-address CAM
           order-violation check, snoop and eviction squash
grf_sq     store-type allocation, store sequence numbers, byte        24 entries, dword-address CAM
           forwarding, ownership hints, commit into the SB
grf_sb     committed stores, coalescing, ownership requests, drain    16 line entries, greater-than
           scheduling, may-bypass bits, oldest incomplete store       matrix
grf_rrb    request reorder buffer: entries, parking, release          16 entries, line CAM
grf_dpipe  two load pipes, store pipe, maintenance pipe, tags, MESI   64 data macros, 4 tag macros,
           state, way prediction, data banks, alignment               state and hash flops
grf_mshr   eight MSHRs, secondary-miss merge, fill sequencing,        8 entries, 4 x 64 B, 8 addresses
           write-back buffer and tracker
grf_coh    channel credits, snoop queue, WriteBack and snoop          8-entry snoop queue
           responses, victim choice
grf_atom   LR/SC reservation, AMO sequencing and ALU, fences on the   reservation, device queue
           device path, AXI4 master
grf_pf     stride prefetcher                                          stream table
grf_regs   APB registers, mode changes, error status, counters        registers, counters
=========  =========================================================  ==============================

2 Pipes and stages
==================

2.1 Load pipes
--------------

Each of the two load pipes has four stages and its own tag copy.

======  ===================================================================
Stage   Work
======  ===================================================================
s0      LQ selects the load (a replay or a new load straight from the
        port); the set index is muxed to the pipe's tag macro and decoded
        into a one-hot set select.
s1      Tag row out of the macro and compared; state and way-prediction
        hashes of the set read and compared (predicted way); SQ and SB
        address compares; byte selects of the alignment formed; the
        predicted way's row is clocked into the load's data bank.
s2      Data captured; prediction checked against the tag hit; SQ and SB
        choose forwarding sources per byte; bytes merged, aligned and
        sign-extended into the result register; a miss requests an MSHR.
s3      The outcome goes to the LQ and the data to the core port.
======  ===================================================================

A load whose hash matches no valid way misses without reading data. A
mispredicted load, or one that loses its bank, replays with the way known.

The state and the hashes of a set are read together in s1, so a way filled
while the load was in s0 is already predicted with its new hash. A load in s1
or s2 is overtaken, and replays, when a SnpUnique or a fill names its line, or
when an eviction names its set and the victim way is the way of the load's own
tag hit. The pipes apply a flush one cycle after the port, in the same cycle
as the LQ and the SQ. A load is removed when the top bit of its ROB tag minus
the flush tag is clear. A load in s1 or s2 of the apply cycle is checked at
once, and a load in s0 of the apply cycle is checked in s1 against registered
copies of the flush.

2.2 Store pipe
--------------

The store pipe has the third tag copy. It does two jobs in alternate slots:
the lookup of an issued store (t0 tag read, t1 compare and state read, hint
returned to the SQ in t2) and the drain of an SB entry. A lookup is not taken
while a first fill pass that chose a victim is in m2, because that pass may
write the tags. The ready is formed from registers, so a lookup also waits in
the rare cycle in which such a pass is stopped.

======  ===================================================================
Stage   Drain work
======  ===================================================================
d0      SB selects an entry from its ownership hint and the drain rules;
        an out-of-order drain makes or updates its RRB entry at the end of
        d0.
d1      State of the hinted way is read from the state flops, bypassed
        from the maintenance pipe's pending update of that set and way; a
        drain whose way is no longer M or E is cancelled. The bank writes
        are clocked at the end of d1 with byte-lane enables, so a drain
        never reads the array. E is set to M.
d2      Completion or cancellation is reported to the SB.
======  ===================================================================

2.3 Maintenance pipe
--------------------

The maintenance pipe has the fourth tag copy. Its sources in fixed priority
are: released snoops, fill writes, new snoops, victim and snoop data reads,
AMO, LR and SC, then prefetch and ownership probes, with an anti-starvation
counter that raises the lowest class after 16 lost cycles.

======  ===================================================================
Stage   Work
======  ===================================================================
m0      Source selected with one-hot grants; set index to the tag macro
        and to a one-hot set select.
m1      Tag row compared and state read; a snoop is matched against the
        RRB entries and against a drain in d1 to the same line; a fill
        asks for its victim.
m2      State and tag update; victim chosen; data banks read (a whole
        line in one cycle, for a dirty snoop hit or for any fill pass
        that chose a victim); line-lost broadcast.
m3      Fill data written and fill broadcast; snoop response and data to
        grf_coh; victim data to the write-back buffer; AMO old value out
        and registered in grf_atom.
m4      AMO new value formed in grf_atom from the registered old value,
        and written.
======  ===================================================================

While a snoop is parked, no fill or AMO starts in a cycle in which a drain is
in d1 or in the cycle after its write, unless its class is starving, so that a
released snoop enters m0 two cycles after the releasing write. In grf_coh a
released snoop's response goes ahead of every other flit, on credits and
buffer room reserved before the release (section 4.12).

The banks that an operation holds in m2 are registered at the end of m1. The
banks of the next cycle, which drains and the bank clock gates look at in d0,
come from registers and the state flops only: a snoop in m1 to a set that
holds a dirty way, and every first fill pass, count as whole-line users. The
victim way from grf_coh arrives in m2 and only selects among verdicts that
were formed for every way, so it never passes through the state or tag reads.
The room in the write-back buffer (``mshr_wbb_free``) is sampled in m1. Only
this pipe fills that buffer, and the previous fill pass wrote its victim no
later than that cycle, so the sample cannot overstate the room in m2.
A fill pass with a victim reads the line even when the victim proves clean or
the pass stops.

The fill request of the MSHR is checked against every fill-progress entry
before its index picks one, and the source choice is made for both values of
that request, which then selects the result.

A fill writes each beat as it arrives; its first pass picks the way and later
passes write the remaining beats. After a fill pass the pipe starts nothing
for two cycles, and after an AMO for three. A released snoop reads its tags
again instead of trusting the kept way, because the way can have been refilled
between the entry's creation and a victim choice made in the same cycle.

A snoop in m1 that meets an out-of-order drain to its line in d1 parks,
because the drain's entry is already in the RRB. A snoop that meets an
in-order drain to its line in d1 returns to m0 in the next cycle with top
priority, so it reads the line after the drain's write. A drain in d0 whose
line is held by a snoop in m1 or m2 waits, and so does one whose line has a
released snoop offered to m0, granted or not. A victim in m1 is matched against the RRB entries and a
drain in d1 like a snoop. A snoop counts a drain in d1 only if the drain
passes its state check.

2.4 Modules of grf_dpipe
------------------------

The pipes and arrays of grf_dpipe are split into the modules listed below.

====================  ==================================================================
Module                Contents
====================  ==================================================================
grf_dpipe             arrays, data banks and the four pipes wired together
grf_dpipe_ld          one load pipe, s0 to s3
grf_dpipe_st          store pipe, lookups (t0 to t2) and drains (d0 to d2)
grf_dpipe_mp          maintenance pipe, m0 and m1, bank use and fill progress
grf_dpipe_mp_sel      source choice of m0 with the starvation counters
grf_dpipe_mp_m2       stage m2: snoop outcome, victim, tag and state writes, broadcasts
grf_dpipe_mp_out      stages m3 and m4
grf_dpipe_snprsp      snoop answer queue
grf_dpipe_fill        fill progress and fresh-line markers per MSHR
grf_dpipe_state       MESI, way-prediction hash, PLRU and prefetched-line flops
grf_dpipe_pfm         first demand use of prefetched lines
grf_dpipe_tags        four tag copies
grf_dpipe_data        data banks and their arbitration
grf_dpipe_bank        one data bank with its clock gate and lane macros
====================  ==================================================================

2.5 Load queue
--------------

The LQ keeps its 32 entries as a ring from the head. Every age decision is a
log-depth prefix over the two halves of the ring, split at the head by a
registered vector whose bit e is set when entry e is at or above the head. No
scan starts with a compare against the head pointer.

The LQ holds several views of its entries in registers so that no scan takes a
core input or another unit's output at its start. These registers are listed
below.

=====================  ==============================================================
Register               Content
=====================  ==============================================================
``older_perf_q``       no older load is unperformed, from the next-state view of the
                       previous cycle taken before pipe moves, completion,
                       retirement and flush
``older_unissued_q``   some older load has not issued its address
``oldest_unperf_*``    oldest unperformed load, kept one-hot and encoded after the
                       register, and whether one exists
``from_head_q``        split of the ring at the head
``wr_ok_q``            the load's W-R barrier is satisfied (one per entry), from
                       ``sb_ssn_oldest`` of the previous cycle
``rr_ok_q``            the load's R-R barrier is satisfied (one per entry)
``addr_known_q``       every older store-type op has its address (one per entry)
``flush_ssn_q``        ``sq_flush_ssn`` of the previous cycle, which clamps the
                       latest W-R barrier before the next load copies it
=====================  ==============================================================

A barrier or an address check seen a cycle late only delays a completion,
because each of them only ever clears for a load that stays. The issued and performed views that feed the scans are formed
directly from their causes (allocation, result, fill error, device
completion), not from the encoded next state. They leave out the issues of the
same cycle, so a load counts as unissued, and a misaligned load as
unperformed, for one cycle more than its state says.

The LQ registers ``core_flush_valid`` and ``core_flush_rob`` and applies the
flush in the next cycle (interface specification, section 3.4), as do the SQ
and the load pipes. An entry is removed when the top bit of its ROB tag minus
the registered flush tag is clear, and the oldest removed entry is the one
whose lower neighbour is kept (or the head), so the counts and the tail of
the next cycle need no scan. A load in s0 of the apply cycle is checked
against the removal in s1, from a registered copy of the removal vector.

A device load that grf_atom has already taken is not recalled by a flush, and
its read is still performed on the bus. From the apply cycle until that read
finishes, the LQ holds ``lq_dev_kill`` high, and the top masks
``atom_ld_data_valid`` with it before load pipe 1, so the data of the removed
load never reaches the core port. Its completion is dropped in the LQ.

A free entry at the tail, and the free entry after it, take the fields of
the two allocation slots (ROB tag, pointer and barrier copies) in every cycle.
A free entry also clears its state fields, its marks, its address check and
its column of the same-line order matrix. An allocation therefore only sets
the valid bit and the state, and ``core_ld_alloc_valid`` reaches no wide
write enable. The order matrix is clocked in every cycle with an allocation,
so the column of a new entry is clear when it is first used.

Issues and load retirements reach the entry states and the address rows one
cycle after the port, from registered copies. A load sent straight into a pipe
is watched in that cycle for store issues and line losses through the
registered port address, and a load that finds no free pipe can be replayed
from the second cycle after its issue. The pipe of a new load is fixed by its
issue port (port n to pipe n, or port 0 to pipe 1 while one replay takes pipe
0), so the address sent to the pipes is chosen from registered state only. With
exactly one replay pending, a load on port 1 therefore waits in the queue.

The same-line order matrix is searched one cycle after the issue, from
registered copies of the issue index and line, so that no address compare
starts at a core port. The row of a load is written whole by its search, and
two loads issued in consecutive cycles are ordered by the search of the
later one. A load performs in s3 at the earliest, so its row is in place
before a completion reads it. The unissued view also leaves out the loads
allocated in the same cycle, which are younger than every other entry.

Completion picks the two oldest entries among the loads that may complete and
the raised order or line-loss marks. A pick that lands on a mark completes
nothing from there on, so a load never completes at or behind a mark in the
cycle the mark is raised. The TSO and RVWMO rules each have their own pick, and
the active mode selects one of the two results. Without a first completion
there is no second one, so the first completion slot then carries the load of
the RRB path, and the second pick never reaches it. The RRB candidate is the
oldest eligible load that passes the address and atomic checks of the same
cycle. Its pointer is selected from registers before it is compared with the
SQ's oldest unaddressed and atomic SSNs, so the SQ's status meets a single
compare. The candidate and query fields load whenever some load is eligible,
because they are read only with ``cand_valid_q`` and ``lq_rrbq_valid``, which
keeps the order check off their write enables. The request checks the load's W-R barrier
against ``sb_ssn_oldest`` of the same cycle. A request made a cycle late from
the registered views was seen to stretch the answer time of a parked snoop past
its bound (make test-top-random4). A result from a load pipe reaches
its entry through a decoded copy of the index of the last stage, which is
met bit by bit with the decoded index of the pipe instead of a compare whose
outcome would fan out to every entry.

2.6 Store queue
---------------

The SQ applies a flush one cycle after the port, from registered copies of
``core_flush_valid`` and ``core_flush_rob``, so ``sq_flush_valid`` and
``sq_flush_ssn`` leave the unit without a path from a core port. The store
issue port is registered as well, and an issue is acted on one cycle after the
port. An issue whose entry has been removed by then is dropped. At commit the
ownership hint is read from registers, and the SB applies the fills and losses
of the commit cycle to the line it takes. ``rrb_max_ptr`` is taken a cycle
late, which is safe because an entry that covers the head store cannot be
released before that store is written. The SQ is split into the parts listed
below.

================  ==============================================================
Module            Content
================  ==============================================================
grf_sq            allocation, issue, commit into the SB, atomics, notifications
grf_sq_ptr        head, tail, commit pointer, counts, SSN numbering and flush
grf_sq_entry      entry state
grf_sq_head       head entry view
grf_sq_status     oldest, unaddressed and atomic ops, line held for an atomic
grf_sq_data       addresses and data behind the clock gate
grf_sq_fwd        forwarding for one load pipe
grf_sq_hint       ownership hints and store lookups
grf_sq_cpl        store-type completions
grf_sq_rrbq       address-rule query
================  ==============================================================

Forwarding chooses the youngest older source of each byte in s1, together with
the oldest supplier and the youngest match, because the address compare leaves
most of that cycle. In s2 the data is merged from the registered sources and
the partial and no-data outcomes are formed. The mask and age order of a
matching entry cannot change between s1 and s2.

3 Arrays
========

The arrays and their macros are listed below.

====================  ========================================  ==========================
Array                 Organization                              Macros
====================  ========================================  ==========================
Data                  8 banks by PA[5:3], 8 byte lanes a bank;  64 x fakeram_512x8
                      row {way, set}
Tags                  4 copies (load 0, load 1, store,          4 x fakeram7_64x256
                      maintenance); row = set, 8 x 32-bit tags
MESI state            2 bits a way                              flops
Way-prediction hash   8-bit XOR fold of PA[43:12] a way         flops
PLRU                  7 bits a set                              flops
Prefetched-line mark  1 bit a way                               flops
====================  ========================================  ==========================

Each lane macro has its own write enable, so a partial store is one write and
no read. Two accesses conflict only when they need the same bank. Two reads of
the same bank and the same row share the read.

The first demand use of a prefetched line in a cycle is reported on
``dp_pf_used_valid`` in the next cycle, and its mark is cleared in that same
cycle. A use of that way in the cycle of the clear is not reported again.
PLRU touches are likewise applied in the cycle after the use. A data-way read
is reported on ``dp_ev_way_read`` in the cycle after the read.

4 Unit interfaces
=================

Every signal below is driven by one unit and named with that unit's prefix.
A stage suffix gives the cycle in which the signal is valid. Signals listed
"for each pipe" are vectors or arrays over the two load pipes. Core-port and
channel signals of ``grf_top`` (see the interface specification) are read by
every unit that needs them and are not repeated here.

4.1 Load issue (grf_lq to grf_dpipe)
------------------------------------

These signals are driven for each pipe in s0.

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
lq_ld_valid_s0          2                 load in s0 of the pipe
lq_ld_idx_s0            2 x LQ_IDX_W      LQ entry
lq_ld_rob_s0            2 x ROB_TAG_W     ROB tag, returned with the data
lq_ld_addr_s0           2 x PA_W          physical address
lq_ld_size_s0           2 x 2             size
lq_ld_signed_s0         2                 sign-extend
lq_ld_ptr_s0            2 x SSN_W         SSN of the youngest older store-type op
lq_ld_way_known_s0      2                 way from an earlier pass, no prediction
lq_ld_way_s0            2 x WAY_W         that way
lq_ld_oldest_s0         2                 oldest operation (may use the kept MSHR)
======================  ================  ==================================================

4.2 Load result (grf_dpipe to grf_lq, grf_pf and the core port)
---------------------------------------------------------------

These signals are driven for each pipe in s3. The data itself leaves on the
core port (``lsu_ld_data_*``) from the same register.

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
dp_ld_res_valid_s3      2                 result for the load in s3
dp_ld_res_idx_s3        2 x LQ_IDX_W      LQ entry
dp_ld_res_kind_s3       2 x 2             GRF_LDRES_DONE, _REPLAY or _FAULT
dp_ld_res_cause_s3      2 x 3             replay cause (GRF_RPL_*)
dp_ld_res_exc_s3        2 x 2             exception for _FAULT
dp_ld_res_way_s3        2 x WAY_W         hit way (DONE) or known way (GRF_RPL_WAY)
dp_ld_res_mshr_s3       2 x MSHR_IDX_W    MSHR to wait on (GRF_RPL_FILL)
dp_ld_res_sq_idx_s3     2 x SQ_IDX_W      SQ entry to wait on (_PARTIAL, _STDATA)
dp_ld_res_fwd_s3        2                 some byte came from an SQ store
dp_ld_res_fwd_ssn_s3    2 x SSN_W         oldest SQ store that supplied a byte
dp_ld_res_hit_s3        2                 DONE load found its line in the cache (way valid)
dp_pf_train_valid_s3    2                 training event for the prefetcher
dp_pf_train_addr_s3     2 x PA_W          its address
dp_pf_train_miss_s3     2                 it missed
======================  ================  ==================================================

4.3 Forwarding (grf_dpipe to grf_sq and grf_sb, and back)
---------------------------------------------------------

The compare runs in s1 and the per-byte choice in s2. The SQ supplies the
youngest older SQ store for each byte. The SB supplies the youngest SB entry
for each byte; every SB store is older than every load in the pipes. SQ bytes
take precedence over SB bytes, which take precedence over the cache.

======================  ================  ===================================================
Signal                  Width             Meaning
======================  ================  ===================================================
dp_fwd_valid_s1         2                 forwarding lookup for the load in s1
dp_fwd_dw_addr_s1       2 x DW_ADDR_W     dword address PA[43:3]
dp_fwd_mask_s1          2 x 8             bytes read
dp_fwd_ptr_s1           2 x SSN_W         load's pointer; SQ stores at or before it are older
sq_fwd_mask_s2          2 x 8             bytes supplied by the SQ
sq_fwd_data_s2          2 x 64            their data, in dword lanes
sq_fwd_partial_s2       2                 some bytes covered by an older SQ store, some not
sq_fwd_nodata_s2        2                 a covering older store has no data yet
sq_fwd_wait_idx_s2      2 x SQ_IDX_W      entry to wait on for either case
sq_fwd_ssn_s2           2 x SSN_W         oldest store that supplied a byte
sb_fwd_mask_s2          2 x 8             bytes supplied by the SB
sb_fwd_data_s2          2 x 64            their data
======================  ================  ===================================================

4.4 Store lookup and hints (grf_sq, grf_dpipe)
----------------------------------------------

An issued store is looked up in the store pipe. A hint is never older than
the state at the start of the cycle in which it is delivered. A lookup that
finds the line missing or shared requests ownership (ReadUnique) itself on
the store pipe's MSHR port; if no MSHR is free the SB asks again later.

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
sq_lkp_valid_t0         1                 lookup request
sq_lkp_idx_t0           SQ_IDX_W          SQ entry
sq_lkp_line_t0          LINE_ADDR_W       line address PA[43:6]
dp_lkp_ready_t0         1                 request taken
sq_lkp_ssn_t0           SSN_W             SSN of the entry (for the MSHR request)
dp_hint_valid_t2        1                 hint for an SQ entry
dp_hint_idx_t2          SQ_IDX_W          SQ entry
dp_hint_hit_t2          1                 line present
dp_hint_way_t2          WAY_W             its way
dp_hint_owned_t2        1                 held in M or E
======================  ================  ==================================================

The lookup does not ask for an MSHR while the SB offers an ownership probe
(``sb_prb_valid``), so that older committed stores take free MSHRs first, and
the SB probes its oldest entry that needs ownership first.

A hint delivered in the cycle of a clear of its line is delivered cleared.
Hints also change on the broadcasts of 4.9: a fill sets the hint of every SQ
and SB entry of its line when it grants E or M; a lost or downgraded line
clears them.

4.5 Commit into the SB (grf_sq to grf_sb)
-----------------------------------------

One committed store, or a fence marker, moves per cycle. AMO, LR, SC and device
stores never enter the SB.

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
sq_cmt_valid            1                 entry offered
sq_cmt_fence            1                 fence marker (orders W-W for RVWMO coalescing)
sq_cmt_dw_addr          DW_ADDR_W         dword address
sq_cmt_mask             8                 byte mask
sq_cmt_data             64                data
sq_cmt_ssn              SSN_W             store sequence number
sq_cmt_hint_valid       1                 hint present
sq_cmt_way              WAY_W             hinted way
sq_cmt_owned            1                 line held in M or E
sb_cmt_ready            1                 SB takes it this cycle
======================  ================  ==================================================

4.6 Drain (grf_sb, grf_rrb, grf_dpipe)
--------------------------------------

======================  ================  ====================================================
Signal                  Width             Meaning
======================  ================  ====================================================
sb_drn_valid_d0         1                 drain request
sb_drn_idx_d0           SB_IDX_W          SB entry
sb_drn_line_d0          LINE_ADDR_W       line
sb_drn_way_d0           WAY_W             hinted way
sb_drn_data_d0          512               line data
sb_drn_mask_d0          64                byte mask
sb_drn_ooo_d0           1                 drains past an older incomplete store
sb_drn_chain_d0         1                 in-order drain behind older drains still in the pipe
dp_drn_ready_d0         1                 store pipe takes it
sb_rrb_valid_d0         1                 out-of-order drain makes or updates an entry
sb_rrb_line_d0          LINE_ADDR_W       its line
sb_rrb_way_d0           WAY_W             its way
sb_rrb_ptr_d0           SSN_W             SSN of the youngest store older than the entry
rrb_sb_grant_d0         1                 entry made or updated (combinational, from the
                                          registered line matches)
sb_rrb_same_d0          SB_ENTRIES        SB entries holding the line of the offered drain,
                                          itself included
sb_alloc_vec            SB_ENTRIES        SB entries allocated this cycle
sb_alloc_line           LINE_ADDR_W       their line (the commit line)
rrb_rel_drn_hit         1                 a released snoop of the line of SB entry
                                          ``sb_drn_idx_d0`` is not yet handed out (rule P-6)
sb_boundary_valid       1                 the SB made a release-group boundary (pulse)
sb_bound_valid          1                 a boundary is open (from a flop)
sb_bound_ssn            SSN_W             SSN of the youngest open boundary (from a flop)
coh_resv_ok             1                 grf_coh holds the credits and buffer room reserved
                                          for the next release group (from a flop)
dp_drn_done_valid_d2    1                 drain finished
dp_drn_done_idx_d2      SB_IDX_W          SB entry
dp_drn_done_ok_d2       1                 written; otherwise cancelled
dp_drn_done_lost_d2     1                 cancelled because the line is no longer owned
======================  ================  ====================================================

``dp_drn_ready_d0`` depends on the offered entry and mask but never on either
valid. ``sb_rrb_ptr_d0`` comes from a register loaded when the entry is
picked, from a pointer that each entry keeps from its commit. ``sb_rrb_valid_d0`` already includes ``dp_drn_ready_d0``, and
``sb_drn_valid_d0`` already includes ``rrb_sb_grant_d0`` for an out-of-order
drain, so the store pipe takes a drain on valid alone. When a drain in d2 is
cancelled, a chained drain behind it in d1 is cancelled as well, so that no
younger in-order drain is written before an older cancelled one.
The SB never offers a drain whose line is in ``dp_snp_line_m1`` or
``dp_snp_line_m2``.

The RRB keeps a registered line-match matrix with one row per SB entry and
one bit per RRB entry. Rows and columns of free entries are stale and are
masked by the entries' valid bits. Both kinds of write land in the cycle
after the event, from registered copies, so that neither the SB's coalescing
compare nor a grant drives the matrix:

* A row is written in the cycle after its SB entry is allocated, from a copy
  of ``sb_alloc_line`` compared against every RRB entry line. An SB entry
  drains two cycles after its allocation at the earliest, so its row is
  ready when it is read.
* A column is written in the cycle after its RRB entry is made, from a copy
  of ``sb_rrb_same_d0`` for an SB request or of ``sb_lq_same`` for a load.
  Until then the row read for a drain takes that column from the copy.

A row write compares against the entries made in the cycle before as well,
so it takes precedence over a column write in the same cycle.
The row of ``sb_drn_idx_d0`` gives the RRB entry of the drain's line, so
``rrb_sb_grant_d0`` needs no line compare. The same row, ANDed with the
entries that are released and still hold a parked snoop, gives
``rrb_rel_drn_hit``, and the store pipe holds the drain on it (rule P-6)
instead of comparing ``rrb_rel_line``. A drain therefore waits while any
released snoop of its line is still to be handed out, which includes the
one offered to m0, and its hold comes from flops.

The SB offers a drain in order, in every mode, only while ``coh_resv_ok``
is high (memory model specification, section 3.6, rule 4). Of all drains,
only one in order can complete the oldest incomplete store and so satisfy
an RRB pointer. grf_coh registers ``coh_resv_ok`` from its credit count and
its reservation, so the drain select sees a flop. The flag is a cycle old
when used, which is safe because a credit spent in that cycle was above the
reservation or went to an answer that the reservation already counted. The
other events that complete an SSN wait for the same flag (section 4.8).

While ``rrb_group_full`` is high the SB offers no out-of-order drain. The next
drain that may pass an older incomplete store under the address rule, and
whose SSN is after ``rrb_max_ptr``, is made the boundary, and
``sb_boundary_valid`` is asserted in its d0 cycle. The RRB opens the next group
in that cycle. A drain that is not after ``rrb_max_ptr`` waits in order with no
pulse, because a boundary must follow every pointer of the group it closes.
When no drain qualifies, the pulse never comes and the group reopens once none
of its entries is left and every release has been answered.

Each SB entry keeps a boundary flag, and a flagged entry drains only as the
head and only while ``rrb_rel_pending`` is low. ``sb_bound_valid`` rises in the
cycle after a boundary is marked and falls in the cycle after the youngest
boundary is written or dropped, and ``sb_bound_ssn`` holds that boundary's SSN.
While it is high, the SB offers no out-of-order drain of an entry older than
the youngest boundary, the LQ holds back a load whose pointer is before
``sb_bound_ssn``, and the RRB grants no request of either port whose pointer
is before it (memory model specification, section 3.5, rule 4).

4.7 RRB queries, parking and release
------------------------------------

=======================  =================  =======================================================
Signal                   Width              Meaning
=======================  =================  =======================================================
lq_rrb_valid             1                  load completes past older stores
lq_rrb_line              LINE_ADDR_W        its line
lq_rrb_way               WAY_W              its way
lq_rrb_ptr               SSN_W              its pointer
rrb_lq_grant             1                  entry made or updated (combinational)
sb_lq_same               SB_ENTRIES         SB entries holding ``lq_rrb_line``
lq_rrb_held              1                  load held back by a full group or an open boundary
lq_rrbq_valid            1                  address-rule query for a load (from a flop)
lq_rrbq_line             LINE_ADDR_W        the load's line
lq_rrbq_ptr              SSN_W              the load's pointer
sq_rrbq_ok               1                  next cycle: every incomplete SQ op at or before the
                                            pointer has a smaller line
sb_rrbq_ok               1                  next cycle: every undrained SB entry has a smaller line
dp_snp_line_valid_m1     1                  snoop in m1
dp_snp_line_m1           LINE_ADDR_W        its line
dp_snp_unique_m1         1                  SnpUnique
dp_snp_line_valid_m2     1                  snoop in m2
dp_snp_line_m2           LINE_ADDR_W        its line
rrb_snp_park_m1          1                  snoop must park (combinational)
rrb_snp_idx_m1           RRB_IDX_W          entry it parks in
dp_park_valid_m1         1                  snoop parked this cycle
dp_park_idx_m1           RRB_IDX_W          entry
dp_park_snp_id_m1        SNP_ID_W           snoop id
dp_park_unique_m1        1                  SnpUnique
rrb_rel_valid            1                  released snoop for the maintenance pipe
rrb_rel_idx              RRB_IDX_W          entry
rrb_rel_line             LINE_ADDR_W        line
rrb_rel_way              WAY_W              kept way (the pipe reads the tags again instead)
rrb_rel_snp_id           SNP_ID_W           snoop id
rrb_rel_unique           1                  SnpUnique
rrb_rel_age              4                  cycles since the releasing store was written
dp_rel_ready             1                  maintenance pipe takes it
rrb_pin_mask             WAYS               ways of the queried set pinned by an entry
rrb_pin_ptr              WAYS x SSN_W       pointer of the entry pinning each way
rrb_pin_idx              WAYS x RRB_IDX_W   entry pinning each way
rrb_pin_slot_busy        WAYS               that entry's replacement slot is taken
coh_repl_park_ptr        SSN_W              pointer seen at the query; the park is refused if
                                            it changed
coh_repl_park_valid      1                  eviction parks in an entry's replacement slot
coh_repl_park_idx        RRB_IDX_W          entry
coh_repl_park_mshr       MSHR_IDX_W         MSHR whose fill waits
mshr_repl_withdraw       1                  an older store merged: withdraw the parking
mshr_repl_withdraw_idx   MSHR_IDX_W         that MSHR
rrb_repl_rel_valid       1                  replacement slot released: restart the fill
rrb_repl_rel_mshr        MSHR_IDX_W         its MSHR
rrb_empty                1                  no entry
rrb_full                 1                  no free entry
rrb_max_ptr              SSN_W              youngest pointer of any entry, from a register
rrb_max_ptr_valid        1                  some entry exists
rrb_group_full           1                  open release group has GRF_RRB_GROUP entries
rrb_rel_pending          1                  a released request is not yet answered
=======================  =================  =======================================================

A load may not make or join an entry while a snoop or victim of its line is in
m1 or m2, and no entry is made for a set under a victim query. The LQ and the
SB hold back a request whose line is in ``dp_snp_line_m1`` or
``dp_snp_line_m2``, so the RRB compares only the set of the victim query.
Entry creation needs a free entry, or a same-line entry with nothing parked,
fewer than GRF_MAX_PINNED pinned ways in the set, room in the open release
group, and a pointer that is not before ``sb_bound_ssn`` while
``sb_bound_valid`` is high. The RRB clamps every pointer to ``sq_flush_ssn`` when
``sq_flush_valid`` is high.

4.8 Store sequence and queue status
-----------------------------------

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
sq_oldest_ssn           SSN_W             oldest incomplete store-type op in the SQ
sq_oldest_any           1                 the SQ holds one
sq_noaddr_ssn           SSN_W             oldest store-type op without an address
sq_noaddr_any           1                 one exists
sq_atomic_ssn           SSN_W             oldest incomplete AMO, LR or SC, or fence with O
                                          in its predecessor set
sq_atomic_any           1                 one exists
sq_flush_valid          1                 a flush removed SQ entries this cycle
sq_flush_ssn            SSN_W             SSN of the youngest surviving store-type op
sq_st_issued_valid      1                 a store's address arrived (one cycle after issue)
sq_st_issued_dw_addr    DW_ADDR_W         its dword address
sq_st_issued_mask       8                 its bytes
sq_st_issued_ssn        SSN_W             its SSN
sq_stdata_valid         1                 an entry received its data (two cycles later)
sq_stdata_idx           SQ_IDX_W          that entry
sq_leave_valid          1                 an entry left the SQ (two cycles later)
sq_leave_idx            SQ_IDX_W          that entry
sq_empty                1                 no entry
sb_ssn_oldest           SSN_W             oldest incomplete store-type op anywhere (O)
sb_ssn_any              1                 one exists; otherwise every SSN is complete
sb_empty                1                 no entry
sb_line_busy            1                 an undrained SB entry holds atom_line_q
sq_line_busy            1                 an older committed SQ store holds atom_line_q
======================  ================  ==================================================

SSNs are compared modulo 2^SSN_W within a window of GRF_SSN_WINDOW. Every
store-type op (store, AMO, LR, SC, fence) takes an SSN. An SSN is complete
once its op is written into the cache, dropped, performed, or (fence)
reaches the oldest position. A fence with O in its predecessor set neither
leaves the SQ head nor counts as complete there while ``atom_dev_st_open`` is
high, and the W-R barrier it sets in the LQ names its own SSN. A pointer p is
satisfied once ``sb_ssn_any`` is low or p is before ``sb_ssn_oldest``.

Every event that completes an SSN takes place only while ``coh_resv_ok`` is
high, so that the answers it may release find their credits (memory model
specification, section 3.6, rule 4). The flag comes from a flop of grf_coh
and is ANDed into each event's enable, never into a wider decision. The
events are held as listed below.

===========  ==================================================================
Unit         Held while ``coh_resv_ok`` is low
===========  ==================================================================
grf_sb       the offer of a drain in order, and the drop of a store whose fill
             failed. A failed entry stays live, in its place in the store
             order, until it is dropped. It does not drain, probe, forward or
             take a coalescing store meanwhile, and ``sb_err_drop_line``
             names the line of the lowest entry dropped.
grf_atom     the entry of an AMO, LR or SC into S_ISSUE, from which it is
             offered to the maintenance pipe, with state S_RESV to wait in,
             the completion of an SC that fails before the pipe,
             ``atom_sq_ready`` for a device store, and the fall of
             ``atom_dev_st_open``
grf_sq       every leave of the head except a store's commit into the SB:
             a fence, a fence marker's commit, a performed AMO, LR, SC or
             device store, and an op with an exception. Such a leave can make
             a fence the head, which completes it.
===========  ==================================================================

A store written into the cache counts as complete in the cycle of its
``dp_drn_done_ok_d2``, so the LQ, the RRB and the SQ see the next oldest SSN
in that same cycle. The SB ranks its two oldest entries one cycle ahead, from
the entries left after the current cycle's drain result and drops, with a
store committed in that cycle placed behind all of them. In the reporting
cycle only the drain result is applied: if it names the ranked oldest entry,
the second is reported, otherwise the oldest. ``sb_ssn_oldest`` and
``sb_ssn_any`` therefore leave grf_sb through one index compare and two
multiplexer levels, the second of which takes ``sq_oldest_ssn`` when the SB
holds no store. The values are the same as an age scan over the live entries
in the reporting cycle would give. A committed store that merges is ranked
as well, but its entry is open and cannot drain in the next cycle, so that
rank is never reported.

4.9 Broadcasts from the pipes
-----------------------------

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
dp_fill_valid           1                 a fill was installed (m2)
dp_fill_line            LINE_ADDR_W       its line
dp_fill_way             WAY_W             its way
dp_fill_state           2                 MESI state granted
dp_fill_mshr            MSHR_IDX_W        its MSHR (waiters wake)
dp_lost_valid           1                 a line was invalidated, evicted or downgraded (m2)
dp_lost_line            LINE_ADDR_W       its line
dp_lost_kind            2                 0 eviction, 1 SnpUnique, 2 SnpShared
dp_fill_used_valid      1                 first use of a filled line
dp_fill_used_mshr       MSHR_IDX_W        its MSHR
dp_pf_used_valid        1                 first demand hit on a prefetched line
dp_snp_line_*           see 4.7           snoop lines in m1 and m2
======================  ================  ==================================================

A downgrade (kind 2) clears ownership hints only; it does not squash loads.

4.10 MSHR requests (grf_dpipe to grf_mshr)
------------------------------------------

There are four request ports: load pipe 0 and 1 (s2), the store pipe lookup
(t1) and the maintenance pipe (m2, for AMO, LR, SC, prefetch and ownership
probes). The answer comes one cycle later from a register.

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
dp_mreq_valid           4                 request on port n
dp_mreq_line            4 x LINE_ADDR_W   line
dp_mreq_kind            4 x 2             GRF_MREQ_*
dp_mreq_oldest          4                 oldest operation, may take the kept MSHR
dp_mreq_ssn             4 x SSN_W         store SSN (GRF_MREQ_STORE, _ATOMIC)
mshr_rsp_valid          4                 answer on port n
mshr_rsp_ok             4                 allocated or merged
mshr_rsp_idx            4 x MSHR_IDX_W    MSHR
mshr_rsp_hazard         4                 line waits for a write-back entry
mshr_free_valid         1                 an MSHR was freed
mshr_busy_count         MSHR_IDX_W+1      MSHRs in use
======================  ================  ==================================================

The MSHR lines and store numbers that the merge compare reads are written
only by an allocation or a merge. They sit behind their own clock gate, which
a request on any port opens in its own cycle and which closes after
GRF_IDLE_GATE_CYCLES cycles without a request, so the answer latency does not
change. ``mshr_clk_gated`` reports the gate in POWER_STAT.

The allocator reads the four lowest free MSHRs and the number of free MSHRs
from registers. These are formed a cycle ahead for every allocation count and
for the CompAck that may free an MSHR, and picked at the clock edge, so an MSHR
freed in cycle t can be allocated in cycle t + 1 as before.

4.11 Fills, victims and write-backs
-----------------------------------

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
coh_fill_valid          1                 fill beat from the DAT-in channel
coh_fill_txn            TXN_W             MSHR index
coh_fill_beat           1                 beat number
coh_fill_grant          2                 granted state
coh_fill_error          1                 error flag
coh_fill_data           256               data
mshr_fill_ready         1                 beat taken
mshr_mpf_valid          1                 fill write for the maintenance pipe
mshr_mpf_idx            MSHR_IDX_W        MSHR
mshr_mpf_line           LINE_ADDR_W       line
mshr_mpf_beat_mask      2                 beats present
mshr_mpf_data           512               line data (beats present)
mshr_mpf_grant          2                 granted state
mshr_mpf_prefetch       1                 line brought by a prefetch
dp_mpf_ready            1                 maintenance pipe takes it
dp_mpf_done             1                 fill installed (all beats), with dp_fill_mshr
dp_mpf_drop             1                 prefetch fill dropped at victim choice
dp_mpf_drop_idx         MSHR_IDX_W        its MSHR
dp_vic_valid            1                 dirty victim data for the write-back buffer (m3)
dp_vic_line             LINE_ADDR_W       its line
dp_vic_data             512               its data
mshr_wbb_free           1                 a write-back buffer entry is free
mshr_err_valid          1                 a fill came with the error flag
mshr_err_idx            MSHR_IDX_W        that MSHR
mshr_err_line           LINE_ADDR_W       its line
mshr_req_valid          1                 REQ flit
mshr_req_opcode         2                 GRF_REQ_*
mshr_req_txn            TXN_W             transaction
mshr_req_line           LINE_ADDR_W       line
coh_req_ready           1                 flit sent
mshr_wbdat_valid        1                 write-back beat
mshr_wbdat_txn          TXN_W             transaction
mshr_wbdat_beat         1                 beat
mshr_wbdat_data         256               data
coh_wbdat_ready         1                 beat sent
mshr_compack_valid      1                 CompAck due
mshr_compack_txn        TXN_W             transaction
coh_compack_ready       1                 sent
coh_wback_valid         1                 WbAck received
coh_wback_txn           TXN_W             transaction
======================  ================  ==================================================

A fill error (``mshr_err_valid``) never names a line that the cache holds in
M or E, because one MSHR at most holds a line, so it never names the line of
an SB entry whose ownership hint is set.

4.12 Snoops (grf_coh, grf_dpipe, grf_mshr)
------------------------------------------

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
coh_snp_valid           1                 snoop for the maintenance pipe
coh_snp_id              SNP_ID_W          snoop id
coh_snp_line            LINE_ADDR_W       line
coh_snp_unique          1                 SnpUnique
dp_snp_ready            1                 taken (the queue entry is freed)
dp_wbq_valid_m1         1                 write-back buffer check for the snoop in m1
dp_wbq_line_m1          LINE_ADDR_W       line
mshr_wbq_hit            1                 line in the buffer or tracker (combinational)
mshr_wbq_queued         1                 WriteBack not yet sent: answer with data, cancel
mshr_wbq_data           512               that entry's data
dp_wbq_cancel_m2        1                 cancel the unsent WriteBack of dp_wbq_line
dp_snp_res_valid_m3     1                 snoop answered
dp_snp_res_id_m3        SNP_ID_W          snoop id
dp_snp_res_resp_m3      3                 GRF_SNPRESP_*
dp_snp_res_data_m3      512               data for _I_D and _S_D
dp_snp_res_rel_m3       1                 it was a released parked snoop
dp_snp_res_age_m3       5                 cycles since its releasing store was written
coh_snp_res_ready       1                 response and data buffer space (always high)
dp_park_valid_m1        1                 a snoop parked (section 4.7)
dp_rel_ready            1                 a released snoop enters m0 (section 4.7)
======================  ================  ==================================================

grf_coh raises ``coh_snp_valid`` only when the snoop's answer has room
either way, in the plain buffers if it is answered at once and in the
reservation for released answers if it parks (memory model specification,
section 3.6). The check is registered on bounds of the next cycle's counts,
so ``coh_snp_valid`` comes from flops. Once raised, ``coh_snp_valid`` is held until ``dp_snp_ready``,
with one exception. When an LR starts its reservation hold
(``atom_resv_hold``), a waiting snoop to the reserved line is withdrawn and
offered again within GRF_LR_SNOOP_HOLD cycles, and a snoop to another line
may be offered in its place. Because every answer has room from the cycle
its snoop is taken, ``coh_snp_res_ready`` is high whenever an answer is
offered, and the pipe's answer queue never holds a released answer behind a
plain one.

grf_coh counts the snoops that can become released answers of the next
group: those taken into the pipe and not yet parked or answered, those
parked (``dp_park_valid_m1``) and not yet handed back (``dp_rel_ready``), and
the one on offer. Up to GRF_RRB_GROUP of them, and every released snoop from
``dp_rel_ready`` to its flit, hold RSP-out credits that CompAcks and plain
answers may not use. The counts are registered, so ``dp_rel_ready`` no
longer reaches ``coh_compack_ready``. Released answers use their own
response and data buffers of GRF_RRB_GROUP entries and leave RSP out and DAT
out ahead of every other flit. CompAcks and plain answers take turns on the
credits above the reservation, and write-back beats take turns with plain
snoop data as before. The four answer buffers (plain and released, response
and data) are instances of ``grf_fifo``, a register FIFO whose storage is
not reset. The latency of each released answer is kept beside its buffer,
at the buffer's write and read indices, because every slot ages each cycle.

The maintenance pipe still holds fills and AMOs out of m0 while a snoop is
parked and a drain is in d1 or d2 (section 2.3), from a signal of its own.

A WriteBack whose REQ flit waits in the REQ register of grf_mshr for a credit
is still unsent. The buffer check reports it as sent only if the flit leaves
in the check cycle. Otherwise the flit is held off the channel while the
snoop is in m2, and the snoop's cancel empties the register in the next
cycle, so the cancelled WriteBack sends no DAT beats. The hold and the
cancel act through flops, so no credit or snoop compare reaches the enables
of the REQ register.

4.13 Victim choice (grf_dpipe, grf_coh, grf_rrb, grf_mshr)
----------------------------------------------------------

The maintenance pipe asks for a victim in m1 and receives it, registered, in
m2.

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
dp_vicq_valid_m1        1                 victim query
dp_vicq_set_m1          SET_W             set
dp_vicq_mshr_m1         MSHR_IDX_W        MSHR of the fill
dp_vicq_valid_ways_m1   WAYS              ways not in I
dp_vicq_plru_m1         PLRU_W            PLRU bits of the set
dp_vicq_prefetch_m1     1                 the fill is a prefetch
dp_vicq_reserved_m1     WAYS              ways held by another unfinished fill
coh_pin_q_set           SET_W             set queried at the RRB (= dp_vicq_set_m1)
coh_mshr_q_idx          MSHR_IDX_W        MSHR queried (= dp_vicq_mshr_m1)
mshr_q_kept             1                 queried MSHR is the kept one
mshr_q_has_store        1                 a store waits on it
mshr_q_store_ssn        SSN_W             oldest store waiting on it
mshr_q_park_spent       1                 the fill's park ran out; it may not park again
coh_vic_valid_m2        1                 answer; low when no way can be taken
coh_vic_way_m2          WAY_W             victim way
coh_vic_park_m2         1                 the fill parks (replacement slot)
coh_vic_drop_m2         1                 prefetch dropped (victim pinned)
======================  ================  ==================================================

The candidates are the ways that no other fill has reserved. Among them the
victim is the first invalid unpinned way in PLRU order, else the first
candidate in PLRU order if it is unpinned. A pinned first candidate drops a
prefetch, parks the fill when the memory model allows it,
``mshr_q_park_spent`` is low and no other read holds fill data, and otherwise
gives way to the first unpinned candidate. grf_coh marks a read as holding
fill data from its first beat on DAT in until its CompAck is taken, so at most
one fill is parked at a time and every fill that starts during a park is
younger than the parked one. When every way is reserved, or every candidate is pinned and the
fill may not park, ``coh_vic_valid_m2`` stays low and the pipe abandons the
pass, which the MSHR offers again.

A parked MSHR counts its cycles in PARK and asks for a withdrawal
GRF_MSHR_ENTRIES + 1 cycles before GRF_REPL_PARK_LIMIT, which leaves room for
its turn among the MSHRs (one withdrawal a cycle) and for the registered
``mshr_repl_withdraw``. The RRB clears the replacement slot as for a store
that merges. A park that ends by its timer sets the spent flag, which is
cleared only when the MSHR is allocated again. A release in the cycle of the
withdrawal grant wins, and the flag stays clear.

4.13.1 CompAck bound
^^^^^^^^^^^^^^^^^^^^

The bound of GRF_COMPACK_BOUND cycles is counted from the second fill beat
over the credit cycles of the interface specification, section 5.3. Four rules
keep it when all eight MSHRs wait for fills at once:

1. grf_mshr orders the fills by the arrival of their first beat. A fill with
   both beats in is offered to the maintenance pipe oldest first and stays on
   offer until the pipe takes it, and a fill whose pass was taken is left out
   for the three cycles of that pass. A fill with one beat is offered, in
   turn, only while no fill with both beats waits.
2. CompAcks leave grf_mshr in the same age order.
3. A fill parks only while no other read holds fill data (section 4.13).
4. In grf_coh a CompAck waits only for released answers, which go first,
   and for one plain answer, with which it takes turns. It uses the RSP
   credits above the reservation for released answers (section 4.12).

The maintenance pipe must also keep the fill class raised after a grant made
while it was starving, for as long as the next offer is ready. Without that,
a refused fill class gets one pass per 16 lost cycles (a parked snoop while
drains stream), and eight fills need more than 128 cycles in the pipe alone.

The reservation holds up to GRF_RRB_GROUP RSP credits back from CompAcks
while snoops are parked or in the pipe, and one more for each released answer
not yet sent. The interface specification, section 5.3, therefore counts the
bound over the cycles in which the unit holds an RSP credit above the
reservation and a DAT credit, and the tables below use the same count. A
cycle in which the unit holds only reserved credits does not count, because
how many such cycles there are depends on how fast the home returns credits
while a snoop is parked.

The bound is derived for two cases, and every fill is in one of them. In the
first, the fill parks. It was the only read with fill data when it parked, so
every other fill is younger, and it goes ahead of them for its second pass
and its CompAck. Its terms in the worst order are listed below.

=====================================  ======  ===================================================
Term                                   Cycles  Reason
=====================================  ======  ===================================================
DAT-in queue into the MSHR             5       three beats ahead (four DAT-in credits), one taken
                                               a cycle, one cycle to mark the beat
Offer register                         1       the offer is picked from the MSHR flags
Start in the maintenance pipe          27      16 lost cycles before the fill class is raised,
                                               then the three lower classes raised before it,
                                               one returning snoop, two release groups of two
                                               (one every eight cycles) and three idle cycles
                                               after an AMO
Victim query to park                   3       m0 to the registered answer of m2
Park                                   32      GRF_REPL_PARK_LIMIT, withdrawal included
Second offer and start                 28      as above
Pass of a younger fill                 2       idle cycles after a pass taken as the park ends
Install pass                           4       m0 to the final write in m3
Use window                             16      GRF_COMPACK_TIMEOUT, ACK phase and CompAck
                                               register included
Turn on RSP out                        7       one release group of two answers, a younger
                                               CompAck already in the CompAck register and a
                                               plain answer before it, a plain answer before this
                                               one, this one, the flit register
Total                                  125
=====================================  ======  ===================================================

In the second case the fill does not park, and up to seven older fills are in
flight. Each of them needs at most one more pass: it may not park while this
fill holds data, and an older fill parked earlier comes back for one pass. The
terms are listed below.

=====================================  ======  ===================================================
Term                                   Cycles  Reason
=====================================  ======  ===================================================
DAT-in queue into the MSHR             5       as above
Offer register                         1       as above
Pass of a younger fill                 2       idle cycles after a one-beat pass taken before this
                                               fill had both beats
Start of the oldest waiting pass       27      as in the first case
Seven more passes                      21      six older fills and this one, each a grant and two
                                               idle cycles with the fill class kept raised
Lower classes raised again             12      snoop, AMO and probe twice more each within the
                                               passes, and three idle cycles after each AMO
Released snoops                        12      six more release groups of two, one every eight
                                               cycles over the passes
Returning snoops                       2       one after each snoop taken from the queue
Install pass                           4       m0 to the final write in m3
Use window                             16      as above
Turn on RSP out                        23      seven older CompAcks and this one, a plain answer
                                               before each of them, three release groups of two
                                               answers (one group every eight cycles), the flit
                                               register
Total                                  125
=====================================  ======  ===================================================

Released answers come at most one group at a time, because a release
boundary drains only after the requests released before it have reached
grf_coh. The boundary is written two cycles after it drains and the next
group reaches m0 two cycles after that write, so release groups enter the
pipe, and reach RSP out, at least eight cycles apart. A plain snoop answer
waits for at most one CompAck before it, and for the released answers.

The worst case is 125 cycles in both cases, for a fill that parks for the
full limit while the seven other MSHRs receive their fills, or for the
youngest of eight fills. The margin is three cycles, so a change to any
term above needs the tables redone. The directed test
top-compack8 builds it: a load whose victim way is pinned by an RRB entry with
an unsatisfied pointer parks, the other seven reads are answered during the
park, and the home streams snoop answers that hold RSP out.

A dirty victim also needs a write-back buffer entry. The tracker frees only
on WbAck and the WriteBack request needs a REQ credit, so the bound further
assumes that the home returns REQ credits and answers WriteBacks. It also
assumes that every pass finds a victim way. A pass finds none only when every
way of the set is reserved by other fills or pinned, and then waits for one
of those to finish.

4.14 Atomics and the device path
--------------------------------

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
sq_atom_valid           1                 AMO, LR, SC, or device store for grf_atom
sq_atom_idx             SQ_IDX_W          SQ entry
sq_atom_type            3                 GRF_SOP_*
sq_atom_amo_op          4                 GRF_AMO_*
sq_atom_aq              1                 acquire
sq_atom_rl              1                 release
sq_atom_device          1                 device store
sq_atom_addr            PA_W              address
sq_atom_size            2                 size
sq_atom_data            64                operand or store data
sq_atom_ssn             SSN_W             SSN
sq_atom_rob             ROB_TAG_W         ROB tag
atom_sq_ready           1                 taken
atom_done_valid         1                 op finished; its SQ entry is freed
atom_done_idx           SQ_IDX_W          SQ entry
atom_cpl_valid          1                 completion for the core
atom_cpl_rob            ROB_TAG_W         ROB tag
atom_cpl_exc            2                 exception
atom_cpl_data           64                rd value
sq_cpl_atom_ready       1                 SQ forwards it to the core this cycle
atom_line_q             LINE_ADDR_W       line for sb_line_busy and sq_line_busy
atom_mp_valid           1                 AMO, LR or SC for the maintenance pipe
atom_mp_type            3                 GRF_SOP_*
atom_mp_amo_op          4                 GRF_AMO_*
atom_mp_addr            PA_W              address
atom_mp_size            2                 size
atom_mp_data            64                operand
atom_mp_oldest          1                 may take the kept MSHR
atom_mp_ssn             SSN_W             SSN
dp_mp_ready             1                 taken
dp_amo_old_valid        1                 old value read (AMO, LR, SC)
dp_amo_old_data         64                old value, aligned
dp_amo_status           2                 0 done, 1 missed (MSHR asked), 2 retry, 3 fault
dp_amo_mshr             MSHR_IDX_W        MSHR to wait on
atom_amo_new_valid      1                 value to write (one cycle after dp_amo_old_valid)
atom_amo_new_data       64                value (formed in the same cycle, see below)
atom_amo_new_write      1                 write it (SC success or AMO)
atom_resv_valid         1                 reservation held
atom_resv_line          LINE_ADDR_W       its line
atom_resv_hold          1                 snoops to that line wait in the queue
lq_dev_valid            1                 device load at the ROB head
lq_dev_idx              LQ_IDX_W          LQ entry
lq_dev_addr             PA_W              address
lq_dev_size             2                 size
lq_dev_signed           1                 sign-extend
lq_dev_rob              ROB_TAG_W         ROB tag
lq_dev_ptr              SSN_W             its pointer; it waits until that is satisfied
atom_dev_ready          1                 taken
atom_dev_done_valid     1                 device load finished
atom_dev_done_idx       LQ_IDX_W          LQ entry
atom_dev_done_exc       2                 exception
atom_ld_data_valid      1                 device load data for the core port
atom_ld_data_rob        ROB_TAG_W         ROB tag
atom_ld_data_idx        LQ_IDX_W          LQ entry
atom_ld_data            64                data
dp_atom_ld_ready        1                 load port 1 free this cycle
lq_dev_kill             1                 the device load in flight was removed by a flush
atom_dev_st_open        1                 a device store is queued or awaits its write
                                          response (registered)
======================  ================  ==================================================

The old value of an AMO leaves the data banks in m3 and is registered in
grf_atom without any arithmetic behind it. In m4 the ALU forms the new value
from that register and the operation register, and ``atom_amo_new_data``
reaches the bank write of m4 without a further register. The bank read and
the arithmetic thus fall in different cycles at no cost in latency. The operation register cannot change in m4, because the sequencer
leaves S_PIPE for a state other than S_IDLE. The add and the compare of the
ALU are built as Kogge-Stone prefix trees.

4.15 Prefetcher
---------------

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
pf_req_valid            1                 prefetch probe for the maintenance pipe
pf_req_line             LINE_ADDR_W       line
dp_pf_ready             1                 taken
dp_pf_issued            1                 probe missed and an MSHR was allocated
dp_pf_dropped           1                 probe dropped (hit, MSHR limit or pinned victim)
======================  ================  ==================================================

The stream table of grf_pf is clocked through its own clock gate. The
prefetcher is used in a cycle in which any of the following is high:

* a training event (either bit of ``dp_pf_train_valid_s3``, whether or not the
  prefetcher is enabled),
* a probe offered (``pf_req_valid``, taken or not),
* a probe result (``dp_pf_issued`` or ``dp_pf_dropped``).

The table's enable drops after GRF_IDLE_GATE_CYCLES cycles without use, and
``pf_clk_gated`` is high from the next cycle, so a last use in cycle t gives
``pf_clk_gated`` high first in cycle t + 17. A use reopens the enable in its
own cycle, one cycle before the table is written, so gating adds no latency.

The training queue holds four events and drops an event that finds it full.
The table takes the oldest event in every cycle in which the queue holds one,
also in a cycle in which a probe is taken, so that ``dp_pf_ready`` reaches
only the issue engine and the run count of the issued stream. When training
updates the issued stream in the same cycle, the update wins and a run that
it starts asks for the issued line again.
``dp_pf_used_valid`` is not a use because it reaches only the throttle, which
is not gated.

4.16 Ownership probes (grf_sb to grf_dpipe)
-------------------------------------------

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
sb_prb_valid            1                 ownership probe for an SB entry without a hint
sb_prb_idx              SB_IDX_W          entry
sb_prb_line             LINE_ADDR_W       line
sb_prb_oldest           1                 entry holds the oldest incomplete store
sb_prb_ssn              SSN_W             oldest SSN in the entry
dp_prb_ready            1                 taken
dp_prb_res_valid        1                 probe result (m3)
dp_prb_res_idx          SB_IDX_W          entry
dp_prb_res_owned        1                 line held in M or E (hint follows on broadcast)
dp_prb_res_way          WAY_W             way
dp_prb_res_mshr         1                 an MSHR holds the request
dp_prb_res_retry        1                 no MSHR; probe again later
======================  ================  ==================================================

4.17 Registers and events
-------------------------

======================  ================  ==================================================
Signal                  Width             Meaning
======================  ================  ==================================================
regs_mode_active        2                 mode in force
regs_mode_pending       1                 a change waits for an empty SB and RRB
regs_en_prefetch        1                 enables
regs_en_waypred         1
regs_en_rrb             1                 entries may be made (TSO with RRB only)
regs_en_clkgate         1                 idle clock gating
sb_err_drop_valid       1                 committed store dropped on a fill error
sb_err_drop_line        LINE_ADDR_W       its line
atom_err_dev_valid      1                 device store answered with an error
atom_err_dev_addr       PA_W              its address
lq_clk_gated            1                 clock-gate status for POWER_STAT
sq_pwr_gated            1
sb_clk_gated            1
rrb_clk_gated           1
pf_clk_gated            1
dp_bank_gated           8
mshr_clk_gated          1
unit event pulses       -                 one per event of GRF_EV_*, see grf_regs
======================  ================  ==================================================

The snoop queue of grf_coh has no clock gate. It is a FIFO read at its head,
and no load, store or snoop searches it (its only compare is against the one
reserved line while an LR holds a snoop), so it is not one of the queue CAMs
that lose their enable when idle.
