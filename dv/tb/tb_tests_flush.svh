// ============================================================================
// tb_tests_flush.svh
// Flushed device loads and release groups of one set
// ============================================================================

localparam longint unsigned TB_FL_DEVICE_VA = TB_DEVICE_VA_BASE + 64'h10_0000;
localparam int              TB_FL_READ_LAT  = 8;     // AR handshake to R beat
localparam int              TB_FL_HOLD      = 20;    // cycles the restarted load is held
localparam int              TB_FL_WAIT      = 2000;
localparam int              TB_FR_DEVICE    = 12;    // weight of device ops in the random run
localparam int              TB_FR_FLUSHES   = 100;   // device-load flushes a random run must make
localparam int              TB_RG_S_LINES   = 8;     // one store to every way of the set
localparam int              TB_RG_X_LINES   = 3;
localparam int              TB_RG_ROUNDS    = 8;
localparam int              TB_RG_MIN_PARKS = 3;     // a round with fewer is not built

// What takes the removed load's ROB tag and LQ index; the value is the
// restart pc
typedef enum int {
  TB_FL_SAME,    // the same device load, held for TB_FL_HOLD cycles
  TB_FL_DEVICE,  // a load of another device register, issued at once
  TB_FL_PLAIN    // a load of a line in the cache
} tb_fl_next_e;

