===================================
Griffin-LSU Interface Specification
===================================

1 Overview
==========

``grf_top`` is the load-store unit and private L1 data cache of one RV64
core. It has one clock ``clk`` (400 MHz) and one active-low asynchronous reset
``rst_n``. It connects to the core through the micro-op port, to the home node
through six credit-flowed coherence channels, to devices through an AXI4
64-bit master, and to software through an APB register port. Every output is
driven from a flop unless the tables say otherwise.

Sizes and encodings named in this document (``GRF_*``) are defined in
``rtl/include/grf_params.vh`` and ``rtl/include/grf_defs.vh``. The values of
the encodings are listed below.

================  ==========================================================
Encoding          Values
================  ==========================================================
GRF_SIZE_*        B 0, H 1, W 2, D 3
GRF_SOP_*         STORE 0, AMO 1, LR 2, SC 3, FENCE 4
GRF_AMO_*         SWAP 0, ADD 1, AND 2, OR 3, XOR 4, MIN 5, MAX 6, MINU 7,
                  MAXU 8 (9 to 15 are reserved and must not be sent)
GRF_EXC_*         NONE 0, MISALIGN 1, ACCESS 2
GRF_REQ_*         RD_SHARED 0, RD_UNIQUE 1, WRITEBACK 2
GRF_RSP_*         SNPRESP 0, COMPACK 1
GRF_SNPRESP_*     I 0, S 1, I_D 2, S_D 3, I_WB 4
GRF_DAT_*         WB 0, SNP 1
GRF_SNP_*         SHARED 0, UNIQUE 1
GRF_RSPIN_*       WBACK 0
GRF_GRANT_*       S 1, E 2, M 3
GRF_MODE_*        RVWMO 0, TSO 1, TSO_RRB 2
================  ==========================================================

2 Reset
=======

While ``rst_n`` is low every valid, ready and credit-return output is low, and
no input transfer is accepted. Release of ``rst_n`` is synchronized inside the
block. ``lsu_core_ready`` rises in the first cycle in which the unit accepts
core-port transfers, and the coherence, AXI and APB ports accept transfers
from that cycle on. An access in that first cycle is accepted normally.

After reset the cache is invalid, every queue is empty, the mode is TSO with
in-order drain, the credit counters hold their reset values (section 5.2) and
every register holds the reset value of section 7. A reset in mid-traffic
discards everything in flight. The testbench must reset the home model's view
of the unit at the same time.

3 Core micro-op port
====================

3.1 Allocation
--------------

Up to two loads and one store-type micro-op (store, AMO, LR, SC, fence) are
allocated per cycle, in program order. The unit shows its free counts and the
indices the next allocations will take. Allocations that exceed the free
counts are a protocol error of the core.

========================  =========  ====  =================================================
Signal                    Width      Dir   Meaning
========================  =========  ====  =================================================
lsu_core_ready            1          out   port accepts transfers (low in and just after reset)
core_ld_alloc_valid       2          in    load allocated in slot n; slot 1 only with slot 0
core_ld_alloc_rob         2 x 8      in    ROB tags
core_st_alloc_valid       1          in    store-type op allocated
core_st_alloc_rob         8          in    ROB tag
core_st_alloc_type        3          in    GRF_SOP_*
core_st_alloc_pos         2          in    number of this cycle's loads older than it
core_st_alloc_amo_op      4          in    GRF_AMO_*
core_st_alloc_aq          1          in    acquire bit (AMO, LR, SC)
core_st_alloc_rl          1          in    release bit
core_st_alloc_fence_pred  4          in    fence predecessor set {I, O, R, W}
core_st_alloc_fence_succ  4          in    fence successor set
core_st_alloc_fence_tso   1          in    FENCE.TSO
lsu_lq_free               6          out   free LQ entries
lsu_lq_tail               5          out   LQ index of the next load (slot 0)
lsu_sq_free               6          out   free SQ entries (0 while the SSN window is full)
lsu_sq_tail               5          out   SQ index of the next store-type op
lsu_ssn_next              8          out   SSN of the next store-type op
========================  =========  ====  =================================================

