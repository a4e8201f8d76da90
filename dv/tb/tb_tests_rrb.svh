// ============================================================================
// tb_tests_rrb.svh
// Directed reorder-buffer cases at the top level
// ============================================================================

localparam longint unsigned TB_RRB_PAGE_BASE = 64'h0900_0000;  // above every random page
localparam int              TB_RRB_WAIT      = 20000;

class tb_tests_rrb extends tb_env;

  longint unsigned next_rrb_page;
  tb_program       rrb_prog;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
    next_rrb_page = TB_RRB_PAGE_BASE;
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

  // One dword location in set SET of a fresh page
  function int line_in_set(string name, int set, bit ascending = 1'b0);
    longint unsigned page;
    page = ascending ? ascending_page() : dtlb.fresh_page();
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
  // Dispatch
  // --------------------------------------------------------------------------

  task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "dr19":   test_dr19();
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
    loc_b     = line_in_set("B", set_of[0], 1'b1);
    loc_c     = line_in_set("C", set_of[1], 1'b1);
    loc_x[0]  = line_in_set("X", set_of[0], 1'b1);
    loc_x[1]  = line_in_set("X1", set_of[1], 1'b1);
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

endclass
