// ============================================================================
// grf_pf.v : stride prefetcher
// ============================================================================

module grf_pf (
    clk,
    rst_n,
    regs_en_prefetch,
    regs_en_clkgate,
    dp_pf_train_valid_s3,
    dp_pf_train_addr_s3,
    dp_pf_train_miss_s3,
    pf_req_valid,
    pf_req_line,
    dp_pf_ready,
    dp_pf_issued,
    dp_pf_dropped,
    dp_pf_used_valid,
    pf_clk_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PIPES = GRF_LD_PORTS;
  localparam integer AW = GRF_PA_W;
  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer N = GRF_PF_STREAMS;
  localparam integer SIW = (N > 8) ? 4 : (N > 4) ? 3 : (N > 2) ? 2 : 1;
  localparam integer OFF_W = 6;
  localparam integer PAGE_W = LW - OFF_W;
  localparam integer STRIDE_W = OFF_W + 1;
  localparam integer DEG_W = 3;

  // Training queue; events that find it full are dropped
  localparam integer TQ_DEPTH = 4;
  localparam integer TQ_PW = 2;
  localparam integer TQ_CW = 3;
  localparam integer TQ_W = LW + 1;

  localparam integer IDLE_W = 5;
  localparam [IDLE_W-1:0] IDLE_LIMIT = GRF_IDLE_GATE_CYCLES[IDLE_W-1:0];

  input clk;
  input rst_n;
  input regs_en_prefetch;
  input regs_en_clkgate;

  input [PIPES-1:0] dp_pf_train_valid_s3;
  input [PIPES*AW-1:0] dp_pf_train_addr_s3;
  input [PIPES-1:0] dp_pf_train_miss_s3;

  output reg pf_req_valid;
  output [LW-1:0] pf_req_line;
  input dp_pf_ready;
  input dp_pf_issued;
  input dp_pf_dropped;
  input dp_pf_used_valid;

  output reg pf_clk_gated;

  // --------------------------------------------------------------------------
  // Training queue
  // --------------------------------------------------------------------------

  reg [TQ_W-1:0] tq_entry_q[0:TQ_DEPTH-1];
  reg [TQ_PW-1:0] tq_head_q;
  reg [TQ_PW-1:0] tq_tail_q;
  reg [TQ_CW-1:0] tq_count_q;

  wire engine_fire = pf_req_valid & dp_pf_ready;
  wire tq_any = (tq_count_q != {TQ_CW{1'b0}});

  // The table takes one event a cycle, also in a cycle that issues, so that
  // the pop and the queue writes never wait for dp_pf_ready.
  wire tq_pop = tq_any & regs_en_prefetch;

  wire [TQ_CW-1:0] tq_space = TQ_DEPTH[TQ_CW-1:0] - tq_count_q + {{(TQ_CW - 1) {1'b0}}, tq_pop};
  wire offer0 = regs_en_prefetch & dp_pf_train_valid_s3[0];
  wire offer1 = regs_en_prefetch & dp_pf_train_valid_s3[1];
  wire push0 = offer0 & (tq_space != {TQ_CW{1'b0}});
  wire push1 = offer1 & (tq_space > {{(TQ_CW - 1) {1'b0}}, push0});
  wire [TQ_CW-1:0] push_count = {{(TQ_CW - 1) {1'b0}}, push0} + {{(TQ_CW - 1) {1'b0}}, push1};
  wire [TQ_PW-1:0] slot1 = tq_tail_q + {{(TQ_PW - 1) {1'b0}}, push0};

  wire [TQ_W-1:0] event0 = {dp_pf_train_miss_s3[0], dp_pf_train_addr_s3[AW-1:GRF_LINE_OFF_W]};
  wire [TQ_W-1:0] event1 = {dp_pf_train_miss_s3[1], dp_pf_train_addr_s3[2*AW-1:AW+GRF_LINE_OFF_W]};
  wire unused_offsets = &{
    dp_pf_train_addr_s3[AW+GRF_LINE_OFF_W-1:AW], dp_pf_train_addr_s3[GRF_LINE_OFF_W-1:0]
  };

  always @(posedge clk) begin
    if (push0) tq_entry_q[tq_tail_q] <= event0;
    if (push1) tq_entry_q[slot1] <= event1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_head_q  <= {TQ_PW{1'b0}};
      tq_tail_q  <= {TQ_PW{1'b0}};
      tq_count_q <= {TQ_CW{1'b0}};
    end else if (!regs_en_prefetch) begin
      tq_head_q  <= {TQ_PW{1'b0}};
      tq_tail_q  <= {TQ_PW{1'b0}};
      tq_count_q <= {TQ_CW{1'b0}};
    end else begin
      tq_head_q  <= tq_head_q + {{(TQ_PW - 1) {1'b0}}, tq_pop};
      tq_tail_q  <= tq_tail_q + push_count[TQ_PW-1:0];
      tq_count_q <= tq_count_q + push_count - {{(TQ_CW - 1) {1'b0}}, tq_pop};
    end
  end

  // Head entry
  // The table reads a registered copy of the head entry, so that its page
  // compare starts at a flop and not behind the queue's read mux. The copy is
  // loaded from the next entry on a pop, or from the first event written into
  // an empty queue.
  reg [TQ_W-1:0] tq_head_entry_q;
  wire [TQ_PW-1:0] tq_head_next = tq_head_q + 1'b1;
  wire tq_last = (tq_count_q == {{(TQ_CW - 1) {1'b0}}, 1'b1});
  wire tq_empty_next = ~tq_any | (tq_pop & tq_last);

  always @(posedge clk) begin
    if (tq_pop & ~tq_last) begin
      tq_head_entry_q <= tq_entry_q[tq_head_next];
    end else if (tq_empty_next & push0) begin
      tq_head_entry_q <= event0;
    end else if (tq_empty_next & push1) begin
      tq_head_entry_q <= event1;
    end
  end

  // --------------------------------------------------------------------------
  // Clock gate of the stream table
  // --------------------------------------------------------------------------

  // Prefetcher use is a training event, a probe offered or a probe result.
  // The count starts at one in the cycle after a use, so the enable drops
  // after exactly IDLE_LIMIT idle cycles. Table writes (tq_pop, engine_fire)
  // follow a use by at most one cycle and hold the enable open themselves.
  reg [IDLE_W-1:0] idle_q;
  wire used = (|dp_pf_train_valid_s3) | pf_req_valid | dp_pf_issued | dp_pf_dropped;
  wire activity = used | tq_pop | engine_fire;
  wire gate_enable = activity | (idle_q < IDLE_LIMIT) | ~regs_en_clkgate;
  wire clk_table;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q       <= {IDLE_W{1'b0}};
      pf_clk_gated <= 1'b0;
    end else begin
      if (used) begin
        idle_q <= {{(IDLE_W - 1) {1'b0}}, 1'b1};
      end else if (idle_q < IDLE_LIMIT) begin
        idle_q <= idle_q + 1'b1;
      end
      pf_clk_gated <= ~gate_enable;
    end
  end

  grf_clkgate u_clkgate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_table)
  );

  // --------------------------------------------------------------------------
  // Stream table and throttle
  // --------------------------------------------------------------------------

  wire [DEG_W-1:0] degree;
  wire start_valid;
  wire [SIW-1:0] start_idx;
  wire [PAGE_W-1:0] start_page;
  wire [OFF_W-1:0] start_off;
  wire [STRIDE_W-1:0] start_stride;
  wire [DEG_W-1:0] start_count;
  wire engine_kill;
  wire predict_hit;
  wire predict_miss;

  reg [SIW-1:0] engine_idx_q;
  reg [PAGE_W-1:0] engine_page_q;
  reg [OFF_W-1:0] engine_off_q;
  reg [STRIDE_W-1:0] engine_stride_q;
  reg [DEG_W-1:0] engine_count_q;

  grf_pf_table u_table (
      .clk         (clk_table),
      .rst_n       (rst_n),
      .train_valid (tq_pop),
      .train_line  (tq_head_entry_q[LW-1:0]),
      .train_miss  (tq_head_entry_q[LW]),
      .degree      (degree),
      .issue_valid (engine_fire),
      .issue_idx   (engine_idx_q),
      .engine_valid(pf_req_valid),
      .engine_idx  (engine_idx_q),
      .start_valid (start_valid),
      .start_idx   (start_idx),
      .start_page  (start_page),
      .start_off   (start_off),
      .start_stride(start_stride),
      .start_count (start_count),
      .engine_kill (engine_kill),
      .predict_hit (predict_hit),
      .predict_miss(predict_miss)
  );

  grf_pf_throttle u_throttle (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (regs_en_prefetch),
      .pf_issued   (dp_pf_issued),
      .pf_used     (dp_pf_used_valid),
      .predict_hit (predict_hit),
      .predict_miss(predict_miss),
      .degree      (degree)
  );

  // --------------------------------------------------------------------------
  // Issue engine
  // --------------------------------------------------------------------------

  // The request is an offer: a newer stream may replace it before it is taken
  wire [OFF_W+1:0] step = {2'b00, engine_off_q} +
      {{(OFF_W + 2 - STRIDE_W) {engine_stride_q[STRIDE_W-1]}}, engine_stride_q};
  wire step_in_page = (step[OFF_W+1:OFF_W] == 2'b00);
  wire last_issue = (engine_count_q == {{(DEG_W - 1) {1'b0}}, 1'b1}) | ~step_in_page;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_req_valid <= 1'b0;
    end else if (!regs_en_prefetch) begin
      pf_req_valid <= 1'b0;
    end else if (start_valid) begin
      pf_req_valid <= 1'b1;
    end else if (engine_kill | (engine_fire & last_issue)) begin
      pf_req_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start_valid) begin
      engine_idx_q    <= start_idx;
      engine_page_q   <= start_page;
      engine_off_q    <= start_off;
      engine_stride_q <= start_stride;
      engine_count_q  <= start_count;
    end else if (engine_fire) begin
      engine_off_q   <= step[OFF_W-1:0];
      engine_count_q <= engine_count_q - 1'b1;
    end
  end

  assign pf_req_line = {engine_page_q, engine_off_q};

endmodule
