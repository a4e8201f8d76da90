============================
Griffin-L2 Microarchitecture
============================

1 Units
=======

``grf_l2_top`` holds seven units and the wrappers. The units talk only
through ``grf_l2_top`` and every unit-to-unit signal is listed in section 6.
Its ``rst_n`` passes one reset synchronizer (``grf_reset_sync``), whose
output resets every unit. The only logic of the top is the port-ready flop,
which rises with ``apb_pready`` in the cycle after that release and masks
every input valid, APB select and credit return until then (specification,
section 8). The clock gates sit in grf_l2_data (five) and grf_l2_chk (one).
The units are listed below.

=============  ==========================================================  ==========================
Unit           Job                                                         Main storage
=============  ==========================================================  ==========================
grf_l2_pipe    arbitration, tag pipeline, L2 state, L1 record, PLRU,       4 tag macros, 8 record
               set-valid bits, victim choice, same-set hazards, every      register files, flops
               decision
grf_l2_data    data array, read and write timing, line delivery, group     64 data macros
               clock gates
grf_l2_up      LSU-facing home: read and write-back trackers, line         16 trackers, 10 lines
               buffers, fills, WbAcks and snoops to the LSU, LSU-side
               credits
grf_l2_coh     home-facing agent: snoop queue, parked snoops, answers,     8 slots, 16 park lines,
               forwarded released answers, home credits and                2 answer lines
               reservation, CompAck and WriteBack flits
grf_l2_mshr    misses to the home, fill buffers, victim sequencing,        8 misses with lines,
               write-back buffer and tracker                               4 x 64 B, 8 addresses
grf_l2_chk     mirror of the RRB entries, entry request port, match and    16 mirror entries
               pins, grant answers, frees
grf_l2_regs    APB registers, error status, event counters                 registers, counters
=============  ==========================================================  ==========================

Signals are named with the unit prefix (``l2p_``, ``l2d_``, ``l2u_``,
``l2c_``, ``l2m_``, ``l2k_``, ``l2r_``), then the stage when they belong to
one, then the name. Widths given as names are the ``GRF_*`` and
``GRF_L2_*`` parameters without their prefix.

2 Tag pipeline
==============

2.1 Stages
----------

``grf_l2_pipe`` takes one operation a cycle through three stages. The work
of each stage is listed below.

=====  =========================================================================
Stage  Work
=====  =========================================================================
t0     One source granted by fixed priority (fill, LSU write-back, LSU read,
       entry request, snoop, victim) with a starvation counter per class. The
       set goes to the read address of its tag bank (PA[15:14]) and of its
       record bank (PA[15:13]); both are clocked at the end of t0. A source
       whose tag bank was written by a fill granted in either of the two
       previous cycles is not granted.
t1     Tag row out of the macro and compared way by way (tag match vector).
       Record row and set-valid bit read and merged with the writes of the
       two ops ahead. Line sent to grf_l2_coh, grf_l2_mshr, grf_l2_up and
       grf_l2_chk for their busy checks, mirror match and pins, whose answers
       are registered into t2. The op's data group clock enable is raised.
       The write flag and write source of the op's access are set by its
       kind.
t2     A way hits when its tag matches and its state is valid. The record
       row, the mirror match and the pin mask come from registers. The op is
       decided (hit, miss, victim, grant or refusal, snoop outcome, or
       held). At the end of t2 the record, set-valid bit and PLRU are
       written, a fill writes its tag row, the data macros are read or
       written, and claims and events leave for the other units.
=====  =========================================================================

The decision of each operation in t2 is listed below.

