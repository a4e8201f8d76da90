// ============================================================================
// grf_ram_sp_sva.sv
// Bound checker for the single-port RAM wrapper
// ============================================================================

module grf_ram_sp_sva #(
    parameter int DEPTH      = 16,
    parameter int WIDTH      = 32,
    parameter int LANES      = 1,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  ce,
    input logic [     LANES-1:0] we,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic [     WIDTH-1:0] wdata,
    input logic [     WIDTH-1:0] rdata
);

  localparam int LANE_WIDTH = WIDTH / LANES;

  // Enabled lanes of the write data
  logic [WIDTH-1:0] lane_mask;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_mask[lane*LANE_WIDTH+:LANE_WIDTH] = {LANE_WIDTH{we[lane]}};
    end
  end

  // --------------------------------------------------------------------------
  // Access controls
  // --------------------------------------------------------------------------

  a_ce_known :
  assert property (@(posedge clk) !$isunknown(ce))
  else $error("grf_ram_sp: ce unknown");

  a_we_known :
  assert property (@(posedge clk) ce |-> !$isunknown(we))
  else $error("grf_ram_sp: we unknown during an access");

  a_addr_known :
  assert property (@(posedge clk) ce |-> !$isunknown(addr))
  else $error("grf_ram_sp: addr unknown during an access");

  a_addr_range :
  assert property (@(posedge clk) ce |-> int'(addr) < DEPTH)
  else $error("grf_ram_sp: addr %0d past DEPTH %0d", addr, DEPTH);

  a_wdata_known :
  assert property (@(posedge clk) ce && |we |-> !$isunknown(wdata & lane_mask))
  else $error("grf_ram_sp: write data unknown in an enabled lane");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_read :
  cover property (@(posedge clk) ce && we == '0);
  c_write_all :
  cover property (@(posedge clk) ce && &we);
  c_read_after_write :
  cover property (@(posedge clk) ce && |we ##1 ce && we == '0);

endmodule

bind grf_ram_sp grf_ram_sp_sva #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .LANES     (LANES),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_grf_ram_sp_sva (
    .clk  (clk),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
