// ============================================================================
// grf_l2_mshr_sva.sv : bound checkers for grf_l2_mshr
// ============================================================================

module grf_l2_mshr_sva #(
    parameter int LW     = 38,
    parameter int IDX_W  = 3,
    parameter int WAY_W  = 3,
    parameter int WBT    = 8,
    parameter int TXN_W  = 4,
    parameter int LINE_W = 512,
    parameter int BEAT_W = 256,
    parameter int MISSES = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              l2p_fill_ready,
    input logic              l2p_vic_ready,
    input logic              l2p_t2_miss_valid,
    input logic [       1:0] l2p_t2_miss_vic,
    input logic              l2p_t2_vic_valid,
    input logic [ IDX_W-1:0] l2p_t2_vic_idx,
    input logic [       1:0] l2p_t2_vic_out,
    input logic              l2p_t2_wbb_claim,
    input logic              l2p_t2_wbb_dirty,
    input logic              l2p_t2_wbq_cancel,
    input logic              l2p_t2_fill_done,
    input logic [ IDX_W-1:0] l2p_t2_fill_idx,
    input logic              l2c_req_ready,
    input logic              l2c_wbdat_ready,
    input logic              l2c_compack_ready,
    input logic [MISSES-1:0] l2c_compack_owed,
    input logic              l2c_fill_valid,
    input logic [ TXN_W-1:0] l2c_fill_txn,
    input logic              l2m_fill_valid,
    input logic [ IDX_W-1:0] l2m_fill_idx,
    input logic [    LW-1:0] l2m_fill_line,
    input logic [ WAY_W-1:0] l2m_fill_way,
    input logic [       1:0] l2m_fill_grant,
    input logic              l2m_vic_valid,
    input logic [ IDX_W-1:0] l2m_vic_idx,
    input logic [    LW-1:0] l2m_vic_line,
    input logic              l2m_vic_evict,
    input logic              l2m_t2_wbq_queued,
    input logic              l2m_wbb_room,
    input logic              l2m_req_valid,
    input logic [       1:0] l2m_req_opcode,
    input logic [ TXN_W-1:0] l2m_req_txn,
    input logic [    LW-1:0] l2m_req_line,
    input logic              l2m_wbdat_valid,
    input logic [ TXN_W-1:0] l2m_wbdat_txn,
    input logic              l2m_wbdat_beat,
    input logic [BEAT_W-1:0] l2m_wbdat_data,
    input logic              l2m_compack_valid,
    input logic [ TXN_W-1:0] l2m_compack_txn,
    input logic              l2m_fill_beat_ready,
    input logic              l2m_err_valid,
    input logic [   WBT-1:0] tracker_busy,
    input logic [WBT*LW-1:0] tracker_line,
    input logic              fill_t2_valid,
    input logic [ IDX_W-1:0] fill_t2_idx,
    input logic              req_full,
    input logic              wb_req_hold,
    input logic              wb_req_withdraw,
    input logic [       2:0] wb_state      [WBT],
    input logic [    LW-1:0] wb_line       [WBT]
);

  localparam int WBT_W = $clog2(WBT);
  localparam logic [1:0] REQ_WRITEBACK = 2'd2;
  localparam logic [2:0] WB_LOADED = 3'd3;
  localparam logic [1:0] VIC_GONE = 2'd1;
  localparam logic [1:0] VIC_RECALL = 2'd2;
  localparam logic [1:0] VIC_SENT = 2'd3;

  // --------------------------------------------------------------------------
  // Offers hold until taken
  // --------------------------------------------------------------------------

  a_fill_offer_holds :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_fill_valid && !l2p_fill_ready |=>
                   l2m_fill_valid && $stable(
      {l2m_fill_idx, l2m_fill_line, l2m_fill_way, l2m_fill_grant}
  ))
  else $error("grf_l2_mshr: fill offer changed before it was taken");

  a_vic_offer_holds :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_vic_valid && !l2p_vic_ready |=>
                   l2m_vic_valid && $stable(
      {l2m_vic_idx, l2m_vic_line, l2m_vic_evict}
  ))
  else $error("grf_l2_mshr: victim offer changed before it was taken");

  a_req_holds :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_req_valid && !l2c_req_ready |=>
                   (l2m_req_valid || wb_req_hold) && $stable(
      {l2m_req_opcode, l2m_req_txn, l2m_req_line}
  ))
  else $error("grf_l2_mshr: REQ flit changed before it was taken");

  a_req_kept_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_full && !l2m_req_valid && !wb_req_withdraw |=> req_full && $stable(
      {l2m_req_opcode, l2m_req_txn, l2m_req_line}
  ))
  else $error("grf_l2_mshr: REQ flit lost while held back");

  a_req_hold_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) req_full && wb_req_hold |->
                   l2m_req_opcode == REQ_WRITEBACK)
  else $error("grf_l2_mshr: read held back from the REQ port");

  // An offered WriteBack flit belongs to a LOADED tracker of its line, so a
  // cancelled one never reaches the port
  a_wb_req_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l2m_req_valid && l2m_req_opcode == REQ_WRITEBACK |->
                   wb_state[l2m_req_txn[WBT_W-1:0]] == WB_LOADED &&
                   wb_line[l2m_req_txn[WBT_W-1:0]] == l2m_req_line)
  else $error("grf_l2_mshr: WriteBack flit offered for tracker %0d, which does not own it",
              l2m_req_txn[WBT_W-1:0]);

  a_wbdat_holds :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_wbdat_valid && !l2c_wbdat_ready |=>
                   l2m_wbdat_valid && $stable(
      {l2m_wbdat_txn, l2m_wbdat_beat, l2m_wbdat_data}
  ))
  else $error("grf_l2_mshr: WriteBack beat changed before it was taken");

  a_compack_holds :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_compack_valid && !l2c_compack_ready |=>
                   l2m_compack_valid && $stable(
      l2m_compack_txn
  ))
  else $error("grf_l2_mshr: CompAck changed before it was taken");

  a_offers_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        l2m_fill_valid,
        l2m_vic_valid,
        l2m_req_valid,
        l2m_wbdat_valid,
        l2m_compack_valid,
        l2m_err_valid,
        l2m_wbb_room,
        l2m_fill_beat_ready
      }
  ))
  else $error("grf_l2_mshr: offer valid unknown");

  // --------------------------------------------------------------------------
  // Pipe decisions
  // --------------------------------------------------------------------------

  a_fill_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_fill_done |-> fill_t2_valid &&
                   l2p_t2_fill_idx == fill_t2_idx)
  else $error("grf_l2_mshr: install of miss %0d that was not granted", l2p_t2_fill_idx);

  a_vic_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && l2p_t2_vic_valid |-> $past(
      l2m_vic_valid && l2p_vic_ready, 2
  ) && l2p_t2_vic_idx == $past(
      l2m_vic_idx, 2
  ))
  else $error("grf_l2_mshr: victim pass of miss %0d that was not granted", l2p_t2_vic_idx);

  a_evict_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && l2p_t2_vic_valid && $past(
      l2m_vic_evict, 2
  ) |-> l2p_t2_vic_out != VIC_SENT)
  else $error("grf_l2_mshr: eviction pass sent a recall");

  a_claim_room :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_wbb_claim && l2p_t2_wbb_dirty |->
                   l2m_wbb_room)
  else $error("grf_l2_mshr: write-back buffer claimed with no room");

  a_claim_has_victim :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_wbb_claim |->
                   (l2p_t2_miss_valid && l2p_t2_miss_vic == VIC_GONE) ||
                   (l2p_t2_vic_valid && l2p_t2_vic_out == VIC_GONE))
  else $error("grf_l2_mshr: write-back buffer claimed without a victim that left");

  a_cancel_queued :
  assert property (@(posedge clk) disable iff (!rst_n) l2p_t2_wbq_cancel |-> l2m_t2_wbq_queued)
  else $error("grf_l2_mshr: cancel of a WriteBack that is not queued");

  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {l2p_t2_miss_valid, l2p_t2_vic_valid, l2p_t2_fill_done}
  ))
  else $error("grf_l2_mshr: two passes decided in one t2");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(l2p_fill_ready && l2p_vic_ready))
  else $error("grf_l2_mshr: fill and victim granted in one t0");

  // --------------------------------------------------------------------------
  // Home channels
  // --------------------------------------------------------------------------

  a_fill_beat_read :
  assert property (@(posedge clk) disable iff (!rst_n) l2c_fill_valid |-> !l2c_fill_txn[TXN_W-1] &&
                   l2m_fill_beat_ready)
  else $error("grf_l2_mshr: fill beat for txn %h not taken", l2c_fill_txn);

  a_req_txn_kind :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_req_valid |->
                   l2m_req_txn[TXN_W-1] == (l2m_req_opcode == REQ_WRITEBACK))
  else $error("grf_l2_mshr: REQ txn %h does not match its opcode", l2m_req_txn);

  a_wbdat_txn_kind :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_wbdat_valid |-> l2m_wbdat_txn[TXN_W-1])
  else $error("grf_l2_mshr: WriteBack beat with a read txn");

  a_compack_txn_kind :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_compack_valid |-> !l2m_compack_txn[TXN_W-1])
  else $error("grf_l2_mshr: CompAck with a WriteBack txn");

  // The read of a txn waits until the CompAck of its previous fill has left.
  // No fill of a read can come before its REQ, so a read in the REQ flop
  // never meets a CompAck of its own txn.
  a_read_after_compack :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2m_req_valid && l2m_req_opcode != REQ_WRITEBACK |->
      !l2c_compack_owed[l2m_req_txn[IDX_W-1:0]] &&
      !(l2m_compack_valid && l2m_compack_txn == l2m_req_txn))
  else $error("grf_l2_mshr: read of txn %h while its last CompAck has not left", l2m_req_txn);

  // No read of a line leaves while a WriteBack of it waits for WbAck
  logic read_meets_wb;

  always_comb begin
    read_meets_wb = 1'b0;
    for (int tracker = 0; tracker < WBT; tracker++) begin
      if (tracker_busy[tracker] && tracker_line[tracker*LW+:LW] == l2m_req_line) begin
        read_meets_wb = 1'b1;
      end
    end
  end

  a_no_read_behind_wb :
  assert property (@(posedge clk) disable iff (!rst_n) l2m_req_valid && l2c_req_ready &&
                   l2m_req_opcode != REQ_WRITEBACK |-> !read_meets_wb)
  else $error("grf_l2_mshr: read of %h sent while its WriteBack waits", l2m_req_line);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_fill_held :
  cover property (@(posedge clk) disable iff (!rst_n) fill_t2_valid && !l2p_t2_fill_done);
  c_vic_held :
  cover property (@(posedge clk) disable iff (!rst_n) l2p_t2_vic_valid && l2p_t2_vic_out == VIC_RECALL);
  c_wbq_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) l2p_t2_wbq_cancel);
  c_error_fill :
  cover property (@(posedge clk) disable iff (!rst_n) l2m_err_valid);
  c_no_room :
  cover property (@(posedge clk) disable iff (!rst_n) !l2m_wbb_room);
  c_req_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) l2m_req_valid && !l2c_req_ready [* 3]);
  c_read_waits_wb :
  cover property (@(posedge clk) disable iff (!rst_n) l2p_t2_miss_valid ##1 read_meets_wb);
  c_wb_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) wb_req_withdraw);