Slot 0 takes index ``lsu_lq_tail`` and slot 1 the next index, modulo
GRF_LQ_ENTRIES. The counts and indices are registered. They reflect an
allocation of the previous cycle, and a load retirement and a flush from the
second cycle after it on (section 3.4). ``lsu_sq_free`` rises only once a
store-type op has left the queue after its retirement. Every store-type op
takes one SSN.

3.2 Issue
---------

Loads and stores issue in any order once allocated, each exactly once. A
store-type op issues its address and data together. A fence never issues; LR
issues its address only.

========================  =========  ====  =================================================
Signal                    Width      Dir   Meaning
========================  =========  ====  =================================================
core_ld_issue_valid       2          in    load issue on slot n
core_ld_issue_lq_idx      2 x 5      in    LQ index
core_ld_issue_addr        2 x 44     in    physical address
core_ld_issue_size        2 x 2      in    GRF_SIZE_*
core_ld_issue_signed      2          in    sign-extend
core_ld_issue_device      2          in    DTLB device attribute
core_st_issue_valid       1          in    store-type issue
core_st_issue_sq_idx      5          in    SQ index
core_st_issue_addr        44         in    physical address
core_st_issue_size        2          in    GRF_SIZE_*
core_st_issue_data        64         in    data, or AMO and SC operand, in the low bits
core_st_issue_device      1          in    device attribute
========================  =========  ====  =================================================

The unit registers the store issue port and acts on a store-type issue one
cycle later, so the completion of a store or device store is given no earlier
than the second cycle after its issue. Load issues are taken in their issue
cycle. An AMO, LR or SC is taken to perform only once it is the oldest
store-type op and ``core_rob_head`` names it.

An access must stay within one aligned dword. One that crosses a dword
boundary completes with GRF_EXC_MISALIGN and touches nothing. AMO, LR and SC
must be naturally aligned (W or D) and device accesses may not be AMO, LR or
SC. One of size B or H, or not naturally aligned, completes with
GRF_EXC_MISALIGN, and any other one to a device address with GRF_EXC_ACCESS.

3.3 Results and completion
--------------------------

Load data may return before the load may retire, so that dependants wake
early. A load is complete, and may retire, only once ``lsu_ld_cpl_valid`` has
been given for it. Data given for a load that is later squashed is replaced by
a re-execution from the core.

========================  =========  ====  =================================================
Signal                    Width      Dir   Meaning
========================  =========  ====  =================================================
lsu_ld_data_valid         2          out   load data on result port n
lsu_ld_data_rob           2 x 8      out   ROB tag
lsu_ld_data_lq_idx        2 x 5      out   LQ index
lsu_ld_data               2 x 64     out   aligned, extended data
lsu_ld_cpl_valid          2          out   load completion
lsu_ld_cpl_rob            2 x 8      out   ROB tag
lsu_ld_cpl_exc            2 x 2      out   GRF_EXC_*
lsu_st_cpl_valid          1          out   store-type completion
lsu_st_cpl_rob            8          out   ROB tag
lsu_st_cpl_exc            2          out   GRF_EXC_*
lsu_st_cpl_data           64         out   rd value of AMO, LR and SC (SC: 0 success, 1 fail)
========================  =========  ====  =================================================

A plain store or device store completes once its address and data are in
(its write happens after retirement). A fence completes at once. AMO, LR and
SC complete when performed. A load completes when:

* it has performed (returned data) and was not squashed since;
* in TSO, every older load has performed; in RVWMO, every older load to the
  same line has performed and every older FENCE R,R is satisfied;
* every older store-type op has issued its address;
* no older fence with W or O in its predecessor set and R or I in its
  successor set, and in TSO no older AMO, LR or SC, has older stores still
  incomplete; in TSO with the RRB the load may instead complete past older
  incomplete plain stores (memory model, section 3), which makes an RRB entry;
* no older fence with O in its predecessor set and R or I in its successor
  set is still waiting for the write response of an older device store.

