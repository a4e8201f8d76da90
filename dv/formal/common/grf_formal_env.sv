// ============================================================================
// grf_formal_env.sv : reset, home snoop ids and RRB pointers
// ============================================================================

module grf_formal_env (
    clk,
    rst_n,
    started,
    home_snp_valid,
    home_snp_id,
    rsp_close_valid,
    rsp_close_id,
    dat_close_valid,
    dat_close_id,
    id_out,
    id_closing,
    entry_ptr,
    sb_ssn_oldest,
    sb_ssn_any,
    sb_boundary_valid,
    rrb_group_full,
    satisfied
);

  `include "grf_params.vh"
  `include "grf_formal_ssn.vh"

  // Reset is asserted in the first cycle only, or may return at any time
  parameter integer RESET_ONCE = 1;

  // Snoop ids followed at the home, and RRB entries whose pointers are read
  parameter integer ID_BITS = 1;
  parameter integer ENTRIES = 1;

  localparam integer IDS = 1 << ID_BITS;
  localparam integer SSN_W = GRF_SSN_W;

  input clk;
  input rst_n;
  output reg started;
  input home_snp_valid;
  input [ID_BITS-1:0] home_snp_id;
  input rsp_close_valid;
  input [ID_BITS-1:0] rsp_close_id;
  input dat_close_valid;
  input [ID_BITS-1:0] dat_close_id;
  output reg [IDS-1:0] id_out;
  output [IDS-1:0] id_closing;
  input [ENTRIES*SSN_W-1:0] entry_ptr;
  input [SSN_W-1:0] sb_ssn_oldest;
  input sb_ssn_any;
  input sb_boundary_valid;
  input rrb_group_full;
  output [ENTRIES-1:0] satisfied;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started && RESET_ONCE != 0) assume (rst_n);
  end

  // --------------------------------------------------------------------------
  // Snoop ids out at the home
  // --------------------------------------------------------------------------

  // An id is out from its SNP flit until its answer closes: a response
  // without data, or the last DAT-out beat of one with data.
  wire [IDS-1:0] one = {{(IDS - 1) {1'b0}}, 1'b1};
  wire [IDS-1:0] id_sent = home_snp_valid ? one << home_snp_id : {IDS{1'b0}};
  wire [IDS-1:0] rsp_closing = rsp_close_valid ? one << rsp_close_id : {IDS{1'b0}};
  wire [IDS-1:0] dat_closing = dat_close_valid ? one << dat_close_id : {IDS{1'b0}};

  assign id_closing = rsp_closing | dat_closing;

  always @(posedge clk) begin
    if (!rst_n) begin
      id_out <= {IDS{1'b0}};
    end else begin
      id_out <= (id_out & ~id_closing) | id_sent;
    end
  end

  // --------------------------------------------------------------------------
  // RRB pointers and the SB
  // --------------------------------------------------------------------------

  // A pointer is satisfied once every store up to it is complete
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_sat
      assign satisfied[entry] = !sb_ssn_any || ssn_before(
          entry_ptr[entry*SSN_W+:SSN_W], sb_ssn_oldest
      );
    end
  endgenerate

  // The SB marks a boundary only with the open group full
  always @(*) begin
    if (sb_boundary_valid) assume (rrb_group_full);
  end

endmodule