class tb_tests_flush extends tb_tests_fig;

  // Flush cycle F from the issue of the device load, in the rounds before its read
  int early_offset[4] = '{1, 2, 3, 4};

  // R beat from F, in the rounds after its read
  int late_delta[5] = '{-1, 0, 1, 2, 3};

  // Snoop spacing, the parks that let A go and the wait after them, one a
  // round; the second half are cold rounds
  int rg_gap    [TB_RG_ROUNDS] = '{1, 1, 2, 3, 1, 4, 2, 1};
  int rg_parks  [TB_RG_ROUNDS] = '{7, 5, 6, 5, 6, 5, 7, 5};
  int rg_release[TB_RG_ROUNDS] = '{0, 0, 0, 2, 3, 0, 10, 1};

  int loc_dev;
  int loc_dev2;
  int loc_plain;
  int loc_end;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "flush_device":        test_flush_device();
      "flush_device_random": test_flush_device_random();
      "release_groups":      test_release_groups();
      default:               super.run_rrb_test(name, known);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Flush of a device load
  // --------------------------------------------------------------------------

  // A cycle as an offset from the flush cycle, F+2 or F-1
  static function string f_plus(longint offset);
    return $sformatf("F%s%0d", (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);
  endfunction

  static function string next_name(tb_fl_next_e next);
    case (next)
      TB_FL_SAME:   return "same load";
      TB_FL_DEVICE: return "device load";
      default:      return "plain load";
    endcase
  endfunction

  // Unit 0 runs ld D; ld D2; ld P with D and D2 device registers and P a
  // line in its cache. The device load of D issues, and the core flushes
  // at it either EARLY cycles after its issue, before its read is on the
  // bus, or, with EARLY negative, so that the R beat of its read comes
  // DELTA cycles after the flush cycle F. The device answers every read
  // TB_FL_READ_LAT cycles after AR. The program restarts at NEXT, so that
  // the new op takes the removed load's ROB tag and LQ index in F+2. From
  // F+2 on the core model fails any result that names the removed load.
  task flush_device_round(string name, int early, int delta, tb_fl_next_e next, output bit built);
    tb_uop           first;
    longint          issue_at;
    longint          flush_at;
    longint          ar_at;
    longint          r_at;
    longint          start;
    longint          release_at;
    int              reads;
    int              errors;
    bit              pending;
    longint unsigned expected;

    built    = 1'b0;
    expected = rrb_prog.locs[loc_plain].init;
    rrb_prog.code[0].push_back(gen.load(1, loc_dev, 1'b0));
    rrb_prog.code[0].push_back(gen.load(2, loc_dev2, 1'b1));
    rrb_prog.code[0].push_back(checked_load(3, loc_plain, expected));
    add_end(0, loc_end);

    // The AXI device idle, the younger loads held until the flush
    start = cycle;
    while (axis[0].busy && cycle - start < TB_FL_WAIT) @(posedge vifs[0].clk);
    if (axis[0].busy) begin
      fail($sformatf("%s: the AXI device still busy from the last round", name));
      return;
    end
    axis[0].knobs.ready_pct      = 100;
    axis[0].knobs.lat_max        = 0;
    cores[0].hold_issue[1]       = 1'b1;
    cores[0].hold_issue[2]       = 1'b1;
    cores[0].directed_restart_pc = int'(next);
    cores[0].flush_log           = null;
    errors                       = cores[0].errors;
    reads                        = axis[0].reads;
    pending                      = 1'b0;
    issue_at                     = -1;
    flush_at                     = -1;
    ar_at                        = -1;
    r_at                         = -1;
    release_at                   = -1;
    cores[0].load(rrb_prog, 0);

    // One loop: the issue, the read, the planned flush and the holds
    start = cycle;
    while (!cores[0].finished() && cycle - start < TB_FL_WAIT) begin
      @(posedge vifs[0].clk);
      if (issue_at < 0) begin
        first = uop_at(0, 0);
        if (first != null && first.issued) begin
          issue_at = first.issue_cycle;
          if (next == TB_FL_SAME) cores[0].hold_issue[0] = 1'b1;
          if (early > 0) flush_at = issue_at + early;
        end
      end
      if (axis[0].reads != reads) begin
        // The model's own latency is random, so the answer is timed here.
        reads           = axis[0].reads;
        axis[0].r_cycle = axis[0].cycle + TB_FL_READ_LAT;
        if (ar_at < 0) begin
          ar_at = axis[0].cycle;
          if (early < 0) flush_at = axis[0].r_cycle - delta;
        end
      end
      if (pending && !axis[0].r_pending && r_at < 0) r_at = axis[0].cycle;
      pending = axis[0].r_pending;
      if (flush_at >= 0 && cycle == flush_at - 1) cores[0].directed_flush_pc = 0;
      if (flush_at >= 0 && cycle == flush_at) begin
        cores[0].hold_issue.delete(1);
        cores[0].hold_issue.delete(2);
        release_at = flush_at + TB_FL_HOLD;
      end
      if (cycle == release_at) cores[0].hold_issue.delete(0);
    end
    cores[0].hold_issue.delete();
    cores[0].directed_flush_pc = TB_NONE;
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    if (!cores[0].finished()) begin
      fail($sformatf("%s: program not finished after %0d cycles", name, TB_FL_WAIT));
      return;
    end

    // The case as planned: the flush at F, before the read or DELTA before its R beat
    if (cores[0].flush_log == null || cores[0].flush_log.flush_cycle != flush_at) begin
      fail($sformatf("%s not built: flush planned at %0d, made at %0d", name, flush_at,
                     cores[0].flush_log == null ? -1 : cores[0].flush_log.flush_cycle));
      return;
    end
    if (early > 0 && ar_at >= 0 && ar_at < flush_at)
      fail($sformatf("%s not built: the read was on the bus at %0d, before F", name, ar_at));
    else if (early < 0 && (ar_at < 0 || r_at != flush_at + delta))
      fail($sformatf("%s not built: read at %0d, R beat at %0d, expected at %s", name, ar_at, r_at,
                     f_plus(delta)));
    else built = 1'b1;
    $display("tb: %s: issue %0d, F %0d, AR %s, R %s, %0d core errors", name, issue_at, flush_at,
             (ar_at < 0) ? "none" : f_plus(ar_at - flush_at),
             (r_at < 0) ? "none" : f_plus(r_at - flush_at), cores[0].errors - errors);
  endtask

  task test_flush_device();
    int rounds;
    bit built;
    if (ncores != 2) begin
      fail("flush_device runs on two units");
      return;
    end
    quiet_models();
    cores[0].knobs.flush_device_head = 1'b1;
    if (mode != GRF_MODE_TSO) set_mode_all(mode);
    rrb_prog  = new("flush device", ncores);
    loc_dev   = gen.add(rrb_prog, "D", GRF_SIZE_D, TB_FL_DEVICE_VA);
    loc_dev2  = gen.add(rrb_prog, "D2", GRF_SIZE_W, TB_FL_DEVICE_VA + 64'h44);
    loc_plain = line_in_set("P", 12);
    loc_end   = line_in_set("end", 13);
    rrb_prog.locs[loc_dev].device   = 1'b1;
    rrb_prog.locs[loc_dev2].device  = 1'b1;
    rrb_prog.locs[loc_plain].init   = 64'h0FD0_0001;
    place(rrb_prog);
    rrb_prog.code[0].push_back(gen.load(1, loc_plain, 1'b0));
    add_end(0, loc_end);
    run_code("flush device warm-up");

    rounds = 0;
    for (int n = 0; n < 3; n++) begin
      tb_fl_next_e next;
      next = tb_fl_next_e'(n);
      foreach (early_offset[k]) begin
        flush_device_round($sformatf("flush device, F at issue+%0d, then %s", early_offset[k],
                                     next_name(next)), early_offset[k], 0, next, built);
        rounds += built;
      end
      foreach (late_delta[k]) begin
        flush_device_round($sformatf("flush device, R at %s, then %s", f_plus(late_delta[k]),
                                     next_name(next)), -1, late_delta[k], next, built);
        rounds += built;
      end
    end
    $display("tb: flush device: %0d rounds built", rounds);
    settle("flush device");
    check_error_status('0);
  endtask

  // --------------------------------------------------------------------------
  // Random traffic with device loads flushed at the ROB head
  // --------------------------------------------------------------------------

  task test_flush_device_random();
    tb_program prog;
    int        rate;
    int        flushes;
    gen.knobs.w_device = TB_FR_DEVICE;
    foreach (axis[c]) axis[c].knobs.error_pct = 5;
    if (!$value$plusargs("device_flush=%d", rate)) rate = 10;
    foreach (cores[c]) begin
      cores[c].knobs.flush_device_head = 1'b1;
      cores[c].knobs.device_flush      = rate;
    end
    if (mode != GRF_MODE_TSO) set_mode_all(mode);
    prog = gen.random_program("flush device random", ncores, 1'b1);
    run_program(prog, "flush device random");
    wait_cycles(50);
    settle("flush device random");
    check_error_status('0);
    report_counters();
    flushes = 0;
    foreach (cores[c]) flushes += cores[c].device_flushes;
    $display("FIGURE device_load_flushes %0d", flushes);
    if (flushes < TB_FR_FLUSHES)
      fail($sformatf("flush device random not built: %0d device-load flushes, at least %0d needed",
                     flushes, TB_FR_FLUSHES));
  endtask

  // --------------------------------------------------------------------------
  // Release groups of one set, and their parked answers
  // --------------------------------------------------------------------------

  // Unit 0 runs st A; st S0; st S1; st X0; st S2; st S3; st X1; st S4;
  // st S5; st X2; st S6; st S7. A lies below every other line and the home
  // holds its fill, and the others ascend in program order. S0 to S7 fall in
  // one set and X0 to X2 in other sets. In a warm round they are dirty in
  // unit 0 beforehand: S0 to S6 drain past A into four release groups with
  // X0 to X2 as boundaries, and S7 waits because the set then has
  // GRF_MAX_PINNED pinned ways. In a cold round they miss, and the groups
  // form in the order of their fills. The home sends a SnpShared of every S
  // line, GAP cycles apart, and lets A's fill go RELEASE_WAIT cycles after
  // PARKS of them have parked. Every parked answer must leave RSP out
  // within GRF_PARK_ANSWER_BOUND cycles of the write of its last older store.
  task release_groups_round(int round, bit cold, int gap, int parks, int release_wait,
                            output int worst, output bit ok);
    int       loc_a;
    int       loc_s    [TB_RG_S_LINES];
    int       loc_x    [TB_RG_X_LINES];
    int       drain;
    int       stores   [$];
    int       snooped  [$];
    tb_line_t line_a;
    tb_line_t order    [$];
    int       older    [tb_line_t];
    longint   base;
    longint   parked;
    longint   start;
    longint   let_go;
    int       sent;
    int       parks_seen;
    int       waited;
    string    name;

    worst    = 0;
    ok       = 1'b0;
    name     = $sformatf("release groups round %0d", round);
    rrb_prog = new("release groups", ncores);
    loc_a    = line_in_set($sformatf("A%0d", round), 9, TB_PLACE_LOW);
    for (int k = 0; k < TB_RG_S_LINES; k++) begin
      loc_s[k] = line_in_set($sformatf("S%0d_%0d", round, k), 20 + round, TB_PLACE_HIGH);
      if (k % 2 == 1 && k / 2 < TB_RG_X_LINES)
        loc_x[k/2] = line_in_set($sformatf("X%0d_%0d", round, k / 2), 40 + k / 2, TB_PLACE_HIGH);
    end
    drain  = line_in_set($sformatf("drain%0d", round), 3);
    line_a = line_of_loc(loc_a);
    place(rrb_prog);

    // Warm-up in plain TSO from reset, so that the first S store starts an
    // empty group. A group keeps its count after its entries are freed, and
    // the fills of the warm-up would otherwise make entries.
    if (round > 0) begin
      note_park_worst(0);
      reset_units(8'b01, 8);
      wait_ready(8'b01);
    end
    apbs[0].write(GRF_REG_ENABLE, 32'hE);
    set_mode_all(GRF_MODE_TSO);
    if (!cold) begin
      foreach (loc_s[k]) rrb_prog.code[0].push_back(store_to(loc_s[k]));
      foreach (loc_x[k]) rrb_prog.code[0].push_back(store_to(loc_x[k]));
    end
    add_end(0, drain);
    run_code({name, " warm-up"});
    wait_home_idle({name, " warm-up"});
    set_mode_all(GRF_MODE_TSO_RRB);

    // Stores, A first
    stores = '{loc_a, loc_s[0], loc_s[1], loc_x[0], loc_s[2], loc_s[3], loc_x[1], loc_s[4],
               loc_s[5], loc_x[2], loc_s[6], loc_s[7]};
    home.held_reads[line_a] = 8'b01;
    tb_rrb_probe_pkg::clear_logs(0);
    base = probe(0, "entries");
    foreach (stores[k]) begin
      older[line_of_loc(stores[k])] = k;
      order.push_back(line_of_loc(stores[k]));
      rrb_prog.code[0].push_back(store_to(stores[k]));
    end
    run_code(name);
    if (cold) begin
      wait_cycles(300);
    end else begin
      wait_probe(0, "entries", base + GRF_MAX_PINNED, {name, ": entries of the S stores"}, ok);
      if (!ok) return;
      wait_cycles(100);
    end
    ok = 1'b1;

    // SnpShared of every S line in a random order, A let go once PARKS of
    // them have parked
    foreach (loc_s[k]) snooped.push_back(loc_s[k]);
    snooped.shuffle();
    parked  = probe(0, "snoop_parks");
    sent    = 0;
    let_go  = -1;
    start   = cycle;
    do begin
      if (sent < snooped.size() && cycle - start >= sent * gap) begin
        home.recall(line_of_loc(snooped[sent]), 1'b0);
        sent++;
      end
      if (let_go < 0 && (probe(0, "snoop_parks") - parked >= parks || cycle - start > 400)) begin
        let_go     = cycle + release_wait;
        parks_seen = int'(probe(0, "snoop_parks") - parked);
      end
      if (cycle == let_go) home.held_reads.delete(line_a);
      @(posedge vifs[0].clk);
    end while (sent < snooped.size() || let_go < 0 || cycle <= let_go);
    wait_cycles(100);
    $display("tb: %s%s: %0d entries, %0d snoops %0d apart, A let go %0d cycles after %0d parks, %0d parks in all",
             name, cold ? " (cold)" : "", probe(0, "entries") - base, snooped.size(), gap,
             release_wait, parks_seen, probe(0, "snoop_parks") - parked);
    if (probe(0, "snoop_parks") - parked < TB_RG_MIN_PARKS) begin
      fail($sformatf("%s not built: %0d snoops parked, at least %0d needed", name,
                     probe(0, "snoop_parks") - parked, TB_RG_MIN_PARKS));
      ok = 1'b0;
      return;
    end

    foreach (loc_s[k]) begin
      wait_line_free(line_of_loc(loc_s[k]), TB_RRB_WAIT, waited);
      if (line_busy(line_of_loc(loc_s[k])))
        fail($sformatf("%s: snoop of S%0d not answered", name, k));
    end
    wait_written(line_of_loc(loc_s[TB_RG_S_LINES-1]), {name, " store S7"});
    check_answers(name, order, older, worst);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, drain);
    run_code({name, " end"});
    settle(name);
  endtask

  task test_release_groups();
    int worst;
    int round_worst;
    bit ok;
    if (ncores != 2) begin
      fail("release_groups runs on two units");
      return;
    end
    rrb_setup();
    void'($value$plusargs("slow_min=%d", home.knobs.slow_lat_min));
    void'($value$plusargs("slow_max=%d", home.knobs.slow_lat_max));
    if (home.knobs.slow_lat_max > 0)
      $display("tb: release groups: RSP and DAT credits returned %0d to %0d cycles after each flit",
               home.knobs.slow_lat_min, home.knobs.slow_lat_max);
    worst = 0;
    for (int round = 0; round < TB_RG_ROUNDS; round++) begin
      release_groups_round(round, round >= TB_RG_ROUNDS / 2, rg_gap[round], rg_parks[round],
                           rg_release[round], round_worst, ok);
      if (!ok) return;
      if (round_worst > worst) worst = round_worst;
    end
    fig_print("release_groups_answer_worst", real'(worst));
    fig_target("release_groups_answer_worst", real'(worst), real'(GRF_PARK_ANSWER_BOUND), "<=");
    report_counters();
  endtask

endclass
