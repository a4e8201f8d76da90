// ============================================================================
// tb_tests_fig.svh
// Throughput, load-to-use and clock-gate measurements
// ============================================================================

localparam int TB_FIG_WARM_CYCLES   = 300;
localparam int TB_FIG_WINDOW_CYCLES = 2000;
localparam int TB_FIG_GROUPS        = 3000;
localparam int TB_FIG_GATE_SETTLE   = 64;
localparam int TB_FIG_LOAD_TO_USE   = 4;

// Every MSHR busy against a stream of snoop answers
localparam int TB_CA_SNOOP_LINES = 40;
localparam int TB_CA_WAIT        = 5000;
localparam int TB_CA_SLOW_MIN    = 2;
localparam int TB_CA_SLOW_MAX    = 8;

typedef enum int {
  TB_GATING_ON,
  TB_GATING_ENABLE_OFF,
  TB_GATING_FORCE_ON
} tb_gating_e;

class tb_tests_fig extends tb_tests_rrb;

  tb_gating_e gating;
  bit [31:0]  power_base;
  bit         forced_now;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Figures
  // --------------------------------------------------------------------------

  function void fig_print(string name, real value);
    $display("FIGURE %s %0.3f", name, value);
  endfunction

  function void fig_target(string name, real value, real limit, string compare);
    bit met;
    case (compare)
      "<=":    met = value <= limit;
      ">=":    met = value >= limit;
      default: met = value == limit;
    endcase
    $display("TARGET %s %0.3f %s %0.3f %s", name, value, compare, limit, met ? "met" : "MISSED");
    if (!met) fail($sformatf("target %s missed: %0.3f", name, value));
  endfunction

  // Full-rate core and a home that never takes a line away
  task fig_models();
    cores[0].knobs.window          = 128;
    cores[0].knobs.alloc_stop      = 0;
    cores[0].knobs.issue_delay_max = 0;
    cores[0].knobs.issue_skip      = 0;
    cores[0].knobs.retire_stop     = 0;
    cores[0].knobs.flush_rate      = 0;
    cores[0].knobs.junk_data       = 0;
    home.knobs.recall_rate         = 0;
    home.knobs.lat_min             = 2;
    home.knobs.lat_max             = 4;
    home.knobs.beat_gap_max        = 0;
  endtask

  function tb_fig_probe_pkg::tb_fig_view_t probe_view(int core);
    return tb_fig_probe_pkg::view[core];
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "fig_throughput": test_fig_throughput();
      "fig_latency":    test_fig_latency();
      "clock_gate":     test_clock_gate();
      "compack8":       test_compack8();
      default:          super.run_rrb_test(name, known);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Two loads and one store per cycle on hits
  // --------------------------------------------------------------------------

  // Each group is two loads and a store. The loads read banks 0 to 5 of
  // sixteen lines and the stores write banks 6 and 7 of four owned lines, so
  // the three accesses of a group and the drains never need the same bank.
  task test_fig_throughput();
    tb_program       prog;
    longint unsigned load_page;
    longint unsigned store_page;
    int              load_loc   [16][6];
    int              store_loc  [ 4][2];
    longint          ld_cpl;
    longint          ld_data;
    longint          st_cpl;
    longint          ld_issues;
    longint          st_issues;
    longint          start;
    longint unsigned stores;
    longint unsigned drains;
    longint unsigned cycles;
    int              groups;
    if (!$value$plusargs("groups=%d", groups)) groups = TB_FIG_GROUPS;
    fig_models();
    set_mode(0, GRF_MODE_TSO);

    prog       = new("throughput", 1);
    load_page  = dtlb.fresh_page();
    store_page = dtlb.fresh_page();
    for (int l = 0; l < 16; l++)
    for (int b = 0; b < 6; b++)
    load_loc[l][b] = gen.add(prog, $sformatf("l%0d_%0d", l, b), GRF_SIZE_D, load_page + 64 * l + 8 * b);
    for (int l = 0; l < 4; l++)
    for (int b = 0; b < 2; b++)
    store_loc[l][b] = gen.add(prog, $sformatf("s%0d_%0d", l, b), GRF_SIZE_D,
                              store_page + 64 * l + 8 * (6 + b));
    gen.add_drain(prog);

    // Warm-up: loaded lines present, stored lines owned
    for (int l = 0; l < 16; l++) prog.code[0].push_back(gen.load(1, load_loc[l][0], 1'b0));
    for (int l = 0; l < 4; l++) prog.code[0].push_back(store_to_fig(prog, store_loc[l][0]));
    gen.add_epilogue(prog, 0);
    run_program(prog, "throughput warm-up");
    settle_core("throughput warm-up");

    prog.code[0].delete();
    for (int g = 0; g < groups; g++) begin
      prog.code[0].push_back(gen.load(1, load_loc[g%16][(2*g)%6], 1'b0));
      prog.code[0].push_back(gen.load(2, load_loc[(g+7)%16][(2*g+1)%6], 1'b0));
      prog.code[0].push_back(store_to_fig(prog, store_loc[g%4][(g/4)%2]));
    end
    gen.add_epilogue(prog, 0);
    start_program(prog, 0);
    wait_cycles(TB_FIG_WARM_CYCLES);

    // Window
    clear_unit_counters(0);
    ld_cpl    = probe_view(0).ld_cpl;
    ld_data   = probe_view(0).ld_data;
    st_cpl    = probe_view(0).st_cpl;
    ld_issues = probe_view(0).ld_issues;
    st_issues = probe_view(0).st_issues;
    start     = probe_view(0).cycles;
    wait_cycles(TB_FIG_WINDOW_CYCLES);
    ld_cpl    = probe_view(0).ld_cpl - ld_cpl;
    ld_data   = probe_view(0).ld_data - ld_data;
    st_cpl    = probe_view(0).st_cpl - st_cpl;
    ld_issues = probe_view(0).ld_issues - ld_issues;
    st_issues = probe_view(0).st_issues - st_issues;
    start     = probe_view(0).cycles - start;
    apbs[0].write(GRF_REG_CNT_CTRL, 32'h0);
    if (cores[0].finished() || cores[0].pc >= cores[0].code.size())
      fail("throughput: the program ran out of groups inside the window");
    wait_finished("throughput");
    read_counter(0, GRF_EV_STORES, stores);
    read_counter(0, GRF_EV_STORES_DRAIN, drains);
    read_counter(0, GRF_EV_CYCLES, cycles);
    if (cycles == 0) begin
      fail("CYCLES counter reads 0");
      cycles = 1;
    end

    fig_print("window_cycles", real'(start));
    fig_print("load_issues_per_cycle", real'(ld_issues) / real'(start));
    fig_print("store_issues_per_cycle", real'(st_issues) / real'(start));
    fig_print("load_data_per_cycle", real'(ld_data) / real'(start));
    fig_print("loads_completed_per_cycle", real'(ld_cpl) / real'(start));
    fig_print("stores_completed_per_cycle", real'(st_cpl) / real'(start));
    fig_print("stores_committed_per_cycle", real'(stores) / real'(cycles));
    fig_print("sb_drains_per_cycle", real'(drains) / real'(cycles));
    fig_target("loads_completed_per_cycle", real'(ld_cpl) / real'(start), 1.90, ">=");
    fig_target("stores_completed_per_cycle", real'(st_cpl) / real'(start), 0.95, ">=");
    fig_target("stores_committed_per_cycle", real'(stores) / real'(cycles), 0.95, ">=");
    settle("throughput");
  endtask

  function tb_instr store_to_fig(tb_program prog, int loc);
    return gen.store(loc, gen.unique_value(prog.locs[loc]));
  endfunction

  // Waits until the core is done and the unit has had time to go quiet
  task settle_core(string what);
    wait_finished(what);
    wait_cycles(TB_FIG_GATE_SETTLE);
  endtask

  // --------------------------------------------------------------------------
  // Load-to-use of predicted hits
  // --------------------------------------------------------------------------

  // Share of predicted hits that went straight into s0 and took exactly
  // LATENCY cycles from issue to data, with their number, the number that
  // waited for a pipe and the shortest time seen
  function void latency_summary(int core, int latency, output longint hits, output real share,
                                output int shortest, output longint waited);
    longint exact;
    hits     = 0;
    exact    = 0;
    waited   = 0;
    shortest = -1;
    foreach (tb_fig_probe_pkg::view[core].latency_count[n]) begin
      longint count;
      count = tb_fig_probe_pkg::view[core].latency_count[n];
      if (count + tb_fig_probe_pkg::view[core].waited_count[n] > 0 && shortest < 0) shortest = n;
      hits += count;
      waited += tb_fig_probe_pkg::view[core].waited_count[n];
      if (n == latency) exact += count;
    end
    share = (hits > 0) ? real'(exact) / real'(hits) : 0.0;
  endfunction

  function string histogram(longint counts[tb_fig_probe_pkg::LAT_MAX]);
    string line;
    line = "";
    foreach (counts[n]) if (counts[n] > 0) line = {line, $sformatf(" %0d:%0d", n, counts[n])};
    return (line == "") ? " none" : line;
  endfunction

  function void latency_histogram(int core, string what);
    string line;
    line = $sformatf("tb: %s, cycles from issue to data of predicted hits straight into s0:%s",
                     what, histogram(tb_fig_probe_pkg::view[core].latency_count));
    line = {line, ", that waited for a pipe:", histogram(tb_fig_probe_pkg::view[core].waited_count)};
    line = {line, ", other loads:", histogram(tb_fig_probe_pkg::view[core].other_count)};
    line = {line, ", replays by cause:"};
    foreach (tb_fig_probe_pkg::view[core].replay_cause[n])
    if (tb_fig_probe_pkg::view[core].replay_cause[n] > 0)
      line = {line, $sformatf(" %0d:%0d", n, tb_fig_probe_pkg::view[core].replay_cause[n])};
    $display("%s", line);
  endfunction

  // Runs the loads of PROG after the warm-up and prints the figures of one
  // phase. The port probe gives the cycles from issue to data; load-to-use
  // counts both ends, so it is one more.
  task latency_phase(tb_program prog, string phase, output longint hits, output real share,
                     output int shortest);
    longint waited;
    gen.add_epilogue(prog, 0);
    tb_fig_probe_pkg::clear_latency(0);
    start_program(prog, 0);
    settle_core({"load-to-use ", phase});
    latency_histogram(0, phase);
    latency_summary(0, TB_FIG_LOAD_TO_USE - 1, hits, share, shortest, waited);
    if (shortest >= 0) shortest++;
    fig_print({"load_to_use_", phase, "_hits"}, real'(hits));
    fig_print({"load_to_use_", phase, "_waited_share"},
              (hits + waited > 0) ? real'(waited) / real'(hits + waited) : 0.0);
    fig_print({"load_to_use_", phase, "_min"}, real'(shortest));
    fig_print({"load_to_use_", phase, "_share_4"}, share);
    if (hits + waited < 200)
      fail($sformatf("load-to-use %s: only %0d predicted hits", phase, hits + waited));
    fig_target({"load_to_use_", phase, "_share_4"}, share, 1.0, ">=");
  endtask

  // A dependent chain through 32 warm lines, each load issued in the cycle
  // its predecessor's data arrives; then independent loads two a cycle, on
  // different banks and then at random. At two loads a cycle a replay takes
  // a pipe slot that a new load would have used, and the loads behind it wait
  // in the LQ; those are counted apart.
  task test_fig_latency();
    tb_program       prog;
    longint unsigned base;
    int              node     [$];
    int              dword    [32 * 8];
    longint          hits;
    real             share;
    int              shortest;
    int              overall;
    fig_models();
    set_mode(0, GRF_MODE_TSO);

    prog = new("load-to-use", 1);
    base = dtlb.fresh_page();
    for (int i = 0; i < 32 * 8; i++)
    dword[i] = gen.add(prog, $sformatf("m%0d", i), GRF_SIZE_D, base + 8 * i);
    for (int i = 0; i < 32; i++) node.push_back(i);
    node.shuffle();
    for (int i = 0; i < 32; i++) prog.locs[dword[8*node[i]]].init = base + 64 * node[(i+1)%32];
    gen.add_drain(prog);
    for (int i = 0; i < 32; i++) prog.code[0].push_back(gen.load(1, dword[8*i], 1'b0));
    gen.add_epilogue(prog, 0);
    run_program(prog, "load-to-use warm-up");
    settle_core("load-to-use warm-up");

    // Chain
    prog.code[0].delete();
    begin
      tb_instr instr;
      instr       = gen.make(OP_LI, 1, TB_NONE);
      instr.a_imm = base + 64 * node[0];
      prog.code[0].push_back(instr);
      for (int i = 0; i < 256; i++) begin
        instr         = gen.load(1, dword[0], 1'b0);
        instr.areg    = 1;
        instr.pointer = 1'b1;
        prog.code[0].push_back(instr);
      end
    end
    latency_phase(prog, "chain", hits, share, shortest);
    overall = shortest;

    // Two a cycle on banks 2k and 2k+1, so that no load loses its bank
    prog.code[0].delete();
    for (int i = 0; i < 2000; i++) begin
      int bank;
      bank = (i % 8 + i / 8) % 8;
      prog.code[0].push_back(gen.load(1 + i % 2, dword[8*((7*i/2)%32)+bank], 1'b0));
    end
    latency_phase(prog, "banked", hits, share, shortest);
    if (shortest >= 0 && (overall < 0 || shortest < overall)) overall = shortest;

    // Random dwords, so that some loads lose their bank
    prog.code[0].delete();
    for (int i = 0; i < 2000; i++)
    prog.code[0].push_back(gen.load(1 + i % 2, dword[rng.below(256)], 1'b0));
    latency_phase(prog, "random", hits, share, shortest);
    if (shortest >= 0 && (overall < 0 || shortest < overall)) overall = shortest;

    fig_print("load_to_use_min", real'(overall));
    fig_target("load_to_use_min", real'(overall), real'(TB_FIG_LOAD_TO_USE), "==");
    settle("load-to-use");
  endtask

  // --------------------------------------------------------------------------
  // Idle clock gating
  // --------------------------------------------------------------------------

  function bit [31:0] gate_mask();
    return 32'((1 << tb_fig_probe_pkg::GATES) - 1);
  endfunction

  // POWER_STAT against the probe's view of the status signals, and against
  // what the run expects
  task check_power_stat(string what, bit expect_all);
    bit [31:0] status;
    bit [31:0] seen;
    bit [31:0] expected;
    apbs[0].read(GRF_REG_POWER_STAT, status);
    seen = '0;
    for (int g = 0; g < tb_fig_probe_pkg::GATES; g++) seen[g] = tb_fig_probe_pkg::view[0].gated[g];
    expected = (gating == TB_GATING_ON && expect_all) ? gate_mask() : 32'h0;
    $display("tb: %s: POWER_STAT %h, status signals %h", what, status, seen);
    if ((status & gate_mask()) != seen)
      fail($sformatf("%s: POWER_STAT %h, the status signals give %h", what, status, seen));
    if ((status & gate_mask()) != expected)
      fail($sformatf("%s: POWER_STAT %h, expected %h", what, status, expected));
  endtask

  // One short program on unit 0; returns the port latencies the probe saw
  task gate_access(tb_program prog, string what, output int load_latency, output bit predicted,
                   output int store_latency, output int duration);
    longint start;
    if (gating == TB_GATING_ON && power_base == 0 && !forced_now) begin
      bit [31:0] closed;
      for (int g = 0; g < tb_fig_probe_pkg::GATES; g++) closed[g] = tb_fig_probe_pkg::view[0].gated[g];
      if (closed != gate_mask()) fail($sformatf("%s: made with gates %h closed, not all", what, closed));
    end
    start = cycle;
    start_program(prog, 0);
    wait_finished(what);
    duration      = int'(cycle - start);
    load_latency  = tb_fig_probe_pkg::view[0].last_latency;
    predicted     = tb_fig_probe_pkg::view[0].last_predicted;
    store_latency = tb_fig_probe_pkg::view[0].last_st_latency;
    wait_cycles(TB_FIG_GATE_SETTLE);
  endtask

  function void gate_figures(string phase, bit exact);
    for (int g = 0; g < tb_fig_probe_pkg::GATES; g++) begin
      string  name;
      longint closures;
      name     = tb_fig_probe_pkg::gate_name(g);
      closures = tb_fig_probe_pkg::view[0].closures[g];
      fig_print($sformatf("gate_%s_%s_closures", phase, name), real'(closures));
      if (closures > 0) begin
        fig_print($sformatf("gate_%s_%s_idle_min", phase, name),
                  real'(tb_fig_probe_pkg::view[0].delay_min[g]));
        fig_print($sformatf("gate_%s_%s_idle_max", phase, name),
                  real'(tb_fig_probe_pkg::view[0].delay_max[g]));
      end
      fig_print($sformatf("gate_%s_%s_loose_closures", phase, name),
                real'(tb_fig_probe_pkg::view[0].loose_closures[g]));
      if (g < tb_fig_probe_pkg::GATE_PF)
        fig_print($sformatf("gate_%s_%s_gated_with_entries", phase, name),
                  real'(tb_fig_probe_pkg::view[0].gated_held[g]));

      // The MSHR gate opens in the cycle of a request (microarchitecture 4.10)
      if (g == tb_fig_probe_pkg::GATE_MSHR)
        fig_target($sformatf("gate_%s_mshr_gated_with_request", phase),
                   real'(tb_fig_probe_pkg::view[0].gated_used[g]), 0.0, "==");
      if (gating != TB_GATING_ON) begin
        fig_target($sformatf("gate_%s_%s_closures", phase, name),
                   real'(closures + tb_fig_probe_pkg::view[0].loose_closures[g]), 0.0, "==");
      end else if (exact || g == tb_fig_probe_pkg::GATE_MSHR) begin
        if (closures == 0) begin
          fail($sformatf("gate %s never closed in the %s phase", name, phase));
        end else begin
          fig_target($sformatf("gate_%s_%s_idle_min", phase, name),
                     real'(tb_fig_probe_pkg::view[0].delay_min[g]), real'(GRF_IDLE_GATE_CYCLES),
                     "==");
          fig_target($sformatf("gate_%s_%s_idle_max", phase, name),
                     real'(tb_fig_probe_pkg::view[0].delay_max[g]), real'(GRF_IDLE_GATE_CYCLES),
                     "==");
        end
      end
    end
  endfunction

  // Three runs of this test, with gating on, with ENABLE bit 3 clear and with
  // POWER bit 0 set, must give the same port events in the same cycles; the
  // make target compares their logs.
  task test_clock_gate();
    tb_program       prog;
    string           name;
    longint unsigned page;
    int              load_loc   [8];
    int              store_loc;
    int              miss_loc;
    int              own_loc;
    int              load_latency [2][8];
    int              store_latency[2];
    int              fenced       [2];
    int              entry        [2];
    bit              predicted;
    int              unused;
    bit [31:0]       enable;
    if (!$value$plusargs("gating=%s", name)) name = "on";
    case (name)
      "enable_off": gating = TB_GATING_ENABLE_OFF;
      "force_on":   gating = TB_GATING_FORCE_ON;
      default:      gating = TB_GATING_ON;
    endcase
    $display("tb: clock gating run %s", name);
    enable     = (gating == TB_GATING_ENABLE_OFF) ? 32'h7 : 32'hF;
    power_base = (gating == TB_GATING_FORCE_ON) ? 32'h1 : 32'h0;
    quiet_models();
    fig_models();
    apbs[0].write(GRF_REG_ENABLE, enable);
    apbs[0].write(GRF_REG_POWER, power_base);
    set_mode(0, GRF_MODE_TSO);

    // Warm lines: one load line per bank, one owned line, one line to miss
    prog = new("clock gates", 1);
    page = dtlb.fresh_page();
    for (int b = 0; b < 8; b++)
    load_loc[b] = gen.add(prog, $sformatf("bank%0d", b), GRF_SIZE_D, page + 64 * b + 8 * b);
    store_loc = gen.add(prog, "owned", GRF_SIZE_D, page + 64 * 8);
    own_loc   = gen.add(prog, "owned2", GRF_SIZE_D, page + 64 * 9 + 8);
    miss_loc  = gen.add(prog, "miss", GRF_SIZE_D, dtlb.fresh_page() + 64 * 3);
    gen.add_drain(prog);
    for (int b = 0; b < 8; b++) prog.code[0].push_back(gen.load(1, load_loc[b], 1'b0));
    prog.code[0].push_back(store_to_fig(prog, store_loc));
    prog.code[0].push_back(store_to_fig(prog, own_loc));
    gen.add_epilogue(prog, 0);
    run_program(prog, "clock gates warm-up");
    wait_cycles(TB_FIG_GATE_SETTLE);
    check_power_stat("idle after warm-up", 1'b1);

    // Directed wake-ups: each access after every gate has closed, then the
    // same access with every clock forced on
    for (int forced = 0; forced < 2; forced++) begin
      forced_now = forced != 0;
      if (forced) apbs[0].write(GRF_REG_POWER, 32'h1);
      wait_cycles(TB_FIG_GATE_SETTLE);
      if (!forced) begin
        check_power_stat("before the directed accesses", 1'b1);
        for (int u = 0; u < ncores; u++) tb_fig_probe_pkg::clear_gates(u);
      end
      for (int b = 0; b < 8; b++) begin
        prog.code[0].delete();
        prog.code[0].push_back(gen.load(1, load_loc[b], 1'b0));
        gate_access(prog, $sformatf("bank %0d load", b), load_latency[forced][b], predicted, unused,
                    unused);
        if (!predicted) fail($sformatf("bank %0d load was not a predicted hit", b));
      end
      prog.code[0].delete();
      prog.code[0].push_back(store_to_fig(prog, store_loc));
      gate_access(prog, "store", unused, predicted, store_latency[forced], unused);
      prog.code[0].delete();
      prog.code[0].push_back(store_to_fig(prog, own_loc));
      prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
      prog.code[0].push_back(gen.load(3, own_loc, 1'b0));
      gate_access(prog, "store, fence and load", unused, predicted, unused, fenced[forced]);

      // An out-of-order drain makes an RRB entry
      set_mode(0, GRF_MODE_TSO_RRB);
      prog.code[0].delete();
      prog.code[0].push_back(store_to_fig(prog, miss_loc));
      prog.code[0].push_back(store_to_fig(prog, own_loc));
      gen.add_epilogue(prog, 0);
      gate_access(prog, "RRB entry", unused, predicted, unused, entry[forced]);
      set_mode(0, GRF_MODE_TSO);
      wait_cycles(TB_FIG_GATE_SETTLE);
      if (!forced) begin
        gate_figures("directed", 1'b1);
        check_power_stat("after the directed accesses", 1'b1);
      end
      if (forced) apbs[0].write(GRF_REG_POWER, power_base);
      forced_now = 1'b1;
      home.sweep();
      wait_home_idle("clock gates sweep");
      wait_cycles(TB_FIG_GATE_SETTLE);
      prog.code[0].delete();
      for (int b = 0; b < 8; b++) prog.code[0].push_back(gen.load(1, load_loc[b], 1'b0));
      prog.code[0].push_back(store_to_fig(prog, store_loc));
      prog.code[0].push_back(store_to_fig(prog, own_loc));
      gen.add_epilogue(prog, 0);
      gate_access(prog, "clock gates warm-up", unused, predicted, unused, unused);
    end
    for (int b = 0; b < 8; b++) begin
      fig_print($sformatf("load_latency_bank%0d_after_gating", b), real'(load_latency[0][b]));
      fig_print($sformatf("load_latency_bank%0d_forced_on", b), real'(load_latency[1][b]));
      fig_target($sformatf("load_latency_bank%0d_added", b),
                 real'(load_latency[0][b] - load_latency[1][b]), 0.0, "==");
    end
    fig_print("store_completion_after_gating", real'(store_latency[0]));
    fig_print("store_completion_forced_on", real'(store_latency[1]));
    fig_target("store_completion_added", real'(store_latency[0] - store_latency[1]), 0.0, "==");
    fig_print("store_fence_load_after_gating", real'(fenced[0]));
    fig_print("store_fence_load_forced_on", real'(fenced[1]));
    fig_target("store_fence_load_added", real'(fenced[0] - fenced[1]), 0.0, "==");
    fig_print("rrb_entry_run_after_gating", real'(entry[0]));
    fig_print("rrb_entry_run_forced_on", real'(entry[1]));
    fig_target("rrb_entry_run_added", real'(entry[0] - entry[1]), 0.0, "==");

    // Misses that wait longer than the idle time, so that gates can close
    // while loads and stores wait for their fills
    for (int u = 0; u < ncores; u++) tb_fig_probe_pkg::clear_gates(u);
    home.knobs.fixed_latency = 60;
    prog = new("clock gates, long misses", 1);
    gen.add_drain(prog);
    for (int k = 0; k < 4; k++) begin
      int loc;
      loc = gen.add(prog, $sformatf("far_load%0d", k), GRF_SIZE_D, gen.fresh_line());
      prog.code[0].push_back(gen.load(1, loc, 1'b0));
    end
    for (int k = 0; k < 2; k++) begin
      int loc;
      loc = gen.add(prog, $sformatf("far_store%0d", k), GRF_SIZE_D, gen.fresh_line());
      prog.code[0].push_back(store_to_fig(prog, loc));
    end
    gen.add_epilogue(prog, 0);
    run_program(prog, "clock gates, long misses");
    home.knobs.fixed_latency = 0;
    wait_cycles(TB_FIG_GATE_SETTLE);

    // Random bursts with idle gaps long enough for the gates to close
    gen.knobs.ops = 150;
    for (int burst = 0; burst < 8; burst++) begin
      prog = gen.random_program($sformatf("gate burst %0d", burst), 1, 1'b0);
      run_program(prog, "clock gate burst");
      wait_cycles(20 + 10 * burst);
    end
    wait_cycles(TB_FIG_GATE_SETTLE);
    gate_figures("random", 1'b0);
    check_power_stat("after the random bursts", 1'b1);
    settle("clock gates");
  endtask

  // --------------------------------------------------------------------------
  // CompAck bound with every MSHR busy
  // --------------------------------------------------------------------------

  // Waits until COUNT of unit 0's MSHRs are busy; a time-out fails the test.
  task wait_mshrs(int count, string why, output bit ok);
    longint start;
    start = cycle;
    ok    = 1'b1;
    while (tb_fig_probe_pkg::view[0].mshr_busy < count) begin
      @(posedge vifs[0].clk);
      if (cycle - start > TB_CA_WAIT) begin
        fail($sformatf("%s: %0d MSHRs busy after %0d cycles, expected %0d", why,
                       tb_fig_probe_pkg::view[0].mshr_busy, TB_CA_WAIT, count));
        ok = 1'b0;
        return;
      end
    end
  endtask

  // The worst case of the CompAck bound with eight fills in flight: a load
  // fill parks for the full limit behind a pinned victim while the other
  // reads are answered and snoop answers hold RSP out.
  //
  // Unit 0 owns P0 and P1 and fills set 5 with P0 and seven other lines. A
  // store to A, below every random page, misses; its issue is held until
  // seven loads hold the other MSHRs, so that it takes the one kept for the
  // oldest operation. P0 and P1 then drain past A and make one release group
  // whose pointers wait for A. Loads of the seven other ways leave P0's way
  // least recently used, so the fill of LP, a ninth line of set 5, picks
  // the pinned way and parks. Unit 1 snoops P0 and P1, which park, and reads
  // the S lines that unit 0 holds dirty; the home hides those reads. LP's
  // fill comes first and alone, the six other load fills and the hidden
  // reads during its park, and A's fill only after the park is withdrawn.
  // LP's load is flushed once its miss holds an MSHR, so its fill waits out
  // the use window. RSP and DAT credits come back slowly throughout.
  task test_compack8();
    int       loc_a;
    int       loc_p     [2];
    int       loc_lp;
    int       loc_l     [GRF_MSHR_ENTRIES-2];
    int       loc_f     [7];
    int       loc_way   [8];
    bit       way_seen  [8];
    int       loc_s     [TB_CA_SNOOP_LINES];
    int       drain     [2];
    int       way_p0;
    int       touch_pc;
    int       lp_pc;
    tb_line_t fills     [$];
    longint   entries;
    longint   parks;
    longint   repl_parks;
    longint   withdraws;
    longint   hits;
    int       acks;
    int       answers;
    int       worst;
    bit       ok;

    if (ncores != 2) begin
      fail("compack8 runs on two units");
      return;
    end
    quiet_models();
    foreach (apbs[c]) apbs[c].write(GRF_REG_ENABLE, 32'hE);
    set_mode_all(GRF_MODE_TSO);
    rrb_prog = new("compack8", ncores);

    // One line a set but in set 5: A below every random page, P0 and P1 above
    // them, LP and the fillers F with P0 in set 5
    loc_a    = line_in_set("A", 3, TB_PLACE_LOW);
    loc_p[0] = line_in_set("P0", 5, TB_PLACE_HIGH);
    loc_p[1] = line_in_set("P1", 6, TB_PLACE_HIGH);
    loc_lp   = line_in_set("LP", 5);
    foreach (loc_f[k]) loc_f[k] = line_in_set($sformatf("F%0d", k), 5);
    foreach (loc_l[k]) loc_l[k] = line_in_set($sformatf("L%0d", k), 8 + k);
    foreach (loc_s[k]) loc_s[k] = line_in_set($sformatf("S%0d", k), 16 + k);
    foreach (drain[c]) drain[c] = line_in_set($sformatf("drain%0d", c), 60 + c);
    place(rrb_prog);

    // Unit 0 owns P0, P1 and the S lines, and set 5 is full. The warm-up runs
    // in plain TSO, so that the first release group of the run is the one
    // under test.
    foreach (loc_p[k]) rrb_prog.code[0].push_back(store_to(loc_p[k]));
    foreach (loc_s[k]) rrb_prog.code[0].push_back(store_to(loc_s[k]));
    add_end(0, drain[0]);
    run_code("compack8 warm-up");
    way_of(0, loc_p[0], way_p0);
    if (way_p0 == TB_NONE) return;
    loc_way[way_p0] = loc_p[0];
    way_seen[way_p0] = 1'b1;
    foreach (loc_f[k]) begin
      int way;
      way_of(0, loc_f[k], way);
      if (way == TB_NONE) return;
      if (way_seen[way]) begin
        fail($sformatf("compack8: set 5 way %0d filled twice", way));
        return;
      end
      loc_way[way]  = loc_f[k];
      way_seen[way] = 1'b1;
    end
    wait_home_idle("compack8 warm-up");
    set_mode_all(GRF_MODE_TSO_RRB);

    // Fills held, S reads of unit 1 hidden
    fills.push_back(line_of_loc(loc_a));
    fills.push_back(line_of_loc(loc_lp));
    foreach (loc_l[k]) fills.push_back(line_of_loc(loc_l[k]));
    foreach (fills[k]) home.held_reads[fills[k]] = 8'b01;
    foreach (loc_s[k]) home.hidden_reads[line_of_loc(loc_s[k])] = 8'b10;

    // Unit 0: A first and the PLRU touches held at issue
    rrb_prog.code[0].push_back(store_to(loc_a));
    foreach (loc_p[k]) rrb_prog.code[0].push_back(store_to(loc_p[k]));
    lp_pc = rrb_prog.code[0].size();
    rrb_prog.code[0].push_back(gen.load(1, loc_lp, 1'b0));
    foreach (loc_l[k]) rrb_prog.code[0].push_back(gen.load(2 + k, loc_l[k], 1'b0));
    touch_pc = rrb_prog.code[0].size();
    plru_touches(0, way_p0, loc_way, 10, TB_NONE);
    add_end(0, drain[0]);
    entries    = probe(0, "entries");
    parks      = probe(0, "snoop_parks");
    repl_parks = probe(0, "repl_parks");
    withdraws  = probe(0, "repl_withdraws");
    hits       = probe(0, "hits");
    cores[0].hold_issue[0]        = 1'b1;
    cores[0].hold_issue[touch_pc] = 1'b1;
    cores[0].load(rrb_prog, 0);
    wait_mshrs(GRF_MSHR_ENTRIES - 1, "compack8 loads", ok);
    if (!ok) return;

    // LP's load is flushed and not run again, so that its fill is used by
    // nothing and its CompAck waits out the use window.
    begin
      int flushes;
      flushes                       = cores[0].flushes;
      cores[0].directed_flush_pc    = lp_pc;
      cores[0].directed_restart_pc  = lp_pc + 1;
      while (cores[0].flushes == flushes) @(posedge vifs[0].clk);
    end
    cores[0].hold_issue.delete(0);
    wait_mshrs(GRF_MSHR_ENTRIES, "compack8 store to A", ok);
    if (!ok) return;
    $display("tb: compack8 every MSHR busy at cycle %0d", cycle);
    wait_probe(0, "entries", entries + GRF_RRB_GROUP, "compack8 entries of P0 and P1", ok);
    cores[0].hold_issue.delete(touch_pc);
    if (!ok) return;
    wait_probe(0, "hits", hits + 7, "compack8 touches of set 5", ok);
    if (!ok) return;

    // Unit 1 snoops P0 and P1, then reads the S lines
    rrb_prog.code[1].push_back(store_to(loc_p[0]));
    rrb_prog.code[1].push_back(gen.load(1, loc_p[1], 1'b0));
    foreach (loc_s[k]) rrb_prog.code[1].push_back(gen.load(2 + k % 20, loc_s[k], 1'b0));
    add_end(1, drain[1]);
    cores[1].load(rrb_prog, 1);
    wait_probe(0, "snoop_parks", parks + 2, "compack8 snoops of P0 and P1", ok);
    if (!ok) return;
    begin
      longint start;
      start = cycle;
      while (home.hidden.size() < GRF_MSHR_ENTRIES - 2 && cycle - start < TB_CA_WAIT)
        @(posedge vifs[0].clk);
    end
    $display("tb: compack8 %0d reads of S lines hidden at cycle %0d", home.hidden.size(), cycle);
    if (tb_fig_probe_pkg::view[0].mshr_busy != GRF_MSHR_ENTRIES)
      fail($sformatf("compack8: %0d MSHRs busy when the fills are let go",
                     tb_fig_probe_pkg::view[0].mshr_busy));

    // LP's fill alone, then the load fills and snoops during its park, then A
    if (!$value$plusargs("slow_min=%d", home.knobs.slow_lat_min))
      home.knobs.slow_lat_min = TB_CA_SLOW_MIN;
    if (!$value$plusargs("slow_max=%d", home.knobs.slow_lat_max))
      home.knobs.slow_lat_max = TB_CA_SLOW_MAX;
    $display("tb: compack8 RSP and DAT credits returned %0d to %0d cycles after each flit",
             home.knobs.slow_lat_min, home.knobs.slow_lat_max);
    acks = home.ports[0].compack_waits.size();
    home.held_reads.delete(line_of_loc(loc_lp));
    wait_probe(0, "repl_parks", repl_parks + 1, "compack8 park of LP's fill", ok);
    if (!ok) return;
    $display("tb: compack8 LP's fill parked at cycle %0d", cycle);
    foreach (loc_l[k]) home.held_reads.delete(line_of_loc(loc_l[k]));
    foreach (loc_s[k]) home.release_hidden(line_of_loc(loc_s[k]));
    answers = 0;
    begin
      longint start;
      start = cycle;
      while (probe(0, "repl_withdraws") == withdraws && cycle - start < TB_CA_WAIT) begin
        @(negedge vifs[0].clk);
        if (vifs[0].lsu_rsp_valid && vifs[0].lsu_rsp_opcode == GRF_RSP_SNPRESP) answers++;
      end
    end
    if (probe(0, "repl_withdraws") == withdraws)
      fail("compack8: the park of LP's fill was never withdrawn");
    $display("tb: compack8 park withdrawn at cycle %0d", cycle);
    home.held_reads.delete(line_of_loc(loc_a));

    // Snoop answers of unit 0 until the eighth CompAck
    begin
      longint start;
      start = cycle;
      while (home.ports[0].compack_waits.size() < acks + GRF_MSHR_ENTRIES &&
             cycle - start < TB_CA_WAIT) begin
        @(negedge vifs[0].clk);
        if (vifs[0].lsu_rsp_valid && vifs[0].lsu_rsp_opcode == GRF_RSP_SNPRESP) answers++;
      end
    end
    wait_finished("compack8", 4 * TB_CA_WAIT);
    home.knobs.slow_lat_max = 0;

    // The eight CompAcks of the fills let go
    worst = 0;
    for (int k = acks; k < home.ports[0].compack_waits.size() && k < acks + GRF_MSHR_ENTRIES; k++)
    begin
      $display("tb: compack8 CompAck %0d of line %h after %0d credit cycles", k - acks,
               home.ports[0].compack_lines[k], home.ports[0].compack_waits[k]);
      if (home.ports[0].compack_lines[k] == line_of_loc(loc_lp))
        $display("tb: compack8 CompAck %0d is that of the parked fill", k - acks);
      if (home.ports[0].compack_waits[k] > worst) worst = home.ports[0].compack_waits[k];
    end
    if (home.ports[0].compack_waits.size() < acks + GRF_MSHR_ENTRIES)
      fail($sformatf("compack8: %0d CompAcks after the fills were let go",
                     home.ports[0].compack_waits.size() - acks));
    if (answers == 0) fail("compack8: no snoop answer before the eighth CompAck");
    fig_print("compack8_mshrs_busy_max", real'(tb_fig_probe_pkg::view[0].mshr_busy_max));
    fig_print("compack8_snoop_answers_before_last_compack", real'(answers));
    fig_print("compack8_snoops_parked", real'(probe(0, "snoop_parks") - parks));
    fig_print("compack8_fills_parked", real'(probe(0, "repl_parks") - repl_parks));
    fig_print("compack8_compack_worst", real'(worst));
    fig_target("compack8_compack_worst", real'(worst), real'(GRF_COMPACK_BOUND), "<=");
    settle("compack8");
  endtask

endclass
