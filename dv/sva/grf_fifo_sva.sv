// ============================================================================
// grf_fifo_sva.sv : bound checker for the register FIFO
// ============================================================================

module grf_fifo_sva #(
    parameter int DEPTH = 2,
    parameter int IDX_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             pop,
    input logic [IDX_W-1:0] head_idx,
    input logic [IDX_W-1:0] tail_idx,
    input logic [  IDX_W:0] count,
    input logic             empty,
    input logic             full
);

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("grf_fifo: push while full");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("grf_fifo: pop while empty");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("grf_fifo: push or pop unknown");

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("grf_fifo: count %0d past DEPTH %0d", count, DEPTH);

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(head_idx) < DEPTH && int'(tail_idx) < DEPTH)
  else $error("grf_fifo: index past DEPTH %0d", DEPTH);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) % DEPTH == (int'(tail_idx) - int'(head_idx) + DEPTH) % DEPTH)
  else $error("grf_fifo: count %0d with head %0d and tail %0d", count, head_idx, tail_idx);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (count == '0) && full == (int'(count) == DEPTH))
  else $error("grf_fifo: flags disagree with count %0d", count);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);
  c_push_pop_together :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule

bind grf_fifo grf_fifo_sva #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_grf_fifo_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .push    (push),
    .pop     (pop),
    .head_idx(head_idx),
    .tail_idx(tail_idx),
    .count   (count),
    .empty   (empty),
    .full    (full)
);