The fence sets name device loads I and device stores O. A fence with O in its
predecessor set stays incomplete inside the unit until every older device
store has its write response on the B channel, although it completes on the
port at once. Until then no younger store-type op is performed or written
into the cache. A fence with I in its predecessor set holds the younger loads
in its successor set until every older load, device loads included, has
returned its data. Device accesses themselves are performed only after every
older load has completed and every older store-type op is complete
(section 6), so R and W in a predecessor set order them without more.

3.4 Retire, flush and squash
----------------------------

========================  =========  ====  =================================================
Signal                    Width      Dir   Meaning
========================  =========  ====  =================================================
core_retire_ld            2          in    retire the oldest one (01) or two (11) loads
core_retire_st            1          in    retire the oldest store-type op
core_rob_head             8          in    ROB tag of the oldest op in the ROB
core_flush_valid          1          in    flush
core_flush_rob            8          in    every unretired op at or younger than this tag goes
lsu_squash_valid          1          out   re-execute from a load (one-cycle pulse)
lsu_squash_rob            8          out   its ROB tag
========================  =========  ====  =================================================

Retirement of a store-type op commits it. The unit registers
``core_retire_ld`` and frees the retired LQ entries one cycle later, which is
why ``lsu_lq_free`` lags a load retirement by a cycle more than an
allocation. A flush removes every allocated,
unretired LQ and SQ entry whose ROB tag is at or younger than
``core_flush_rob``. The ROB tag is a 7-bit index and a wrap bit, so the core
must hold at most 128 unretired ops. Any two live tags then differ by less
than 128, and the unit orders an entry against ``core_flush_rob`` by the sign
of their difference, which gives the same result as a comparison of ages
against ``core_rob_head``.

The unit registers ``core_flush_valid`` and ``core_flush_rob`` at the port and
applies the flush one cycle later, in every unit in the same cycle. The
cycle in which ``core_flush_valid`` is high is called the flush cycle F and
the next one the apply cycle F+1. What the core may do in these two cycles is
listed below.

==========================  ====================================  ====================================
Action                      Flush cycle F                         Apply cycle F+1
==========================  ====================================  ====================================
Allocation                  not allowed                           not allowed
Issue                       any allocated op; one that the flush  any allocated op; one that the flush
                            removes is dropped                    removes is dropped
Retirement                  only ops older than the flush tag     only ops older than the flush tag
Outputs that name an op     may occur and are ignored by the      may occur and are ignored by the
the flush removes           core                                  core
==========================  ====================================  ====================================

From F+2 on, ``lsu_lq_free``, ``lsu_lq_tail``, ``lsu_sq_free``,
``lsu_sq_tail`` and ``lsu_ssn_next`` reflect the flush, and the core may
allocate again. ``lsu_sq_tail`` and ``lsu_ssn_next`` then point one past the
youngest store-type op left. From F+2 on, no data, completion or squash
request names an op that the flush removed. A second flush may be given in
F+1. It is applied in F+2, and allocation then waits until F+3.

An AMO, LR or SC that the unit took to perform in F or earlier is not removed.
It finishes and completes on the port, and its SSN is not reused. The core
learns that it was kept from ``lsu_ssn_next`` in F+2, which then points one
past it, and must not reuse its ROB tag until its completion. One
refused at issue (misaligned, or to a device address) is removed like any
other op. A device load that has reached the AXI master by F+1 may still be
performed on the bus, but it returns no data and no completion.

A squash request names the oldest load to re-execute. The core answers with a
flush at or before that tag. Until that flush is applied, the unit reports no
completion for that load or any younger one. A completed load is never named
by a squash, and no load at or younger than a squashed load completes in the
squash cycle.

4 Memory ordering seen at the port
==================================

The memory model of each mode is given in the memory model specification.
Where operations of one core meet on one address or resource, the outcome is
listed below.

=================================================  =================================================
Case                                               Outcome
=================================================  =================================================
Two loads and a store to one line in one cycle     loads see older stores by program order (SQ
                                                   forwarding); a partly covered load replays
