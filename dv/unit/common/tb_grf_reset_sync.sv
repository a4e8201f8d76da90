// ============================================================================
// tb_grf_reset_sync.sv
// Reset synchronizer test with random reset pulses
// ============================================================================

module tb_grf_reset_sync;

  localparam int EVENTS = 3000;
  localparam int HALF_PERIOD = 10;

  logic clk;
  logic rst_n_in;
  logic rst_n_out;

  grf_reset_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // --------------------------------------------------------------------------
  // Model and checks
  // --------------------------------------------------------------------------

  // Rising edges seen with the input released, saturating at two
  int released_edges;
  int errors;
  int checks;
  int releases;

  task automatic check(string where);
    logic expect_out;
    expect_out = rst_n_in === 1'b1 && released_edges >= 2;
    checks++;
    if (rst_n_out !== expect_out) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_grf_reset_sync: %0t %s: output %b, expected %b", $time, where, rst_n_out,
                 expect_out);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n_in === 1'b1) begin
      if (released_edges < 2) released_edges++;
      if (released_edges == 2) releases++;
    end else begin
      released_edges = 0;
    end
    #0.5;
    check("after clock edge");
  end

  always @(negedge rst_n_in) begin
    released_edges = 0;
    #0.5;
    check("after reset assert");
  end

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

  // Reset edges fall on odd times, clock edges on multiples of ten and
  // checks half a unit later, so none of them meet. Pulses range from a fraction of a cycle to several
  // cycles in both polarities.
  initial begin
    int unsigned seed;

    released_edges = 0;
    errors         = 0;
    checks         = 0;
    releases       = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h9e37_79b9 | 32'h1;

    // The first assertion is an edge at time 1, so that it also resets
    // flops that start at random values in a two-state simulator.
    rst_n_in  = 1'b1;
    #(1);
    rst_n_in = 1'b0;
    repeat (EVENTS) begin
      int hold;
      hold = 2 * (1 + int'(rng_next() % (rng_next() % 4 == 0 ? 40 : 4)));
      #(hold);
      rst_n_in = ~rst_n_in;
    end
    #(2);
    rst_n_in = 1'b1;
    #(10 * HALF_PERIOD);

    $display("tb_grf_reset_sync: %0d checks, %0d releases, %0d errors", checks, releases, errors);
    if (errors != 0 || releases == 0) $fatal(1, "tb_grf_reset_sync: FAIL");
    $finish;
  end

endmodule
