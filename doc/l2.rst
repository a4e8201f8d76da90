============================
Griffin-L2 Specification
============================

1 Design
========

``grf_l2_top`` is a private, inclusive, write-back L2 cache of 512 KiB that
sits between one Griffin-LSU and the home node. Toward the home it is the
core's MESI agent on the coherence channels of the interface specification,
section 5, with the same messages, credits and home guarantees. Toward the
LSU it plays the home on the same channels and gives the LSU the same
guarantees, so the LSU's coherence port keeps its messages.

The reorder check of the request reorder buffer (RRB) is made at the L2's
snoop port. Every home snoop is checked against a mirror of the LSU's RRB
entries in the L2's tag pipeline. A snoop that the RRB must hold leaves the
L2's snoop queue at once and goes to the LSU marked with its entry, where it
waits in that entry's home slot until the entry is released. The RRB itself,
with its pointers, release groups, pins, replacement slot and release timing,
stays in the LSU. A snoop that matches no entry is handled by the L2, which
reaches into the L1 only where its inclusion record says that the L1 holds
the line.

The LSU has one build parameter, GRF_L2. With GRF_L2 = 0 it is release 1.0
and connects to the home. With GRF_L2 = 1 it connects to the L2, asks the L2
for a grant before it makes an RRB entry or turns one into a store entry,
reports every entry it frees, and takes snoops already checked. The
configuration-1 ports of ``grf_top`` are given in the interface
specification, section 9, and the LSU's rules in the memory model
specification, section 5.

``grf_cluster`` holds one ``grf_top`` with GRF_L2 = 1 and one
``grf_l2_top``, connected by name, and is the top level of the
configuration-1 tests. Both blocks run on the one core clock ``clk`` at
400 MHz and share one reset.

Sizes and encodings named in this document (``GRF_L2_*``) are defined in
``rtl/include/grf_l2_params.vh`` and ``rtl/include/grf_l2_defs.vh``. Channel
fields and messages are those of ``grf_params.vh`` and ``grf_defs.vh``. The
units and their signals are given in the L2 microarchitecture document.

2 Geometry and arrays
=====================

The geometry is listed below.

=====================  ==================================================
Parameter              Value
=====================  ==================================================
Capacity               512 KiB, 8 ways, 1024 sets, 64-byte lines
Index and tag          set PA[15:6], tag PA[43:16] (28 bits)
Inclusion              every line held by the L1 is held by the L2
L1 record              per way: I, S or E/M (GRF_L2_INC_*), a superset of
                       the L1's state, because the L1 evicts clean lines
                       silently
Replacement            PLRU per set, skipping pinned and reserved ways
Reads from the LSU     8 trackers, one per LSU read txn
Write-backs from LSU   8 trackers, one per LSU WriteBack txn, and 4 line
                       buffers
Misses to the home     8, miss n serving LSU read txn n
Write-backs to home    4-entry write-back buffer, data freed after its two
                       beats, 8-entry address tracker until WbAck
Snoop queue            8 entries
Mirror                 16 entries, one per RRB entry of the LSU
=====================  ==================================================

The arrays are listed below. Every macro sits behind a RAM wrapper.

===================  ===============================================  =========================
Array                Organization                                     Macros
===================  ===============================================  =========================
Data                 one macro per {way, beat, PA[15:14]}, row        64 x fakeram7_256x256
                     PA[13:6]
Tags                 4 banks by PA[15:14], row PA[13:6], 8 tags of    4 x fakeram7_256x256
                     32 bits (28 used)
State record         8 banks by PA[15:13], row PA[12:6]: L2 state     8 x fakeregfile_128x64
                     and L1 record of each way (4 bits), PLRU         (one read, one write port)
                     (7 bits)
Set valid            1 bit per set, reset to 0; a set whose bit is    flops
                     clear reads as empty
Mirror               16 entries: line, L2 way, type                   flops
Park data            one line per RRB entry                           flops
===================  ===============================================  =========================

A lookup reads the tags first and then only the hit way's two beat macros.
The tag macros are written only when a fill installs a line. State, L1
record and PLRU changes are written to the state record, which has its own
write port, so no update takes a second cycle of a tag macro.

3 Ports
=======

Every output is driven from a flop, except that ``l2_rsp_*`` is loaded
from ``lsu_rsp_*`` in the cycle in which a released answer arrives
(section 7.2). Every port is timed as in the interface specification,
section 8.1.

3.1 Clock, reset and registers
------------------------------

The clock, reset and register ports are listed below. The APB port follows
the interface specification, section 7.

================  =====  =====  ================================================
Name              Dir    Width  Description
================  =====  =====  ================================================
clk               in     1      core clock
rst_n             in     1      active-low reset, release synchronized
                                inside (section 8)
apb_psel          in     1      APB select
apb_penable       in     1      APB enable
apb_pwrite        in     1      APB write
apb_paddr         in     12     APB address
apb_pwdata        in     32     APB write data
apb_prdata        out    32     APB read data
apb_pready        out    1      APB ready, low in reset
apb_pslverr       out    1      APB error (unmapped address)
l2_irq            out    1      an ERR_STATUS bit enabled in IRQ_EN is set
================  =====  =====  ================================================

