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
  reg [N-1:0] victim;
  reg [SIW-1:0] hit_idx;
  reg [STRIDE_W-1:0] hit_stride;

  integer entry;
  integer other;
  always @(*) begin
    hit        = {N{1'b0}};
    victim     = {N{1'b0}};
    hit_idx    = {SIW{1'b0}};
    hit_stride = {STRIDE_W{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      hit[entry]    = valid_q[entry] & (page_q[entry] == page);
      victim[entry] = (age_q[entry] == N[SIW-1:0] - 1'b1);
      if (hit[entry]) begin
        hit_idx    = hit_idx | entry[SIW-1:0];
        hit_stride = hit_stride | stride_q[entry];
      end
    end
  end

  wire any_hit = |hit;
  wire allocate = train_valid & ~any_hit & train_miss;
  wire train_hit = train_valid & any_hit;

  // Recency order
  // younger[e][k] is set where entry e was used more recently than entry k.
  // It is formed from the stored ages alone, so that a hit ages the entries
  // behind the page compare through one AND-OR.
  reg [N-1:0] younger[0:N-1];
  reg [N-1:0] age_step;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      for (other = 0; other < N; other = other + 1) begin
        younger[entry][other] = (age_q[entry] < age_q[other]);
      end
      age_step[entry] = allocate | (train_hit & (|(hit & younger[entry])));
    end
  end

  // --------------------------------------------------------------------------
  // Start of a run, per entry
  // --------------------------------------------------------------------------

  // Every entry works out its own start for both outcomes of the stride check
  // from its stored fields, in parallel with the page compare, so that only a
  // one-hot select follows the compare. A stride that is replaced starts no
  // run (its confidence becomes 1), so a start always uses the stored stride.
  integer lane;
  reg [N-1:0] match_entry;
  reg [N-1:0] moved_entry;
  reg [N-1:0] confident_entry;
  reg [N-1:0] start_match_entry;
  reg [N-1:0] start_other_entry;
  reg [OFF_W-1:0] off_match_entry[0:N-1];
  reg [OFF_W-1:0] off_other_entry[0:N-1];
  reg [DEG_W-1:0] count_match_entry[0:N-1];
  reg [DEG_W-1:0] count_other_entry[0:N-1];
  reg [STRIDE_W-1:0] stride_next_entry[0:N-1];
  reg [1:0] conf_next_entry[0:N-1];
  reg [RUN_W-1:0] run_next_entry[0:N-1];

  reg [STRIDE_W-1:0] expect_line;
  reg [1:0] conf_match;
  reg [1:0] conf_other;
  reg [RUN_W-1:0] run_match;
  reg [DEG_W-1:0] want_match;
  reg [DEG_W-1:0] want_other;
  reg [POS_W-1:0] stride_entry;
  reg [POS_W-1:0] ahead_match;
  reg [POS_W-1:0] line_match;
  reg [POS_W-1:0] line_other;

  always @(*) begin
    for (lane = 0; lane < N; lane = lane + 1) begin
      // Stride check
      expect_line = {1'b0, last_q[lane]} + stride_q[lane];
      match_entry[lane] = ({1'b0, off} == expect_line);
      moved_entry[lane] = (off != last_q[lane]);

      // A matching stride saturates from a confidence of 2 or more
      confident_entry[lane] = conf_q[lane][1];

      // Confidence and run
      conf_match = (conf_q[lane] == CONF_MAX) ? CONF_MAX : conf_q[lane] + 1'b1;
      conf_other = (conf_q[lane] == 2'd0) ? 2'd1 : conf_q[lane] - 1'b1;
      run_match = (run_q[lane] == {RUN_W{1'b0}}) ? {RUN_W{1'b0}} : run_q[lane] - 1'b1;
      want_match = want_for(conf_match, degree);

      // Fields after a training hit that moved
      if (match_entry[lane]) begin
        stride_next_entry[lane] = stride_q[lane];
        conf_next_entry[lane]   = conf_match;
        run_next_entry[lane]    = run_match;
      end else begin
        stride_next_entry[lane] = (conf_q[lane] == 2'd0) ? ({1'b0, off} - {1'b0, last_q[lane]}) :
            stride_q[lane];
        conf_next_entry[lane] = conf_other;
        run_next_entry[lane] = {RUN_W{1'b0}};
      end
      want_other   = want_for(conf_other, degree);

      // First line not yet asked for
      stride_entry = {{(POS_W - STRIDE_W) {stride_q[lane][STRIDE_W-1]}}, stride_q[lane]};
      case (run_match[1:0])
        2'd0: ahead_match = stride_entry;
        2'd1: ahead_match = stride_entry << 1;
        2'd2: ahead_match = (stride_entry << 1) + stride_entry;
        default: ahead_match = stride_entry << 2;
      endcase
      line_match = {{(POS_W - OFF_W) {1'b0}}, off} + ahead_match;
      line_other = {{(POS_W - OFF_W) {1'b0}}, off} + stride_entry;

      start_match_entry[lane] = (want_match > run_match) &
          (line_match[POS_W-1:OFF_W] == {(POS_W - OFF_W) {1'b0}});
      start_other_entry[lane] = (want_other != {DEG_W{1'b0}}) &
          (line_other[POS_W-1:OFF_W] == {(POS_W - OFF_W) {1'b0}});
      off_match_entry[lane] = line_match[OFF_W-1:0];
      off_other_entry[lane] = line_other[OFF_W-1:0];
      count_match_entry[lane] = want_match - run_match;
      count_other_entry[lane] = want_other;
    end
  end

  // Degree for a stream: full when saturated, one line at half confidence
  function [DEG_W-1:0] want_for;
    input [1:0] conf;
    input [DEG_W-1:0] full;
    begin
      if (conf == CONF_MAX) begin
        want_for = full;
      end else if (conf == CONF_HALF && full != {DEG_W{1'b0}}) begin
        want_for = {{(DEG_W - 1) {1'b0}}, 1'b1};
      end else begin
        want_for = {DEG_W{1'b0}};
      end
    end
  endfunction

  // Hit select
  reg start_match;
  reg start_other;
  reg [OFF_W-1:0] off_match;
  reg [OFF_W-1:0] off_other;
  reg [DEG_W-1:0] count_match;
  reg [DEG_W-1:0] count_other;

  always @(*) begin
    start_match = 1'b0;
    start_other = 1'b0;
    off_match   = {OFF_W{1'b0}};
    off_other   = {OFF_W{1'b0}};
    count_match = {DEG_W{1'b0}};
    count_other = {DEG_W{1'b0}};
    for (lane = 0; lane < N; lane = lane + 1) begin
      if (hit[lane]) begin
        start_match = start_match | start_match_entry[lane];
        start_other = start_other | start_other_entry[lane];
        off_match   = off_match | off_match_entry[lane];
        off_other   = off_other | off_other_entry[lane];
        count_match = count_match | count_match_entry[lane];
        count_other = count_other | count_other_entry[lane];
      end
    end
  end

  wire match_fast = |(hit & match_entry);
  wire moved_fast = |(hit & moved_entry);
  wire update_fast = train_hit & moved_fast;

  assign start_valid = update_fast & (match_fast ? start_match : start_other);
  assign start_idx = hit_idx;
  assign start_page = page;
  assign start_off = match_fast ? off_match : off_other;
  assign start_stride = hit_stride;
  assign start_count = match_fast ? count_match : count_other;

  // A changed stride or a reused entry ends the engine's run on that stream
  wire [N-1:0] engine_entry = {{(N - 1) {1'b0}}, 1'b1} << engine_idx;
  assign engine_kill = engine_valid & ((update_fast & ~match_fast & (|(hit & engine_entry))) |
      (allocate & (|(victim & engine_entry))));

  assign predict_hit = update_fast & (|(hit & match_entry & confident_entry));
  assign predict_miss = update_fast & ~match_fast;

  // --------------------------------------------------------------------------
  // State update
  // --------------------------------------------------------------------------

  // An issue in the cycle of an update to its own stream is not counted in
  // the run, so that the run stays within the degree. A start in that cycle
  // asks again for the line just issued, and the second request meets the
  // first in the pipe or the MSHR.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {N{1'b0}};
      for (entry = 0; entry < N; entry = entry + 1) begin
        age_q[entry] <= entry[SIW-1:0];
      end
    end else begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (allocate & victim[entry]) valid_q[entry] <= 1'b1;
        if ((allocate & victim[entry]) | (train_hit & hit[entry])) begin
          age_q[entry] <= {SIW{1'b0}};
        end else if (age_step[entry]) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (allocate & victim[entry]) begin
        page_q[entry]   <= page;
        last_q[entry]   <= off;
        stride_q[entry] <= {STRIDE_W{1'b0}};
        conf_q[entry]   <= 2'd0;
        run_q[entry]    <= {RUN_W{1'b0}};
      end else if (train_valid & hit[entry] & moved_entry[entry]) begin
        last_q[entry]   <= off;
        stride_q[entry] <= stride_next_entry[entry];
        conf_q[entry]   <= conf_next_entry[entry];
        run_q[entry]    <= run_next_entry[entry];
      end else if (issue_valid & (issue_idx == entry[SIW-1:0])) begin
        run_q[entry] <= run_q[entry] + 1'b1;
      end
    end
  end

endmodule
