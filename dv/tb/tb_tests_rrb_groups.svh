// ============================================================================
// tb_tests_rrb_groups.svh
// Release groups and pipe-model rules at the top level
// ============================================================================

class tb_tests_rrb extends tb_tests_rrb_base;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "groups16":      test_groups16();
      "dr25":          test_dr25();
      "p3_cancel":     test_p3_cancel();
      "drain_join_d1": test_drain_join_d1();
      default:         super.run_rrb_test(name, known);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Answer bound, measured per parked snoop
  // --------------------------------------------------------------------------

  // Each snoop parked in unit 0 since the logs were cleared is matched with
  // its response on RSP out. ORDER holds unit 0's stores in program order and
  // OLDER gives, by line, how many of them are older than the operation that
  // made the entry; the last of those to be written starts the count.
  task check_answers(string what, tb_line_t order[$], int older[tb_line_t], output int worst);
    worst = 0;
    for (int k = 0; k < tb_rrb_probe_pkg::parked[0].size(); k++) begin
      tb_rrb_probe_pkg::tb_rrb_snoop_t snoop;
      longint                          last_write;
      longint                          answer;
      string                           name;
      snoop = tb_rrb_probe_pkg::parked[0][k];
      name  = $sformatf("%s: snoop %0d of line %h parked at %0d", what, snoop.id, snoop.line,
                        snoop.cycle);
      if (!older.exists(snoop.line)) begin
        fail($sformatf("%s, a line with no entry expected", name));
        continue;
      end
      last_write = -1;
      for (int i = 0; i < older[snoop.line]; i++) begin
        longint written;
        written = tb_rrb_probe_pkg::write_of(0, order[i]);
        if (written < 0) fail($sformatf("%s: older store to %h never written", name, order[i]));
        else if (written > last_write) last_write = written;
      end
      answer = tb_rrb_probe_pkg::answer_of(0, snoop.id, snoop.cycle);
      if (answer < 0) begin
        fail($sformatf("%s: no response on RSP out", name));
        continue;
      end
      $display("tb: %s, last older store written at %0d, answered at %0d (%0d cycles)", name,
               last_write, answer, answer - last_write);
      if (answer <= last_write)
        fail($sformatf("%s: answered before its last older store was written", name));
      else if (answer - last_write > GRF_PARK_ANSWER_BOUND)
        fail($sformatf("%s: answered %0d cycles after its last older store, bound %0d", name,
                       answer - last_write, GRF_PARK_ANSWER_BOUND));
      if (answer - last_write > worst) worst = int'(answer - last_write);
    end
  endtask

  // Waits until unit 0 has written LINE; a time-out fails the test.
  task wait_written(tb_line_t line, string why);
    longint start;
    start = cycle;
    while (tb_rrb_probe_pkg::write_of(0, line) < 0) begin
      @(posedge vifs[0].clk);
      if (cycle - start > TB_RRB_WAIT) begin
        fail($sformatf("%s: line %h not written after %0d cycles", why, line, TB_RRB_WAIT));
        return;
      end
    end
    wait_cycles(50);
  endtask

  function bit has_entry(tb_line_t line);
    for (int i = 0; i < tb_rrb_probe_pkg::entry_lines[0].size(); i++)
      if (tb_rrb_probe_pkg::entry_lines[0][i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Sixteen entries in release groups of the default size
  // --------------------------------------------------------------------------

  // Unit 0: st A; st X1..X21; fence; ld T; ld Y1; st Z; ld Y2. A lies below
  // every other line and its read is kept back by the home; the others
  // ascend in program order and are owned. In groups of two, X1 and X2 fill
  // group 0, X3 closes it as its boundary, and so on up to X21, which leaves
  // fourteen store entries. The fenced loads T and Y1 fill the last group
  // once T's fill is let go, and Z and Y2 then find the RRB full: Z drains
  // only in order and Y2 stays incomplete. Unit 1 stores to two lines of
  // group 0, two of group 1 and to Y1, and those snoops park until A's
  // write releases the groups one after another.
  task test_groups16();
    int       stores;
    int       loc_a;
    int       loc_x   [$];
    int       loc_t;
    int       loc_y   [2];
    int       loc_z;
    int       drain   [2];
    int       snooped [$];
    tb_line_t line_a;
    tb_line_t order   [$];
    int       older   [tb_line_t];
    longint   base    [3];
    longint   boundaries;
    longint   made;
    longint   start;
    int       last_pc;
    int       worst;
    tb_uop    waiting;
    bit       ok;

    if (ncores != 2) begin
      fail("groups16 runs on two units");
      return;
    end
    stores = GRF_RRB_ENTRIES - 2;
    stores += (stores + GRF_RRB_GROUP - 1) / GRF_RRB_GROUP;
    rrb_setup();
    rrb_prog = new("groups16", ncores);
    loc_a    = line_in_set("A", 9, TB_PLACE_LOW);
    for (int k = 0; k < stores; k++)
      loc_x.push_back(line_in_set($sformatf("X%0d", k + 1), 10 + k, TB_PLACE_HIGH));
    loc_t = line_in_set("T", 5, TB_PLACE_HIGH);
    for (int k = 0; k < 2; k++) begin
      loc_y[k] = line_in_set($sformatf("Y%0d", k + 1), 40 + k, TB_PLACE_HIGH);
      rrb_prog.locs[loc_y[k]].init = 64'h1600_0001 + k;
    end
    loc_z = line_in_set("Z", 45, TB_PLACE_HIGH);
    for (int c = 0; c < 2; c++) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
    line_a = line_of_loc(loc_a);
    place(rrb_prog);

    foreach (loc_x[k]) rrb_prog.code[0].push_back(gen.load(30, loc_x[k], 1'b0));
    foreach (loc_y[k]) rrb_prog.code[0].push_back(gen.load(30, loc_y[k], 1'b0));
    rrb_prog.code[0].push_back(gen.load(30, loc_z, 1'b0));
    run_code("groups16 warm-up");

    // Stores and fenced loads
    home.hidden_reads[line_a]           = 8'b01;
    home.held_reads[line_of_loc(loc_t)] = 8'b01;
    tb_rrb_probe_pkg::clear_logs(0);
    base[0]    = probe(0, "entries");
    base[1]    = probe(0, "load_entries");
    base[2]    = probe(0, "ooo_drains");
    boundaries = probe(0, "boundaries");
    order.push_back(line_a);
    rrb_prog.code[0].push_back(store_to(loc_a));
    foreach (loc_x[k]) begin
      older[line_of_loc(loc_x[k])] = order.size();
      order.push_back(line_of_loc(loc_x[k]));
      rrb_prog.code[0].push_back(store_to(loc_x[k]));
    end
    rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
    rrb_prog.code[0].push_back(gen.load(20, loc_t, 1'b0));
    begin
      tb_instr instr;
      instr      = checked_load(1, loc_y[0], 64'h1600_0001);
      instr.areg = 20;
      rrb_prog.code[0].push_back(instr);
    end
    older[line_of_loc(loc_t)]    = order.size();
    older[line_of_loc(loc_y[0])] = order.size();
    rrb_prog.code[0].push_back(store_to(loc_z));
    last_pc = rrb_prog.code[0].size();
    rrb_prog.code[0].push_back(checked_load(2, loc_y[1], 64'h1600_0002));
    start_program(rrb_prog, 0);

    // Store entries first, then the loads
    wait_probe(0, "entries", base[0] + GRF_RRB_ENTRIES - 2, "store entries behind A", ok);
    if (!ok) return;
    wait_cycles(200);
    home.held_reads.delete(line_of_loc(loc_t));
    start = cycle;
    do begin
      @(posedge vifs[0].clk);
      made = probe(0, "entries") - base[0] + probe(0, "load_entries") - base[1];
    end while (made < GRF_RRB_ENTRIES && cycle - start < TB_RRB_WAIT);
    wait_cycles(400);
    made = probe(0, "entries") - base[0] + probe(0, "load_entries") - base[1];
    $display("tb: groups16 at cycle %0d: %0d entries by drains, %0d by loads, %0d boundaries",
             cycle, probe(0, "entries") - base[0], probe(0, "load_entries") - base[1],
             probe(0, "boundaries") - boundaries);
    if (made != GRF_RRB_ENTRIES) begin
      fail($sformatf("groups16 not built: %0d entries made, expected %0d", made, GRF_RRB_ENTRIES));
      return;
    end
    if (probe(0, "load_entries") == base[1]) fail("groups16: no fenced load made an entry");
    if (probe(0, "full_cycles") == 0 || !tb_rrb_probe_pkg::view[0].rrb_full)
      fail("groups16: rrb_full not high with sixteen entries made");
    if (probe(0, "boundaries") - boundaries < GRF_RRB_ENTRIES / GRF_RRB_GROUP - 1)
      fail($sformatf("groups16: %0d boundaries for %0d entries in groups of %0d",
                     probe(0, "boundaries") - boundaries, GRF_RRB_ENTRIES, GRF_RRB_GROUP));

    // Full: no out-of-order drain, Z unwritten, Y2 incomplete
    if (tb_rrb_probe_pkg::view[0].ooo_while_full != 0)
      fail($sformatf("groups16: %0d out-of-order drains offered while the RRB was full",
                     tb_rrb_probe_pkg::view[0].ooo_while_full));
    if (probe(0, "ooo_drains") - base[2] != GRF_RRB_ENTRIES - 2)
      fail($sformatf("groups16: %0d drains past A, expected %0d",
                     probe(0, "ooo_drains") - base[2], GRF_RRB_ENTRIES - 2));
    if (tb_rrb_probe_pkg::write_of(0, line_of_loc(loc_z)) >= 0)
      fail("groups16: store Z written with the RRB full and A incomplete");
    waiting = uop_at(0, last_pc);
    if (waiting == null || waiting.done) fail("groups16: load Y2 completed with the RRB full");

    // Snoops from unit 1 park in groups 0, 1 and the last one
    snooped = '{loc_x[0], loc_x[1], loc_x[3], loc_x[4], loc_y[0]};
    base[0] = probe(0, "snoop_parks");
    foreach (snooped[k]) rrb_prog.code[1].push_back(store_to(snooped[k]));
    cores[1].load(rrb_prog, 1);
    wait_probe(0, "snoop_parks", base[0] + snooped.size(), "groups16 snoops parked", ok);
    if (!ok) return;
    foreach (snooped[k])
      if (!line_busy(line_of_loc(snooped[k])))
        fail($sformatf("groups16: snoop of %s answered before A was written",
                       rrb_prog.locs[snooped[k]].name));

    home.release_hidden(line_a);
    wait_finished("groups16", TB_RRB_WAIT);
    wait_written(line_of_loc(loc_z), "groups16 store Z");
    check_answers("groups16", order, older, worst);
    $display("FIGURE groups16_answer_worst %0d", worst);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    for (int c = 0; c < 2; c++) add_end(c, drain[c]);
    run_code("groups16 end");
    settle("groups16");
    check_park_worst("groups16");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // DR-25: an older store may not join the group behind an open boundary
  // --------------------------------------------------------------------------

  // Unit 0: st A; st B; st C; st D; st E with A < B < C < D < E. A's read is
  // kept back and D's read is held, B, C and E are owned. B and C drain past
  // A and fill group 0, and E becomes its boundary. D's read is then let go;
  // D is older than the open boundary E, so it must make no entry and drain
  // only after A. Unit 1 then stores to B, C and D: the snoops of B and C
  // park, the one of D finds no entry. A's write releases group 0 alone.
  task test_dr25();
    int       loc_a;
    int       loc_b;
    int       loc_c;
    int       loc_d;
    int       loc_e;
    int       stored  [5];
    int       drain   [2];
    tb_line_t line_a;
    tb_line_t line_d;
    tb_line_t line_e;
    tb_line_t order   [$];
    int       older   [tb_line_t];
    longint   boundaries;
    longint   parks;
    longint   base;
    longint   write_a;
    longint   write_d;
    longint   write_e;
    longint   last_answer;
    longint   start;
    int       worst;
    int       waited;
    bit       ok;

    if (ncores != 2) begin
      fail("dr25 runs on two units");
      return;
    end
    rrb_setup();
    rrb_prog = new("dr25", ncores);
    loc_a    = line_in_set("A", 9, TB_PLACE_LOW);
    loc_b    = line_in_set("B", 20, TB_PLACE_HIGH);
    loc_c    = line_in_set("C", 21, TB_PLACE_HIGH);
    loc_d    = line_in_set("D", 22, TB_PLACE_HIGH);
    loc_e    = line_in_set("E", 23, TB_PLACE_HIGH);
    for (int c = 0; c < 2; c++) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
    line_a = line_of_loc(loc_a);
    line_d = line_of_loc(loc_d);
    line_e = line_of_loc(loc_e);
    place(rrb_prog);
    if (GRF_RRB_GROUP != 2) fail($sformatf("dr25 needs groups of 2, the build has %0d", GRF_RRB_GROUP));

    rrb_prog.code[0].push_back(gen.load(30, loc_b, 1'b0));
    rrb_prog.code[0].push_back(gen.load(30, loc_c, 1'b0));
    rrb_prog.code[0].push_back(gen.load(30, loc_e, 1'b0));
    run_code("dr25 warm-up");

    // Group 0 and its boundary
    home.hidden_reads[line_a] = 8'b01;
    home.held_reads[line_d]   = 8'b01;
    tb_rrb_probe_pkg::clear_logs(0);
    base       = probe(0, "entries");
    boundaries = probe(0, "boundaries");
    stored = '{loc_a, loc_b, loc_c, loc_d, loc_e};
    foreach (stored[k]) begin
      older[line_of_loc(stored[k])] = k;
      order.push_back(line_of_loc(stored[k]));
      rrb_prog.code[0].push_back(store_to(stored[k]));
    end
    start_program(rrb_prog, 0);
    wait_probe(0, "entries", base + 2, "dr25 entries for B and C", ok);
    if (!ok) return;
    wait_probe(0, "boundaries", boundaries + 1, "dr25 boundary at E", ok);
    if (!ok) return;
    wait_cycles(50);
    if (tb_rrb_probe_pkg::write_of(0, line_e) >= 0) fail("dr25: boundary E written before A");

    // D owned while E is open
    home.held_reads.delete(line_d);
    start = cycle;
    while (!(home.lines.exists(line_d) && home.lines[line_d].owner == 0 && !line_busy(line_d)) &&
           cycle - start < TB_RRB_WAIT)
      @(posedge vifs[0].clk);
    if (line_busy(line_d) || home.lines[line_d].owner != 0) begin
      fail("dr25 not built: D never owned by unit 0 while E was open");
      return;
    end
    wait_cycles(300);
    if (has_entry(line_d)) fail("dr25: D made an entry while the younger boundary E was open");
    for (int k = 0; k < tb_rrb_probe_pkg::drains[0].size(); k++)
      if (tb_rrb_probe_pkg::drains[0][k].line == line_d && tb_rrb_probe_pkg::drains[0][k].ooo)
        fail("dr25: D offered as an out-of-order drain while E was open");
    if (tb_rrb_probe_pkg::write_of(0, line_d) >= 0) fail("dr25: D written before A");

    // Snoops of B, C and D from unit 1
    parks = probe(0, "snoop_parks");
    rrb_prog.code[1].push_back(store_to(loc_b));
    rrb_prog.code[1].push_back(store_to(loc_c));
    rrb_prog.code[1].push_back(store_to(loc_d));
    cores[1].load(rrb_prog, 1);
    wait_probe(0, "snoop_parks", parks + 2, "dr25 snoops of B and C parked", ok);
    if (!ok) return;
    wait_line_free(line_d, 1000, waited);
    wait_cycles(100);
    $display("tb: dr25 at cycle %0d: %0d snoops parked, snoop of D open %0d", cycle,
             probe(0, "snoop_parks") - parks, line_busy(line_d));

    home.release_hidden(line_a);
    wait_finished("dr25", TB_RRB_WAIT);
    wait_written(line_e, "dr25 boundary E");
    check_answers("dr25", order, older, worst);
    $display("FIGURE dr25_answer_worst %0d", worst);

    // In order: A, then D and E
    write_a = tb_rrb_probe_pkg::write_of(0, line_a);
    write_d = tb_rrb_probe_pkg::write_of(0, line_d);
    write_e = tb_rrb_probe_pkg::write_of(0, line_e);
    $display("tb: dr25 writes: A %0d, D %0d, E %0d", write_a, write_d, write_e);
    if (write_d <= write_a) fail("dr25: D not written after A");
    if (write_e <= write_d) fail("dr25: E not written after D");
    last_answer = 0;
    for (int k = 0; k < tb_rrb_probe_pkg::parked[0].size(); k++) begin
      longint answer;
      answer = tb_rrb_probe_pkg::answer_of(0, tb_rrb_probe_pkg::parked[0][k].id,
                                           tb_rrb_probe_pkg::parked[0][k].cycle);
      if (answer > last_answer) last_answer = answer;
    end
    if (write_e >= 0 && write_e < last_answer)
      fail($sformatf("dr25: boundary E written at %0d, before the last released answer at %0d",
                     write_e, last_answer));

    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    for (int c = 0; c < 2; c++) add_end(c, drain[c]);
    run_code("dr25 end");
    settle("dr25");
    check_park_worst("dr25");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // P-3: a snoop meets an out-of-order drain that fails its state check
  // --------------------------------------------------------------------------

  // One run in a fresh set S. Unit 0 fills S with C and seven other lines,
  // leaves C least recently used, then runs st A; ld M; ld T; st C with A
  // below C and kept back by the home, M a new line of S and the data of
  // st C from T. T's fill is let go at 60, so C drains past A some cycles
  // later, and the fill of M, let go at FILL_AT, evicts C. A SnpShared of C
  // is sent at SNOOP_AT (none if negative). The run reports the d0 cycle of the drain
  // of C that was cancelled because the line was lost (0 if none), the
  // cycle of the victim choice nearest to the first drain of C, and whether
  // the snoop was in m1 in the d1 cycle of the cancelled drain.
  task cancel_run(int run, int fill_at, int snoop_at, output longint cancelled_d0,
                  output longint victim_gap, output bit met, output bit parked_on_it);
    int       set_s;
    int       loc_a;
    int       loc_c;
    int       loc_m;
    int       loc_t;
    int       loc_w   [7];
    int       drain;
    int       way_loc [8];
    int       way_c;
    tb_instr  instr;
    string    victims;
    tb_line_t line_a;
    tb_line_t line_c;
    tb_line_t line_m;
    tb_line_t line_t;
    longint   start;
    longint   first_d0;
    int       waited;
    bit       seen    [8];

    cancelled_d0 = 0;
    victim_gap   = 1000;
    met          = 1'b0;
    parked_on_it = 1'b0;
    set_s        = 16 + run % 40;
    rrb_prog     = new("p3_cancel", ncores);
    loc_a        = line_in_set("A", 9, TB_PLACE_LOW);
    loc_c        = line_in_set("C", set_s);
    for (int k = 0; k < 7; k++) loc_w[k] = line_in_set($sformatf("W%0d", k), set_s);
    loc_m = line_in_set("M", set_s);
    loc_t = line_in_set("T", 5);
    drain = line_in_set("drain0", 3);
    rrb_prog.locs[loc_m].init = 64'h3300_0001;
    // T is given a value of its own in each run, because st C writes what it
    // holds and the trace check must tell that store from C's initial zero.
    rrb_prog.locs[loc_t].init = 64'h5400_0001 + run;
    line_a = line_of_loc(loc_a);
    line_c = line_of_loc(loc_c);
    line_m = line_of_loc(loc_m);
    line_t = line_of_loc(loc_t);
    place(rrb_prog);

    way_of(0, loc_c, way_c);
    if (way_c == TB_NONE) return;
    seen[way_c]    = 1'b1;
    way_loc[way_c] = loc_c;
    foreach (loc_w[k]) begin
      int way;
      way_of(0, loc_w[k], way);
      if (way == TB_NONE) return;
      if (seen[way]) begin
        fail($sformatf("set %0d way %0d filled twice", set_s, way));
        return;
      end
      seen[way]     = 1'b1;
      way_loc[way]  = loc_w[k];
    end
    rrb_prog.code[0].push_back(gen.load(2, drain, 1'b0));
    plru_touches(0, way_c, way_loc, 3, 2);
    run_code("p3_cancel touches");

    home.hidden_reads[line_a] = 8'b01;
    home.held_reads[line_m]   = 8'b01;
    home.held_reads[line_t]   = 8'b01;
    tb_rrb_probe_pkg::clear_logs(0);
    rrb_prog.code[0].push_back(store_to(loc_a));
    rrb_prog.code[0].push_back(checked_load(12, loc_m, 64'h3300_0001));
    rrb_prog.code[0].push_back(gen.load(13, loc_t, 1'b0));
    instr         = store_to(loc_c);
    instr.src_reg = 13;
    rrb_prog.code[0].push_back(instr);
    start = tb_rrb_probe_pkg::view[0].cycles;
    cores[0].load(rrb_prog, 0);
    for (int t = 0; t <= 300; t++) begin
      if (t == 60) home.held_reads.delete(line_t);
      if (t == fill_at) home.held_reads.delete(line_m);
      if (t == snoop_at) home.recall(line_c, 1'b0);
      @(posedge vifs[0].clk);
    end
    home.release_hidden(line_a);
    wait_finished("p3_cancel", TB_RRB_WAIT);
    wait_line_free(line_c, 2000, waited);
    if (line_busy(line_c)) fail("p3_cancel: snoop of C not answered");
    if (tb_rrb_probe_pkg::write_of(0, line_c) < 0) fail("p3_cancel: store to C never written");

    // The first drain of C and the drain cancelled by the loss of C
    first_d0 = 0;
    for (int k = 0; k < tb_rrb_probe_pkg::finished[0].size(); k++) begin
      tb_rrb_probe_pkg::tb_rrb_drain_t done;
      done = tb_rrb_probe_pkg::finished[0][k];
      if (done.line != line_c) continue;
      if (first_d0 == 0) first_d0 = done.d0_cycle;
      if (!done.ok && done.lost && done.ooo && cancelled_d0 == 0) cancelled_d0 = done.d0_cycle;
    end
    for (int k = 0; k < tb_rrb_probe_pkg::victim_log[0].size(); k++) begin
      longint gap;
      victims = {victims, $sformatf(" way %0d at %0d", tb_rrb_probe_pkg::victim_log[0][k].way,
                                    tb_rrb_probe_pkg::victim_log[0][k].cycle - start)};
      if (tb_rrb_probe_pkg::victim_log[0][k].way != way_c) continue;
      gap = tb_rrb_probe_pkg::victim_log[0][k].cycle - first_d0;
      if (magnitude(int'(gap)) < magnitude(int'(victim_gap))) victim_gap = gap;
    end
    if (cancelled_d0 != 0) begin
      for (int k = 0; k < tb_rrb_probe_pkg::snoops_m1[0].size(); k++)
        if (tb_rrb_probe_pkg::snoops_m1[0][k].line == line_c &&
            tb_rrb_probe_pkg::snoops_m1[0][k].cycle == cancelled_d0 + 1)
          met = 1'b1;
      for (int k = 0; k < tb_rrb_probe_pkg::parked[0].size(); k++)
        if (tb_rrb_probe_pkg::parked[0][k].line == line_c &&
            tb_rrb_probe_pkg::parked[0][k].cycle == cancelled_d0 + 1)
          parked_on_it = 1'b1;
      cancelled_d0 -= start;
    end
    if (first_d0 == 0) victim_gap = 1000;
    $display("tb: p3_cancel: C in way %0d, first drain of C in d0 at %0d, victims:%s", way_c,
             first_d0 - start, victims);

    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, drain);
    run_code("p3_cancel end");
    settle("p3_cancel");
  endtask

  // The fill's release is swept until an out-of-order drain of C is
  // cancelled by the eviction, then the SnpShared is swept around that
  // drain's d1. The snoop in m1 in that cycle must not park: it is answered
  // in the ordinary way, and the store to C is written after a new fill.
  task test_p3_cancel();
    int     fill_best;
    int     snoop_best;
    int     run;
    int     closest;
    longint cancelled_d0;
    longint victim_gap;
    bit     met;
    bit     parked_on_it;
    if (ncores != 2) begin
      fail("p3_cancel runs on two units");
      return;
    end
    rrb_setup();
    home.knobs.lat_max = home.knobs.lat_min;
    run       = 0;
    fill_best = TB_NONE;
    closest   = 1000;
    for (int fill_at = 40; fill_at < 100 && fill_best == TB_NONE; fill_at++) begin
      cancel_run(run++, fill_at, -1, cancelled_d0, victim_gap, met, parked_on_it);
      $display("tb: p3_cancel: fill at %0d: victim C %0d cycles after the drain's d0, cancelled %0d",
               fill_at, victim_gap, cancelled_d0);
      if (magnitude(int'(victim_gap)) < closest) closest = magnitude(int'(victim_gap));
      if (cancelled_d0 != 0) fill_best = fill_at;
    end
    if (fill_best == TB_NONE) begin
      fail($sformatf("p3_cancel not built: no drain of C cancelled by its eviction, nearest victim choice %0d cycles from the drain's d0",
                     closest));
      return;
    end

    snoop_best = TB_NONE;
    for (int snoop_at = fill_best - 20; snoop_at < fill_best + 20 && snoop_best == TB_NONE;
         snoop_at++) begin
      if (snoop_at < 0) continue;
      cancel_run(run++, fill_best, snoop_at, cancelled_d0, victim_gap, met, parked_on_it);
      $display("tb: p3_cancel: fill at %0d, snoop at %0d: cancelled %0d, snoop in its d1 %0d",
               fill_best, snoop_at, cancelled_d0, met);
      if (met) begin
        snoop_best = snoop_at;
        if (parked_on_it) fail("p3_cancel: snoop parked on a drain that failed its state check");
      end
    end
    if (snoop_best == TB_NONE)
      fail("p3_cancel not built: no snoop of C reached m1 in the d1 cycle of the cancelled drain");
    check_park_worst("p3_cancel");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // P-5: a snoop parks in the joining drain's d1
  // --------------------------------------------------------------------------

  // Unit 0 runs st C; st X; st D; ld T; st X (data from T) as in drain_join.
  // The first X store drains past C and makes X's entry; the second drains
  // past D once T's fill is let go at 100 and joins it. A SnpShared of X from
  // the home is sent at SNOOP_AT. C is let go at 300 and D at 350. The run
  // reports the joining drain's d0 and the park of the snoop, both from the
  // start, and checks the answer against the writes it depends on.
  task join_d1_run(int snoop_at, output longint join_d0, output longint parked_at);
    int       loc_c;
    int       loc_d;
    int       loc_x;
    int       loc_t;
    int       drain;
    tb_line_t line_c;
    tb_line_t line_d;
    tb_line_t line_x;
    tb_line_t line_t;
    tb_instr  instr;
    longint   start;
    longint   write_c;
    longint   write_d;
    longint   write_x;
    longint   answer;
    longint   bound_from;
    int       waited;
    int       seen;
    rrb_prog = new("drain_join_d1", ncores);
    loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
    loc_d    = line_in_set("D", 10, TB_PLACE_LOW);
    loc_x    = line_in_set("X", 21);
    loc_t    = line_in_set("T", 22);
    drain    = line_in_set("drain0", 3);
    rrb_prog.locs[loc_t].init = 64'h71;
    line_c   = line_of_loc(loc_c);
    line_d   = line_of_loc(loc_d);
    line_x   = line_of_loc(loc_x);
    line_t   = line_of_loc(loc_t);
    place(rrb_prog);
    rrb_prog.code[0].push_back(gen.load(30, loc_x, 1'b0));
    run_code("drain_join_d1 warm-up");

    home.hidden_reads[line_c] = 8'b01;
    home.hidden_reads[line_d] = 8'b01;
    home.held_reads[line_t]   = 8'b01;
    tb_rrb_probe_pkg::clear_logs(0);
    rrb_prog.code[0].push_back(store_to(loc_c));
    rrb_prog.code[0].push_back(store_to(loc_x));
    rrb_prog.code[0].push_back(store_to(loc_d));
    rrb_prog.code[0].push_back(gen.load(5, loc_t, 1'b0));
    instr         = store_to(loc_x);
    instr.src_reg = 5;
    rrb_prog.code[0].push_back(instr);

    answer = -1;
    start  = tb_rrb_probe_pkg::view[0].cycles;
    cores[0].load(rrb_prog, 0);
    for (int t = 0; t <= 350; t++) begin
      if (t == 100) home.held_reads.delete(line_t);
      if (t == snoop_at) home.recall(line_x, 1'b0);
      if (t == 300) home.release_hidden(line_c);
      if (t == 350) home.release_hidden(line_d);
      @(posedge vifs[0].clk);
    end
    wait_finished("drain_join_d1", TB_RRB_WAIT);
    wait_line_free(line_x, 2000, waited);
    if (line_busy(line_x)) fail("drain_join_d1: snoop of X not answered");

    // The joining drain: the second drain of X that made or joined an entry
    join_d0   = 0;
    parked_at = 0;
    seen      = 0;
    write_x   = -1;
    for (int k = 0; k < tb_rrb_probe_pkg::finished[0].size(); k++) begin
      tb_rrb_probe_pkg::tb_rrb_drain_t done;
      done = tb_rrb_probe_pkg::finished[0][k];
      if (done.line != line_x) continue;
      $display("tb: drain_join_d1: drain of X in d0 at %0d, out of order %0d, entry %0d, written %0d",
               done.d0_cycle - start, done.ooo, done.entry, done.ok);
      if (!done.ok) continue;
      seen++;
      if (seen == 2) begin
        write_x = done.write_cycle;
        if (done.entry) join_d0 = done.d0_cycle;
      end
    end
    for (int k = 0; k < tb_rrb_probe_pkg::parked[0].size(); k++) begin
      if (tb_rrb_probe_pkg::parked[0][k].line != line_x || parked_at != 0) continue;
      parked_at = tb_rrb_probe_pkg::parked[0][k].cycle;
      answer    = tb_rrb_probe_pkg::answer_of(0, tb_rrb_probe_pkg::parked[0][k].id, parked_at);
    end

    // A parked answer that holds the second X store follows C and D
    if (parked_at != 0) begin
      write_c    = tb_rrb_probe_pkg::write_of(0, line_c);
      write_d    = tb_rrb_probe_pkg::write_of(0, line_d);
      bound_from = write_c;
      if (write_x >= 0 && write_x < answer) bound_from = (write_d > write_c) ? write_d : write_c;
      if (answer < 0) begin
        fail("drain_join_d1: parked snoop of X has no response on RSP out");
      end else if (write_x >= 0 && write_x < answer && (write_d < 0 || write_d >= answer)) begin
        fail($sformatf("drain_join_d1: snoop of X answered at %0d with the second X store, D written at %0d",
                       answer - start, write_d - start));
      end else if (answer - bound_from > GRF_PARK_ANSWER_BOUND) begin
        fail($sformatf("drain_join_d1: snoop of X answered %0d cycles after its last older store",
                       answer - bound_from));
      end
    end
    if (join_d0 != 0) join_d0 -= start;
    if (parked_at != 0) parked_at -= start;

    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, drain);
    run_code("drain_join_d1 end");
    settle("drain_join_d1");
  endtask

  // The SnpShared is swept one cycle at a time across the joining drain.
  // Drains take every other slot of the store pipe and the runs alternate
  // between the two phases, so each snoop time is run twice. The case is
  // reached when the snoop parks in the cycle after the drain's d0, which
  // is its d1.
  task test_drain_join_d1();
    int     reached;
    int     closest;
    int     first;
    int     last;
    longint join_d0;
    longint parked_at;
    rrb_setup();
    home.knobs.lat_max = home.knobs.lat_min;
    reached = 0;
    closest = 1000;
    if (!$value$plusargs("snoop_from=%d", first)) first = 105;
    if (!$value$plusargs("snoop_to=%d", last)) last = 125;
    for (int step = 2 * first; step < 2 * last; step++) begin
      int snoop_at;
      snoop_at = step / 2;
      join_d1_run(snoop_at, join_d0, parked_at);
      $display("tb: drain_join_d1: snoop at %0d: joining drain in d0 at %0d, park at %0d",
               snoop_at, join_d0, parked_at);
      if (join_d0 != 0 && parked_at != 0) begin
        if (parked_at >= join_d0 && parked_at - join_d0 < closest) closest = int'(parked_at - join_d0);
        if (parked_at == join_d0 + 1) reached++;
      end
    end
    $display("FIGURE drain_join_d1_parks_in_d1 %0d", reached);
    $display("FIGURE drain_join_d1_nearest_park %0d", closest);
    if (reached == 0)
      fail($sformatf("drain_join_d1 not built: no snoop parked in the joining drain's d1, nearest %0d cycles after its d0",
                     closest));
    check_park_worst("drain_join_d1");
    report_counters();
  endtask

endclass
