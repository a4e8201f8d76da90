// ============================================================================
// grf_l2_mshr.v : L2 misses to the home, victims and write-backs
// ============================================================================

module grf_l2_mshr (
    clk,
    rst_n,
    l2p_fill_ready,
    l2p_vic_ready,
    l2p_t1_valid,
    l2p_t1_line,
    l2p_t1_set,
    l2p_t2_miss_valid,
    l2p_t2_miss_idx,
    l2p_t2_miss_line,
    l2p_t2_miss_unique,
    l2p_t2_miss_way,
    l2p_t2_miss_vic,
    l2p_t2_miss_vic_line,
    l2p_t2_vic_valid,
    l2p_t2_vic_idx,
    l2p_t2_vic_out,
    l2p_t2_wbb_claim,
    l2p_t2_wbb_dirty,
    l2p_t2_wbq_cancel,
    l2p_t2_fill_done,
    l2p_t2_fill_idx,
    l2d_d2_valid,
    l2d_d2_dest,
    l2d_d2_tag,
    l2d_d2_data,
    l2u_ans_valid,
    l2u_ans_kind,
    l2u_ans_idx,
    l2u_ans_resp,
    l2u_ansdat_valid,
    l2u_ansdat_kind,
    l2u_ansdat_idx,
    l2u_ansdat_line,
    l2c_req_ready,
    l2c_wbdat_ready,
    l2c_compack_ready,
    l2c_compack_owed,
    l2c_fill_valid,
    l2c_fill_txn,
    l2c_fill_beat,
    l2c_fill_grant,
    l2c_fill_error,
    l2c_fill_data,
    l2c_wback_valid,
    l2c_wback_txn,
    l2m_fill_valid,
    l2m_fill_idx,
    l2m_fill_line,
    l2m_fill_way,
    l2m_fill_grant,
    l2m_t2_fill_data,
    l2m_vic_valid,
    l2m_vic_idx,
    l2m_vic_line,
    l2m_vic_way,
    l2m_vic_evict,
    l2m_vic_ans_valid,
    l2m_vic_ans_idx,
    l2m_t2_victim,
    l2m_t2_recall_out,
    l2m_t2_reserved,
    l2m_t2_wbq_hit,
    l2m_t2_wbq_queued,
    l2m_t2_wbb_data,
    l2m_wbb_room,
    l2m_req_valid,
    l2m_req_opcode,
    l2m_req_txn,
    l2m_req_line,
    l2m_wbdat_valid,
    l2m_wbdat_txn,
    l2m_wbdat_beat,
    l2m_wbdat_data,
    l2m_compack_valid,
    l2m_compack_txn,
    l2m_fill_beat_ready,
    l2m_err_valid,
    l2m_err_txn,
    l2m_err_line,
    l2m_ev_miss,
    l2m_ev_wb_out
);

  `include "grf_params.vh"
  `include "grf_l2_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_defs.vh"

  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer LINE_W = GRF_LINE_W;
  localparam integer BEAT_W = GRF_BEAT_W;
  localparam integer SET_W = GRF_L2_SET_W;
  localparam integer WAYS = GRF_L2_WAYS;
  localparam integer WAY_W = GRF_L2_WAY_W;
  localparam integer MISSES = GRF_L2_MSHR_ENTRIES;
  localparam integer IDX_W = GRF_L2_MSHR_IDX_W;
  localparam integer WBT = GRF_L2_WBT_ENTRIES;
  localparam integer WBT_W = GRF_L2_WBT_IDX_W;
  localparam integer KIND_W = GRF_L2_UP_SNP_KIND_W;
  localparam integer USNP_IDX_W = GRF_L2_UP_SNP_IDX_W;
  localparam integer ANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer TXN_W = GRF_TXN_W;

  input clk;
  input rst_n;

  // Pipe grants, busy checks and decisions
  input l2p_fill_ready;
  input l2p_vic_ready;
  input l2p_t1_valid;
  input [LW-1:0] l2p_t1_line;
  input [SET_W-1:0] l2p_t1_set;
  input l2p_t2_miss_valid;
  input [IDX_W-1:0] l2p_t2_miss_idx;
  input [LW-1:0] l2p_t2_miss_line;
  input l2p_t2_miss_unique;
  input [WAY_W-1:0] l2p_t2_miss_way;
  input [GRF_L2_VIC_W-1:0] l2p_t2_miss_vic;
  input [LW-1:0] l2p_t2_miss_vic_line;
  input l2p_t2_vic_valid;
  input [IDX_W-1:0] l2p_t2_vic_idx;
  input [GRF_L2_VIC_W-1:0] l2p_t2_vic_out;
  input l2p_t2_wbb_claim;
  input l2p_t2_wbb_dirty;
  input l2p_t2_wbq_cancel;
  input l2p_t2_fill_done;
  input [IDX_W-1:0] l2p_t2_fill_idx;

  // Data array
  input l2d_d2_valid;
  input [GRF_L2_DEST_W-1:0] l2d_d2_dest;
  input [GRF_L2_TAG_IDX_W-1:0] l2d_d2_tag;
  input [LINE_W-1:0] l2d_d2_data;

  // LSU answers to recalls
  input l2u_ans_valid;
  input [KIND_W-1:0] l2u_ans_kind;
  input [USNP_IDX_W-1:0] l2u_ans_idx;
  input [GRF_SNPRESP_W-1:0] l2u_ans_resp;
  input l2u_ansdat_valid;
  input [KIND_W-1:0] l2u_ansdat_kind;
  input [USNP_IDX_W-1:0] l2u_ansdat_idx;
  input [ANS_W-1:0] l2u_ansdat_line;

  // Home channels
  input l2c_req_ready;
  input l2c_wbdat_ready;
  input l2c_compack_ready;
  input [MISSES-1:0] l2c_compack_owed;
  input l2c_fill_valid;
  input [TXN_W-1:0] l2c_fill_txn;
  input l2c_fill_beat;
  input [GRF_GRANT_W-1:0] l2c_fill_grant;
  input l2c_fill_error;
  input [BEAT_W-1:0] l2c_fill_data;
  input l2c_wback_valid;
  input [TXN_W-1:0] l2c_wback_txn;

  // Fill and victim passes
  output reg l2m_fill_valid;
  output reg [IDX_W-1:0] l2m_fill_idx;
  output reg [LW-1:0] l2m_fill_line;
  output reg [WAY_W-1:0] l2m_fill_way;
  output reg [GRF_GRANT_W-1:0] l2m_fill_grant;
  output reg [LINE_W-1:0] l2m_t2_fill_data;
  output reg l2m_vic_valid;
  output reg [IDX_W-1:0] l2m_vic_idx;
  output reg [LW-1:0] l2m_vic_line;
  output reg [WAY_W-1:0] l2m_vic_way;
  output reg l2m_vic_evict;
  output reg l2m_vic_ans_valid;
  output reg [ANS_W-1:0] l2m_vic_ans_idx;

  // Busy answers of t2
  output reg l2m_t2_victim;
  output reg l2m_t2_recall_out;
  output reg [WAYS-1:0] l2m_t2_reserved;
  output l2m_t2_wbq_hit;
  output l2m_t2_wbq_queued;
  output [LINE_W-1:0] l2m_t2_wbb_data;
  output l2m_wbb_room;

  // Home channels
  output l2m_req_valid;
  output reg [GRF_REQ_OPCODE_W-1:0] l2m_req_opcode;
  output reg [TXN_W-1:0] l2m_req_txn;
  output reg [LW-1:0] l2m_req_line;
  output l2m_wbdat_valid;
  output [TXN_W-1:0] l2m_wbdat_txn;
  output l2m_wbdat_beat;
  output [BEAT_W-1:0] l2m_wbdat_data;
  output reg l2m_compack_valid;
  output reg [TXN_W-1:0] l2m_compack_txn;
  output reg l2m_fill_beat_ready;

  // Errors and events
  output reg l2m_err_valid;
  output reg [TXN_W-1:0] l2m_err_txn;
  output reg [LW-1:0] l2m_err_line;
  output reg l2m_ev_miss;
  output reg l2m_ev_wb_out;

  // Victim lines reach the write-back buffer in the order of their claims,
  // so the delivery tag is not needed here
  wire unused_inputs = (|l2d_d2_tag) | l2c_fill_txn[TXN_W-1];

  integer entry;

  function [TXN_W-1:0] read_txn;
    input [IDX_W-1:0] index;
    begin
      read_txn            = {TXN_W{1'b0}};
      read_txn[IDX_W-1:0] = index;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Miss entries
  // --------------------------------------------------------------------------

  wire [MISSES*LW-1:0] miss_line;
  wire [MISSES-1:0] miss_unique;
  wire [MISSES*WAY_W-1:0] miss_way;
  wire [MISSES*LW-1:0] miss_vic_line;
  wire [MISSES-1:0] miss_vic_evict;
  wire [MISSES-1:0] miss_vic_ans_valid;
  wire [MISSES*ANS_W-1:0] miss_vic_ans_idx;
  wire [MISSES*GRF_GRANT_W-1:0] miss_grant;
  wire [MISSES*LINE_W-1:0] miss_data;
  wire [MISSES-1:0] want_req;
  wire [MISSES-1:0] want_vic;
  wire [MISSES-1:0] want_fill;
  wire [MISSES-1:0] want_err;
  wire [MISSES-1:0] want_compack;
  wire [MISSES-1:0] t1_victim;
  wire [MISSES-1:0] t1_recall;
  wire [MISSES-1:0] t1_set_match;

  // Picks of the offers
  wire rd_found;
  wire [IDX_W-1:0] rd_pick;
  wire vic_found;
  wire [IDX_W-1:0] vic_pick;
  wire fill_found;
  wire [IDX_W-1:0] fill_pick;
  wire err_found;
  wire [IDX_W-1:0] err_pick;
  wire compack_found;
  wire [IDX_W-1:0] compack_pick;

  // Loads of the offer registers. A WriteBack flit that an op in t1 found
  // unsent is held off the port in t2, and a cancel in t2 empties the REQ
  // flop in the next cycle. Both come from flops.
  reg req_full;
  wire wb_req_hold;
  wire wb_req_withdraw;
  wire req_take = l2m_req_valid && l2c_req_ready;
  wire req_free = !req_full || req_take || wb_req_withdraw;
  wire wb_found;
  reg wb_turn;
  wire pick_wb = wb_found && (!rd_found || wb_turn);
  wire req_load = req_free && (rd_found || wb_found);
  wire rd_load = req_load && !pick_wb;
  wire wb_load = req_load && pick_wb;
  wire vic_take = l2m_vic_valid && l2p_vic_ready;
  wire vic_load = (!l2m_vic_valid || vic_take) && vic_found;
  wire fill_take = l2m_fill_valid && l2p_fill_ready;
  wire fill_load = (!l2m_fill_valid || fill_take) && fill_found;
  wire compack_take = l2m_compack_valid && l2c_compack_ready;
  wire compack_load = (!l2m_compack_valid || compack_take) && compack_found;

  // Fill passes in t1 and t2. The pipe never stalls, so a fill granted two
  // cycles ago that is not reported done in t2 was held.
  reg fill_t1_valid;
  reg [IDX_W-1:0] fill_t1_idx;
  reg fill_t2_valid;
  reg [IDX_W-1:0] fill_t2_idx;
  wire fill_held = fill_t2_valid && !l2p_t2_fill_done;

  // Fill beats
  wire beat_take = l2c_fill_valid && l2m_fill_beat_ready;
  wire [IDX_W-1:0] beat_idx = l2c_fill_txn[IDX_W-1:0];

  // LSU answers to recalls
  wire ans_recall = l2u_ans_valid && (l2u_ans_kind == GRF_L2_USNP_RECALL);
  wire ansdat_recall = l2u_ansdat_valid && (l2u_ansdat_kind == GRF_L2_USNP_RECALL);

  // Write-back buffer claims and frees, for the reads that wait on them
  wire wbb_claim_keep = l2p_t2_wbb_claim && l2p_t2_wbb_dirty;
  wire [LW-1:0] wbb_claim_line;
  wire [WBT_W-1:0] wbb_claim_tracker;
  wire [WBT-1:0] tracker_busy;
  wire [WBT*LW-1:0] tracker_line;
  wire [WBT-1:0] tracker_freed;
  reg [WBT-1:0] alloc_block;

  always @(*) begin
    for (entry = 0; entry < WBT; entry = entry + 1) begin
      alloc_block[entry] = tracker_busy[entry] && (tracker_line[entry*LW+:LW] == l2p_t2_miss_line);
    end
  end

  // A claim is compared with the lines of the misses in the cycle after its
  // pass, because its victim line is late in t2. The miss holds its read
  // in that cycle by the compare itself, and registers the block at its end.
  // A miss allocated in the claiming pass is covered too, since its line is
  // in place by then.
  reg claim_q;
  reg [WBT_W-1:0] claim_tracker_q;
  reg [LW-1:0] claim_line_q;
  reg [WBT-1:0] claim_onehot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q         <= 1'b0;
      claim_tracker_q <= {WBT_W{1'b0}};
      claim_line_q    <= {LW{1'b0}};
    end else begin
      claim_q <= wbb_claim_keep;
      if (wbb_claim_keep) begin
        claim_tracker_q <= wbb_claim_tracker;
        claim_line_q    <= wbb_claim_line;
      end
    end
  end

  always @(*) begin
    for (entry = 0; entry < WBT; entry = entry + 1) begin
      claim_onehot[entry] = claim_q && (claim_tracker_q == entry[WBT_W-1:0]);
    end
  end

  genvar miss;

  generate
    for (miss = 0; miss < MISSES; miss = miss + 1) begin : g_miss
      localparam [IDX_W-1:0] SELF = miss[IDX_W-1:0];
      wire [USNP_IDX_W-1:0] self_usnp = {{(USNP_IDX_W - IDX_W) {1'b0}}, SELF};
      wire claim_same_line = (claim_line_q == miss_line[miss*LW+:LW]);

      grf_l2_mshr_miss u_miss (
          .clk           (clk),
          .rst_n         (rst_n),
          .alloc         (l2p_t2_miss_valid && l2p_t2_miss_idx == SELF),
          .alloc_named   (l2p_t2_miss_idx == SELF),
          .alloc_line    (l2p_t2_miss_line),
          .alloc_unique  (l2p_t2_miss_unique),
          .alloc_way     (l2p_t2_miss_way),
          .alloc_vic     (l2p_t2_miss_vic),
          .alloc_vic_line(l2p_t2_miss_vic_line),
          .alloc_block   (alloc_block),
          .block_set     (claim_onehot & {WBT{claim_same_line}}),
          .block_clear   (tracker_freed),
          .req_load      (rd_load && rd_pick == SELF),
          .vic_load      (vic_load && vic_pick == SELF),
          .vic_done      (l2p_t2_vic_valid && l2p_t2_vic_idx == SELF),
          .vic_out       (l2p_t2_vic_out),
          .ans_valid     (ans_recall && l2u_ans_idx == self_usnp),
          .ans_resp      (l2u_ans_resp),
          .ansdat_valid  (ansdat_recall && l2u_ansdat_idx == self_usnp),
          .ansdat_line   (l2u_ansdat_line),
          .beat_valid    (beat_take && beat_idx == SELF),
          .beat          (l2c_fill_beat),
          .beat_grant    (l2c_fill_grant),
          .beat_error    (l2c_fill_error),
          .beat_data     (l2c_fill_data),
          .fill_load     (fill_load && fill_pick == SELF),
          .fill_held     (fill_held && fill_t2_idx == SELF),
          .fill_done     (l2p_t2_fill_done && l2p_t2_fill_idx == SELF),
          .err_load      (err_found && err_pick == SELF),
          .compack_load  (compack_load && compack_pick == SELF),
          .t1_line       (l2p_t1_line),
          .t1_set        (l2p_t1_set),
          .line          (miss_line[miss*LW+:LW]),
          .read_unique   (miss_unique[miss]),
          .way           (miss_way[miss*WAY_W+:WAY_W]),
          .vic_line      (miss_vic_line[miss*LW+:LW]),
          .vic_evict     (miss_vic_evict[miss]),
          .vic_ans_valid (miss_vic_ans_valid[miss]),
          .vic_ans_idx   (miss_vic_ans_idx[miss*ANS_W+:ANS_W]),
          .grant         (miss_grant[miss*GRF_GRANT_W+:GRF_GRANT_W]),
          .data          (miss_data[miss*LINE_W+:LINE_W]),
          .want_req      (want_req[miss]),
          .want_vic      (want_vic[miss]),
          .want_fill     (want_fill[miss]),
          .want_err      (want_err[miss]),
          .want_compack  (want_compack[miss]),
          .t1_victim     (t1_victim[miss]),
          .t1_recall     (t1_recall[miss]),
          .t1_set_match  (t1_set_match[miss])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Picks
  // --------------------------------------------------------------------------

  // A read also waits while the CompAck of its txn is in the CompAck flop or
  // queued in grf_l2_coh. The home closes a read txn only on its CompAck, so
  // the new read must not reach l2_req_* before that flit has left l2_rsp_*.
  reg [MISSES-1:0] compack_offered;

  always @(*) begin
    for (entry = 0; entry < MISSES; entry = entry + 1) begin
      compack_offered[entry] = l2m_compack_valid && (l2m_compack_txn[IDX_W-1:0] == entry[IDX_W-1:0]);
    end
  end

  wire [MISSES-1:0] compack_unsent = compack_offered | l2c_compack_owed;

  grf_l2_mshr_pick #(
      .N(MISSES),
      .W(IDX_W)
  ) u_rd_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_req & ~compack_unsent),
      .advance(rd_load),
      .found  (rd_found),
      .index  (rd_pick)
  );

  grf_l2_mshr_pick #(
      .N(MISSES),
      .W(IDX_W)
  ) u_vic_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_vic),
      .advance(vic_load),
      .found  (vic_found),
      .index  (vic_pick)
  );

  grf_l2_mshr_pick #(
      .N(MISSES),
      .W(IDX_W)
  ) u_fill_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_fill),
      .advance(fill_load),
      .found  (fill_found),
      .index  (fill_pick)
  );

  grf_l2_mshr_pick #(
      .N(MISSES),
      .W(IDX_W)
  ) u_err_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_err),
      .advance(err_found),
      .found  (err_found),
      .index  (err_pick)
  );

  grf_l2_mshr_pick #(
      .N(MISSES),
      .W(IDX_W)
  ) u_compack_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_compack),
      .advance(compack_load),
      .found  (compack_found),
      .index  (compack_pick)
  );

  // --------------------------------------------------------------------------
  // Fill and victim offers
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2m_fill_valid    <= 1'b0;
      l2m_fill_idx      <= {IDX_W{1'b0}};
      l2m_fill_line     <= {LW{1'b0}};
      l2m_fill_way      <= {WAY_W{1'b0}};
      l2m_fill_grant    <= {GRF_GRANT_W{1'b0}};
      l2m_vic_valid     <= 1'b0;
      l2m_vic_idx       <= {IDX_W{1'b0}};
      l2m_vic_line      <= {LW{1'b0}};
      l2m_vic_way       <= {WAY_W{1'b0}};
      l2m_vic_evict     <= 1'b0;
      l2m_vic_ans_valid <= 1'b0;
      l2m_vic_ans_idx   <= {ANS_W{1'b0}};
      fill_t1_valid     <= 1'b0;
      fill_t1_idx       <= {IDX_W{1'b0}};
      fill_t2_valid     <= 1'b0;
      fill_t2_idx       <= {IDX_W{1'b0}};
    end else begin
      if (fill_load) begin
        l2m_fill_valid <= 1'b1;
        l2m_fill_idx   <= fill_pick;
        l2m_fill_line  <= miss_line[fill_pick*LW+:LW];
        l2m_fill_way   <= miss_way[fill_pick*WAY_W+:WAY_W];
        l2m_fill_grant <= miss_grant[fill_pick*GRF_GRANT_W+:GRF_GRANT_W];
      end else if (fill_take) begin
        l2m_fill_valid <= 1'b0;
      end

      if (vic_load) begin
        l2m_vic_valid     <= 1'b1;
        l2m_vic_idx       <= vic_pick;
        l2m_vic_line      <= miss_vic_line[vic_pick*LW+:LW];
        l2m_vic_way       <= miss_way[vic_pick*WAY_W+:WAY_W];
        l2m_vic_evict     <= miss_vic_evict[vic_pick];
        l2m_vic_ans_valid <= miss_vic_ans_valid[vic_pick];
        l2m_vic_ans_idx   <= miss_vic_ans_idx[vic_pick*ANS_W+:ANS_W];
      end else if (vic_take) begin
        l2m_vic_valid <= 1'b0;
      end

      fill_t1_valid <= fill_take;
      fill_t1_idx   <= l2m_fill_idx;
      fill_t2_valid <= fill_t1_valid;
      fill_t2_idx   <= fill_t1_idx;
    end
  end

  // Line of the fill in t1, for its write in t2
  always @(posedge clk) begin
    if (fill_t1_valid) l2m_t2_fill_data <= miss_data[fill_t1_idx*LINE_W+:LINE_W];
  end

  // --------------------------------------------------------------------------
  // Busy answers for the op in t1
  // --------------------------------------------------------------------------

  reg [WAYS-1:0] t1_reserved;

  always @(*) begin
    t1_reserved = {WAYS{1'b0}};
    for (entry = 0; entry < MISSES; entry = entry + 1) begin
      if (t1_set_match[entry]) begin
        t1_reserved = t1_reserved | ({{(WAYS - 1) {1'b0}}, 1'b1} << miss_way[entry*WAY_W+:WAY_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2m_t2_victim     <= 1'b0;
      l2m_t2_recall_out <= 1'b0;
      l2m_t2_reserved   <= {WAYS{1'b0}};
    end else begin
      l2m_t2_victim     <= l2p_t1_valid && (|t1_victim);
      l2m_t2_recall_out <= l2p_t1_valid && (|t1_recall);
      l2m_t2_reserved   <= t1_reserved & {WAYS{l2p_t1_valid}};
    end
  end

  // --------------------------------------------------------------------------
  // Write-back buffer
  // --------------------------------------------------------------------------

  wire [LW-1:0] wb_cand_line;
  wire [TXN_W-1:0] wb_cand_txn;
  wire req_wb_taken = req_take && (l2m_req_opcode == GRF_REQ_WRITEBACK);

  assign wbb_claim_line = l2p_t2_miss_valid ? l2p_t2_miss_vic_line :
                                              miss_vic_line[l2p_t2_vic_idx*LW+:LW];

  grf_l2_mshr_wbb u_wbb (
      .clk              (clk),
      .rst_n            (rst_n),
      .claim            (l2p_t2_wbb_claim),
      .claim_keep       (l2p_t2_wbb_dirty),
      .claim_line       (wbb_claim_line),
      .claim_tracker    (wbb_claim_tracker),
      .d2_write         (l2d_d2_valid && l2d_d2_dest == GRF_L2_DEST_WBB),
      .d2_data          (l2d_d2_data),
      .t1_valid         (l2p_t1_valid),
      .t1_line          (l2p_t1_line),
      .t2_hit           (l2m_t2_wbq_hit),
      .t2_queued        (l2m_t2_wbq_queued),
      .t2_data          (l2m_t2_wbb_data),
      .t2_cancel        (l2p_t2_wbq_cancel),
      .room             (l2m_wbb_room),
      .cand_valid       (wb_found),
      .cand_txn         (wb_cand_txn),
      .cand_line        (wb_cand_line),
      .cand_load        (wb_load),
      .req_taken        (req_wb_taken),
      .req_taken_tracker(l2m_req_txn[WBT_W-1:0]),
      .req_hold         (wb_req_hold),
      .req_withdraw     (wb_req_withdraw),
      .wbdat_valid      (l2m_wbdat_valid),
      .wbdat_txn        (l2m_wbdat_txn),
      .wbdat_beat       (l2m_wbdat_beat),
      .wbdat_data       (l2m_wbdat_data),
      .wbdat_ready      (l2c_wbdat_ready),
      .wback_valid      (l2c_wback_valid),
      .wback_txn        (l2c_wback_txn),
      .tracker_busy     (tracker_busy),
      .tracker_line     (tracker_line),
      .tracker_freed    (tracker_freed)
  );

  // --------------------------------------------------------------------------
  // REQ, CompAck and error fill
  // --------------------------------------------------------------------------

  assign l2m_req_valid = req_full && !wb_req_hold;

  // Reads and WriteBacks take the REQ register in turn
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_full            <= 1'b0;
      l2m_req_opcode      <= GRF_REQ_RD_SHARED;
      l2m_req_txn         <= {TXN_W{1'b0}};
      l2m_req_line        <= {LW{1'b0}};
      wb_turn             <= 1'b0;
      l2m_compack_valid   <= 1'b0;
      l2m_compack_txn     <= {TXN_W{1'b0}};
      l2m_err_valid       <= 1'b0;
      l2m_err_txn         <= {TXN_W{1'b0}};
      l2m_err_line        <= {LW{1'b0}};
      l2m_fill_beat_ready <= 1'b0;
      l2m_ev_miss         <= 1'b0;
      l2m_ev_wb_out       <= 1'b0;
    end else begin
      if (wb_load) begin
        req_full       <= 1'b1;
        l2m_req_opcode <= GRF_REQ_WRITEBACK;
        l2m_req_txn    <= wb_cand_txn;
        l2m_req_line   <= wb_cand_line;
      end else if (rd_load) begin
        req_full       <= 1'b1;
        l2m_req_opcode <= miss_unique[rd_pick] ? GRF_REQ_RD_UNIQUE : GRF_REQ_RD_SHARED;
        l2m_req_txn    <= read_txn(rd_pick);
        l2m_req_line   <= miss_line[rd_pick*LW+:LW];
      end else if (req_take || wb_req_withdraw) begin
        req_full <= 1'b0;
      end
      if (req_load) wb_turn <= !pick_wb;

      if (compack_load) begin
        l2m_compack_valid <= 1'b1;
        l2m_compack_txn   <= read_txn(compack_pick);
      end else if (compack_take) begin
        l2m_compack_valid <= 1'b0;
      end

      l2m_err_valid <= err_found;
      if (err_found) begin
        l2m_err_txn  <= read_txn(err_pick);
        l2m_err_line <= miss_line[err_pick*LW+:LW];
      end

      // Every miss has its own fill line, so a beat is always taken
      l2m_fill_beat_ready <= 1'b1;
      l2m_ev_miss         <= req_take && (l2m_req_opcode != GRF_REQ_WRITEBACK);
      l2m_ev_wb_out       <= req_wb_taken;
    end
  end

endmodule
