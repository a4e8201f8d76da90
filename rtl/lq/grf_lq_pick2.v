// ============================================================================
// grf_lq_pick2.v : oldest two requests of the load queue
// ============================================================================

module grf_lq_pick2 (
    request,
    from_head,
    first,
    second
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_LQ_ENTRIES;
  localparam integer IDX_W = GRF_LQ_IDX_W;

  input [ENTRIES-1:0] request;
  input [ENTRIES-1:0] from_head;
  output [ENTRIES-1:0] first;
  output [ENTRIES-1:0] second;

  // --------------------------------------------------------------------------
  // Split at the head
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] upper = request & from_head;
  wire [ENTRIES-2:0] lower = request[ENTRIES-2:0] & ~from_head[ENTRIES-2:0];

  // --------------------------------------------------------------------------
  // Exclusive prefix count saturating at two
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] upper_one[0:IDX_W];
  wire [ENTRIES-1:0] upper_two[0:IDX_W];
  wire [ENTRIES-1:0] lower_one[0:IDX_W];
  wire [ENTRIES-1:0] lower_two[0:IDX_W];

  assign upper_one[0] = {upper[ENTRIES-2:0], 1'b0};
  assign upper_two[0] = {ENTRIES{1'b0}};
  assign lower_one[0] = {lower, 1'b0};
  assign lower_two[0] = {ENTRIES{1'b0}};

  genvar level;
  generate
    for (level = 0; level < IDX_W; level = level + 1) begin : g_level
      localparam integer DISTANCE = 1 << level;
      assign upper_one[level+1] = upper_one[level] | (upper_one[level] << DISTANCE);
      assign upper_two[level+1] = upper_two[level] | (upper_two[level] << DISTANCE) |
                                  (upper_one[level] & (upper_one[level] << DISTANCE));
      assign lower_one[level+1] = lower_one[level] | (lower_one[level] << DISTANCE);
      assign lower_two[level+1] = lower_two[level] | (lower_two[level] << DISTANCE) |
                                  (lower_one[level] & (lower_one[level] << DISTANCE));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Combine around the wrap
  // --------------------------------------------------------------------------

  wire upper_any = upper_one[IDX_W][ENTRIES-1] | upper[ENTRIES-1];
  wire upper_many = upper_two[IDX_W][ENTRIES-1] | (upper_one[IDX_W][ENTRIES-1] & upper[ENTRIES-1]);

  wire [ENTRIES-1:0] older_one = (from_head & upper_one[IDX_W]) |
                                 (~from_head & (lower_one[IDX_W] | {ENTRIES{upper_any}}));
  wire [ENTRIES-1:0] older_two = (from_head & upper_two[IDX_W]) |
                                 (~from_head & (lower_two[IDX_W] | {ENTRIES{upper_many}} |
                                                ({ENTRIES{upper_any}} & lower_one[IDX_W])));

  assign first  = request & ~older_one;
  assign second = request & older_one & ~older_two;

endmodule
