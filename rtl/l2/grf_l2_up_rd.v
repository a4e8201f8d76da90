// ============================================================================
// grf_l2_up_rd.v : LSU read trackers and fills to the LSU
// ============================================================================

module grf_l2_up_rd (
    clk,
    rst_n,
    req_valid,
    req_idx,
    req_line,
    req_unique,
    compack_valid,
    compack_idx,
    l2u_rd_valid,
    l2u_rd_txn,
    l2u_rd_line,
    l2u_rd_unique,
    l2p_rd_ready,
    l2p_t1_valid,
    l2p_t1_line,
    l2u_t2_unacked,
    l2p_t2_rd_done,
    l2p_t2_rd_held,
    l2p_t2_rd_txn,
    l2p_t2_rsp_valid,
    l2p_t2_rsp_txn,
    l2p_t2_rsp_grant,
    l2u_rsp_room,
    line_valid_d2,
    line_data_d2,
    l2m_err_valid,
    l2m_err_txn,
    up_dat_valid,
    up_dat_txn,
    up_dat_beat,
    up_dat_grant,
    up_dat_error,
    up_dat_data,
    lsu_datin_credit,
    l2u_compack_valid,
    snoop_line,
    snoop_unacked,
    proto_valid,
    proto_line,
    compack_stray
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer READS = GRF_L2_UP_RD;
  localparam integer IDX_W = GRF_MSHR_IDX_W;
  localparam integer TXN_PAD_W = GRF_TXN_W - IDX_W;
  localparam integer STATE_W = 3;
  localparam integer LINES = GRF_L2_UP_RSP_LINES;
  localparam integer LINE_IDX_W = (LINES > 2) ? 2 : 1;
  localparam integer LINE_CNT_W = LINE_IDX_W + 1;
  localparam integer LINE_LAST_INT = LINES - 1;

  localparam [LINE_IDX_W-1:0] LINE_LAST = LINE_LAST_INT[LINE_IDX_W-1:0];
  localparam [LINE_CNT_W-1:0] LINE_FULL = LINES[LINE_CNT_W-1:0];
  localparam [GRF_CREDIT_W-1:0] DATIN_CREDITS = GRF_L2_UP_DATIN_CREDITS[GRF_CREDIT_W-1:0];

  localparam [STATE_W-1:0] RD_FREE = 3'd0;
  localparam [STATE_W-1:0] RD_PEND = 3'd1;  // waits for its turn in the pipe
  localparam [STATE_W-1:0] RD_PIPE = 3'd2;  // granted, decision to come
  localparam [STATE_W-1:0] RD_MISS = 3'd3;  // read at the home
  localparam [STATE_W-1:0] RD_FILL = 3'd4;  // fill or error fill to send
  localparam [STATE_W-1:0] RD_ACK = 3'd5;  // both beats sent, waits for CompAck

  input clk;
  input rst_n;

  // LSU requests
  input req_valid;
  input [IDX_W-1:0] req_idx;
  input [GRF_LINE_ADDR_W-1:0] req_line;
  input req_unique;
  input compack_valid;
  input [IDX_W-1:0] compack_idx;

  // pipe
  output l2u_rd_valid;
  output [GRF_TXN_W-1:0] l2u_rd_txn;
  output [GRF_LINE_ADDR_W-1:0] l2u_rd_line;
  output l2u_rd_unique;
  input l2p_rd_ready;
  input l2p_t1_valid;
  input [GRF_LINE_ADDR_W-1:0] l2p_t1_line;
  output reg l2u_t2_unacked;
  input l2p_t2_rd_done;
  input l2p_t2_rd_held;
  input [GRF_TXN_W-1:0] l2p_t2_rd_txn;
  input l2p_t2_rsp_valid;
  input [GRF_TXN_W-1:0] l2p_t2_rsp_txn;
  input [GRF_GRANT_W-1:0] l2p_t2_rsp_grant;
  output reg l2u_rsp_room;
  input line_valid_d2;
  input [GRF_LINE_W-1:0] line_data_d2;
  input l2m_err_valid;
  input [GRF_TXN_W-1:0] l2m_err_txn;

  // fills to the LSU
  output reg up_dat_valid;
  output reg [GRF_TXN_W-1:0] up_dat_txn;
  output reg up_dat_beat;
  output reg [GRF_GRANT_W-1:0] up_dat_grant;
  output reg up_dat_error;
  output reg [GRF_BEAT_W-1:0] up_dat_data;
  input lsu_datin_credit;

  // snoop at the head of the up snoop queue
  input [GRF_LINE_ADDR_W-1:0] snoop_line;
  output snoop_unacked;

  // events and errors
  output reg l2u_compack_valid;
  output proto_valid;
  output [GRF_LINE_ADDR_W-1:0] proto_line;
  output compack_stray;

  integer i;

  // --------------------------------------------------------------------------
  // Trackers
  // --------------------------------------------------------------------------

  reg [STATE_W-1:0] state_q[0:READS-1];
  reg [GRF_LINE_ADDR_W-1:0] line_q[0:READS-1];
  reg [READS-1:0] unique_q;
  reg [READS-1:0] error_q;

  reg offer_valid_q;
  reg [IDX_W-1:0] offer_idx_q;
  reg [GRF_LINE_ADDR_W-1:0] offer_line_q;
  reg offer_unique_q;

  wire [IDX_W-1:0] done_idx = l2p_t2_rd_txn[IDX_W-1:0];
  wire [IDX_W-1:0] claim_idx = l2p_t2_rsp_txn[IDX_W-1:0];
  wire [IDX_W-1:0] error_idx = l2m_err_txn[IDX_W-1:0];

  wire req_take = req_valid && (state_q[req_idx] == RD_FREE);
  wire compack_take = compack_valid && (state_q[compack_idx] == RD_ACK);

  // --------------------------------------------------------------------------
  // Offer to the pipe
  // --------------------------------------------------------------------------

  // A request that finds no other read waiting goes straight into the offer
  // register, which the pipe's arbiter reads in the next cycle.
  reg [READS-1:0] pending;
  wire pick_found;
  wire [IDX_W-1:0] pick_idx;
  wire offer_taken = offer_valid_q && l2p_rd_ready;
  wire offer_free = !offer_valid_q || offer_taken;

  always @(*) begin
    for (i = 0; i < READS; i = i + 1) begin
      pending[i] = (state_q[i] == RD_PEND) && !(offer_valid_q && offer_idx_q == i[IDX_W-1:0]);
    end
  end

  grf_l2_arb #(
      .COUNT  (READS),
      .INDEX_W(IDX_W)
  ) u_offer_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(pending),
      .advance(offer_free),
      .found  (pick_found),
      .index  (pick_idx)
  );

  // A read held in t2 is offered again at once when no other read waits,
  // which keeps reads at t2 while hits stream.
  wire held_back = l2p_t2_rd_held && (state_q[done_idx] == RD_PIPE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q  <= 1'b0;
      offer_idx_q    <= {IDX_W{1'b0}};
      offer_line_q   <= {GRF_LINE_ADDR_W{1'b0}};
      offer_unique_q <= 1'b0;
    end else if (offer_free) begin
      offer_valid_q <= pick_found || held_back || req_take;
      if (pick_found) begin
        offer_idx_q    <= pick_idx;
        offer_line_q   <= line_q[pick_idx];
        offer_unique_q <= unique_q[pick_idx];
      end else if (held_back) begin
        offer_idx_q    <= done_idx;
        offer_line_q   <= line_q[done_idx];
        offer_unique_q <= unique_q[done_idx];
      end else if (req_take) begin
        offer_idx_q    <= req_idx;
        offer_line_q   <= req_line;
        offer_unique_q <= req_unique;
      end
    end
  end

  assign l2u_rd_valid  = offer_valid_q;
  assign l2u_rd_txn    = {{TXN_PAD_W{1'b0}}, offer_idx_q};
  assign l2u_rd_line   = offer_line_q;
  assign l2u_rd_unique = offer_unique_q;

  // --------------------------------------------------------------------------
  // Response lines, in claim order
  // --------------------------------------------------------------------------

  reg [IDX_W-1:0] rl_idx_q[0:LINES-1];
  reg [GRF_GRANT_W-1:0] rl_grant_q[0:LINES-1];
  reg [LINES-1:0] rl_full_q;
  reg [GRF_LINE_W-1:0] rl_data_q[0:LINES-1];
  reg [LINE_IDX_W-1:0] rl_head_q;
  reg [LINE_IDX_W-1:0] rl_tail_q;
  reg [LINE_CNT_W-1:0] rl_count_q;

  // The line of a claim in t2 reaches the unit in d2, two cycles later
  reg claim_valid_d1_q;
  reg [LINE_IDX_W-1:0] claim_line_d1_q;
  reg claim_valid_d2_q;
  reg [LINE_IDX_W-1:0] claim_line_d2_q;

  wire rl_claim = l2p_t2_rsp_valid;
  wire head_valid = (rl_count_q != {LINE_CNT_W{1'b0}});
  wire head_arrives = claim_valid_d2_q && line_valid_d2 && (claim_line_d2_q == rl_head_q);
  wire head_ready = head_valid && (rl_full_q[rl_head_q] || head_arrives);

  function [LINE_IDX_W-1:0] line_next;
    input [LINE_IDX_W-1:0] index;
    begin
      line_next = (index == LINE_LAST) ? {LINE_IDX_W{1'b0}} : index + 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Fill sender
  // --------------------------------------------------------------------------

  // Lines go out in claim order. A line is freed once its first beat is
  // sent and its second waits here, so that the next hit has two cycles to
  // claim it. Error fills carry no data and take turns with the lines.
  reg [  GRF_BEAT_W-1:0] second_q;
  reg                    send_active_q;
  reg                    send_error_q;
  reg [       IDX_W-1:0] send_idx_q;
  reg [GRF_CREDIT_W-1:0] credit_q;
  reg                    error_turn_q;

  reg [       READS-1:0] error_wait;
  reg                    error_found;
  reg [       IDX_W-1:0] error_pick;

  always @(*) begin
    error_found = 1'b0;
    error_pick  = {IDX_W{1'b0}};
    for (i = READS - 1; i >= 0; i = i - 1) begin
      error_wait[i] = (state_q[i] == RD_FILL) && error_q[i] &&
                      !(send_active_q && send_error_q && send_idx_q == i[IDX_W-1:0]);
      if (error_wait[i]) begin
        error_found = 1'b1;
        error_pick  = i[IDX_W-1:0];
      end
    end
  end

  wire credit_ok = (credit_q != {GRF_CREDIT_W{1'b0}});
  wire send_second = send_active_q && credit_ok;
  wire start_line = !send_active_q && credit_ok && head_ready && !(error_found && error_turn_q);
  wire start_error = !send_active_q && credit_ok && error_found && !start_line;
  wire send_beat = send_second || start_line || start_error;
  wire line_sent = start_line;

  wire [GRF_LINE_W-1:0] head_line = rl_full_q[rl_head_q] ? rl_data_q[rl_head_q] : line_data_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_active_q <= 1'b0;
      send_error_q  <= 1'b0;
      send_idx_q    <= {IDX_W{1'b0}};
      credit_q      <= DATIN_CREDITS;
      error_turn_q  <= 1'b0;
      up_dat_valid  <= 1'b0;
      up_dat_txn    <= {GRF_TXN_W{1'b0}};
      up_dat_beat   <= 1'b0;
      up_dat_grant  <= GRF_GRANT_S;
      up_dat_error  <= 1'b0;
    end else begin
      credit_q     <= credit_q - {{(GRF_CREDIT_W - 1) {1'b0}}, send_beat} +
          {{(GRF_CREDIT_W - 1) {1'b0}}, lsu_datin_credit};
      up_dat_valid <= send_beat;

      if (start_line) begin
        error_turn_q <= error_found;
      end else if (start_error) begin
        error_turn_q <= 1'b0;
      end

      if (send_second) begin
        send_active_q <= 1'b0;
        up_dat_beat   <= 1'b1;
      end else if (start_line) begin
        send_active_q <= 1'b1;
        send_error_q  <= 1'b0;
        send_idx_q    <= rl_idx_q[rl_head_q];
        up_dat_txn    <= {{TXN_PAD_W{1'b0}}, rl_idx_q[rl_head_q]};
        up_dat_beat   <= 1'b0;
        up_dat_grant  <= rl_grant_q[rl_head_q];
        up_dat_error  <= 1'b0;
      end else if (start_error) begin
        send_active_q <= 1'b1;
        send_error_q  <= 1'b1;
        send_idx_q    <= error_pick;
        up_dat_txn    <= {{TXN_PAD_W{1'b0}}, error_pick};
        up_dat_beat   <= 1'b0;
        up_dat_grant  <= GRF_GRANT_S;
        up_dat_error  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (send_second) begin
      up_dat_data <= send_error_q ? {GRF_BEAT_W{1'b0}} : second_q;
    end else if (start_line) begin
      up_dat_data <= head_line[GRF_BEAT_W-1:0];
    end else if (start_error) begin
      up_dat_data <= {GRF_BEAT_W{1'b0}};
    end
    if (start_line) begin
      second_q <= head_line[GRF_BEAT_W+:GRF_BEAT_W];
    end
  end

  // --------------------------------------------------------------------------
  // Response line control
  // --------------------------------------------------------------------------

  wire [LINE_CNT_W-1:0] rl_count_next = rl_count_q + {{LINE_IDX_W{1'b0}}, rl_claim} -
      {{LINE_IDX_W{1'b0}}, line_sent};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_head_q        <= {LINE_IDX_W{1'b0}};
      rl_tail_q        <= {LINE_IDX_W{1'b0}};
      rl_count_q       <= {LINE_CNT_W{1'b0}};
      rl_full_q        <= {LINES{1'b0}};
      claim_valid_d1_q <= 1'b0;
      claim_line_d1_q  <= {LINE_IDX_W{1'b0}};
      claim_valid_d2_q <= 1'b0;
      claim_line_d2_q  <= {LINE_IDX_W{1'b0}};
      l2u_rsp_room     <= 1'b1;
      for (i = 0; i < LINES; i = i + 1) begin
        rl_idx_q[i]   <= {IDX_W{1'b0}};
        rl_grant_q[i] <= GRF_GRANT_S;
      end
    end else begin
      claim_valid_d1_q <= rl_claim;
      claim_line_d1_q  <= rl_tail_q;
      claim_valid_d2_q <= claim_valid_d1_q;
      claim_line_d2_q  <= claim_line_d1_q;
      rl_count_q       <= rl_count_next;
      l2u_rsp_room     <= (rl_count_next != LINE_FULL);

      if (rl_claim) begin
        rl_idx_q[rl_tail_q]   <= claim_idx;
        rl_grant_q[rl_tail_q] <= l2p_t2_rsp_grant;
        rl_tail_q             <= line_next(rl_tail_q);
      end
      if (claim_valid_d2_q && line_valid_d2) begin
        rl_full_q[claim_line_d2_q] <= 1'b1;
      end
      if (line_sent) begin
        rl_full_q[rl_head_q] <= 1'b0;
        rl_head_q            <= line_next(rl_head_q);
      end
    end
  end

  always @(posedge clk) begin
    if (claim_valid_d2_q && line_valid_d2) begin
      rl_data_q[claim_line_d2_q] <= line_data_d2;
    end
  end

  // --------------------------------------------------------------------------
  // Tracker states
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unique_q <= {READS{1'b0}};
      error_q  <= {READS{1'b0}};
      for (i = 0; i < READS; i = i + 1) begin
        state_q[i] <= RD_FREE;
        line_q[i]  <= {GRF_LINE_ADDR_W{1'b0}};
      end
    end else begin
      for (i = 0; i < READS; i = i + 1) begin
        case (state_q[i])
          RD_FREE: begin
            if (req_valid && req_idx == i[IDX_W-1:0]) begin
              state_q[i]  <= RD_PEND;
              line_q[i]   <= req_line;
              unique_q[i] <= req_unique;
              error_q[i]  <= 1'b0;
            end
          end
          RD_PEND: begin
            if (offer_taken && offer_idx_q == i[IDX_W-1:0]) begin
              state_q[i] <= RD_PIPE;
            end
          end
          RD_PIPE: begin
            if (rl_claim && claim_idx == i[IDX_W-1:0]) begin
              state_q[i] <= RD_FILL;
            end else if (l2p_t2_rd_done && done_idx == i[IDX_W-1:0]) begin
              state_q[i] <= RD_MISS;
            end else if (l2p_t2_rd_held && done_idx == i[IDX_W-1:0]) begin
              state_q[i] <= RD_PEND;
            end
          end
          RD_MISS: begin
            if (rl_claim && claim_idx == i[IDX_W-1:0]) begin
              state_q[i] <= RD_FILL;
            end else if (l2m_err_valid && error_idx == i[IDX_W-1:0]) begin
              state_q[i] <= RD_FILL;
              error_q[i] <= 1'b1;
            end
          end
          RD_FILL: begin
            if (send_second && send_idx_q == i[IDX_W-1:0]) begin
              state_q[i] <= RD_ACK;
            end
          end
          default: begin
            if (compack_take && compack_idx == i[IDX_W-1:0]) begin
              state_q[i] <= RD_FREE;
            end
          end
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fills waiting for CompAck, for the pipe's t2
  // --------------------------------------------------------------------------

  reg [READS-1:0] unacked_match;
  reg [READS-1:0] snoop_match;

  always @(*) begin
    for (i = 0; i < READS; i = i + 1) begin
      unacked_match[i] = ((state_q[i] == RD_FILL) || (state_q[i] == RD_ACK)) &&
                         (line_q[i] == l2p_t1_line);
      snoop_match[i] = ((state_q[i] == RD_FILL) || (state_q[i] == RD_ACK)) &&
                       (line_q[i] == snoop_line);
    end
  end

  // An error fill does not pass the pipe, so a snoop of its line can still be
  // queued when it leaves. The queue holds such a snoop until the CompAck.
  assign snoop_unacked = |snoop_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2u_t2_unacked    <= 1'b0;
      l2u_compack_valid <= 1'b0;
    end else begin
      l2u_t2_unacked    <= l2p_t1_valid && |unacked_match;
      l2u_compack_valid <= compack_take;
    end
  end

  // --------------------------------------------------------------------------
  // Flits that match no transaction
  // --------------------------------------------------------------------------

  assign proto_valid   = req_valid && !req_take;
  assign proto_line    = req_line;
  assign compack_stray = compack_valid && !compack_take;

endmodule
