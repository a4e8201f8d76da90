// ============================================================================
// grf_l2_pipe_array.v : L2 tag banks, state record and set-valid bits
// ============================================================================

module grf_l2_pipe_array (
    clk,
    rst_n,
    t0_read,
    t0_set,
    t1_set,
    t1_tag_row,
    t1_rec_row,
    t1_set_valid,
    t2_tag_write,
    t2_rec_write,
    t2_set,
    t2_tag_row,
    t2_rec_row
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer SETS = GRF_L2_SETS;
  localparam integer SET_W = GRF_L2_SET_W;
  localparam integer TAG_BANKS = GRF_L2_TAG_BANKS;
  localparam integer TAG_BANK_W = GRF_L2_TAG_BANK_W;
  localparam integer TAG_ROWS = GRF_L2_TAG_ROWS;
  localparam integer TAG_ROW_W = GRF_L2_TAG_ROW_W;
  // Small proof sets leave tags wider than the 32-bit slot of the macro row
  localparam integer SLOT_W = (GRF_L2_TAG_W > GRF_L2_TAG_SLOT_W) ? GRF_L2_TAG_W : GRF_L2_TAG_SLOT_W;
  localparam integer TAG_LINE_W = GRF_L2_WAYS * SLOT_W;
  localparam integer REC_BANKS = GRF_L2_REC_BANKS;
  localparam integer REC_BANK_W = GRF_L2_REC_BANK_W;
  localparam integer REC_ROWS = GRF_L2_REC_ROWS;
  localparam integer REC_ROW_W = GRF_L2_REC_ROW_W;
  localparam integer REC_W = GRF_L2_REC_W;

  input clk;
  input rst_n;
  input t0_read;
  input [SET_W-1:0] t0_set;
  input [SET_W-1:0] t1_set;
  output [TAG_LINE_W-1:0] t1_tag_row;
  output [REC_W-1:0] t1_rec_row;
  output t1_set_valid;
  input t2_tag_write;
  input t2_rec_write;
  input [SET_W-1:0] t2_set;
  input [TAG_LINE_W-1:0] t2_tag_row;
  input [REC_W-1:0] t2_rec_row;

  // --------------------------------------------------------------------------
  // Set fields
  // --------------------------------------------------------------------------

  wire [TAG_BANK_W-1:0] t0_tag_bank = t0_set[SET_W-1-:TAG_BANK_W];
  wire [TAG_ROW_W-1:0] t0_tag_row_addr = t0_set[TAG_ROW_W-1:0];
  wire [TAG_BANK_W-1:0] t1_tag_bank = t1_set[SET_W-1-:TAG_BANK_W];
  wire [TAG_BANK_W-1:0] t2_tag_bank = t2_set[SET_W-1-:TAG_BANK_W];
  wire [TAG_ROW_W-1:0] t2_tag_row_addr = t2_set[TAG_ROW_W-1:0];
  wire [REC_BANK_W-1:0] t0_rec_bank = t0_set[SET_W-1-:REC_BANK_W];
  wire [REC_ROW_W-1:0] t0_rec_row_addr = t0_set[REC_ROW_W-1:0];
  wire [REC_BANK_W-1:0] t1_rec_bank = t1_set[SET_W-1-:REC_BANK_W];
  wire [REC_BANK_W-1:0] t2_rec_bank = t2_set[SET_W-1-:REC_BANK_W];
  wire [REC_ROW_W-1:0] t2_rec_row_addr = t2_set[REC_ROW_W-1:0];

  // --------------------------------------------------------------------------
  // Tag banks
  // --------------------------------------------------------------------------

  // The arbiter keeps every read off a bank in the cycle of its fill write,
  // so the write takes the address whenever it is enabled.
  wire [TAG_BANKS*TAG_LINE_W-1:0] tag_rdata;
  genvar bank;

  generate
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin : g_tag
      wire write = t2_tag_write && t2_tag_bank == bank;
      wire read = t0_read && t0_tag_bank == bank;

      grf_ram_sp #(
          .DEPTH(TAG_ROWS),
          .WIDTH(TAG_LINE_W),
          .LANES(1)
      ) u_ram (
          .clk  (clk),
          .ce   (write || read),
          .we   (write),
          .addr (write ? t2_tag_row_addr : t0_tag_row_addr),
          .wdata(t2_tag_row),
          .rdata(tag_rdata[bank*TAG_LINE_W+:TAG_LINE_W])
      );
    end
  endgenerate

  assign t1_tag_row = tag_rdata[t1_tag_bank*TAG_LINE_W+:TAG_LINE_W];

  // --------------------------------------------------------------------------
  // State record banks
  // --------------------------------------------------------------------------

  wire [REC_BANKS*REC_W-1:0] rec_rdata;

  generate
    for (bank = 0; bank < REC_BANKS; bank = bank + 1) begin : g_rec
      grf_ram_2p #(
          .DEPTH(REC_ROWS),
          .WIDTH(REC_W)
      ) u_ram (
          .clk  (clk),
          .re   (t0_read && t0_rec_bank == bank),
          .raddr(t0_rec_row_addr),
          .rdata(rec_rdata[bank*REC_W+:REC_W]),
          .we   (t2_rec_write && t2_rec_bank == bank),
          .waddr(t2_rec_row_addr),
          .wdata(t2_rec_row)
      );
    end
  endgenerate

  assign t1_rec_row = rec_rdata[t1_rec_bank*REC_W+:REC_W];

  // --------------------------------------------------------------------------
  // Set-valid bits
  // --------------------------------------------------------------------------

  reg [SETS-1:0] set_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid <= {SETS{1'b0}};
    end else if (t2_rec_write) begin
      set_valid[t2_set] <= 1'b1;
    end
  end

  assign t1_set_valid = set_valid[t1_set];

endmodule