Two loads in one cycle to one data bank (PA[5:3])  one of them replays, so its data leaves 7
of different lines                                 cycles after its issue instead of 3
A snoop and a drain of the same line               the drain writes first and the snoop returns the
                                                   new data, or the drain's line is lost first and
                                                   the store re-requests ownership; never both
A snoop and a WriteBack of the same line           REQ flit not yet sent: answered with data and
                                                   the WriteBack cancelled. REQ flit sent: answered
                                                   invalid with data in the WriteBack
A snoop and a fill of the same line                cannot meet: the home does not snoop before
                                                   CompAck
An AMO and an older store to the same line         the AMO waits until the store is written
A flush and a parked request                       the request stays parked; RRB pointers to removed
                                                   stores move to the youngest surviving store
A SnpShared and an RRB entry that holds only       answered at once and nothing parks; a SnpUnique
loads                                              of the same line parks
An AMO, LR or SC and a parked request of its line  performs only after the parked request is
                                                   answered. An SC without a reservation fails
                                                   without waiting for it
An operation that would pin an eighth way of a     waits; a fill into the set takes the unpinned way
set                                                or parks, and a prefetch whose victim would be
                                                   pinned is dropped
An operation that needs an RRB entry while every   waits: a store drains later in order and a load
entry is taken or its release group is full        stays incomplete
A mode write while stores drain                    takes effect in the first cycle the SB and RRB
                                                   are empty; the old mode rules apply until then
Fill error on a load                               the load completes with GRF_EXC_ACCESS
Fill error on a committed store                    the SB entry is dropped and ERR_STATUS.ST_DROP set
Fill error on an AMO, LR or SC                     completes with GRF_EXC_ACCESS, memory unchanged
Fill error on a prefetch                           ignored
Two store-type ops issued to one dword             written in program order
=================================================  =================================================

While a mode change is pending, MODE_STAT reads the old mode with bit 4 set.
Once no SB entry waits for a fill, the change takes effect within
2 x GRF_SB_ENTRIES + GRF_PARK_ANSWER_BOUND cycles (40), measured from the
CompAck of the last store miss. The SB then drains in order at one entry in
two cycles or better, and the last parked request is answered within
GRF_PARK_ANSWER_BOUND cycles of the write that releases it.

5 Coherence channels
====================

5.1 Channels and fields
-----------------------

Each channel carries one flit per cycle with a valid and returns credits in
the other direction, one credit per pulse. A flit may be sent only while the
sender holds a credit, and a credit returned in one cycle may be used from the
next cycle on.

=====================  =========  ====  ======================================================
Signal                 Width      Dir   Meaning
=====================  =========  ====  ======================================================
lsu_req_valid          1          out   REQ flit
lsu_req_opcode         2          out   GRF_REQ_RD_SHARED, _RD_UNIQUE, _WRITEBACK
lsu_req_txn            4          out   {0, MSHR index} for reads, {1, tracker index} for WriteBack
lsu_req_addr           38         out   line address PA[43:6]
home_req_credit        1          in    REQ credit return
lsu_rsp_valid          1          out   RSP-out flit
lsu_rsp_opcode         1          out   GRF_RSP_SNPRESP or GRF_RSP_COMPACK
lsu_rsp_resp           3          out   GRF_SNPRESP_* for a snoop response
lsu_rsp_id             6          out   snoop id, or read txn for CompAck
home_rsp_credit        1          in    RSP-out credit return
lsu_dat_valid          1          out   DAT-out beat
lsu_dat_kind           1          out   GRF_DAT_WB or GRF_DAT_SNP
lsu_dat_id             6          out   WriteBack txn or snoop id
lsu_dat_beat           1          out   beat (bytes 0-31 or 32-63)
lsu_dat_data           256        out   data
home_dat_credit        1          in    DAT-out credit return
home_snp_valid         1          in    SNP flit
home_snp_opcode        1          in    GRF_SNP_SHARED or GRF_SNP_UNIQUE
home_snp_id            6          in    snoop id, returned in the response
home_snp_addr          38         in    line address
lsu_snp_credit         1          out   SNP credit return
home_rspin_valid       1          in    RSP-in flit (WbAck)
home_rspin_opcode      1          in    GRF_RSPIN_WBACK
home_rspin_txn         4          in    WriteBack txn
lsu_rspin_credit       1          out   RSP-in credit return
home_dat_valid         1          in    DAT-in beat (fill)
home_dat_txn           4          in    read txn
home_dat_beat          1          in    beat
home_dat_grant         2          in    GRF_GRANT_S, _E or _M
home_dat_error         1          in    error: the line is not installed
home_dat_data          256        in    data
lsu_datin_credit       1          out   DAT-in credit return
=====================  =========  ====  ======================================================

