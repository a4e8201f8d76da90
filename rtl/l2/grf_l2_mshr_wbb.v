// ============================================================================
// grf_l2_mshr_wbb.v : L2 write-back buffer and address tracker
// ============================================================================

module grf_l2_mshr_wbb (
    clk,
    rst_n,
    claim,
    claim_keep,
    claim_line,
    claim_tracker,
    d2_write,
    d2_data,
    t1_valid,
    t1_line,
    t2_hit,
    t2_queued,
    t2_data,
    t2_cancel,
    room,
    cand_valid,
    cand_txn,
    cand_line,
    cand_load,
    req_taken,
    req_taken_tracker,
    req_hold,
    req_withdraw,
    wbdat_valid,
    wbdat_txn,
    wbdat_beat,
    wbdat_data,
    wbdat_ready,
    wback_valid,
    wback_txn,
    tracker_busy,
    tracker_line,
    tracker_freed
);

  `include "grf_params.vh"
  `include "grf_l2_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_defs.vh"

  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer LINE_W = GRF_LINE_W;
  localparam integer BEAT_W = GRF_BEAT_W;
  localparam integer SLOTS = GRF_L2_WBB_ENTRIES;
  localparam integer SLOT_W = GRF_L2_WBB_IDX_W;
  localparam integer WBT = GRF_L2_WBT_ENTRIES;
  localparam integer WBT_W = GRF_L2_WBT_IDX_W;
  localparam integer FIFO_CNT_W = SLOT_W + 1;
  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS[SLOT_W-1:0] - 1'b1;

  // Tracker states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] WB_FREE = 3'd0;
  localparam [STATE_W-1:0] WB_FILL = 3'd1;  // claimed, line on its way from the array
  localparam [STATE_W-1:0] WB_QUEUED = 3'd2;  // WriteBack not yet sent
  localparam [STATE_W-1:0] WB_LOADED = 3'd3;  // REQ in the REQ flop, no credit yet
  localparam [STATE_W-1:0] WB_SENT = 3'd4;  // REQ sent, beats still to go
  localparam [STATE_W-1:0] WB_DONE = 3'd5;  // data freed, waits for WbAck

  input clk;
  input rst_n;

  // Victim claim in t2, and its line two cycles later
  input claim;
  input claim_keep;
  input [LW-1:0] claim_line;
  output reg [WBT_W-1:0] claim_tracker;
  input d2_write;
  input [LINE_W-1:0] d2_data;

  // Snoop checks
  input t1_valid;
  input [LW-1:0] t1_line;
  output reg t2_hit;
  output reg t2_queued;
  output [LINE_W-1:0] t2_data;
  input t2_cancel;
  output reg room;

  // WriteBack REQ
  output cand_valid;
  output [GRF_TXN_W-1:0] cand_txn;
  output [LW-1:0] cand_line;
  input cand_load;
  input req_taken;
  input [WBT_W-1:0] req_taken_tracker;
  output req_hold;
  output req_withdraw;

  // Beats and WbAck
  output reg wbdat_valid;
  output [GRF_TXN_W-1:0] wbdat_txn;
  output reg wbdat_beat;
  output reg [BEAT_W-1:0] wbdat_data;
  input wbdat_ready;
  input wback_valid;
  input [GRF_TXN_W-1:0] wback_txn;

  // Trackers, for the reads that wait on them
  output [WBT-1:0] tracker_busy;
  output [WBT*LW-1:0] tracker_line;
  output [WBT-1:0] tracker_freed;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  reg [STATE_W-1:0] state[0:WBT-1];
  reg [LW-1:0] line[0:WBT-1];
  reg [SLOT_W-1:0] slot[0:WBT-1];
  reg [WBT-1:0] acked;
  reg [SLOTS-1:0] slot_busy;
  reg [LINE_W-1:0] slot_data[0:SLOTS-1];

  // Claims on their way to d2
  reg d1_claim;
  reg d1_keep;
  reg [WBT_W-1:0] d1_tracker;
  reg [SLOT_W-1:0] d1_slot;
  reg d2_claim;
  reg d2_keep;
  reg [WBT_W-1:0] d2_tracker;
  reg [SLOT_W-1:0] d2_slot;

  // Snoop hit of t2
  reg [WBT-1:0] t2_match;
  reg t2_bypass;
  reg [LINE_W-1:0] t2_line_data;
  reg t2_hold;
  reg t3_withdraw;

  // Beat queue in REQ order
  reg [WBT_W-1:0] fifo_tracker[0:SLOTS-1];
  reg [SLOT_W-1:0] fifo_head;
  reg [SLOT_W-1:0] fifo_tail;
  reg [FIFO_CNT_W-1:0] fifo_count;
  reg [WBT_W-1:0] wbdat_tracker;

  integer entry;
  wire [WBT_W-1:0] cand_tracker;

  function [GRF_TXN_W-1:0] writeback_txn;
    input [WBT_W-1:0] number;
    begin
      writeback_txn              = {GRF_TXN_W{1'b0}};
      writeback_txn[WBT_W-1:0]   = number;
      writeback_txn[GRF_TXN_W-1] = 1'b1;
    end
  endfunction

  function [SLOT_W-1:0] next_slot;
    input [SLOT_W-1:0] value;
    begin
      next_slot = (value == LAST_SLOT) ? {SLOT_W{1'b0}} : value + 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Lowest free tracker and slot
  // --------------------------------------------------------------------------

  reg [WBT-1:0] busy;
  reg [SLOT_W-1:0] claim_slot;

  always @(*) begin
    claim_tracker = {WBT_W{1'b0}};
    claim_slot    = {SLOT_W{1'b0}};
    for (entry = WBT - 1; entry >= 0; entry = entry - 1) begin
      busy[entry] = (state[entry] != WB_FREE);
      if (!busy[entry]) claim_tracker = entry[WBT_W-1:0];
    end
    for (entry = SLOTS - 1; entry >= 0; entry = entry - 1) begin
      if (!slot_busy[entry]) claim_slot = entry[SLOT_W-1:0];
    end
  end

  wire take_claim = claim && claim_keep;

  // --------------------------------------------------------------------------
  // Snoop checks of t1 and t2
  // --------------------------------------------------------------------------

  reg [WBT-1:0] t1_match;
  reg [WBT-1:0] queued;
  reg [WBT-1:0] in_req;
  reg [WBT-1:0] in_d1;
  reg [WBT-1:0] in_d2;
  reg [WBT-1:0] loading;
  reg [WBT-1:0] taking;
  reg [SLOTS-1:0] t1_slot_hit;
  reg [LINE_W-1:0] t1_slot_data;
  integer index;

  always @(*) begin
    for (entry = 0; entry < WBT; entry = entry + 1) begin
      t1_match[entry] = t1_valid && busy[entry] && (line[entry] == t1_line);
      in_req[entry]   = state[entry] == WB_LOADED;
      queued[entry]   = (state[entry] == WB_FILL) || (state[entry] == WB_QUEUED) || in_req[entry];
      in_d1[entry]    = d1_claim && d1_keep && (d1_tracker == entry[WBT_W-1:0]);
      in_d2[entry]    = d2_claim && d2_keep && (d2_tracker == entry[WBT_W-1:0]);
      loading[entry]  = cand_load && (cand_tracker == entry[WBT_W-1:0]);
      taking[entry]   = req_taken && (req_taken_tracker == entry[WBT_W-1:0]);
    end
    t1_slot_data = {LINE_W{1'b0}};
    for (index = 0; index < SLOTS; index = index + 1) begin
      t1_slot_hit[index] = 1'b0;
      for (entry = 0; entry < WBT; entry = entry + 1) begin
        if (t1_match[entry] && queued[entry] && slot[entry] == index[SLOT_W-1:0]) begin
          t1_slot_hit[index] = 1'b1;
        end
      end
      if (t1_slot_hit[index]) t1_slot_data = t1_slot_data | slot_data[index];
    end
  end

  // A WriteBack counts as sent from the cycle its REQ flit is taken. A flit
  // in the REQ flop, or loaded into it in t1, that is not taken in t1 is
  // held back in t2, so that a cancel in t2 can withdraw it. The line data
  // does not wait for the credit.
  wire t1_unsent = |(t1_match & queued);
  wire t1_queued = |(t1_match & queued & ~taking);
  wire t1_hold = |(t1_match & (in_req | loading) & ~taking);
  wire [WBT-1:0] cancel_hit = t2_match & {WBT{t2_cancel}};

  // A claimed line reaches its slot in d2. A snoop whose t1 meets that cycle
  // takes the line from d2, and one whose t1 is a cycle earlier takes it from
  // d2 in its t2.
  wire t1_from_d2 = |(t1_match & in_d2);
  wire t1_from_d1 = |(t1_match & in_d1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_match    <= {WBT{1'b0}};
      t2_hit      <= 1'b0;
      t2_queued   <= 1'b0;
      t2_bypass   <= 1'b0;
      t2_hold     <= 1'b0;
      t3_withdraw <= 1'b0;
    end else begin
      t2_match    <= t1_match;
      t2_hit      <= |t1_match;
      t2_queued   <= t1_queued;
      t2_bypass   <= t1_unsent && t1_from_d1;
      t2_hold     <= t1_hold;
      t3_withdraw <= t2_hold && (|(cancel_hit & in_req));
    end
  end

  always @(posedge clk) begin
    if (t1_unsent) t2_line_data <= t1_from_d2 ? d2_data : t1_slot_data;
  end

  assign t2_data      = t2_bypass ? d2_data : t2_line_data;
  assign req_hold     = t2_hold || t3_withdraw;
  assign req_withdraw = t3_withdraw;

  // --------------------------------------------------------------------------
  // WriteBack candidate
  // --------------------------------------------------------------------------

  // A WriteBack whose line a snoop is checking in t2 stays queued, so that
  // the snoop can still cancel it.
  reg [WBT-1:0] queued_free;

  always @(*) begin
    for (entry = 0; entry < WBT; entry = entry + 1) begin
      queued_free[entry] = (state[entry] == WB_QUEUED) && !t2_match[entry];
    end
  end

  grf_l2_mshr_pick #(
      .N(WBT),
      .W(WBT_W)
  ) u_cand_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(queued_free),
      .advance(cand_load),
      .found  (cand_valid),
      .index  (cand_tracker)
  );

  assign cand_line = line[cand_tracker];
  assign cand_txn  = writeback_txn(cand_tracker);

  // --------------------------------------------------------------------------
  // Beats
  // --------------------------------------------------------------------------

  reg wbdat_beat_next;
  wire fifo_push = req_taken;
  wire beat_load = (!wbdat_valid || wbdat_ready) && (fifo_count != {FIFO_CNT_W{1'b0}});
  wire fifo_pop = beat_load && wbdat_beat_next;
  wire beat_taken = wbdat_valid && wbdat_ready;
  wire last_beat_taken = beat_taken && wbdat_beat;
  wire [WBT_W-1:0] head_tracker = fifo_tracker[fifo_head];
  wire [LINE_W-1:0] head_data = slot_data[slot[head_tracker]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_head       <= {SLOT_W{1'b0}};
      fifo_tail       <= {SLOT_W{1'b0}};
      fifo_count      <= {FIFO_CNT_W{1'b0}};
      wbdat_valid     <= 1'b0;
      wbdat_beat      <= 1'b0;
      wbdat_beat_next <= 1'b0;
      wbdat_tracker   <= {WBT_W{1'b0}};
      for (entry = 0; entry < SLOTS; entry = entry + 1) begin
        fifo_tracker[entry] <= {WBT_W{1'b0}};
      end
    end else begin
      if (fifo_push) begin
        fifo_tracker[fifo_tail] <= req_taken_tracker;
        fifo_tail               <= next_slot(fifo_tail);
      end
      if (fifo_pop) fifo_head <= next_slot(fifo_head);
      fifo_count <= fifo_count + {{SLOT_W{1'b0}}, fifo_push} - {{SLOT_W{1'b0}}, fifo_pop};

      if (beat_load) begin
        wbdat_valid     <= 1'b1;
        wbdat_beat      <= wbdat_beat_next;
        wbdat_tracker   <= head_tracker;
        wbdat_beat_next <= !wbdat_beat_next;
      end else if (beat_taken) begin
        wbdat_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_load) wbdat_data <= head_data[wbdat_beat_next*BEAT_W+:BEAT_W];
  end

  assign wbdat_txn = writeback_txn(wbdat_tracker);

  // --------------------------------------------------------------------------
  // Trackers and slots
  // --------------------------------------------------------------------------

  wire [WBT_W-1:0] wback_tracker = wback_txn[WBT_W-1:0];
  wire unused_txn = |wback_txn[GRF_TXN_W-1:WBT_W];
  reg [WBT-1:0] freed;
  reg [WBT-1:0] busy_next;
  reg [SLOTS-1:0] slot_busy_next;

  always @(*) begin
    slot_busy_next = slot_busy;
    for (entry = 0; entry < WBT; entry = entry + 1) begin
      freed[entry] = cancel_hit[entry] ||
                     (wback_valid && wback_tracker == entry[WBT_W-1:0] &&
                      (state[entry] == WB_DONE ||
                       (last_beat_taken && wbdat_tracker == entry[WBT_W-1:0]))) ||
                     (acked[entry] && last_beat_taken && wbdat_tracker == entry[WBT_W-1:0]);
      busy_next[entry] = (busy[entry] && !freed[entry]) ||
                         (take_claim && claim_tracker == entry[WBT_W-1:0]);
      if (cancel_hit[entry]) slot_busy_next[slot[entry]] = 1'b0;
    end
    if (last_beat_taken) slot_busy_next[slot[wbdat_tracker]] = 1'b0;
    if (take_claim) slot_busy_next[claim_slot] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < WBT; entry = entry + 1) begin
        state[entry] <= WB_FREE;
        line[entry]  <= {LW{1'b0}};
        slot[entry]  <= {SLOT_W{1'b0}};
      end
      acked      <= {WBT{1'b0}};
      slot_busy  <= {SLOTS{1'b0}};
      room       <= 1'b1;
      d1_claim   <= 1'b0;
      d1_keep    <= 1'b0;
      d1_tracker <= {WBT_W{1'b0}};
      d1_slot    <= {SLOT_W{1'b0}};
      d2_claim   <= 1'b0;
      d2_keep    <= 1'b0;
      d2_tracker <= {WBT_W{1'b0}};
      d2_slot    <= {SLOT_W{1'b0}};
    end else begin
      for (entry = 0; entry < WBT; entry = entry + 1) begin
        if (freed[entry]) begin
          state[entry] <= WB_FREE;
          acked[entry] <= 1'b0;
        end else if (take_claim && claim_tracker == entry[WBT_W-1:0]) begin
          state[entry] <= WB_FILL;
          line[entry]  <= claim_line;
          slot[entry]  <= claim_slot;
          acked[entry] <= 1'b0;
        end else begin
          if (d2_claim && d2_keep && d2_tracker == entry[WBT_W-1:0] && state[entry] == WB_FILL) begin
            state[entry] <= WB_QUEUED;
          end
          if (loading[entry]) state[entry] <= WB_LOADED;
          if (taking[entry]) state[entry] <= WB_SENT;
          if (last_beat_taken && wbdat_tracker == entry[WBT_W-1:0]) state[entry] <= WB_DONE;
          if (wback_valid && wback_tracker == entry[WBT_W-1:0]) acked[entry] <= 1'b1;
        end
      end
      slot_busy  <= slot_busy_next;
      room       <= (busy_next != {WBT{1'b1}}) && (slot_busy_next != {SLOTS{1'b1}});

      // The earliest snoop to find a claim meets it in d2, so a cancel
      // never reaches a claim in d1
      d1_claim   <= claim;
      d1_keep    <= take_claim;
      d1_tracker <= claim_tracker;
      d1_slot    <= claim_slot;
      d2_claim   <= d1_claim;
      d2_keep    <= d1_keep;
      d2_tracker <= d1_tracker;
      d2_slot    <= d1_slot;
    end
  end

  always @(posedge clk) begin
    if (d2_write && d2_claim && d2_keep) slot_data[d2_slot] <= d2_data;
  end

  // --------------------------------------------------------------------------
  // Outputs to the misses
  // --------------------------------------------------------------------------

  genvar tracker;

  generate
    for (tracker = 0; tracker < WBT; tracker = tracker + 1) begin : g_tracker
      assign tracker_line[tracker*LW+:LW] = line[tracker];
    end
  endgenerate

  assign tracker_busy  = busy;
  assign tracker_freed = freed;

endmodule
