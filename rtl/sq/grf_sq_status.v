// ============================================================================
// grf_sq_status.v : store queue status for the other units
// ============================================================================

module grf_sq_status (
    count,
    from_head,
    head_fence,
    head_fence_held,
    head_taken,
    head_done,
    head_device,
    head_ssn,
    entry_valid,
    entry_addr_valid,
    entry_committed,
    entry_done,
    entry_fence,
    entry_pred_o,
    entry_atomic,
    entry_plain_store,
    entry_ssn,
    entry_line,
    atom_line_q,
    sq_oldest_ssn,
    sq_oldest_any,
    sq_noaddr_ssn,
    sq_noaddr_any,
    sq_atomic_ssn,
    sq_atomic_any,
    sq_empty,
    sq_line_busy
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer CW = GRF_SQ_CNT_W;
  localparam integer SW = GRF_SSN_W;
  localparam integer LW = GRF_LINE_ADDR_W;

  input [CW-1:0] count;
  input [N-1:0] from_head;
  input head_fence;
  input head_fence_held;
  input head_taken;
  input head_done;
  input head_device;
  input [SW-1:0] head_ssn;
  input [N-1:0] entry_valid;
  input [N-1:0] entry_addr_valid;
  input [N-1:0] entry_committed;
  input [N-1:0] entry_done;
  input [N-1:0] entry_fence;
  input [N-1:0] entry_pred_o;
  input [N-1:0] entry_atomic;
  input [N-1:0] entry_plain_store;
  input [N*SW-1:0] entry_ssn;
  input [N*LW-1:0] entry_line;
  input [LW-1:0] atom_line_q;

  output [SW-1:0] sq_oldest_ssn;
  output sq_oldest_any;
  output reg [SW-1:0] sq_noaddr_ssn;
  output sq_noaddr_any;
  output reg [SW-1:0] sq_atomic_ssn;
  output sq_atomic_any;
  output sq_empty;
  output sq_line_busy;

  // --------------------------------------------------------------------------
  // Oldest incomplete op
  // --------------------------------------------------------------------------

  // A fence at the head, unless held for the device path, and a head op
  // already performed are complete
  wire head_complete = (head_fence & ~head_fence_held) | (head_taken & (head_done | head_device));

  assign sq_oldest_any = head_complete ? (count > {{(CW - 1) {1'b0}}, 1'b1}) :
      (count != {CW{1'b0}});
  assign sq_oldest_ssn = head_ssn + {{(SW - 1) {1'b0}}, head_complete};
  assign sq_empty = (count == {CW{1'b0}});

  // --------------------------------------------------------------------------
  // Oldest op without an address, oldest atomic
  // --------------------------------------------------------------------------

  wire [N-1:0] noaddr_request = entry_valid & ~entry_addr_valid & ~entry_fence;
  // A fence with O in its predecessor set counts with the atomics, so that
  // no load behind it completes through the RRB while it waits for the
  // device path
  wire [N-1:0] atomic_request = entry_valid & ((entry_atomic & ~entry_done) | entry_pred_o);
  wire [N-1:0] noaddr_grant;
  wire [N-1:0] atomic_grant;

  grf_sq_pick #(
      .ENTRIES (N),
      .YOUNGEST(0)
  ) u_noaddr_pick (
      .request  (noaddr_request),
      .from_head(from_head),
      .grant    (noaddr_grant)
  );

  grf_sq_pick #(
      .ENTRIES (N),
      .YOUNGEST(0)
  ) u_atomic_pick (
      .request  (atomic_request),
      .from_head(from_head),
      .grant    (atomic_grant)
  );

  assign sq_noaddr_any = |noaddr_request;
  assign sq_atomic_any = |atomic_request;

  integer slot;
  always @(*) begin
    sq_noaddr_ssn = {SW{1'b0}};
    sq_atomic_ssn = {SW{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      sq_noaddr_ssn = sq_noaddr_ssn | ({SW{noaddr_grant[slot]}} & entry_ssn[slot*SW+:SW]);
      sq_atomic_ssn = sq_atomic_ssn | ({SW{atomic_grant[slot]}} & entry_ssn[slot*SW+:SW]);
    end
  end

  // --------------------------------------------------------------------------
  // Line held for an atomic
  // --------------------------------------------------------------------------

  // Committed stores still here that an AMO, LR or SC at the head must wait for
  wire [N-1:0] line_busy;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_line_busy
      assign line_busy[entry] = entry_plain_store[entry] & entry_committed[entry] &
          (entry_line[entry*LW+:LW] == atom_line_q);
    end
  endgenerate

  assign sq_line_busy = |line_busy;

endmodule
