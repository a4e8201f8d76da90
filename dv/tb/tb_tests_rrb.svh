// ============================================================================
// tb_tests_rrb.svh
// Directed reorder-buffer cases at the top level
// ============================================================================

localparam longint unsigned TB_RRB_PAGE_BASE = 64'h0900_0000;  // above every random page
localparam longint unsigned TB_RRB_LOW_BASE  = 64'h40;  // below every random page
localparam int              TB_RRB_WAIT      = 20000;

typedef enum int {
  TB_PLACE_RANDOM,
  TB_PLACE_HIGH,
  TB_PLACE_LOW
} tb_place_e;

class tb_tests_rrb_base extends tb_env;

  longint unsigned next_rrb_page;
  longint unsigned next_low_page;
  tb_program       rrb_prog;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
    next_rrb_page = TB_RRB_PAGE_BASE;
    next_low_page = TB_RRB_LOW_BASE;
  endfunction

  // --------------------------------------------------------------------------
  // Placement
  // --------------------------------------------------------------------------

  // A fresh virtual page on the next physical page of an ascending run, so
  // that lines placed in call order have ascending block addresses.
  function longint unsigned ascending_page();
    longint unsigned va;
    va = dtlb.fresh_page();
    while (dtlb.taken.exists(next_rrb_page)) next_rrb_page++;
    dtlb.page_of[va/TB_PAGE_BYTES] = next_rrb_page;
    dtlb.taken[next_rrb_page]      = 1'b1;
    next_rrb_page++;
    return va;
  endfunction

  // A fresh virtual page below every randomly placed page, so that its lines
  // are smaller than every line of a random page
  function longint unsigned low_page();
    longint unsigned va;
    va = dtlb.fresh_page();
    while (dtlb.taken.exists(next_low_page)) next_low_page++;
    dtlb.page_of[va/TB_PAGE_BYTES] = next_low_page;
    dtlb.taken[next_low_page]      = 1'b1;
    next_low_page++;
    return va;
  endfunction

  // One dword location in set SET of a fresh page
  function int line_in_set(string name, int set, tb_place_e placement = TB_PLACE_RANDOM);
    longint unsigned page;
    case (placement)
      TB_PLACE_HIGH: page = ascending_page();
      TB_PLACE_LOW:  page = low_page();
      default:       page = dtlb.fresh_page();
    endcase
    return gen.add(rrb_prog, name, GRF_SIZE_D, page + 64 * set);
  endfunction

  function tb_line_t line_of_loc(int loc);
    bit [43:0] pa;
    pa = dtlb.translate(rrb_prog.locs[loc].va);
    return pa[43:6];
  endfunction

  function tb_instr store_to(int loc);
    return gen.store(loc, gen.unique_value(rrb_prog.locs[loc]));
  endfunction

  // Deterministic core and home for the directed cases
  task quiet_models();
    foreach (cores[c]) begin
      cores[c].knobs.alloc_stop      = 0;
      cores[c].knobs.issue_delay_max = 0;
      cores[c].knobs.issue_skip      = 0;
      cores[c].knobs.retire_stop     = 0;
      cores[c].knobs.flush_rate      = 0;
    end
    home.knobs.lat_min       = 2;
    home.knobs.lat_max       = 4;
    home.knobs.beat_gap_max  = 0;
    home.knobs.grant_s_alone = 0;
    home.knobs.recall_rate   = 0;
  endtask

  // Every unit in TSO with the RRB, prefetcher off so that no fill lands in
  // the sets under test
  task rrb_setup();
    quiet_models();
    foreach (apbs[c]) apbs[c].write(GRF_REG_ENABLE, 32'hE);
    set_mode_all(GRF_MODE_TSO_RRB);
  endtask

  task run_code(string what, longint limit = TB_RRB_WAIT);
    start_program(rrb_prog, 0);
    wait_finished(what, limit);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
  endtask

  // Way of a line in one unit, from the hit of a second load
  task way_of(int core, int loc, output int way);
    longint hits;
    rrb_prog.code[core].push_back(gen.load(30, loc, 1'b0));
    run_code("way probe");
    hits = tb_rrb_probe_pkg::view[core].hits;
    rrb_prog.code[core].push_back(gen.load(30, loc, 1'b0));
    run_code("way probe");
    way = tb_rrb_probe_pkg::view[core].hit_way;
    if (tb_rrb_probe_pkg::view[core].hits == hits) begin
      fail($sformatf("unit %0d: no load hit seen on %s", core, rrb_prog.locs[loc].name));
      way = TB_NONE;
    end
  endtask

  // Loads that leave way FIRST least recently used in its set, assuming a
  // tree PLRU: its partner, then the other pair of its half, then the other
  // half. This order also leaves it least recently used under true LRU.
  function void plru_touches(int core, int first, int way_loc[8], int start_reg, int after_reg);
    int order[$];
    int previous;
    order.push_back(first ^ 1);
    order.push_back((first ^ 2) & ~1);
    order.push_back((first ^ 2) | 1);
    for (int k = 0; k < 4; k++) order.push_back(((first ^ 4) & 4) | k);
    previous = after_reg;
    foreach (order[i]) begin
      tb_instr instr;
      instr      = gen.load(start_reg + i, way_loc[order[i]], 1'b0);
      instr.areg = previous;
      rrb_prog.code[core].push_back(instr);
      previous = start_reg + i;
    end
  endfunction

  function void add_end(int core, int drain_loc);
    rrb_prog.code[core].push_back(gen.fence(4'b0011, 4'b0011));
    rrb_prog.code[core].push_back(gen.load(31, drain_loc, 1'b0));
  endfunction

  // --------------------------------------------------------------------------
  // Observation
  // --------------------------------------------------------------------------

  // Events of tb_rrb_probe, which watches unit-to-unit signals of the
  // microarchitecture's section 4 inside each grf_top
  function longint probe(int core, string what);
    case (what)
      "hits":           return tb_rrb_probe_pkg::view[core].hits;
      "entries":        return tb_rrb_probe_pkg::view[core].entries;
      "load_entries":   return tb_rrb_probe_pkg::view[core].load_entries;
      "snoop_parks":    return tb_rrb_probe_pkg::view[core].snoop_parks;
      "repl_parks":     return tb_rrb_probe_pkg::view[core].repl_parks;
      "repl_withdraws": return tb_rrb_probe_pkg::view[core].repl_withdraws;
      "victims":        return tb_rrb_probe_pkg::view[core].victims;
      "victim_drops":   return tb_rrb_probe_pkg::view[core].victim_drops;
      "ooo_drains":     return tb_rrb_probe_pkg::view[core].ooo_drains;
      "boundaries":     return tb_rrb_probe_pkg::view[core].boundaries;
      "flush_clamps":   return tb_rrb_probe_pkg::view[core].flush_clamps;
      "full_cycles":    return tb_rrb_probe_pkg::view[core].full_cycles;
      "group_full":     return tb_rrb_probe_pkg::view[core].group_full_cycles;
      default: begin
        fail($sformatf("no probe event %s", what));
        return 0;
      end
    endcase
  endfunction

  // Waits until an event count reaches TARGET; a time-out fails the test.
  task wait_probe(int core, string what, longint target, string why, output bit ok);
    longint start;
    start = cycle;
    ok    = 1'b1;
    while (probe(core, what) < target) begin
      @(posedge vifs[0].clk);
      if (cycle - start > TB_RRB_WAIT) begin
        fail($sformatf(
             "%s: unit %0d %s at %0d after %0d cycles, expected %0d",
             why,
             core,
             what,
             probe(core, what),
             TB_RRB_WAIT,
             target
             ));
        ok = 1'b0;
        return;
      end
    end
  endtask

  // A snoop or read of the line is still open at the home
  function bit line_busy(tb_line_t line);
    return home.lines.exists(line) && home.lines[line].active != null;
  endfunction

  task wait_line_free(tb_line_t line, int limit, output int waited);
    longint start;
    start = cycle;
    while (line_busy(line) && cycle - start < limit) @(posedge vifs[0].clk);
    waited = int'(cycle - start);
  endtask

  // The uop of a core at program counter PC, or null
  function tb_uop uop_at(int core, int pc);
    foreach (cores[core].rob[i]) if (cores[core].rob[i].pc == pc) return cores[core].rob[i];
    return null;
  endfunction

  function tb_instr checked_load(int rd, int loc, longint unsigned expected);
    tb_instr instr;
    instr                = gen.load(rd, loc, 1'b0);
    instr.check          = 1'b1;
    instr.expected_value = expected;
    return instr;
  endfunction

  static function int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  task check_park_worst(string what);
    longint unsigned worst;
    counter_max(GRF_EV_PARK_WORST, worst);
    $display("FIGURE park_worst_%s %0d", what, worst);
    if (worst > GRF_PARK_ANSWER_BOUND)
      fail($sformatf("%s: PARK_WORST %0d above %0d", what, worst, GRF_PARK_ANSWER_BOUND));
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  virtual task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "dr19":          test_dr19();
      "snp_load":      test_snp_load();
      "pin7":          test_pin7(1'b0);
      "dr5_pin7":      test_pin7(1'b1);
      "rrb_full":      test_rrb_full();
      "group_full":    test_group_full();
      "atomic_parked": test_atomic_parked();
      "flush_parked":  test_flush_parked();
      "mode_change":   test_mode_change();
      "sb_fences_full": test_sb_fences_full();
      "snoop_drain":   test_snoop_drain();
      "released_drain": test_released_drain();
      "load_past_store": test_load_past_store();
      "drain_join":    test_drain_join();
      default:  known = 1'b0;
    endcase
  endtask

  // --------------------------------------------------------------------------
  // DR-19: two units, each with a fill parked behind the other's store
  // --------------------------------------------------------------------------

  // Unit 0 stores to C, which misses, and to X (X > C), which drains past it
  // and pins the PLRU way of set S. A load of B (set S) then misses. Unit 1
  // mirrors it with B and C swapped and X' (X' > B) in C's set. The home
  // gives B to unit 0 and C to unit 1 first, so each store's read waits for
  // the other unit's CompAck. Each fill's victim is the pinned way, so it
  // parks; it must be withdrawn within GRF_REPL_PARK_LIMIT cycles and the
  // CompAck sent within GRF_COMPACK_BOUND credit cycles.
  task test_dr19();
    int       set_of     [2];
    int       loc_b;
    int       loc_c;
    int       loc_x      [2];
    int       trigger    [2];
    int       drain      [2];
    int       fillers    [2] [7];
    int       way_loc    [2] [8];
    int       way_x      [2];
    int       store_line [2];
    int       miss_line  [2];
    tb_line_t line_x     [2];
    tb_line_t line_b;
    tb_line_t line_c;
    longint   start;
    longint   base       [2];
    bit       built;

    if (ncores != 2) begin
      fail("dr19 runs on two units");
      return;
    end
    rrb_setup();
    rrb_prog = new("dr19", ncores);
    set_of   = '{21, 42};

    // B < C < X < X' by physical page
    loc_b     = line_in_set("B", set_of[0], TB_PLACE_HIGH);
    loc_c     = line_in_set("C", set_of[1], TB_PLACE_HIGH);
    loc_x[0]  = line_in_set("X", set_of[0], TB_PLACE_HIGH);
    loc_x[1]  = line_in_set("X1", set_of[1], TB_PLACE_HIGH);
    line_b    = line_of_loc(loc_b);
    line_c    = line_of_loc(loc_c);
    line_x[0] = line_of_loc(loc_x[0]);
    line_x[1] = line_of_loc(loc_x[1]);
    for (int c = 0; c < 2; c++) begin
      trigger[c] = line_in_set($sformatf("trigger%0d", c), 5 + c);
      drain[c]   = line_in_set($sformatf("drain%0d", c), 7 + c);
      for (int k = 0; k < 7; k++)
        fillers[c][k] = line_in_set($sformatf("fill%0d_%0d", c, k), set_of[c]);
    end
    store_line = '{loc_c, loc_b};
    miss_line  = '{loc_b, loc_c};
    place(rrb_prog);

    // Fill each unit's set: X or X' first, then seven others, ways noted
    for (int c = 0; c < 2; c++) begin
      bit seen[8];
      way_of(c, loc_x[c], way_x[c]);
      if (way_x[c] == TB_NONE) return;
      way_loc[c][way_x[c]] = loc_x[c];
      seen[way_x[c]]       = 1'b1;
      for (int k = 0; k < 7; k++) begin
        int way;
        way_of(c, fillers[c][k], way);
        if (way == TB_NONE) return;
        if (seen[way]) begin
          fail($sformatf("unit %0d: set %0d way %0d filled twice", c, set_of[c], way));
          return;
        end
        seen[way]       = 1'b1;
        way_loc[c][way] = fillers[c][k];
      end
    end

    // The home hides each store's read until the other unit's load holds
    // the line, and holds those loads' fills and the touch triggers.
    home.hidden_reads[line_c]                = 8'b01;
    home.hidden_reads[line_b]                = 8'b10;
    home.held_reads[line_b]                  = 8'b01;
    home.held_reads[line_c]                  = 8'b10;
    home.held_reads[line_of_loc(trigger[0])] = 8'b01;
    home.held_reads[line_of_loc(trigger[1])] = 8'b10;
    for (int c = 0; c < 2; c++) begin
      rrb_prog.code[c].push_back(store_to(store_line[c]));
      rrb_prog.code[c].push_back(store_to(loc_x[c]));
      rrb_prog.code[c].push_back(gen.load(1, miss_line[c], 1'b0));
      rrb_prog.code[c].push_back(gen.load(2, trigger[c], 1'b0));
      plru_touches(c, way_x[c], way_loc[c], 3, 2);
      add_end(c, drain[c]);
      base[c] = tb_rrb_probe_pkg::view[c].entries;
    end
    start = cycle;
    start_program(rrb_prog, 0);

    // Both entries made and both loads' reads in the directory
    built = 1'b0;
    while (cycle - start < TB_RRB_WAIT) begin
      @(posedge vifs[0].clk);
      if (tb_rrb_probe_pkg::view[0].entries > base[0] &&
          tb_rrb_probe_pkg::view[1].entries > base[1] &&
          home.active_reader(line_b) == 0 && home.active_reader(line_c) == 1) begin
        built = 1'b1;
        break;
      end
    end
    if (!built) begin
      fail($sformatf(
           "dr19 not built: entries %0d %0d, B read by %0d, C read by %0d",
           tb_rrb_probe_pkg::view[0].entries - base[0],
           tb_rrb_probe_pkg::view[1].entries - base[1],
           home.active_reader(line_b),
           home.active_reader(line_c)
           ));
      return;
    end
    for (int c = 0; c < 2; c++) begin
      if (tb_rrb_probe_pkg::view[c].entry_line != line_x[c] ||
          tb_rrb_probe_pkg::view[c].entry_way != way_x[c])
        fail($sformatf(
             "unit %0d: entry made for line %h way %0d, expected %h way %0d",
             c,
             tb_rrb_probe_pkg::view[c].entry_line,
             tb_rrb_probe_pkg::view[c].entry_way,
             line_x[c],
             way_x[c]
             ));
    end
    $display("tb: dr19 entries made at cycle %0d", cycle);

    // Each store's read queues behind the other unit's load, then the
    // touches run and the loads' fills are let go.
    home.release_hidden(line_c);
    home.release_hidden(line_b);
    for (int c = 0; c < 2; c++) begin
      base[c] = tb_rrb_probe_pkg::view[c].hits;
      home.held_reads.delete(line_of_loc(trigger[c]));
    end
    start = cycle;
    while ((tb_rrb_probe_pkg::view[0].hits < base[0] + 7 ||
            tb_rrb_probe_pkg::view[1].hits < base[1] + 7) && cycle - start < TB_RRB_WAIT)
      @(posedge vifs[0].clk);
    wait_cycles(20);
    for (int c = 0; c < 2; c++) base[c] = tb_rrb_probe_pkg::view[c].repl_parks;
    home.held_reads.delete(line_b);
    home.held_reads.delete(line_c);
    $display("tb: dr19 fills released at cycle %0d", cycle);

    // Both fills must park; the parking shows on coh_repl_park_valid.
    wait_cycles(GRF_REPL_PARK_LIMIT);
    for (int c = 0; c < 2; c++) begin
      $display("tb: dr19 unit %0d at cycle %0d: replacements parked %0d, withdrawn %0d", c,
               cycle, tb_rrb_probe_pkg::view[c].repl_parks - base[c],
               tb_rrb_probe_pkg::view[c].repl_withdraws);
      if (tb_rrb_probe_pkg::view[c].repl_parks == base[c])
        fail($sformatf("dr19 not built: unit %0d parked no replacement", c));
    end
    wait_finished("dr19", 4 * TB_RRB_WAIT);
    settle("dr19");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // SnpShared against an entry that holds only loads
  // --------------------------------------------------------------------------

  // A load behind FENCE RW,RW completes past an older store to C, whose read
  // the home keeps back, and makes a load entry for Y. A SnpShared of Y is
  // answered at once and parks nothing; a SnpUnique of Y then parks until
  // the store to C is written.
  task test_snp_load();
    int              loc_c;
    int              loc_y;
    int              drain;
    tb_line_t        line_c;
    tb_line_t        line_y;
    longint unsigned parked [2];
    longint          parks;
    int              waited;
    bit              ok;
    rrb_setup();
    rrb_prog = new("snp_load", ncores);
    loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
    loc_y    = line_in_set("Y", 21);
    drain    = line_in_set("drain0", 3);
    rrb_prog.locs[loc_y].init = 64'h5A5A_0001;
    line_c   = line_of_loc(loc_c);
    line_y   = line_of_loc(loc_y);
    place(rrb_prog);

    rrb_prog.code[0].push_back(gen.load(30, loc_y, 1'b0));
    run_code("snp_load warm-up");

    home.hidden_reads[line_c] = 8'b01;
    rrb_prog.code[0].push_back(store_to(loc_c));
    rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
    rrb_prog.code[0].push_back(checked_load(1, loc_y, 64'h5A5A_0001));
    add_end(0, drain);
    start_program(rrb_prog, 0);
    wait_probe(0, "load_entries", probe(0, "load_entries") + 1, "load entry for Y", ok);
    if (!ok) return;

    // SnpShared: answered while the store to C is still incomplete
    read_counter(0, GRF_EV_PARKED, parked[0]);
    parks = probe(0, "snoop_parks");
    home.recall(line_y, 1'b0);
    wait_line_free(line_y, 2000, waited);
    $display("tb: snp_load SnpShared answered after %0d cycles", waited);
    if (line_busy(line_y)) fail("SnpShared of a line with a load entry not answered");
    read_counter(0, GRF_EV_PARKED, parked[1]);
    if (parked[1] != parked[0])
      fail($sformatf("PARKED went from %0d to %0d on a SnpShared of a load entry", parked[0],
                     parked[1]));
    if (probe(0, "snoop_parks") != parks) fail("SnpShared of a load entry parked");

    // SnpUnique: parks until C is written
    home.recall(line_y, 1'b1);
    wait_probe(0, "snoop_parks", parks + 1, "SnpUnique of a load entry", ok);
    wait_cycles(300);
    if (!line_busy(line_y)) fail("SnpUnique of a load entry answered before the older store");
    home.release_hidden(line_c);
    wait_finished("snp_load", TB_RRB_WAIT);
    wait_line_free(line_y, 2000, waited);
    if (line_busy(line_y)) fail("parked SnpUnique not answered after the store to C");
    settle("snp_load");
    check_park_worst("snp_load");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Seven ways of a set pinned
  // --------------------------------------------------------------------------

  // Stores to X1..X7 drain past a store to C, whose read the home keeps
  // back, and pin seven ways of set S; the store to X8 (the eighth way)
  // waits. After every full release group a store to a line of another set
  // follows, which becomes the group's boundary, so that the pins reach
  // seven with groups of any size. A load miss M in S then takes the free way without parking, and a
  // prefetch into S whose PLRU victim is pinned is dropped. With MERGE, a
  // second load miss in S is followed by a store to the same line that
  // merges into its MSHR; that fill parks behind a pinned way and must be
  // withdrawn before the CompAck bound.
  task test_pin7(bit merge);
    int       set_s;
    int       loc_c;
    int       loc_x   [8];
    int       loc_b   [8];
    int       loc_m;
    int       loc_m2;
    int       train   [6];
    int       drain;
    int       way_loc [8];
    int       way_x   [8];
    int       free_way;
    tb_line_t line_c;
    tb_line_t line_pf;
    longint   base;
    longint   victims;
    longint   drops;
    longint   parks;
    longint   start;
    bit       seen    [8];
    bit       ok;
    longint unsigned pf_va;

    rrb_setup();
    rrb_prog = new(merge ? "dr5_pin7" : "pin7", ncores);
    set_s    = 21;
    loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
    for (int k = 0; k < 8; k++) begin
      loc_x[k] = line_in_set($sformatf("X%0d", k + 1), set_s, TB_PLACE_HIGH);
      loc_b[k] = TB_NONE;
      if ((k + 1) % GRF_RRB_GROUP == 0 && k + 1 < GRF_MAX_PINNED)
        loc_b[k] = line_in_set($sformatf("B%0d", k + 1), 40 + k, TB_PLACE_HIGH);
    end
    loc_m  = line_in_set("M", set_s);
    loc_m2 = line_in_set("M2", set_s);
    pf_va  = dtlb.fresh_page();
    for (int k = 0; k < 6; k++)
      train[k] = gen.add(rrb_prog, $sformatf("T%0d", k), GRF_SIZE_D, pf_va + 64 * (set_s - 6 + k));
    drain   = line_in_set("drain0", 3);
    line_c  = line_of_loc(loc_c);
    line_pf = tb_line_t'(dtlb.translate(pf_va + 64 * set_s) >> 6);
    rrb_prog.locs[loc_m].init = 64'h4D00_0001;
    place(rrb_prog);

    // Set S full, in E, ways noted
    foreach (loc_x[k]) begin
      way_of(0, loc_x[k], way_x[k]);
      if (way_x[k] == TB_NONE) return;
      if (seen[way_x[k]]) begin
        fail($sformatf("set %0d way %0d filled twice", set_s, way_x[k]));
        return;
      end
      seen[way_x[k]]     = 1'b1;
      way_loc[way_x[k]]  = loc_x[k];
    end

    foreach (loc_b[k]) if (loc_b[k] != TB_NONE) rrb_prog.code[0].push_back(gen.load(30, loc_b[k], 1'b0));
    run_code("pin7 boundary lines");

    // Seven pins; the eighth store waits
    home.hidden_reads[line_c] = 8'b01;
    base = probe(0, "entries");
    rrb_prog.code[0].push_back(store_to(loc_c));
    for (int k = 0; k < (merge ? 7 : 8); k++) begin
      rrb_prog.code[0].push_back(store_to(loc_x[k]));
      if (loc_b[k] != TB_NONE) rrb_prog.code[0].push_back(store_to(loc_b[k]));
    end
    run_code("pin7 stores");
    wait_probe(0, "entries", base + GRF_MAX_PINNED, "seven pins", ok);
    if (!ok) return;
    wait_cycles(300);
    if (probe(0, "entries") != base + GRF_MAX_PINNED)
      fail($sformatf("%0d entries made in set %0d, at most %0d may pin it",
                     probe(0, "entries") - base, set_s, GRF_MAX_PINNED));

    // The store that found seven ways pinned keeps the free way
    free_way = TB_NONE;
    foreach (loc_x[k]) begin
      bit pinned;
      pinned = 1'b0;
      for (int i = 0; i < tb_rrb_probe_pkg::entry_lines[0].size(); i++)
        pinned |= tb_rrb_probe_pkg::entry_lines[0][i] == line_of_loc(loc_x[k]);
      if (!pinned) begin
        if (free_way != TB_NONE) fail("two ways of the set left unpinned");
        free_way = way_x[k];
      end
    end
    if (free_way == TB_NONE) begin
      fail("every way of the set pinned");
      return;
    end

    if (merge) begin
      test_dr5_merge(loc_m2, way_loc[free_way], line_c, drain);
      return;
    end

    // A fill into S takes the free way: the touches leave it least recently used
    victims = probe(0, "victims");
    parks   = probe(0, "repl_parks");
    rrb_prog.code[0].push_back(gen.load(2, drain, 1'b0));
    plru_touches(0, free_way, way_loc, 3, 2);
    begin
      tb_instr instr;
      instr      = checked_load(12, loc_m, 64'h4D00_0001);
      instr.areg = 9;
      rrb_prog.code[0].push_back(instr);
    end
    run_code("pin7 fill");
    if (probe(0, "victims") == victims) fail("no victim chosen for the fill of M");
    else if (tb_rrb_probe_pkg::view[0].victim_way != free_way)
      fail($sformatf("fill of M took way %0d, the free way is %0d",
                     tb_rrb_probe_pkg::view[0].victim_way, free_way));
    if (probe(0, "repl_parks") != parks) fail("fill of M parked with a free way in the set");

    // A prefetch into S finds a pinned PLRU way and is dropped
    drops = probe(0, "victim_drops");
    apbs[0].write(GRF_REG_ENABLE, 32'hF);
    for (int k = 0; k < 6; k++) begin
      tb_instr instr;
      instr = gen.load(20 + k, train[k], 1'b0);
      if (k > 0) instr.areg = 19 + k;
      rrb_prog.code[0].push_back(instr);
    end
    run_code("pin7 prefetch training");
    start = cycle;
    while (!home.lines.exists(line_pf) && cycle - start < 500) @(posedge vifs[0].clk);
    wait_cycles(100);
    apbs[0].write(GRF_REG_ENABLE, 32'hE);
    if (!home.lines.exists(line_pf)) begin
      fail($sformatf("no prefetch of line %h in set %0d after a stride of loads", line_pf, set_s));
    end else if (probe(0, "victim_drops") == drops) begin
      fail("prefetch into a set whose PLRU way is pinned was not dropped");
    end

    home.release_hidden(line_c);
    wait_finished("pin7", TB_RRB_WAIT);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, drain);
    run_code("pin7 end");
    settle("pin7");
    report_counters();
  endtask

  // DR-5: with seven ways pinned and the free way just used, a load misses on
  // M2 and a younger store to M2 merges into its MSHR before the fill. The
  // fill's PLRU victim is pinned, so it parks; the parking must end within
  // GRF_REPL_PARK_LIMIT cycles although C stays outstanding.
  task test_dr5_merge(int loc_m2, int loc_free, tb_line_t line_c, int drain);
    tb_line_t line_m2;
    longint   parks;
    longint   withdraws;
    bit       ok;
    line_m2 = line_of_loc(loc_m2);
    parks   = probe(0, "repl_parks");
    withdraws = probe(0, "repl_withdraws");
    home.held_reads[line_m2] = 8'b01;
    rrb_prog.code[0].push_back(gen.load(12, loc_free, 1'b0));
    begin
      tb_instr instr;
      instr      = gen.load(13, loc_m2, 1'b0);
      instr.areg = 12;
      rrb_prog.code[0].push_back(instr);
    end
    rrb_prog.code[0].push_back(store_to(loc_m2));
    start_program(rrb_prog, 0);
    wait_cycles(200);
    home.held_reads.delete(line_m2);
    wait_probe(0, "repl_parks", parks + 1, "dr5 not built: fill of M2 parked", ok);
    wait_cycles(4 * GRF_COMPACK_BOUND);
    $display("tb: dr5_pin7 fill of M2: parked %0d, withdrawn %0d", probe(0, "repl_parks") - parks,
             probe(0, "repl_withdraws") - withdraws);
    if (line_busy(line_m2)) fail("fill of M2 still waits for its CompAck with C outstanding");
    home.release_hidden(line_c);
    wait_finished("dr5_pin7", TB_RRB_WAIT);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, drain);
    run_code("dr5_pin7 end");
    settle("dr5_pin7");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Full reorder buffer and full release group
  // --------------------------------------------------------------------------

  // Stores to X1..Xn, each in its own set and owned, follow a store to C
  // whose read the home keeps back; then a fence and loads of Y1..Ym. The
  // lines ascend in program order, so that each may complete past every
  // older store, and a store that closes a release group as its boundary
  // leaves the next group open. The first ENTRIES of these make entries. The stores left drain only in
  // order and the last load, which would make an entry, waits until C is
  // written; every load then returns its location's value.
  task held_behind_c(string name, int stores, int loads, int entries, output bit ok);
    int       loc_c;
    int       loc_x   [$];
    int       loc_y   [$];
    int       drain;
    tb_line_t line_c;
    longint   base    [3];
    tb_uop    last_load;
    int       last_pc;
    longint   made;
    longint   start;
    int       trigger;
    int       first_pc;
    ok = 1'b0;
    rrb_setup();
    rrb_prog = new(name, ncores);
    loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
    for (int k = 0; k < stores; k++)
      loc_x.push_back(line_in_set($sformatf("X%0d", k + 1), 10 + k, TB_PLACE_HIGH));
    trigger = line_in_set("T", 5, TB_PLACE_HIGH);
    for (int k = 0; k < loads; k++) begin
      loc_y.push_back(line_in_set($sformatf("Y%0d", k + 1), 40 + k, TB_PLACE_HIGH));
      rrb_prog.locs[loc_y[k]].init = 64'h7900_0001 + k;
    end
    drain  = line_in_set("drain0", 3);
    line_c = line_of_loc(loc_c);
    place(rrb_prog);

    foreach (loc_x[k]) rrb_prog.code[0].push_back(gen.load(30, loc_x[k], 1'b0));
    foreach (loc_y[k]) rrb_prog.code[0].push_back(gen.load(30, loc_y[k], 1'b0));
    run_code({name, " warm-up"});

    // The loads of Y wait for the load of T, whose fill is held until the
    // drains have made their entries; then T and every Y would make one.
    home.hidden_reads[line_c] = 8'b01;
    home.held_reads[line_of_loc(trigger)] = 8'b01;
    base[0] = probe(0, "entries");
    base[1] = probe(0, "load_entries");
    base[2] = probe(0, "ooo_drains");
    rrb_prog.code[0].push_back(store_to(loc_c));
    foreach (loc_x[k]) rrb_prog.code[0].push_back(store_to(loc_x[k]));
    rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
    rrb_prog.code[0].push_back(gen.load(20, trigger, 1'b0));
    first_pc = rrb_prog.code[0].size() - 1;
    foreach (loc_y[k]) begin
      tb_instr instr;
      last_pc    = rrb_prog.code[0].size();
      instr      = checked_load(1 + k, loc_y[k], 64'h7900_0001 + k);
      instr.areg = 20;
      rrb_prog.code[0].push_back(instr);
    end
    add_end(0, drain);
    start_program(rrb_prog, 0);
    wait_cycles(400);
    home.held_reads.delete(line_of_loc(trigger));
    start = cycle;
    do begin
      @(posedge vifs[0].clk);
      made = probe(0, "entries") - base[0] + probe(0, "load_entries") - base[1];
    end while (made < entries && cycle - start < TB_RRB_WAIT);
    wait_cycles(400);
    made = probe(0, "entries") - base[0] + probe(0, "load_entries") - base[1];
    $display("tb: %s at cycle %0d: %0d entries by drains, %0d by loads, %0d drains past C", name,
             cycle, probe(0, "entries") - base[0], probe(0, "load_entries") - base[1],
             probe(0, "ooo_drains") - base[2]);
    if (made != entries) begin
      fail($sformatf("%s: %0d entries made, expected %0d", name, made, entries));
      return;
    end
    if (probe(0, "ooo_drains") - base[2] >= stores)
      fail($sformatf("%s: every store drained past the store to C", name));
    last_load = uop_at(0, (probe(0, "entries") - base[0] >= entries) ? first_pc : last_pc);
    if (last_load == null || last_load.done)
      fail($sformatf("%s: the last fenced load completed with no entry to make", name));
    ok = 1'b1;
    home.release_hidden(line_c);
  endtask

  task test_rrb_full();
    bit              ok;
    longint unsigned full;
    apbs[0].write(GRF_REG_CNT_CTRL, 32'h3);
    held_behind_c("rrb_full",
                  GRF_RRB_ENTRIES + (GRF_RRB_ENTRIES + GRF_RRB_GROUP - 1) / GRF_RRB_GROUP, 3,
                  GRF_RRB_ENTRIES, ok);
    if (!ok) return;
    if (probe(0, "full_cycles") == 0) fail("rrb_full never seen high with every entry made");
    read_counter(0, GRF_EV_RRB_FULL, full);
    $display("tb: rrb_full RRB_FULL %0d cycles", full);
    if (full == 0) fail("RRB_FULL counter still 0 with operations waiting for an entry");
    wait_finished("rrb_full", TB_RRB_WAIT);
    settle("rrb_full");
    report_counters();
  endtask

  // The store after a full group becomes its boundary and opens the next
  // group, which the fenced loads fill; the last fenced load waits.
  task test_group_full();
    bit     ok;
    longint boundaries;
    boundaries = probe(0, "boundaries");
    held_behind_c("group_full", GRF_RRB_GROUP + 1, GRF_RRB_GROUP, 2 * GRF_RRB_GROUP, ok);
    if (!ok) return;
    if (probe(0, "group_full") == 0) fail("rrb_group_full never seen high");
    if (probe(0, "boundaries") == boundaries) fail("no release-group boundary made (sb_boundary_valid)");
    wait_finished("group_full", TB_RRB_WAIT);
    $display("tb: group_full: %0d release-group boundaries seen (sb_boundary_valid)",
             probe(0, "boundaries") - boundaries);
    settle("group_full");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // AMO and LR/SC on a line that holds a parked request
  // --------------------------------------------------------------------------

  // Unit 0 makes an entry for X behind a store to C; unit 1 stores to X, and
  // the SnpUnique parks. Unit 0 then runs an AMO (first round) or LR and SC
  // (second round) on X. Neither may perform before the parked snoop is
  // answered, and that needs C written.
  task test_atomic_parked();
    int       loc_c   [2];
    int       loc_x   [2];
    int       drain   [2];
    tb_line_t line_c;
    tb_line_t line_x;
    longint   parks;
    longint   start;
    bit       ok;
    if (ncores != 2) begin
      fail("atomic_parked runs on two units");
      return;
    end
    rrb_setup();
    rrb_prog = new("atomic_parked", ncores);
    for (int r = 0; r < 2; r++) begin
      loc_c[r] = line_in_set($sformatf("C%0d", r), 9 + r, TB_PLACE_LOW);
      loc_x[r] = line_in_set($sformatf("X%0d", r), 21 + r);
      drain[r] = line_in_set($sformatf("drain%0d", r), 3 + r);
    end
    place(rrb_prog);

    for (int r = 0; r < 2; r++) begin
      int atomic_pc;
      line_c = line_of_loc(loc_c[r]);
      line_x = line_of_loc(loc_x[r]);
      rrb_prog.code[0].push_back(gen.load(30, loc_x[r], 1'b0));
      run_code("atomic_parked warm-up");

      home.hidden_reads[line_c] = 8'b01;
      start = probe(0, "entries");
      rrb_prog.code[0].push_back(store_to(loc_c[r]));
      rrb_prog.code[0].push_back(store_to(loc_x[r]));
      run_code("atomic_parked stores");
      wait_probe(0, "entries", start + 1, "entry for X", ok);
      if (!ok) return;

      parks = probe(0, "snoop_parks");
      rrb_prog.code[1].push_back(store_to(loc_x[r]));
      start_program(rrb_prog, 0);
      wait_probe(0, "snoop_parks", parks + 1, "SnpUnique of X parked", ok);
      if (!ok) return;
      wait_finished("atomic_parked unit 1 store", TB_RRB_WAIT);
      rrb_prog.code[1].delete();

      atomic_pc = 0;
      if (r == 0) begin
        rrb_prog.code[0].push_back(gen.atomic(OP_AMO, GRF_AMO_SWAP, 5, loc_x[r],
                                              gen.unique_value(rrb_prog.locs[loc_x[r]])));
      end else begin
        rrb_prog.code[0].push_back(gen.atomic(OP_LR, 0, 5, loc_x[r], 0));
        rrb_prog.code[0].push_back(gen.atomic(OP_SC, 0, 6, loc_x[r],
                                              gen.unique_value(rrb_prog.locs[loc_x[r]])));
      end
      start_program(rrb_prog, 0);
      start = cycle;
      while (cycle - start < 400) begin
        tb_uop atomic;
        @(posedge vifs[0].clk);
        atomic = uop_at(0, atomic_pc);
        if (atomic != null && atomic.done) begin
          fail($sformatf("%s performed while the snoop of its line is parked",
                         atomic.ins.text()));
          break;
        end
      end
      if (!line_busy(line_x)) fail("parked snoop answered before the store to C was written");
      home.release_hidden(line_c);
      wait_finished("atomic_parked", TB_RRB_WAIT);
      rrb_prog.code[0].delete();
    end
    for (int c = 0; c < 2; c++) add_end(c, drain[c]);
    run_code("atomic_parked end");
    settle("atomic_parked");
    check_park_worst("atomic_parked");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Flush while a request is parked
  // --------------------------------------------------------------------------

  // Unit 0 holds retirement and runs st A; st B; fence; ld Y, where A and B
  // are owned and Y > B. The load completes and makes an entry whose pointer
  // names the fence. Unit 1 stores to Y and the SnpUnique parks. Unit 0 is
  // then flushed at st B and restarts with a store to W, whose read the home
  // keeps back: W takes B's number. The pointer must move back to A, so the
  // snoop is answered once A is written, with W still waiting.
  task test_flush_parked();
    int       loc_a;
    int       loc_b;
    int       loc_y;
    int       loc_w;
    int       drain   [2];
    tb_line_t line_y;
    tb_line_t line_w;
    longint   parks;
    longint   clamps;
    int       waited;
    bit       ok;
    if (ncores != 2) begin
      fail("flush_parked runs on two units");
      return;
    end
    rrb_setup();
    rrb_prog = new("flush_parked", ncores);
    loc_a    = line_in_set("A", 9, TB_PLACE_LOW);
    loc_b    = line_in_set("B", 10, TB_PLACE_LOW);
    loc_y    = line_in_set("Y", 21);
    loc_w    = line_in_set("W", 22);
    for (int c = 0; c < 2; c++) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
    line_y = line_of_loc(loc_y);
    line_w = line_of_loc(loc_w);
    place(rrb_prog);

    rrb_prog.code[0].push_back(store_to(loc_a));
    rrb_prog.code[0].push_back(store_to(loc_b));
    rrb_prog.code[0].push_back(gen.load(30, loc_y, 1'b0));
    add_end(0, drain[0]);
    run_code("flush_parked warm-up");

    // pc 0-3 run first; the flush restarts at pc 5
    home.hidden_reads[line_w] = 8'b01;
    cores[0].knobs.retire_stop = 100;
    rrb_prog.code[0].push_back(store_to(loc_a));
    rrb_prog.code[0].push_back(store_to(loc_b));
    rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
    rrb_prog.code[0].push_back(gen.load(1, loc_y, 1'b0));
    begin
      tb_instr instr;
      instr        = gen.make(OP_J, TB_NONE, TB_NONE);
      instr.target = 4;
      rrb_prog.code[0].push_back(instr);
    end
    rrb_prog.code[0].push_back(store_to(loc_w));
    add_end(0, drain[0]);
    start_program(rrb_prog, 0);
    wait_probe(0, "load_entries", probe(0, "load_entries") + 1, "load entry for Y", ok);
    if (!ok) return;

    parks = probe(0, "snoop_parks");
    rrb_prog.code[1].push_back(store_to(loc_y));
    cores[1].load(rrb_prog, 1);
    wait_probe(0, "snoop_parks", parks + 1, "SnpUnique of Y parked", ok);
    if (!ok) return;

    clamps = probe(0, "flush_clamps");
    cores[0].directed_restart_pc = 5;
    cores[0].directed_flush_pc   = 1;
    wait_cycles(4);
    if (cores[0].directed_flush_pc != TB_NONE) fail("directed flush at st B not made");
    if (probe(0, "flush_clamps") == clamps) fail("no sq_flush_valid for the flush at st B");
    cores[0].knobs.retire_stop = 0;

    wait_line_free(line_y, 2000, waited);
    $display("tb: flush_parked snoop of Y answered %0d cycles after the flush", waited);
    if (line_busy(line_y))
      fail("snoop parked behind a flushed store not answered while the store with its number waits");
    home.release_hidden(line_w);
    wait_finished("flush_parked", TB_RRB_WAIT);
    settle("flush_parked");
    check_park_worst("flush_parked");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Mode change with the SB and the RRB in use
  // --------------------------------------------------------------------------

  // Unit 0 makes two entries behind a store to C, whose read the home keeps
  // back, and a third store waits in the SB; unit 1's store to X1 parks in
  // an entry. A MODE write to TSO stays pending while C is outstanding, and
  // takes effect within the interface's bound after C's CompAck.
  task test_mode_change();
    int        loc_c;
    int        loc_x    [3];
    int        drain    [2];
    tb_line_t  line_c;
    tb_line_t  line_x1;
    longint    parks;
    longint    base;
    longint    acked;
    longint    active_at;
    bit [31:0] status;
    bit        ok;
    int        bound;
    if (ncores != 2) begin
      fail("mode_change runs on two units");
      return;
    end
    bound = 2 * GRF_SB_ENTRIES + GRF_PARK_ANSWER_BOUND;
    rrb_setup();
    rrb_prog = new("mode_change", ncores);
    loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
    for (int k = 0; k < 3; k++) loc_x[k] = line_in_set($sformatf("X%0d", k + 1), 20 + k);
    for (int c = 0; c < 2; c++) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
    line_c  = line_of_loc(loc_c);
    line_x1 = line_of_loc(loc_x[0]);
    place(rrb_prog);

    foreach (loc_x[k]) rrb_prog.code[0].push_back(gen.load(30, loc_x[k], 1'b0));
    run_code("mode_change warm-up");

    home.hidden_reads[line_c] = 8'b01;
    base = probe(0, "entries");
    rrb_prog.code[0].push_back(store_to(loc_c));
    foreach (loc_x[k]) rrb_prog.code[0].push_back(store_to(loc_x[k]));
    run_code("mode_change stores");
    wait_probe(0, "entries", base + GRF_RRB_GROUP, "entries behind C", ok);
    if (!ok) return;
    parks = probe(0, "snoop_parks");
    rrb_prog.code[1].push_back(store_to(loc_x[0]));
    cores[1].load(rrb_prog, 1);
    wait_probe(0, "snoop_parks", parks + 1, "SnpUnique of X1 parked", ok);
    if (!ok) return;

    set_mode(0, GRF_MODE_TSO, 1'b0);
    mode = GRF_MODE_TSO;
    for (int k = 0; k < 4; k++) begin
      wait_cycles(100);
      apbs[0].read(GRF_REG_MODE_STAT, status);
      if (status[1:0] != GRF_MODE_TSO_RRB || !status[4])
        fail($sformatf("MODE_STAT %h with the SB and RRB in use, expected TSO with RRB pending",
                       status));
    end
    if (!line_busy(line_x1)) fail("parked snoop answered before C was written");

    // C's CompAck is seen at the home; from it the change must complete
    home.release_hidden(line_c);
    home.last_compack.delete(line_c);
    active_at = 0;
    base      = cycle;
    while (cycle - base < TB_RRB_WAIT) begin
      apbs[0].read(GRF_REG_MODE_STAT, status);
      if (status[1:0] == GRF_MODE_TSO && !status[4]) begin
        active_at = cycle;
        break;
      end
    end
    acked = home.last_compack.exists(line_c) ? home.last_compack[line_c] : 0;
    $display("tb: mode_change C acknowledged at %0d, TSO active at %0d", acked, active_at);
    if (active_at == 0) fail("mode change to TSO never took effect");
    else if (acked == 0) fail("no CompAck for C seen before the mode change took effect");
    else if (active_at - acked > bound + 4)
      fail($sformatf("mode change took effect %0d cycles after C's CompAck, bound %0d",
                     active_at - acked, bound));
    modes_seen[GRF_MODE_TSO]++;
    wait_line_free(line_x1, 2000, active_at);
    if (line_busy(line_x1)) fail("parked snoop not answered after the mode change");
    wait_finished("mode_change", TB_RRB_WAIT);
    for (int c = 0; c < 2; c++) add_end(c, drain[c]);
    run_code("mode_change end");
    settle("mode_change");
    check_park_worst("mode_change");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // DR-1: store buffering with fences behind a full store buffer
  // --------------------------------------------------------------------------

  // Each unit first stores to sixteen lines that miss, which fills its SB,
  // then runs st x; fence w,r; ld y (unit 1 with x and y swapped). Both
  // loads reading the initial value is forbidden in TSO. x lies above y in
  // even iterations and below it in odd ones.
  task test_sb_fences_full();
    int iterations;
    if (ncores != 2) begin
      fail("sb_fences_full runs on two units");
      return;
    end
    if (!$value$plusargs("iters=%d", iterations)) iterations = 8;
    rrb_setup();
    home.knobs.lat_min = 40;
    home.knobs.lat_max = 120;
    for (int iteration = 0; iteration < iterations; iteration++) begin
      int loc_x;
      int loc_y;
      int loc   [2];
      int drain [2];
      rrb_prog = new("sb_fences_full", ncores);
      if (iteration % 2 == 0) begin
        loc_y = line_in_set("y", 30 + iteration % 8, TB_PLACE_LOW);
        loc_x = line_in_set("x", 20 + iteration % 8, TB_PLACE_HIGH);
      end else begin
        loc_x = line_in_set("x", 20 + iteration % 8, TB_PLACE_LOW);
        loc_y = line_in_set("y", 30 + iteration % 8, TB_PLACE_HIGH);
      end
      loc = '{loc_x, loc_y};
      for (int c = 0; c < 2; c++) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < GRF_SB_ENTRIES; k++)
          rrb_prog.code[c].push_back(store_to(line_in_set($sformatf("f%0d_%0d", c, k), 40 + k % 20)));
      end
      place(rrb_prog);

      // Both lines start shared in both units
      for (int c = 0; c < 2; c++) begin
        rrb_prog.code[c].push_front(gen.load(30, loc_y, 1'b0));
        rrb_prog.code[c].push_front(gen.load(30, loc_x, 1'b0));
      end
      for (int c = 0; c < 2; c++) begin
        rrb_prog.code[c].push_back(store_to(loc[c]));
        rrb_prog.code[c].push_back(gen.fence(4'b0001, 4'b0010));
        rrb_prog.code[c].push_back(gen.load(1, loc[1-c], 1'b0));
        add_end(c, drain[c]);
      end
      run_code("sb_fences_full", 4 * TB_RRB_WAIT);
      if (cores[0].regs[1] == 0 && cores[1].regs[1] == 0)
        fail($sformatf("iteration %0d: both loads read 0 behind their fences", iteration));
      $display("tb: sb_fences_full iteration %0d: r1 %0h %0h", iteration, cores[0].regs[1],
               cores[1].regs[1]);
      settle("sb_fences_full");
    end
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // DR-3 and P-5: a snoop meets an out-of-order drain of its line
  // --------------------------------------------------------------------------

  // Unit 0 stores to C, whose read the home keeps back, then once or twice
  // to X, which it owns; the X stores drain past C, a second one joining the
  // first one's entry. The home sends a SnpUnique of X a cycle later in each
  // iteration, so that the snoop reaches m1 in the cycles around each drain.
  // The distance in cycles between the snoop in m1 and the nearest drain of
  // X in d0 (tb_rrb_probe) is counted.
  task test_snoop_drain();
    int iterations;
    int meetings [int];
    if (!$value$plusargs("iters=%d", iterations)) iterations = 48;
    rrb_setup();
    for (int iteration = 0; iteration < iterations; iteration++) begin
      int       loc_c;
      int       loc_x;
      int       drain;
      tb_line_t line_c;
      tb_line_t line_x;
      int       waited;
      int       best;
      longint   start;
      rrb_prog = new("snoop_drain", ncores);
      loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
      loc_x    = line_in_set("X", 21);
      drain    = line_in_set("drain0", 3);
      line_c   = line_of_loc(loc_c);
      line_x   = line_of_loc(loc_x);
      place(rrb_prog);
      rrb_prog.code[0].push_back(gen.load(30, loc_x, 1'b0));
      run_code("snoop_drain warm-up");

      home.hidden_reads[line_c] = 8'b01;
      tb_rrb_probe_pkg::drains[0].delete();
      tb_rrb_probe_pkg::snoops_m1[0].delete();
      rrb_prog.code[0].push_back(store_to(loc_c));
      rrb_prog.code[0].push_back(store_to(loc_x));
      if (iteration % 2 == 1) rrb_prog.code[0].push_back(store_to(loc_x));
      start_program(rrb_prog, 0);
      wait_cycles(iteration / 2);
      home.recall(line_x, 1'b1);
      wait_cycles(200);
      home.release_hidden(line_c);
      wait_finished("snoop_drain", TB_RRB_WAIT);
      wait_line_free(line_x, 2000, waited);
      if (line_busy(line_x)) fail("snoop of X not answered after C was written");

      best = 1000;
      for (int i = 0; i < tb_rrb_probe_pkg::snoops_m1[0].size(); i++) begin
        if (tb_rrb_probe_pkg::snoops_m1[0][i].line != line_x) continue;
        for (int k = 0; k < tb_rrb_probe_pkg::drains[0].size(); k++) begin
          int distance;
          if (tb_rrb_probe_pkg::drains[0][k].line != line_x) continue;
          distance = int'(tb_rrb_probe_pkg::snoops_m1[0][i].cycle -
                          tb_rrb_probe_pkg::drains[0][k].cycle);
          if (magnitude(distance) < magnitude(best)) best = distance;
        end
      end
      if (!meetings.exists(best)) meetings[best] = 0;
      meetings[best]++;
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
      add_end(0, drain);
      run_code("snoop_drain end");
      settle("snoop_drain");
    end
    foreach (meetings[distance]) begin
      $display("tb: snoop_drain: snoop in m1 %0d cycles after a drain of its line in d0: %0d runs",
               distance, meetings[distance]);
    end
    if (!meetings.exists(1))
      fail("snoop_drain not built: no snoop reached m1 while a drain of its line was in d1");
    check_park_worst("snoop_drain");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // P-6: in-order drains of the line of a released snoop
  // --------------------------------------------------------------------------

  // Unit 0 makes an entry for X behind a store to C; unit 1's store to X
  // parks its SnpUnique there; unit 0 then stores N more times to X, and
  // those stores wait in the SB to drain in order. When C is written the
  // entry is released and the released snoop meets the X drains; it must
  // still be answered within GRF_PARK_ANSWER_BOUND cycles.
  task test_released_drain();
    if (ncores != 2) begin
      fail("released_drain runs on two units");
      return;
    end
    rrb_setup();
    for (int extra = 1; extra <= 4; extra++) begin
      int       loc_c;
      int       loc_x;
      int       drain [2];
      tb_line_t line_c;
      tb_line_t line_x;
      longint   parks;
      longint   base;
      int       waited;
      bit       ok;
      rrb_prog = new("released_drain", ncores);
      loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
      loc_x    = line_in_set("X", 21);
      for (int c = 0; c < 2; c++) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
      line_c = line_of_loc(loc_c);
      line_x = line_of_loc(loc_x);
      place(rrb_prog);
      rrb_prog.code[0].push_back(gen.load(30, loc_x, 1'b0));
      run_code("released_drain warm-up");

      home.hidden_reads[line_c] = 8'b01;
      parks = probe(0, "snoop_parks");
      base  = probe(0, "entries");
      rrb_prog.code[0].push_back(store_to(loc_c));
      rrb_prog.code[0].push_back(store_to(loc_x));
      run_code("released_drain stores");
      wait_probe(0, "entries", base + 1, "entry for X", ok);
      if (!ok) return;
      rrb_prog.code[1].push_back(store_to(loc_x));
      cores[1].load(rrb_prog, 1);
      wait_probe(0, "snoop_parks", parks + 1, "SnpUnique of X parked", ok);
      if (!ok) return;
      rrb_prog.code[1].delete();
      for (int k = 0; k < extra; k++) rrb_prog.code[0].push_back(store_to(loc_x));
      run_code("released_drain younger stores");
      wait_cycles(100);
      if (!line_busy(line_x)) fail("snoop of X answered before C was written");
      home.release_hidden(line_c);
      wait_line_free(line_x, 2000, waited);
      if (line_busy(line_x)) fail("released snoop of X not answered");
      wait_finished("released_drain", TB_RRB_WAIT);
      for (int c = 0; c < 2; c++) add_end(c, drain[c]);
      run_code("released_drain end");
      settle("released_drain");
    end
    check_park_worst("released_drain");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Memory model 4, rule 1: two units, a load past a store that waits for an
  // older load
  // --------------------------------------------------------------------------

  // Unit 1 stores to Y, whose read the home keeps back, then to A (A > Y),
  // which drains past it and makes an entry. Unit 0 then runs ld A; st S;
  // fence w,r; ld Y (Y > S). Its read of A finds A in unit 1's entry and the
  // SnpShared parks. If ld Y completed past st S now, unit 1's later read of
  // Y would park behind st S, which cannot retire before ld A: a cycle. Rule
  // 1 keeps ld Y incomplete until ld A has performed.
  task test_load_past_store();
    int       loc_a;
    int       loc_s;
    int       loc_y;
    int       drain [2];
    tb_line_t line_y;
    longint   parks;
    longint   start;
    bit       ok;
    if (ncores != 2) begin
      fail("load_past_store runs on two units");
      return;
    end
    rrb_setup();
    rrb_prog = new("load_past_store", ncores);
    loc_s    = line_in_set("S", 9, TB_PLACE_LOW);
    loc_y    = line_in_set("Y", 10, TB_PLACE_HIGH);
    loc_a    = line_in_set("A", 11, TB_PLACE_HIGH);
    for (int c = 0; c < 2; c++) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
    line_y = line_of_loc(loc_y);
    place(rrb_prog);

    rrb_prog.code[0].push_back(gen.load(30, loc_y, 1'b0));
    rrb_prog.code[0].push_back(store_to(loc_s));
    rrb_prog.code[1].push_back(gen.load(30, loc_a, 1'b0));
    run_code("load_past_store warm-up");

    home.hidden_reads[line_y] = 8'b10;
    rrb_prog.code[1].push_back(store_to(loc_y));
    rrb_prog.code[1].push_back(store_to(loc_a));
    start = probe(1, "entries");
    run_code("load_past_store unit 1");
    wait_probe(1, "entries", start + 1, "unit 1 entry for A", ok);
    if (!ok) return;

    parks = probe(1, "snoop_parks");
    rrb_prog.code[0].push_back(gen.load(1, loc_a, 1'b0));
    rrb_prog.code[0].push_back(store_to(loc_s));
    rrb_prog.code[0].push_back(gen.fence(4'b0001, 4'b0010));
    rrb_prog.code[0].push_back(gen.load(2, loc_y, 1'b0));
    add_end(0, drain[0]);
    cores[0].load(rrb_prog, 0);
    wait_probe(1, "snoop_parks", parks + 1, "unit 0's read of A parked in unit 1", ok);
    if (!ok) return;
    start = cycle;
    while (cycle - start < 300) begin
      tb_uop load_y;
      @(posedge vifs[0].clk);
      load_y = uop_at(0, 3);
      if (load_y != null && load_y.done) begin
        fail("ld Y completed past st S while the older ld A had not performed");
        break;
      end
    end
    home.release_hidden(line_y);
    wait_finished("load_past_store", TB_RRB_WAIT);
    for (int c = 0; c < 2; c++) begin
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    end
    for (int c = 0; c < 2; c++) add_end(c, drain[c]);
    run_code("load_past_store end");
    settle("load_past_store");
    check_park_worst("load_past_store");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // P-5: a drain joins an entry in the cycle a snoop parks there
  // --------------------------------------------------------------------------

  // One run. Unit 0: st C; st X; st D; ld T; st X (data from T). C and D lie
  // below X and their reads are kept back by the home; the first X store
  // drains past C and makes X's entry (pointer C). T's fill is let go at 100,
  // so the second X store drains past D some cycles later and joins the
  // entry, moving its pointer to D. Unit 1 runs ld X; fence r,r; ld D from
  // SNOOP_AT, and its read of X reaches unit 0 as a SnpShared, which parks
  // in X's entry. C's read is let go at RELEASE_AT and D's at 450.
  // If unit 1 sees the second X store it must also see the store to D.
  task join_run(int snoop_at, int release_at, output longint drain_d0, output longint parked,
                output longint released);
    int              loc_c;
    int              loc_d;
    int              loc_x;
    int              loc_t;
    int              drain [2];
    tb_line_t        line_c;
    tb_line_t        line_d;
    tb_line_t        line_x;
    tb_line_t        line_t;
    longint          start;
    int              waited;
    int              seen;
    tb_instr         instr;
    longint unsigned second_x;
    longint unsigned value_d;
    rrb_prog = new("drain_join", ncores);
    loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
    loc_d    = line_in_set("D", 10, TB_PLACE_LOW);
    loc_x    = line_in_set("X", 21);
    loc_t    = line_in_set("T", 22);
    for (int c = 0; c < 2; c++) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
    rrb_prog.locs[loc_t].init = 64'h71;
    line_c   = line_of_loc(loc_c);
    line_d   = line_of_loc(loc_d);
    line_x   = line_of_loc(loc_x);
    line_t   = line_of_loc(loc_t);
    place(rrb_prog);
    rrb_prog.code[0].push_back(gen.load(30, loc_x, 1'b0));
    run_code("drain_join warm-up");

    home.hidden_reads[line_c] = 8'b01;
    home.hidden_reads[line_d] = 8'b01;
    home.held_reads[line_t]   = 8'b01;
    tb_rrb_probe_pkg::drains[0].delete();
    tb_rrb_probe_pkg::parks_m1[0].delete();
    tb_rrb_probe_pkg::releases[0].delete();
    rrb_prog.code[0].push_back(store_to(loc_c));
    rrb_prog.code[0].push_back(store_to(loc_x));
    rrb_prog.code[0].push_back(store_to(loc_d));
    value_d = rrb_prog.code[0][$].src_imm;
    rrb_prog.code[0].push_back(gen.load(5, loc_t, 1'b0));
    instr         = store_to(loc_x);
    instr.src_reg = 5;
    rrb_prog.code[0].push_back(instr);
    second_x = 64'h71;
    rrb_prog.code[1].push_back(gen.load(1, loc_x, 1'b0));
    rrb_prog.code[1].push_back(gen.fence(4'b0010, 4'b0010));
    rrb_prog.code[1].push_back(gen.load(2, loc_d, 1'b0));

    start = tb_rrb_probe_pkg::view[0].cycles;
    cores[0].load(rrb_prog, 0);
    for (int t = 0; t <= 450; t++) begin
      if (t == 100) home.held_reads.delete(line_t);
      if (t == snoop_at) cores[1].load(rrb_prog, 1);
      if (t == release_at) home.release_hidden(line_c);
      if (t == 450) home.release_hidden(line_d);
      @(posedge vifs[0].clk);
    end
    wait_finished("drain_join", TB_RRB_WAIT);
    wait_line_free(line_x, 2000, waited);
    if (line_busy(line_x)) fail("snoop of X not answered");
    if (cores[1].regs[1] == second_x && cores[1].regs[2] != value_d) begin
      fail($sformatf(
           "snoop at %0d, C at %0d: unit 1 read the second X store but not the older store to D",
           snoop_at,
           release_at
           ));
    end

    drain_d0 = 0;
    parked   = 0;
    released = 0;
    seen     = 0;
    for (int k = 0; k < tb_rrb_probe_pkg::drains[0].size(); k++) begin
      if (tb_rrb_probe_pkg::drains[0][k].line != line_x) continue;
      seen++;
      if (seen == 2) drain_d0 = tb_rrb_probe_pkg::drains[0][k].cycle - start;
    end
    for (int k = 0; k < tb_rrb_probe_pkg::parks_m1[0].size(); k++)
      if (tb_rrb_probe_pkg::parks_m1[0][k].line == line_x && parked == 0)
        parked = tb_rrb_probe_pkg::parks_m1[0][k].cycle - start;
    for (int k = 0; k < tb_rrb_probe_pkg::releases[0].size(); k++)
      if (tb_rrb_probe_pkg::releases[0][k].line == line_x && released == 0)
        released = tb_rrb_probe_pkg::releases[0][k].cycle - start;

    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    for (int c = 0; c < 2; c++) add_end(c, drain[c]);
    run_code("drain_join end");
    settle("drain_join");
  endtask

  // The unit 1 start whose SnpShared parks closest after the joining drain's
  // d0 is found first, with C held; the P-5 window is a park in the drain's
  // d1. C's release is then swept so that the entry is released in the
  // cycles around that park. Each run checks unit 1's values, the trace and
  // the snoop's answer; how close the runs came is printed.
  task test_drain_join();
    int     best_start;
    int     best_gap;
    int     hits;
    int     closest;
    longint drain_d0;
    longint parked;
    longint released;
    if (ncores != 2) begin
      fail("drain_join runs on two units");
      return;
    end
    rrb_setup();
    home.knobs.lat_max = home.knobs.lat_min;
    best_start = TB_NONE;
    best_gap   = 1000;
    for (int snoop_at = 90; snoop_at < 130; snoop_at++) begin
      join_run(snoop_at, 400, drain_d0, parked, released);
      $display("tb: drain_join: unit 1 starts at %0d: joining drain in d0 at %0d, park at %0d",
               snoop_at, drain_d0, parked);
      if (drain_d0 != 0 && parked > drain_d0 && parked - drain_d0 < best_gap) begin
        best_gap   = int'(parked - drain_d0);
        best_start = snoop_at;
      end
    end
    if (best_start == TB_NONE) begin
      fail("drain_join not built: no snoop parked after a joining drain");
      return;
    end
    $display("FIGURE drain_join_park_after_d0 %0d", best_gap);

    closest = 1000;
    hits    = 0;
    for (int release_at = 60; release_at < 140; release_at += 2) begin
      join_run(best_start, release_at, drain_d0, parked, released);
      if (parked != 0 && released != 0) begin
        if (magnitude(int'(released - parked)) < closest) closest = magnitude(int'(released - parked));
        if (magnitude(int'(released - parked)) <= 3) hits++;
      end
    end
    $display("FIGURE drain_join_release_near_park %0d", hits);
    $display("FIGURE drain_join_closest_release %0d", closest);
    check_park_worst("drain_join");
    report_counters();
  endtask

endclass

`include "tb_tests_rrb_groups.svh"