3.2 Home side
-------------

The home-side ports carry the flits of the interface specification,
section 5.1, with the prefix ``lsu_`` of the LSU's outputs replaced by
``l2_``. The L2 holds the REQ, RSP-out and DAT-out credits and the home
holds the SNP, RSP-in and DAT-in credits, in the counts of section 5.2 of
that specification. The ports are listed below.

==================  =====  =====  ================================================
Name                Dir    Width  Description
==================  =====  =====  ================================================
l2_req_valid        out    1      REQ flit
l2_req_opcode       out    2      GRF_REQ_RD_SHARED, _RD_UNIQUE, _WRITEBACK
l2_req_txn          out    4      {0, miss index} or {1, write-back tracker index}
l2_req_addr         out    38     line address PA[43:6]
home_req_credit     in     1      REQ credit return
l2_rsp_valid        out    1      RSP-out flit
l2_rsp_opcode       out    1      GRF_RSP_SNPRESP or GRF_RSP_COMPACK
l2_rsp_resp         out    3      GRF_SNPRESP_*
l2_rsp_id           out    6      snoop id, or read txn for CompAck
home_rsp_credit     in     1      RSP-out credit return
l2_dat_valid        out    1      DAT-out beat
l2_dat_kind         out    1      GRF_DAT_WB or GRF_DAT_SNP
l2_dat_id           out    6      WriteBack txn or snoop id
l2_dat_beat         out    1      beat
l2_dat_data         out    256    data
home_dat_credit     in     1      DAT-out credit return
home_snp_valid      in     1      SNP flit
home_snp_opcode     in     1      GRF_SNP_SHARED or GRF_SNP_UNIQUE
home_snp_id         in     6      snoop id
home_snp_addr       in     38     line address
l2_snp_credit       out    1      SNP credit return
home_rspin_valid    in     1      RSP-in flit
home_rspin_opcode   in     1      GRF_RSPIN_WBACK
home_rspin_txn      in     4      WriteBack txn
l2_rspin_credit     out    1      RSP-in credit return
home_dat_valid      in     1      DAT-in beat
home_dat_txn        in     4      read txn
home_dat_beat       in     1      beat
home_dat_grant      in     2      GRF_GRANT_S, _E or _M
home_dat_error      in     1      error: the line is not installed
home_dat_data       in     256    data
l2_datin_credit     out    1      DAT-in credit return
==================  =====  =====  ================================================

3.3 LSU side
------------

The LSU-side ports are the mirror image of the home side. Their inputs
carry the names of the ``grf_top`` outputs that drive them, and their
outputs, prefixed ``up_``, drive the ``home_*`` inputs of ``grf_top`` with
the same field after the prefix. The LSU holds the REQ, RSP and DAT credits
toward the L2 (GRF_REQ_CREDITS, GRF_RSP_CREDITS, GRF_DAT_CREDITS), and the
L2 holds the SNP, RSP-in and DAT-in credits toward the LSU
(GRF_L2_UP_SNP_CREDITS, GRF_L2_UP_RSPIN_CREDITS, GRF_L2_UP_DATIN_CREDITS).
The ports are listed below.

==================  =====  =====  ================================================
Name                Dir    Width  Description
==================  =====  =====  ================================================
lsu_req_valid       in     1      REQ flit from the LSU
lsu_req_opcode      in     2      GRF_REQ_*
lsu_req_txn         in     4      {0, LSU MSHR index} or {1, LSU tracker index}
lsu_req_addr        in     38     line address
up_req_credit       out    1      REQ credit return
lsu_rsp_valid       in     1      RSP flit from the LSU
lsu_rsp_opcode      in     1      GRF_RSP_SNPRESP or GRF_RSP_COMPACK
lsu_rsp_resp        in     3      GRF_SNPRESP_*
lsu_rsp_id          in     6      L2 snoop id, or read txn for CompAck
up_rsp_credit       out    1      RSP credit return
lsu_dat_valid       in     1      DAT beat from the LSU
lsu_dat_kind        in     1      GRF_DAT_WB or GRF_DAT_SNP
lsu_dat_id          in     6      WriteBack txn or L2 snoop id
lsu_dat_beat        in     1      beat
lsu_dat_data        in     256    data
up_dat_credit       out    1      DAT credit return
up_snp_valid        out    1      snoop or recall for the LSU
up_snp_opcode       out    1      GRF_SNP_SHARED or GRF_SNP_UNIQUE
up_snp_id           out    6      L2 snoop id, returned in the answer
up_snp_addr         out    38     line address
up_snp_mark         out    1      marked snoop: park in the entry (section 5.2)
up_snp_entry        out    4      RRB entry of a marked snoop
lsu_snp_credit      in     1      SNP credit return
up_rspin_valid      out    1      RSP-in flit (WbAck)
up_rspin_opcode     out    1      GRF_RSPIN_WBACK
up_rspin_txn        out    4      WriteBack txn
lsu_rspin_credit    in     1      RSP-in credit return
up_dat_valid        out    1      fill beat for the LSU
up_dat_txn          out    4      read txn
up_dat_beat         out    1      beat
up_dat_grant        out    2      GRF_GRANT_S or _E
up_dat_error        out    1      error: the line is not installed
up_dat_data         out    256    data
lsu_datin_credit    in     1      DAT-in credit return
==================  =====  =====  ================================================

