// ============================================================================
// tb_grf_clkgate.sv
// Clock gate test, enables changed in both clock phases
// ============================================================================

module tb_grf_clkgate;

  localparam int CYCLES = 4000;
  localparam int HALF_PERIOD = 50;

  logic clk;
  logic enable;
  logic test_enable;
  logic clk_gated;

  grf_clkgate u_dut (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .clk_gated  (clk_gated)
  );

  // --------------------------------------------------------------------------
  // Clock with edge times recorded
  // --------------------------------------------------------------------------

  time rise_time;
  time fall_time;
  int  cycle;

  initial begin
    clk       = 1'b0;
    rise_time = 0;
    fall_time = 0;
    cycle     = 0;
    forever begin
      #HALF_PERIOD;
      rise_time = $time;
      cycle++;
      clk = 1'b1;
      #HALF_PERIOD;
      fall_time = $time;
      clk = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Gated clock monitor
  // --------------------------------------------------------------------------

  int  errors;
  int  pulses;
  int  gated_rises;
  time gated_rise_time;
  time gated_fall_time;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("tb_grf_clkgate: cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk_gated) begin
    gated_rises++;
    gated_rise_time = $time;
    if (clk !== 1'b1 || $time != rise_time) fail("gated clock rose away from a rising edge");
  end

  always @(negedge clk_gated) begin
    gated_fall_time = $time;
    if (clk !== 1'b0 || $time != fall_time) fail("gated clock fell away from a falling edge");
  end

  // The expected pulse is decided by the enables just before the rising edge.
  logic expect_pulse;

  always @(posedge clk) begin
    expect_pulse = enable | test_enable;
  end

  // Checked on the falling edge, once the high phase is over
  always @(negedge clk) begin
    #1;
    if (expect_pulse === 1'b1) begin
      pulses++;
      if (gated_rises != 1) fail($sformatf("%0d gated pulses, expected 1", gated_rises));
      else if (gated_rise_time != rise_time || gated_fall_time != fall_time) begin
        fail("gated pulse shorter than the clock high phase");
      end
    end else if (gated_rises != 0) begin
      fail($sformatf("%0d gated pulses while the gate was closed", gated_rises));
    end
    if (clk_gated !== 1'b0) fail("gated clock not low in the low phase");
    gated_rises = 0;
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

  // Enables change at a random offset inside the period, never on an edge.
  // Changes in the high phase must not show until the next cycle, and a
  // change in the low phase must act on the next rising edge.
  initial begin
    int unsigned seed;
    int          mode;

    errors      = 0;
    pulses      = 0;
    gated_rises = 0;
    enable      = 1'b0;
    test_enable = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h9e37_79b9 | 32'h1;

    repeat (CYCLES) begin
      int offset;
      int spent;

      do begin
        offset = 1 + int'(rng_next() % (2 * HALF_PERIOD - 2));
      end while (offset == HALF_PERIOD || offset == HALF_PERIOD - 1);
      spent = offset;
      #(offset);

      mode = int'(rng_next() % 8);
      if (mode < 3) enable = ~enable;
      else if (mode == 3) test_enable = (rng_next() % 4) == 0;
      else if (mode == 4) begin
        enable = 1'b1;
        #(1);
        enable = 1'b0;
        spent++;
      end
      #(2 * HALF_PERIOD - spent);
    end

    $display("tb_grf_clkgate: %0d cycles, %0d pulses, %0d errors", cycle, pulses, errors);
    if (errors != 0 || pulses == 0 || pulses == cycle) $fatal(1, "tb_grf_clkgate: FAIL");
    $finish;
  end

endmodule
