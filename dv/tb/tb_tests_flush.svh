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
localparam int              TB_RG_NINTH     = 3;     // rounds with a load of a ninth line
localparam int              TB_RG_MIN_PARKS = 3;     // a round with fewer is not built
localparam int              TB_RG_S8_PARKS  = 4;     // the same for a ninth-line round
localparam int              TB_RG_S8_WAIT   = 1000;  // for the ninth-line load, A held
localparam int              TB_RG_S8_LAT    = 4;     // read to fill in the ninth-line rounds
localparam int              TB_RG_SPLIT     = 3;     // rounds that split the release of a group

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

  // Ninth-line rounds: wait from the load's completion to A's fill, whether
  // unit 0 keeps its state from the round before, and stores below A
  int rg_s8_release[TB_RG_NINTH] = '{0, 3, 0};
  bit rg_s8_keep   [TB_RG_NINTH] = '{1, 0, 0};
  int rg_s8_low    [TB_RG_NINTH] = '{0, 0, 3};

  // Split rounds: stores below A that wait in order behind it
  int rg_split_low[TB_RG_SPLIT] = '{3, 2, 4};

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
  //
  // In a ninth-line round (NINTH) the round is warm and the snoops go in
  // program order. Once they have parked or been answered, unit 0 loads S8,
  // a ninth line of the set. Its fill must wait for a way of the pinned set
  // and the load must complete while A's fill is still held. A is let go
  // RELEASE_WAIT cycles after that. With KEEP the unit is not reset, and the
  // open group keeps its count from the round before. When that count is
  // odd, S1, S3 and S5 become boundaries and only S0, S2, S4 and S6 park.
  // LOW stores to lines below A follow S0. They cannot pass A, so they are
  // written in order right behind it, and S1's entry, in S0's group, is
  // released by the last of them a few cycles after S0's entry.
  task release_groups_round(int round, bit cold, int gap, int parks, int release_wait,
                            bit ninth, bit keep, int low, output int worst, output bit ok);
    int       loc_low  [$];
    int       loc_a;
    int       loc_s    [TB_RG_S_LINES];
    int       loc_x    [TB_RG_X_LINES];
    int       loc_s8;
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
    tb_uop    s8_load;
    longint   issued_at;
    longint   loaded_at;
    longint   repl_parks;
    bit       a_written;
    string    name;

    worst    = 0;
    ok       = 1'b0;
    name     = $sformatf("release groups round %0d", round);
    rrb_prog = new("release groups", ncores);
    for (int k = 0; k < low; k++)
      loc_low.push_back(line_in_set($sformatf("L%0d_%0d", round, k), 12 + k, TB_PLACE_LOW));
    loc_a    = line_in_set($sformatf("A%0d", round), 9, TB_PLACE_LOW);
    for (int k = 0; k < TB_RG_S_LINES; k++) begin
      loc_s[k] = line_in_set($sformatf("S%0d_%0d", round, k), 20 + round, TB_PLACE_HIGH);
      if (k % 2 == 1 && k / 2 < TB_RG_X_LINES)
        loc_x[k/2] = line_in_set($sformatf("X%0d_%0d", round, k / 2), 40 + k / 2, TB_PLACE_HIGH);
    end
    loc_s8 = line_in_set($sformatf("S%0d_%0d", round, TB_RG_S_LINES), 20 + round, TB_PLACE_HIGH);
    drain  = line_in_set($sformatf("drain%0d", round), 3);
    line_a = line_of_loc(loc_a);
    place(rrb_prog);

    // Warm-up in plain TSO, from reset unless KEEP, so that the first S store
    // starts an empty group. A group keeps its count after its entries are
    // freed, and the fills of the warm-up would otherwise make entries.
    if (round > 0 && !keep) begin
      note_park_worst(0);
      reset_units(8'b01, 8);
      wait_ready(8'b01);
    end
    apbs[0].write(GRF_REG_ENABLE, 32'hE);
    set_mode_all(GRF_MODE_TSO);
    if (!cold) begin
      foreach (loc_s[k]) rrb_prog.code[0].push_back(store_to(loc_s[k]));
      foreach (loc_x[k]) rrb_prog.code[0].push_back(store_to(loc_x[k]));
      foreach (loc_low[k]) rrb_prog.code[0].push_back(store_to(loc_low[k]));
    end
    add_end(0, drain);
    run_code({name, " warm-up"});
    wait_home_idle({name, " warm-up"});
    set_mode_all(GRF_MODE_TSO_RRB);

    // Stores, A first
    stores = '{loc_a, loc_s[0]};
    foreach (loc_low[k]) stores.push_back(loc_low[k]);
    stores = {stores, loc_s[1], loc_x[0], loc_s[2], loc_s[3], loc_x[1], loc_s[4], loc_s[5],
              loc_x[2], loc_s[6], loc_s[7]};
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

    // SnpShared of every S line, in program order in a ninth-line round and
    // otherwise in a random order with A let go once PARKS of them have parked
    foreach (loc_s[k]) snooped.push_back(loc_s[k]);
    if (!ninth) snooped.shuffle();
    parked  = probe(0, "snoop_parks");
    sent    = 0;
    let_go  = -1;
    start   = cycle;
    do begin
      if (sent < snooped.size() && cycle - start >= sent * gap) begin
        home.recall(line_of_loc(snooped[sent]), 1'b0);
        sent++;
      end
      if (!ninth && let_go < 0 &&
          (probe(0, "snoop_parks") - parked >= parks || cycle - start > 400)) begin
        let_go     = cycle + release_wait;
        parks_seen = int'(probe(0, "snoop_parks") - parked);
      end
      if (cycle == let_go) home.held_reads.delete(line_a);
      @(posedge vifs[0].clk);
    end while (sent < snooped.size() || (!ninth && (let_go < 0 || cycle <= let_go)));

    // Ninth line of the set, A held until the load completes
    if (ninth) begin
      wait_cycles(100);
      parks_seen = int'(probe(0, "snoop_parks") - parked);
      repl_parks = probe(0, "repl_parks");
      rrb_prog.code[0].push_back(checked_load(1, loc_s8, rrb_prog.locs[loc_s8].init));
      cores[0].load(rrb_prog, 0);
      s8_load   = null;
      issued_at = -1;
      loaded_at = -1;
      start     = cycle;
      while (loaded_at < 0 && cycle - start < TB_RG_S8_WAIT) begin
        @(posedge vifs[0].clk);
        if (s8_load == null) s8_load = uop_at(0, 0);
        if (s8_load != null && s8_load.issued && issued_at < 0) issued_at = unit_cycle(0);
        if (s8_load != null && s8_load.done) loaded_at = unit_cycle(0);
      end
      a_written = tb_rrb_probe_pkg::write_of(0, line_a) >= 0;
      repl_parks = probe(0, "repl_parks") - repl_parks;
      repeat (release_wait) @(posedge vifs[0].clk);
      home.held_reads.delete(line_a);
      let_go = unit_cycle(0);
      wait_finished({name, " load of S8"}, TB_RRB_WAIT);
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();

      // Cycles of unit 0, as in the answer lines below
      $display("tb: %s: %0d entries, %0d parks, load of S8 issued at %0d, %0d replacement parks, completed at %0d, A let go at %0d",
               name, probe(0, "entries") - base, parks_seen, issued_at, repl_parks, loaded_at,
               let_go);
      if (loaded_at < 0 || a_written || repl_parks == 0) begin
        fail($sformatf("%s not built: load of S8 %s", name,
                       loaded_at < 0 ? "not completed while A's fill was held" :
                       a_written ? "completed after the store to A was written" :
                       "did not wait for a way of the pinned set"));
        ok = 1'b0;
        return;
      end
    end
    wait_cycles(100);
    if (ninth)
      $display("tb: %s: A let go %0d cycles after the load of S8, %0d parks in all", name,
               release_wait, probe(0, "snoop_parks") - parked);
    else
      $display("tb: %s%s: %0d entries, %0d snoops %0d apart, A let go %0d cycles after %0d parks, %0d parks in all",
               name, cold ? " (cold)" : "", probe(0, "entries") - base, snooped.size(), gap,
               release_wait, parks_seen, probe(0, "snoop_parks") - parked);
    if (probe(0, "snoop_parks") - parked < (ninth ? TB_RG_S8_PARKS : TB_RG_MIN_PARKS)) begin
      fail($sformatf("%s not built: %0d snoops parked, at least %0d needed", name,
                     probe(0, "snoop_parks") - parked, ninth ? TB_RG_S8_PARKS : TB_RG_MIN_PARKS));
      ok = 1'b0;
      return;
    end

    foreach (loc_s[k]) begin
      wait_line_free(line_of_loc(loc_s[k]), TB_RRB_WAIT, waited);
      if (line_busy(line_of_loc(loc_s[k])))
        fail($sformatf("%s: snoop of S%0d not answered", name, k));
    end
    wait_written(line_of_loc(loc_s[TB_RG_S_LINES-1]), {name, " store S7"});
    if (low > 0) begin
      longint write_s1;
      longint write_low;
      write_s1  = tb_rrb_probe_pkg::write_of(0, line_of_loc(loc_s[1]));
      write_low = tb_rrb_probe_pkg::write_of(0, line_of_loc(loc_low[0]));
      if (write_s1 < 0 || write_low < 0 || write_s1 > write_low)
        fail($sformatf("%s not built: S1 written at %0d, the first store below A at %0d", name,
                       write_s1, write_low));
    end
    check_answers(name, order, older, worst);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, drain);
    run_code({name, " end"});
    settle(name);
  endtask

  // Split release of one group. A is held, L1 drains past it into entry E1
  // (pointer A), IN_ORDER stores Q to lines below A wait behind it, W drains
  // past them into E2 (pointer the last Q), B closes the group and V opens
  // the next one. SnpShared of L1, W and V park. When A's fill is let go, E1
  // is released by A and E2 by the last Q a few cycles later, while E1's
  // answer is handed out and V's snoop is still parked. With three Q stores
  // the second release falls in a cycle in which coh_resv_ok is low.
  task release_split_round(int round, int in_order, output int worst, output bit ok);
    int       loc_a;
    int       loc_q   [$];
    int       loc_l1;
    int       loc_w;
    int       loc_b;
    int       loc_v;
    int       drain;
    int       stores  [$];
    int       snooped [$];
    int       waited;
    tb_line_t line_a;
    tb_line_t order   [$];
    int       older   [tb_line_t];
    longint   base;
    longint   parked;
    longint   write_w;
    longint   write_q;
    string    name;

    worst    = 0;
    ok       = 1'b0;
    name     = $sformatf("split release round %0d", round);
    rrb_prog = new("split release", ncores);
    for (int k = 0; k < in_order; k++)
      loc_q.push_back(line_in_set($sformatf("Q%0d_%0d", round, k), 12 + k, TB_PLACE_LOW));
    loc_a  = line_in_set($sformatf("A%0d", round), 9, TB_PLACE_LOW);
    loc_l1 = line_in_set($sformatf("L%0d", round), 30, TB_PLACE_HIGH);
    loc_w  = line_in_set($sformatf("W%0d", round), 31, TB_PLACE_HIGH);
    loc_b  = line_in_set($sformatf("B%0d", round), 32, TB_PLACE_HIGH);
    loc_v  = line_in_set($sformatf("V%0d", round), 33, TB_PLACE_HIGH);
    drain  = line_in_set($sformatf("drain%0d", round), 3);
    line_a = line_of_loc(loc_a);
    place(rrb_prog);

    // Warm-up in plain TSO from reset, every line but A dirty
    note_park_worst(0);
    reset_units(8'b01, 8);
    wait_ready(8'b01);
    apbs[0].write(GRF_REG_ENABLE, 32'hE);
    set_mode_all(GRF_MODE_TSO);
    foreach (loc_q[k]) rrb_prog.code[0].push_back(store_to(loc_q[k]));
    rrb_prog.code[0].push_back(store_to(loc_l1));
    rrb_prog.code[0].push_back(store_to(loc_w));
    rrb_prog.code[0].push_back(store_to(loc_b));
    rrb_prog.code[0].push_back(store_to(loc_v));
    add_end(0, drain);
    run_code({name, " warm-up"});
    wait_home_idle({name, " warm-up"});
    set_mode_all(GRF_MODE_TSO_RRB);

    // st A; st L1; st Q...; st W; st B; st V
    home.held_reads[line_a] = 8'b01;
    tb_rrb_probe_pkg::clear_logs(0);
    base = probe(0, "entries");
    stores.push_back(loc_a);
    stores.push_back(loc_l1);
    foreach (loc_q[k]) stores.push_back(loc_q[k]);
    stores.push_back(loc_w);
    stores.push_back(loc_b);
    stores.push_back(loc_v);
    foreach (stores[k]) begin
      older[line_of_loc(stores[k])] = k;
      order.push_back(line_of_loc(stores[k]));
      rrb_prog.code[0].push_back(store_to(stores[k]));
    end
    run_code(name);
    wait_probe(0, "entries", base + 3, {name, ": entries of L1, W and V"}, ok);
    if (!ok) return;
    wait_cycles(100);

    // SnpShared of L1, W and V one cycle apart, then A's fill
    snooped = '{loc_l1, loc_w, loc_v};
    parked  = probe(0, "snoop_parks");
    foreach (snooped[k]) begin
      home.recall(line_of_loc(snooped[k]), 1'b0);
      @(posedge vifs[0].clk);
    end
    wait_cycles(50);
    $display("tb: %s: %0d entries, %0d parks, %0d low stores, A let go at %0d", name,
             probe(0, "entries") - base, probe(0, "snoop_parks") - parked, in_order,
             unit_cycle(0));
    if (probe(0, "snoop_parks") - parked < snooped.size()) begin
      fail($sformatf("%s not built: %0d of %0d snoops parked", name,
                     probe(0, "snoop_parks") - parked, snooped.size()));
      ok = 1'b0;
      return;
    end
    home.held_reads.delete(line_a);

    foreach (snooped[k]) begin
      wait_line_free(line_of_loc(snooped[k]), TB_RRB_WAIT, waited);
      if (line_busy(line_of_loc(snooped[k])))
        fail($sformatf("%s: snoop %0d not answered", name, k));
    end
    wait_written(line_of_loc(loc_v), {name, " store V"});

    // W must have drained past every Q store, so that its pointer lies
    // beyond the pointer of L1
    write_w = tb_rrb_probe_pkg::write_of(0, line_of_loc(loc_w));
    write_q = tb_rrb_probe_pkg::write_of(0, line_of_loc(loc_q[0]));
    if (write_w < 0 || write_q < 0 || write_w > write_q)
      fail($sformatf("%s not built: W written at %0d, the first low store at %0d", name, write_w,
                     write_q));
    check_answers(name, order, older, worst);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, drain);
    run_code({name, " end"});
    settle(name);
  endtask

  function longint unit_cycle(int core);
    return tb_rrb_probe_pkg::view[core].cycles;
  endfunction

  task test_release_groups();
    tb_home_knobs saved;
    bit           slow;
    int           worst;
    int           round_worst;
    bit           ok;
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
                           rg_release[round], 1'b0, 1'b0, 0, round_worst, ok);
      if (!ok) return;
      if (round_worst > worst) worst = round_worst;
    end

    // Ninth-line rounds: reads answered TB_RG_S8_LAT cycles after the
    // request and granted E, credits 1 to 4 cycles late. The slow run keeps
    // its RSP and DAT credit delays and resets the unit before each round,
    // because with those delays the kept state leaves the load of S8 a way
    // and the round is not built.
    slow                      = home.knobs.slow_lat_max > 0;
    saved                     = home.knobs;
    home.knobs                = new saved;
    home.knobs.fixed_latency  = TB_RG_S8_LAT;
    home.knobs.grant_m        = 0;
    home.knobs.grant_s_alone  = 0;
    home.knobs.req_lat_min    = 1;
    home.knobs.req_lat_max    = 4;
    if (!slow) begin
      home.knobs.slow_lat_min = 1;
      home.knobs.slow_lat_max = 4;
    end
    for (int k = 0; k < TB_RG_NINTH; k++) begin
      release_groups_round(TB_RG_ROUNDS + k, 1'b0, 1, 0, rg_s8_release[k], 1'b1,
                           rg_s8_keep[k] && !slow, rg_s8_low[k], round_worst, ok);
      if (!ok) return;
      if (round_worst > worst) worst = round_worst;
    end
    home.knobs = saved;

    // Split releases of one group
    for (int k = 0; k < TB_RG_SPLIT; k++) begin
      release_split_round(TB_RG_ROUNDS + TB_RG_NINTH + k, rg_split_low[k], round_worst, ok);
      if (!ok) return;
      if (round_worst > worst) worst = round_worst;
    end
    fig_print("release_groups_answer_worst", real'(worst));
    fig_target("release_groups_answer_worst", real'(worst), real'(GRF_PARK_ANSWER_BOUND), "<=");
    report_counters();
  endtask

endclass
