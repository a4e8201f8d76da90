// ============================================================================
// grf_sq_fwd.v : store-to-load forwarding for one load pipe
// ============================================================================

module grf_sq_fwd (
    clk,
    rst_n,
    lookup_valid_s1,
    lookup_dw_addr_s1,
    lookup_mask_s1,
    lookup_ptr_s1,
    entry_forwardable,
    entry_dw_addr,
    entry_ssn,
    entry_mask,
    entry_data,
    entry_data_valid,
    entry_atomic,
    from_head,
    fwd_mask_s2,
    fwd_data_s2,
    fwd_partial_s2,
    fwd_nodata_s2,
    fwd_wait_idx_s2,
    fwd_ssn_s2
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer IW = GRF_SQ_IDX_W;
  localparam integer SW = GRF_SSN_W;
  localparam integer DW = GRF_DW_ADDR_W;
  localparam integer XW = GRF_DATA_W;
  localparam integer BYTES = GRF_DW_BYTES;

  input clk;
  input rst_n;
  input lookup_valid_s1;
  input [DW-1:0] lookup_dw_addr_s1;
  input [BYTES-1:0] lookup_mask_s1;
  input [SW-1:0] lookup_ptr_s1;
  input [N-1:0] entry_forwardable;
  input [N*DW-1:0] entry_dw_addr;
  input [N*SW-1:0] entry_ssn;
  input [N*BYTES-1:0] entry_mask;
  input [N*XW-1:0] entry_data;
  input [N-1:0] entry_data_valid;
  input [N-1:0] entry_atomic;
  input [N-1:0] from_head;
  output [BYTES-1:0] fwd_mask_s2;
  output [XW-1:0] fwd_data_s2;
  output fwd_partial_s2;
  output fwd_nodata_s2;
  output [IW-1:0] fwd_wait_idx_s2;
  output [SW-1:0] fwd_ssn_s2;

  function [IW-1:0] encode;
    input [N-1:0] onehot;
    integer position;
    begin
      encode = {IW{1'b0}};
      for (position = 0; position < N; position = position + 1) begin
        if (onehot[position]) begin
          encode = encode | position[IW-1:0];
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // s1 compare
  // --------------------------------------------------------------------------

  wire [N-1:0] match_s1;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_compare
      wire [SW-1:0] distance = lookup_ptr_s1 - entry_ssn[entry*SW+:SW];
      wire          older = ~distance[SW-1];
      wire          same_dword = (entry_dw_addr[entry*DW+:DW] == lookup_dw_addr_s1);
      wire          overlap = |(entry_mask[entry*BYTES+:BYTES] & lookup_mask_s1);

      assign match_s1[entry] = entry_forwardable[entry] & older & same_dword & overlap;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // s1 per-byte source
  // --------------------------------------------------------------------------

  // The youngest source of each byte is chosen in s1, where the compare leaves
  // most of the cycle, so that the replay flags of s2 need no scan.
  // The mask and age order of a matching entry cannot change before s2.
  wire [  BYTES-1:0] covered_s1;
  wire [N*BYTES-1:0] source_by_byte_s1;
  wire [      N-1:0] supplier_s1;

  genvar lane;
  generate
    for (lane = 0; lane < BYTES; lane = lane + 1) begin : g_byte
      wire [N-1:0] candidates;

      for (entry = 0; entry < N; entry = entry + 1) begin : g_candidate
        assign candidates[entry] = match_s1[entry] & entry_mask[entry*BYTES+lane] &
            lookup_mask_s1[lane];
      end

      grf_sq_pick #(
          .ENTRIES (N),
          .YOUNGEST(1)
      ) u_youngest (
          .request  (candidates),
          .from_head(from_head),
          .grant    (source_by_byte_s1[lane*N+:N])
      );

      assign covered_s1[lane] = |candidates;
    end
  endgenerate

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_supplier
      wire [BYTES-1:0] column;
      for (lane = 0; lane < BYTES; lane = lane + 1) begin : g_lane
        assign column[lane] = source_by_byte_s1[lane*N+entry];
      end
      assign supplier_s1[entry] = |column;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // s1 to s2 registers
  // --------------------------------------------------------------------------

  reg               valid_s2;
  reg [  BYTES-1:0] covered_s2;
  reg [N*BYTES-1:0] source_by_byte_s2;
  reg [      N-1:0] supplier_s2;
  reg [      N-1:0] match_s2;
  reg [  BYTES-1:0] load_mask_s2;
  reg [      N-1:0] from_head_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2          <= 1'b0;
      covered_s2        <= {BYTES{1'b0}};
      source_by_byte_s2 <= {(N * BYTES) {1'b0}};
      supplier_s2       <= {N{1'b0}};
      match_s2          <= {N{1'b0}};
    end else begin
      valid_s2          <= lookup_valid_s1;
      covered_s2        <= lookup_valid_s1 ? covered_s1 : {BYTES{1'b0}};
      source_by_byte_s2 <= lookup_valid_s1 ? source_by_byte_s1 : {(N * BYTES) {1'b0}};
      supplier_s2       <= lookup_valid_s1 ? supplier_s1 : {N{1'b0}};
      match_s2          <= lookup_valid_s1 ? match_s1 : {N{1'b0}};
    end
  end

  // The age order is taken at s1, because the head can move before s2
  always @(posedge clk) begin
    if (lookup_valid_s1) begin
      load_mask_s2 <= lookup_mask_s1;
      from_head_s2 <= from_head;
    end
  end

  // --------------------------------------------------------------------------
  // s2 data merge
  // --------------------------------------------------------------------------

  wire [BYTES-1:0] byte_atomic;
  wire [   XW-1:0] byte_data;

  generate
    for (lane = 0; lane < BYTES; lane = lane + 1) begin : g_merge
      wire [      N-1:0] source = source_by_byte_s2[lane*N+:N];
      wire [8*(N+1)-1:0] data_or;

      assign data_or[7:0] = 8'd0;
      for (entry = 0; entry < N; entry = entry + 1) begin : g_data
        assign data_or[(entry+1)*8+:8] = data_or[entry*8+:8] |
            ({8{source[entry]}} & entry_data[entry*XW+lane*8+:8]);
      end

      assign byte_data[lane*8+:8] = data_or[N*8+:8];
      assign byte_atomic[lane] = |(source & entry_atomic);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // s2 oldest supplier, youngest match and wait entry
  // --------------------------------------------------------------------------

  // The LQ's order check takes a load as safe from a late store only if every
  // byte came from that store or a younger one, so it needs the oldest
  // supplier, not the youngest.
  wire [N-1:0] oldest_supplier;
  wire [N-1:0] youngest;
  wire [N-1:0] nodata_request = supplier_s2 & ~entry_data_valid;
  wire [N-1:0] nodata_pick;
  wire         any_nodata = |nodata_request;

  grf_sq_pick #(
      .ENTRIES (N),
      .YOUNGEST(0)
  ) u_oldest_supplier (
      .request  (supplier_s2),
      .from_head(from_head_s2),
      .grant    (oldest_supplier)
  );

  grf_sq_pick #(
      .ENTRIES (N),
      .YOUNGEST(1)
  ) u_youngest_match (
      .request  (match_s2),
      .from_head(from_head_s2),
      .grant    (youngest)
  );

  grf_sq_pick #(
      .ENTRIES (N),
      .YOUNGEST(0)
  ) u_nodata_pick (
      .request  (nodata_request),
      .from_head(from_head_s2),
      .grant    (nodata_pick)
  );

  reg [SW-1:0] supplier_ssn;
  integer slot;
  always @(*) begin
    supplier_ssn = {SW{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      supplier_ssn = supplier_ssn | ({SW{oldest_supplier[slot]}} & entry_ssn[slot*SW+:SW]);
    end
  end

  // --------------------------------------------------------------------------
  // Outcome
  // --------------------------------------------------------------------------

  // A byte whose youngest source is an AMO or SC cannot be forwarded, so the
  // load replays as for a partial overlap.
  wire some_covered = |covered_s2;
  wire partial = valid_s2 & some_covered &
      ((covered_s2 != load_mask_s2) | (|(covered_s2 & byte_atomic)));
  wire nodata = valid_s2 & ~partial & any_nodata;

  assign fwd_partial_s2 = partial;
  assign fwd_nodata_s2 = nodata;
  assign fwd_mask_s2 = (valid_s2 & ~partial & ~nodata) ? covered_s2 : {BYTES{1'b0}};
  assign fwd_data_s2 = byte_data;
  assign fwd_wait_idx_s2 = nodata ? encode(nodata_pick) : encode(youngest);
  assign fwd_ssn_s2 = supplier_ssn;

endmodule
