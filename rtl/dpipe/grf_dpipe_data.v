// ============================================================================
// grf_dpipe_data.v : data banks and per-bank arbitration
// ============================================================================

module grf_dpipe_data (
    clk,
    rst_n,
    regs_en_clkgate,
    mp_bank,
    mp_ce_lane,
    mp_we_lane,
    mp_row,
    mp_wdata,
    dr_bank,
    dr_we_lane,
    dr_row,
    dr_wdata,
    ld_req,
    ld_bank,
    ld_row,
    ld_gnt,
    ld_read,
    wake,
    rdata,
    bank_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PIPES = GRF_LD_PORTS;
  localparam integer BANK_DATA_W = GRF_LANES * 8;

  input clk;
  input rst_n;
  input regs_en_clkgate;

  // Maintenance pipe: banks held this cycle and the lanes it clocks
  input [GRF_BANKS-1:0] mp_bank;
  input [GRF_LINE_BYTES-1:0] mp_ce_lane;
  input [GRF_LINE_BYTES-1:0] mp_we_lane;
  input [GRF_DATA_ROW_W-1:0] mp_row;
  input [GRF_LINE_W-1:0] mp_wdata;

  // Drain in d1: banks held and lanes written
  input [GRF_BANKS-1:0] dr_bank;
  input [GRF_LINE_BYTES-1:0] dr_we_lane;
  input [GRF_DATA_ROW_W-1:0] dr_row;
  input [GRF_LINE_W-1:0] dr_wdata;

  // Load pipes in s1
  input [PIPES-1:0] ld_req;
  input [PIPES*GRF_BANK_W-1:0] ld_bank;
  input [PIPES*GRF_DATA_ROW_W-1:0] ld_row;
  output [PIPES-1:0] ld_gnt;
  output reg [PIPES-1:0] ld_read;

  input [GRF_BANKS-1:0] wake;
  output [GRF_LINE_W-1:0] rdata;
  output [GRF_BANKS-1:0] bank_gated;

  wire [GRF_BANK_W-1:0] bank_0 = ld_bank[0+:GRF_BANK_W];
  wire [GRF_BANK_W-1:0] bank_1 = ld_bank[GRF_BANK_W+:GRF_BANK_W];
  wire [GRF_DATA_ROW_W-1:0] row_0 = ld_row[0+:GRF_DATA_ROW_W];
  wire [GRF_DATA_ROW_W-1:0] row_1 = ld_row[GRF_DATA_ROW_W+:GRF_DATA_ROW_W];

  // Pipe 1 shares the read of pipe 0 when both want the same bank and row
  wire same_row = ld_req[0] && ld_req[1] && bank_0 == bank_1 && row_0 == row_1;
  wire [GRF_BANKS-1:0] bank_free = ~(mp_bank | dr_bank);

  assign ld_gnt[0] = ld_req[0] && bank_free[bank_0];
  assign ld_gnt[1] = ld_req[1] && bank_free[bank_1] && (!ld_req[0] || bank_0 != bank_1 || same_row);

  // Way-read events are counted one cycle late, which keeps the bank
  // arbitration off the event port.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_read <= {PIPES{1'b0}};
    end else begin
      ld_read[0] <= ld_gnt[0];
      ld_read[1] <= ld_gnt[1] && !(ld_gnt[0] && same_row);
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

  genvar bank;

  generate
    for (bank = 0; bank < GRF_BANKS; bank = bank + 1) begin : g_bank
      wire                      use_mp = mp_bank[bank];
      wire                      use_dr = !use_mp && dr_bank[bank];
      wire                      use_ld0 = ld_gnt[0] && bank_0 == bank;
      wire                      use_ld1 = ld_gnt[1] && bank_1 == bank;
      reg  [     GRF_LANES-1:0] ce;
      reg  [     GRF_LANES-1:0] we;
      reg  [GRF_DATA_ROW_W-1:0] addr;
      reg  [   BANK_DATA_W-1:0] wdata;

      always @(*) begin
        if (use_mp) begin
          ce    = mp_ce_lane[bank*GRF_LANES+:GRF_LANES];
          we    = mp_we_lane[bank*GRF_LANES+:GRF_LANES];
          addr  = mp_row;
          wdata = mp_wdata[bank*BANK_DATA_W+:BANK_DATA_W];
        end else if (use_dr) begin
          ce    = dr_we_lane[bank*GRF_LANES+:GRF_LANES];
          we    = dr_we_lane[bank*GRF_LANES+:GRF_LANES];
          addr  = dr_row;
          wdata = dr_wdata[bank*BANK_DATA_W+:BANK_DATA_W];
        end else begin
          ce    = {GRF_LANES{use_ld0 | use_ld1}};
          we    = {GRF_LANES{1'b0}};
          addr  = use_ld0 ? row_0 : row_1;
          wdata = dr_wdata[bank*BANK_DATA_W+:BANK_DATA_W];
        end
      end

      grf_dpipe_bank u_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .regs_en_clkgate(regs_en_clkgate),
          .wake           (wake[bank]),
          .ce             (ce),
          .we             (we),
          .addr           (addr),
          .wdata          (wdata),
          .rdata          (rdata[bank*BANK_DATA_W+:BANK_DATA_W]),
          .gated          (bank_gated[bank])
      );
    end
  endgenerate

endmodule
