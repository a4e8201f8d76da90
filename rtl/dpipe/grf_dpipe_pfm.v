// ============================================================================
// grf_dpipe_pfm.v : first demand use of prefetched lines
// ============================================================================

module grf_dpipe_pfm (
    clk,
    rst_n,
    use_valid,
    use_set,
    use_way,
    pfm_q,
    clr_valid,
    clr_set,
    clr_way
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer SOURCES = 4;
  localparam integer ENTRIES = GRF_SETS * GRF_WAYS;
  localparam integer ENTRY_W = GRF_SET_W + GRF_WAY_W;

  input clk;
  input rst_n;

  // Uses in source order: load pipes, drain, AMO
  input [SOURCES-1:0] use_valid;
  input [SOURCES*GRF_SET_W-1:0] use_set;
  input [SOURCES*GRF_WAY_W-1:0] use_way;
  input [ENTRIES-1:0] pfm_q;

  // Marker clear, one cycle after the use
  output reg clr_valid;
  output reg [GRF_SET_W-1:0] clr_set;
  output reg [GRF_WAY_W-1:0] clr_way;

  // --------------------------------------------------------------------------
  // Marked lines among the uses
  // --------------------------------------------------------------------------

  // The marker is cleared a cycle after its use, so the entry waiting for
  // that clear counts as unmarked. The lookup needs only registers, and the
  // late use strobes just pick the first source.
  reg     [SOURCES-1:0] marked;
  reg     [SOURCES-1:0] taken;
  reg     [ENTRY_W-1:0] entry;
  integer               source;

  always @(*) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      entry = {use_set[source*GRF_SET_W+:GRF_SET_W], use_way[source*GRF_WAY_W+:GRF_WAY_W]};
      marked[source] = pfm_q[entry] && !(clr_valid && entry == {clr_set, clr_way});
    end
    taken = use_valid & marked;
  end

  // --------------------------------------------------------------------------
  // Clear register
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid <= 1'b0;
    end else begin
      clr_valid <= |taken;
    end
  end

  always @(posedge clk) begin
    for (source = SOURCES - 1; source >= 0; source = source - 1) begin
      if (taken[source]) begin
        clr_set <= use_set[source*GRF_SET_W+:GRF_SET_W];
        clr_way <= use_way[source*GRF_WAY_W+:GRF_WAY_W];
      end
    end
  end

endmodule