5.2 Credits
-----------

The credit counts at reset are listed below.

=============  ==================  =====  ===============================
Channel        Credits             Count  Held by
=============  ==================  =====  ===============================
REQ            GRF_REQ_CREDITS     4      unit
RSP out        GRF_RSP_CREDITS     4      unit
DAT out        GRF_DAT_CREDITS     4      unit
SNP            GRF_SNP_CREDITS     8      home
RSP in         GRF_RSPIN_CREDITS   4      home
DAT in         GRF_DATIN_CREDITS   4      home
=============  ==================  =====  ===============================

5.3 Transactions
----------------

A read (ReadShared or ReadUnique) is answered by two DAT-in beats in any
order, both with the same grant and error flag. ReadShared is granted S or E
and ReadUnique E or M. The unit sends CompAck for a read once the line is
installed and either the operation that caused the miss has used it or 16
cycles have passed. In every mode CompAck leaves RSP out within
GRF_COMPACK_BOUND cycles of the second fill beat, counting only the cycles in
which the unit holds a DAT-out credit and more RSP-out credits than it
reserves for released snoop answers (memory model, section 3.6). The
reservation is at most GRF_RRB_GROUP credits for the next release group and
one for each released answer not yet sent, and it is not seen at the ports.
While requests are parked, a home that keeps the other credits back
therefore delays CompAcks and plain snoop answers. The bound holds
for error fills as well, and with a fill arriving for every MSHR at once. No
CompAck waits for an RRB release, because a parked replacement is withdrawn
after GRF_REPL_PARK_LIMIT cycles (memory model, section 4). The home tracks
a read by its txn until its CompAck, so the unit sends a read with a txn only
in a later cycle than the CompAck of the previous read with that txn.

A WriteBack is a REQ flit followed by two DAT-out beats of kind GRF_DAT_WB
with the WriteBack's txn. The home answers every WriteBack it receives with
one WbAck. The unit sends no read for a line while a WriteBack of that line
waits for its WbAck.

A snoop is answered by one RSP-out flit, and for GRF_SNPRESP_I_D and _S_D by
two DAT-out beats of kind GRF_DAT_SNP with the snoop id. SnpShared leaves the
line in S or I; SnpUnique leaves it in I. A snoop that finds no line answers
GRF_SNPRESP_I. A snoop that finds a WriteBack not yet sent answers with data
and cancels that WriteBack. A snoop that finds a WriteBack already sent
answers GRF_SNPRESP_I_WB, and the home takes the data from that WriteBack.
A WriteBack counts as sent once its REQ flit has left on ``lsu_req_*``, so a
GRF_SNPRESP_I_WB answer always follows the REQ flit of its WriteBack, and a
cancelled WriteBack sends neither its REQ flit nor its DAT beats. When the
REQ credit for a waiting WriteBack becomes usable in the cycle the unit
checks it for the snoop, the flit leaves and the answer is GRF_SNPRESP_I_WB.
Clean lines are evicted silently.

5.4 The home's guarantees
-------------------------

The home model must keep these rules.

1. It never sends a second snoop for a line to the unit until the first is
   answered.
2. It never snoops a line to the unit between sending a fill of that line and
   receiving its CompAck.
3. It answers every WriteBack with a WbAck, and takes a WriteBack whatever
   the state of its line's transaction, even one that overtakes the writer's
   CompAck.