The L2 snoop id is opaque to the LSU, which returns it in its answer. The
L2 builds it as {kind, index} from GRF_L2_USNP_*, so ids are reused only
after their answer, as the interface specification, section 5.4, rule 4,
requires.

3.4 Configuration-1 sideband
----------------------------

The sideband ports are listed below. Their use is given in section 5.

==================  =====  =====  ================================================
Name                Dir    Width  Description
==================  =====  =====  ================================================
lsu_ent_req_valid   in     1      entry request (one cycle)
lsu_ent_req_idx     in     4      RRB entry index
lsu_ent_req_line    in     38     line address
lsu_ent_req_store   in     1      store entry (new, or a load entry turned into
                                  a store entry); 0 for a load entry
l2_ent_rsp_valid    out    1      answer to the entry request (one cycle)
l2_ent_rsp_idx      out    4      RRB entry index
l2_ent_rsp_grant    out    1      1 granted, 0 refused
lsu_ent_free_valid  in     1      the LSU freed an entry or returns a grant it
                                  did not use (one cycle)
lsu_ent_free_idx    in     4      RRB entry index
l2_resv_ok          out    1      the L2 holds the RSP-out credits reserved for
                                  released answers (section 5.4)
==================  =====  =====  ================================================

3.5 Cluster
-----------

The ports of ``grf_cluster`` are listed below.

==========================  =====  ===========================================================
Ports                       Dir    Connection
==========================  =====  ===========================================================
``clk``, ``rst_n``          in     both blocks (section 8)
``core_*``, ``m_axi_*``     -      core port and AXI4 master of ``grf_top``
``lsu_*`` of the core port  out    the same ports of ``grf_top``, with ``lsu_irq``
``apb_*``                   -      APB port of ``grf_top``
``l2_apb_*``                -      APB port of ``grf_l2_top`` (``apb_*`` there)
``l2_irq``                  out    ``l2_irq`` of ``grf_l2_top``
``l2_*``, ``home_*``        -      home-side ports of ``grf_l2_top`` (section 3.2)
==========================  =====  ===========================================================

Inside the cluster the coherence channels and the sideband of ``grf_top``
connect to the LSU-side ports of ``grf_l2_top`` by name, ``grf_top``'s
``home_*`` inputs to the ``up_*`` outputs of the same field.

4 Operation
===========

4.1 Tag pipeline
----------------

Every operation on a line passes through one tag pipeline that takes one
operation per cycle. Its sources, in fixed priority, are fills from the home,
LSU write-backs, LSU reads, entry requests, home snoops and victim passes
(recalls and evictions). A source that loses 16 cycles in a row
(GRF_L2_STARVE_CYCLES) is raised above the others for one grant. A pass reads
the tags and the state record, compares, checks the mirror and the busy
lines, and decides in its third stage. An operation that finds its line busy
(section 6) is held in its tracker and offered again, and holds no other
operation. A write-back pass is never held, because completion passes of
snoops on its line wait for it.

4.2 LSU reads
-------------

A ReadShared that hits is granted S when the L2 holds the line in S, and E
otherwise. A ReadUnique that hits a line held in E or M is granted E. The L1
record is set to S or E/M to match the grant. The L2 never grants M to the
LSU, because the L2 keeps the dirty copy until the L1 writes the line back.
Data is read from the hit way's two beat macros and returned in two beats
on ``up_dat_*``.

A ReadShared that misses, and a ReadUnique that misses or finds the line in
S, sends the same read to the home with txn {0, n}, where n is the LSU's
txn. A miss chooses and reserves a victim way in the same pass (section 4.5),
and an upgrade from S keeps its own way. The home's fill is installed with
the home's grant, and the LSU is granted S for a grant of S and E for a
grant of E or M. The L2 sends its CompAck to the home after the install
pass. The LSU's CompAck closes the L2's read tracker.

4.3 LSU write-backs
-------------------

A WriteBack from the LSU and its two beats are taken into a write-back
tracker and a line buffer. When both beats are in, a write-back pass writes
the line into its way, sets the L2 state to M and the L1 record to I, and
the L2 answers with WbAck on ``up_rspin_*``. The LSU writes back dirty lines
only, and every line it holds is in the L2, so a write-back pass always hits.

4.4 Home snoops
---------------

A home snoop takes a snoop queue entry. Its first pass has one of four
outcomes, listed below.

