// ============================================================================
// tb_tests.svh
// Test sequences selected by +test
// ============================================================================

class tb_tests extends tb_tests_wb;

  int unsigned       iterations;
  int                litmus_runs;
  longint unsigned   flush_y2;
  int                prefix_stores;
  string             prog_path;
  bit          [7:0] all_units;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
    all_units = 8'((1 << ncores) - 1);
  endfunction

  static function int mode_of(string name);
    case (name)
      "rvwmo": return GRF_MODE_RVWMO;
      "rrb":   return GRF_MODE_TSO_RRB;
      default: return GRF_MODE_TSO;
    endcase
  endfunction

  function void print_figure(string name, real value);
    $display("FIGURE %s %0.3f", name, value);
  endfunction

  // A target is compared with the figure here; a miss fails the test.
  function void target(string name, real value, real limit, bit at_most);
    bit met;
    met = at_most ? value <= limit : value >= limit;
    $display("TARGET %s %0.3f %s %0.3f %s", name, value, at_most ? "<=" : ">=", limit,
             met ? "met" : "MISSED");
    if (!met) fail($sformatf("target %s missed: %0.3f", name, value));
  endfunction

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  task main();
    int value;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("trace=%s", trace_path)) trace_path = "";
    if (!$value$plusargs("outcomes=%s", outcome_path)) outcome_path = "";
    if (!$value$plusargs("prog=%s", prog_path)) prog_path = "";
    if (!$value$plusargs("iters=%d", iterations)) iterations = 20;
    if (!$value$plusargs("prefix_stores=%d", prefix_stores)) prefix_stores = 0;
    if ($test$plusargs("same_set")) gen.knobs.same_set = 1'b1;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    begin
      string name;
      if ($value$plusargs("mode=%s", name)) mode = mode_of(name);
    end
    if ($value$plusargs("ops=%d", value)) gen.knobs.ops = value;
    if ($value$plusargs("flush=%d", value)) foreach (cores[c]) cores[c].knobs.flush_rate = value;
    if ($value$plusargs("recall=%d", value)) home.knobs.recall_rate = value;
    $display("tb: test %s, %0d units, seed %0d", test, ncores, seed);

    foreach (vifs[c]) vifs[c].rst_n = 1'b0;
    foreach (apbs[c]) apbs[c].idle();
    foreach (cores[c]) cores[c].drive_idle();
    fork
      clock_loop();
    join_none
    reset_units(all_units, 8);
    wait_ready(all_units);

    case (test)
      "litmus":       test_litmus();
      "random":       test_random();
      "reset":        test_reset();
      "fill_err":     test_fill_err();
      "backpressure": test_backpressure();
      "directed":     test_directed();
      "fig_store":    test_fig_store();
      "fig_lock":     test_fig_lock();
      "fig_wayreads": test_fig_wayreads();
      "flush_late":   test_flush_late();
      "group_reopen": test_group_reopen();
      default: begin
        bit known;
        run_rrb_test(test, known);
        if (!known) fail($sformatf("unknown test %s", test));
      end
    endcase

    check_park_bound();
    write_trace();
    report();
    if (total_errors() > 0) $fatal(1, "tb: TEST FAILED %s, %0d errors", test, total_errors());
    $display("tb: TEST PASSED %s", test);
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Litmus tests
  // --------------------------------------------------------------------------

  task test_litmus();
    tb_program programs[$];
    if (prog_path == "" || !tb_prog_file::read(prog_path, programs)) begin
      fail("litmus test needs +prog with a readable program file");
      return;
    end
    if (outcome_path == "") begin
      fail("litmus test needs +outcomes");
      return;
    end
    outcome_fd = $fopen(outcome_path, "w");
    set_mode_all(mode);
    foreach (programs[p]) begin
      if (programs[p].ncores > ncores) begin
        fail($sformatf(
             "litmus %s needs %0d units, the testbench has %0d",
             programs[p].name,
             programs[p].ncores,
             ncores
             ));
        continue;
      end
      for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
        litmus_iteration(programs[p], iteration);
        if (total_errors() > 0) break;
      end
    end
    $fclose(outcome_fd);
    check_error_status('0);
  endtask

  task litmus_iteration(tb_program litmus, int unsigned iteration);
    tb_program       run;
    tb_program       touch;
    longint unsigned saved [][TB_REGS];
    string           line;

    // Fresh lines on fresh pages every time, so the address order changes
    run   = new(litmus.name, litmus.ncores);
    touch = new(litmus.name, litmus.ncores);
    foreach (litmus.locs[k]) begin
      litmus.locs[k].va = gen.fresh_line();
      run.locs.push_back(litmus.locs[k]);
    end
    gen.add_drain(run);
    touch.locs = run.locs;

    // Some lines start shared or exclusive in some caches
    for (int c = 0; c < litmus.ncores; c++) begin
      foreach (litmus.locs[k]) if (rng.chance(2, 5)) touch.code[c].push_back(gen.load(30, k, 1'b0));
    end

    // In half the iterations stores to other lines run first and fill the
    // store buffer, so the test's own stores wait in the SQ.
    for (int c = 0; c < litmus.ncores; c++) begin
      int prefix;
      prefix = rng.chance(1, 2) ? prefix_stores : 0;
      for (int k = 0; k < prefix; k++) begin
        int loc;
        loc = gen.add(run, $sformatf("fill%0d_%0d", c, k), GRF_SIZE_D, gen.fresh_line());
        run.code[c].push_back(gen.store(loc, gen.unique_value(run.locs[loc])));
      end
      for (int i = 0; i < litmus.code[c].size(); i++) begin
        tb_instr instr;
        instr = litmus.code[c][i].clone();
        if (instr.target != TB_NONE) instr.target += prefix;
        run.code[c].push_back(instr);
      end
      gen.add_epilogue(run, c);
    end
    place(run);
    run_program(touch, "litmus warm-up", 0);
    run_program(run, $sformatf("litmus %s iteration %0d", litmus.name, iteration), 24);
    saved = new[litmus.ncores];
    for (int c = 0; c < litmus.ncores; c++) saved[c] = cores[c].regs;
    settle("litmus");

    line = $sformatf("outcome %s %0d", litmus.name, iteration);
    foreach (litmus.keys[k]) begin
      int              core;
      int              reg_index;
      longint unsigned value;
      int              loc;
      if ($sscanf(litmus.keys[k], "%d:r%d", core, reg_index) == 2) begin
        value = saved[core][reg_index];
      end else begin
        loc   = litmus.find_location(litmus.keys[k]);
        value = home.mem.read(dtlb.translate(litmus.locs[loc].va), litmus.locs[loc].size);
      end
      line = {line, $sformatf(" %s=%0d", litmus.keys[k], value)};
    end
    $fdisplay(outcome_fd, "%s", line);

    // Litmus values repeat across a run, so every iteration is checked alone.
    if (trace_path != "") begin
      trace.model = (mode == GRF_MODE_RVWMO) ? "rvwmo" : "tso";
      if (!trace.write($sformatf("%s.%0d", trace_path, litmus_runs))) errors++;
      trace.restart();
    end
    litmus_runs++;
  endtask

  // --------------------------------------------------------------------------
  // Random runs
  // --------------------------------------------------------------------------

  task test_random();
    tb_program prog;
    string     switching;
    int        allowed   [$];
    if ($test$plusargs("devices")) begin
      gen.knobs.w_device = 4;
      foreach (axis[c]) axis[c].knobs.error_pct = 5;
    end
    if (mode != GRF_MODE_TSO) set_mode_all(mode);
    prog = gen.random_program("random", ncores, gen.knobs.w_device > 0);
    if ($value$plusargs("switch=%s", switching)) begin
      allowed = '{GRF_MODE_TSO, GRF_MODE_TSO_RRB};
      if (switching == "all") allowed.push_back(GRF_MODE_RVWMO);
      mode_switching = 1'b1;
      fork
        switch_modes(allowed);
      join_none
    end
    run_program(prog, "random run");
    mode_switching = 1'b0;
    wait_cycles(50);
    settle("random run");
    check_error_status('0);
    report_counters();
    if (mode == GRF_MODE_TSO_RRB || modes_seen[GRF_MODE_TSO_RRB] > 0) begin
      longint unsigned worst;
      counter_max(GRF_EV_PARK_WORST, worst);
      print_figure("park_worst", real'(worst));
      target("park_worst", real'(worst), real'(GRF_PARK_ANSWER_BOUND), 1'b1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  task check_reset_registers();
    bit [11:0] addr[] = '{
        GRF_REG_ID,
        GRF_REG_MODE,
        GRF_REG_MODE_STAT,
        GRF_REG_ENABLE,
        GRF_REG_POWER,
        GRF_REG_ERR_STAT,
        GRF_REG_ERR_ADDR_L,
        GRF_REG_ERR_ADDR_H,
        GRF_REG_IRQ_EN,
        GRF_REG_CNT_CTRL
    };
    bit [31:0] reset[] = '{
        GRF_ID_VALUE,
        32'h1,
        32'h1,
        32'hF,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h1
    };
    bit [31:0] mask[] = '{
        32'hFFFF_FFFF,
        32'h3,
        32'h13,
        32'hF,
        32'h1,
        32'h3,
        32'hFFFF_FFFF,
        32'hFFF,
        32'h3,
        32'h1
    };
    bit [11:0] unmapped[] = '{12'h02C, 12'h0FC, 12'h400, 12'hFFC};
    foreach (apbs[c]) begin
      bit [31:0] value;
      foreach (addr[i]) begin
        apbs[c].read(addr[i], value);
        if ((value & mask[i]) != reset[i]) begin
          fail($sformatf(
               "unit %0d register %h reads %h after reset, expected %h", c, addr[i], value, reset[i]
               ));
        end
      end
      foreach (unmapped[i]) begin
        apbs[c].read(unmapped[i], value, 1'b1);
        if (value != 0)
          fail($sformatf("unit %0d unmapped register %h reads %h", c, unmapped[i], value));
      end
      if (vifs[c].lsu_irq !== 1'b0) fail($sformatf("unit %0d lsu_irq high after reset", c));
    end
  endtask

  // The port's first ready cycle gets an allocation, a snoop and an APB
  // setup phase. The units are in reset when this is called.
  task first_cycle_access(bit [7:0] which, tb_program prog);
    int unit;
    unit = 0;
    while (!which[unit]) unit++;
    foreach (cores[c]) begin
      if (which[c]) begin
        cores[c].knobs.alloc_stop = 0;
        cores[c].load(prog, c);
        home.probe(c, dtlb.translate(gen.fresh_line()) >> 6, rng.chance(1, 2));
      end
    end
    @(negedge vifs[0].clk);
    foreach (vifs[c]) if (which[c]) vifs[c].rst_n = 1'b1;
    fork
      begin
        bit [31:0] value;
        bit        slverr;
        @(posedge vifs[unit].lsu_core_ready);
        #0.2;
        hit("first_cycle_apb");
        apbs[unit].access_now(1'b0, GRF_REG_ID, '0, value, slverr);
        if (value != GRF_ID_VALUE || slverr)
          fail($sformatf("ID read in the first cycle gave %h", value));
      end
    join_none
    wait_ready(which);
    hit("first_cycle_alloc");
    wait_cycles(2);
    foreach (cores[c]) cores[c].knobs.alloc_stop = 10;
    wait_finished("first-cycle program");
  endtask

  task hold_reset(bit [7:0] which, int hold);
    @(posedge vifs[0].clk);
    #0.3;
    foreach (vifs[c]) if (which[c]) vifs[c].rst_n = 1'b0;
    foreach (cores[c]) if (which[c]) cores[c].discard();
    repeat (hold) @(posedge vifs[0].clk);
  endtask

  task test_reset();
    tb_program prog;
    tb_program later;

    // Reset alone: values of every register
    check_reset_registers();
    reset_units(all_units, 30);
    wait_ready(all_units);
    check_reset_registers();

    // Access in the first cycle after reset
    gen.knobs.ops = 40;
    prog = gen.random_program("first", ncores, 1'b0);
    place(prog);
    hold_reset(all_units, 5);
    first_cycle_access(all_units, prog);
    settle("first cycle");

    // Reset of every unit in mid-traffic: the run is checked from here on
    gen.knobs.ops = 600;
    prog = gen.random_program("before", ncores, 1'b1);
    place(prog);
    start_program(prog, 10);
    wait_cycles(rng.range(300, 1500));
    reset_units(all_units, rng.range(1, 12));
    trace.restart();
    wait_ready(all_units);
    gen.knobs.ops = 300;
    later = gen.random_program("after", ncores, 1'b0);
    run_program(later, "after reset");
    settle("after reset");

    // Reset of one unit alone while the others run; its lines are its own.
    if (ncores > 1) begin
      gen.knobs.private_only = new[ncores];
      gen.knobs.private_only[ncores-1] = 1'b1;
      gen.knobs.ops = 800;
      trace.set_mark();
      prog = gen.random_program("alone", ncores, 1'b0);
      place(prog);
      start_program(prog, 0);
      wait_cycles(rng.range(200, 1200));
      reset_units(8'(1 << (ncores - 1)), rng.range(1, 12));
      trace.drop_core(ncores - 1);
      gen.knobs.ops = 200;
      later = gen.random_program("alone after", ncores, 1'b0);
      place(later);
      @(posedge vifs[0].clk);
      cores[ncores-1].load(later, ncores - 1);
      wait_finished("one unit reset");
      gen.knobs.private_only = new[0];
      settle("one unit reset");
    end
    check_reset_registers_after_traffic();
  endtask

  task check_reset_registers_after_traffic();
    foreach (apbs[c]) begin
      bit [31:0] value;
      apbs[c].read(GRF_REG_ID, value);
      if (value != GRF_ID_VALUE) fail($sformatf("unit %0d ID reads %h", c, value));
    end
  endtask

  // --------------------------------------------------------------------------
  // Fill errors
  // --------------------------------------------------------------------------

  task test_fill_err();
    tb_program prog;
    bit [7:0] expect_drop;
    foreach (apbs[c]) apbs[c].write(GRF_REG_IRQ_EN, 32'h1);
    if (mode != GRF_MODE_TSO) set_mode_all(mode);
    gen.knobs.poison_lines = 2;
    gen.knobs.flaky_lines = 2;
    prog = gen.random_program("fill errors", ncores, 1'b0);
    run_program(prog, "fill errors");
    settle("fill errors");
    expect_drop = '0;
    foreach (cores[c]) expect_drop[c] = cores[c].poisoned_stores > 0;
    check_error_status(expect_drop);
    foreach (apbs[c]) begin
      bit [31:0] low;
      bit [31:0] high;
      bit [43:0] addr;
      apbs[c].read(GRF_REG_ERR_ADDR_L, low);
      apbs[c].read(GRF_REG_ERR_ADDR_H, high);
      addr = {high[11:0], low};
      if (expect_drop[c] && !home.poisoned(addr[43:6])) begin
        fail($sformatf("unit %0d ERR_ADDR %h is not a line whose fill failed", c, addr));
      end
      if (vifs[c].lsu_irq !== expect_drop[c])
        fail($sformatf(
             "unit %0d lsu_irq %b with ST_DROP expected %0d", c, vifs[c].lsu_irq, expect_drop[c]));
      apbs[c].write(GRF_REG_ERR_STAT, 32'h3);
      apbs[c].read(GRF_REG_ERR_STAT, low);
      if (low[1:0] != 0) fail($sformatf("unit %0d ERR_STATUS %h after clearing", c, low));
      wait_cycles(2);
      if (vifs[c].lsu_irq !== 1'b0)
        fail($sformatf("unit %0d lsu_irq high after ERR_STATUS cleared", c));
    end
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Backpressure
  // --------------------------------------------------------------------------

  task rotate_starvation(ref bit running);
    int channel;
    channel = 0;
    while (running) begin
      home.knobs.starve = 6'b1 << channel;
      $display("tb: cycle %0d starving channel %0d", cycle, channel);
      hit($sformatf("starve_channel_%0d", channel));
      wait_cycles(2500);
      channel = (channel + 1) % (TB_CHANNELS + 1);
      if (channel == TB_CHANNELS) begin
        home.knobs.starve = 6'b11_1111;
        hit("starve_all");
        wait_cycles(2500);
        channel = 0;
      end
    end
    home.knobs.starve = '0;
  endtask

  task test_backpressure();
    tb_program prog;
    bit        running;
    home.knobs.starve_on  = 300;
    home.knobs.starve_off = 100;
    foreach (axis[c]) axis[c].knobs.ready_pct = 15;
    foreach (cores[c]) cores[c].knobs.window = 120;
    gen.knobs.w_device = 3;
    if (mode != GRF_MODE_TSO) set_mode_all(mode);
    prog = gen.random_program("backpressure", ncores, 1'b1);
    running = 1'b1;
    fork
      rotate_starvation(running);
    join_none
    run_program(prog, "backpressure");
    running = 1'b0;
    wait_cycles(2600);
    settle("backpressure");
    check_error_status('0);
  endtask

  // --------------------------------------------------------------------------
  // Directed cases: AMO results, alignment, device errors, registers
  // --------------------------------------------------------------------------

  function void directed_core(tb_program prog, int core);
    longint unsigned line;
    int              loc;
    gen.amo_sequence(prog, core);

    // Misaligned within a dword is performed; across a dword it faults.
    line = gen.fresh_line();
    loc  = gen.add(prog, $sformatf("mis_h%0d", core), GRF_SIZE_H, line + 1);
    prog.code[core].push_back(gen.store(loc, 16'hBEEF));
    prog.code[core].push_back(gen.load(7, loc, 1'b1));
    prog.code[core][$].check = 1'b1;
    prog.code[core][$].expected_value = tb_extend(16'hBEEF, GRF_SIZE_H, 1'b1);
    loc = gen.add(prog, $sformatf("mis_w%0d", core), GRF_SIZE_W, line + 8 + 2);
    prog.code[core].push_back(gen.store(loc, 32'h8765_4321));
    prog.code[core].push_back(gen.load(8, loc, 1'b0));
    prog.code[core][$].check = 1'b1;
    prog.code[core][$].expected_value = 32'h8765_4321;
    loc = gen.add(prog, $sformatf("cross_w%0d", core), GRF_SIZE_W, line + 16 + 6);
    prog.code[core].push_back(gen.store(loc, 32'h1111_2222));
    prog.code[core].push_back(gen.load(9, loc, 1'b0));
    loc = gen.add(prog, $sformatf("cross_d%0d", core), GRF_SIZE_D, line + 32 + 4);
    prog.code[core].push_back(gen.load(9, loc, 1'b0));

    // Atomics the port refuses
    loc = gen.add(prog, $sformatf("amo_h%0d", core), GRF_SIZE_H, line + 48);
    prog.code[core].push_back(gen.atomic(OP_AMO, GRF_AMO_ADD, 10, loc, 1));
    loc = gen.add(prog, $sformatf("amo_mis%0d", core), GRF_SIZE_W, line + 56 + 2);
    prog.code[core].push_back(gen.atomic(OP_AMO, GRF_AMO_SWAP, 10, loc, 5));
    prog.code[core].push_back(gen.atomic(OP_LR, 0, 10, loc, 0));
    loc = gen.add(prog, $sformatf("lr_b%0d", core), GRF_SIZE_B, gen.fresh_line());
    prog.code[core].push_back(gen.atomic(OP_LR, 0, 10, loc, 0));
    prog.code[core].push_back(gen.atomic(OP_SC, 0, 10, loc, 3));

    // Device accesses, some answered with errors, and atomics to a device
    for (int k = 0; k < 24; k++) begin
      int size;
      size = k % 4;
      loc = gen.add(
          prog,
          $sformatf(
              "dev%0d_%0d", core, k
          ),
          size,
          TB_DEVICE_VA_BASE + 64'h1_0000 * core + 8 * k + tb_size_bytes(
              size) * (k % (8 >> size))
      );
      prog.locs[loc].device = 1'b1;
      if (k % 3 == 0) prog.code[core].push_back(gen.store(loc, rng.next()));
      else prog.code[core].push_back(gen.load(11, loc, k % 2));
      if (k % 8 == 5) prog.code[core].push_back(gen.fence(4'b1111, 4'b1111));
    end
    loc = gen.add(
        prog,
        $sformatf(
            "dev_amo%0d", core
        ),
        GRF_SIZE_D,
        TB_DEVICE_VA_BASE + 64'h1_0000 * core + 64'h800
    );
    prog.locs[loc].device = 1'b1;
    prog.code[core].push_back(gen.atomic(OP_AMO, GRF_AMO_ADD, 12, loc, 1));
    prog.code[core].push_back(gen.atomic(OP_LR, 0, 12, loc, 0));
    gen.add_epilogue(prog, core);
  endfunction

  task test_directed();
    tb_program prog;
    bit [31:0] value;
    foreach (axis[c]) axis[c].knobs.error_pct = 30;
    foreach (apbs[c]) apbs[c].write(GRF_REG_IRQ_EN, 32'h2);
    if (mode != GRF_MODE_TSO) set_mode_all(mode);
    prog = new("directed", ncores);
    gen.add_drain(prog);
    foreach (cores[c]) directed_core(prog, c);
    run_program(prog, "directed");
    settle("directed");
    check_error_status('0);
    foreach (apbs[c]) begin
      if (vifs[c].lsu_irq !== (axis[c].write_errors > 0)) begin
        fail($sformatf(
             "unit %0d lsu_irq %b after %0d device store errors",
             c,
             vifs[c].lsu_irq,
             axis[c].write_errors
             ));
      end
      apbs[c].write(GRF_REG_ERR_STAT, 32'h3);
      wait_cycles(2);
      if (vifs[c].lsu_irq !== 1'b0)
        fail($sformatf("unit %0d lsu_irq high after ERR_STATUS cleared", c));

      // Read-write registers hold what is written
      apbs[c].write(GRF_REG_IRQ_EN, 32'h3);
      apbs[c].read(GRF_REG_IRQ_EN, value);
      if (value[1:0] != 2'h3) fail($sformatf("unit %0d IRQ_EN reads %h", c, value));
      apbs[c].write(GRF_REG_IRQ_EN, 32'h0);
      apbs[c].write(GRF_REG_POWER, 32'h1);
      apbs[c].read(GRF_REG_POWER, value);
      if (value[0] != 1'b1) fail($sformatf("unit %0d POWER reads %h", c, value));
      apbs[c].write(GRF_REG_POWER, 32'h0);
      apbs[c].write(GRF_REG_ENABLE, 32'h5);
      apbs[c].read(GRF_REG_ENABLE, value);
      if (value[3:0] != 4'h5) fail($sformatf("unit %0d ENABLE reads %h", c, value));
      apbs[c].write(GRF_REG_ENABLE, 32'hF);
      apbs[c].write(12'h030, 32'h1, 1'b1);
    end
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Measurements of the targets
  // --------------------------------------------------------------------------

  // Eight dword stores to each line, lines ascending, past 512 lines, with a
  // home latency of 100 cycles, in TSO with the RRB.
  task test_fig_store();
    tb_program       prog;
    longint unsigned base;
    longint unsigned stores;
    longint unsigned drained;
    longint unsigned cycles;
    longint unsigned miss_max;
    longint unsigned miss_cycles;
    longint          start;
    int              lines;
    if (!$value$plusargs("lines=%d", lines)) lines = 600;
    dtlb.linear                    = 1'b1;
    home.knobs.fixed_latency       = 100;
    home.knobs.beat_gap_max        = 0;
    home.knobs.credit_lat_max      = 0;
    cores[0].knobs.window          = 120;
    cores[0].knobs.alloc_stop      = 0;
    cores[0].knobs.issue_delay_max = 0;
    cores[0].knobs.issue_skip      = 0;
    cores[0].knobs.retire_stop     = 0;
    cores[0].knobs.junk_data       = 0;
    set_mode(0, GRF_MODE_TSO_RRB);
    mode = GRF_MODE_TSO_RRB;

    prog = new("store stream", 1);
    base = dtlb.fresh_page();
    for (int page = 1; page < (lines + 63) / 64 + 1; page++) void'(dtlb.fresh_page());
    for (int line = 0; line < lines; line++) begin
      for (int k = 0; k < 8; k++) begin
        int loc;
        loc = gen.add(prog, $sformatf("s%0d_%0d", line, k), GRF_SIZE_D, base + 64 * line + 8 * k);
        prog.code[0].push_back(gen.store(loc, {32'(line), 32'(k + 1)}));
      end
    end
    gen.add_drain(prog);
    gen.add_epilogue(prog, 0);
    place(prog);

    clear_unit_counters(0);
    home.ports[0].reads_max = 0;
    home.ports[0].reads_sum = 0;
    start = cycle;
    start_program(prog, 0);
    wait_finished("store stream", 200_000);

    // The counters stop before they are read, so the window ends here.
    apbs[0].write(GRF_REG_CNT_CTRL, 32'h0);
    read_counter(0, GRF_EV_STORES, stores);
    read_counter(0, GRF_EV_STORES_DRAIN, drained);
    read_counter(0, GRF_EV_CYCLES, cycles);
    read_counter(0, GRF_EV_MISS_MAX, miss_max);
    read_counter(0, GRF_EV_MISS_CYCLES, miss_cycles);
    if (cycles == 0) begin
      fail("CYCLES counter reads 0");
      cycles = 1;
    end
    if (stores != lines * 8)
      fail($sformatf("STORES counter reads %0d after %0d stores", stores, lines * 8));

    // The program ends once the store buffer is empty, so every store
    // committed in the window has also drained.
    print_figure("store_drain_per_cycle", real'(stores) / real'(cycles));
    print_figure("sb_drains_per_cycle", real'(drained) / real'(cycles));
    print_figure("misses_in_flight_max", real'(miss_max));
    print_figure("misses_in_flight_mean", real'(miss_cycles) / real'(cycles));
    print_figure("reads_in_flight_max_at_port", real'(home.ports[0].reads_max));
    print_figure("reads_in_flight_mean_at_port",
                 real'(home.ports[0].reads_sum) / real'(cycle - start));
    print_figure("stores_per_cycle_at_port", real'(lines * 8) / real'(cycle - start));
    target("store_drain_per_cycle", real'(stores) / real'(cycles), 0.45, 1'b0);
    target("misses_in_flight_max", real'(miss_max), 6.0, 1'b0);
    settle("store stream");

    // Stores that hit, alternating between two lines or all to one line
    set_mode(0, GRF_MODE_TSO);
    mode = GRF_MODE_TSO;
    store_hits("alternating", 2);
    store_hits("coalescing", 1);
    settle("store hits");

    // RRB entries over the whole run, with the cycles in which the entry
    // view and rrb_empty or rrb_full disagree
    print_figure("rrb_entries_alive_max", real'(tb_fig_probe_pkg::view[0].rrb_live_max));
    print_figure("rrb_entries_made", real'(tb_rrb_probe_pkg::view[0].entries +
                                           tb_rrb_probe_pkg::view[0].load_entries));
    print_figure("rrb_entries_alive_disagree_cycles",
                 real'(tb_fig_probe_pkg::view[0].rrb_live_disagree));
  endtask

  // Both lines are owned first; the figure counts from clearing the counters
  // until the store buffer is empty.
  task store_hits(string name, int nlines);
    tb_program       prog;
    int              loc    [2][8];
    longint unsigned stores;
    longint unsigned cycles;
    prog = new({"store hits ", name}, 1);
    for (int l = 0; l < nlines; l++) begin
      longint unsigned line;
      line = gen.fresh_line();
      for (int k = 0; k < 8; k++)
      loc[l][k] = gen.add(prog, $sformatf("h%0d_%0d", l, k), GRF_SIZE_D, line + 8 * k);
    end
    gen.add_drain(prog);
    for (int l = 0; l < nlines; l++)
      prog.code[0].push_back(gen.store(loc[l][0], gen.unique_value(prog.locs[loc[l][0]])));
    gen.add_epilogue(prog, 0);
    run_program(prog, "store hits warm-up");
    prog.code[0].delete();
    for (int n = 0; n < 2000; n++) begin
      int l;
      int k;
      l = n % nlines;
      k = (n / nlines) % 8;
      prog.code[0].push_back(gen.store(loc[l][k], gen.unique_value(prog.locs[loc[l][k]])));
    end
    gen.add_epilogue(prog, 0);
    clear_unit_counters(0);
    start_program(prog, 0);
    wait_finished("store hits");
    apbs[0].write(GRF_REG_CNT_CTRL, 32'h0);
    read_counter(0, GRF_EV_STORES, stores);
    read_counter(0, GRF_EV_CYCLES, cycles);
    if (cycles == 0) cycles = 1;
    print_figure({"store_hits_per_cycle_", name}, real'(stores) / real'(cycles));
    target({"store_hits_per_cycle_", name}, real'(stores) / real'(cycles), 0.95, 1'b0);
  endtask

  // Spin-lock hand-off on every unit. The lock takes odd values when held and
  // even values when free, each value used once, so the checker can follow
  // it; the counter inside the critical section ends at the number of entries.
  // The lines are drawn afresh for every run, since the trace gives each
  // location one initial value, and handed out by rank of physical line
  // address, so that every run has the same order of lines.
  function tb_program lock_program(int rounds, int rank[], ref int entries_loc);
    tb_program       prog;
    int              lock;
    int              count;
    int              shared[ 4];
    int              own   [];
    longint unsigned token;
    longint unsigned line  [];
    line = new[rank.size()];
    foreach (line[k]) line[k] = gen.fresh_line();
    line.sort() with (dtlb.translate(item));
    prog  = new("lock hand-off", ncores);
    lock  = gen.add(prog, "lock", GRF_SIZE_D, line[rank[0]]);
    count = gen.add(prog, "count", GRF_SIZE_D, line[rank[1]]);
    foreach (shared[k])
    shared[k] = gen.add(prog, $sformatf("shared%0d", k), GRF_SIZE_D, line[rank[2+k]]);
    own = new[ncores];
    foreach (own[c]) own[c] = gen.add(prog, $sformatf("own%0d", c), GRF_SIZE_D, line[rank[6+c]]);
    tb_fig_probe_pkg::named_line.delete();
    tb_fig_probe_pkg::named_as.delete();
    foreach (prog.locs[k])
    tb_fig_probe_pkg::name_line(dtlb.translate(prog.locs[k].va) >> 6, prog.locs[k].name);
    token = 1;
    for (int c = 0; c < ncores; c++) begin
      tb_instr instr;

      // Odd swap values, a range of its own for each unit
      instr       = gen.make(OP_LI, 6, TB_NONE);
      instr.a_imm = (64'(c + 1) << 40) | 64'd1;
      prog.code[c].push_back(instr);

      for (int r = 0; r < rounds; r++) begin
        int spin;
        spin = prog.code[c].size();

        // Test
        prog.code[c].push_back(gen.load(1, lock, 1'b0));
        instr = gen.make(OP_ALU, 4, TB_NONE);
        instr.alu = ALU_AND;
        instr.a_reg = 1;
        instr.b_imm = 1;
        prog.code[c].push_back(instr);
        instr = gen.make(OP_BNE, TB_NONE, TB_NONE);
        instr.a_reg = 4;
        instr.b_imm = 0;
        instr.target = spin;
        prog.code[c].push_back(instr);

        // Set
        instr = gen.make(OP_ALU, 6, TB_NONE);
        instr.alu = ALU_ADD;
        instr.a_reg = 6;
        instr.b_imm = 2;
        prog.code[c].push_back(instr);
        instr = gen.atomic(OP_AMO, GRF_AMO_SWAP, 1, lock, 0);
        instr.src_reg = 6;
        instr.aq = 1'b1;
        instr.rl = 1'b0;
        prog.code[c].push_back(instr);
        instr = gen.make(OP_ALU, 4, TB_NONE);
        instr.alu = ALU_AND;
        instr.a_reg = 1;
        instr.b_imm = 1;
        prog.code[c].push_back(instr);
        instr = gen.make(OP_BNE, TB_NONE, TB_NONE);
        instr.a_reg = 4;
        instr.b_imm = 0;
        instr.target = spin;
        prog.code[c].push_back(instr);

        // Critical section
        prog.code[c].push_back(gen.load(2, count, 1'b0));
        instr = gen.make(OP_ALU, 2, TB_NONE);
        instr.alu = ALU_ADD;
        instr.a_reg = 2;
        instr.b_imm = 1;
        prog.code[c].push_back(instr);
        instr = gen.store(count, 0);
        instr.src_reg = 2;
        prog.code[c].push_back(instr);
        prog.code[c].push_back(gen.store(shared[r%4], gen.unique_value(prog.locs[shared[r%4]])));
        prog.code[c].push_back(gen.load(3, shared[(r+1)%4], 1'b0));
        prog.code[c].push_back(gen.load(5, shared[(r+2)%4], 1'b0));
        prog.code[c].push_back(gen.store(own[c], 64'(1000 * c + r + 1)));

        // Release, then loads after it
        prog.code[c].push_back(gen.store(lock, 2 * (token++)));
        prog.code[c].push_back(gen.load(5, shared[(r+3)%4], 1'b0));
        prog.code[c].push_back(gen.load(5, shared[r%4], 1'b0));
      end
    end
    gen.add_drain(prog);
    for (int c = 0; c < ncores; c++) gen.add_epilogue(prog, c);
    entries_loc = count;
    return prog;
  endfunction

  task lock_run(int run_mode, int rounds, int rank[], output longint unsigned squashes,
                output longint unsigned worst);
    tb_program       prog;
    int              count;
    int              entries;
    longint unsigned value;
    set_mode_all(run_mode);
    clear_counters();
    prog = lock_program(rounds, rank, count);
    foreach (cores[c]) cores[c].count_stores_to = count;
    foreach (cores[c]) cores[c].counted_stores = 0;
    tb_fig_probe_pkg::clear_classes();
    run_program(prog, "lock hand-off", 8);
    settle("lock hand-off");
    tb_fig_probe_pkg::squash_report(run_mode == GRF_MODE_TSO ? "tso" : "rrb");
    counter_sum(GRF_EV_SNP_SQUASH, squashes);
    counter_max(GRF_EV_PARK_WORST, worst);
    entries = 0;
    foreach (cores[c]) entries += cores[c].counted_stores;
    value = home.mem.read(dtlb.translate(prog.locs[count].va), GRF_SIZE_D);
    if (value != entries)
      fail($sformatf("lock counter ends at %0d after %0d entries", value, entries));
    if (entries != ncores * rounds)
      fail($sformatf("%0d critical sections, expected %0d", entries, ncores * rounds));
    $display("tb: lock hand-off in mode %0d: %0d entries, %0d snoop squashes", run_mode, entries,
             squashes);
  endtask

  task test_fig_lock();
    longint unsigned squash_tso;
    longint unsigned squash_rrb;
    longint unsigned worst_tso;
    longint unsigned worst_rrb;
    int              rounds;
    int              rank       [];
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 640;

    // Both runs are in TSO modes, where a control dependency orders nothing
    // that program order does not. Every spin load feeds a branch, so the
    // lists would grow with every round and the trace to gigabytes.
    trace.keep_ctrl = 1'b0;
    tb_fig_probe_pkg::classify_on = 1'b1;

    rank = new[6 + ncores];
    foreach (rank[k]) rank[k] = k;
    rank.shuffle();
    lock_run(GRF_MODE_TSO, rounds, rank, squash_tso, worst_tso);
    lock_run(GRF_MODE_TSO_RRB, rounds, rank, squash_rrb, worst_rrb);
    mode = GRF_MODE_TSO_RRB;
    print_figure("snoop_squashes_tso", real'(squash_tso));
    print_figure("snoop_squashes_rrb", real'(squash_rrb));
    print_figure("park_worst", real'(worst_rrb));
    // The target is squashes with the RRB at most half those without
    if (squash_tso > 0) print_figure("snoop_squash_ratio", real'(squash_rrb) / real'(squash_tso));
    target("snoop_squashes_rrb", real'(squash_rrb), 0.5 * real'(squash_tso), 1'b1);
    target("park_worst", real'(worst_rrb), real'(GRF_PARK_ANSWER_BOUND), 1'b1);
  endtask

  // Strided, pointer-chasing and random loads inside 32 KiB after a warm-up
  task test_fig_wayreads();
    tb_program       prog;
    longint unsigned base;
    int              node      [      $];
    int              dword     [512 * 8];
    int              chain;
    longint unsigned loads;
    longint unsigned reads;
    longint unsigned all_loads;
    longint unsigned all_reads;
    string           names     [      3] = '{"strided", "pointer", "random"};
    base = dtlb.fresh_page();
    for (int page = 1; page < 8; page++) void'(dtlb.fresh_page());

    // Every dword of the 32 KiB is a location; dword 0 of each line holds a
    // pointer to the next line of a random cycle.
    prog = new("way reads", 1);
    for (int i = 0; i < 512 * 8; i++)
      dword[i] = gen.add(prog, $sformatf("m%0d", i), GRF_SIZE_D, base + 8 * i);
    for (int i = 0; i < 512; i++) node.push_back(i);
    node.shuffle();
    for (int i = 0; i < 512; i++) begin
      prog.locs[dword[8*node[i]]].init = base + 64 * node[(i+1)%512];
    end
    gen.add_drain(prog);

    // Warm-up
    for (int i = 0; i < 512; i++) prog.code[0].push_back(gen.load(1, dword[8*i], 1'b0));
    gen.add_epilogue(prog, 0);
    run_program(prog, "way reads warm-up");
    all_loads = 0;
    all_reads = 0;

    for (int pattern = 0; pattern < 3; pattern++) begin
      prog.code[0].delete();
      case (pattern)
        0: for (int i = 0; i < 512 * 8; i += 3) prog.code[0].push_back(gen.load(1, dword[i], 1'b0));
        1: begin
          tb_instr instr;
          instr       = gen.make(OP_LI, 1, TB_NONE);
          instr.a_imm = base + 64 * node[0];
          prog.code[0].push_back(instr);
          for (int i = 0; i < 1024; i++) begin
            instr         = gen.load(1, dword[0], 1'b0);
            instr.areg    = 1;
            instr.pointer = 1'b1;
            prog.code[0].push_back(instr);
          end
        end
        default:
        for (int i = 0; i < 1500; i++)
        prog.code[0].push_back(gen.load(1, dword[rng.below(512*8)], 1'b0));
      endcase
      gen.add_epilogue(prog, 0);
      clear_unit_counters(0);
      start_program(prog, 0);
      wait_finished("way reads");
      read_counter(0, GRF_EV_LOADS, loads);
      read_counter(0, GRF_EV_WAY_READS, reads);
      if (loads == 0) begin
        fail("LOADS counter reads 0");
        loads = 1;
      end
      print_figure({"way_reads_per_load_", names[pattern]}, real'(reads) / real'(loads));
      all_loads += loads;
      all_reads += reads;
    end
    print_figure("way_reads_per_load", real'(all_reads) / real'(all_loads));
    target("way_reads_per_load", real'(all_reads) / real'(all_loads), 1.25, 1'b1);
    settle("way reads");
  endtask

  // --------------------------------------------------------------------------
  // Flush applied a cycle after the port
  // --------------------------------------------------------------------------

  // One directed flush of unit 0 on the program below, at LD Z0 (pc 6) and
  // restarting behind the removed ops. Retirement is held until the flush
  // cycle F, which retires a load and commits a store; the store Y1 commits
  // in F+1. KIND chooses what else happens in F and F+1:
  //   issue        X1 and Z0 issue in F, Y2, X2 and the removed Z1 and Z2 in F+1
  //   race_removed the flush comes in the cycle that shows Z0's completion,
  //                and the removed Z1 and Z2 issue in F+1
  //   race_kept    the flush comes in the cycle that shows X2's completion,
  //                and Z0 and the removed store Z1 issue in F
  //   second       a second flush at X1 (pc 3) in F+1
  // Z1's old value and Y2's new one are checked by loads after the restart.
  function bit older_done();
    for (int pc = 0; pc < 3; pc++) begin
      tb_uop uop;
      uop = uop_at(0, pc);
      if (uop == null || !uop.done) return 1'b0;
    end
    return 1'b1;
  endfunction

  task flush_case(string kind, int loc_x[4], int loc_y[3], int loc_z[4], output bit ok);
    tb_flush_log     log;
    longint unsigned y2;
    longint unsigned z1_old;
    int              restart;
    int              alloc_at;
    tb_instr         instr;
    ok     = 1'b1;
    z1_old = rrb_prog.locs[loc_z[1]].init;
    y2     = gen.unique_value(rrb_prog.locs[loc_y[2]]);

    rrb_prog.code[0].push_back(gen.load(1, loc_x[0], 1'b0));
    rrb_prog.code[0].push_back(store_to(loc_y[0]));
    rrb_prog.code[0].push_back(store_to(loc_y[1]));
    rrb_prog.code[0].push_back(gen.load(2, loc_x[1], 1'b0));
    rrb_prog.code[0].push_back(gen.store(loc_y[2], y2));
    rrb_prog.code[0].push_back(gen.load(3, loc_x[2], 1'b0));
    rrb_prog.code[0].push_back(gen.load(4, loc_z[0], 1'b0));
    rrb_prog.code[0].push_back(store_to(loc_z[1]));
    rrb_prog.code[0].push_back(gen.load(5, loc_z[2], 1'b0));
    rrb_prog.code[0].push_back(gen.load(6, loc_z[3], 1'b0));
    restart = rrb_prog.code[0].size();
    instr = checked_load(7, loc_z[1], z1_old);
    rrb_prog.code[0].push_back(instr);
    instr = checked_load(8, loc_y[2], (kind == "second") ? flush_y2 : y2);
    rrb_prog.code[0].push_back(instr);
    add_end(0, loc_x[3]);

    cores[0].check_flush_tails   = 1'b1;
    cores[0].flush_work          = 1'b1;
    cores[0].hold_retire_pc      = 0;
    cores[0].flush_retires       = 2;
    cores[0].directed_flush_pc   = (kind inside {"race_removed", "race_kept"}) ? 6 : TB_NONE;
    cores[0].directed_restart_pc = restart;
    case (kind)
      "issue": begin
        cores[0].issue_at_flush[3] = 1'b1;
        cores[0].issue_at_flush[6] = 1'b1;
        cores[0].issue_at_apply[4] = 1'b1;
        cores[0].issue_at_apply[5] = 1'b1;
        cores[0].issue_at_apply[7] = 1'b1;
        cores[0].issue_at_apply[8] = 1'b1;
      end
      "race_removed": begin
        cores[0].race_cpl_pc       = 6;
        cores[0].issue_at_apply[7] = 1'b1;
        cores[0].issue_at_apply[8] = 1'b1;
      end
      "race_kept": begin
        cores[0].race_cpl_pc       = 5;
        cores[0].issue_at_flush[6] = 1'b1;
        cores[0].issue_at_flush[7] = 1'b1;
      end
      default: begin
        cores[0].second_flush_pc   = 3;
        cores[0].second_restart_pc = restart;
      end
    endcase
    cores[0].flush_log = null;
    start_program(rrb_prog, 0);

    // Without a race the flush waits until X0, Y0 and Y1 are complete
    if (cores[0].race_cpl_pc == TB_NONE) begin
      longint start;
      start = cycle;
      while (!older_done() && cycle - start < TB_RRB_WAIT) @(posedge vifs[0].clk);
      cores[0].directed_flush_pc = 6;
    end
    wait_finished({"flush ", kind}, TB_RRB_WAIT);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    log                          = cores[0].flush_log;
    cores[0].check_flush_tails   = 1'b0;
    cores[0].flush_work          = 1'b0;
    cores[0].hold_retire_pc      = TB_NONE;
    cores[0].race_cpl_pc         = TB_NONE;
    cores[0].second_flush_pc     = TB_NONE;
    cores[0].issue_at_flush.delete();
    cores[0].issue_at_apply.delete();
    if (kind != "second") flush_y2 = y2;
    if (log == null) begin
      fail($sformatf("flush %s: the flush was never made", kind));
      ok = 1'b0;
      return;
    end

    // What happened in F and F+1
    alloc_at = int'(log.first_alloc - log.flush_cycle);
    $display("tb: flush %s at cycle %0d: F issued %0d kept %0d removed, retired %0d (%0d stores)",
             kind, log.flush_cycle, log.kept_issues[0], log.removed_issues[0], log.retired[0],
             log.stores_retired[0]);
    $display("tb: flush %s F+1 issued %0d kept %0d removed, retired %0d (%0d stores)", kind,
             log.kept_issues[1], log.removed_issues[1], log.retired[1], log.stores_retired[1]);
    if (log.second) $display("tb: flush %s second flush in F+1", kind);
    $display("tb: flush %s first allocation in F+%0d", kind, alloc_at);
    if (log.retired[0] == 0 || log.stores_retired[0] == 0)
      fail($sformatf("flush %s: no store committed in the flush cycle", kind));
    if (log.second) begin
      if (alloc_at != 3) fail($sformatf("flush %s: first allocation in F+%0d", kind, alloc_at));
    end else begin
      if (alloc_at != 2) fail($sformatf("flush %s: first allocation in F+%0d", kind, alloc_at));
      if (log.stores_retired[1] == 0)
        fail($sformatf("flush %s: no store committed in the apply cycle", kind));
    end
    case (kind)
      "issue": begin
        if (log.kept_issues[0] == 0 || log.removed_issues[0] == 0 ||
            log.kept_issues[1] == 0 || log.removed_issues[1] == 0)
          fail($sformatf("flush %s: kept and removed ops not issued in both cycles", kind));
      end
      "race_removed": if (log.removed_issues[1] < 2)
        fail($sformatf("flush %s: Z1 and Z2 not issued in the apply cycle", kind));
      "race_kept":    if (log.removed_issues[0] < 2)
        fail($sformatf("flush %s: Z0 and Z1 not issued in the flush cycle", kind));
      "second":       if (!log.second) fail($sformatf("flush %s: no second flush made", kind));
      default: ;
    endcase
  endtask

  // Unit 0 stores to A, whose fill the home holds, then to B and runs a
  // fenced load of Q, which completes past both and makes an RRB entry with
  // B's number as its pointer. Unit 1's store to Q parks its snoop there.
  // Unit 0 then flushes from B on, with nothing retired before the flush
  // cycle, which commits A: the entry keeps its snoop and its pointer moves
  // back to A. A's fill releases it.
  task flush_parked(output bit ok);
    int       loc_a;
    int       loc_b;
    int       loc_q;
    int       drain[2];
    longint   loads;
    longint   parks;
    longint   clamps;
    tb_line_t line_a;

    loc_a    = line_in_set("PA", 3, TB_PLACE_LOW);
    loc_b    = line_in_set("PB", 4, TB_PLACE_LOW);
    loc_q    = line_in_set("PQ", 7, TB_PLACE_HIGH);
    drain[0] = line_in_set("pdrain0", 60);
    drain[1] = line_in_set("pdrain1", 61);
    line_a   = line_of_loc(loc_a);
    place(rrb_prog);

    // B and Q present in unit 0, B owned
    rrb_prog.code[0].push_back(store_to(loc_b));
    rrb_prog.code[0].push_back(gen.load(1, loc_q, 1'b0));
    add_end(0, drain[0]);
    run_code("flush parked warm-up");
    wait_home_idle("flush parked warm-up");

    home.held_reads[line_a] = 8'b01;
    rrb_prog.code[0].push_back(store_to(loc_a));
    rrb_prog.code[0].push_back(store_to(loc_b));
    rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
    rrb_prog.code[0].push_back(gen.load(2, loc_q, 1'b0));
    rrb_prog.code[0].push_back(store_to(loc_q));
    add_end(0, drain[0]);
    loads                   = probe(0, "load_entries");
    parks                   = probe(0, "snoop_parks");
    clamps                  = probe(0, "flush_clamps");
    cores[0].hold_retire_pc = 0;
    cores[0].load(rrb_prog, 0);
    wait_probe(0, "load_entries", loads + 1, "flush parked: entry of the fenced load", ok);
    if (!ok) return;

    rrb_prog.code[1].push_back(store_to(loc_q));
    add_end(1, drain[1]);
    cores[1].load(rrb_prog, 1);
    wait_probe(0, "snoop_parks", parks + 1, "flush parked: snoop of Q", ok);
    if (!ok) return;

    // Flush from B on; nothing removed runs again
    cores[0].directed_flush_pc   = 1;
    cores[0].directed_restart_pc = rrb_prog.code[0].size() - 2;
    cores[0].flush_work          = 1'b1;
    cores[0].flush_retires       = 1;
    cores[0].flush_log           = null;
    wait_probe(0, "flush_clamps", clamps + 1, "flush parked: pointer clamp", ok);
    cores[0].flush_work = 1'b0;
    if (!ok) return;
    wait_cycles(40);
    if (probe(0, "snoop_parks") != parks + 1 || home.ports[0].snoops.size() == 0)
      fail("flush parked: the parked snoop did not stay parked over the flush");
    if (cores[0].flush_log == null || cores[0].flush_log.stores_retired[0] == 0)
      fail("flush parked: A was not committed in the flush cycle");
    else
      $display("tb: flush parked at cycle %0d, pointer clamped, snoop still parked at cycle %0d",
               cores[0].flush_log.flush_cycle, cycle);
    cores[0].flush_retires = 2;
    home.held_reads.delete(line_a);
    wait_finished("flush parked", TB_RRB_WAIT);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
  endtask

  task test_flush_late();
    int    loc_x[4];
    int    loc_y[3];
    int    loc_z[4];
    string kinds[4] = '{"issue", "race_removed", "race_kept", "second"};
    bit    ok;
    if (ncores != 2) begin
      fail("flush_late runs on two units");
      return;
    end
    rrb_setup();
    rrb_prog = new("flush late", ncores);
    foreach (loc_x[k]) loc_x[k] = line_in_set($sformatf("X%0d", k), 20 + k);
    foreach (loc_y[k]) loc_y[k] = line_in_set($sformatf("Y%0d", k), 30 + k);
    foreach (loc_z[k]) loc_z[k] = line_in_set($sformatf("Z%0d", k), 40 + k);
    place(rrb_prog);

    // Every line present in unit 0 and the Y lines owned
    foreach (loc_x[k]) rrb_prog.code[0].push_back(gen.load(1, loc_x[k], 1'b0));
    foreach (loc_z[k]) rrb_prog.code[0].push_back(gen.load(1, loc_z[k], 1'b0));
    foreach (loc_y[k]) begin
      flush_y2 = gen.unique_value(rrb_prog.locs[loc_y[k]]);
      rrb_prog.code[0].push_back(gen.store(loc_y[k], flush_y2));
    end
    add_end(0, loc_x[3]);
    run_code("flush late warm-up");

    foreach (kinds[k]) begin
      flush_case(kinds[k], loc_x, loc_y, loc_z, ok);
      if (!ok) return;
    end
    flush_parked(ok);
  endtask

  // --------------------------------------------------------------------------
  // Release group after it reopens
  // --------------------------------------------------------------------------

  // Twice in a row: a store to a missing line A, whose fill the home holds,
  // then stores to two owned lines above it, which drain past it and make
  // the two entries of one release group. A's fill frees them, and the group
  // must take two entries again the second time.
  task test_group_reopen();
    int       loc_a[2];
    int       loc_p[2][2];
    int       drain;
    longint   entries;
    longint   boundaries;
    bit       ok;
    rrb_setup();
    rrb_prog = new("group reopen", ncores);
    foreach (loc_a[r]) loc_a[r] = line_in_set($sformatf("A%0d", r), 3 + r, TB_PLACE_LOW);
    foreach (loc_p[r, k]) loc_p[r][k] = line_in_set($sformatf("P%0d_%0d", r, k), 10 + 2 * r + k,
                                                     TB_PLACE_HIGH);
    drain = line_in_set("drain0", 60);
    place(rrb_prog);
    foreach (loc_p[r, k]) rrb_prog.code[0].push_back(store_to(loc_p[r][k]));
    add_end(0, drain);
    run_code("group reopen warm-up");
    wait_home_idle("group reopen warm-up");

    for (int r = 0; r < 2; r++) begin
      tb_line_t line;
      line       = line_of_loc(loc_a[r]);
      entries    = probe(0, "entries");
      boundaries = probe(0, "boundaries");
      home.held_reads[line] = 8'b01;
      rrb_prog.code[0].push_back(store_to(loc_a[r]));
      foreach (loc_p[r][k]) rrb_prog.code[0].push_back(store_to(loc_p[r][k]));
      add_end(0, drain);
      cores[0].load(rrb_prog, 0);
      wait_probe(0, "entries", entries + GRF_RRB_GROUP, $sformatf("group reopen round %0d", r),
                 ok);
      $display("tb: group reopen round %0d: %0d entries, %0d boundaries, RRB empty %0d", r,
               probe(0, "entries") - entries, probe(0, "boundaries") - boundaries,
               tb_rrb_probe_pkg::view[0].rrb_empty);
      home.held_reads.delete(line);
      wait_finished("group reopen", TB_RRB_WAIT);
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
      wait_cycles(20);
      if (!tb_rrb_probe_pkg::view[0].rrb_empty) fail("group reopen: RRB not empty after the round");
    end
  endtask

endclass