4. It reuses a snoop id only once that snoop is answered, that is with its
   RSP-out flit, or with its second DAT-out beat when data follows; the reuse
   may come in the cycle of that flit or beat.

A snoop may stay unanswered while the unit has parked it. A parked snoop is
answered within 8 cycles after the last older store of its entry is written
(memory model, section 4).

6 AXI4 device master
====================

Device loads are performed when they reach the ROB head and device stores
after they are committed, one at a time in program order, with AXI ID 0.
The master drives the standard AXI4 write-address, write-data, write-response,
read-address and read-data channels (``m_axi_*``) with a 44-bit address,
64-bit data, single-beat INCR bursts (AxLEN 0), AxSIZE from the access size
and WSTRB from its bytes. Every access is device non-bufferable (AxCACHE 0),
unprivileged, secure and data (AxPROT 0), normal (AxLOCK 0) with AxQOS 0. SLVERR or DECERR on a load completes it with
GRF_EXC_ACCESS; on a store it sets ERR_STATUS.DEV_ST.

7 Registers
===========

The APB port (``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr``
[11:0], ``apb_pwdata`` [31:0], ``apb_prdata``, ``apb_pready``,
``apb_pslverr``) runs on ``clk``. Every access completes in its access phase
with no wait states. The address, PWRITE and PWDATA are sampled in the setup
phase, and a write takes effect at the end of its access phase. An unmapped
address returns PSLVERR and reads zero.
``lsu_irq`` is high while any ERR_STATUS bit enabled in IRQ_EN is set.

The register map is listed below.

======  ===========  ====  ===========  ==================================================
Offset  Name         Acc   Reset        Fields
======  ===========  ====  ===========  ==================================================
0x000   ID           RO    0x47524601   block identifier
0x004   MODE         RW    0x1          [1:0] requested mode (GRF_MODE_*; 3 is ignored)
0x008   MODE_STAT    RO    0x1          [1:0] active mode, [4] change pending
0x00C   ENABLE       RW    0xF          [0] prefetcher, [1] way prediction, [2] RRB,
                                        [3] idle clock gating
0x010   POWER        RW    0x0          [0] force every gated clock on
0x014   POWER_STAT   RO    -            [n] clock of domain n gated (LQ, SQ, SB, RRB, PF,
                                        banks 0-7, MSHR lines as bits 0-13)
0x018   ERR_STATUS   W1C   0x0          [0] ST_DROP, [1] DEV_ST
0x01C   ERR_ADDR_L   RO    0x0          error address [31:0]
0x020   ERR_ADDR_H   RO    0x0          [11:0] error address [43:32]
0x024   IRQ_EN       RW    0x0          interrupt enables for ERR_STATUS bits
0x028   CNT_CTRL     RW    0x1          [0] counters run, [1] write 1 to clear all
0x100+  CNT_n        RO    0x0          event counter n at 0x100 + 8n (low), + 4 (high)
======  ===========  ====  ===========  ==================================================

With ENABLE[1] clear a load reads its tags and then the one hit way, so a
hit's data leaves 7 cycles after its issue.

ERR_ADDR_L and ERR_ADDR_H hold the address of the first error recorded while
ERR_STATUS reads zero. It is the line address (PA[5:0] zero) of a dropped
store, or the byte address of a device store. When both errors come in one
cycle, the dropped store's address is kept.

The event counters are 48 bits. Reading the low half latches the high half,
which the next read of the high half returns. The counters are listed below.

==  ================  =======================================================
n   Name              Counts
==  ================  =======================================================
0   LOADS             load completions given on the port
1   STORES            stores and device stores committed (AMO and SC are not
                      counted)
2   WAY_READS         data-way reads by loads
3   WAY_MISPRED       way mispredictions
4   HITS              load pipe passes that return data read from the cache,
                      the pass after a miss's fill included
