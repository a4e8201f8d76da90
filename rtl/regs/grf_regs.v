// ============================================================================
// grf_regs.v : APB registers, mode changes and error status
// ============================================================================

module grf_regs (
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
    lsu_irq,
    regs_mode_active,
    regs_mode_pending,
    regs_en_prefetch,
    regs_en_waypred,
    regs_en_rrb,
    regs_en_clkgate,
    sb_empty,
    rrb_empty,
    sb_err_drop_valid,
    sb_err_drop_line,
    atom_err_dev_valid,
    atom_err_dev_addr,
    lq_clk_gated,
    sq_pwr_gated,
    sb_clk_gated,
    rrb_clk_gated,
    pf_clk_gated,
    dp_bank_gated,
    mshr_clk_gated,
    lq_ev_load,
    sq_ev_store,
    dp_ev_way_read,
    dp_ev_mispred,
    dp_ev_hit,
    mshr_ev_miss,
    mshr_busy_count,
    sb_ev_drain,
    coh_ev_snoop,
    dp_park_valid_m1,
    coh_park_lat_valid,
    coh_park_lat,
    lq_ev_snp_squash,
    sb_ev_rrb_full,
    mshr_ev_full,
    dp_pf_issued,
    dp_pf_used_valid
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PAW = GRF_APB_ADDR_W;
  localparam integer PDW = GRF_APB_DATA_W;
  localparam integer AW = GRF_PA_W;
  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer CNT_W = GRF_COUNTER_W;
  localparam integer HIGH_W = CNT_W - PDW;
  localparam integer BUSY_W = GRF_MSHR_IDX_W + 1;
  localparam integer PIPES = GRF_LD_PORTS;
  localparam integer EV_IDX_W = 5;
  localparam integer ERR_W = 2;
  localparam integer GATES = 6 + GRF_BANKS;

  // Reset values
  localparam [1:0] MODE_RESET = GRF_MODE_TSO;
  localparam [3:0] ENABLE_RESET = 4'hF;
  localparam [1:0] MODE_IGNORED = 2'd3;

  // Counter window: 0x100 + 8n for n below GRF_EV_COUNT
  localparam integer CNT_END_INT = {20'd0, GRF_REG_CNT_BASE} + GRF_EV_COUNT * 8;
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
  output reg lsu_irq;

  // controls
  output reg [1:0] regs_mode_active;
  output reg regs_mode_pending;
  output reg regs_en_prefetch;
  output reg regs_en_waypred;
  output reg regs_en_rrb;
  output reg regs_en_clkgate;
  input sb_empty;
  input rrb_empty;

  // errors
  input sb_err_drop_valid;
  input [LW-1:0] sb_err_drop_line;
  input atom_err_dev_valid;
  input [AW-1:0] atom_err_dev_addr;

  // clock gate status
  input lq_clk_gated;
  input sq_pwr_gated;
  input sb_clk_gated;
  input rrb_clk_gated;
  input pf_clk_gated;
  input [GRF_BANKS-1:0] dp_bank_gated;
  input mshr_clk_gated;

  // event pulses
  input [1:0] lq_ev_load;
  input sq_ev_store;
  input [PIPES-1:0] dp_ev_way_read;
  input [PIPES-1:0] dp_ev_mispred;
  input [PIPES-1:0] dp_ev_hit;
  input [2:0] mshr_ev_miss;
  input [BUSY_W-1:0] mshr_busy_count;
  input sb_ev_drain;
  input coh_ev_snoop;
  input dp_park_valid_m1;
  input coh_park_lat_valid;
  input [7:0] coh_park_lat;
  input lq_ev_snp_squash;
  input sb_ev_rrb_full;
  input mshr_ev_full;
  input dp_pf_issued;
  input dp_pf_used_valid;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  // Reads and the write decode are both taken in the setup phase, where APB
  // already holds PADDR, PWRITE and PWDATA. A write then commits from flops
  // in the access phase that always follows, so no APB input reaches the
  // counters or the control registers combinationally.
  localparam integer WR_MODE = 0;
  localparam integer WR_ENABLE = 1;
  localparam integer WR_POWER = 2;
  localparam integer WR_ERR = 3;
  localparam integer WR_IRQ_EN = 4;
  localparam integer WR_CNT_CTRL = 5;
  localparam integer WR_N = 6;
  localparam integer WDATA_W = 4;

  wire setup = apb_psel & ~apb_penable;
  wire setup_write = setup & apb_pwrite;
  wire unused_wdata = &apb_pwdata[PDW-1:4];
  wire aligned = (apb_paddr[1:0] == 2'b00);
  wire in_ctrl = aligned & (apb_paddr <= GRF_REG_CNT_CTRL);
  wire in_cnt = aligned & (apb_paddr >= GRF_REG_CNT_BASE) & (apb_paddr < CNT_END);
  wire mapped = in_ctrl | in_cnt;
  wire [EV_IDX_W-1:0] cnt_idx = apb_paddr[EV_IDX_W+2:3];
  wire cnt_high = apb_paddr[2];

  wire [WR_N-1:0] write_decode;
  assign write_decode[WR_MODE]     = setup_write & (apb_paddr == GRF_REG_MODE);
  assign write_decode[WR_ENABLE]   = setup_write & (apb_paddr == GRF_REG_ENABLE);
  assign write_decode[WR_POWER]    = setup_write & (apb_paddr == GRF_REG_POWER);
  assign write_decode[WR_ERR]      = setup_write & (apb_paddr == GRF_REG_ERR_STAT);
  assign write_decode[WR_IRQ_EN]   = setup_write & (apb_paddr == GRF_REG_IRQ_EN);
  assign write_decode[WR_CNT_CTRL] = setup_write & (apb_paddr == GRF_REG_CNT_CTRL);

  // Setup-phase write decode
  reg [WR_N-1:0] write_sel_q;
  reg [WDATA_W-1:0] wdata_q;
  reg cnt_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel_q <= {WR_N{1'b0}};
      wdata_q     <= {WDATA_W{1'b0}};
      cnt_clear_q <= 1'b0;
    end else begin
      write_sel_q <= write_decode;
      cnt_clear_q <= write_decode[WR_CNT_CTRL] & apb_pwdata[1];
      if (setup_write) wdata_q <= apb_pwdata[WDATA_W-1:0];
    end
  end

  wire wr_mode = write_sel_q[WR_MODE];
  wire wr_enable = write_sel_q[WR_ENABLE];
  wire wr_power = write_sel_q[WR_POWER];
  wire wr_err = write_sel_q[WR_ERR];
  wire wr_irq_en = write_sel_q[WR_IRQ_EN];
  wire wr_cnt_ctrl = write_sel_q[WR_CNT_CTRL];

  // --------------------------------------------------------------------------
  // Mode
  // --------------------------------------------------------------------------

  reg [1:0] mode_req_q;

  wire [1:0] mode_req_next = (wr_mode & (wdata_q[1:0] != MODE_IGNORED)) ? wdata_q[1:0] : mode_req_q;
  wire mode_apply = (mode_req_q != regs_mode_active) & sb_empty & rrb_empty;
  wire [1:0] mode_active_next = mode_apply ? mode_req_q : regs_mode_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_req_q        <= MODE_RESET;
      regs_mode_active  <= MODE_RESET;
      regs_mode_pending <= 1'b0;
    end else begin
      mode_req_q        <= mode_req_next;
      regs_mode_active  <= mode_active_next;
      regs_mode_pending <= (mode_req_next != mode_active_next);
    end
  end

  // --------------------------------------------------------------------------
  // Enables and power
  // --------------------------------------------------------------------------

  reg [3:0] enable_q;
  reg power_force_q;

  wire [3:0] enable_next = wr_enable ? wdata_q[3:0] : enable_q;
  wire power_force_next = wr_power ? wdata_q[0] : power_force_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q         <= ENABLE_RESET;
      power_force_q    <= 1'b0;
      regs_en_prefetch <= ENABLE_RESET[GRF_EN_PREFETCH];
      regs_en_waypred  <= ENABLE_RESET[GRF_EN_WAYPRED];
      regs_en_rrb      <= ENABLE_RESET[GRF_EN_RRB];
      regs_en_clkgate  <= ENABLE_RESET[GRF_EN_CLKGATE];
    end else begin
      enable_q         <= enable_next;
      power_force_q    <= power_force_next;
      regs_en_prefetch <= enable_next[GRF_EN_PREFETCH];
      regs_en_waypred  <= enable_next[GRF_EN_WAYPRED];
      regs_en_rrb      <= enable_next[GRF_EN_RRB];
      regs_en_clkgate  <= enable_next[GRF_EN_CLKGATE] & ~power_force_next;
    end
  end

  wire [GATES-1:0] power_stat = {
    mshr_clk_gated,
    dp_bank_gated,
    pf_clk_gated,
    rrb_clk_gated,
    sb_clk_gated,
    sq_pwr_gated,
    lq_clk_gated
  };

  // --------------------------------------------------------------------------
  // Error status and interrupt
  // --------------------------------------------------------------------------

  reg [ERR_W-1:0] err_status_q;
  reg [AW-1:0] err_addr_q;
  reg [ERR_W-1:0] irq_en_q;

  wire [ERR_W-1:0] err_clear = wr_err ? wdata_q[ERR_W-1:0] : {ERR_W{1'b0}};
  wire [ERR_W-1:0] err_kept = err_status_q & ~err_clear;
  wire [ERR_W-1:0] err_set;
  assign err_set[GRF_ERR_ST_DROP] = sb_err_drop_valid;
  assign err_set[GRF_ERR_DEV_ST]  = atom_err_dev_valid;
  wire [ERR_W-1:0] err_next = err_kept | err_set;
  wire [ERR_W-1:0] irq_en_next = wr_irq_en ? wdata_q[ERR_W-1:0] : irq_en_q;

  // The address is kept from the first error after ERR_STATUS was clear
  wire err_record = (err_kept == {ERR_W{1'b0}}) & (|err_set);
  wire [AW-1:0] err_addr_in = sb_err_drop_valid ?
      {sb_err_drop_line, {GRF_LINE_OFF_W{1'b0}}} : atom_err_dev_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= {ERR_W{1'b0}};
      err_addr_q   <= {AW{1'b0}};
      irq_en_q     <= {ERR_W{1'b0}};
      lsu_irq      <= 1'b0;
    end else begin
      err_status_q <= err_next;
      irq_en_q     <= irq_en_next;
      lsu_irq      <= |(err_next & irq_en_next);
      if (err_record) err_addr_q <= err_addr_in;
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  reg cnt_run_q;
  reg [HIGH_W-1:0] cnt_latch_q;
  wire [CNT_W-1:0] cnt_value;
  wire cnt_clear = cnt_clear_q;
  wire cnt_read_low = setup & ~apb_pwrite & in_cnt & ~cnt_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_run_q   <= 1'b1;
      cnt_latch_q <= {HIGH_W{1'b0}};
    end else begin
      if (wr_cnt_ctrl) cnt_run_q <= wdata_q[0];
      if (cnt_clear) begin
        cnt_latch_q <= {HIGH_W{1'b0}};
      end else if (cnt_read_low) begin
        cnt_latch_q <= cnt_value[CNT_W-1:PDW];
      end
    end
  end

  grf_regs_cnt u_cnt (
      .clk               (clk),
      .rst_n             (rst_n),
      .cnt_run           (cnt_run_q),
      .cnt_clear         (cnt_clear),
      .read_idx          (cnt_idx),
      .read_value        (cnt_value),
      .lq_ev_load        (lq_ev_load),
      .sq_ev_store       (sq_ev_store),
      .dp_ev_way_read    (dp_ev_way_read),
      .dp_ev_mispred     (dp_ev_mispred),
      .dp_ev_hit         (dp_ev_hit),
      .mshr_ev_miss      (mshr_ev_miss),
      .mshr_busy_count   (mshr_busy_count),
      .sb_ev_drain       (sb_ev_drain),
      .coh_ev_snoop      (coh_ev_snoop),
      .dp_park_valid_m1  (dp_park_valid_m1),
      .coh_park_lat_valid(coh_park_lat_valid),
      .coh_park_lat      (coh_park_lat),
      .lq_ev_snp_squash  (lq_ev_snp_squash),
      .sb_ev_rrb_full    (sb_ev_rrb_full),
      .mshr_ev_full      (mshr_ev_full),
      .dp_pf_issued      (dp_pf_issued),
      .dp_pf_used_valid  (dp_pf_used_valid)
  );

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
        GRF_REG_ID:         read_data = GRF_ID_VALUE;
        GRF_REG_MODE:       read_data[1:0] = mode_req_q;
        GRF_REG_MODE_STAT:  read_data = {27'd0, regs_mode_pending, 2'b00, regs_mode_active};
        GRF_REG_ENABLE:     read_data[3:0] = enable_q;
        GRF_REG_POWER:      read_data[0] = power_force_q;
        GRF_REG_POWER_STAT: read_data[GATES-1:0] = power_stat;
        GRF_REG_ERR_STAT:   read_data[ERR_W-1:0] = err_status_q;
        GRF_REG_ERR_ADDR_L: read_data = err_addr_q[PDW-1:0];
        GRF_REG_ERR_ADDR_H: read_data[AW-PDW-1:0] = err_addr_q[AW-1:PDW];
        GRF_REG_IRQ_EN:     read_data[ERR_W-1:0] = irq_en_q;
        GRF_REG_CNT_CTRL:   read_data[0] = cnt_run_q;
        default:            read_data = {PDW{1'b0}};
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
