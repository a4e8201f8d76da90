// ============================================================================
// grf_l2_pipe_vic.v : L2 victim way in PLRU order
// ============================================================================

module grf_l2_pipe_vic (
    plru,
    valid_ways,
    candidates,
    victim_found,
    victim_way
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer WAYS = GRF_L2_WAYS;
  localparam integer WAY_W = GRF_L2_WAY_W;
  localparam integer PLRU_W = GRF_L2_PLRU_W;

  input [PLRU_W-1:0] plru;
  input [WAYS-1:0] valid_ways;
  input [WAYS-1:0] candidates;
  output victim_found;
  output [WAY_W-1:0] victim_way;

  // --------------------------------------------------------------------------
  // Tree PLRU walk
  // --------------------------------------------------------------------------

  // Nodes are in heap order (children of node n are 2n+1 and 2n+2), and a
  // node bit of 0 sends the walk to the lower half of its ways. The walk keeps
  // to a half that holds an eligible way, so it gives the first eligible way
  // in PLRU order, and the PLRU way itself when that one is eligible.
  function [WAY_W-1:0] plru_walk;
    input [PLRU_W-1:0] bits;
    input [WAYS-1:0] eligible;
    integer level;
    integer node;
    integer low;
    integer half;
    integer way;
    reg lower_any;
    reg upper_any;
    reg go_upper;
    begin
      node = 0;
      low  = 0;
      half = WAYS / 2;
      for (level = 0; level < WAY_W; level = level + 1) begin
        lower_any = 1'b0;
        upper_any = 1'b0;
        for (way = 0; way < WAYS; way = way + 1) begin
          if (eligible[way] && way >= low && way < low + half) begin
            lower_any = 1'b1;
          end
          if (eligible[way] && way >= low + half && way < low + 2 * half) begin
            upper_any = 1'b1;
          end
        end
        go_upper = bits[node] ? upper_any : !lower_any;
        node     = go_upper ? 2 * node + 2 : 2 * node + 1;
        low      = go_upper ? low + half : low;
        half     = half / 2;
      end
      plru_walk = low[WAY_W-1:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Choice
  // --------------------------------------------------------------------------

  wire [WAYS-1:0] invalid_candidates = candidates & ~valid_ways;
  wire [WAYS-1:0] pick_from = (|invalid_candidates) ? invalid_candidates : candidates;

  assign victim_found = |candidates;
  assign victim_way   = plru_walk(plru, pick_from);

endmodule
