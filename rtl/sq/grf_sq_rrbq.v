// ============================================================================
// grf_sq_rrbq.v : address-rule query against older stores
// ============================================================================

module grf_sq_rrbq (
    clk,
    rst_n,
    lq_rrbq_valid,
    lq_rrbq_line,
    lq_rrbq_ptr,
    entry_open,
    entry_addr_valid,
    entry_line,
    entry_ssn,
    sq_rrbq_ok
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer SW = GRF_SSN_W;
  localparam integer LW = GRF_LINE_ADDR_W;

  input clk;
  input rst_n;
  input lq_rrbq_valid;
  input [LW-1:0] lq_rrbq_line;
  input [SW-1:0] lq_rrbq_ptr;
  input [N-1:0] entry_open;
  input [N-1:0] entry_addr_valid;
  input [N*LW-1:0] entry_line;
  input [N*SW-1:0] entry_ssn;
  output reg sq_rrbq_ok;

  // --------------------------------------------------------------------------
  // Per-entry compare
  // --------------------------------------------------------------------------

  // An entry at or before the pointer lies less than half the SSN space
  // behind it. An older op still without an address blocks the query.
  wire [N-1:0] entry_block;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      wire [SW-1:0] behind = lq_rrbq_ptr - entry_ssn[entry*SW+:SW];
      wire          older = ~behind[SW-1];
      wire          lower = entry_addr_valid[entry] & (entry_line[entry*LW+:LW] < lq_rrbq_line);
      assign entry_block[entry] = entry_open[entry] & older & ~lower;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Answer, one cycle later
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_rrbq_ok <= 1'b0;
    end else begin
      sq_rrbq_ok <= lq_rrbq_valid & ~|entry_block;
    end
  end

endmodule
