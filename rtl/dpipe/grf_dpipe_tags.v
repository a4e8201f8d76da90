// ============================================================================
// grf_dpipe_tags.v : four tag copies, one per pipe
// ============================================================================

module grf_dpipe_tags (
    clk,
    rd_ce,
    rd_set,
    wr_valid,
    wr_set,
    wr_row,
    rd_row
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ROW_W = GRF_WAYS * GRF_TAG_W;

  input clk;
  input [GRF_TAG_COPIES-1:0] rd_ce;
  input [GRF_TAG_COPIES*GRF_SET_W-1:0] rd_set;
  input wr_valid;
  input [GRF_SET_W-1:0] wr_set;
  input [ROW_W-1:0] wr_row;
  output [GRF_TAG_COPIES*ROW_W-1:0] rd_row;

  // A fill writes every copy in one cycle, so reads of that cycle are lost and
  // their pipes replay.
  genvar copy;

  generate
    for (copy = 0; copy < GRF_TAG_COPIES; copy = copy + 1) begin : g_copy
      grf_ram_sp #(
          .DEPTH(GRF_SETS),
          .WIDTH(ROW_W),
          .LANES(1)
      ) u_ram (
          .clk  (clk),
          .ce   (wr_valid | rd_ce[copy]),
          .we   (wr_valid),
          .addr (wr_valid ? wr_set : rd_set[copy*GRF_SET_W+:GRF_SET_W]),
          .wdata(wr_row),
          .rdata(rd_row[copy*ROW_W+:ROW_W])
      );
    end
  endgenerate

endmodule