================================================  ================================================
Finding                                           Outcome
================================================  ================================================
Line not in the L2                                answered as by the LSU in release 1.0: from the
                                                  write-back buffer with data (WriteBack
                                                  cancelled) if its REQ flit has not left on
                                                  ``l2_req_*``, GRF_SNPRESP_I_WB if it has, and
                                                  GRF_SNPRESP_I otherwise
L1 record I                                       answered by the L2 from its own state and data
                                                  (filtered)
Mirror match: SnpUnique on any entry, or          marked snoop sent to the LSU, snoop queue entry
SnpShared on a store entry                        freed (parked, section 5.2)
L1 record S or E/M and no such match              plain snoop sent to the LSU; the L2 answers the
                                                  home after the LSU's answer, in a completion
                                                  pass
================================================  ================================================

The completion pass applies the snoop to the L2 state and the L1 record, and
answers the home from the LSU's answer and the L2's line as they are in that
pass. The outcomes are listed below. L2 data means the L2's line when it is
dirty, and no data when it is clean.

=====================  ===========================================  =======================  ===========
Snoop, LSU answer      Answer to the home                           L2 state                 L1 record
=====================  ===========================================  =======================  ===========
SnpShared, I           GRF_SNPRESP_S, or _S_D with the L2 data      S                        I
SnpShared, S           GRF_SNPRESP_S, or _S_D with the L2 data      S                        S
SnpShared, S_D         GRF_SNPRESP_S_D with the LSU's data, which   S                        S
                       is also written into the L2 line
SnpShared, I_D         GRF_SNPRESP_I_D with the LSU's data          I                        I
SnpUnique, I           GRF_SNPRESP_I, or _I_D with the L2 data      I                        I
SnpUnique, I_D         GRF_SNPRESP_I_D with the LSU's data          I                        I
GRF_SNPRESP_I_WB       after the write-back pass of the line, as    as for I                 I
                       for I
=====================  ===========================================  =======================  ===========

The L2 never answers GRF_SNPRESP_I_WB for an LSU WriteBack, because the
completion pass waits for every WriteBack of its line that is not yet
written.

A snoop queue entry is freed, and its SNP credit returned, when its answer
leaves for the home or when its snoop parks. The queue therefore keeps
draining while snoops are parked.

4.5 Victims and recalls
-----------------------

A miss chooses its victim in its pass: the first invalid way in PLRU order,
else the PLRU way, skipping ways pinned by a mirror entry, ways reserved by
another miss and ways of busy lines. If no way is left, the miss waits in
its tracker and is offered again. The L2 never parks its own replacement.
Because at most 7 ways of a set are pinned (GRF_L2_MAX_PINNED), every set
has an unpinned way.

A victim whose L1 record is I leaves in the miss pass, with its data copied
to the write-back buffer if it is dirty. A dirty victim needs a free
write-back buffer entry, and the miss waits for one otherwise. A victim that
the L1 may hold is recalled: a recall pass sends a SnpUnique to the LSU with
a recall id, and once the LSU has answered, an eviction pass sets the way
invalid and copies the freshest data (the LSU's answer data, else the L2's
dirty data) to the write-back buffer. A dirty victim is written back to the
home with a WriteBack, and a clean one leaves silently. The fill is
installed only once its victim has left.

4.6 Fills to the LSU and CompAck
--------------------------------

The L2 never sends the LSU a snoop or a recall of a line while a fill of
that line to the LSU waits for the LSU's CompAck. The snoop or recall waits
in its snoop queue entry or miss. The L2 sends its own CompAck to the home
after the install pass of the fill, whether or not the LSU has acknowledged
its fill yet.

Toward the home the L2 keeps the txn reuse rule of the interface
specification, section 5.3. The LSU may reuse its txn n as soon as it has
sent its own CompAck, so a new read of txn n can arrive while the L2's
CompAck of txn n still waits for an RSP-out credit. That read waits in miss
n and is sent as {0, n} only after the L2's CompAck has left ``l2_rsp_*``.

5 Configuration-1 sideband protocol
===================================

5.1 Entry requests
------------------

In TSO with the RRB, the LSU asks the L2 before it makes an RRB entry and
before it turns a load entry into a store entry. It checks its own
conditions first (a free or matching entry, the release group and boundary
rules, the L1 pin cap of seven ways). It then drives one request for one
cycle on ``lsu_ent_req_*`` with the entry index, the line and the type, and
sends no other request until the answer. An entry that is updated without a
change of type (a second load on a load entry, a store on a store entry)
needs no request.

The request passes the tag pipeline in order with home snoops. It is granted
only if all of the conditions below hold, and refused otherwise.

1. ENABLE.GRANT is set.
2. The L1 record of the line is S or E/M for a load entry, and E/M for a
   store entry.
3. The line is not busy: no home snoop of the line is in progress (from its
   first pass until its answer to the home and its completion pass), no
   recall or eviction of the line is pending, and its way is not a reserved
   victim.
4. No fill of the line to the LSU waits for the LSU's CompAck.
5. The set has fewer than 7 pinned ways, or the line's way is already
   pinned.