endmodule

module grf_l2_mshr_miss_sva #(
    parameter int WBT = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       alloc,
    input logic       valid,
    input logic [1:0] vic_state,
    input logic       vic_busy,
    input logic       vic_load,
    input logic       vic_done,
    input logic       ans_valid,
    input logic [2:0] ans_resp,
    input logic       ansdat_valid,
    input logic       beat_valid,
    input logic       beat,
    input logic [1:0] beats,
    input logic       fill_busy,
    input logic       fill_done,
    input logic       compack,
    input logic       compack_load,
    input logic       want_req,
    input logic       req_load
);

  localparam logic [1:0] STATE_SENT = 2'd2;
  localparam logic [2:0] RESP_I = 3'd0;
  localparam logic [2:0] RESP_I_D = 3'd2;
  localparam logic [2:0] RESP_I_WB = 3'd4;

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !valid)
  else $error("grf_l2_mshr_miss: miss allocated twice");

  a_beat_for_miss :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> valid && !beats[beat])
  else $error("grf_l2_mshr_miss: fill beat without its miss, or twice");

  a_fill_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> valid && fill_busy)
  else $error("grf_l2_mshr_miss: install without a fill in flight");

  a_vic_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) vic_load |-> !vic_busy)
  else $error("grf_l2_mshr_miss: victim pass offered twice");

  a_vic_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) vic_done |-> vic_busy)
  else $error("grf_l2_mshr_miss: victim pass decided without a grant");

  a_answer_to_recall :
  assert property (@(posedge clk) disable iff (!rst_n) ans_valid || ansdat_valid |-> valid &&
                   vic_state == STATE_SENT)
  else $error("grf_l2_mshr_miss: recall answer without a recall out");

  a_recall_resp :
  assert property (@(posedge clk) disable iff (!rst_n) ans_valid |-> ans_resp inside {RESP_I, RESP_I_D,
                                                                                      RESP_I_WB})
  else $error("grf_l2_mshr_miss: recall answered %0d", ans_resp);

  a_compack_owed :
  assert property (@(posedge clk) disable iff (!rst_n) compack_load |-> compack)
  else $error("grf_l2_mshr_miss: CompAck without an install");

  a_req_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) req_load |-> want_req)
  else $error("grf_l2_mshr_miss: read loaded that was not wanted");

  c_recall_i :
  cover property (@(posedge clk) disable iff (!rst_n) ans_valid && ans_resp == RESP_I);
  c_recall_i_d :
  cover property (@(posedge clk) disable iff (!rst_n) ans_valid && ans_resp == RESP_I_D);
  c_recall_i_wb :
  cover property (@(posedge clk) disable iff (!rst_n) ans_valid && ans_resp == RESP_I_WB);
  c_data_before_answer :
  cover property (@(posedge clk) disable iff (!rst_n) ansdat_valid ##[1:8] ans_valid);
  c_compack_waits :
  cover property (@(posedge clk) disable iff (!rst_n) valid && compack && !want_req);

endmodule

module grf_l2_mshr_wbb_sva #(
    parameter int WBT   = 8,
    parameter int WBT_W = 3,
    parameter int SLOTS = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             claim,
    input logic             claim_keep,
    input logic [  WBT-1:0] busy,
    input logic [SLOTS-1:0] slot_busy,
    input logic [  WBT-1:0] t1_match,
    input logic             t1_queued,
    input logic [  WBT-1:0] t2_match,
    input logic             t2_queued,
    input logic             cand_load,
    input logic [WBT_W-1:0] cand_tracker,
    input logic             req_taken,
    input logic [WBT_W-1:0] req_taken_tracker,
    input logic             req_withdraw,
    input logic             d2_write,
    input logic             d2_claim,
    input logic             d2_keep,
    input logic [CNT_W-1:0] fifo_count,
    input logic             fifo_push,
    input logic             fifo_pop,
    input logic             wback_valid,
    input logic [      2:0] wback_state,
    input logic             t2_bypass,
    input logic             t2_cancel
);

  localparam logic [2:0] WB_SENT = 3'd4;
  localparam logic [2:0] WB_DONE = 3'd5;

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim && claim_keep |-> !(&busy) && !(&slot_busy))
  else $error("grf_l2_mshr_wbb: claim with every tracker or slot busy");

  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(t1_match))
  else $error("grf_l2_mshr_wbb: line in two trackers");

  a_d2_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) d2_write |-> d2_claim)
  else $error("grf_l2_mshr_wbb: victim line delivered without a claim");

  a_d2_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) d2_claim && d2_keep |-> d2_write)
  else $error("grf_l2_mshr_wbb: claimed victim line not delivered");

  a_fifo_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= SLOTS)
  else $error("grf_l2_mshr_wbb: beat queue holds %0d", fifo_count);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && !fifo_pop |-> fifo_count < SLOTS)
  else $error("grf_l2_mshr_wbb: beat queue overflow");

  a_wback_sent :
  assert property (@(posedge clk) disable iff (!rst_n) wback_valid |-> wback_state inside {WB_SENT,
                                                                                          WB_DONE})
  else $error("grf_l2_mshr_wbb: WbAck for a WriteBack not sent");

  // A WriteBack counts as sent from the cycle its REQ flit is taken. A check
  // in t1 finds it unsent until then, and once a check has found it so, its
  // flit neither leaves in t2 nor is loaded then.
  logic [WBT-1:0] wb_left;
  wire  [WBT-1:0] taking = req_taken ? WBT'(1) << req_taken_tracker : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_left <= '0;
    else wb_left <= (wb_left & busy) | taking;
  end

  a_t1_queued_until_sent :
  assert property (@(posedge clk) disable iff (!rst_n) |t1_match |->
                   t1_queued == !(|(t1_match & (wb_left | taking))))
  else $error("grf_l2_mshr_wbb: check in t1 disagrees with the REQ flit of its WriteBack");

  a_not_taken_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) t2_queued && req_taken |->
                   !t2_match[req_taken_tracker])
  else $error("grf_l2_mshr_wbb: WriteBack %0d sent in t2 of a check that found it unsent",
              req_taken_tracker);

  a_no_load_in_t2 :
  assert property (@(posedge clk) disable iff (!rst_n) cand_load |-> !t2_match[cand_tracker])
  else $error("grf_l2_mshr_wbb: WriteBack %0d loaded while its line is in t2", cand_tracker);

  a_cancel_unsent :
  assert property (@(posedge clk) disable iff (!rst_n) t2_cancel |-> !(|(t2_match & wb_left)))
  else $error("grf_l2_mshr_wbb: cancel of a WriteBack whose REQ flit has left");

  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) t2_bypass && t2_cancel);
  c_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n) req_withdraw);
  c_sent_at_check :
  cover property (@(posedge clk) disable iff (!rst_n) |(t1_match & taking));
  c_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) &slot_busy);
  c_trackers_full :
  cover property (@(posedge clk) disable iff (!rst_n) &busy);
  c_early_wback :
  cover property (@(posedge clk) disable iff (!rst_n) wback_valid && wback_state == WB_SENT);

