// ============================================================================
// grf_sb_fwd.v : SB store-to-load forwarding for one load pipe
// ============================================================================

module grf_sb_fwd (
    clk,
    rst_n,
    fwd_valid_s1,
    fwd_dw_addr_s1,
    fwd_mask_s1,
    entry_live,
    entry_line,
    entry_mask,
    entry_data,
    entry_older,
    fwd_mask_s2,
    fwd_data_s2
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_SB_ENTRIES;
  localparam integer LINE_W = GRF_LINE_ADDR_W;

  input clk;
  input rst_n;
  input fwd_valid_s1;
  input [GRF_DW_ADDR_W-1:0] fwd_dw_addr_s1;
  input [GRF_DW_BYTES-1:0] fwd_mask_s1;
  input [ENTRIES-1:0] entry_live;
  input [ENTRIES*LINE_W-1:0] entry_line;
  input [ENTRIES*GRF_LINE_BYTES-1:0] entry_mask;
  input [ENTRIES*GRF_LINE_W-1:0] entry_data;
  input [ENTRIES*ENTRIES-1:0] entry_older;
  output [GRF_DW_BYTES-1:0] fwd_mask_s2;
  output [GRF_DATA_W-1:0] fwd_data_s2;

  wire [      LINE_W-1:0] lookup_line = fwd_dw_addr_s1[GRF_DW_ADDR_W-1:3];

  // --------------------------------------------------------------------------
  // s1: line CAM
  // --------------------------------------------------------------------------

  wire [     ENTRIES-1:0] match_s1;
  reg  [     ENTRIES-1:0] match_s2_q;
  reg  [             2:0] dword_s2_q;
  reg  [GRF_DW_BYTES-1:0] load_mask_s2_q;

  genvar entry;
  genvar other;
  genvar byte_lane;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_cam
      assign match_s1[entry] = fwd_valid_s1 & entry_live[entry] &
                               (entry_line[entry*LINE_W+:LINE_W] == lookup_line);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_s2_q     <= {ENTRIES{1'b0}};
      dword_s2_q     <= 3'd0;
      load_mask_s2_q <= {GRF_DW_BYTES{1'b0}};
    end else begin
      match_s2_q     <= match_s1;
      dword_s2_q     <= fwd_dw_addr_s1[2:0];
      load_mask_s2_q <= fwd_mask_s1;
    end
  end

  // --------------------------------------------------------------------------
  // s2: youngest entry per byte
  // --------------------------------------------------------------------------

  // An entry freed since s1 is left out: its store was written early enough
  // for the load's own array read to see it.
  wire [ENTRIES-1:0] source = match_s2_q & entry_live;
  wire [ENTRIES*GRF_DW_BYTES-1:0] lane_bytes;
  wire [ENTRIES*GRF_DATA_W-1:0] lane_data;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_lane
      wire [GRF_LINE_BYTES-1:0] mask = entry_mask[entry*GRF_LINE_BYTES+:GRF_LINE_BYTES];
      wire [GRF_LINE_W-1:0] data = entry_data[entry*GRF_LINE_W+:GRF_LINE_W];
      assign lane_bytes[entry*GRF_DW_BYTES+:GRF_DW_BYTES] =
          mask[dword_s2_q*GRF_DW_BYTES+:GRF_DW_BYTES] & load_mask_s2_q & {GRF_DW_BYTES{source[entry]}};
      assign lane_data[entry*GRF_DATA_W+:GRF_DATA_W] = data[dword_s2_q*GRF_DATA_W+:GRF_DATA_W];
    end
  endgenerate

  generate
    for (byte_lane = 0; byte_lane < GRF_DW_BYTES; byte_lane = byte_lane + 1) begin : g_byte
      wire    [ENTRIES-1:0] holder;
      wire    [ENTRIES-1:0] youngest;
      reg     [        7:0] byte_data;
      integer               scan;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_holder
        assign holder[entry] = lane_bytes[entry*GRF_DW_BYTES+byte_lane];
      end

      // An entry supplies the byte when no younger holder exists; entry j is
      // younger than entry k when row j of the age matrix marks k older.
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_youngest
        wire [ENTRIES-1:0] younger;
        for (other = 0; other < ENTRIES; other = other + 1) begin : g_column
          assign younger[other] = entry_older[other*ENTRIES+entry];
        end
        assign youngest[entry] = holder[entry] & ~|(holder & younger);
      end

      always @(*) begin
        byte_data = 8'd0;
        for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
          byte_data = byte_data | ({8{youngest[scan]}} & lane_data[scan*GRF_DATA_W+byte_lane*8+:8]);
        end
      end

      assign fwd_mask_s2[byte_lane] = |holder;
      assign fwd_data_s2[byte_lane*8+:8] = byte_data;
    end
  endgenerate

endmodule
