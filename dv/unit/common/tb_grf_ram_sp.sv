// ============================================================================
// tb_grf_ram_sp.sv
// RAM wrapper test over macro and flop shapes
// ============================================================================

module tb_grf_ram_sp;

  localparam int CASES = 7;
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

  tb_grf_ram_sp_case #(
      .DEPTH(512),
      .WIDTH(8),
      .LANES(1),
      .SALT (1)
  ) u_macro_512x8 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_grf_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(256),
      .LANES(1),
      .SALT (2)
  ) u_macro_64x256 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_grf_ram_sp_case #(
      .DEPTH(128),
      .WIDTH(64),
      .LANES(1),
      .SALT (3)
  ) u_macro_128x64 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_grf_ram_sp_case #(
      .DEPTH(16),
      .WIDTH(32),
      .LANES(4),
      .SALT (4)
  ) u_flops_16x32 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  tb_grf_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(64),
      .LANES(8),
      .SALT (5)
  ) u_flops_64x64 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  tb_grf_ram_sp_case #(
      .DEPTH(12),
      .WIDTH(10),
      .LANES(1),
      .SALT (6)
  ) u_flops_12x10 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  tb_grf_ram_sp_case #(
      .DEPTH(256),
      .WIDTH(256),
      .LANES(1),
      .SALT (7)
  ) u_macro_256x256 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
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
        $fatal(1, "tb_grf_ram_sp: timeout");
      end
    join_any
    disable fork;

    total_errors = 0;
    total_checks = 0;
    for (int index = 0; index < CASES; index++) begin
      total_errors += errors[index];
      total_checks += checks[index];
    end
    $display("tb_grf_ram_sp: %0d reads checked, %0d errors", total_checks, total_errors);
    if (total_errors != 0 || total_checks == 0) $fatal(1, "tb_grf_ram_sp: FAIL");
    $finish;
  end

endmodule