5   MISSES            MSHR allocations
6   MISS_CYCLES       sum over cycles of MSHRs in use
7   STORES_DRAINED    SB drains written
8   SNOOPS            snoops received
9   PARKED            snoops parked
10  PARK_WORST        largest parked-answer latency seen (cycles)
11  SNP_SQUASH        squash requests caused by a snoop
12  RRB_FULL          cycles an RRB entry was wanted and not made
13  MSHR_FULL         cycles a request found every MSHR busy
14  PF_ISSUED         prefetches sent
15  PF_USED           prefetched lines hit by a demand access
16  CYCLES            cycles
17  MISS_MAX          largest number of MSHRs in use
==  ================  =======================================================

RRB_FULL counts every cycle in which an SB drain or a load wanted an RRB
entry, or a change to one, and did not get it, for any of the reasons that
make an operation wait (memory model, section 3.1). The cycle in which a drain
is made a release-group boundary counts as well. A cycle counts once when both
requests wait.

The parked-answer latency behind PARK_WORST is measured in 8 bits and
saturates at 255 cycles, so a snoop answered later than that is counted as
255.

8 Port timing
=============

8.1 Port budgets
----------------

Every port but ``clk`` and ``rst_n`` is timed against a clock of the same
period as ``clk`` (period T of 2500 ps, clock uncertainty 50 ps). Before
layout that clock is ideal, and in the layout it follows the latency of the
block's own clock tree, because the neighbours of every port sit on the same
core clock behind a like tree. An input arrives its maximum delay after
the clock edge, and an output must be stable its maximum delay before the next
edge. The minimum delays set the hold checks at the ports. Each input is
driven by a ``BUFx2_ASAP7_75t_R`` cell and each output drives 4 fF. The
budgets of the ports are listed below by interface, as fractions of T and in
ps.

==========  ===  ========================================================  ===============  =============
Group       Dir  Ports                                                     Max delay        Min delay
==========  ===  ========================================================  ===============  =============
core_in     in   ``core_*``                                                0.50 T (1250)    0.02 T (50)
core_out    out  ``lsu_core_ready``, ``lsu_lq_*``, ``lsu_sq_*``,           0.50 T (1250)    0.02 T (50)
                 ``lsu_ssn_next``, ``lsu_ld_*``, ``lsu_st_*``,
                 ``lsu_squash_*``
chan_in     in   ``home_*``                                                0.50 T (1250)    0.02 T (50)
chan_out    out  ``lsu_req_*``, ``lsu_rsp_*``, ``lsu_dat_*``,              0.50 T (1250)    0.02 T (50)
                 ``lsu_snp_credit``, ``lsu_rspin_credit``,
                 ``lsu_datin_credit``
axi_in      in   ``m_axi_awready``, ``m_axi_wready``, ``m_axi_arready``,   0.50 T (1250)    0.02 T (50)
                 ``m_axi_b*`` but ``m_axi_bready``,
                 ``m_axi_r*`` but ``m_axi_rready``
axi_out     out  every other ``m_axi_*`` port                              0.50 T (1250)    0.02 T (50)
apb_in      in   ``apb_psel``, ``apb_penable``, ``apb_pwrite``,            0.50 T (1250)    0.02 T (50)
                 ``apb_paddr``, ``apb_pwdata``
apb_out     out  ``apb_prdata``, ``apb_pready``, ``apb_pslverr``,          0.50 T (1250)    0.02 T (50)
                 ``lsu_irq``
==========  ===  ========================================================  ===============  =============

With these budgets an input reaches its first register
through at most 1.2 ns of logic, and an output leaves its last register
through at most 1.2 ns. ``rst_n`` is asynchronous and is not timed, because it
reaches only the reset synchronizer (section 2), whose release is timed as
usual.

9 Configuration 1
=================

9.1 The GRF_L2 parameter
------------------------

``grf_top`` has one build parameter, GRF_L2, which is 0 by default. With
GRF_L2 = 0 the unit is release 1.0 and its coherence port goes to the home.
The ports of section 9.2 are then unused: their inputs are not read and
must be tied low, and their outputs are held low. With GRF_L2 = 1 the
coherence port of section 5 goes to the private L2 (``grf_l2_top``), which
plays the home with the same messages, credits and guarantees, and the
sideband of section 9.2 connects the RRB to the L2's reorder check. The L2
and the cluster that holds both blocks are given in the Griffin-L2
specification.