endmodule

bind grf_l2_mshr grf_l2_mshr_sva #(
    .LW    (LW),
    .IDX_W (IDX_W),
    .WAY_W (WAY_W),
    .WBT   (WBT),
    .TXN_W (TXN_W),
    .LINE_W(LINE_W),
    .BEAT_W(BEAT_W),
    .MISSES(MISSES)
) u_grf_l2_mshr_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .l2p_fill_ready     (l2p_fill_ready),
    .l2p_vic_ready      (l2p_vic_ready),
    .l2p_t2_miss_valid  (l2p_t2_miss_valid),
    .l2p_t2_miss_vic    (l2p_t2_miss_vic),
    .l2p_t2_vic_valid   (l2p_t2_vic_valid),
    .l2p_t2_vic_idx     (l2p_t2_vic_idx),
    .l2p_t2_vic_out     (l2p_t2_vic_out),
    .l2p_t2_wbb_claim   (l2p_t2_wbb_claim),
    .l2p_t2_wbb_dirty   (l2p_t2_wbb_dirty),
    .l2p_t2_wbq_cancel  (l2p_t2_wbq_cancel),
    .l2p_t2_fill_done   (l2p_t2_fill_done),
    .l2p_t2_fill_idx    (l2p_t2_fill_idx),
    .l2c_req_ready      (l2c_req_ready),
    .l2c_wbdat_ready    (l2c_wbdat_ready),
    .l2c_compack_ready  (l2c_compack_ready),
    .l2c_compack_owed   (l2c_compack_owed),
    .l2c_fill_valid     (l2c_fill_valid),
    .l2c_fill_txn       (l2c_fill_txn),
    .l2m_fill_valid     (l2m_fill_valid),
    .l2m_fill_idx       (l2m_fill_idx),
    .l2m_fill_line      (l2m_fill_line),
    .l2m_fill_way       (l2m_fill_way),
    .l2m_fill_grant     (l2m_fill_grant),
    .l2m_vic_valid      (l2m_vic_valid),
    .l2m_vic_idx        (l2m_vic_idx),
    .l2m_vic_line       (l2m_vic_line),
    .l2m_vic_evict      (l2m_vic_evict),
    .l2m_t2_wbq_queued  (l2m_t2_wbq_queued),
    .l2m_wbb_room       (l2m_wbb_room),
    .l2m_req_valid      (l2m_req_valid),
    .l2m_req_opcode     (l2m_req_opcode),
    .l2m_req_txn        (l2m_req_txn),
    .l2m_req_line       (l2m_req_line),
    .l2m_wbdat_valid    (l2m_wbdat_valid),
    .l2m_wbdat_txn      (l2m_wbdat_txn),
    .l2m_wbdat_beat     (l2m_wbdat_beat),
    .l2m_wbdat_data     (l2m_wbdat_data),
    .l2m_compack_valid  (l2m_compack_valid),
    .l2m_compack_txn    (l2m_compack_txn),
    .l2m_fill_beat_ready(l2m_fill_beat_ready),
    .l2m_err_valid      (l2m_err_valid),
    .tracker_busy       (tracker_busy),
    .tracker_line       (tracker_line),
    .fill_t2_valid      (fill_t2_valid),
    .fill_t2_idx        (fill_t2_idx),
    .req_full           (req_full),
    .wb_req_hold        (wb_req_hold),
    .wb_req_withdraw    (wb_req_withdraw),
    .wb_state           (u_wbb.state),
    .wb_line            (u_wbb.line)
);

