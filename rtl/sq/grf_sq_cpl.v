// ============================================================================
// grf_sq_cpl.v : store-type completion port to the core
// ============================================================================

module grf_sq_cpl (
    clk,
    rst_n,
    flush_valid,
    entry_remove,
    entry_rob,
    from_head,
    issue_cpl_valid,
    issue_cpl_idx,
    issue_cpl_rob,
    issue_cpl_exc,
    fence_cpl_valid,
    fence_cpl_idx,
    fence_cpl_rob,
    atom_cpl_valid,
    atom_cpl_rob,
    atom_cpl_exc,
    atom_cpl_data,
    sq_cpl_atom_ready,
    lsu_st_cpl_valid,
    lsu_st_cpl_rob,
    lsu_st_cpl_exc,
    lsu_st_cpl_data
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer IW = GRF_SQ_IDX_W;
  localparam integer RW = GRF_ROB_TAG_W;
  localparam integer XW = GRF_DATA_W;

  input clk;
  input rst_n;
  input flush_valid;
  input [N-1:0] entry_remove;
  input [N*RW-1:0] entry_rob;
  input [N-1:0] from_head;
  input issue_cpl_valid;
  input [IW-1:0] issue_cpl_idx;
  input [RW-1:0] issue_cpl_rob;
  input [1:0] issue_cpl_exc;
  input fence_cpl_valid;
  input [IW-1:0] fence_cpl_idx;
  input [RW-1:0] fence_cpl_rob;
  input atom_cpl_valid;
  input [RW-1:0] atom_cpl_rob;
  input [1:0] atom_cpl_exc;
  input [XW-1:0] atom_cpl_data;
  output sq_cpl_atom_ready;
  output reg lsu_st_cpl_valid;
  output reg [RW-1:0] lsu_st_cpl_rob;
  output reg [1:0] lsu_st_cpl_exc;
  output reg [XW-1:0] lsu_st_cpl_data;

  // --------------------------------------------------------------------------
  // Choice: waiting entries, then this cycle's issue, then a new fence
  // --------------------------------------------------------------------------

  // Nothing of the unit's own is sent in a flush cycle, so no completion
  // leaves for an entry the flush removes.
  wire [  N-1:0] pending;
  wire [N*2-1:0] pending_exc;
  wire [  N-1:0] pending_grant;
  wire           pending_any;

  grf_sq_pick #(
      .ENTRIES (N),
      .YOUNGEST(0)
  ) u_pending_pick (
      .request  (pending),
      .from_head(from_head),
      .grant    (pending_grant)
  );

  assign pending_any = |pending;

  wire send_pending = ~flush_valid & pending_any;
  wire send_issue = ~flush_valid & ~pending_any & issue_cpl_valid;
  wire send_fence = ~flush_valid & ~pending_any & ~issue_cpl_valid & fence_cpl_valid;
  wire send_own = send_pending | send_issue | send_fence;

  assign sq_cpl_atom_ready = ~send_own;

  reg [RW-1:0] pending_rob;
  reg [   1:0] pick_exc;
  integer slot;
  always @(*) begin
    pending_rob = {RW{1'b0}};
    pick_exc    = 2'd0;
    for (slot = 0; slot < N; slot = slot + 1) begin
      pending_rob = pending_rob | ({RW{pending_grant[slot]}} & entry_rob[slot*RW+:RW]);
      pick_exc    = pick_exc | ({2{pending_grant[slot]}} & pending_exc[slot*2+:2]);
    end
  end

  // --------------------------------------------------------------------------
  // Waiting entries
  // --------------------------------------------------------------------------

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      localparam [IW-1:0] INDEX = entry;

      reg        pending_q;
      reg  [1:0] exc_q;

      wire       issue_wait = issue_cpl_valid & ~send_issue & (issue_cpl_idx == INDEX);
      wire       fence_wait = fence_cpl_valid & ~send_fence & (fence_cpl_idx == INDEX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
          exc_q     <= GRF_EXC_NONE;
        end else if (entry_remove[entry]) begin
          pending_q <= 1'b0;
        end else if (issue_wait) begin
          pending_q <= 1'b1;
          exc_q     <= issue_cpl_exc;
        end else if (fence_wait) begin
          pending_q <= 1'b1;
          exc_q     <= GRF_EXC_NONE;
        end else if (send_pending & pending_grant[entry]) begin
          pending_q <= 1'b0;
        end
      end

      assign pending[entry]          = pending_q;
      assign pending_exc[entry*2+:2] = exc_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Port register
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsu_st_cpl_valid <= 1'b0;
      lsu_st_cpl_rob   <= {RW{1'b0}};
      lsu_st_cpl_exc   <= GRF_EXC_NONE;
      lsu_st_cpl_data  <= {XW{1'b0}};
    end else begin
      lsu_st_cpl_valid <= send_own | atom_cpl_valid;
      if (send_pending) begin
        lsu_st_cpl_rob  <= pending_rob;
        lsu_st_cpl_exc  <= pick_exc;
        lsu_st_cpl_data <= {XW{1'b0}};
      end else if (send_issue) begin
        lsu_st_cpl_rob  <= issue_cpl_rob;
        lsu_st_cpl_exc  <= issue_cpl_exc;
        lsu_st_cpl_data <= {XW{1'b0}};
      end else if (send_fence) begin
        lsu_st_cpl_rob  <= fence_cpl_rob;
        lsu_st_cpl_exc  <= GRF_EXC_NONE;
        lsu_st_cpl_data <= {XW{1'b0}};
      end else if (atom_cpl_valid) begin
        lsu_st_cpl_rob  <= atom_cpl_rob;
        lsu_st_cpl_exc  <= atom_cpl_exc;
        lsu_st_cpl_data <= atom_cpl_data;
      end
    end
  end

endmodule
