// ============================================================================
// grf_pf_table.v : prefetch stream table with LRU replacement
// ============================================================================

module grf_pf_table (
    clk,
    rst_n,
    train_valid,
    train_line,
    train_miss,
    degree,
    issue_valid,
    issue_idx,
    engine_valid,
    engine_idx,
    start_valid,
    start_idx,
    start_page,
    start_off,
    start_stride,
    start_count,
    engine_kill,
    predict_hit,
    predict_miss
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_PF_STREAMS;
  localparam integer SIW = (N > 8) ? 4 : (N > 4) ? 3 : (N > 2) ? 2 : 1;
  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer OFF_W = 6;  // line within a 4 KiB page
  localparam integer PAGE_W = LW - OFF_W;
  localparam integer STRIDE_W = OFF_W + 1;  // signed lines
  localparam integer POS_W = OFF_W + 4;  // signed, room for 4 strides
  localparam integer RUN_W = 3;
  localparam integer DEG_W = 3;
  localparam [1:0] CONF_MAX = 2'd3;
  localparam [1:0] CONF_HALF = 2'd2;

  input clk;
  input rst_n;

  // training, one event a cycle
  input train_valid;
  input [LW-1:0] train_line;
  input train_miss;
  input [DEG_W-1:0] degree;

  // engine
  input issue_valid;
  input [SIW-1:0] issue_idx;
  input engine_valid;
  input [SIW-1:0] engine_idx;
  output start_valid;
  output [SIW-1:0] start_idx;
  output [PAGE_W-1:0] start_page;
  output [OFF_W-1:0] start_off;
  output [STRIDE_W-1:0] start_stride;
  output [DEG_W-1:0] start_count;
  output engine_kill;

  // throttle recovery
  output predict_hit;
  output predict_miss;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  reg [N-1:0] valid_q;
  reg [PAGE_W-1:0] page_q[0:N-1];
  reg [OFF_W-1:0] last_q[0:N-1];
  reg [STRIDE_W-1:0] stride_q[0:N-1];
  reg [1:0] conf_q[0:N-1];
  reg [RUN_W-1:0] run_q[0:N-1];
  reg [SIW-1:0] age_q[0:N-1];

  wire [PAGE_W-1:0] page = train_line[LW-1:OFF_W];
  wire [OFF_W-1:0] off = train_line[OFF_W-1:0];

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------

  reg [N-1:0] hit;
  reg [SIW-1:0] hit_idx;
  reg [SIW-1:0] victim_idx;
  reg [OFF_W-1:0] hit_last;
  reg [STRIDE_W-1:0] hit_stride;
  reg [1:0] hit_conf;
  reg [RUN_W-1:0] hit_run;
  reg [SIW-1:0] hit_age;

  integer entry;
  always @(*) begin
    hit        = {N{1'b0}};
    hit_idx    = {SIW{1'b0}};
    victim_idx = {SIW{1'b0}};
    hit_last   = {OFF_W{1'b0}};
    hit_stride = {STRIDE_W{1'b0}};
    hit_conf   = 2'd0;
    hit_run    = {RUN_W{1'b0}};
    hit_age    = {SIW{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      hit[entry] = valid_q[entry] & (page_q[entry] == page);
      if (hit[entry]) begin
        hit_idx    = hit_idx | entry[SIW-1:0];
        hit_last   = hit_last | last_q[entry];
        hit_stride = hit_stride | stride_q[entry];
        hit_conf   = hit_conf | conf_q[entry];
        hit_run    = hit_run | run_q[entry];
        hit_age    = hit_age | age_q[entry];
      end
      if (age_q[entry] == N[SIW-1:0] - 1'b1) begin
        victim_idx = victim_idx | entry[SIW-1:0];
      end
    end
  end

  wire any_hit = |hit;
  wire allocate = train_valid & ~any_hit & train_miss;
  wire train_hit = train_valid & any_hit;
  wire [SIW-1:0] touch_idx = any_hit ? hit_idx : victim_idx;
  wire [SIW-1:0] touch_age = any_hit ? hit_age : N[SIW-1:0] - 1'b1;
  wire touch = train_hit | allocate;

  // --------------------------------------------------------------------------
  // Stride and confidence
  // --------------------------------------------------------------------------

  wire [STRIDE_W-1:0] delta = {1'b0, off} - {1'b0, hit_last};
  wire moved = (delta != {STRIDE_W{1'b0}});
  wire match = (delta == hit_stride);
  wire update = train_hit & moved;

  reg [STRIDE_W-1:0] new_stride;
  reg [1:0] new_conf;
  reg [RUN_W-1:0] new_run;

  always @(*) begin
    new_stride = hit_stride;
    new_conf   = hit_conf;
    new_run    = {RUN_W{1'b0}};
    if (match) begin
      new_conf = (hit_conf == CONF_MAX) ? CONF_MAX : hit_conf + 1'b1;
      new_run  = (hit_run == {RUN_W{1'b0}}) ? {RUN_W{1'b0}} : hit_run - 1'b1;
    end else if (hit_conf == 2'd0) begin
      new_stride = delta;
      new_conf   = 2'd1;
    end else begin
      new_conf = hit_conf - 1'b1;
    end
  end

  // Degree for this stream: full when saturated, one line at half confidence
  reg [DEG_W-1:0] want;
  always @(*) begin
    if (new_conf == CONF_MAX) begin
      want = degree;
    end else if (new_conf == CONF_HALF && degree != {DEG_W{1'b0}}) begin
      want = {{(DEG_W - 1) {1'b0}}, 1'b1};
    end else begin
      want = {DEG_W{1'b0}};
    end
  end

  // First line not yet asked for: off + (run + 1) * stride
  wire [POS_W-1:0] stride_wide = {{(POS_W - STRIDE_W) {new_stride[STRIDE_W-1]}}, new_stride};
  reg  [POS_W-1:0] ahead;
  always @(*) begin
    case (new_run[1:0])
      2'd0: ahead = stride_wide;
      2'd1: ahead = stride_wide << 1;
      2'd2: ahead = (stride_wide << 1) + stride_wide;
      default: ahead = stride_wide << 2;
    endcase
  end

  wire [POS_W-1:0] first = {{(POS_W - OFF_W) {1'b0}}, off} + ahead;
  wire in_page = (first[POS_W-1:OFF_W] == {(POS_W - OFF_W) {1'b0}});
  wire [DEG_W-1:0] run_wide = new_run;
  wire more = (want > run_wide);

  assign start_valid = update & more & in_page;
  assign start_idx = hit_idx;
  assign start_page = page;
  assign start_off = first[OFF_W-1:0];
  assign start_stride = new_stride;
  assign start_count = want - run_wide;

  // A changed stride or a reused entry ends the engine's run on that stream
  assign engine_kill = engine_valid & ((update & ~match & (engine_idx == hit_idx)) |
      (allocate & (engine_idx == victim_idx)));

  assign predict_hit = update & match & (new_conf == CONF_MAX);
  assign predict_miss = update & ~match;

  // --------------------------------------------------------------------------
  // State update
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {N{1'b0}};
      for (entry = 0; entry < N; entry = entry + 1) begin
        age_q[entry] <= entry[SIW-1:0];
      end
    end else begin
      if (allocate) valid_q[victim_idx] <= 1'b1;
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (touch) begin
          if (entry[SIW-1:0] == touch_idx) begin
            age_q[entry] <= {SIW{1'b0}};
          end else if (age_q[entry] < touch_age) begin
            age_q[entry] <= age_q[entry] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (allocate & (victim_idx == entry[SIW-1:0])) begin
        page_q[entry]   <= page;
        last_q[entry]   <= off;
        stride_q[entry] <= {STRIDE_W{1'b0}};
        conf_q[entry]   <= 2'd0;
        run_q[entry]    <= {RUN_W{1'b0}};
      end else if (update & (hit_idx == entry[SIW-1:0])) begin
        last_q[entry]   <= off;
        stride_q[entry] <= new_stride;
        conf_q[entry]   <= new_conf;
        run_q[entry]    <= new_run;
      end else if (issue_valid & (issue_idx == entry[SIW-1:0])) begin
        run_q[entry] <= run_q[entry] + 1'b1;
      end
    end
  end

endmodule
