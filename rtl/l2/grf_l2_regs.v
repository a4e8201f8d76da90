// ============================================================================
// grf_l2_regs.v : L2 APB registers and event counters
// ============================================================================

module grf_l2_regs (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    l2_irq,
    l2r_en_grant,
    l2r_en_clkgate,
    l2r_force_on,
    l2p_ev_hit,
    l2m_ev_miss,
    l2c_ev_snoop,
    l2p_ev_snp_filter,
    l2p_ev_snp_to_lsu,
    l2p_ev_parked,
    l2p_ev_recall,
    l2p_ev_wb_in,
    l2m_ev_wb_out,
    l2p_ev_ent_grant,
    l2p_ev_ent_refuse,
    l2p_proto_valid,
    l2p_proto_line,
    l2u_proto_valid,
    l2u_proto_line,
    l2u_compack_valid,
    l2m_err_valid,
    l2m_err_txn,
    l2m_err_line,
    l2d_group_gated,
    l2k_clk_gated
);

  `include "grf_params.vh"
  `include "grf_l2_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_defs.vh"

  localparam integer PAW = GRF_APB_ADDR_W;
  localparam integer PDW = GRF_APB_DATA_W;
  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer CNT_W = GRF_COUNTER_W;
  localparam integer HIGH_W = CNT_W - PDW;
  localparam integer EVENTS = GRF_L2_EV_COUNT;
  localparam integer EV_IDX_W = 4;
  localparam integer ERR_W = 2;
  localparam integer ENABLE_W = 2;
  localparam integer GROUPS = GRF_L2_DATA_GROUPS;
  localparam integer STAT_W = GROUPS + 1;
  localparam integer ADDR_LOW_W = PDW - GRF_LINE_OFF_W;  // line bits in ERR_ADDR_L
  localparam integer ADDR_HIGH_W = LW - ADDR_LOW_W;

  localparam [ENABLE_W-1:0] ENABLE_RESET = 2'b11;

  // Counter window, 0x100 + 8n for n below GRF_L2_EV_COUNT
  localparam integer CNT_END_INT = {20'd0, GRF_L2_REG_CNT_BASE} + EVENTS * 8;
  localparam [PAW-1:0] CNT_END = CNT_END_INT[PAW-1:0];

  input clk;
  input rst_n;

  // APB
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [PAW-1:0] apb_paddr;
  input [PDW-1:0] apb_pwdata;
  output reg [PDW-1:0] apb_prdata;
  output reg apb_pready;
  output reg apb_pslverr;
  output reg l2_irq;

  // Controls
  output reg l2r_en_grant;
  output reg l2r_en_clkgate;
  output reg l2r_force_on;

  // Event pulses
  input l2p_ev_hit;
  input l2m_ev_miss;
  input l2c_ev_snoop;
  input l2p_ev_snp_filter;
  input l2p_ev_snp_to_lsu;
  input l2p_ev_parked;
  input l2p_ev_recall;
  input l2p_ev_wb_in;
  input l2m_ev_wb_out;
  input l2p_ev_ent_grant;
  input l2p_ev_ent_refuse;

  // Errors
  input l2p_proto_valid;
  input [LW-1:0] l2p_proto_line;
  input l2u_proto_valid;
  input [LW-1:0] l2u_proto_line;
  input l2u_compack_valid;
  input l2m_err_valid;
  input [GRF_TXN_W-1:0] l2m_err_txn;
  input [LW-1:0] l2m_err_line;

  // Clock gate status
  input [GROUPS-1:0] l2d_group_gated;
  input l2k_clk_gated;

  // No register of the map counts CompAcks or names the txn of a fill error
  wire unused_inputs = l2u_compack_valid | (|l2m_err_txn);

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  // Both the read and the write are decoded in the setup phase. A write is
  // applied from flops at the end of the access phase that follows, so no APB
  // input reaches a control register or counter in the same cycle.
  localparam integer WR_ENABLE = 0;
  localparam integer WR_POWER = 1;
  localparam integer WR_ERR = 2;
  localparam integer WR_IRQ_EN = 3;
  localparam integer WR_CNT_CTRL = 4;
  localparam integer WR_N = 5;
  localparam integer WDATA_W = 2;

  wire setup = apb_psel & ~apb_penable;
  wire setup_write = setup & apb_pwrite;
  wire unused_wdata = &apb_pwdata[PDW-1:WDATA_W];
  wire aligned = (apb_paddr[1:0] == 2'b00);
  wire in_ctrl = aligned & (apb_paddr <= GRF_L2_REG_CNT_CTRL);
  wire in_cnt = aligned & (apb_paddr >= GRF_L2_REG_CNT_BASE) & (apb_paddr < CNT_END);
  wire mapped = in_ctrl | in_cnt;
  wire [EV_IDX_W-1:0] cnt_idx = apb_paddr[EV_IDX_W+2:3];
  wire cnt_high = apb_paddr[2];

  wire [WR_N-1:0] write_decode;
  assign write_decode[WR_ENABLE]   = setup_write & (apb_paddr == GRF_L2_REG_ENABLE);
  assign write_decode[WR_POWER]    = setup_write & (apb_paddr == GRF_L2_REG_POWER);
  assign write_decode[WR_ERR]      = setup_write & (apb_paddr == GRF_L2_REG_ERR_STAT);
  assign write_decode[WR_IRQ_EN]   = setup_write & (apb_paddr == GRF_L2_REG_IRQ_EN);
  assign write_decode[WR_CNT_CTRL] = setup_write & (apb_paddr == GRF_L2_REG_CNT_CTRL);

  reg [WR_N-1:0] write_sel_q;
  reg [WDATA_W-1:0] wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel_q <= {WR_N{1'b0}};
      wdata_q     <= {WDATA_W{1'b0}};
    end else begin
      write_sel_q <= write_decode;
      if (setup_write) wdata_q <= apb_pwdata[WDATA_W-1:0];
    end
  end

  wire wr_enable = write_sel_q[WR_ENABLE];
  wire wr_power = write_sel_q[WR_POWER];
  wire wr_err = write_sel_q[WR_ERR];
  wire wr_irq_en = write_sel_q[WR_IRQ_EN];
  wire wr_cnt_ctrl = write_sel_q[WR_CNT_CTRL];

  // --------------------------------------------------------------------------
  // Enable and power
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2r_en_grant   <= ENABLE_RESET[GRF_L2_EN_GRANT];
      l2r_en_clkgate <= ENABLE_RESET[GRF_L2_EN_CLKGATE];
      l2r_force_on   <= 1'b0;
    end else begin
      if (wr_enable) begin
        l2r_en_grant   <= wdata_q[GRF_L2_EN_GRANT];
        l2r_en_clkgate <= wdata_q[GRF_L2_EN_CLKGATE];
      end
      if (wr_power) l2r_force_on <= wdata_q[0];
    end
  end

  wire [ENABLE_W-1:0] enable_read;
  assign enable_read[GRF_L2_EN_GRANT]   = l2r_en_grant;
  assign enable_read[GRF_L2_EN_CLKGATE] = l2r_en_clkgate;

  wire [STAT_W-1:0] power_stat;
  assign power_stat[GRF_L2_PWR_CHK] = l2k_clk_gated;
  assign power_stat[GRF_L2_PWR_BANK_LSB+:GROUPS] = l2d_group_gated;

  // --------------------------------------------------------------------------
  // Error status and interrupt
  // --------------------------------------------------------------------------

  reg [ERR_W-1:0] err_status_q;
  reg [LW-1:0] err_line_q;
  reg [ERR_W-1:0] irq_en_q;

  wire [ERR_W-1:0] err_clear = wr_err ? wdata_q[ERR_W-1:0] : {ERR_W{1'b0}};
  wire [ERR_W-1:0] err_kept = err_status_q & ~err_clear;
  wire [ERR_W-1:0] err_set;
  assign err_set[GRF_L2_ERR_FILL]     = l2m_err_valid;
  assign err_set[GRF_L2_ERR_UP_PROTO] = l2p_proto_valid | l2u_proto_valid;
  wire [ERR_W-1:0] err_next = err_kept | err_set;
  wire [ERR_W-1:0] irq_en_next = wr_irq_en ? wdata_q[ERR_W-1:0] : irq_en_q;

  // The line is kept from the first error after ERR_STATUS was clear, and a
  // fill error wins over a protocol error of the same cycle.
  wire err_record = (err_kept == {ERR_W{1'b0}}) & (|err_set);
  wire [LW-1:0] err_line_in = l2m_err_valid   ? l2m_err_line :
                              l2p_proto_valid ? l2p_proto_line : l2u_proto_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= {ERR_W{1'b0}};
      err_line_q   <= {LW{1'b0}};
      irq_en_q     <= {ERR_W{1'b0}};
      l2_irq       <= 1'b0;
    end else begin
      err_status_q <= err_next;
      irq_en_q     <= irq_en_next;
      l2_irq       <= |(err_next & irq_en_next);
      if (err_record) err_line_q <= err_line_in;
    end
  end

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------

  // Pulses are registered before they are counted, so that the wires from
  // the other units end at a flop.
  reg  [EVENTS-1:0] event_q;
  wire [EVENTS-1:0] event_in;

  assign event_in[GRF_L2_EV_HITS]       = l2p_ev_hit;
  assign event_in[GRF_L2_EV_MISSES]     = l2m_ev_miss;
  assign event_in[GRF_L2_EV_SNOOPS]     = l2c_ev_snoop;
  assign event_in[GRF_L2_EV_SNP_FILTER] = l2p_ev_snp_filter;
  assign event_in[GRF_L2_EV_SNP_TO_LSU] = l2p_ev_snp_to_lsu;
  assign event_in[GRF_L2_EV_PARKED]     = l2p_ev_parked;
  assign event_in[GRF_L2_EV_RECALLS]    = l2p_ev_recall;
  assign event_in[GRF_L2_EV_WB_IN]      = l2p_ev_wb_in;
  assign event_in[GRF_L2_EV_WB_OUT]     = l2m_ev_wb_out;
  assign event_in[GRF_L2_EV_ENT_GRANT]  = l2p_ev_ent_grant;
  assign event_in[GRF_L2_EV_ENT_REFUSE] = l2p_ev_ent_refuse;
  assign event_in[GRF_L2_EV_CYCLES]     = 1'b1;

  reg cnt_run_q;
  reg cnt_clear_q;
  reg [HIGH_W-1:0] cnt_latch_q;
  reg [EVENTS*CNT_W-1:0] count_q;

  wire cnt_read_low = setup & ~apb_pwrite & in_cnt & ~cnt_high;
  wire cnt_known = cnt_idx < EVENTS[EV_IDX_W-1:0];
  wire [CNT_W-1:0] cnt_value = cnt_known ? count_q[cnt_idx*CNT_W+:CNT_W] : {CNT_W{1'b0}};
  wire [EVENTS-1:0] count_inc = event_q & {EVENTS{cnt_run_q}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q     <= {EVENTS{1'b0}};
      cnt_run_q   <= 1'b1;
      cnt_clear_q <= 1'b0;
      cnt_latch_q <= {HIGH_W{1'b0}};
    end else begin
      event_q     <= event_in;
      cnt_clear_q <= write_decode[WR_CNT_CTRL] & apb_pwdata[1];
      if (wr_cnt_ctrl) cnt_run_q <= wdata_q[0];
      if (cnt_clear_q) begin
        cnt_latch_q <= {HIGH_W{1'b0}};
      end else if (cnt_read_low) begin
        cnt_latch_q <= cnt_value[CNT_W-1:PDW];
      end
    end
  end

  // The three 16-bit segments increment side by side, and the carries only
  // pick the results, which keeps a 48-bit carry chain off the enable path.
  localparam integer SEG_W = 16;

  function [CNT_W-1:0] count_step;
    input [CNT_W-1:0] value;
    reg low_full;
    reg mid_full;
    begin
      low_full = &value[SEG_W-1:0];
      mid_full = &value[2*SEG_W-1:SEG_W];
      count_step[SEG_W-1:0] = value[SEG_W-1:0] + 1'b1;
      count_step[2*SEG_W-1:SEG_W] = low_full ? value[2*SEG_W-1:SEG_W] + 1'b1 :
                                               value[2*SEG_W-1:SEG_W];
      count_step[CNT_W-1:2*SEG_W] = (low_full && mid_full) ? value[CNT_W-1:2*SEG_W] + 1'b1 :
                                                              value[CNT_W-1:2*SEG_W];
    end
  endfunction

  genvar ev;

  generate
    for (ev = 0; ev < EVENTS; ev = ev + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[ev*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (cnt_clear_q) begin
          count_q[ev*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (count_inc[ev]) begin
          count_q[ev*CNT_W+:CNT_W] <= count_step(count_q[ev*CNT_W+:CNT_W]);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  reg [PDW-1:0] read_data;

  always @(*) begin
    read_data = {PDW{1'b0}};
    if (in_cnt) begin
      read_data = cnt_high ? {{(PDW - HIGH_W) {1'b0}}, cnt_latch_q} : cnt_value[PDW-1:0];
    end else if (in_ctrl) begin
      case (apb_paddr)
        GRF_L2_REG_ID:         read_data = GRF_L2_ID_VALUE;
        GRF_L2_REG_ENABLE:     read_data[ENABLE_W-1:0] = enable_read;
        GRF_L2_REG_POWER:      read_data[0] = l2r_force_on;
        GRF_L2_REG_POWER_STAT: read_data[STAT_W-1:0] = power_stat;
        GRF_L2_REG_ERR_STAT:   read_data[ERR_W-1:0] = err_status_q;
        GRF_L2_REG_ERR_ADDR_L: read_data = {err_line_q[ADDR_LOW_W-1:0], {GRF_LINE_OFF_W{1'b0}}};
        GRF_L2_REG_ERR_ADDR_H: read_data[ADDR_HIGH_W-1:0] = err_line_q[LW-1:ADDR_LOW_W];
        GRF_L2_REG_IRQ_EN:     read_data[ERR_W-1:0] = irq_en_q;
        GRF_L2_REG_CNT_CTRL:   read_data[0] = cnt_run_q;
        default:               read_data = {PDW{1'b0}};
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // APB response
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready  <= 1'b0;
      apb_prdata  <= {PDW{1'b0}};
      apb_pslverr <= 1'b0;
    end else begin
      apb_pready <= 1'b1;
      if (setup) begin
        apb_prdata  <= apb_pwrite ? {PDW{1'b0}} : read_data;
        apb_pslverr <= ~mapped;
      end
    end
  end

endmodule