A grant writes the mirror entry (line, L2 way, type) and pins the way in the
pass that decides it. The answer is driven on ``l2_ent_rsp_*`` for one cycle,
at the port in the cycle after the decision. At an idle L2 the answer is at
the port 4 cycles after the request (request in cycle 0, decision in t2 of
cycle 3).

On a grant the LSU makes or changes the entry in the cycle after the answer
arrives at its port, or reports the index free in that cycle if it can no
longer use the grant. On a refusal the operation does not make an entry: a
store drains in order later and a load stays incomplete until it completes
in the ordinary way. The LSU may ask again for the same operation once it is
offered again.

5.2 Marked snoops
-----------------

A home snoop that matches the mirror as in section 4.4 is sent to the LSU on
``up_snp_*`` with ``up_snp_mark`` set, ``up_snp_entry`` naming the entry, and
an id of kind GRF_L2_USNP_MARKED. The L2 reads its own data into the park
buffer in the same pass when its copy is dirty. The LSU puts a marked snoop
into the home slot of its entry without a match of its own, if the entry is
valid and holds the snoop's line. Otherwise the entry has been released, and
the LSU serves the snoop at once. An unmarked snoop never parks in the LSU.

A marked snoop reaches the LSU's port no earlier than the cycle after the
grant of its entry, and the LSU makes the entry in that cycle, so the snoop
finds the entry made when it reaches the LSU's maintenance pipe.

5.3 Answers to marked snoops
----------------------------

The answer to a marked snoop is released when the snoop was parked in its
entry, and served at once when the LSU found the entry freed or holding
another line (interface specification, section 9.3, rule 4). The L2 tells
the two apart by the free of the entry. The LSU reports the free of an entry
with a parked snoop no earlier than the cycle in which the answer leaves
(rule 3), and answers a snoop served at once in a later cycle than the free
of the entry that the snoop names (rule 4). An answer that arrives after a
free of its entry was therefore served at once, and any other answer was
released. For each marked snoop the L2 records every free of its entry that
arrives at ``lsu_ent_free_*`` from the cycle in which the pass that marked
the snoop is in t1 up to the cycle before the LSU's answer arrives. A free
in an earlier cycle is applied to the mirror before that pass compares, so
the snoop would not have been marked. A free in the answer's own cycle is
that of a released answer.

A released answer is forwarded to the home in the cycle after it arrives,
with the home's snoop id and the response listed below. While the entry is
valid the LSU keeps the line and never writes it back, and the L2's way is
pinned, so the L2's copy is still as it was at park.

==========  ==========================  =====================  ===========================================
Snoop       LSU answer                  L2 copy at park        Answer to the home
==========  ==========================  =====================  ===========================================
any         GRF_SNPRESP_I_D or _S_D     any                    the same, with the LSU's two beats
SnpShared   GRF_SNPRESP_I or _S         clean                  GRF_SNPRESP_S
SnpShared   GRF_SNPRESP_I or _S         dirty (M)              GRF_SNPRESP_S_D, with the park buffer's data
SnpUnique   GRF_SNPRESP_I               clean                  GRF_SNPRESP_I
SnpUnique   GRF_SNPRESP_I               dirty (M)              GRF_SNPRESP_I_D, with the park buffer's data
==========  ==========================  =====================  ===========================================

The forward gives the answer of the completion pass of section 4.4 ahead of
that pass. The completion pass then applies the snoop to the L2 state and
the record as listed there, and keeps the line busy until it is done.

An answer served at once is not forwarded. Between the park and such an
answer the LSU may have written the line back and the L2 may have absorbed
it, so the park buffer can hold older data. The answer is kept with its park
entry, and the completion pass answers the home as for a plain snoop
(section 4.4), from the LSU's answer and the L2's line in that pass. A
GRF_SNPRESP_I_WB answer, which only a snoop served at once can get, is
handled the same way.

5.4 Entry frees and the answer reservation
------------------------------------------

The LSU drives ``lsu_ent_free_*`` for one cycle when it frees an entry,
including one freed on release, and when it returns a grant that it did not
use. The L2 clears the mirror entry in the cycle after the free arrives. A
pin is cleared with it, except that a pin of an entry whose marked snoop is
still waiting for its completion pass is kept until that pass. The LSU
reports the free of an index before it sends a new request with that index,
and the free of an entry with a parked snoop no earlier than the cycle in
which the answer flit leaves.

The L2 reserves min(P, GRF_RRB_GROUP) RSP-out credits toward the home. P
counts the marked snoops not yet answered to the home and the home snoops
whose first pass is under way, because such a snoop may still park. A first
pass is offered only while the credits would cover the reservation with that
snoop counted. Released answers use the reserved credits. The answer of a
marked snoop served at once uses only the credits above the reservation of
the other marked snoops, and every other RSP-out flit uses only the credits
above the reservation. RSP out takes released answers first, then the
answers of marked snoops that the L2 completes itself, and then CompAcks and
the other answers in turn.

