// ============================================================================
// grf_sb_store.v : SB line storage and order matrices
// ============================================================================

module grf_sb_store (
    clk_gated,
    alloc_vec,
    merge_vec,
    entry_live,
    entry_fence_after,
    cmt_line,
    cmt_dword,
    cmt_same,
    cmt_greater,
    sq_cmt_mask,
    sq_cmt_data,
    sq_cmt_ssn,
    entry_line,
    entry_data,
    entry_mask,
    entry_ssn_old,
    entry_ptr,
    entry_older,
    entry_greater,
    entry_same,
    entry_fenced
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_SB_ENTRIES;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SSN_W = GRF_SSN_W;

  input clk_gated;
  input [ENTRIES-1:0] alloc_vec;
  input [ENTRIES-1:0] merge_vec;
  input [ENTRIES-1:0] entry_live;
  input [ENTRIES-1:0] entry_fence_after;
  input [LINE_W-1:0] cmt_line;
  input [2:0] cmt_dword;
  input [ENTRIES-1:0] cmt_same;
  input [ENTRIES-1:0] cmt_greater;
  input [GRF_DW_BYTES-1:0] sq_cmt_mask;
  input [GRF_DATA_W-1:0] sq_cmt_data;
  input [SSN_W-1:0] sq_cmt_ssn;
  output [ENTRIES*LINE_W-1:0] entry_line;
  output [ENTRIES*GRF_LINE_W-1:0] entry_data;
  output [ENTRIES*GRF_LINE_BYTES-1:0] entry_mask;
  output [ENTRIES*SSN_W-1:0] entry_ssn_old;
  output [ENTRIES*SSN_W-1:0] entry_ptr;
  output [ENTRIES*ENTRIES-1:0] entry_older;
  output [ENTRIES*ENTRIES-1:0] entry_greater;
  output [ENTRIES*ENTRIES-1:0] entry_same;
  output [ENTRIES*ENTRIES-1:0] entry_fenced;

  // Store bytes placed in their dword lane
  wire [GRF_LINE_BYTES-1:0] cmt_line_mask = {{(GRF_LINE_BYTES - GRF_DW_BYTES) {1'b0}}, sq_cmt_mask}
                                            << {cmt_dword, 3'b000};
  wire [GRF_LINE_W-1:0] cmt_line_data = {GRF_DW_PER_LINE{sq_cmt_data}};

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  // Every field here changes only on a commit, so the whole block runs on the
  // gated clock. Nothing is reset: a field is read only while its entry is
  // live, and allocation writes all of them.
  genvar entry;
  genvar byte_lane;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [       ENTRIES-1:0] self = {{(ENTRIES - 1) {1'b0}}, 1'b1} << entry;
      wire                      write = alloc_vec[entry] | merge_vec[entry];

      reg  [        LINE_W-1:0] line_q;
      reg  [         SSN_W-1:0] ssn_old_q;
      reg  [         SSN_W-1:0] ptr_q;
      reg  [GRF_LINE_BYTES-1:0] mask_q;
      reg  [    GRF_LINE_W-1:0] data_q;
      reg  [       ENTRIES-1:0] older_q;
      reg  [       ENTRIES-1:0] greater_q;
      reg  [       ENTRIES-1:0] same_q;
      reg  [       ENTRIES-1:0] fenced_q;

      always @(posedge clk_gated) begin
        if (alloc_vec[entry]) begin
          line_q    <= cmt_line;
          ssn_old_q <= sq_cmt_ssn;
          ptr_q     <= sq_cmt_ssn - 1'b1;
          mask_q    <= cmt_line_mask;
        end else if (merge_vec[entry]) begin
          mask_q <= mask_q | cmt_line_mask;
        end
      end

      for (byte_lane = 0; byte_lane < GRF_LINE_BYTES; byte_lane = byte_lane + 1) begin : g_byte
        always @(posedge clk_gated) begin
          if (write && cmt_line_mask[byte_lane]) begin
            data_q[byte_lane*8+:8] <= cmt_line_data[byte_lane*8+:8];
          end
        end
      end

      // Row: this entry against the others. Column: a new entry is younger
      // than this one and compared against its line. Fenced marks the older
      // entries that have a fence marker between them and this one.
      always @(posedge clk_gated) begin
        if (alloc_vec[entry]) begin
          older_q   <= entry_live & ~self;
          greater_q <= cmt_greater & ~self;
          same_q    <= cmt_same & ~self;
          fenced_q  <= entry_live & entry_fence_after & ~self;
        end else begin
          older_q <= older_q & ~alloc_vec;
          greater_q <= (greater_q & ~alloc_vec) |
                       (alloc_vec & {ENTRIES{~cmt_greater[entry] & ~cmt_same[entry]}});
          same_q <= (same_q & ~alloc_vec) | (alloc_vec & {ENTRIES{cmt_same[entry]}});
          fenced_q <= fenced_q & ~alloc_vec;
        end
      end

      assign entry_line[entry*LINE_W+:LINE_W]                 = line_q;
      assign entry_ssn_old[entry*SSN_W+:SSN_W]                = ssn_old_q;
      assign entry_ptr[entry*SSN_W+:SSN_W]                    = ptr_q;
      assign entry_mask[entry*GRF_LINE_BYTES+:GRF_LINE_BYTES] = mask_q;
      assign entry_data[entry*GRF_LINE_W+:GRF_LINE_W]         = data_q;
      assign entry_older[entry*ENTRIES+:ENTRIES]              = older_q;
      assign entry_greater[entry*ENTRIES+:ENTRIES]            = greater_q;
      assign entry_same[entry*ENTRIES+:ENTRIES]               = same_q;
      assign entry_fenced[entry*ENTRIES+:ENTRIES]             = fenced_q;
    end
  endgenerate

endmodule
