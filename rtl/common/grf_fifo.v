// ============================================================================
// grf_fifo.v : register FIFO of parameterized width and depth
// ============================================================================

module grf_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2,
    parameter integer IDX_W = 1
) (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head_data,
    head_idx,
    tail_idx,
    count,
    empty,
    full
);

  localparam integer LAST_INT = DEPTH - 1;
  localparam [IDX_W-1:0] LAST = LAST_INT[IDX_W-1:0];
  localparam [IDX_W:0] FULL_COUNT = DEPTH[IDX_W:0];
  localparam [IDX_W:0] ZERO_COUNT = {(IDX_W + 1) {1'b0}};

  input clk;
  input rst_n;
  input push;
  input [WIDTH-1:0] push_data;
  input pop;
  output [WIDTH-1:0] head_data;
  output [IDX_W-1:0] head_idx;
  output [IDX_W-1:0] tail_idx;
  output [IDX_W:0] count;
  output empty;
  output full;

  function [IDX_W-1:0] next_idx;
    input [IDX_W-1:0] index;
    begin
      next_idx = (index == LAST) ? {IDX_W{1'b0}} : index + 1'b1;
    end
  endfunction

  reg [WIDTH-1:0] slot_q  [0:DEPTH-1];
  reg [IDX_W-1:0] head_q;
  reg [IDX_W-1:0] tail_q;
  reg [  IDX_W:0] count_q;

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {IDX_W{1'b0}};
      tail_q  <= {IDX_W{1'b0}};
      count_q <= ZERO_COUNT;
    end else begin
      if (push) begin
        tail_q <= next_idx(tail_q);
      end
      if (pop) begin
        head_q <= next_idx(head_q);
      end
      count_q <= count_q + {{IDX_W{1'b0}}, push} - {{IDX_W{1'b0}}, pop};
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // Slots hold data only and are not reset. A slot is read only once written.
  always @(posedge clk) begin
    if (push) begin
      slot_q[tail_q] <= push_data;
    end
  end

  assign head_data = slot_q[head_q];
  assign head_idx  = head_q;
  assign tail_idx  = tail_q;
  assign count     = count_q;
  assign empty     = (count_q == ZERO_COUNT);
  assign full      = (count_q == FULL_COUNT);

endmodule
