// ============================================================================
// grf_formal_env.sv : reset, snoop ids, RRB pointers and SB boundaries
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
    rrb_group_full,
    rrb_max_ptr,
    rrb_max_ptr_valid,
    sq_flush_valid,
    sq_flush_ssn,
    sb_boundary_valid,
    boundary_ssn,
    boundary_written,
    satisfied,
    bound_valid,
    bound_ssn,
    bound_oldest_ssn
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
  input rrb_group_full;
  input [SSN_W-1:0] rrb_max_ptr;
  input rrb_max_ptr_valid;
  input sq_flush_valid;
  input [SSN_W-1:0] sq_flush_ssn;
  input sb_boundary_valid;
  input [SSN_W-1:0] boundary_ssn;
  input boundary_written;
  output [ENTRIES-1:0] satisfied;
  output bound_valid;
  output [SSN_W-1:0] bound_ssn;
  output [SSN_W-1:0] bound_oldest_ssn;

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

  // --------------------------------------------------------------------------
  // Open boundaries in the SB
  // --------------------------------------------------------------------------

  // The model keeps at most two open boundaries, oldest first, and the SB
  // marks no third while both are open. Boundaries are written in SSN order,
  // so the oldest leaves first. The youngest is reported as sb_bound_valid
  // and sb_bound_ssn from the cycle after its mark to the cycle after its
  // write.
  localparam [1:0] BOUNDS = 2'd2;

  reg [1:0] bound_count;
  reg [SSN_W-1:0] bound_first;
  reg [SSN_W-1:0] bound_last;

  wire popping = boundary_written && (bound_count != 2'd0);
  wire [1:0] count_left = bound_count - popping;
  wire limit_valid = count_left != 2'd0;
  wire [SSN_W-1:0] limit_ssn = popping ? bound_last : bound_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_count <= 2'd0;
      bound_first <= {SSN_W{1'b0}};
      bound_last  <= {SSN_W{1'b0}};
    end else begin
      bound_count <= count_left + sb_boundary_valid;
      if (popping) bound_first <= bound_last;
      if (sb_boundary_valid) begin
        bound_last <= boundary_ssn;
        if (count_left == 2'd0) bound_first <= boundary_ssn;
      end
    end
  end

  assign bound_valid      = bound_count != 2'd0;
  assign bound_ssn        = bound_last;
  assign bound_oldest_ssn = bound_first;

  always @(*) begin
    // A boundary closes a full group and follows every live pointer and
    // every open boundary
    if (sb_boundary_valid) begin
      assume (rrb_group_full);
      assume (count_left < BOUNDS);
      if (rrb_max_ptr_valid) assume (ssn_before(rrb_max_ptr, boundary_ssn));
      if (bound_valid) assume (ssn_before(bound_last, boundary_ssn));
    end

    // Only an open boundary is written, and no flush removes one, since it
    // is a committed store. The flush point is at or after the boundary: a
    // point exactly half the SSN range away is before it in neither order,
    // and would let a flush pull the next group's pointers back past it.
    if (boundary_written) assume (bound_valid);
    if (sq_flush_valid && bound_valid) assume (ssn_at_or_before(bound_last, sq_flush_ssn));
    if (sq_flush_valid && sb_boundary_valid) assume (ssn_at_or_before(boundary_ssn, sq_flush_ssn));

    // The oldest incomplete store is never younger than an open boundary. The
    // SB reports a write in the cycle after it, which is when one leaves.
    if (limit_valid) assume (sb_ssn_any && !ssn_before(limit_ssn, sb_ssn_oldest));
  end

endmodule
