// ============================================================================
// grf_rrb_pin.v : pinned ways for victim choice, youngest pointer
// ============================================================================

module grf_rrb_pin (
    clk,
    rst_n,
    coh_pin_q_set,
    rrb_pin_mask,
    rrb_pin_ptr,
    rrb_pin_idx,
    rrb_pin_slot_busy,
    coh_repl_park_valid,
    coh_repl_park_idx,
    entry_valid,
    entry_rel,
    entry_repl,
    entry_set,
    entry_way,
    entry_ptr,
    grant_ptr_valid,
    grant_ptr,
    rrb_max_ptr,
    rrb_max_ptr_valid
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_RRB_ENTRIES;
  localparam integer IDX_W = GRF_RRB_IDX_W;
  localparam integer SET_W = GRF_SET_W;
  localparam integer WAYS = GRF_WAYS;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer LEAVES = 1 << IDX_W;
  localparam integer NODES = 2 * LEAVES - 1;
  localparam integer PARTS = (IDX_W > 2) ? (1 << (IDX_W - 2)) : 1;

  input clk;
  input rst_n;
  input [SET_W-1:0] coh_pin_q_set;
  output reg [WAYS-1:0] rrb_pin_mask;
  output reg [WAYS*SSN_W-1:0] rrb_pin_ptr;
  output reg [WAYS*IDX_W-1:0] rrb_pin_idx;
  output reg [WAYS-1:0] rrb_pin_slot_busy;
  input coh_repl_park_valid;
  input [IDX_W-1:0] coh_repl_park_idx;
  input [ENTRIES-1:0] entry_valid;
  input [ENTRIES-1:0] entry_rel;
  input [ENTRIES-1:0] entry_repl;
  input [ENTRIES*SET_W-1:0] entry_set;
  input [ENTRIES*WAY_W-1:0] entry_way;
  input [ENTRIES*SSN_W-1:0] entry_ptr;
  input [1:0] grant_ptr_valid;
  input [2*SSN_W-1:0] grant_ptr;
  output [SSN_W-1:0] rrb_max_ptr;
  output rrb_max_ptr_valid;

  function ssn_before;
    input [SSN_W-1:0] earlier;
    input [SSN_W-1:0] later;
    reg [SSN_W-1:0] distance;
    begin
      distance   = later - earlier;
      ssn_before = (distance != {SSN_W{1'b0}}) && !distance[SSN_W-1];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Pin query
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] parking = {{(ENTRIES - 1) {1'b0}}, coh_repl_park_valid} << coh_repl_park_idx;
  wire [ENTRIES-1:0] in_set;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_set
      assign in_set[entry] = entry_valid[entry] && (entry_set[entry*SET_W+:SET_W] == coh_pin_q_set);
    end
  endgenerate

  integer scan;
  integer way;

  always @(*) begin
    rrb_pin_mask = {WAYS{1'b0}};
    rrb_pin_ptr = {(WAYS * SSN_W) {1'b0}};
    rrb_pin_idx = {(WAYS * IDX_W) {1'b0}};
    rrb_pin_slot_busy = {WAYS{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
        if (in_set[scan] && entry_way[scan*WAY_W+:WAY_W] == way[WAY_W-1:0]) begin
          rrb_pin_mask[way] = 1'b1;
          rrb_pin_ptr[way*SSN_W+:SSN_W] = rrb_pin_ptr[way*SSN_W+:SSN_W] | entry_ptr[scan*SSN_W+:SSN_W];
          rrb_pin_idx[way*IDX_W+:IDX_W] = rrb_pin_idx[way*IDX_W+:IDX_W] | scan[IDX_W-1:0];
          rrb_pin_slot_busy[way] = rrb_pin_slot_busy[way] | entry_rel[scan] | entry_repl[scan] | parking[scan];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Youngest pointer
  // --------------------------------------------------------------------------

  // The tree over the entries takes two cycles, and the pointers granted in
  // those cycles are merged on the way. Entries freed or clamped since then
  // still count, which only makes the answer younger than needed for up to
  // three cycles.
  wire [NODES-1:PARTS-1] node_valid;
  wire [NODES*SSN_W-1:(PARTS-1)*SSN_W] node_ptr;

  genvar node;
  generate
    for (node = 0; node < LEAVES; node = node + 1) begin : g_leaf
      if (node < ENTRIES) begin : g_used
        assign node_valid[LEAVES-1+node] = entry_valid[node];
        assign node_ptr[(LEAVES-1+node)*SSN_W+:SSN_W] = entry_ptr[node*SSN_W+:SSN_W];
      end else begin : g_pad
        assign node_valid[LEAVES-1+node] = 1'b0;
        assign node_ptr[(LEAVES-1+node)*SSN_W+:SSN_W] = {SSN_W{1'b0}};
      end
    end
    for (node = PARTS - 1; node < LEAVES - 1; node = node + 1) begin : g_node
      wire left_valid = node_valid[2*node+1];
      wire right_valid = node_valid[2*node+2];
      wire [SSN_W-1:0] left_ptr = node_ptr[(2*node+1)*SSN_W+:SSN_W];
      wire [SSN_W-1:0] right_ptr = node_ptr[(2*node+2)*SSN_W+:SSN_W];
      wire take_right = right_valid && (!left_valid || ssn_before(left_ptr, right_ptr));
      assign node_valid[node] = left_valid || right_valid;
      assign node_ptr[node*SSN_W+:SSN_W] = take_right ? right_ptr : left_ptr;
    end
  endgenerate

  // First cycle: one partial per group of leaves
  reg [PARTS-1:0] part_valid_q;
  reg [PARTS*SSN_W-1:0] part_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= {PARTS{1'b0}};
      part_ptr_q   <= {(PARTS * SSN_W) {1'b0}};
    end else begin
      part_valid_q <= node_valid[PARTS-1+:PARTS];
      part_ptr_q   <= node_ptr[(PARTS-1)*SSN_W+:PARTS*SSN_W];
    end
  end

  // Second cycle: the partials, and the pointers granted a cycle before
  wire [2*PARTS-2:0] top_valid;
  wire [(2*PARTS-1)*SSN_W-1:0] top_ptr;

  assign top_valid[PARTS-1+:PARTS] = part_valid_q;
  assign top_ptr[(PARTS-1)*SSN_W+:PARTS*SSN_W] = part_ptr_q;

  generate
    for (node = 0; node < PARTS - 1; node = node + 1) begin : g_top
      wire left_valid = top_valid[2*node+1];
      wire right_valid = top_valid[2*node+2];
      wire [SSN_W-1:0] left_ptr = top_ptr[(2*node+1)*SSN_W+:SSN_W];
      wire [SSN_W-1:0] right_ptr = top_ptr[(2*node+2)*SSN_W+:SSN_W];
      wire take_right = right_valid && (!left_valid || ssn_before(left_ptr, right_ptr));
      assign top_valid[node] = left_valid || right_valid;
      assign top_ptr[node*SSN_W+:SSN_W] = take_right ? right_ptr : left_ptr;
    end
  endgenerate

  wire [SSN_W-1:0] grant_a_ptr = grant_ptr[0+:SSN_W];
  wire [SSN_W-1:0] grant_b_ptr = grant_ptr[SSN_W+:SSN_W];
  wire grant_take_b = grant_ptr_valid[1] && (!grant_ptr_valid[0] || ssn_before(
      grant_a_ptr, grant_b_ptr
  ));

  reg grant_valid_q;
  reg [SSN_W-1:0] grant_ptr_q;
  reg [SSN_W-1:0] max_ptr_q;

  wire merge_grant = grant_valid_q && (!top_valid[0] || ssn_before(top_ptr[0+:SSN_W], grant_ptr_q));

  // Output pointer
  // The youngest of the merged tree and the pointers granted is chosen a
  // cycle ahead and kept in max_ptr_q, so that the units reading rrb_max_ptr
  // start from a flop. Each candidate of the merged pointer is compared with
  // each granted pointer beside the selects.
  wire [SSN_W-1:0] grant_next = grant_take_b ? grant_b_ptr : grant_a_ptr;
  wire [SSN_W-1:0] merged_next = merge_grant ? grant_ptr_q : top_ptr[0+:SSN_W];
  wire grant_valid_next = |grant_ptr_valid;
  wire merged_valid_next = top_valid[0] || grant_valid_q;

  wire held_before_a = ssn_before(grant_ptr_q, grant_a_ptr);
  wire held_before_b = ssn_before(grant_ptr_q, grant_b_ptr);
  wire tree_before_a = ssn_before(top_ptr[0+:SSN_W], grant_a_ptr);
  wire tree_before_b = ssn_before(top_ptr[0+:SSN_W], grant_b_ptr);
  wire merged_before_grant = merge_grant ? (grant_take_b ? held_before_b : held_before_a) :
      (grant_take_b ? tree_before_b : tree_before_a);
  wire youngest_next = grant_valid_next && (!merged_valid_next || merged_before_grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_ptr_q   <= {SSN_W{1'b0}};
      max_ptr_q     <= {SSN_W{1'b0}};
    end else begin
      grant_valid_q <= grant_valid_next;
      grant_ptr_q   <= grant_next;
      max_ptr_q     <= youngest_next ? grant_next : merged_next;
    end
  end

  assign rrb_max_ptr = max_ptr_q;
  assign rrb_max_ptr_valid = |entry_valid;

endmodule