``l2_resv_ok`` is a flop loaded from the counts of the next cycle. It is set
when the credits held, with a credit returned in this cycle, cover the
reservation with the snoops that park or are offered a first pass in this
cycle counted, and with one credit taken for an RSP-out flit sent in this
cycle or an LSU answer of a marked snoop at the port. In configuration 1 the
LSU issues an in-order SB drain only while both its own reservation and
``l2_resv_ok`` hold (memory model specification, section 3.6, rule 4, and
interface specification, section 9.3, rule 7), so a released answer always
finds an RSP-out credit at the L2. An answer served at once is not released
by a drain and is not covered by that rule.

6 Operations that meet on one line
==================================

Where two operations of the cluster meet on one line, the outcome is listed
below. A line is busy from the first pass of a home snoop until its answer
and completion pass, from the choice of a victim until it has left, and
while a recall of it is out. Pairs not listed cannot meet.

=================================  =================================  ===============================================
First                              Second                             Outcome
=================================  =================================  ===============================================
Entry request                      home snoop                         the pipe orders them. Request first: granted,
                                                                      and the snoop is marked if it is an
                                                                      invalidation, or a downgrade on a store entry.
                                                                      A downgrade on a load entry goes to the LSU
                                                                      unmarked and is served at once. Snoop first:
                                                                      the request is refused while the snoop is in
                                                                      progress
Entry request                      recall or victim choice            the pipe orders them. Request first: granted,
                                                                      and the way is never chosen as a victim.
                                                                      Victim first: the request is refused until the
                                                                      victim has left, and then by the record
Entry request                      fill to the LSU of the line        refused until the LSU's CompAck of that fill
Entry request                      LSU ReadUnique of the line         order free. A store entry needs the record at
                                                                      E/M, which the ReadUnique's grant sets; a load
                                                                      entry may be granted on S
Entry request                      LSU write-back of the line         cannot meet in a correct LSU; a request that
                                                                      finds the record at I is refused
Entry free                         entry request of the same index    the free is applied first, also in one cycle
Entry free                         home snoop matching the entry      a snoop decided before the free is applied is
                                                                      marked, the LSU serves it at once, and the L2
                                                                      answers the home in the completion pass
                                                                      (section 5.3)
Marked snoop served at once        LSU write-back of the line         the write-back pass may come before the
                                                                      LSU's answer. The completion pass waits for
                                                                      the write-back pass and answers with the L2's
                                                                      data
Home snoop                         LSU read of the line               snoop first: the read is held until the snoop
                                                                      has completed. Read first: a hit is served and
                                                                      the snoop waits for the LSU's CompAck; a miss
                                                                      goes to the home, which orders the two, and
                                                                      the snoop is answered from the L2's state
Home snoop                         LSU write-back of the line         write-back first: absorbed, record I, the snoop
                                                                      answered by the L2 with its data. Snoop first:
                                                                      the LSU answers with data and cancels a queued
                                                                      WriteBack, or answers GRF_SNPRESP_I_WB for a
                                                                      sent one, and the completion pass waits for
                                                                      the write-back pass
Home snoop                         recall of the line                 one snoop of a line is out at the LSU at a
                                                                      time; the later one waits for the answer to
                                                                      the earlier one and is then decided again
Home snoop                         LSU CompAck of the line            the snoop goes to the LSU only after the
                                                                      CompAck
Home snoop                         home fill of the line              cannot meet: the home does not snoop before
                                                                      the L2's CompAck, which follows the install
Released answer                    next home snoop of the line        the new snoop waits in its queue entry until
                                                                      the completion pass of the first is done
Recall                             LSU write-back of the line         write-back first: the recall is not sent.
                                                                      Recall first: answered as for a home snoop,
                                                                      and the eviction pass waits for the
                                                                      write-back pass
Recall                             LSU read of the line               the read is held until the victim has left,
                                                                      and then misses
Recall                             fill of the miss that chose it     the fill waits in the miss until the victim has
                                                                      left
Home fill                          LSU read of the same line          cannot meet: the LSU has one read per line
Home fill with error               any                                not installed; the LSU's fill carries the error
                                                                      flag and the reserved way stays invalid
=================================  =================================  ===============================================

7 Latencies and bounds
======================

7.1 Hit latency
---------------

A ReadShared or ReadUnique that hits at an idle L2 returns its first beat
at most GRF_L2_HIT_LATENCY (8) cycles after the cycle in which the request
flit is at ``lsu_req_*``. The designed timing is listed below, with the
request in cycle 0.

=====  ===========  ==================================================================
Cycle  Unit         Work
=====  ===========  ==================================================================
0      grf_l2_up    REQ flit at the port, registered into its read tracker
1      grf_l2_pipe  t0: arbitration; tag and record addresses to the macros
2      grf_l2_pipe  t1: tag compare, hit way, record read
3      grf_l2_pipe  t2: decision, record write, data read of the hit way's two macros
4      grf_l2_data  d1: macro outputs selected and registered
5      grf_l2_data  d2: line handed to the up unit, beat 0 loaded into the port flop
6      grf_l2_up    beat 0 at ``up_dat_*``
7      grf_l2_up    beat 1 at ``up_dat_*``
=====  ===========  ==================================================================

