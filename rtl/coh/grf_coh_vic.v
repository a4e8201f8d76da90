// ============================================================================
// grf_coh_vic.v : victim way choice with pins and parking
// ============================================================================

module grf_coh_vic (
    clk,
    rst_n,
    dp_vicq_valid_m1,
    dp_vicq_set_m1,
    dp_vicq_mshr_m1,
    dp_vicq_valid_ways_m1,
    dp_vicq_plru_m1,
    dp_vicq_prefetch_m1,
    dp_vicq_reserved_m1,
    coh_pin_q_set,
    coh_mshr_q_idx,
    rrb_pin_mask,
    rrb_pin_ptr,
    rrb_pin_idx,
    rrb_pin_slot_busy,
    mshr_q_kept,
    mshr_q_has_store,
    mshr_q_store_ssn,
    mshr_q_park_spent,
    other_fill,
    coh_vic_valid_m2,
    coh_vic_way_m2,
    coh_vic_park_m2,
    coh_vic_drop_m2,
    coh_repl_park_valid,
    coh_repl_park_idx,
    coh_repl_park_mshr,
    coh_repl_park_ptr
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  input clk;
  input rst_n;
  input dp_vicq_valid_m1;
  input [GRF_SET_W-1:0] dp_vicq_set_m1;
  input [GRF_MSHR_IDX_W-1:0] dp_vicq_mshr_m1;
  input [GRF_WAYS-1:0] dp_vicq_valid_ways_m1;
  input [GRF_PLRU_W-1:0] dp_vicq_plru_m1;
  input dp_vicq_prefetch_m1;
  input [GRF_WAYS-1:0] dp_vicq_reserved_m1;
  output [GRF_SET_W-1:0] coh_pin_q_set;
  output [GRF_MSHR_IDX_W-1:0] coh_mshr_q_idx;
  input [GRF_WAYS-1:0] rrb_pin_mask;
  input [GRF_WAYS*GRF_SSN_W-1:0] rrb_pin_ptr;
  input [GRF_WAYS*GRF_RRB_IDX_W-1:0] rrb_pin_idx;
  input [GRF_WAYS-1:0] rrb_pin_slot_busy;
  input mshr_q_kept;
  input mshr_q_has_store;
  input [GRF_SSN_W-1:0] mshr_q_store_ssn;
  input mshr_q_park_spent;
  input other_fill;
  output reg coh_vic_valid_m2;
  output reg [GRF_WAY_W-1:0] coh_vic_way_m2;
  output reg coh_vic_park_m2;
  output reg coh_vic_drop_m2;
  output reg coh_repl_park_valid;
  output reg [GRF_RRB_IDX_W-1:0] coh_repl_park_idx;
  output reg [GRF_MSHR_IDX_W-1:0] coh_repl_park_mshr;
  output reg [GRF_SSN_W-1:0] coh_repl_park_ptr;

  assign coh_pin_q_set  = dp_vicq_set_m1;
  assign coh_mshr_q_idx = dp_vicq_mshr_m1;

  // --------------------------------------------------------------------------
  // Tree PLRU walk
  // --------------------------------------------------------------------------

  // Nodes are in heap order (children of node n are 2n+1 and 2n+2). A node
  // bit of 0 sends the walk to the lower half of its ways. The walk keeps to
  // the half that holds an eligible way, so it gives the first eligible way in
  // PLRU order; with nothing eligible it gives the plain PLRU way.
  function [GRF_WAY_W-1:0] plru_walk;
    input [GRF_PLRU_W-1:0] plru;
    input [GRF_WAYS-1:0] eligible;
    reg [GRF_WAYS-1:0] usable;
    integer level;
    integer node;
    integer low;
    integer half;
    integer w;
    reg lower_any;
    reg upper_any;
    reg go_upper;
    begin
      usable = (|eligible) ? eligible : {GRF_WAYS{1'b1}};
      node   = 0;
      low    = 0;
      half   = GRF_WAYS / 2;
      for (level = 0; level < GRF_WAY_W; level = level + 1) begin
        lower_any = 1'b0;
        upper_any = 1'b0;
        for (w = 0; w < GRF_WAYS; w = w + 1) begin
          if (usable[w] && w >= low && w < low + half) begin
            lower_any = 1'b1;
          end
          if (usable[w] && w >= low + half && w < low + 2 * half) begin
            upper_any = 1'b1;
          end
        end
        go_upper = plru[node] ? upper_any : !lower_any;
        node     = go_upper ? 2 * node + 2 : 2 * node + 1;
        low      = go_upper ? low + half : low;
        half     = half / 2;
      end
      plru_walk = low[GRF_WAY_W-1:0];
    end
  endfunction

  function ssn_at_or_before;
    input [GRF_SSN_W-1:0] first;
    input [GRF_SSN_W-1:0] second;
    reg [GRF_SSN_W-1:0] distance;
    begin
      distance = second - first;
      ssn_at_or_before = ~distance[GRF_SSN_W-1];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Choice in m1
  // --------------------------------------------------------------------------

  // Ways that another fill has already claimed are never candidates. With no
  // candidate left the query gets no answer and the pipe retries the fill.
  wire [GRF_WAYS-1:0] candidate_ways = ~dp_vicq_reserved_m1;
  wire [GRF_WAYS-1:0] invalid_ways = ~dp_vicq_valid_ways_m1 & ~rrb_pin_mask & candidate_ways;
  wire [GRF_WAYS-1:0] unpinned_ways = ~rrb_pin_mask & candidate_ways;
  wire [GRF_WAY_W-1:0] invalid_way = plru_walk(dp_vicq_plru_m1, invalid_ways);
  wire [GRF_WAY_W-1:0] plru_way = plru_walk(dp_vicq_plru_m1, candidate_ways);
  wire [GRF_WAY_W-1:0] unpinned_way = plru_walk(dp_vicq_plru_m1, unpinned_ways);
  wire [GRF_SSN_W-1:0] plru_ptr = rrb_pin_ptr[plru_way*GRF_SSN_W+:GRF_SSN_W];
  wire [GRF_RRB_IDX_W-1:0] plru_entry = rrb_pin_idx[plru_way*GRF_RRB_IDX_W+:GRF_RRB_IDX_W];

  wire plru_pinned = rrb_pin_mask[plru_way];
  wire store_blocks = mshr_q_has_store && ssn_at_or_before(mshr_q_store_ssn, plru_ptr);
  wire may_park = !mshr_q_kept && !mshr_q_park_spent && !other_fill && !store_blocks &&
      !rrb_pin_slot_busy[plru_way];

  reg [GRF_WAY_W-1:0] way_m1;
  reg found_m1;
  reg park_m1;
  reg drop_m1;

  always @(*) begin
    found_m1 = 1'b1;
    park_m1  = 1'b0;
    drop_m1  = 1'b0;
    if (|invalid_ways) begin
      way_m1 = invalid_way;
    end else if (~|candidate_ways) begin
      way_m1   = plru_way;
      found_m1 = 1'b0;
    end else if (!plru_pinned) begin
      way_m1 = plru_way;
    end else if (dp_vicq_prefetch_m1) begin
      way_m1  = plru_way;
      drop_m1 = 1'b1;
    end else if (may_park) begin
      way_m1  = plru_way;
      park_m1 = 1'b1;
    end else begin
      way_m1   = unpinned_way;
      found_m1 = |unpinned_ways;
    end
  end

  // --------------------------------------------------------------------------
  // Answer in m2
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_vic_valid_m2    <= 1'b0;
      coh_vic_way_m2      <= {GRF_WAY_W{1'b0}};
      coh_vic_park_m2     <= 1'b0;
      coh_vic_drop_m2     <= 1'b0;
      coh_repl_park_valid <= 1'b0;
      coh_repl_park_idx   <= {GRF_RRB_IDX_W{1'b0}};
      coh_repl_park_mshr  <= {GRF_MSHR_IDX_W{1'b0}};
      coh_repl_park_ptr   <= {GRF_SSN_W{1'b0}};
    end else begin
      coh_vic_valid_m2    <= dp_vicq_valid_m1 && found_m1;
      coh_repl_park_valid <= dp_vicq_valid_m1 && park_m1;
      if (dp_vicq_valid_m1) begin
        coh_vic_way_m2     <= way_m1;
        coh_vic_park_m2    <= park_m1;
        coh_vic_drop_m2    <= drop_m1;
        coh_repl_park_idx  <= plru_entry;
        coh_repl_park_mshr <= dp_vicq_mshr_m1;
        coh_repl_park_ptr  <= plru_ptr;
      end
    end
  end

endmodule