bind grf_l2_mshr_miss grf_l2_mshr_miss_sva #(
    .WBT(WBT)
) u_grf_l2_mshr_miss_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc       (alloc),
    .valid       (valid),
    .vic_state   (vic_state),
    .vic_busy    (vic_busy),
    .vic_load    (vic_load),
    .vic_done    (vic_done),
    .ans_valid   (ans_valid),
    .ans_resp    (ans_resp),
    .ansdat_valid(ansdat_valid),
    .beat_valid  (beat_valid),
    .beat        (beat),
    .beats       (beats),
    .fill_busy   (fill_busy),
    .fill_done   (fill_done),
    .compack     (compack),
    .compack_load(compack_load),
    .want_req    (want_req),
    .req_load    (req_load)
);

bind grf_l2_mshr_wbb grf_l2_mshr_wbb_sva #(
    .WBT  (WBT),
    .WBT_W(WBT_W),
    .SLOTS(SLOTS),
    .CNT_W(FIFO_CNT_W)
) u_grf_l2_mshr_wbb_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .claim            (claim),
    .claim_keep       (claim_keep),
    .busy             (busy),
    .slot_busy        (slot_busy),
    .t1_match         (t1_match),
    .t1_queued        (t1_queued),
    .t2_match         (t2_match),
    .t2_queued        (t2_queued),
    .cand_load        (cand_load),
    .cand_tracker     (cand_tracker),
    .req_taken        (req_taken),
    .req_taken_tracker(req_taken_tracker),
    .req_withdraw     (req_withdraw),
    .d2_write         (d2_write),
    .d2_claim         (d2_claim),
    .d2_keep          (d2_keep),
    .fifo_count       (fifo_count),
    .fifo_push        (fifo_push),
    .fifo_pop         (fifo_pop),
    .wback_valid      (wback_valid),
    .wback_state      (state[wback_tracker]),
    .t2_bypass        (t2_bypass),
    .t2_cancel        (t2_cancel)
);