The first beat thus leaves 6 cycles after the request. Hits stream at one
line per two cycles, the rate of the 256-bit channel, as long as the LSU
returns each DAT-in credit within 3 cycles of its beat. Both figures are
measured by make test-cl-fig-l2hit.

7.2 Parked-answer bound
-----------------------

A parked snoop is answered within GRF_PARK_ANSWER_BOUND (8) cycles, counted
from the LSU cycle in which the last older store of its entry is written
(cycle W) to the cycle in which the answer flit is at ``l2_rsp_*``. The LSU's
share is at most GRF_L2_LSU_PARK_SHARE (7) cycles and the L2's is one cycle.
The split is listed below.

=======  ==========  ===================================================================
Cycle    Block       Work
=======  ==========  ===================================================================
W        LSU         last older store written (d1)
W+1      LSU         drain reported (d2); the entry's pointer is satisfied
W+2      LSU         entry released; the snoop enters the maintenance pipe (m0)
W+3      LSU         m1
W+4      LSU         m2
W+5      LSU         m3: answer to grf_coh
W+6      LSU         answer flit at ``lsu_rsp_*`` (W+7 when another released snoop or a
                     returning snoop takes m0 first)
W+7      L2          answer flit at ``l2_rsp_*`` (W+8 at the latest)
=======  ==========  ===================================================================

The L2 takes the LSU's answer from the port in its arrival cycle, looks up
the parked snoop by the entry in its id, forms the response and loads the
``l2_rsp_*`` flops at the end of that cycle. Released answers go ahead of
every other RSP-out flit and always find a credit (section 5.4). Their data
beats go ahead of other DAT-out beats, and the bound ends at the RSP-out flit.

7.3 Other bounds
----------------

The bounds below hold in every mode. Cycles are counted as in the interface
specification, section 5.3: only cycles in which the sender holds a credit
above its reservation on the channel of the flit count.

================================  ==========================  ===============================================
Bound                             Figure                      Counted
================================  ==========================  ===============================================
LSU answer to an unmarked snoop   GRF_L2_LSU_ANSWER_BOUND     from ``up_snp_valid`` to the answer flit at
or recall                         (128)                       ``lsu_rsp_*``
L2 CompAck                        GRF_L2_COMPACK_BOUND (256)  from the home's second fill beat to the
                                                              CompAck at ``l2_rsp_*``
LSU CompAck                       GRF_COMPACK_BOUND (128)     as in release 1.0, from the second beat at
                                                              ``up_dat_*``
================================  ==========================  ===============================================

The L2 CompAck bound is the sum of the LSU answer bound (a recall still out
when the fill arrives), 64 cycles for the eviction and install passes behind
seven other fills and the starvation counter, 32 cycles for a write-back
buffer entry, and the turn on RSP out, with the rest as margin.

8 Reset
=======

The LSU and the L2 share one reset. ``grf_cluster`` has one input
``rst_n``, synchronizes its release with the reset synchronizer wrapper and
drives the result to both blocks. Each block synchronizes its own ``rst_n``
again with the same wrapper and depth, so both leave reset in the same
cycle. A reset of one block alone is not supported, because each block
holds credits of the other from reset.

While the reset is asserted, every valid, credit-return and ready output of
the L2 is low and no input transfer is accepted. After reset every set-valid
bit is clear, so the cache is empty, every tracker, queue, mirror entry and
buffer is empty, every credit counter holds its reset value, and every
register holds the reset value of section 10. The tag, record and data
macros are not cleared, because a set whose valid bit is clear reads as
empty.

``apb_pready`` rises in the first cycle in which the L2 accepts transfers,
one cycle after its synchronized release, as ``lsu_core_ready`` does for the
LSU (interface specification, section 2). Every port accepts transfers from
that cycle on, and a request, snoop, entry request, entry free or APB access
in that cycle is accepted normally. No port accepts a transfer or counts a
credit return before it. In ``grf_cluster`` both markers rise in the same
cycle.

A reset in mid-traffic discards everything in flight in both blocks, and the
testbench must reset the home model's view of the cluster at the same time.

9 Errors
========

The error cases are listed below.

===================================  ==================================================================
Case                                 Outcome
===================================  ==================================================================
Fill error from the home             The line is not installed in the L2. The LSU's fill is sent with
                                     ``up_dat_error`` set on both beats and zero data, and the LSU
                                     acts as in release 1.0 (interface specification, section 4).
                                     The victim already chosen has left and its way stays invalid.
                                     The L2 sends CompAck, sets ERR_STATUS.FILL_ERR and records the
                                     line.
Fill error on an upgrade             The L2's copy stays in S, and the LSU's fill is as above.
LSU flit that matches no             The flit is dropped, ERR_STATUS.UP_PROTO is set and the line or
                                     id is recorded.
transaction                          The cases are a write-back pass that misses, an answer with an id
                                     that has no snoop out, a CompAck with no fill out, and a beat
                                     with no transaction