==========  ==========================================================================
Op          t2 decision
==========  ==========================================================================
FILL        Tag, state (the home's grant), record (S for a grant of S, else E/M)
            and PLRU written. The line is written from the fill buffer and sent to
            grf_l2_up as the LSU's fill, and grf_l2_mshr is told the install is
            done. A fill is offered only once its victim has left and both beats
            are in.
WB          Must hit. The line is written from the up line buffer, the state set
            to M and the record to I, and grf_l2_up sends WbAck. A miss is a
            protocol error, and the WbAck is still sent so that the LSU's
            tracker is freed.
READ        held if the line is busy, or if a hit finds no up response line. Hit:
            grant (section 4.2 of the specification), record, PLRU, data read to
            grf_l2_up. ReadUnique on S, or a miss: miss to grf_l2_mshr with the victim
            (section 2.3); held if no victim way or no write-back buffer entry for a
            dirty victim. A victim that the L1 may hold is never recalled in the
            miss pass, because the busy answers name the missing line. It is
            marked RECALL and its recall pass checks the victim line.
ENTRY       grant or refuse by the rules of the specification, section 5.1; a grant
            goes to grf_l2_chk with the way.
SNOOP       first pass: outcome ANSWER, FORWARD, PARK or HELD (specification,
            section 4.4). HELD when the line is busy, or when the outcome needs an up
            snoop queue entry or a coh answer line that is not free, and for PARK
            while grf_l2_coh still uses the park entry (``l2c_park_used``).
            A mirror match decides ahead of the record, so a matching snoop parks
            even when the record is I. PARK reads the L2 data into the park line
            when the L2 copy is M.
SNPDONE     Completion pass. State and record are changed, the snoop is answered
            to the home with data from its source, and an LSU line answered S_D
            is written into the array. A SnpShared answered I_D leaves the L2
            line invalid, because the LSU's data is newer than the L2 copy and
            is not written. A marked snoop whose answer was released
            (``l2c_snp_released``) was answered by grf_l2_coh before the pass,
            which then reads no L2 data for the home. ``l2p_t2_snp_out`` is HELD
            or ANSWER. A pass that is not held releases the LSU answer line it
            was offered with.
RECALL      the victim is still valid: send a SnpUnique recall to the LSU if the
            record is not I, else behave as EVICT. Held while the victim line has
            an unacknowledged LSU fill or another snoop out at the LSU.
EVICT       The way is set to I and the freshest data (the LSU answer line, else a
            dirty L2 copy) goes to a write-back buffer entry. Held if none is free.
            A clean victim claims no entry.
==========  ==========================================================================

2.2 Same-set hazards
--------------------

The state record has one read port (clocked at the end of t0) and one write
port (clocked at the end of t2). An op therefore misses the writes of the
two ops ahead of it. In its t1 the op one ahead is in t2 and writes at the
end of the cycle, and the write of the op two ahead is kept in a register
(set and row). The younger matching write replaces the row read, and the
result is registered into t2, so the decision starts from a register. This
is the only bypass, and no op stalls for a record hazard. The set-valid bit
is bypassed with the row.

The tag macros are single-port and are written only by a fill, at the end of
its t2. The op granted one cycle after the fill would read a stale row, and
the op granted two cycles after it would read in the cycle of the write. The
arbiter therefore grants no op of the fill's tag bank in the two cycles
after a fill grant (GRF_L2_TAG_WRITE_HOLD). Ops of the other three banks go
on.

A line becomes busy by the t2 of an op, and the busy answers in t2 come from
registers read in t1, so they miss the op one ahead. The pipe compares the
line in t1 with the line that each of the two ops ahead made busy (a snoop
sent to the LSU or parked, a victim marked RECALL, a recall sent, a line
sent to the write-back buffer, a fill sent to the LSU) and registers the
result. The op two ahead counts because a line it sends to the write-back
buffer reaches the buffer only at the end of its d2. The way that the op one
ahead reserved, or whose snoop it sent to the LSU, is added to the busy ways
of its set in the same way. The mirror is written at the end of t2. The
mirror match and the pin mask are taken in t1 with the grant decided in t2
in the same cycle, and registered (section 6.6), so the next op sees every
grant. A completion pass of the op one ahead is seen one op later, which
only keeps a way pinned one cycle longer.

Each op kind reads the busy answers listed below. A held op is offered
again by its source, and a refused entry request is answered.

=========  =====================================================================
Op         Held (or refused) when
=========  =====================================================================
FILL       ``l2c_t2_busy`` (completion of a snoop of the line still to come)
WB         never
READ       ``l2c_t2_busy``, ``l2m_t2_victim``, ``l2m_t2_wbq_hit``
ENTRY      ``l2c_t2_busy``, ``l2m_t2_victim``, ``l2u_t2_unacked`` (refused)
SNOOP      ``l2c_t2_busy``, ``l2m_t2_recall_out``, ``l2m_t2_victim`` while the
           record is not I; before it goes to the LSU also ``l2u_t2_unacked``;
           before it parks also ``l2c_park_used`` of its entry
SNPDONE    ``l2u_t2_wbpend`` (an LSU WriteBack of the line not yet written)
RECALL     ``l2c_t2_busy``, ``l2u_t2_unacked``
EVICT      ``l2u_t2_wbpend``
=========  =====================================================================

2.3 Victim choice
-----------------

The candidates are the ways that are not pinned (``l2k_t2_pin_mask``), not
reserved by another miss (``l2m_t2_reserved``) and not the way of a busy
line. A busy line here is one whose plain snoop is out at the LSU until its
completion pass, which the pipe keeps by snoop slot. The victim is the first
invalid candidate in PLRU order, else the PLRU way if it is a candidate, else
the first candidate in PLRU order. An upgrade from S keeps its own way. With
no candidate the miss is held.

The PLRU is a tree in heap order (node n has children 2n+1 and 2n+2) whose
node bit of 0 points at the lower half of its ways. A read hit and a fill
touch their way, pointing every node on its path away from it. No other op
touches the PLRU.

3 Arrays and data timing
========================

3.1 Tags and state record
-------------------------

A tag row holds the eight 32-bit tag slots of a set, with the tag in bits
[27:0] and bits [31:28] written as zero. A state record row holds, for way
w, the L2 state in bits [4w+1:4w] and the L1 record in bits [4w+3:4w+2], and
the PLRU in bits [38:32]. Bits [63:39] are written as zero. The record
register files are 1R1W macros behind a new two-port RAM wrapper
(``grf_ram_2p``) with the read and the write clocked by ``clk``; below 4,096
bits the wrapper uses flops, as ``grf_ram_sp`` does. The tag and data macros use
``grf_ram_sp``, which gains the shape 256 x 256 (fakeram7_256x256). The
1,024 set-valid bits are flops with reset. A set whose bit is clear reads as all ways
invalid with PLRU zero, and the first record write of the set sets it.

3.2 Data
--------

The data array is accessed only from t2 of the pipe, one op a cycle, so no
two accesses meet on a macro and the unit needs no arbiter. Each access uses
the two beat macros of one way in one group (PA[15:14]), at row PA[13:6].
The timing is listed below.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
t2     Group and row from pipe registers, way and access decided in t2,
       macros clocked at the end of t2. The write flag ``l2p_t2_wr`` and the
       source ``l2p_t2_wsrc`` depend on the op kind alone and come from pipe
       registers, and each source drives its line from a register loaded in
       t1. The 512-bit source select is therefore settled early, and the
       decision only enables the macros of one way.
d1     Macro outputs of the group and way selected for each beat and
       registered. When the op delivers its write data instead (fill to the
       LSU, victim from an LSU answer, queued WriteBack to a snoop answer), that
       line is registered instead.
d2     Line driven on ``l2d_d2_*`` to its destination, which registers it at
       the end of d2.
=====  ==========================================================================

Each group has a clock gate. Its enable is set by ``l2p_t1_group_use`` and
drops after GRF_L2_IDLE_GATE_CYCLES cycles without use, unless ENABLE.CLKGATE
is clear or POWER[0] is set.

4 Trackers and allocation
=========================

No tracker is allocated by a search. The indexed structures are listed
below.

======================  ================================  ==================================================
Structure               Index                             Allocated and freed
======================  ================================  ==================================================
Read tracker (up)       LSU read txn                      REQ flit; freed by the LSU's CompAck
WriteBack tracker (up)  LSU WriteBack txn                 REQ flit; freed when WbAck is sent
WB line (up)            lowest free of 4                  first beat of a WriteBack; freed by its WB pass
Answer line (up)        lowest free of 4                  first data beat of an answer; freed when each of
                                                          its users has released it
Response line (up)      in claim order, 2                 claimed in t2 of a hit or fill; freed when beat 0
                                                          is sent
Up snoop queue          FIFO of 4                         claimed in t2; freed when the flit is sent
Miss (mshr)             LSU read txn                      t2 of a miss; freed by the install pass or an
                                                          error fill
Write-back buffer       lowest free of 4                  claimed in t2 of a dirty victim; data freed after
                                                          its two beats
WB address tracker      lowest free of 8                  with its buffer entry; freed by WbAck
Snoop slot (coh)        lowest free of 8                  home snoop flit; freed by the answer or the park
Park entry (coh)        RRB entry                         t2 of PARK; freed by its completion pass
Answer line (coh)       lowest free of 2                  claimed in t2; freed after the home beats
Mirror entry (chk)      RRB entry                         grant; freed by the LSU's free
======================  ================================  ==================================================

A resource claimed in t2 is offered as a registered room flag that its
owner updates at the end of the claiming cycle, so the next op's t2 sees the
claim. An op that finds no room is held.

An upstream answer line is used by the completion pass (SnpShared answered
S_D), by the eviction pass (recall answered I_D) and by grf_l2_coh (data to
the home). grf_l2_up marks the users when the answer arrives and frees the
line when each has released it.

5 Credits and reservation
=========================

The credit counters and their owners are listed below.

=========================  ==========  ==================================================
Counter                    Owner       Rule
=========================  ==========  ==================================================
REQ to the home            grf_l2_coh  GRF_L2_REQ_CREDITS at reset
RSP out to the home        grf_l2_coh  GRF_L2_RSP_CREDITS at reset; min(P, GRF_RRB_GROUP)
                                       reserved for released answers, P as in section
                                       6.4
DAT out to the home        grf_l2_coh  GRF_L2_DAT_CREDITS at reset
SNP from the home          grf_l2_coh  returned when a slot is freed
RSP-in, DAT-in from home   grf_l2_coh  returned when the flit or beat is taken
REQ from the LSU           grf_l2_up   returned the cycle after each flit
RSP from the LSU           grf_l2_up   returned the cycle after each flit
DAT from the LSU           grf_l2_up   returned when the beat enters a line
SNP to the LSU             grf_l2_up   GRF_L2_UP_SNP_CREDITS at reset
RSP-in to the LSU          grf_l2_up   GRF_L2_UP_RSPIN_CREDITS at reset
DAT-in to the LSU          grf_l2_up   GRF_L2_UP_DATIN_CREDITS at reset
=========================  ==========  ==================================================

RSP out takes, in order, a forwarded released answer, then the answers of
park entries, then CompAcks and plain answers in turn on the credits above
the reservation. Of the park entries, a released answer that found no
credit goes first, and an answer served at once takes only the credits
above the reservation of the other marked snoops. DAT out takes
released-answer beats first, then WriteBack beats and other answer beats in
turn. ``l2_resv_ok`` is registered from the credit count and the reservation.

6 Unit interfaces
=================

Each table lists the outputs of one unit with their destination. A unit's
inputs are the signals that name it as destination, and the top-level ports
given with it. A stage column entry gives the cycle in which the signal is
valid; "reg" means driven from a flop outside the stages, and "comb" a
combinational output in the cycle of its cause. Offers (``*_valid`` with a
``*_ready`` answer) hold their fields until taken.

6.1 grf_l2_pipe
---------------

grf_l2_pipe has no top-level port. Its outputs are listed below.

========================  ================  ===========  =====  ===============================================
Signal                    Width             To           Stage  Meaning
========================  ================  ===========  =====  ===============================================
l2p_fill_ready            1                 mshr         t0     fill granted
l2p_wb_ready              1                 up           t0     write-back pass granted
l2p_rd_ready              1                 up           t0     read granted
l2p_ent_ready             1                 chk          t0     entry request granted into the pipe
l2p_snp_ready             1                 coh          t0     snoop pass granted
l2p_vic_ready             1                 mshr         t0     victim pass granted
l2p_t1_valid              1                 coh, mshr,   t1     op in t1 (busy checks)
                                            up
l2p_t1_line               LINE_ADDR_W       coh, mshr,   t1     its line
                                            up, chk
l2p_t1_set                L2_SET_W          mshr         t1     its set (reserved ways)
l2p_t1_group_use          L2_DATA_GROUPS    data         t1     group whose macros t2 may clock
l2p_t1_ans_idx            L2_UP_ANS_LINE_W  up           t1     answer line the op reads in t2
l2p_t2_valid              1                 chk          t2     op in t2
l2p_t2_line               LINE_ADDR_W       chk          t2     its line (mirror match)
l2p_t2_set                L2_SET_W          chk          t2     its set (pin mask)
l2p_t2_acc                1                 data         t2     array read or write of this op
l2p_t2_acc_set            L2_SET_W          data         t2     set (group and row)
l2p_t2_acc_way            L2_WAY_W          data         t2     way
l2p_t2_wr                 1                 data         t2     the access, if any, writes the source line
                                                                (by op kind)
l2p_t2_wsrc               L2_WSRC_W         data         t2     GRF_L2_WSRC_* of the write or delivered line
                                                                (by op kind)
l2p_t2_out                1                 data         t2     deliver a line in d2
l2p_t2_out_src            1                 data         t2     deliver the source line, not the array read
l2p_t2_out_dest           L2_DEST_W         data         t2     GRF_L2_DEST_*
l2p_t2_out_tag            L2_TAG_IDX_W      data         t2     index of the op at the destination: read
                                                                txn (UP), miss (WBB), snoop slot or, for a
                                                                marked snoop, RRB entry (ANS), RRB entry
                                                                (PARK)
l2p_t2_rsp_valid          1                 up           t2     LSU fill claimed a response line
l2p_t2_rsp_txn            TXN_W             up           t2     read txn
l2p_t2_rsp_grant          GRANT_W           up           t2     GRF_GRANT_S or _E
l2p_t2_rd_done            1                 up           t2     read decided (hit or miss sent)
l2p_t2_rd_held            1                 up           t2     read held, offer again
l2p_t2_rd_txn             TXN_W             up           t2     its txn
l2p_t2_wb_done            1                 up           t2     write-back written; send WbAck, free line
l2p_t2_wb_txn             TXN_W             up           t2     its txn
l2p_t2_usnp_valid         1                 up           t2     snoop or recall for the LSU (claims a queue
                                                                entry)
l2p_t2_usnp_unique        1                 up           t2     SnpUnique
l2p_t2_usnp_line          LINE_ADDR_W       up           t2     line
l2p_t2_usnp_kind          L2_UP_SNP_KIND_W  up           t2     GRF_L2_USNP_*
l2p_t2_usnp_idx           L2_UP_SNP_IDX_W   up           t2     slot, RRB entry or miss
l2p_t2_ans_release        1                 up           t2     the op has read its answer line
l2p_t2_snp_valid          1                 coh          t2     snoop pass decided
l2p_t2_snp_slot           L2_SNPQ_IDX_W     coh          t2     snoop slot (first pass, plain completion)
l2p_t2_snp_done           1                 coh          t2     it was a completion pass
l2p_t2_snp_marked         1                 coh          t2     completion pass of a marked snoop
l2p_t2_snp_out            L2_SNPOUT_W       coh          t2     GRF_L2_SNPOUT_* of a first pass
l2p_t2_snp_entry          MIRROR_IDX_W      coh          t2     entry of a PARK or of a marked completion
l2p_t2_snp_dirty          1                 coh          t2     PARK: L2 copy was M, park line filled in d2
l2p_t2_snp_resp           SNPRESP_W         coh          t2     answer to the home (ANSWER, completion not
                                                                released)
l2p_t2_snp_adsrc          L2_ADSRC_W        coh          t2     GRF_L2_ADSRC_* of that answer
l2p_t2_snp_adidx          L2_TAG_IDX_W      coh          t2     answer line of that source (UPANS), or the
                                                                slot or entry that names the coh line (ANS)
l2p_t2_ans_claim          1                 coh          t2     a coh answer line is claimed
l2p_t2_miss_valid         1                 mshr         t2     miss to the home
l2p_t2_miss_idx           L2_MSHR_IDX_W     mshr         t2     miss index (the LSU txn)
l2p_t2_miss_line          LINE_ADDR_W       mshr         t2     line
l2p_t2_miss_unique        1                 mshr         t2     ReadUnique
l2p_t2_miss_way           L2_WAY_W          mshr         t2     reserved way
l2p_t2_miss_vic           L2_VIC_W          mshr         t2     GRF_L2_VIC_*
l2p_t2_miss_vic_line      LINE_ADDR_W       mshr         t2     victim line (GONE, RECALL, SENT)
l2p_t2_vic_valid          1                 mshr         t2     victim pass decided
l2p_t2_vic_idx            L2_MSHR_IDX_W     mshr         t2     its miss
l2p_t2_vic_out            L2_VIC_W          mshr         t2     GONE, SENT, or RECALL when held
l2p_t2_wbb_claim          1                 mshr         t2     victim data to a write-back buffer entry
l2p_t2_wbb_dirty          1                 mshr         t2     that entry must be written back (else freed)
l2p_t2_wbq_cancel         1                 mshr         t2     cancel the queued WriteBack of the snoop line
l2p_t2_fill_done          1                 mshr         t2     fill installed
l2p_t2_fill_idx           L2_MSHR_IDX_W     mshr         t2     its miss
l2p_t2_grant_valid        1                 chk          t2     entry request decided
l2p_t2_grant              1                 chk          t2     granted (else refused)
l2p_t2_grant_idx          MIRROR_IDX_W      chk          t2     RRB entry
l2p_t2_grant_way          L2_WAY_W          chk          t2     L2 way to pin
l2p_t2_grant_store        1                 chk          t2     store entry
l2p_t2_refuse_cause       L2_REFUSE_W       chk          t2     GRF_L2_REFUSE_*
l2p_t2_park_valid         1                 chk          t2     a marked snoop parked on the entry
l2p_t2_park_idx           MIRROR_IDX_W      chk          t2     the entry
l2p_t2_parkdone_valid     1                 chk          t2     its completion pass is done
l2p_t2_parkdone_idx       MIRROR_IDX_W      chk          t2     the entry
l2p_ev_hit                1                 regs         reg    event HITS
l2p_ev_snp_filter         1                 regs         reg    event SNP_FILTER
l2p_ev_snp_to_lsu         1                 regs         reg    event SNP_TO_LSU
l2p_ev_parked             1                 regs         reg    event PARKED
l2p_ev_recall             1                 regs         reg    event RECALLS
l2p_ev_wb_in              1                 regs         reg    event WB_IN
l2p_ev_ent_grant          1                 regs         reg    event ENT_GRANT
l2p_ev_ent_refuse         1                 regs         reg    event ENT_REFUSE
l2p_proto_valid           1                 regs         reg    write-back pass missed
l2p_proto_line            LINE_ADDR_W       regs         reg    its line
========================  ================  ===========  =====  ===============================================

Its inputs are the source offers and t2 answers of sections 6.3 to 6.6,
``l2k_t2_*``, ``l2r_en_grant``, ``l2c_park_used`` and the room flags
``l2u_rsp_room``, ``l2u_snpq_room``, ``l2c_ans_room`` and ``l2m_wbb_room``.

6.2 grf_l2_data
---------------

grf_l2_data has no top-level port. Its outputs are listed below.

========================  ================  ===========  =====  ===============================================
Signal                    Width             To           Stage  Meaning
========================  ================  ===========  =====  ===============================================
l2d_d2_valid              1                 up, coh,     d2     line delivered
                                            mshr
l2d_d2_dest               L2_DEST_W         up, coh,     d2     GRF_L2_DEST_*
                                            mshr
l2d_d2_tag                L2_TAG_IDX_W      up, coh,     d2     index at the destination (response line, buffer
                                            mshr                entry, answer line or RRB entry)
l2d_d2_data               LINE_W            up, coh,     d2     line, beat 0 in bits [255:0]
                                            mshr
l2d_group_gated           L2_DATA_GROUPS    regs         reg    clock of data group n gated
========================  ================  ===========  =====  ===============================================

Its inputs are ``l2p_t1_group_use``, ``l2p_t2_acc*``, ``l2p_t2_wr``,
``l2p_t2_wsrc``, ``l2p_t2_out*``, the t2 source lines ``l2m_t2_fill_data``,
``l2m_t2_wbb_data``, ``l2u_t2_wb_data`` and ``l2u_t2_ans_data``,
``l2r_en_clkgate`` and ``l2r_force_on``.

A group's clock is gated from the 18th cycle after the last cycle in which
``l2p_t1_group_use`` named the group, that is after 16 cycles without an
access, and it runs for the first 16 cycles after reset. ``l2d_group_gated``
follows the gate's enable in the same cycle, and ENABLE.CLKGATE and POWER[0]
act on it at once. Because each macro has one port, an op that writes the
array may deliver only its source line (``l2p_t2_out_src`` set). The source
line is held for d1 in a register bank behind a clock gate of its own, so the
unit places five clock gates.

6.3 grf_l2_up
-------------

grf_l2_up owns the LSU-side channel ports of the specification, section 3.3.
Its outputs to other units are listed below.

========================  ================  ===========  =====  ===============================================
Signal                    Width             To           Stage  Meaning
========================  ================  ===========  =====  ===============================================
l2u_rd_valid              1                 pipe         reg    LSU read offered
l2u_rd_txn                TXN_W             pipe         reg    txn
l2u_rd_line               LINE_ADDR_W       pipe         reg    line
l2u_rd_unique             1                 pipe         reg    ReadUnique
l2u_wb_valid              1                 pipe         reg    write-back offered (both beats in)
l2u_wb_txn                TXN_W             pipe         reg    txn
l2u_wb_line               LINE_ADDR_W       pipe         reg    line
l2u_t2_wb_data            LINE_W            data         t2     line of the write-back granted two cycles ago
l2u_t2_ans_data           LINE_W            data         t2     answer line named by ``l2p_t1_ans_idx``
l2u_t2_unacked            1                 pipe         t2     an LSU fill of the t1 line waits for CompAck
l2u_t2_wbpend             1                 pipe         t2     an LSU WriteBack of the t1 line is not yet
                                                                written
l2u_rsp_room              1                 pipe         reg    a response line is free
l2u_snpq_room             1                 pipe         reg    an up snoop queue entry is free
l2u_ans_valid             1                 coh, mshr    reg    LSU answer arrived (cycle after the flit)
l2u_ans_kind              L2_UP_SNP_KIND_W  coh, mshr    reg    kind from its id
l2u_ans_idx               L2_UP_SNP_IDX_W   coh, mshr    reg    index from its id
l2u_ans_resp              SNPRESP_W         coh, mshr    reg    GRF_SNPRESP_*
l2u_ansdat_valid          1                 coh, mshr    reg    both beats of an answer are in a line
l2u_ansdat_kind           L2_UP_SNP_KIND_W  coh, mshr    reg    its kind
l2u_ansdat_idx            L2_UP_SNP_IDX_W   coh, mshr    reg    its index
l2u_ansdat_line           L2_UP_ANS_LINE_W  coh, mshr    reg    the answer line
l2u_fwd_valid             1                 coh          comb   answer to a marked snoop at ``lsu_rsp_*`` now
l2u_fwd_entry             MIRROR_IDX_W      coh          comb   its entry (from the id)
l2u_fwd_resp              SNPRESP_W         coh          comb   its response
l2u_ansbuf_data           LINE_W            coh          comb   answer line named by ``l2c_ansbuf_idx``
l2u_compack_valid         1                 regs         reg    LSU CompAck received (event and checks)
l2u_proto_valid           1                 regs         reg    LSU flit matching no transaction
l2u_proto_line            LINE_ADDR_W       regs         reg    its line, or its id in the low bits
========================  ================  ===========  =====  ===============================================

Its inputs are ``l2p_rd_ready``, ``l2p_wb_ready``, ``l2p_t1_*``,
``l2p_t2_rsp_*``, ``l2p_t2_rd_*``, ``l2p_t2_wb_*``, ``l2p_t2_usnp_*``,
``l2p_t2_ans_release``, ``l2d_d2_*`` with destination UP, ``l2m_err_*``,
``l2c_ansbuf_idx`` and ``l2c_ans_release*``.

A read REQ that finds no other read waiting is loaded into the offer
register in its arrival cycle, and a read held in t2 goes back into it at
once when no other read waits. Fills leave in claim order, beat 1 right
after beat 0. A response line is free again once its beat 0 is sent,
because beat 1 waits in the sender, so the next hit has two cycles in which
to claim it. Every DAT beat from the LSU waits in a queue of
GRF_DAT_CREDITS beats until it enters a line, and its credit is returned
then.

The further rules of the unit are listed below.

=============================  ==============================================================
Case                           Rule
=============================  ==============================================================
Line for the unit in d2        placed in the response line claimed in t2 two cycles before;
                               ``l2d_d2_tag`` carries the read txn
Error fill                     GRF_GRANT_S, ``up_dat_error`` set and zero data on both beats
Users of an answer line        home and marked snoops: the completion pass and grf_l2_coh;
                               recalls: the eviction pass. A completion or eviction pass
                               offered with an answer line releases it in its t2
                               (``l2p_t2_ans_release``), whether it reads it or not
LSU snoop id                   open from its snoop until the answer flit and, when data
                               follows, both beats are in. The beats may come first
Flit of a closed id            dropped and reported on ``l2u_proto_*``, as are a CompAck
                               with no fill sent, a beat of a WriteBack with no REQ, and a
                               REQ for a tracker in use. An RSP flit is reported a cycle
                               later than the others, because its id is looked up at the
                               port
Snoop at the queue head        waits while a fill of its line waits for the LSU's CompAck.
                               An error fill does not pass the pipe, so a snoop of its line
                               may already be queued
=============================  ==============================================================

6.4 grf_l2_coh
--------------

grf_l2_coh owns the home-side channel ports of the specification, section
3.2, and ``l2_resv_ok``. Its outputs to other units are listed below.

========================  ================  ===========  =====  ===============================================
Signal                    Width             To           Stage  Meaning
========================  ================  ===========  =====  ===============================================
l2c_snp_valid             1                 pipe         reg    snoop pass offered
l2c_snp_slot              L2_SNPQ_IDX_W     pipe         reg    snoop slot
l2c_snp_entry             MIRROR_IDX_W      pipe         reg    RRB entry (marked completion)
l2c_snp_line              LINE_ADDR_W       pipe         reg    line
l2c_snp_unique            1                 pipe         reg    SnpUnique
l2c_snp_done              1                 pipe         reg    completion pass
l2c_snp_marked            1                 pipe         reg    completion pass of a marked snoop
l2c_snp_lsu_resp          SNPRESP_W         pipe         reg    the LSU's answer (completion pass)
l2c_snp_ans_valid         1                 pipe         reg    the LSU's data is in an up answer line
l2c_snp_ans_idx           L2_UP_ANS_LINE_W  pipe         reg    that line
l2c_snp_released          1                 pipe         reg    the marked snoop's answer was released and
                                                                forwarded, so the pass does not answer
l2c_t2_busy               1                 pipe         t2     a snoop of the t1 line has had its first pass
                                                                and not yet its completion pass (slot or park
                                                                entry)
l2c_park_used             MIRROR            pipe         reg    park entry n is in use; a snoop whose PARK
                                                                would name it is held
l2c_ans_room              1                 pipe         reg    a coh answer line is free
l2c_ansbuf_idx            L2_UP_ANS_LINE_W  up           reg    up answer line being sent to the home
l2c_ans_release           1                 up           reg    coh has sent that line's beats
l2c_ans_release_idx       L2_UP_ANS_LINE_W  up           reg    the line
l2c_req_ready             1                 mshr         reg    REQ flit taken
l2c_wbdat_ready           1                 mshr         reg    WriteBack beat taken
l2c_compack_ready         1                 mshr         reg    CompAck taken
l2c_compack_owed          L2_MSHR_ENTRIES   mshr         reg    CompAck of read txn n taken and not yet sent
l2c_fill_valid            1                 mshr         reg    DAT-in beat
l2c_fill_txn              TXN_W             mshr         reg    read txn
l2c_fill_beat             1                 mshr         reg    beat
l2c_fill_grant            GRANT_W           mshr         reg    grant
l2c_fill_error            1                 mshr         reg    error flag
l2c_fill_data             BEAT_W            mshr         reg    data
l2c_wback_valid           1                 mshr         reg    WbAck received
l2c_wback_txn             TXN_W             mshr         reg    WriteBack txn
l2c_ev_snoop              1                 regs         reg    event SNOOPS
========================  ================  ===========  =====  ===============================================

Its inputs are ``lsu_ent_free_*`` of the LSU side, ``l2p_snp_ready``,
``l2p_t1_*``, ``l2p_t2_snp_*``, ``l2p_t2_ans_claim``, ``l2d_d2_*`` with
destination ANS or PARK, ``l2u_ans*``, ``l2u_fwd_*``, ``l2u_ansbuf_data``,
``l2m_req_*``, ``l2m_wbdat_*``, ``l2m_compack_*`` and
``l2m_fill_beat_ready``.

Each RRB entry has a park entry, whose states are listed below.

========  ========================================================================
State     Meaning
========  ========================================================================
FREE      no marked snoop
PARKED    marked snoop out at the LSU, and no free of its entry has counted
FREED     marked snoop out at the LSU, and a free of its entry has counted, so its
          answer is served at once
DONE      answer in, completion pass to be offered
CPASS     completion pass in the pipe
CLOSED    completion pass done, answer or data to the home still to leave
========  ========================================================================

A free counts unless the mirror compare of the snoop's first pass saw it.
That pass compares the mirror in t1, and grf_l2_chk applies a free to the
compare from the cycle after the free is at ``lsu_ent_free_*``. A PARK
decided in t2 of cycle T therefore enters FREED when a free of its entry is
at the port in cycle T-1 or T, and a PARKED entry moves to FREED on a free
at the port in any later cycle before its answer. A free in the cycle in
which the answer is at ``lsu_rsp_*`` does not count, because the LSU reports
the free of an entry with a parked snoop no earlier than that cycle. An
answer other than GRF_SNPRESP_I_WB that finds its entry PARKED is released.
Every other answer was served at once.

The forward of a released answer runs from ``lsu_rsp_*`` through
``l2u_fwd_*``, the park entry (state, home snoop id, snoop type, L2 copy
dirty) and the response table of the specification, section 5.3, into the
``l2_rsp_*`` flops in one cycle. The path starts at an input port with
0.5 T of input delay, so it may hold at most 1.2 ns of logic, and nothing
else may be placed on it. The state alone tells a released answer, so the
frees add no logic to the path.

An answer served at once is not forwarded. The park entry keeps the LSU's
answer and offers its completion pass with ``l2c_snp_released`` low. That
pass answers the home as for a plain snoop, from the LSU's answer and the
L2's line as they are in the pass, and waits for the write-back pass of any
LSU WriteBack of the line. The park entry then sends the answer and its
data.

In the cycle in which a marked answer is at ``lsu_rsp_*`` no other RSP-out
flit is chosen, so the other senders see only a decode of the port. A park
entry stays in use from its PARK until its completion pass is done and its
answer and data have left. The LSU can free an entry and have it granted
again while the first marked snoop is still out, so a second PARK on the
entry must wait (``l2c_park_used``); this also keeps the LSU's snoop id of
the entry from being reused before its answer.

P of the reservation counts the marked snoops not yet answered to the home
and the snoops whose first pass is under way, since each of these may still
be released. A first pass is offered only while the RSP-out credits cover
the reservation with it counted. Without this, a snoop that parks after the
LSU has seen ``l2_resv_ok`` could be released in that drain's group and find
its credit spent on a CompAck. An answer served at once is sent on the
credits above the reservation of the other marked snoops, because no drain
rule covers it. A released answer that finds no credit, which the LSU's
drain rule excludes, is sent first when one comes back.

The further rules of the unit are listed below.

=============================  ==============================================================
Case                           Rule
=============================  ==============================================================
Held completion pass           ``l2p_t2_snp_out`` is GRF_L2_SNPOUT_HELD; any other value
                               completes the pass
Marked completion pass         after an answer served at once, ``l2p_t2_snp_resp`` and
                               ``_adsrc`` give the answer to the home; after a released
                               answer they are not read
Answer line of the unit        taken lowest free on ``l2p_t2_ans_claim`` and filled by the
                               ANS line of d2 two cycles later, whose tag is not read; the
                               tag of a PARK line is the RRB entry
LSU answer line                the unit keeps the line of each snoop's answer and does not
                               read ``l2p_t2_snp_adidx``. A completion that answers without
                               it releases it at once (``l2c_ans_release``)
Snoop pass offers              plain completion passes, then completions of parked snoops,
                               then first passes
Answer data                    its beats follow the RSP-out flit
CompAck                        one pending per miss; ``l2c_compack_ready`` is high from the
                               first cycle after reset
=============================  ==============================================================

6.5 grf_l2_mshr
---------------

grf_l2_mshr has no top-level port. Its outputs are listed below.

========================  ================  ===========  =====  ===============================================
Signal                    Width             To           Stage  Meaning
========================  ================  ===========  =====  ===============================================
l2m_fill_valid            1                 pipe         reg    fill ready to install (both beats, victim gone)
l2m_fill_idx              L2_MSHR_IDX_W     pipe         reg    miss
l2m_fill_line             LINE_ADDR_W       pipe         reg    line
l2m_fill_way              L2_WAY_W          pipe         reg    reserved way
l2m_fill_grant            GRANT_W           pipe         reg    home grant
l2m_t2_fill_data          LINE_W            data         t2     line of the fill granted two cycles ago
l2m_vic_valid             1                 pipe         reg    victim pass offered
l2m_vic_idx               L2_MSHR_IDX_W     pipe         reg    miss
l2m_vic_line              LINE_ADDR_W       pipe         reg    victim line
l2m_vic_way               L2_WAY_W          pipe         reg    victim way
l2m_vic_evict             1                 pipe         reg    eviction pass (the recall is answered)
l2m_vic_ans_valid         1                 pipe         reg    the LSU's recall data is in an up answer line
l2m_vic_ans_idx           L2_UP_ANS_LINE_W  pipe         reg    that line
l2m_t2_victim             1                 pipe         t2     the t1 line is a chosen victim that has not
                                                                left
l2m_t2_recall_out         1                 pipe         t2     a recall of the t1 line is out at the LSU
l2m_t2_reserved           L2_WAYS           pipe         t2     ways of the t1 set reserved by misses
l2m_t2_wbq_hit            1                 pipe         t2     the t1 line is in the write-back buffer or
                                                                tracker
l2m_t2_wbq_queued         1                 pipe         t2     its WriteBack is not yet sent
l2m_t2_wbb_data           LINE_W            data         t2     that queued entry's data
l2m_wbb_room              1                 pipe         reg    a write-back buffer entry is free
l2m_req_valid             1                 coh          reg    REQ flit
l2m_req_opcode            REQ_OPCODE_W      coh          reg    GRF_REQ_*
l2m_req_txn               TXN_W             coh          reg    txn
l2m_req_line              LINE_ADDR_W       coh          reg    line
l2m_wbdat_valid           1                 coh          reg    WriteBack beat
l2m_wbdat_txn             TXN_W             coh          reg    txn
l2m_wbdat_beat            1                 coh          reg    beat
l2m_wbdat_data            BEAT_W            coh          reg    data
l2m_compack_valid         1                 coh          reg    CompAck due
l2m_compack_txn           TXN_W             coh          reg    read txn
l2m_fill_beat_ready       1                 coh          reg    DAT-in beat taken
l2m_err_valid             1                 up, regs     reg    fill error: send the LSU an error fill
l2m_err_txn               TXN_W             up, regs     reg    read txn
l2m_err_line              LINE_ADDR_W       regs         reg    its line
l2m_ev_miss               1                 regs         reg    event MISSES
l2m_ev_wb_out             1                 regs         reg    event WB_OUT
========================  ================  ===========  =====  ===============================================

Its inputs are ``l2p_fill_ready``, ``l2p_vic_ready``, ``l2p_t1_*``,
``l2p_t2_miss_*``, ``l2p_t2_vic_*``, ``l2p_t2_wbb_*``,
``l2p_t2_wbq_cancel``, ``l2p_t2_fill_*``, ``l2d_d2_*`` with destination WBB,
``l2u_ans*``, ``l2c_req_ready``, ``l2c_wbdat_ready``,
``l2c_compack_ready``, ``l2c_compack_owed``, ``l2c_fill_*`` and
``l2c_wback_*``.

The rules below complete the signal table.

========================  ===========================================================================
Case                      Rule
========================  ===========================================================================
Victim line               ``l2p_t2_miss_vic_line`` names the victim for GONE as well, because a dirty
                          victim that leaves in the miss pass needs its line for the WriteBack.
Held fill pass            The pipe does not stall, so a fill granted in t0 and not reported by
                          ``l2p_t2_fill_done`` two cycles later was held. It is offered again.
Held victim pass          ``l2p_t2_vic_out`` of GRF_L2_VIC_RECALL offers the same pass again, a
                          recall pass before the recall is sent and an eviction pass after its answer.
Recall answer             The answer flit and its data line may arrive in either order. The eviction
                          pass is offered once both are in, or once the flit is in for an answer
                          without data.
Clean claim               A claim with ``l2p_t2_wbb_dirty`` clear takes no entry, and the line
                          delivered for it is dropped. Victim lines are matched to their claims by
                          order, so ``l2d_d2_tag`` is not used.
Order of reads            The read of miss n waits while the CompAck of the previous fill of txn n is
                          in the CompAck flop or owed by grf_l2_coh (``l2c_compack_owed``), so it
                          reaches ``l2_req_*`` at least two cycles after that CompAck is at
                          ``l2_rsp_*``. It also waits while a WriteBack of its line waits for its
                          WbAck (section 12, rule 8, of the specification). A claim of a
                          write-back buffer entry is compared with the lines of the misses in the
                          cycle after its pass, and holds their reads in that cycle.
Error fill                ``l2m_err_valid`` is a pulse of one cycle, sent once both beats are in and
                          the victim has left. It frees the miss, and its CompAck follows.
Snoop of a WriteBack      A queued WriteBack whose line is in t2 is not loaded into the REQ flop, so a
                          snoop can still cancel it. A WriteBack counts as sent only once its REQ
                          flit is taken. A flit that is in the REQ flop, or is loaded into it, in the
                          t1 cycle of an op on its line and is not taken then is held off
                          ``l2m_req_valid`` in t2, and a cancel in t2 empties the REQ flop in the
                          next cycle. When the snoop meets the claim in d1 or d2,
                          ``l2m_t2_wbb_data`` is taken from ``l2d_d2_data``.
Early WbAck               A WbAck that arrives before the second beat is sent is kept, and the
                          tracker is freed after that beat.
Turns                     The REQ flop takes reads and WriteBacks in turn when both wait. Fills,
                          victim passes, reads and CompAcks are picked round robin among the misses,
                          and WriteBacks among the trackers.
Fill beats                ``l2m_fill_beat_ready`` is high from the second cycle after reset, because
                          every miss has its own fill line.
========================  ===========================================================================

6.6 grf_l2_chk
--------------

grf_l2_chk owns the sideband ports of the specification, section 3.4,
except ``l2_resv_ok``. Its outputs to other units are listed below.

========================  ================  ===========  =====  ===============================================
Signal                    Width             To           Stage  Meaning
========================  ================  ===========  =====  ===============================================
l2k_ent_valid             1                 pipe         reg    entry request offered
l2k_ent_idx               MIRROR_IDX_W      pipe         reg    RRB entry
l2k_ent_line              LINE_ADDR_W       pipe         reg    line
l2k_ent_store             1                 pipe         reg    store entry
l2k_t2_match              1                 pipe         t2     ``l2p_t2_line`` has a valid mirror entry
l2k_t2_match_idx          MIRROR_IDX_W      pipe         t2     that entry
l2k_t2_match_store        1                 pipe         t2     it is a store entry
l2k_t2_pin_mask           L2_WAYS           pipe         t2     ways of ``l2p_t2_set`` pinned
l2k_t2_pins_full          1                 pipe         t2     GRF_L2_MAX_PINNED ways of the set pinned
l2k_clk_gated             1                 regs         reg    mirror clock gated
========================  ================  ===========  =====  ===============================================

Its inputs are ``l2p_ent_ready``, ``l2p_t1_line``, ``l2p_t2_valid``,
``l2p_t2_line``, ``l2p_t2_set``, ``l2p_t2_grant*``,
``l2p_t2_refuse_cause`` (bound checker only), ``l2p_t2_park_*``,
``l2p_t2_parkdone_*``, ``l2r_en_clkgate`` and ``l2r_force_on``. The mirror
match and the pin mask are taken against ``l2p_t1_line`` and registered, so
that the mirror compare stays off the decision and the victim choice of t2
(section 2.2). The mirror changes at the end of t1 by the grant decided in
t2 and by a free, and both are applied to the match and the pins before the
registers, so the match in t2 equals a compare of the mirror in t2. A grant
wins over a free of the same entry, as in the mirror. A free is applied at
the end of the cycle after it arrives, and the answer flops
``l2_ent_rsp_*`` are loaded at the end of the deciding t2. A parked snoop
keeps its way pinned in a register of its own until its completion pass,
also past the free of its entry and a new grant of the index.

6.7 grf_l2_regs
---------------

grf_l2_regs owns the APB port and ``l2_irq``. Its outputs to other units are
listed below.

========================  ================  ===========  =====  ===============================================
Signal                    Width             To           Stage  Meaning
========================  ================  ===========  =====  ===============================================
l2r_en_grant              1                 pipe         reg    ENABLE.GRANT
l2r_en_clkgate            1                 data, chk    reg    ENABLE.CLKGATE
l2r_force_on              1                 data, chk    reg    POWER[0]
========================  ================  ===========  =====  ===============================================

Its inputs are every ``*_ev_*`` pulse, ``l2p_proto_*``, ``l2u_proto_*``,
``l2u_compack_valid``, ``l2m_err_*``, ``l2d_group_gated`` and
``l2k_clk_gated``. Two errors in one cycle set both ERR_STATUS bits, and
ERR_ADDR takes the fill error's line, and of two protocol errors in one
cycle that of ``l2p_proto_line``. ``l2u_compack_valid`` and ``l2m_err_txn``
are taken and not used, because no register of the specification, section
10, counts CompAcks or records a txn. An event pulse is registered and added
at the next edge if CNT_CTRL[0] is set in that cycle, so it is seen by a read
whose setup phase is two cycles after the pulse. An address that is not a
multiple of four is unmapped.

7 Synthesis
===========

``make synth-l2`` synthesizes ``grf_l2_top`` at the slow corner of the
load-store unit. The constraints in ``syn/grf_l2_top.sdc`` give every port
the budget of the interface specification, section 8.1, so the forward of a
released answer from ``lsu_rsp_*`` to the ``l2_rsp_*`` registers is timed
whole against the input budget. The figures of the current RTL are listed
below.

===========================================  ==========================================================
Figure                                       Value (make synth-l2)
===========================================  ==========================================================
Cells                                        139,386, of them 34,838 registers, 76 macros and 6 clock
                                             gates
Area                                         210,571.3 um2, of it 177,858.0 um2 in grf_l2_data
Worst slack before buffering, register to    -183.1 ps, from the t2 pin mask through the t2 decision
register                                     to the record row of the next op
Worst slack before buffering, from an input  +46.3 ps, ``lsu_req_txn`` to the WriteBack tracker state
                                             of grf_l2_up
Released-answer forward before buffering     +145.0 ps, ``lsu_rsp_*`` to the ``l2_rsp_*`` registers
Worst slack to an output                     +870.7 ps (every output leaves a register)
Layout estimate                              +2.5 ps, ``lsu_rsp_id`` to the answer flags of the park
                                             entries of grf_l2_coh
===========================================  ==========================================================

The t2 decision is the longest logic of the block. Its inputs all come from
registers (record row, mirror match, pin mask and the busy answers), and the
paths that end after it reach the record row and PLRU of the next op, the
offer registers of grf_l2_up and the write-back buffer of grf_l2_mshr.
Synthesis builds to its layout estimate and trades the remaining time for
area, so the slack before buffering moves by a few hundred picoseconds when
one unit changes.
