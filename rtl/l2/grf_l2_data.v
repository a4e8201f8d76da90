// ============================================================================
// grf_l2_data.v : L2 data array and line delivery
// ============================================================================

module grf_l2_data (
    clk,
    rst_n,
    l2p_t1_group_use,
    l2p_t2_acc,
    l2p_t2_acc_set,
    l2p_t2_acc_way,
    l2p_t2_wr,
    l2p_t2_wsrc,
    l2p_t2_out,
    l2p_t2_out_src,
    l2p_t2_out_dest,
    l2p_t2_out_tag,
    l2m_t2_fill_data,
    l2m_t2_wbb_data,
    l2u_t2_wb_data,
    l2u_t2_ans_data,
    l2r_en_clkgate,
    l2r_force_on,
    l2d_d2_valid,
    l2d_d2_dest,
    l2d_d2_tag,
    l2d_d2_data,
    l2d_group_gated
);

  `include "grf_params.vh"
  `include "grf_l2_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_defs.vh"

  localparam integer GROUPS = GRF_L2_DATA_GROUPS;
  localparam integer GROUP_W = GRF_L2_DATA_GROUP_W;
  localparam integer ROW_W = GRF_L2_DATA_ROW_W;
  localparam integer SET_W = GRF_L2_SET_W;
  localparam integer WAYS = GRF_L2_WAYS;
  localparam integer WAY_W = GRF_L2_WAY_W;
  localparam integer LINE_W = GRF_LINE_W;
  localparam integer DEST_W = GRF_L2_DEST_W;
  localparam integer TAG_W = GRF_L2_TAG_IDX_W;
  localparam integer WSRC_W = GRF_L2_WSRC_W;

  input clk;
  input rst_n;

  // Pipe
  input [GROUPS-1:0] l2p_t1_group_use;
  input l2p_t2_acc;
  input [SET_W-1:0] l2p_t2_acc_set;
  input [WAY_W-1:0] l2p_t2_acc_way;
  input l2p_t2_wr;
  input [WSRC_W-1:0] l2p_t2_wsrc;
  input l2p_t2_out;
  input l2p_t2_out_src;
  input [DEST_W-1:0] l2p_t2_out_dest;
  input [TAG_W-1:0] l2p_t2_out_tag;

  // Source lines of t2
  input [LINE_W-1:0] l2m_t2_fill_data;
  input [LINE_W-1:0] l2m_t2_wbb_data;
  input [LINE_W-1:0] l2u_t2_wb_data;
  input [LINE_W-1:0] l2u_t2_ans_data;

  // Registers
  input l2r_en_clkgate;
  input l2r_force_on;

  // Delivery
  output reg l2d_d2_valid;
  output reg [DEST_W-1:0] l2d_d2_dest;
  output reg [TAG_W-1:0] l2d_d2_tag;
  output reg [LINE_W-1:0] l2d_d2_data;
  output [GROUPS-1:0] l2d_group_gated;

  // --------------------------------------------------------------------------
  // t2 macro controls and write data
  // --------------------------------------------------------------------------

  wire [GROUP_W-1:0] t2_group = l2p_t2_acc_set[SET_W-1-:GROUP_W];
  wire [  ROW_W-1:0] t2_row = l2p_t2_acc_set[ROW_W-1:0];

  reg  [ LINE_W-1:0] t2_source;

  always @(*) begin
    case (l2p_t2_wsrc)
      GRF_L2_WSRC_FILL: t2_source = l2m_t2_fill_data;
      GRF_L2_WSRC_WB:   t2_source = l2u_t2_wb_data;
      GRF_L2_WSRC_ANS:  t2_source = l2u_t2_ans_data;
      default:          t2_source = l2m_t2_wbb_data;
    endcase
  end

  reg [GROUPS-1:0] t2_group_hit;
  reg [WAYS-1:0] t2_way_hit;
  integer index;

  always @(*) begin
    for (index = 0; index < GROUPS; index = index + 1) begin
      t2_group_hit[index] = l2p_t2_acc && (t2_group == index[GROUP_W-1:0]);
    end
    for (index = 0; index < WAYS; index = index + 1) begin
      t2_way_hit[index] = (l2p_t2_acc_way == index[WAY_W-1:0]);
    end
  end

  // --------------------------------------------------------------------------
  // Groups
  // --------------------------------------------------------------------------

  wire [GROUPS*WAYS*LINE_W-1:0] group_rdata;

  genvar group;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      grf_l2_data_group u_group (
          .clk       (clk),
          .rst_n     (rst_n),
          .en_clkgate(l2r_en_clkgate),
          .force_on  (l2r_force_on),
          .wake      (l2p_t1_group_use[group]),
          .ce        (t2_way_hit & {WAYS{t2_group_hit[group]}}),
          .we        (l2p_t2_wr),
          .row       (t2_row),
          .wdata     (t2_source),
          .rdata     (group_rdata[group*WAYS*LINE_W+:WAYS*LINE_W]),
          .gated     (l2d_group_gated[group])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // d1 read line or source line
  // --------------------------------------------------------------------------

  reg d1_valid;
  reg d1_source;
  reg [DEST_W-1:0] d1_dest;
  reg [TAG_W-1:0] d1_tag;
  reg [GROUPS-1:0] d1_group_hit;
  reg [WAYS-1:0] d1_way_hit;
  reg [LINE_W-1:0] d1_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid     <= 1'b0;
      d1_source    <= 1'b0;
      d1_dest      <= {DEST_W{1'b0}};
      d1_tag       <= {TAG_W{1'b0}};
      d1_group_hit <= {GROUPS{1'b0}};
      d1_way_hit   <= {WAYS{1'b0}};
    end else begin
      d1_valid <= l2p_t2_out;
      if (l2p_t2_out) begin
        d1_source    <= l2p_t2_out_src;
        d1_dest      <= l2p_t2_out_dest;
        d1_tag       <= l2p_t2_out_tag;
        d1_group_hit <= t2_group_hit;
        d1_way_hit   <= t2_way_hit;
      end
    end
  end

  // The source line is valid only in t2, so it is kept for d1. The 512 flops
  // take a clock gate rather than a load enable, which would put a mux and a
  // second wide fan-out on the path of l2p_t2_wsrc.
  wire clk_line;

  grf_clkgate u_line_gate (
      .clk        (clk),
      .enable     (l2p_t2_out && l2p_t2_out_src),
      .test_enable(1'b0),
      .clk_gated  (clk_line)
  );

  always @(posedge clk_line) begin
    d1_line <= t2_source;
  end

  // One-hot group and way select of the macro outputs
  reg [LINE_W-1:0] d1_read;
  integer way;

  always @(*) begin
    d1_read = {LINE_W{1'b0}};
    for (index = 0; index < GROUPS; index = index + 1) begin
      for (way = 0; way < WAYS; way = way + 1) begin
        if (d1_group_hit[index] && d1_way_hit[way]) begin
          d1_read = d1_read | group_rdata[(index*WAYS+way)*LINE_W+:LINE_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // d2 delivery
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2d_d2_valid <= 1'b0;
      l2d_d2_dest  <= {DEST_W{1'b0}};
      l2d_d2_tag   <= {TAG_W{1'b0}};
    end else begin
      l2d_d2_valid <= d1_valid;
      if (d1_valid) begin
        l2d_d2_dest <= d1_dest;
        l2d_d2_tag  <= d1_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (d1_valid) l2d_d2_data <= d1_source ? d1_line : d1_read;
  end

endmodule
