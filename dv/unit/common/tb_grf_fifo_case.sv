// ============================================================================
// tb_grf_fifo_case.sv : one FIFO shape against a queue model
// ============================================================================

module tb_grf_fifo_case #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    parameter int IDX_W = 1,
    parameter int SALT  = 0,
    parameter int OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  logic             rst_n;
  logic             push;
  logic [WIDTH-1:0] push_data;
  logic             pop;
  logic [WIDTH-1:0] head_data;
  logic [IDX_W-1:0] head_idx;
  logic [IDX_W-1:0] tail_idx;
  logic [  IDX_W:0] count;
  logic             empty;
  logic             full;

  grf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head_data(head_data),
      .head_idx (head_idx),
      .tail_idx (tail_idx),
      .count    (count),
      .empty    (empty),
      .full     (full)
  );

  // --------------------------------------------------------------------------
  // Model and checks
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] model[$];

  task automatic expect_equal(string what, longint seen, longint wanted);
    checks++;
    if (seen != wanted) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_grf_fifo: depth %0d, %s %0d, expected %0d", DEPTH, what, seen, wanted);
      end
    end
  endtask

  task automatic check_state();
    expect_equal("count", count, model.size());
    expect_equal("empty", empty, model.size() == 0);
    expect_equal("full", full, model.size() == DEPTH);
    if (model.size() != 0) begin
      checks++;
      if (head_data !== model[0]) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_grf_fifo: depth %0d, head %h, expected %h", DEPTH, head_data, model[0]);
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  int unsigned rng_state;

  function automatic int unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // Phases lean towards pushes, then pops, then neither, so that the queue
  // runs full and empty many times
  initial begin
    int unsigned seed;
    int lean;
    logic [WIDTH+31:0] wide;

    done      = 1'b0;
    errors    = 0;
    checks    = 0;
    rst_n     = 1'b0;
    push      = 1'b0;
    pop       = 1'b0;
    push_data = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h9E37_79B9 + SALT + 1;

    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    check_state();

    for (int op = 0; op < OPS; op++) begin
      if (op % 64 == 0) lean = rng_next() % 3;
      push = !full && (rng_next() % 4 < (lean == 0 ? 3 : 1));
      pop  = !empty && (rng_next() % 4 < (lean == 1 ? 3 : 1));
      for (int word = 0; word < WIDTH; word += 32) begin
        wide[word+:32] = rng_next();
      end
      push_data = wide[WIDTH-1:0];
      @(posedge clk);
      if (pop) void'(model.pop_front());
      if (push) model.push_back(push_data);
      #0.1;
      push = 1'b0;
      pop  = 1'b0;
      check_state();
    end

    done = 1'b1;
  end

endmodule
