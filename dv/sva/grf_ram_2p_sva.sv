// ============================================================================
// grf_ram_2p_sva.sv
// Bound checker for the two-port RAM wrapper
// ============================================================================

module grf_ram_2p_sva #(
    parameter int DEPTH      = 16,
    parameter int WIDTH      = 32,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  re,
    input logic [ADDR_WIDTH-1:0] raddr,
    input logic [     WIDTH-1:0] rdata,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic [     WIDTH-1:0] wdata
);

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------

  a_re_known :
  assert property (@(posedge clk) !$isunknown(re))
  else $error("grf_ram_2p: re unknown");

  a_raddr_known :
  assert property (@(posedge clk) re |-> !$isunknown(raddr))
  else $error("grf_ram_2p: raddr unknown during a read");

  a_raddr_range :
  assert property (@(posedge clk) re |-> int'(raddr) < DEPTH)
  else $error("grf_ram_2p: raddr %0d past DEPTH %0d", raddr, DEPTH);

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------

  a_we_known :
  assert property (@(posedge clk) !$isunknown(we))
  else $error("grf_ram_2p: we unknown");

  a_waddr_known :
  assert property (@(posedge clk) we |-> !$isunknown(waddr))
  else $error("grf_ram_2p: waddr unknown during a write");

  a_waddr_range :
  assert property (@(posedge clk) we |-> int'(waddr) < DEPTH)
  else $error("grf_ram_2p: waddr %0d past DEPTH %0d", waddr, DEPTH);

  a_wdata_known :
  assert property (@(posedge clk) we |-> !$isunknown(wdata))
  else $error("grf_ram_2p: write data unknown");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_read :
  cover property (@(posedge clk) re && !we);
  c_write :
  cover property (@(posedge clk) we && !re);
  c_read_and_write :
  cover property (@(posedge clk) re && we && raddr != waddr);
  c_collision :
  cover property (@(posedge clk) re && we && raddr == waddr);
  c_read_after_write :
  cover property (@(posedge clk) we ##1 re && raddr == $past(waddr));

endmodule

bind grf_ram_2p grf_ram_2p_sva #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_grf_ram_2p_sva (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata)
);
