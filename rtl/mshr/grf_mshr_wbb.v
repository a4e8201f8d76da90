// ============================================================================
// grf_mshr_wbb.v : write-back buffer and WriteBack tracker
// ============================================================================

module grf_mshr_wbb (
    clk,
    rst_n,
    vic_valid,
    vic_line,
    vic_data,
    wbb_free,
    req_line,
    port_hazard,
    wbq_valid_m1,
    wbq_line_m1,
    wbq_hit,
    wbq_queued,
    wbq_data,
    wbq_cancel_m2,
    cand_valid,
    cand_idx,
    cand_line,
    cand_take,
    req_accept,
    req_accept_idx,
    req_hold,
    req_withdraw,
    wbdat_valid,
    wbdat_txn,
    wbdat_beat,
    wbdat_data,
    wbdat_ready,
    wback_valid,
    wback_txn
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PORTS = 4;
  localparam integer STATE_W = 3;
  localparam integer FIFO_CNT_W = GRF_WBB_IDX_W + 1;
  localparam [GRF_WBB_IDX_W-1:0] LAST_SLOT = GRF_WBB_ENTRIES[GRF_WBB_IDX_W-1:0] - 1'b1;
  localparam [GRF_WBT_IDX_W-1:0] LAST_TRACKER = GRF_WBT_ENTRIES[GRF_WBT_IDX_W-1:0] - 1'b1;

  localparam [STATE_W-1:0] WB_FREE = 3'd0;
  localparam [STATE_W-1:0] WB_QUEUED = 3'd1;  // WriteBack not yet sent
  localparam [STATE_W-1:0] WB_LOADED = 3'd2;  // REQ in the output register, no credit yet
  localparam [STATE_W-1:0] WB_SENT = 3'd3;  // REQ sent, beats going out
  localparam [STATE_W-1:0] WB_TRACKED = 3'd4;  // data freed, waits for WbAck

  input clk;
  input rst_n;
  input vic_valid;
  input [GRF_LINE_ADDR_W-1:0] vic_line;
  input [GRF_LINE_W-1:0] vic_data;
  output wbb_free;
  input [PORTS*GRF_LINE_ADDR_W-1:0] req_line;
  output reg [PORTS-1:0] port_hazard;
  input wbq_valid_m1;
  input [GRF_LINE_ADDR_W-1:0] wbq_line_m1;
  output wbq_hit;
  output wbq_queued;
  output [GRF_LINE_W-1:0] wbq_data;
  input wbq_cancel_m2;
  output reg cand_valid;
  output reg [GRF_WBT_IDX_W-1:0] cand_idx;
  output [GRF_LINE_ADDR_W-1:0] cand_line;
  input cand_take;
  input req_accept;
  input [GRF_WBT_IDX_W-1:0] req_accept_idx;
  output req_hold;
  output req_withdraw;
  output wbdat_valid;
  output [GRF_TXN_W-1:0] wbdat_txn;
  output wbdat_beat;
  output [GRF_BEAT_W-1:0] wbdat_data;
  input wbdat_ready;
  input wback_valid;
  input [GRF_TXN_W-1:0] wback_txn;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  reg [                  STATE_W-1:0] state_q      [0:GRF_WBT_ENTRIES-1];
  reg [          GRF_LINE_ADDR_W-1:0] line_q       [0:GRF_WBT_ENTRIES-1];
  reg [            GRF_WBB_IDX_W-1:0] slot_q       [0:GRF_WBT_ENTRIES-1];
  reg                                 acked_q      [0:GRF_WBT_ENTRIES-1];
  reg [          GRF_WBB_ENTRIES-1:0] data_busy_q;
  reg [               GRF_LINE_W-1:0] data_q       [0:GRF_WBB_ENTRIES-1];
  reg                                 m2_valid_q;
  reg [          GRF_LINE_ADDR_W-1:0] m2_line_q;
  reg                                 hold_q;
  reg                                 withdraw_q;
  reg [            GRF_WBT_IDX_W-1:0] rr_q;

  // beats queue, in REQ order
  reg [            GRF_WBT_IDX_W-1:0] fifo_q       [0:GRF_WBB_ENTRIES-1];
  reg [            GRF_WBB_IDX_W-1:0] fifo_slot_q  [0:GRF_WBB_ENTRIES-1];
  reg [GRF_WBB_ENTRIES*GRF_BEATS-1:0] beat_sel_q;
  reg [            GRF_WBB_IDX_W-1:0] fifo_head_q;
  reg [            GRF_WBB_IDX_W-1:0] fifo_tail_q;
  reg [               FIFO_CNT_W-1:0] fifo_count_q;
  reg                                 beat_q;

  integer i, p, k, b;

  function [GRF_WBB_IDX_W-1:0] next_slot;
    input [GRF_WBB_IDX_W-1:0] slot;
    begin
      next_slot = (slot == LAST_SLOT) ? {GRF_WBB_IDX_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Free slots
  // --------------------------------------------------------------------------

  reg                     tracker_found;
  reg [GRF_WBT_IDX_W-1:0] tracker_pick;
  reg [  GRF_WBT_IDX_W:0] tracker_free;
  reg                     slot_found;
  reg [GRF_WBB_IDX_W-1:0] slot_pick;
  reg [  GRF_WBB_IDX_W:0] slot_free;

  always @(*) begin
    tracker_found = 1'b0;
    tracker_pick  = {GRF_WBT_IDX_W{1'b0}};
    tracker_free  = {(GRF_WBT_IDX_W + 1) {1'b0}};
    for (i = GRF_WBT_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (state_q[i] == WB_FREE) begin
        tracker_found = 1'b1;
        tracker_pick  = i[GRF_WBT_IDX_W-1:0];
        tracker_free  = tracker_free + 1'b1;
      end
    end
    slot_found = 1'b0;
    slot_pick  = {GRF_WBB_IDX_W{1'b0}};
    slot_free  = {(GRF_WBB_IDX_W + 1) {1'b0}};
    for (i = GRF_WBB_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!data_busy_q[i]) begin
        slot_found = 1'b1;
        slot_pick  = i[GRF_WBB_IDX_W-1:0];
        slot_free  = slot_free + 1'b1;
      end
    end
  end

  // The pipe checks for room in m2 while the victim of the pass ahead of it
  // may be arriving from m3, so that victim is counted as already placed.
  assign wbb_free = (tracker_free > {{GRF_WBT_IDX_W{1'b0}}, vic_valid}) &&
                    (slot_free > {{GRF_WBB_IDX_W{1'b0}}, vic_valid});

  // --------------------------------------------------------------------------
  // Line checks
  // --------------------------------------------------------------------------

  // Each buffer slot takes the line of its unsent owner from registers, so
  // that the snoop line meets one compare a slot before it selects data.
  // Unsent entries (QUEUED or LOADED) own distinct slots and hold distinct
  // lines.
  reg [GRF_WBT_ENTRIES-1:0] tracker_busy;
  reg [GRF_WBT_ENTRIES-1:0] tracker_loaded;
  reg [GRF_WBT_ENTRIES-1:0] tracker_unsent;
  reg [GRF_WBT_ENTRIES-1:0] snoop_match;
  reg [GRF_WBB_ENTRIES-1:0] slot_queued;
  reg [GRF_LINE_ADDR_W-1:0] slot_line      [0:GRF_WBB_ENTRIES-1];
  reg [GRF_WBB_ENTRIES-1:0] hit_slot;
  reg [     GRF_LINE_W-1:0] hit_data;
  reg [GRF_WBT_ENTRIES-1:0] cancel_hit;

  always @(*) begin
    for (k = 0; k < GRF_WBB_ENTRIES; k = k + 1) begin
      slot_queued[k] = 1'b0;
      slot_line[k]   = {GRF_LINE_ADDR_W{1'b0}};
    end
    for (i = 0; i < GRF_WBT_ENTRIES; i = i + 1) begin
      tracker_busy[i]   = state_q[i] != WB_FREE;
      tracker_loaded[i] = state_q[i] == WB_LOADED;
      tracker_unsent[i] = state_q[i] == WB_QUEUED || tracker_loaded[i];
      snoop_match[i]    = line_q[i] == wbq_line_m1;
      for (k = 0; k < GRF_WBB_ENTRIES; k = k + 1) begin
        if (tracker_unsent[i] && slot_q[i] == k[GRF_WBB_IDX_W-1:0]) begin
          slot_queued[k] = 1'b1;
          slot_line[k]   = slot_line[k] | line_q[i];
        end
      end
      cancel_hit[i] = wbq_cancel_m2 && m2_valid_q && tracker_unsent[i] && (line_q[i] == m2_line_q);
    end
    hit_data = {GRF_LINE_W{1'b0}};
    for (k = 0; k < GRF_WBB_ENTRIES; k = k + 1) begin
      hit_slot[k] = slot_queued[k] && (slot_line[k] == wbq_line_m1);
      if (hit_slot[k]) begin
        hit_data = hit_data | data_q[k];
      end
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      port_hazard[p] = vic_valid && (vic_line == req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]);
      for (i = 0; i < GRF_WBT_ENTRIES; i = i + 1) begin
        if (state_q[i] != WB_FREE &&
            line_q[i] == req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]) begin
          port_hazard[p] = 1'b1;
        end
      end
    end
  end

  // A WriteBack counts as sent from the cycle its REQ flit is accepted. The
  // flit of a LOADED entry that is not accepted in the check cycle is held
  // back in m2, so that the snoop's cancel can withdraw it. The data select
  // does not wait for the credit.
  wire loaded_hit = wbq_valid_m1 && (|(snoop_match & tracker_loaded));

  assign wbq_hit      = wbq_valid_m1 && (|(snoop_match & tracker_busy));
  assign wbq_queued   = wbq_valid_m1 && (|hit_slot) && !(loaded_hit && req_accept);
  assign wbq_data     = hit_data;
  assign req_hold     = hold_q || withdraw_q;
  assign req_withdraw = withdraw_q;

  // --------------------------------------------------------------------------
  // WriteBack request candidate
  // --------------------------------------------------------------------------

  // An entry under a snoop in m1 or m2 is held back, so that the snoop's
  // answer with data and its cancel find it still QUEUED.
  reg [GRF_WBT_ENTRIES-1:0] eligible;
  reg                       upper_found;
  reg [  GRF_WBT_IDX_W-1:0] upper;
  reg [  GRF_WBT_IDX_W-1:0] lower;

  always @(*) begin
    for (i = 0; i < GRF_WBT_ENTRIES; i = i + 1) begin
      eligible[i] = (state_q[i] == WB_QUEUED) &&
                    !(wbq_valid_m1 && snoop_match[i]) &&
                    !(m2_valid_q && line_q[i] == m2_line_q);
    end
    upper_found = 1'b0;
    upper       = {GRF_WBT_IDX_W{1'b0}};
    lower       = {GRF_WBT_IDX_W{1'b0}};
    for (k = GRF_WBT_ENTRIES - 1; k >= 0; k = k - 1) begin
      if (eligible[k] && k[GRF_WBT_IDX_W-1:0] >= rr_q) begin
        upper_found = 1'b1;
        upper       = k[GRF_WBT_IDX_W-1:0];
      end
      if (eligible[k]) begin
        lower = k[GRF_WBT_IDX_W-1:0];
      end
    end
    cand_valid = |eligible;
    cand_idx   = upper_found ? upper : lower;
  end

  assign cand_line = line_q[cand_idx];

  // --------------------------------------------------------------------------
  // Write-back beats
  // --------------------------------------------------------------------------

  wire [GRF_WBT_IDX_W-1:0] head_entry = fifo_q[fifo_head_q];
  wire [GRF_WBB_IDX_W-1:0] head_slot = slot_q[head_entry];
  wire beat_accept = wbdat_valid && wbdat_ready;
  wire line_sent = beat_accept && beat_q;

  // The slot and beat of the next head are chosen a cycle ahead into a
  // one-hot select, so that the beat data leaves through one AND-OR. A line
  // queued into an empty queue is the next head at once.
  wire [GRF_WBB_IDX_W-1:0] head_next = line_sent ? next_slot(fifo_head_q) : fifo_head_q;
  wire [GRF_WBB_IDX_W-1:0] push_slot = slot_q[req_accept_idx];
  wire [GRF_WBB_IDX_W-1:0] slot_next = (req_accept && fifo_tail_q == head_next) ?
      push_slot : fifo_slot_q[head_next];
  wire beat_next = beat_q ^ beat_accept;
  reg [GRF_WBB_ENTRIES*GRF_BEATS-1:0] beat_sel_next;
  reg [GRF_BEAT_W-1:0] beat_data;

  always @(*) begin
    beat_data = {GRF_BEAT_W{1'b0}};
    for (k = 0; k < GRF_WBB_ENTRIES; k = k + 1) begin
      for (b = 0; b < GRF_BEATS; b = b + 1) begin
        beat_sel_next[k*GRF_BEATS+b] = (slot_next == k[GRF_WBB_IDX_W-1:0]) && (beat_next == b[0]);
        if (beat_sel_q[k*GRF_BEATS+b]) begin
          beat_data = beat_data | data_q[k][b*GRF_BEAT_W+:GRF_BEAT_W];
        end
      end
    end
  end

  assign wbdat_valid = (fifo_count_q != {FIFO_CNT_W{1'b0}});
  assign wbdat_txn   = {1'b1, head_entry};
  assign wbdat_beat  = beat_q;
  assign wbdat_data  = beat_data;

  wire wback_hit = wback_valid && wback_txn[GRF_TXN_W-1];
  wire [GRF_WBT_IDX_W-1:0] wback_entry = wback_txn[GRF_WBT_IDX_W-1:0];

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < GRF_WBT_ENTRIES; i = i + 1) begin
        state_q[i] <= WB_FREE;
        line_q[i]  <= {GRF_LINE_ADDR_W{1'b0}};
        slot_q[i]  <= {GRF_WBB_IDX_W{1'b0}};
        acked_q[i] <= 1'b0;
      end
      for (i = 0; i < GRF_WBB_ENTRIES; i = i + 1) begin
        fifo_q[i]      <= {GRF_WBT_IDX_W{1'b0}};
        fifo_slot_q[i] <= {GRF_WBB_IDX_W{1'b0}};
      end
      beat_sel_q   <= {{(GRF_WBB_ENTRIES * GRF_BEATS - 1) {1'b0}}, 1'b1};
      data_busy_q  <= {GRF_WBB_ENTRIES{1'b0}};
      m2_valid_q   <= 1'b0;
      m2_line_q    <= {GRF_LINE_ADDR_W{1'b0}};
      hold_q       <= 1'b0;
      withdraw_q   <= 1'b0;
      rr_q         <= {GRF_WBT_IDX_W{1'b0}};
      fifo_head_q  <= {GRF_WBB_IDX_W{1'b0}};
      fifo_tail_q  <= {GRF_WBB_IDX_W{1'b0}};
      fifo_count_q <= {FIFO_CNT_W{1'b0}};
      beat_q       <= 1'b0;
    end else begin
      m2_valid_q <= wbq_valid_m1;
      if (wbq_valid_m1) begin
        m2_line_q <= wbq_line_m1;
      end
      hold_q     <= loaded_hit && !req_accept;
      withdraw_q <= hold_q && (|(cancel_hit & tracker_loaded));

      // new victim
      if (vic_valid && tracker_found && slot_found) begin
        state_q[tracker_pick]  <= WB_QUEUED;
        line_q[tracker_pick]   <= vic_line;
        slot_q[tracker_pick]   <= slot_pick;
        acked_q[tracker_pick]  <= 1'b0;
        data_busy_q[slot_pick] <= 1'b1;
      end

      // snoop cancel
      for (i = 0; i < GRF_WBT_ENTRIES; i = i + 1) begin
        if (cancel_hit[i]) begin
          state_q[i] <= WB_FREE;
          data_busy_q[slot_q[i]] <= 1'b0;
        end
      end

      // REQ loaded, then accepted
      if (cand_take) begin
        state_q[cand_idx] <= WB_LOADED;
        rr_q <= (cand_idx == LAST_TRACKER) ? {GRF_WBT_IDX_W{1'b0}} : cand_idx + 1'b1;
      end
      if (req_accept) begin
        state_q[req_accept_idx] <= WB_SENT;
      end

      // WbAck
      if (wback_hit) begin
        if (state_q[wback_entry] == WB_TRACKED) begin
          state_q[wback_entry] <= WB_FREE;
        end else begin
          acked_q[wback_entry] <= 1'b1;
        end
      end

      // beats out
      if (req_accept) begin
        fifo_q[fifo_tail_q] <= req_accept_idx;
        fifo_slot_q[fifo_tail_q] <= push_slot;
        fifo_tail_q <= next_slot(fifo_tail_q);
      end
      beat_sel_q <= beat_sel_next;
      if (beat_accept) begin
        beat_q <= !beat_q;
      end
      if (line_sent) begin
        fifo_head_q <= next_slot(fifo_head_q);
        data_busy_q[head_slot] <= 1'b0;
        state_q[head_entry] <= (acked_q[head_entry] || (wback_hit && wback_entry == head_entry)) ?
            WB_FREE : WB_TRACKED;
      end
      fifo_count_q <= fifo_count_q + {{(FIFO_CNT_W - 1) {1'b0}}, req_accept} -
          {{(FIFO_CNT_W - 1) {1'b0}}, line_sent};
    end
  end

  always @(posedge clk) begin
    if (vic_valid && tracker_found && slot_found) begin
      data_q[slot_pick] <= vic_data;
    end
  end

endmodule
