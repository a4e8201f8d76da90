// ============================================================================
// tb_grf_fifo.sv : FIFO test over power-of-two and other depths
// ============================================================================

module tb_grf_fifo;

  localparam int CASES = 4;
  localparam int TIMEOUT_CYCLES = 20000;

  logic             clk;
  logic [CASES-1:0] done;
  int               errors[CASES];
  int               checks[CASES];

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // --------------------------------------------------------------------------
  // Shapes
  // --------------------------------------------------------------------------

  tb_grf_fifo_case #(
      .WIDTH(9),
      .DEPTH(4),
      .IDX_W(2),
      .SALT (1)
  ) u_depth4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_grf_fifo_case #(
      .WIDTH(518),
      .DEPTH(2),
      .IDX_W(1),
      .SALT (2)
  ) u_depth2 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_grf_fifo_case #(
      .WIDTH(12),
      .DEPTH(3),
      .IDX_W(2),
      .SALT (3)
  ) u_depth3 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_grf_fifo_case #(
      .WIDTH(5),
      .DEPTH(1),
      .IDX_W(1),
      .SALT (4)
  ) u_depth1 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  initial begin
    int total_errors;
    int total_checks;

    fork
      wait (&done);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "tb_grf_fifo: timeout");
      end
    join_any
    disable fork;

    total_errors = 0;
    total_checks = 0;
    for (int index = 0; index < CASES; index++) begin
      total_errors += errors[index];
      total_checks += checks[index];
    end
    $display("tb_grf_fifo: %0d checks, %0d errors", total_checks, total_errors);
    if (total_errors != 0 || total_checks == 0) $fatal(1, "tb_grf_fifo: FAIL");
    $finish;
  end

endmodule
