// ============================================================================
// tb_grf_pf.sv : unit testbench for grf_pf
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_pf;

  `include "tb_grf_pf_model.svh"

  localparam int WATCHDOG_CYCLES = 400;
  localparam int IDLE_GATE = 16;
  localparam int RESULT_DELAY = 3;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // --------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic        regs_en_prefetch;
  logic        regs_en_clkgate;
  logic [ 1:0] dp_pf_train_valid_s3;
  logic [87:0] dp_pf_train_addr_s3;
  logic [ 1:0] dp_pf_train_miss_s3;
  logic        pf_req_valid;
  logic [37:0] pf_req_line;
  logic        dp_pf_ready;
  logic        dp_pf_issued;
  logic        dp_pf_dropped;
  logic        dp_pf_used_valid;
  logic        pf_clk_gated;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_pf u_dut (.*);

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------

  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'(rnd() % 100) < pct;
  endfunction

  // --------------------------------------------------------------------------
  // Knobs and state
  // --------------------------------------------------------------------------

  int      scale;
  int      ready_pct;
  int      issue_pct;  // a taken probe that allocates an MSHR
  int      used_pct;  // an issued prefetch later hit by a demand load
  int      hold_ready_until;  // no probe taken before this cycle
  bit      dense;  // random traffic: invariants only, no model

  pf_model model;
  int      cycle;
  int      errors;
  bit      env_started;

  typedef struct {
    bit [1:0]    valid;
    logic [37:0] line[2];
    bit [1:0]    miss;
  } train_t;

  train_t train_next;  // training inputs for the next cycle
  bit train_pending;
  logic [37:0] got[$];  // probes taken since the last check
  int issue_due[$];  // cycles of probe results
  bit issue_ok[$];
  int used_due[$];
  longint pages_seen[longint];
  bit en_last;
  int last_activity;
  int stat_issued;
  int stat_used;
  int stat_degree_seen[5];
  int stat_gated;
  int queued_events;  // training events not yet taken by the table
  int clkgate_change;
  bit clkgate_last;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  task automatic drive();
    dp_pf_train_valid_s3 = 2'b00;
    dp_pf_train_miss_s3  = 2'(rnd());
    dp_pf_train_addr_s3  = {rnd(), rnd(), rnd()};
    if (train_pending) begin
      for (int p = 0; p < 2; p++) begin
        dp_pf_train_valid_s3[p] = train_next.valid[p];
        if (train_next.valid[p]) begin
          dp_pf_train_addr_s3[p*44+:44] = {train_next.line[p], 6'(rnd())};
          dp_pf_train_miss_s3[p] = train_next.miss[p];
        end
      end
      train_pending = 0;
    end
    dp_pf_ready   = cycle >= hold_ready_until && chance(ready_pct);
    dp_pf_issued  = 1'b0;
    dp_pf_dropped = 1'b0;
    if (issue_due.size() != 0 && issue_due[0] == cycle) begin
      void'(issue_due.pop_front());
      if (issue_ok.pop_front()) dp_pf_issued = 1'b1;
      else dp_pf_dropped = 1'b1;
    end
    dp_pf_used_valid = 1'b0;
    foreach (used_due[k]) begin
      if (used_due[k] <= cycle) begin
        dp_pf_used_valid = 1'b1;
        used_due.delete(k);
        break;
      end
    end
  endtask

  task automatic observe();
    bit active = 0;
    if (regs_en_clkgate != clkgate_last) clkgate_change = cycle;
    clkgate_last = regs_en_clkgate;

    // Clock gate: the flag rises after exactly IDLE_GATE idle cycles, never
    // while gating is disabled. Use is a training event, a probe offered or a
    // probe result.
    if (pf_clk_gated === 1'b1) begin
      stat_gated++;
      if (cycle - clkgate_change <= 2 ? 0 : !regs_en_clkgate)
        fail("table clock gated with gating disabled");
      if (cycle - last_activity <= IDLE_GATE) fail("table clock gated too early");
    end
    if (regs_en_clkgate && cycle - clkgate_change > 2 && pf_clk_gated !== 1'b1 && cycle - last_activity > IDLE_GATE)
      fail($sformatf(
           "table clock not gated after the idle count (activity %0d, gating on %0d)",
           last_activity,
           clkgate_change
           ));

    // Probe taken
    if (pf_req_valid === 1'b1 && dp_pf_ready) begin
      logic [31:0] page = pf_req_line[37:6];
      got.push_back(pf_req_line);
      active = 1;
      if (!en_last) fail("probe offered with the prefetcher off");
      if (dense && !pages_seen.exists(longint'(page)))
        fail($sformatf("probe %h in a page never trained", pf_req_line));
      issue_due.push_back(cycle + RESULT_DELAY);
      issue_ok.push_back(chance(issue_pct));
    end
    if (!en_last && pf_req_valid === 1'b1)
      fail("probe offered after the prefetcher was turned off");

    // Results reach the throttle in the cycle they are driven
    if (dp_pf_issued) begin
      stat_issued++;
      if (chance(used_pct)) begin
        used_due.push_back(cycle + range(1, 4));
      end
    end
    if (dp_pf_used_valid) stat_used++;
    if (!dense) model.results(dp_pf_issued, dp_pf_used_valid);
    stat_degree_seen[model.degree]++;

    // Training reaches the table in a later cycle; turning off empties the queue
    if (!regs_en_prefetch) queued_events = 0;
    if (queued_events != 0) begin
      active = 1;
      queued_events--;
    end
    for (int p = 0; p < 2; p++) begin
      if (dp_pf_train_valid_s3[p] && regs_en_prefetch) begin
        queued_events++;
        if (dp_pf_train_miss_s3[p]) pages_seen[longint'(dp_pf_train_addr_s3[p*44+12+:32])] = 1;
      end
    end
    if (queued_events > 4) queued_events = 4;
    if (dp_pf_train_valid_s3 != 0 || pf_req_valid === 1'b1 || dp_pf_issued || dp_pf_dropped)
      active = 1;
    if (active) last_activity = cycle;
    en_last = regs_en_prefetch;
  endtask

  initial begin : env
    wait (env_started);
    forever begin
      @(negedge clk);
      drive();
      #1;
      if (rst_n) observe();
      else en_last = regs_en_prefetch;
      cycle++;
    end
  end

  task automatic settle();
    @(posedge clk);
    #0.2;
  endtask

  // --------------------------------------------------------------------------
  // Test helpers
  // --------------------------------------------------------------------------

  task automatic default_knobs();
    ready_pct        = 70;
    issue_pct        = 100;
    used_pct         = 75;
    hold_ready_until = 0;
    dense            = 0;
    regs_en_prefetch = 1'b1;
    regs_en_clkgate  = 1'b1;
  endtask

  function automatic logic [37:0] line_at(longint page, int off);
    return {page[31:0], 6'(off)};
  endfunction

  // Quiet: no probe offered or pending and no result on its way
  task automatic wait_quiet();
    int quiet = 0;
    int start = cycle;
    while (quiet < 3) begin
      settle();
      if (pf_req_valid === 1'b0 && issue_due.size() == 0 && used_due.size() == 0 && !train_pending)
        quiet++;
      else quiet = 0;
      if (cycle - start > WATCHDOG_CYCLES)
        $fatal(
            1,
            "cycle %0d: prefetcher never went quiet (offer %b, results %0d, used %0d)",
            cycle,
            pf_req_valid,
            issue_due.size(),
            used_due.size()
        );
    end
  endtask

  // Spaced training: one or two events in one cycle, then every probe they
  // start is compared with the model
  task automatic train2(logic [37:0] line0, bit miss0, bit two = 0, logic [37:0] line1 = '0,
                        bit miss1 = 1);
    logic [37:0] expected[$];
    wait_quiet();
    got.delete();
    train_next.valid   = {two, 1'b1};
    train_next.line[0] = line0;
    train_next.line[1] = line1;
    train_next.miss    = {miss1, miss0};
    train_pending      = 1;
    hold_ready_until   = cycle + 4;
    if (regs_en_prefetch) begin
      model.train(line0, miss0);
      if (two) model.train(line1, miss1);
    end
    while (model.engine_valid) expected.push_back(model.issue());
    wait_quiet();
    if (got.size() != expected.size()) begin
      fail($sformatf(
           "after training %h: %0d probes, model %0d (degree %0d)",
           line0,
           got.size(),
           expected.size(),
           model.degree
           ));
    end else begin
      foreach (got[k]) begin
        if (got[k] !== expected[k])
          fail($sformatf("probe %0d line %h, model %h", k, got[k], expected[k]));
      end
    end
  endtask

  // Misses on consecutive cycles with no probe taken until all are in the
  // table, then the probes they leave are compared with the model
  task automatic train_burst(logic [37:0] lines[$]);
    logic [37:0] expected[$];
    wait_quiet();
    got.delete();
    hold_ready_until = cycle + lines.size() + 6;
    foreach (lines[k]) begin
      train_next.valid   = 2'b01;
      train_next.line[0] = lines[k];
      train_next.miss    = 2'b01;
      train_pending      = 1;
      model.train(lines[k], 1'b1);
      settle();
    end
    while (model.engine_valid) expected.push_back(model.issue());
    wait_quiet();
    if (got.size() != expected.size())
      fail($sformatf("after a burst: %0d probes, model %0d", got.size(), expected.size()));
    foreach (got[k])
      if (k < expected.size() && got[k] !== expected[k])
        fail($sformatf("probe %0d line %h, model %h", k, got[k], expected[k]));
  endtask

  task automatic train(logic [37:0] line, bit miss = 1);
    train2(line, miss);
  endtask

  task automatic do_reset();
    settle();
    rst_n = 1'b0;
    train_pending = 0;
    issue_due.delete();
    issue_ok.delete();
    used_due.delete();
    got.delete();
    pages_seen.delete();
    model.reset();
    repeat (2) settle();
    rst_n = 1'b1;
    // The idle count starts in reset
    last_activity = cycle - 1;
    queued_events = 0;
  endtask

  function automatic int times(int count);
    return count * scale;
  endfunction

  `include "tb_grf_pf_tests.svh"

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ longint'(seed) * 64'h1000_0001;
    void'(rnd());
    model = new();
    errors = 0;
    cycle = 0;
    last_activity = 0;
    default_knobs();
    rst_n = 1'b0;
    train_pending = 0;
    env_started = 1'b1;
    repeat (3) settle();
    rst_n = 1'b1;

    run_all_tests();

    $display("probes issued %0d, used %0d, cycles gated %0d", stat_issued, stat_used, stat_gated);
    for (int d = 0; d <= DEGREE_MAX; d++) begin
      if (stat_degree_seen[d] == 0) fail($sformatf("degree %0d never reached", d));
    end
    if (stat_gated == 0) fail("table clock never gated");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