APB access to an unmapped address    PSLVERR, read data zero, no effect.
APB write to a read-only register    Ignored, without an error.
===================================  ==================================================================

ERR_ADDR holds the line address of the first error recorded while
ERR_STATUS was zero. ``l2_irq`` is high while any ERR_STATUS bit enabled in
IRQ_EN is set.

10 Registers
============

The APB port has the timing of the interface specification, section 7.
The register map is listed below.

======  ===========  ====  ===========  ==================================================
Offset  Name         Acc   Reset        Fields
======  ===========  ====  ===========  ==================================================
0x000   ID           RO    0x47524C31   block identifier
0x004   ENABLE       RW    0x3          [0] GRANT: entry requests may be granted,
                                        [1] CLKGATE: idle clock gating
0x008   POWER        RW    0x0          [0] force every gated clock on
0x00C   POWER_STAT   RO    -            [0] mirror CAM gated, [4:1] data group n gated
0x010   ERR_STATUS   W1C   0x0          [0] FILL_ERR, [1] UP_PROTO
0x014   ERR_ADDR_L   RO    0x0          line address of the first error, PA[31:6] in
                                        [31:6]
0x018   ERR_ADDR_H   RO    0x0          [11:0] PA[43:32]
0x01C   IRQ_EN       RW    0x0          interrupt enables, ERR_STATUS layout
0x020   CNT_CTRL     RW    0x1          [0] counters run, [1] write 1 to clear all
0x100+  CNT_n        RO    0x0          event counter n at 0x100 + 8n (low), + 4 (high)
======  ===========  ====  ===========  ==================================================

The event counters are 48 bits wide and are read as in the interface
specification, section 7. They are listed below.

==  ================  ===================================================================
n   Name              Counts
==  ================  ===================================================================
0   HITS              LSU reads that hit in the L2
1   MISSES            reads sent to the home
2   SNOOPS            home snoops received
3   SNP_FILTER        home snoops answered without the LSU
4   SNP_TO_LSU        home snoops sent to the LSU, marked or not
5   PARKED            marked snoops
6   RECALLS           recalls sent to the LSU
7   WB_IN             LSU write-backs absorbed
8   WB_OUT            WriteBacks sent to the home
9   ENT_GRANT         entry requests granted
10  ENT_REFUSE        entry requests refused
11  CYCLES            cycles
==  ================  ===================================================================

11 Low power
============

A hit reads one way, that is two of the 64 data macros. A snoop reads the
tags and the record, reads data only for a dirty line that must be sent, and
reaches the L1 only where the record says the L1 holds the line.

The mirror registers and each of the four data groups (16 macros by
PA[15:14]) have their own clock gate behind the clock gate wrapper. The
mirror's gate closes after GRF_IDLE_GATE_CYCLES (16) cycles without an entry
request or a free, and the mirror is matched from its registers while gated.
A data group's gate closes after 16 cycles without an access. Its enable is
raised from the registered line in t1, a cycle before the macros are
clocked at the end of t2, so gating never changes latency. ENABLE.CLKGATE
clear or POWER[0] set keeps every gate open.

12 Deadlock and forward progress
================================

The rules of the memory model specification, section 4, hold in the LSU in
both configurations. The units of the L2 must keep the rules below.

1. Every LSU request has its own tracker (a read by its txn, a WriteBack by
   its txn), and a REQ credit is returned in the cycle after each flit. An
   LSU request waits only for its turn in the pipe, for a busy line, for a
   victim way, and for the home. It never waits behind another LSU request.
2. An operation held for a busy line waits in its own tracker, queue entry
   or miss and never blocks the source it came from.
3. The LSU answers every unmarked snoop and recall within
   GRF_L2_LSU_ANSWER_BOUND. Only a marked snoop waits in the LSU, and only
   for the LSU's own older stores.
4. Answers to the home, forwarded released answers, snoops and recalls to
   the LSU, and CompAcks never wait for REQ or for a release. Released
   answers have reserved credits (section 5.4).
5. A snoop queue entry is freed when its snoop is answered or parked, so
   parked snoops never hold the queue.
6. No recall and no victim choice targets a pinned way. At most
   GRF_L2_MAX_PINNED ways of a set are pinned, and the L2 never parks its own
   replacement.
7. The L2 gives the LSU the guarantees of the home: at most one snoop or
   recall of a line is out at the LSU, none while a fill of the line waits
   for the LSU's CompAck, every WriteBack is answered with WbAck, and a snoop
   id is reused only after its answer.
8. The L2's write-back buffer frees its data when both beats are sent and
   keeps the address in the tracker until WbAck. No read of a line is sent
   to the home while a WriteBack of that line waits for WbAck.
9. A fill error from the home is not installed and is passed on with the
   LSU's fill, which is still acknowledged.
10. A pass that needs an up snoop queue entry, an answer line, a response
    line or a write-back buffer entry claims it in its decision stage, and is
    held and offered again when none is free, so no pass waits in the pipe.
    Snoops leave the up snoop queue on the SNP credits that the LSU returns
    within its answer bound.
