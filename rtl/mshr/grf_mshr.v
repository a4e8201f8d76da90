// ============================================================================
// grf_mshr.v : miss handling, fill sequencing and write-backs
// ============================================================================

module grf_mshr (
    clk,
    rst_n,
    regs_en_clkgate,
    dp_mreq_valid,
    dp_mreq_line,
    dp_mreq_kind,
    dp_mreq_oldest,
    dp_mreq_ssn,
    mshr_rsp_valid,
    mshr_rsp_ok,
    mshr_rsp_idx,
    mshr_rsp_hazard,
    mshr_free_valid,
    mshr_busy_count,
    coh_fill_valid,
    coh_fill_txn,
    coh_fill_beat,
    coh_fill_grant,
    coh_fill_error,
    coh_fill_data,
    mshr_fill_ready,
    mshr_mpf_valid,
    mshr_mpf_idx,
    mshr_mpf_line,
    mshr_mpf_beat_mask,
    mshr_mpf_data,
    mshr_mpf_grant,
    mshr_mpf_prefetch,
    dp_mpf_ready,
    dp_mpf_done,
    dp_fill_mshr,
    dp_mpf_drop,
    dp_mpf_drop_idx,
    dp_vic_valid,
    dp_vic_line,
    dp_vic_data,
    mshr_wbb_free,
    mshr_err_valid,
    mshr_err_idx,
    mshr_err_line,
    mshr_req_valid,
    mshr_req_opcode,
    mshr_req_txn,
    mshr_req_line,
    coh_req_ready,
    mshr_wbdat_valid,
    mshr_wbdat_txn,
    mshr_wbdat_beat,
    mshr_wbdat_data,
    coh_wbdat_ready,
    mshr_compack_valid,
    mshr_compack_txn,
    coh_compack_ready,
    coh_wback_valid,
    coh_wback_txn,
    dp_wbq_valid_m1,
    dp_wbq_line_m1,
    mshr_wbq_hit,
    mshr_wbq_queued,
    mshr_wbq_data,
    dp_wbq_cancel_m2,
    coh_mshr_q_idx,
    mshr_q_kept,
    mshr_q_has_store,
    mshr_q_store_ssn,
    mshr_q_park_spent,
    coh_repl_park_valid,
    coh_repl_park_mshr,
    coh_repl_park_ptr,
    mshr_repl_withdraw,
    mshr_repl_withdraw_idx,
    rrb_repl_rel_valid,
    rrb_repl_rel_mshr,
    dp_fill_used_valid,
    dp_fill_used_mshr,
    mshr_ev_miss,
    mshr_ev_full,
    mshr_clk_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PORTS = 4;
  localparam integer COUNT_W = GRF_MSHR_IDX_W + 1;
  localparam [GRF_MSHR_IDX_W-1:0] LAST_INDEX = GRF_MSHR_ENTRIES[GRF_MSHR_IDX_W-1:0] - 1'b1;
  localparam [GRF_BEATS-1:0] ALL_BEATS = {GRF_BEATS{1'b1}};
  localparam integer HOLD_W = 2;
  localparam [HOLD_W-1:0] OFFER_HOLD = 2'd3;
  localparam integer IDLE_W = 5;
  localparam [IDLE_W-1:0] IDLE_LIMIT = GRF_IDLE_GATE_CYCLES[IDLE_W-1:0];

  input clk;
  input rst_n;
  input regs_en_clkgate;

  // requests
  input [PORTS-1:0] dp_mreq_valid;
  input [PORTS*GRF_LINE_ADDR_W-1:0] dp_mreq_line;
  input [PORTS*2-1:0] dp_mreq_kind;
  input [PORTS-1:0] dp_mreq_oldest;
  input [PORTS*GRF_SSN_W-1:0] dp_mreq_ssn;
  output reg [PORTS-1:0] mshr_rsp_valid;
  output reg [PORTS-1:0] mshr_rsp_ok;
  output reg [PORTS*GRF_MSHR_IDX_W-1:0] mshr_rsp_idx;
  output reg [PORTS-1:0] mshr_rsp_hazard;
  output reg mshr_free_valid;
  output [COUNT_W-1:0] mshr_busy_count;

  // fills
  input coh_fill_valid;
  input [GRF_TXN_W-1:0] coh_fill_txn;
  input coh_fill_beat;
  input [1:0] coh_fill_grant;
  input coh_fill_error;
  input [GRF_BEAT_W-1:0] coh_fill_data;
  output mshr_fill_ready;
  output mshr_mpf_valid;
  output [GRF_MSHR_IDX_W-1:0] mshr_mpf_idx;
  output [GRF_LINE_ADDR_W-1:0] mshr_mpf_line;
  output [GRF_BEATS-1:0] mshr_mpf_beat_mask;
  output [GRF_LINE_W-1:0] mshr_mpf_data;
  output [1:0] mshr_mpf_grant;
  output mshr_mpf_prefetch;
  input dp_mpf_ready;
  input dp_mpf_done;
  input [GRF_MSHR_IDX_W-1:0] dp_fill_mshr;
  input dp_mpf_drop;
  input [GRF_MSHR_IDX_W-1:0] dp_mpf_drop_idx;

  // victims and errors
  input dp_vic_valid;
  input [GRF_LINE_ADDR_W-1:0] dp_vic_line;
  input [GRF_LINE_W-1:0] dp_vic_data;
  output mshr_wbb_free;
  output reg mshr_err_valid;
  output reg [GRF_MSHR_IDX_W-1:0] mshr_err_idx;
  output reg [GRF_LINE_ADDR_W-1:0] mshr_err_line;

  // channels through grf_coh
  output mshr_req_valid;
  output reg [1:0] mshr_req_opcode;
  output reg [GRF_TXN_W-1:0] mshr_req_txn;
  output reg [GRF_LINE_ADDR_W-1:0] mshr_req_line;
  input coh_req_ready;
  output mshr_wbdat_valid;
  output [GRF_TXN_W-1:0] mshr_wbdat_txn;
  output mshr_wbdat_beat;
  output [GRF_BEAT_W-1:0] mshr_wbdat_data;
  input coh_wbdat_ready;
  output mshr_compack_valid;
  output [GRF_TXN_W-1:0] mshr_compack_txn;
  input coh_compack_ready;
  input coh_wback_valid;
  input [GRF_TXN_W-1:0] coh_wback_txn;

  // snoop check of the write-back buffer
  input dp_wbq_valid_m1;
  input [GRF_LINE_ADDR_W-1:0] dp_wbq_line_m1;
  output mshr_wbq_hit;
  output mshr_wbq_queued;
  output [GRF_LINE_W-1:0] mshr_wbq_data;
  input dp_wbq_cancel_m2;

  // victim choice and parking
  input [GRF_MSHR_IDX_W-1:0] coh_mshr_q_idx;
  output mshr_q_kept;
  output mshr_q_has_store;
  output [GRF_SSN_W-1:0] mshr_q_store_ssn;
  output mshr_q_park_spent;
  input coh_repl_park_valid;
  input [GRF_MSHR_IDX_W-1:0] coh_repl_park_mshr;
  input [GRF_SSN_W-1:0] coh_repl_park_ptr;
  output reg mshr_repl_withdraw;
  output reg [GRF_MSHR_IDX_W-1:0] mshr_repl_withdraw_idx;
  input rrb_repl_rel_valid;
  input [GRF_MSHR_IDX_W-1:0] rrb_repl_rel_mshr;
  input dp_fill_used_valid;
  input [GRF_MSHR_IDX_W-1:0] dp_fill_used_mshr;

  // events
  output reg [2:0] mshr_ev_miss;
  output reg mshr_ev_full;
  output mshr_clk_gated;

  // --------------------------------------------------------------------------
  // Round-robin pick
  // --------------------------------------------------------------------------

  // First set bit at or after start, else the first set bit
  function [GRF_MSHR_IDX_W:0] rr_pick;
    input [GRF_MSHR_ENTRIES-1:0] mask;
    input [GRF_MSHR_IDX_W-1:0] start;
    integer k;
    reg upper_found;
    reg [GRF_MSHR_IDX_W-1:0] upper;
    reg [GRF_MSHR_IDX_W-1:0] lower;
    begin
      upper_found = 1'b0;
      upper = {GRF_MSHR_IDX_W{1'b0}};
      lower = {GRF_MSHR_IDX_W{1'b0}};
      for (k = GRF_MSHR_ENTRIES - 1; k >= 0; k = k - 1) begin
        if (mask[k] && k[GRF_MSHR_IDX_W-1:0] >= start) begin
          upper_found = 1'b1;
          upper = k[GRF_MSHR_IDX_W-1:0];
        end
        if (mask[k]) begin
          lower = k[GRF_MSHR_IDX_W-1:0];
        end
      end
      rr_pick = {|mask, upper_found ? upper : lower};
    end
  endfunction

  function [GRF_MSHR_IDX_W-1:0] next_index;
    input [GRF_MSHR_IDX_W-1:0] index;
    begin
      next_index = (index == LAST_INDEX) ? {GRF_MSHR_IDX_W{1'b0}} : index + 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Entry signals
  // --------------------------------------------------------------------------

  wire [GRF_MSHR_ENTRIES-1:0] entry_busy;
  wire [GRF_MSHR_ENTRIES-1:0] entry_open;
  wire [GRF_MSHR_ENTRIES*GRF_LINE_ADDR_W-1:0] entry_line;
  wire [GRF_MSHR_ENTRIES-1:0] entry_unique;
  wire [GRF_MSHR_ENTRIES-1:0] entry_prefetch;
  wire [GRF_MSHR_ENTRIES-1:0] entry_kept;
  wire [GRF_MSHR_ENTRIES-1:0] entry_has_store;
  wire [GRF_MSHR_ENTRIES*GRF_SSN_W-1:0] entry_store_ssn;
  wire [GRF_MSHR_ENTRIES*2-1:0] entry_grant;
  wire [GRF_MSHR_ENTRIES*GRF_LINE_W-1:0] entry_data;
  wire [GRF_MSHR_ENTRIES-1:0] entry_want_req;
  wire [GRF_MSHR_ENTRIES-1:0] entry_want_offer;
  wire [GRF_MSHR_ENTRIES*GRF_BEATS-1:0] entry_arrived;
  wire [GRF_MSHR_ENTRIES-1:0] entry_park_spent;
  wire [GRF_MSHR_ENTRIES-1:0] entry_want_withdraw;
  wire [GRF_MSHR_ENTRIES-1:0] entry_want_err;
  wire [GRF_MSHR_ENTRIES-1:0] entry_want_compack;
  wire [GRF_MSHR_ENTRIES-1:0] entry_ack_frees;

  wire [GRF_MSHR_ENTRIES-1:0] entry_alloc;
  wire [GRF_MSHR_ENTRIES*PORTS-1:0] entry_alloc_port;
  wire [GRF_MSHR_ENTRIES*PORTS-1:0] entry_merge;
  wire [GRF_MSHR_ENTRIES*GRF_LINE_ADDR_W-1:0] entry_alloc_line;
  wire [PORTS-1:0] group_store;
  wire [PORTS-1:0] group_demand;
  wire [PORTS-1:0] group_oldest;
  wire [PORTS*GRF_SSN_W-1:0] group_ssn;
  wire [PORTS*PORTS-1:0] group_win;

  reg [GRF_MSHR_ENTRIES-1:0] req_issue;
  reg [GRF_MSHR_ENTRIES-1:0] err_grant;
  reg [GRF_MSHR_ENTRIES-1:0] withdraw_grant;

  // --------------------------------------------------------------------------
  // Allocation and answers
  // --------------------------------------------------------------------------

  wire [PORTS-1:0] alloc_ok;
  wire [PORTS*GRF_MSHR_IDX_W-1:0] alloc_idx;
  wire [PORTS-1:0] alloc_hazard;
  wire [PORTS-1:0] alloc_full;
  wire [2:0] alloc_count;
  wire [PORTS-1:0] wb_hazard;

  // The CompAck in flight frees its entry when it is taken
  reg [GRF_MSHR_ENTRIES-1:0] release_offer;

  grf_mshr_alloc u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (dp_mreq_valid),
      .req_line        (dp_mreq_line),
      .req_kind        (dp_mreq_kind),
      .req_oldest      (dp_mreq_oldest),
      .req_ssn         (dp_mreq_ssn),
      .entry_busy      (entry_busy),
      .entry_open      (entry_open),
      .entry_line      (entry_line),
      .wb_hazard       (wb_hazard),
      .release_offer   (release_offer),
      .release_accept  (coh_compack_ready),
      .rsp_ok          (alloc_ok),
      .rsp_idx         (alloc_idx),
      .rsp_hazard      (alloc_hazard),
      .rsp_full        (alloc_full),
      .entry_alloc     (entry_alloc),
      .entry_alloc_port(entry_alloc_port),
      .entry_merge     (entry_merge),
      .entry_alloc_line(entry_alloc_line),
      .group_store     (group_store),
      .group_demand    (group_demand),
      .group_oldest    (group_oldest),
      .group_ssn       (group_ssn),
      .group_win       (group_win),
      .alloc_count     (alloc_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_rsp_valid  <= {PORTS{1'b0}};
      mshr_rsp_ok     <= {PORTS{1'b0}};
      mshr_rsp_idx    <= {(PORTS * GRF_MSHR_IDX_W) {1'b0}};
      mshr_rsp_hazard <= {PORTS{1'b0}};
      mshr_ev_miss    <= 3'd0;
      mshr_ev_full    <= 1'b0;
    end else begin
      mshr_rsp_valid  <= dp_mreq_valid;
      mshr_rsp_ok     <= alloc_ok;
      mshr_rsp_idx    <= alloc_idx;
      mshr_rsp_hazard <= alloc_hazard;
      mshr_ev_miss    <= alloc_count;
      mshr_ev_full    <= |alloc_full;
    end
  end

  // --------------------------------------------------------------------------
  // Clock gate for the entry lines
  // --------------------------------------------------------------------------

  // Lines and store numbers are written only by an allocation or a merge, and
  // the request that makes either opens the gate in its own cycle, so gating
  // adds no latency.
  reg [IDLE_W-1:0] idle_q;
  wire clk_lines;
  wire gate_open = ~regs_en_clkgate | (|dp_mreq_valid) | (idle_q != IDLE_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (|dp_mreq_valid) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (idle_q != IDLE_LIMIT) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  grf_clkgate u_clkgate (
      .clk        (clk),
      .enable     (gate_open),
      .test_enable(1'b0),
      .clk_gated  (clk_lines)
  );

  assign mshr_clk_gated = ~gate_open;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  reg mpf_valid_q;
  reg [GRF_MSHR_IDX_W-1:0] mpf_idx_q;
  reg ck_valid_q;
  reg [GRF_MSHR_IDX_W-1:0] ck_idx_q;
  reg fill_ready_q;

  wire fill_beat = coh_fill_valid && fill_ready_q && !coh_fill_txn[GRF_TXN_W-1];
  wire mpf_taken = mpf_valid_q && dp_mpf_ready;
  wire ck_accept = ck_valid_q && coh_compack_ready;

  always @(*) begin
    release_offer = {GRF_MSHR_ENTRIES{1'b0}};
    release_offer[ck_idx_q] = ck_valid_q && entry_ack_frees[ck_idx_q];
  end

  genvar e;
  generate
    for (e = 0; e < GRF_MSHR_ENTRIES; e = e + 1) begin : g_entry
      wire [GRF_MSHR_IDX_W-1:0] index = e;
      wire take_full = mpf_taken && mpf_idx_q == index && entry_want_offer[e] &&
          entry_arrived[e*GRF_BEATS+:GRF_BEATS] == ALL_BEATS;

      grf_mshr_entry u_entry (
          .clk           (clk),
          .clk_gated     (clk_lines),
          .rst_n         (rst_n),
          .alloc         (entry_alloc[e]),
          .alloc_port    (entry_alloc_port[e*PORTS+:PORTS]),
          .merge         (entry_merge[e*PORTS+:PORTS]),
          .alloc_line    (entry_alloc_line[e*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]),
          .port_ssn      (dp_mreq_ssn),
          .group_store   (group_store),
          .group_demand  (group_demand),
          .group_oldest  (group_oldest),
          .group_ssn     (group_ssn),
          .group_win     (group_win),
          .req_issue     (req_issue[e]),
          .beat_valid    (fill_beat && coh_fill_txn[GRF_MSHR_IDX_W-1:0] == index),
          .beat_num      (coh_fill_beat),
          .beat_grant    (coh_fill_grant),
          .beat_error    (coh_fill_error),
          .beat_data     (coh_fill_data),
          .take_full     (take_full),
          .park          (coh_repl_park_valid && coh_repl_park_mshr == index),
          .park_ptr      (coh_repl_park_ptr),
          .drop          (dp_mpf_drop && dp_mpf_drop_idx == index),
          .rrb_release   (rrb_repl_rel_valid && rrb_repl_rel_mshr == index),
          .withdraw_grant(withdraw_grant[e]),
          .done          (dp_mpf_done && dp_fill_mshr == index),
          .used          (dp_fill_used_valid && dp_fill_used_mshr == index),
          .err_grant     (err_grant[e]),
          .compack_accept(ck_accept && ck_idx_q == index),
          .busy          (entry_busy[e]),
          .open          (entry_open[e]),
          .line          (entry_line[e*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]),
          .read_unique   (entry_unique[e]),
          .prefetch      (entry_prefetch[e]),
          .kept          (entry_kept[e]),
          .has_store     (entry_has_store[e]),
          .store_ssn     (entry_store_ssn[e*GRF_SSN_W+:GRF_SSN_W]),
          .grant         (entry_grant[e*2+:2]),
          .data          (entry_data[e*GRF_LINE_W+:GRF_LINE_W]),
          .want_req      (entry_want_req[e]),
          .want_offer    (entry_want_offer[e]),
          .arrived       (entry_arrived[e*GRF_BEATS+:GRF_BEATS]),
          .park_spent    (entry_park_spent[e]),
          .want_withdraw (entry_want_withdraw[e]),
          .want_err      (entry_want_err[e]),
          .want_compack  (entry_want_compack[e]),
          .ack_frees     (entry_ack_frees[e])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Write-back buffer
  // --------------------------------------------------------------------------

  wire wb_cand_valid;
  wire [GRF_WBT_IDX_W-1:0] wb_cand_idx;
  wire [GRF_LINE_ADDR_W-1:0] wb_cand_line;
  reg wb_cand_take;
  wire wb_req_accept = mshr_req_valid && coh_req_ready && (mshr_req_opcode == GRF_REQ_WRITEBACK);
  wire wb_req_hold;
  wire wb_req_withdraw;

  grf_mshr_wbb u_wbb (
      .clk           (clk),
      .rst_n         (rst_n),
      .vic_valid     (dp_vic_valid),
      .vic_line      (dp_vic_line),
      .vic_data      (dp_vic_data),
      .wbb_free      (mshr_wbb_free),
      .req_line      (dp_mreq_line),
      .port_hazard   (wb_hazard),
      .wbq_valid_m1  (dp_wbq_valid_m1),
      .wbq_line_m1   (dp_wbq_line_m1),
      .wbq_hit       (mshr_wbq_hit),
      .wbq_queued    (mshr_wbq_queued),
      .wbq_data      (mshr_wbq_data),
      .wbq_cancel_m2 (dp_wbq_cancel_m2),
      .cand_valid    (wb_cand_valid),
      .cand_idx      (wb_cand_idx),
      .cand_line     (wb_cand_line),
      .cand_take     (wb_cand_take),
      .req_accept    (wb_req_accept),
      .req_accept_idx(mshr_req_txn[GRF_WBT_IDX_W-1:0]),
      .req_hold      (wb_req_hold),
      .req_withdraw  (wb_req_withdraw),
      .wbdat_valid   (mshr_wbdat_valid),
      .wbdat_txn     (mshr_wbdat_txn),
      .wbdat_beat    (mshr_wbdat_beat),
      .wbdat_data    (mshr_wbdat_data),
      .wbdat_ready   (coh_wbdat_ready),
      .wback_valid   (coh_wback_valid),
      .wback_txn     (coh_wback_txn)
  );

  // --------------------------------------------------------------------------
  // REQ flits
  // --------------------------------------------------------------------------

  // Reads and WriteBacks alternate when both wait. A WriteBack flit that a
  // snoop has found unsent is held off the port for a cycle, and the
  // snoop's cancel empties the register a cycle later. Both come from flops,
  // so no credit or snoop compare reaches the register enables.
  reg [GRF_MSHR_IDX_W-1:0] req_rr_q;
  reg req_wb_first_q;
  reg req_full_q;
  wire [GRF_MSHR_IDX_W:0] req_pick = rr_pick(entry_want_req, req_rr_q);
  wire req_load = !req_full_q || (coh_req_ready && !wb_req_hold) || wb_req_withdraw;
  wire req_read_wins = req_pick[GRF_MSHR_IDX_W] && (!wb_cand_valid || !req_wb_first_q);

  assign mshr_req_valid = req_full_q && !wb_req_hold;

  always @(*) begin
    req_issue    = {GRF_MSHR_ENTRIES{1'b0}};
    wb_cand_take = 1'b0;
    if (req_load) begin
      if (req_read_wins) begin
        req_issue[req_pick[GRF_MSHR_IDX_W-1:0]] = 1'b1;
      end else if (wb_cand_valid) begin
        wb_cand_take = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_full_q      <= 1'b0;
      mshr_req_opcode <= GRF_REQ_RD_SHARED;
      mshr_req_txn    <= {GRF_TXN_W{1'b0}};
      mshr_req_line   <= {GRF_LINE_ADDR_W{1'b0}};
      req_rr_q        <= {GRF_MSHR_IDX_W{1'b0}};
      req_wb_first_q  <= 1'b0;
    end else if (req_load) begin
      req_full_q <= (|req_issue) || wb_cand_take;
      if (|req_issue) begin
        mshr_req_opcode <= entry_unique[req_pick[GRF_MSHR_IDX_W-1:0]] ?
            GRF_REQ_RD_UNIQUE : GRF_REQ_RD_SHARED;
        mshr_req_txn <= {{(GRF_TXN_W - GRF_MSHR_IDX_W) {1'b0}}, req_pick[GRF_MSHR_IDX_W-1:0]};
        mshr_req_line <= entry_line[req_pick[GRF_MSHR_IDX_W-1:0]*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W];
        req_rr_q <= next_index(req_pick[GRF_MSHR_IDX_W-1:0]);
        req_wb_first_q <= 1'b1;
      end else if (wb_cand_take) begin
        mshr_req_opcode <= GRF_REQ_WRITEBACK;
        mshr_req_txn <= {1'b1, {(GRF_TXN_W - 1 - GRF_WBT_IDX_W) {1'b0}}, wb_cand_idx};
        mshr_req_line <= wb_cand_line;
        req_wb_first_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fill age
  // --------------------------------------------------------------------------

  // Fills are ordered by the arrival of their first beat, and that order
  // picks both the fill offer and the CompAck. Beats arrive one a cycle, so
  // at most one fill starts in a cycle. A row keeps stale bits for fills that
  // have since left, which the masks below ignore, and a fill that starts
  // again clears its column.
  wire [GRF_MSHR_ENTRIES-1:0] started;
  wire [GRF_MSHR_ENTRIES-1:0] complete;
  reg [GRF_MSHR_ENTRIES-1:0] started_q;
  wire [GRF_MSHR_ENTRIES-1:0] newly_started = started & ~started_q;
  wire [GRF_MSHR_ENTRIES*GRF_MSHR_ENTRIES-1:0] ahead;

  generate
    for (e = 0; e < GRF_MSHR_ENTRIES; e = e + 1) begin : g_age
      reg [GRF_MSHR_ENTRIES-1:0] ahead_q;

      assign started[e] = entry_busy[e] && |entry_arrived[e*GRF_BEATS+:GRF_BEATS];
      assign complete[e] = entry_busy[e] && entry_arrived[e*GRF_BEATS+:GRF_BEATS] == ALL_BEATS;
      assign ahead[e*GRF_MSHR_ENTRIES+:GRF_MSHR_ENTRIES] = ahead_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ahead_q <= {GRF_MSHR_ENTRIES{1'b0}};
        end else if (newly_started[e]) begin
          ahead_q <= started_q;
        end else begin
          ahead_q <= ahead_q & ~newly_started;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= {GRF_MSHR_ENTRIES{1'b0}};
    end else begin
      started_q <= started;
    end
  end

  // Oldest fill in a mask of started fills, which has no other of the mask
  // ahead of it
  function [GRF_MSHR_IDX_W:0] age_pick;
    input [GRF_MSHR_ENTRIES-1:0] mask;
    input [GRF_MSHR_ENTRIES*GRF_MSHR_ENTRIES-1:0] order;
    integer k;
    reg [GRF_MSHR_ENTRIES-1:0] ahead_mask;
    begin
      age_pick = {(GRF_MSHR_IDX_W + 1) {1'b0}};
      for (k = GRF_MSHR_ENTRIES - 1; k >= 0; k = k - 1) begin
        ahead_mask = order[k*GRF_MSHR_ENTRIES+:GRF_MSHR_ENTRIES] & mask;
        if (mask[k] && ahead_mask == {GRF_MSHR_ENTRIES{1'b0}}) begin
          age_pick = {1'b1, k[GRF_MSHR_IDX_W-1:0]};
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Fill passes for the maintenance pipe
  // --------------------------------------------------------------------------

  // The offer carries every beat that has arrived. The pipe takes only an
  // offer with beats it has not written and no pass of that MSHR in flight,
  // and a pass it abandons is simply taken again later.
  //
  // A fill with every beat in is offered oldest first and stays on offer
  // until the pipe takes it, so that the pass the pipe grants after refusing
  // others goes to the oldest. A fill whose pass was taken is left out for the
  // three cycles that pass spends in m1 to m3.
  //
  // Fills with one beat are offered in turn only while no complete fill
  // waits. An offer that is not taken stays for OFFER_HOLD more cycles
  // before the next MSHR is offered. The pipe starts nothing for up to three
  // cycles after a fill pass or an AMO, and an offer that moved on every
  // cycle could meet those gaps on every round.
  reg [GRF_MSHR_IDX_W-1:0] mpf_rr_q;
  reg [HOLD_W-1:0] mpf_hold_q;
  reg [GRF_MSHR_ENTRIES-1:0] taken_now;
  reg [GRF_MSHR_ENTRIES-1:0] taken_1_q;
  reg [GRF_MSHR_ENTRIES-1:0] taken_2_q;

  always @(*) begin
    taken_now = {GRF_MSHR_ENTRIES{1'b0}};
    if (mpf_taken) begin
      taken_now[mpf_idx_q] = 1'b1;
    end
  end

  wire [GRF_MSHR_ENTRIES-1:0] pass_busy = taken_now | taken_1_q | taken_2_q;
  wire [GRF_MSHR_ENTRIES-1:0] full_waiting = entry_want_offer & complete & ~pass_busy;
  wire [GRF_MSHR_IDX_W:0] full_pick = age_pick(full_waiting, ahead);
  wire [GRF_MSHR_IDX_W:0] part_pick = rr_pick(entry_want_offer & ~complete, mpf_rr_q);
  wire [GRF_MSHR_IDX_W-1:0] part_pick_idx = part_pick[GRF_MSHR_IDX_W-1:0];
  wire mpf_keep = mshr_mpf_valid && !dp_mpf_ready && (mpf_hold_q != OFFER_HOLD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpf_valid_q  <= 1'b0;
      mpf_idx_q    <= {GRF_MSHR_IDX_W{1'b0}};
      mpf_rr_q     <= {GRF_MSHR_IDX_W{1'b0}};
      mpf_hold_q   <= {HOLD_W{1'b0}};
      taken_1_q    <= {GRF_MSHR_ENTRIES{1'b0}};
      taken_2_q    <= {GRF_MSHR_ENTRIES{1'b0}};
      fill_ready_q <= 1'b0;
    end else begin
      fill_ready_q <= 1'b1;
      taken_1_q    <= taken_now;
      taken_2_q    <= taken_1_q;
      if (full_pick[GRF_MSHR_IDX_W]) begin
        mpf_hold_q  <= {HOLD_W{1'b0}};
        mpf_valid_q <= 1'b1;
        mpf_idx_q   <= full_pick[GRF_MSHR_IDX_W-1:0];
      end else if (mpf_keep) begin
        mpf_hold_q <= mpf_hold_q + 1'b1;
      end else begin
        mpf_hold_q  <= {HOLD_W{1'b0}};
        mpf_valid_q <= part_pick[GRF_MSHR_IDX_W];
        if (part_pick[GRF_MSHR_IDX_W]) begin
          mpf_idx_q <= part_pick_idx;
          mpf_rr_q  <= next_index(part_pick_idx);
        end
      end
    end
  end

  assign mshr_fill_ready    = fill_ready_q;
  assign mshr_mpf_valid     = mpf_valid_q && entry_want_offer[mpf_idx_q];
  assign mshr_mpf_idx       = mpf_idx_q;
  assign mshr_mpf_line      = entry_line[mpf_idx_q*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W];
  assign mshr_mpf_beat_mask = entry_arrived[mpf_idx_q*GRF_BEATS+:GRF_BEATS];
  assign mshr_mpf_data      = entry_data[mpf_idx_q*GRF_LINE_W+:GRF_LINE_W];
  assign mshr_mpf_grant     = entry_grant[mpf_idx_q*2+:2];
  assign mshr_mpf_prefetch  = entry_prefetch[mpf_idx_q];

  // --------------------------------------------------------------------------
  // CompAck
  // --------------------------------------------------------------------------

  // Every fill that waits for its CompAck has started, so the oldest goes
  // first.
  reg [GRF_MSHR_ENTRIES-1:0] ck_held;
  wire ck_load = !ck_valid_q || coh_compack_ready;

  always @(*) begin
    ck_held = {GRF_MSHR_ENTRIES{1'b0}};
    if (ck_valid_q) begin
      ck_held[ck_idx_q] = 1'b1;
    end
  end

  wire [GRF_MSHR_IDX_W:0] ck_pick = age_pick(entry_want_compack & ~ck_held, ahead);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_valid_q      <= 1'b0;
      ck_idx_q        <= {GRF_MSHR_IDX_W{1'b0}};
      mshr_free_valid <= 1'b0;
    end else begin
      mshr_free_valid <= ck_accept && entry_ack_frees[ck_idx_q];
      if (ck_load) begin
        ck_valid_q <= ck_pick[GRF_MSHR_IDX_W];
        if (ck_pick[GRF_MSHR_IDX_W]) begin
          ck_idx_q <= ck_pick[GRF_MSHR_IDX_W-1:0];
        end
      end
    end
  end

  assign mshr_compack_valid = ck_valid_q;
  assign mshr_compack_txn   = {{(GRF_TXN_W - GRF_MSHR_IDX_W) {1'b0}}, ck_idx_q};

  // --------------------------------------------------------------------------
  // Error broadcast and parking withdrawal
  // --------------------------------------------------------------------------

  wire [GRF_MSHR_IDX_W:0] err_pick = rr_pick(entry_want_err, {GRF_MSHR_IDX_W{1'b0}});
  wire [GRF_MSHR_IDX_W:0] wd_pick = rr_pick(entry_want_withdraw, {GRF_MSHR_IDX_W{1'b0}});

  always @(*) begin
    err_grant      = {GRF_MSHR_ENTRIES{1'b0}};
    withdraw_grant = {GRF_MSHR_ENTRIES{1'b0}};
    if (err_pick[GRF_MSHR_IDX_W]) begin
      err_grant[err_pick[GRF_MSHR_IDX_W-1:0]] = 1'b1;
    end
    if (wd_pick[GRF_MSHR_IDX_W]) begin
      withdraw_grant[wd_pick[GRF_MSHR_IDX_W-1:0]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_err_valid         <= 1'b0;
      mshr_err_idx           <= {GRF_MSHR_IDX_W{1'b0}};
      mshr_err_line          <= {GRF_LINE_ADDR_W{1'b0}};
      mshr_repl_withdraw     <= 1'b0;
      mshr_repl_withdraw_idx <= {GRF_MSHR_IDX_W{1'b0}};
    end else begin
      mshr_err_valid     <= err_pick[GRF_MSHR_IDX_W];
      mshr_repl_withdraw <= wd_pick[GRF_MSHR_IDX_W];
      if (err_pick[GRF_MSHR_IDX_W]) begin
        mshr_err_idx  <= err_pick[GRF_MSHR_IDX_W-1:0];
        mshr_err_line <= entry_line[err_pick[GRF_MSHR_IDX_W-1:0]*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W];
      end
      if (wd_pick[GRF_MSHR_IDX_W]) begin
        mshr_repl_withdraw_idx <= wd_pick[GRF_MSHR_IDX_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Queries and status
  // --------------------------------------------------------------------------

  assign mshr_q_kept       = entry_kept[coh_mshr_q_idx];
  assign mshr_q_has_store  = entry_has_store[coh_mshr_q_idx];
  assign mshr_q_store_ssn  = entry_store_ssn[coh_mshr_q_idx*GRF_SSN_W+:GRF_SSN_W];
  assign mshr_q_park_spent = entry_park_spent[coh_mshr_q_idx];

  reg [COUNT_W-1:0] busy_count;
  integer i;

  always @(*) begin
    busy_count = {COUNT_W{1'b0}};
    for (i = 0; i < GRF_MSHR_ENTRIES; i = i + 1) begin
      busy_count = busy_count + {{(COUNT_W - 1) {1'b0}}, entry_busy[i]};
    end
  end

  assign mshr_busy_count = busy_count;

endmodule