9.2 Ports added
---------------

The ports that ``grf_top`` gains for configuration 1 are listed below.
``home_snp_mark`` and ``home_snp_entry`` are fields of the SNP flit and are
valid with ``home_snp_valid``.

======================  =========  ====  =================================================
Signal                  Width      Dir   Meaning
======================  =========  ====  =================================================
lsu_ent_req_valid       1          out   entry request (one cycle)
lsu_ent_req_idx         4          out   RRB entry index
lsu_ent_req_line        38         out   line address PA[43:6]
lsu_ent_req_store       1          out   store entry, new or turned from a load entry
l2_ent_rsp_valid        1          in    answer to the entry request (one cycle)
l2_ent_rsp_idx          4          in    RRB entry index
l2_ent_rsp_grant        1          in    1 granted, 0 refused
lsu_ent_free_valid      1          out   entry freed, or a grant returned unused
lsu_ent_free_idx        4          out   RRB entry index
home_snp_mark           1          in    the snoop is marked for its entry
home_snp_entry          4          in    RRB entry of a marked snoop
l2_resv_ok              1          in    the L2 holds the RSP credits reserved for
                                         released answers
======================  =========  ====  =================================================

The new outputs belong to the port group chan_out and the new inputs to
chan_in of section 8.1.

9.3 Rules in configuration 1
----------------------------

In configuration 1 the unit keeps the rules below. Their timing on the L2
side is given in the Griffin-L2 specification, section 5.

1. In TSO with the RRB, an operation that would make an RRB entry, or turn
   a load entry into a store entry, first passes the unit's own checks
   (memory model, section 3.1) and then sends one entry request. At most
   one request is outstanding. The operation makes or changes its entry only
   on a grant, in the cycle after the grant arrives, or the unit reports the
   index free in that cycle.
2. An operation that is refused makes no entry. A store drains in order
   later and a load stays incomplete until it completes in the ordinary way.
   A refusal counts in RRB_FULL like any other wait for an entry.
3. Every entry freed, and every grant not used, is reported on
   ``lsu_ent_free_*``. The free of an index is reported no later than the
   cycle in which a new request with that index is sent, and the free of an
   entry with a parked snoop no earlier than the cycle in which its answer
   flit leaves.
4. A marked snoop is put into the home slot of its entry, without a match of
   its own, when the entry is valid and holds the snoop's line. Otherwise it
   is served at once, and its answer leaves in a later cycle than the free
   of the entry that it names. An unmarked snoop is always served at once.
5. The answer flit of a parked snoop leaves RSP out at most
   GRF_L2_LSU_PARK_SHARE (7) cycles after the cycle in which the last older
   store of its entry is written. PARK_WORST measures this share.
6. An unmarked snoop, and a marked snoop served at once, is answered within
   GRF_L2_LSU_ANSWER_BOUND (128) cycles of its SNP flit, counted as the
   CompAck bound of section 5.3.
7. An in-order SB drain is issued only while ``l2_resv_ok`` is high, in
   addition to the unit's own reservation (memory model, section 3.6).
   ``l2_resv_ok`` counts an answer from the cycle after the answer is at
   ``lsu_rsp_*``, so the drain is also issued only in a cycle after every
   answer released by earlier drains has left.

Where operations of one core meet on one line in configuration 1, the
outcomes of section 4 hold, with the cases below added.

=================================================  =================================================
Case                                               Outcome
=================================================  =================================================
An entry request refused by the L2                 as for a full RRB: a store drains in order later
                                                   and a load stays incomplete
A marked snoop for an entry already released       served at once
A marked snoop whose entry now holds another line  served at once
A snoop that matches an RRB entry but is           served at once; the L2 sends one only for a
not marked                                         downgrade of a line with a load entry
=================================================  =================================================
