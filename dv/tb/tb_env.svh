// ============================================================================
// tb_env.svh
// Environment, test sequences and end-of-test checks
// ============================================================================

localparam int TB_READY_LIMIT = 1000;
localparam int TB_ERROR_LIMIT = 40;

class tb_env;

  int               ncores;
  virtual tb_grf_if vifs             [];
  longint unsigned  seed;
  string            test;
  tb_rand           rng;
  tb_dtlb           dtlb;
  tb_trace          trace;
  tb_home           home;
  tb_core           cores            [];
  tb_axi            axis             [];
  tb_apb            apbs             [];
  tb_gen            gen;
  longint           cycle;
  longint           max_cycles;
  int               errors;
  string            trace_path;
  string            outcome_path;
  int               outcome_fd;
  int               mode;
  bit               mode_switching;
  int               modes_seen       [3 ];
  int               coverage[string];
  longint unsigned  park_worst_seen  [];

  function new(int ncores, longint unsigned seed);
    this.ncores = ncores;
    this.seed   = seed;
    vifs            = new[ncores];
    max_cycles      = 2_000_000;
    park_worst_seen = new[ncores];
    mode            = GRF_MODE_TSO;
  endfunction

  // Builds the models once every port bundle is attached
  function void build();
    rng   = new(seed, 64'hE4F);
    dtlb  = new(seed);
    trace = new(ncores);
    home  = new(ncores, seed, trace);
    gen   = new(new_rng(seed, 64'h6E4), dtlb);
    cores = new[ncores];
    axis  = new[ncores];
    apbs  = new[ncores];
    foreach (cores[c]) begin
      home.attach(c, vifs[c]);
      cores[c]       = new(c, vifs[c], seed, dtlb);
      axis[c]        = new(c, vifs[c], seed);
      apbs[c]        = new(c, vifs[c]);
      cores[c].trace = trace;
      cores[c].home  = home;
      cores[c].axi   = axis[c];
      axis[c].core   = cores[c];
    end
  endfunction

  function void fail(string message);
    errors++;
    $error("tb cycle %0d: %s", cycle, message);
  endfunction

  static function tb_rand new_rng(longint unsigned seed, longint unsigned salt);
    tb_rand source;
    source = new(seed, salt);
    return source;
  endfunction

  function int total_errors();
    int total;
    total = errors + home.errors;
    foreach (cores[c]) total += cores[c].errors + axis[c].errors + apbs[c].errors;
    return total;
  endfunction

  function void hit(string name);
    if (!coverage.exists(name)) coverage[name] = 0;
    coverage[name]++;
  endfunction

  // --------------------------------------------------------------------------
  // Clock loop
  // --------------------------------------------------------------------------

  // Every model acts once a cycle, at the falling edge, in a fixed order.
  // Test sequences change the models only at the rising edge.
  task clock_loop();
    forever begin
      @(negedge vifs[0].clk);
      cycle++;
      foreach (cores[c]) cores[c].step();
      home.step();
      foreach (axis[c]) axis[c].step();
      sample_cover();
      if (cycle > max_cycles) begin
        $fatal(1, "tb: cycle limit %0d reached in test %s", max_cycles, test);
      end
      if (total_errors() >= TB_ERROR_LIMIT) begin
        report();
        $fatal(1, "tb: %0d errors in test %s, stopped", total_errors(), test);
      end
    end
  endtask

  function void sample_cover();
    foreach (vifs[c]) begin
      if (!vifs[c].rst_n) continue;
      if (vifs[c].core_ld_alloc_valid == 2'b11) hit("alloc_two_loads");
      if (vifs[c].core_ld_alloc_valid != 0 && vifs[c].core_st_alloc_valid)
        hit($sformatf("alloc_store_pos%0d", vifs[c].core_st_alloc_pos));
      if (vifs[c].core_ld_issue_valid == 2'b11) hit("issue_two_loads");
      if (vifs[c].core_ld_issue_valid != 0 && vifs[c].core_st_issue_valid)
        hit("issue_loads_and_store");
      if (vifs[c].core_flush_valid) hit("flush");
      if (vifs[c].lsu_squash_valid) hit("squash");
      if (vifs[c].core_retire_ld == 2'b11 && vifs[c].core_retire_st)
        hit("retire_two_loads_and_store");
      if (vifs[c].home_snp_valid) hit(vifs[c].home_snp_opcode ? "snoop_unique" : "snoop_shared");
      if (vifs[c].lsu_rsp_valid && vifs[c].lsu_rsp_opcode == GRF_RSP_SNPRESP)
        hit($sformatf("snoop_resp_%0d", vifs[c].lsu_rsp_resp));
      if (vifs[c].lsu_req_valid) hit($sformatf("req_opcode_%0d", vifs[c].lsu_req_opcode));
      if (vifs[c].home_dat_valid && vifs[c].home_dat_error) hit("fill_error");
      if (vifs[c].home_dat_valid) hit($sformatf("fill_grant_%0d", vifs[c].home_dat_grant));
      if (vifs[c].m_axi_rvalid && vifs[c].m_axi_rready && vifs[c].m_axi_rresp != 0)
        hit("axi_read_error");
      if (vifs[c].m_axi_bvalid && vifs[c].m_axi_bready && vifs[c].m_axi_bresp != 0)
        hit("axi_write_error");
      if (home.ports[c].ready) begin
        if (home.ports[c].unit_credits[TB_CH_REQ] == 0) hit("req_credits_empty");
        if (home.ports[c].unit_credits[TB_CH_RSP] == 0) hit("rsp_credits_empty");
        if (home.ports[c].unit_credits[TB_CH_DAT] == 0) hit("dat_credits_empty");
        if (home.ports[c].home_credits[0] == 0) hit("snp_credits_empty");
      end
      if (vifs[c].lsu_lq_free == 0) hit("lq_full");
      if (vifs[c].lsu_sq_free == 0) hit("sq_full");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Waiting
  // --------------------------------------------------------------------------

  task wait_cycles(int count);
    repeat (count) @(posedge vifs[0].clk);
  endtask

  function bit all_finished();
    foreach (cores[c]) if (!cores[c].finished()) return 1'b0;
    return 1'b1;
  endfunction

  // A hung core ends the test, which fails.
  function void check_hung();
    foreach (cores[c]) begin
      if (cores[c].hung) begin
        report();
        $fatal(1, "tb: core %0d made no progress in test %s", c, test);
      end
    end
  endfunction

  task wait_finished(string what, longint limit = 400_000);
    longint start;
    start = cycle;
    while (!all_finished()) begin
      @(posedge vifs[0].clk);
      check_hung();
      if (cycle - start > limit) begin
        foreach (cores[c]) begin
          if (!cores[c].finished()) begin
            fail($sformatf(
                 "%s: core %0d not finished after %0d cycles, pc %0d of %0d, ROB %0d",
                 what,
                 c,
                 limit,
                 cores[c].pc,
                 cores[c].code.size(),
                 cores[c].rob.size()
                 ));
          end
        end
        return;
      end
    end
  endtask

  task wait_home_idle(string what);
    longint start;
    start = cycle;
    while (!home.idle()) begin
      @(posedge vifs[0].clk);
      if (cycle - start > TB_WATCHDOG_CYCLES) begin
        fail($sformatf(
             "%s: home not idle after %0d cycles, %0d transactions open",
             what,
             TB_WATCHDOG_CYCLES,
             home.active.size()
             ));
        report();
        $fatal(1, "tb: home made no progress in test %s", test);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  task reset_units(bit [7:0] which, int hold);
    @(posedge vifs[0].clk);
    #0.3;
    foreach (vifs[c]) if (which[c]) vifs[c].rst_n = 1'b0;
    foreach (cores[c]) if (which[c]) cores[c].discard();
    repeat (hold) @(posedge vifs[0].clk);
    @(negedge vifs[0].clk);
    foreach (vifs[c]) if (which[c]) vifs[c].rst_n = 1'b1;
  endtask

  task wait_ready(bit [7:0] which);
    longint start;
    bit     ready;
    start = cycle;
    do begin
      @(posedge vifs[0].clk);
      ready = 1'b1;
      foreach (vifs[c]) if (which[c] && !vifs[c].lsu_core_ready) ready = 1'b0;
      if (cycle - start > TB_READY_LIMIT) begin
        fail($sformatf("lsu_core_ready not high %0d cycles after reset", TB_READY_LIMIT));
        $fatal(1, "tb: no unit ready in test %s", test);
      end
    end while (!ready);
  endtask

  // --------------------------------------------------------------------------
  // Modes and registers
  // --------------------------------------------------------------------------

  task set_mode(int core, int new_mode, bit wait_active = 1'b1);
    bit [31:0] status;
    longint    start;
    apbs[core].write(GRF_REG_MODE, 32'(new_mode));
    if (!wait_active) return;
    start = cycle;
    do begin
      apbs[core].read(GRF_REG_MODE_STAT, status);
      if (status[4]) hit("mode_change_pending");
      if (cycle - start > TB_WATCHDOG_CYCLES) begin
        fail($sformatf(
             "core %0d: mode %0d not active after %0d cycles", core, new_mode, TB_WATCHDOG_CYCLES));
        return;
      end
    end while (status[1:0] != 2'(new_mode) || status[4]);
    modes_seen[new_mode]++;
  endtask

  task set_mode_all(int new_mode);
    mode = new_mode;
    foreach (cores[c]) set_mode(c, new_mode);
  endtask

  task read_counter(int core, int index, output longint unsigned value);
    apbs[core].read_counter(index, value);
  endtask

  task clear_counters();
    foreach (apbs[c]) clear_unit_counters(c);
  endtask

  // A clear also loses PARK_WORST, so it is read first and kept for the
  // check at the end of the test.
  task clear_unit_counters(int core);
    note_park_worst(core);
    apbs[core].write(GRF_REG_CNT_CTRL, 32'h3);
  endtask

  task note_park_worst(int core);
    longint unsigned value;
    read_counter(core, GRF_EV_PARK_WORST, value);
    if (value > park_worst_seen[core]) park_worst_seen[core] = value;
  endtask

  task counter_sum(int index, output longint unsigned total);
    longint unsigned value;
    total = 0;
    foreach (cores[c]) begin
      read_counter(c, index, value);
      total += value;
    end
  endtask

  task counter_max(int index, output longint unsigned worst);
    longint unsigned value;
    worst = 0;
    foreach (cores[c]) begin
      read_counter(c, index, value);
      if (value > worst) worst = value;
    end
  endtask

  // The mode switches at random while programs run, for every core.
  task switch_modes(int allowed[$]);
    while (mode_switching) begin
      int core;
      int next;
      wait_cycles(rng.range(200, 2000));
      if (!mode_switching) break;
      core = rng.below(ncores);
      next = allowed[rng.below(allowed.size())];
      set_mode(core, next, 1'b0);
      modes_seen[next]++;
      begin
        bit [31:0] status;
        apbs[core].read(GRF_REG_MODE_STAT, status);
        if (status[4]) hit("mode_change_pending");
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Running programs
  // --------------------------------------------------------------------------

  task start_program(tb_program prog, int skew_max);
    int starts[];
    starts = new[prog.ncores];
    foreach (starts[c]) starts[c] = rng.range(0, skew_max);
    for (int delay = 0; delay <= skew_max; delay++) begin
      for (int c = 0; c < prog.ncores; c++) if (starts[c] == delay) cores[c].load(prog, c);
      if (delay < skew_max) @(posedge vifs[0].clk);
    end
  endtask

  function void place(tb_program prog);
    foreach (prog.locs[k]) begin
      tb_location location;
      bit [43:0] pa;
      location = prog.locs[k];
      pa       = dtlb.translate(location.va);
      if (location.device) continue;
      home.mem.write(pa, location.size, location.init);
      trace.initial_value(pa, location.size, location.init);
      if (location.poisoned) home.poison[pa[43:6]] = 1'b1;
      if (location.flaky) home.flaky[pa[43:6]] = 1'b1;
    end
  endfunction

  task run_program(tb_program prog, string what, int skew_max = 0);
    place(prog);
    start_program(prog, skew_max);
    wait_finished(what);
  endtask

  // Every line is snooped out of the caches, so memory holds the last value
  // of every location.
  // A store that a fence let a load pass can still be in a store buffer when
  // the cores finish (memory model 1), and it takes its line back after a
  // sweep, so the sweep repeats until no unit holds a line.
  task settle(string what);
    int rounds;
    wait_home_idle(what);
    rounds = 0;
    do begin
      home.sweep();
      wait_home_idle(what);
      wait_cycles(200);
      wait_home_idle(what);
      rounds++;
      if (rounds > 50) begin
        fail($sformatf("%s: lines still held after %0d sweeps", what, rounds));
        break;
      end
    end while (home.any_held());
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------

  task check_error_status(bit [7:0] expect_drop);
    foreach (apbs[c]) begin
      bit [31:0] status;
      bit        expect_dev;
      apbs[c].read(GRF_REG_ERR_STAT, status);
      expect_dev = axis[c].write_errors > 0;
      if (status[GRF_ERR_ST_DROP] != expect_drop[c]) begin
        fail($sformatf(
             "unit %0d ERR_STATUS.ST_DROP %0d, expected %0d",
             c,
             status[GRF_ERR_ST_DROP],
             expect_drop[c]
             ));
      end
      if (status[GRF_ERR_DEV_ST] != expect_dev) begin
        fail($sformatf(
             "unit %0d ERR_STATUS.DEV_ST %0d after %0d device store errors",
             c,
             status[GRF_ERR_DEV_ST],
             axis[c].write_errors
             ));
      end
    end
  endtask

  // Every unit in every test: the parked-answer bound of the memory model
  // against PARK_WORST, taken over the whole run
  virtual task check_park_bound();
    foreach (cores[c]) begin
      note_park_worst(c);
      $display("tb: unit %0d PARK_WORST %0d over the run", c, park_worst_seen[c]);
      if (park_worst_seen[c] > GRF_PARK_ANSWER_BOUND) begin
        fail($sformatf(
             "unit %0d PARK_WORST %0d, bound %0d", c, park_worst_seen[c], GRF_PARK_ANSWER_BOUND));
      end
    end
  endtask

  task report_counters();
    string names[GRF_EV_COUNT] = '{
        "LOADS",
        "STORES",
        "WAY_READS",
        "WAY_MISPRED",
        "HITS",
        "MISSES",
        "MISS_CYCLES",
        "STORES_DRAINED",
        "SNOOPS",
        "PARKED",
        "PARK_WORST",
        "SNP_SQUASH",
        "RRB_FULL",
        "MSHR_FULL",
        "PF_ISSUED",
        "PF_USED",
        "CYCLES",
        "MISS_MAX"
    };
    foreach (cores[c]) begin
      string line;
      line = $sformatf("tb: unit %0d counters", c);
      for (int n = 0; n < GRF_EV_COUNT; n++) begin
        longint unsigned value;
        read_counter(c, n, value);
        line = {line, $sformatf(" %s=%0d", names[n], value)};
      end
      $display("%s", line);
    end
  endtask

  virtual function void report();
    foreach (cores[c]) begin
      $display("tb: core %0d retired %0d (%0d memory), flushes %0d, squashes %0d", c,
               cores[c].retired, cores[c].retired_memory, cores[c].flushes, cores[c].squashes);
    end
    $display("tb: home reads %0d, WriteBacks %0d, snoops %0d, recalls %0d, error fills %0d",
             home.reads_done, home.writebacks, home.snoops_sent, home.recalls,
             home.error_fills_sent);
    $display("tb: longest CompAck wait after a fill: %0d cycles with RSP and DAT credits",
             home.compack_worst);
    foreach (home.ports[c]) begin
      $display("tb: unit %0d longest wait of a snoop that could not park %0d, of a SNP credit %0d, in cycles with RSP and DAT credits",
               c, home.ports[c].snoop_wait_worst, home.ports[c].snp_stall_worst);
      $display("tb: unit %0d snoops that could park %0d, parked %0d, parked against the home's rule %0d",
               c, home.ports[c].could_park, home.ports[c].parked, home.ports[c].parked_unforeseen);
    end
    foreach (cores[c]) begin
      $display("tb: unit %0d MSHRs busy at most %0d, RRB entries alive at most %0d", c,
               tb_fig_probe_pkg::view[c].mshr_busy_max, tb_fig_probe_pkg::view[c].rrb_live_max);
      $display("tb: unit %0d entry view against rrb_empty and rrb_full wrong in %0d cycles", c,
               tb_fig_probe_pkg::view[c].rrb_live_disagree);
    end
    $display("tb: snoop responses I %0d S %0d I_D %0d S_D %0d I_WB %0d", home.resp_count[0],
             home.resp_count[1], home.resp_count[2], home.resp_count[3], home.resp_count[4]);
    foreach (coverage[name]) $display("COVER %s %0d", name, coverage[name]);
  endfunction

  function void write_trace();
    trace.model = (modes_seen[GRF_MODE_RVWMO] > 0 || mode == GRF_MODE_RVWMO) ? "rvwmo" : "tso";
    if (trace_path != "" && !trace.write(trace_path)) errors++;
    $display("tb: trace %s, %0d events, model %s", trace_path, trace.kept, trace.model);
  endfunction

endclass
