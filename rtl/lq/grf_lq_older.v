// ============================================================================
// grf_lq_older.v : older-entry scan over the load queue
// ============================================================================

module grf_lq_older (
    request,
    from_head,
    older
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_LQ_ENTRIES;
  localparam integer IDX_W = GRF_LQ_IDX_W;

  input [ENTRIES-1:0] request;
  input [ENTRIES-1:0] from_head;
  output [ENTRIES-1:0] older;

  // --------------------------------------------------------------------------
  // Split at the head
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] upper = request & from_head;
  wire [ENTRIES-2:0] lower = request[ENTRIES-2:0] & ~from_head[ENTRIES-2:0];

  // --------------------------------------------------------------------------
  // Exclusive prefix OR, log depth
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] upper_scan[0:IDX_W];
  wire [ENTRIES-1:0] lower_scan[0:IDX_W];

  assign upper_scan[0] = {upper[ENTRIES-2:0], 1'b0};
  assign lower_scan[0] = {lower, 1'b0};

  genvar level;
  generate
    for (level = 0; level < IDX_W; level = level + 1) begin : g_level
      assign upper_scan[level+1] = upper_scan[level] | (upper_scan[level] << (1 << level));
      assign lower_scan[level+1] = lower_scan[level] | (lower_scan[level] << (1 << level));
    end
  endgenerate

  // Entries below the head are younger than every entry from the head up.
  assign older = (from_head & upper_scan[IDX_W]) |
                 (~from_head & (lower_scan[IDX_W] | {ENTRIES{|upper}}));

endmodule
