// ============================================================================
// tb_cl_tests.svh
// Cluster tests: registers, reset, errors, refusals, pins and figures
// ============================================================================

class tb_cl_tests_base extends tb_cl_env;

  bit watch_first;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  // First record of a hit of LINE in cluster CORE from record AFTER on, or -1
  function int hit_of(int core, tb_line_t line, int after);
    for (int k = after; k < tb_cl_probe_pkg::hits[core].size(); k++)
      if (tb_cl_probe_pkg::hits[core][k].line == line) return k;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  task test_cl_regs();
    tb_cl_probe_pkg::view_t base [];
    tb_program              prog;
    check_l2_reset_registers();

    foreach (l2_apbs[c]) begin
      bit [31:0] value;

      // Read-only registers ignore writes and give no error
      l2_apbs[c].write(GRF_L2_REG_ID, 32'h0);
      l2_apbs[c].read(GRF_L2_REG_ID, value);
      if (value != GRF_L2_ID_VALUE) fail($sformatf("cluster %0d L2 ID reads %h after a write", c, value));
      l2_apbs[c].write(GRF_L2_REG_ERR_ADDR_L, 32'hFFFF_FFC0);
      l2_apbs[c].read(GRF_L2_REG_ERR_ADDR_L, value);
      if (value != 0) fail($sformatf("cluster %0d L2 ERR_ADDR_L reads %h after a write", c, value));

      // Read-write registers
      l2_apbs[c].write(GRF_L2_REG_ENABLE, 32'h1);
      l2_apbs[c].read(GRF_L2_REG_ENABLE, value);
      if (value[1:0] != 2'h1) fail($sformatf("cluster %0d L2 ENABLE reads %h after writing 1", c, value));
      l2_apbs[c].write(GRF_L2_REG_ENABLE, 32'h3);
      l2_apbs[c].write(GRF_L2_REG_POWER, 32'h1);
      l2_apbs[c].read(GRF_L2_REG_POWER, value);
      if (value[0] != 1'b1) fail($sformatf("cluster %0d L2 POWER reads %h after writing 1", c, value));
      l2_apbs[c].write(GRF_L2_REG_POWER, 32'h0);
      l2_apbs[c].write(GRF_L2_REG_IRQ_EN, 32'h3);
      l2_apbs[c].read(GRF_L2_REG_IRQ_EN, value);
      if (value[1:0] != 2'h3) fail($sformatf("cluster %0d L2 IRQ_EN reads %h after writing 3", c, value));
      if (l2_vifs[c].lsu_irq !== 1'b0) fail($sformatf("cluster %0d l2_irq high with no error", c));
      l2_apbs[c].write(GRF_L2_REG_IRQ_EN, 32'h0);
      l2_apbs[c].write(GRF_L2_REG_ERR_STAT, 32'h3);
      l2_apbs[c].read(GRF_L2_REG_ERR_STAT, value);
      if (value[1:0] != 0) fail($sformatf("cluster %0d L2 ERR_STATUS reads %h", c, value));

      // Unmapped write
      l2_apbs[c].write(12'h024, 32'hFFFF_FFFF, 1'b1);
    end

    // Counters against the events at the ports, in TSO with the RRB so that
    // entries are asked for and snoops marked
    set_mode_all(GRF_MODE_TSO_RRB);
    home.knobs.recall_rate = 30;
    gen.knobs.ops          = 600;
    prog                   = gen.random_program("counters", ncores, 1'b0);
    wait_home_idle("counters");
    base = new[ncores];
    foreach (l2_apbs[c]) begin
      l2_apbs[c].write(GRF_L2_REG_CNT_CTRL, 32'h3);
      base[c] = tb_cl_probe_pkg::view[c];
    end
    run_program(prog, "counters");
    settle("counters");
    foreach (l2_apbs[c]) check_l2_counters(c, base[c]);

    // Stopped counters hold, and a clear starts them from zero
    foreach (l2_apbs[c]) begin
      longint unsigned first;
      longint unsigned later;
      l2_apbs[c].write(GRF_L2_REG_CNT_CTRL, 32'h0);
      read_l2_counter(c, GRF_L2_EV_CYCLES, first);
      wait_cycles(50);
      read_l2_counter(c, GRF_L2_EV_CYCLES, later);
      if (later != first) fail($sformatf("cluster %0d L2 CYCLES ran from %0d to %0d while stopped", c, first, later));
      l2_apbs[c].write(GRF_L2_REG_CNT_CTRL, 32'h3);
      read_l2_counter(c, GRF_L2_EV_CYCLES, later);
      if (later == 0 || later > 20)
        fail($sformatf("cluster %0d L2 CYCLES reads %0d just after a clear", c, later));
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // An L2 register read in the first cycle of every later reset release
  task first_cycle_l2(int core);
    while (watch_first) begin
      bit [31:0] value;
      bit        slverr;
      @(posedge vifs[core].lsu_core_ready);
      if (!watch_first) break;
      #0.2;
      l2_apbs[core].access_now(1'b0, GRF_L2_REG_ID, '0, value, slverr);
      hit("first_cycle_l2_apb");
      if (value != GRF_L2_ID_VALUE || slverr)
        fail($sformatf("cluster %0d L2 ID read in the first cycle gave %h", core, value));
    end
  endtask

  task test_cl_reset();
    check_l2_reset_registers();
    watch_first = 1'b1;
    fork
      first_cycle_l2(0);
      if (ncores > 1) first_cycle_l2(ncores - 1);
    join_none
    test_reset();
    watch_first = 1'b0;
    if (!coverage.exists("first_cycle_l2_apb")) fail("no L2 APB access in a first cycle after reset");
    foreach (l2_apbs[c]) begin
      bit [31:0] value;
      l2_apbs[c].read(GRF_L2_REG_ID, value);
      if (value != GRF_L2_ID_VALUE) fail($sformatf("cluster %0d L2 ID reads %h", c, value));
    end
  endtask

  // --------------------------------------------------------------------------
  // Fill errors
  // --------------------------------------------------------------------------

  // Every error fill of the home reaches the LSU with the error on both
  // beats, and the L2 records it.
  task test_cl_fill_err();
    foreach (l2_apbs[c]) l2_apbs[c].write(GRF_L2_REG_IRQ_EN, 32'h1);
    test_fill_err();
    foreach (l2_apbs[c]) begin
      bit [31:0] status;
      bit [31:0] low;
      bit [31:0] high;
      bit [43:0] addr;
      bit        expect_err;
      int        fills;
      fills = 0;
      foreach (home.ports[c].error_fills[line]) fills += home.ports[c].error_fills[line];
      expect_err = fills > 0;
      $display("tb: cluster %0d got %0d error fills from the home", c, fills);
      l2_apbs[c].read(GRF_L2_REG_ERR_STAT, status);
      if (status[GRF_L2_ERR_FILL] != expect_err)
        fail($sformatf("cluster %0d L2 FILL_ERR %0d after %0d error fills", c, status[GRF_L2_ERR_FILL], fills));
      if (status[GRF_L2_ERR_UP_PROTO]) fail($sformatf("cluster %0d L2 UP_PROTO set", c));
      l2_apbs[c].read(GRF_L2_REG_ERR_ADDR_L, low);
      l2_apbs[c].read(GRF_L2_REG_ERR_ADDR_H, high);
      addr = {high[11:0], low};
      if (expect_err && !home.ports[c].error_fills.exists(addr[43:6]))
        fail($sformatf("cluster %0d L2 ERR_ADDR %h is not a line whose fill failed", c, addr));
      if (l2_vifs[c].lsu_irq !== expect_err)
        fail($sformatf("cluster %0d l2_irq %b with FILL_ERR expected %0d", c, l2_vifs[c].lsu_irq, expect_err));
      if (tb_cl_probe_pkg::view[c].fill_errors_to_lsu != 2 * fills)
        fail($sformatf("cluster %0d: %0d error beats to the LSU after %0d error fills", c,
                       tb_cl_probe_pkg::view[c].fill_errors_to_lsu, fills));
      l2_apbs[c].write(GRF_L2_REG_ERR_STAT, 32'h3);
      l2_apbs[c].read(GRF_L2_REG_ERR_STAT, status);
      if (status[1:0] != 0) fail($sformatf("cluster %0d L2 ERR_STATUS %h after clearing", c, status));
      wait_cycles(2);
      if (l2_vifs[c].lsu_irq !== 1'b0) fail($sformatf("cluster %0d l2_irq high after clearing", c));
    end
  endtask

  // --------------------------------------------------------------------------
  // Entry requests refused
  // --------------------------------------------------------------------------

  // With ENABLE.GRANT clear every request is refused: the store to X drains
  // in order after C, the fenced load of Y waits, a SnpUnique of X is
  // answered at once, and RRB_FULL counts. The same program then runs with
  // grants.
  task test_cl_ent_refuse();
    for (int round = 0; round < 2; round++) begin
      int                     loc_c;
      int                     loc_x;
      int                     loc_y;
      int                     drain;
      tb_line_t               line_c;
      tb_line_t               line_x;
      tb_cl_probe_pkg::view_t base;
      tb_cl_probe_pkg::view_t after;
      longint unsigned        full  [2];
      bit                     grant_on;
      bit                     ok;
      int                     waited;
      grant_on = round == 1;
      rrb_setup();
      rrb_prog = new($sformatf("ent_refuse%0d", round), ncores);
      loc_c    = line_in_set($sformatf("C%0d", round), 9 + round, TB_PLACE_LOW);
      loc_x    = line_in_set($sformatf("X%0d", round), 21 + round);
      loc_y    = line_in_set($sformatf("Y%0d", round), 23 + round);
      drain    = line_in_set($sformatf("drain%0d", round), 3 + round);
      line_c   = line_of_loc(loc_c);
      line_x   = line_of_loc(loc_x);
      place(rrb_prog);

      rrb_prog.code[0].push_back(store_to(loc_x));
      rrb_prog.code[0].push_back(gen.load(30, loc_y, 1'b0));
      add_end(0, drain);
      run_code("ent_refuse warm-up");
      wait_home_idle("ent_refuse warm-up");

      l2_apbs[0].write(GRF_L2_REG_ENABLE, grant_on ? 32'h3 : 32'h2);
      l2_apbs[0].write(GRF_L2_REG_CNT_CTRL, 32'h3);
      base = tb_cl_probe_pkg::view[0];
      read_counter(0, GRF_EV_RRB_FULL, full[0]);
      home.hidden_reads[line_c] = 8'b01;
      rrb_prog.code[0].push_back(store_to(loc_c));
      rrb_prog.code[0].push_back(store_to(loc_x));
      rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
      rrb_prog.code[0].push_back(checked_load(1, loc_y, rrb_prog.locs[loc_y].init));
      add_end(0, drain);
      start_program(rrb_prog, 0);
      wait_cl(0, "requests", base.ent_requests + 1, "entry request", ok);
      if (!ok) return;
      wait_cycles(300);

      after = tb_cl_probe_pkg::view[0];
      if (!grant_on) begin
        if (after.ent_grants != base.ent_grants) fail("entry granted with ENABLE.GRANT clear");
        if (after.ent_refusals == base.ent_refusals) fail("no entry request refused with ENABLE.GRANT clear");
        home.recall(line_x, 1'b1);
        wait_line_free(line_x, 2000, waited);
        $display("tb: ent_refuse SnpUnique of X answered after %0d cycles", waited);
        if (line_busy(line_x)) fail("SnpUnique of X held although every entry request was refused");
        if (tb_cl_probe_pkg::view[0].marked != base.marked) fail("snoop marked with no entry granted");
        read_counter(0, GRF_EV_RRB_FULL, full[1]);
        if (full[1] == full[0]) fail("RRB_FULL did not count the refused requests");
      end else if (after.ent_grants == base.ent_grants) begin
        fail("no entry granted with ENABLE.GRANT set");
      end
      home.release_hidden(line_c);
      wait_finished("ent_refuse", TB_RRB_WAIT);
      settle("ent_refuse");
      check_l2_counters(0, base);
    end
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Seven ways of an L2 set pinned
  // --------------------------------------------------------------------------

  // Stores to X1..X7 of L2 set S drain past a store to C, whose read the
  // home keeps back, and pin seven ways of S in the L2 (and of their L1 set
  // in the LSU). A store to X8, also in S, waits in the LSU and asks for no
  // entry. A load of M in S, whose address waits for a held read of W, then
  // misses, and the L2 must take the one unpinned way of S for it without a
  // recall of a pinned line, while C is still outstanding.
  task test_cl_pin7();
    int       set;
    int       loc_c;
    int       loc_w;
    int       loc_m;
    int       loc_x   [8];
    int       bound   [3];
    int       drain;
    int       load_m_pc;
    tb_line_t line_c;
    tb_line_t line_w;
    tb_line_t line_x8;
    longint   entries;
    longint   recalls;
    longint   start;
    longint   retired;
    bit       ok;
    bit       done;
    rrb_setup();
    rrb_prog = new("cl_pin7", ncores);
    set      = GRF_SETS * rng.below(TB_CL_COLORS) + 21;
    loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
    // In program order, so that each store lies above every older one
    for (int k = 0; k < 8; k++) begin
      loc_x[k] = l2_line($sformatf("X%0d", k + 1), set, TB_PLACE_HIGH);
      if (k % GRF_RRB_GROUP == GRF_RRB_GROUP - 1 && k / GRF_RRB_GROUP < 3)
        bound[k/GRF_RRB_GROUP] = line_in_set($sformatf("Z%0d", k / GRF_RRB_GROUP), 30 + k, TB_PLACE_HIGH);
    end
    loc_m   = l2_line("M", set);
    loc_w   = line_in_set("W", 40);
    drain   = line_in_set("drain0", 3);
    line_c  = line_of_loc(loc_c);
    line_w  = line_of_loc(loc_w);
    line_x8 = line_of_loc(loc_x[7]);
    place(rrb_prog);

    // Every X and boundary line owned by unit 0
    foreach (loc_x[k]) rrb_prog.code[0].push_back(store_to(loc_x[k]));
    foreach (bound[k]) rrb_prog.code[0].push_back(store_to(bound[k]));
    add_end(0, drain);
    run_code("cl_pin7 warm-up");

    home.hidden_reads[line_c] = 8'b01;
    home.hidden_reads[line_w] = 8'b01;
    entries = probe(0, "entries");
    rrb_prog.code[0].push_back(store_to(loc_c));
    for (int k = 0; k < 7; k++) begin
      rrb_prog.code[0].push_back(store_to(loc_x[k]));
      if (k % GRF_RRB_GROUP == GRF_RRB_GROUP - 1 && k / GRF_RRB_GROUP < 3)
        rrb_prog.code[0].push_back(store_to(bound[k/GRF_RRB_GROUP]));
    end
    rrb_prog.code[0].push_back(store_to(loc_x[7]));
    rrb_prog.code[0].push_back(gen.load(7, loc_w, 1'b0));
    load_m_pc = rrb_prog.code[0].size();
    begin
      tb_instr instr;
      instr      = gen.load(8, loc_m, 1'b0);
      instr.areg = 7;
      rrb_prog.code[0].push_back(instr);
    end
    add_end(0, drain);
    start_program(rrb_prog, 0);
    wait_probe(0, "entries", entries + 7, "seven store entries in one L2 set", ok);
    if (!ok) return;
    wait_cycles(200);
    if (tb_cl_probe_pkg::requested_lines[0].exists(line_x8))
      fail("entry requested for an eighth way of the set");

    // The load of M misses into the set with seven ways pinned
    // The loads of W and M are the only ops left to retire before the
    // fence, so M has performed once both have retired.
    recalls = cl_event(0, "recalls");
    retired = cores[0].retired;
    home.release_hidden(line_w);
    start = cycle;
    done  = 1'b0;
    while (!done && cycle - start < 4000) begin
      tb_uop load_m;
      @(posedge vifs[0].clk);
      load_m = uop_at(0, load_m_pc);
      done   = load_m != null && load_m.done || cores[0].retired >= retired + 2;
    end
    if (!done) fail("load of M into an L2 set with seven pinned ways not performed while C is outstanding");
    $display("tb: cl_pin7 load of M performed %0d cycles after W, %0d recalls", cycle - start,
             cl_event(0, "recalls") - recalls);
    home.release_hidden(line_c);
    wait_finished("cl_pin7", TB_RRB_WAIT);
    settle("cl_pin7");
    check_park_worst("cl_pin7");
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Hit latency and streaming rate of the L2
  // --------------------------------------------------------------------------

  // Lines of colours 0 to 7 that the L2 holds and the L1 does not. They are
  // loaded, and then twelve loads of lines of colours 8 to 15 in each of
  // their L1 sets push them out of the L1 and leave their L2 sets alone.
  task l2_only_lines(int locs[], string prefix);
    bit done_set[int];
    int first;
    first = rrb_prog.locs.size();
    foreach (locs[k]) rrb_prog.code[0].push_back(gen.load(30, locs[k], 1'b0));
    foreach (locs[k]) begin
      int set;
      set = l2_set_of(locs[k]) % GRF_SETS;
      if (done_set.exists(set)) continue;
      done_set[set] = 1'b1;
      for (int e = 0; e < 12; e++) begin
        int loc;
        loc = l2_line($sformatf("%s_e%0d_%0d", prefix, set, e), (8 + e % 8) * GRF_SETS + set);
        rrb_prog.code[0].push_back(gen.load(29, loc, 1'b0));
      end
    end
    place_from(first);
    run_code($sformatf("%s warm-up", prefix));
    wait_home_idle(prefix);
  endtask

  task test_cl_fig_l2hit();
    int     loc_h  [8];
    int     loc_g  [8];
    int     worst;
    int     drain;
    longint first_beat;
    longint last_beat;
    longint first_req;
    longint last_req;
    rrb_setup();
    set_mode_all(GRF_MODE_TSO);
    rrb_prog = new("cl_fig_l2hit", ncores);
    foreach (loc_h[k]) loc_h[k] = l2_line($sformatf("H%0d", k), 4 + k);
    foreach (loc_g[k]) loc_g[k] = l2_line($sformatf("G%0d", k), 20 + k);
    drain = line_in_set("drain0", 3);
    place(rrb_prog);

    // One hit at a time at an idle L2
    worst = 0;
    foreach (loc_h[k]) begin
      int single[1];
      int after;
      int found;
      single[0] = loc_h[k];
      l2_only_lines(single, $sformatf("h%0d", k));
      wait_cycles(100);
      after = tb_cl_probe_pkg::hits[0].size();
      rrb_prog.code[0].push_back(gen.load(1, loc_h[k], 1'b0));
      run_code("hit at an idle L2");
      found = hit_of(0, line_of_loc(loc_h[k]), after);
      if (found < 0) begin
        fail($sformatf("load of H%0d, held by the L2 alone, was not served by an L2 hit", k));
        continue;
      end
      begin
        int latency;
        latency = int'(tb_cl_probe_pkg::hits[0][found].beat_cycle - tb_cl_probe_pkg::hits[0][found].req_cycle);
        $display("tb: cl_fig_l2hit H%0d first beat %0d cycles after the request", k, latency);
        if (latency > worst) worst = latency;
      end
    end
    print_figure("l2_hit_first_beat", real'(worst));
    target("l2_hit_first_beat", real'(worst), real'(GRF_L2_HIT_LATENCY), 1'b1);

    // Eight hits asked for back to back
    l2_only_lines(loc_g, "g");
    wait_cycles(100);
    begin
      int after;
      int count;
      after = tb_cl_probe_pkg::hits[0].size();
      foreach (loc_g[k]) rrb_prog.code[0].push_back(gen.load(1 + k, loc_g[k], 1'b0));
      rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
      rrb_prog.code[0].push_back(gen.load(31, loc_g[0], 1'b0));
      run_code("eight hits");
      count      = 0;
      first_beat = -1;
      last_beat  = -1;
      first_req  = -1;
      last_req   = -1;
      foreach (loc_g[k]) begin
        int found;
        found = hit_of(0, line_of_loc(loc_g[k]), after);
        if (found < 0) continue;
        count++;
        if (first_beat < 0 || tb_cl_probe_pkg::hits[0][found].beat_cycle < first_beat)
          first_beat = tb_cl_probe_pkg::hits[0][found].beat_cycle;
        if (tb_cl_probe_pkg::hits[0][found].last_beat_cycle > last_beat)
          last_beat = tb_cl_probe_pkg::hits[0][found].last_beat_cycle;
        if (first_req < 0 || tb_cl_probe_pkg::hits[0][found].req_cycle < first_req)
          first_req = tb_cl_probe_pkg::hits[0][found].req_cycle;
        if (tb_cl_probe_pkg::hits[0][found].req_cycle > last_req)
          last_req = tb_cl_probe_pkg::hits[0][found].req_cycle;
      end
      if (count != 8 || last_beat < 0) begin
        fail($sformatf("%0d of 8 loads served by L2 hits", count));
      end else begin
        $display("tb: cl_fig_l2hit eight requests over %0d cycles, beats over %0d cycles",
                 last_req - first_req + 1, last_beat - first_beat + 1);
        print_figure("l2_hit_stream_cycles_per_line", real'(last_beat - first_beat + 1) / 8.0);
        target("l2_hit_stream_cycles_per_line", real'(last_beat - first_beat + 1) / 8.0, 2.0, 1'b1);
      end
    end
    settle("cl_fig_l2hit");
  endtask

  // --------------------------------------------------------------------------
  // Data-way reads per load in the L1 and per hit in the L2
  // --------------------------------------------------------------------------

  task test_cl_fig_wayreads();
    int     loc_l[64];
    longint macro_reads;
    longint reads;
    longint hits;
    longint misses;
    test_fig_wayreads();
    settle("way reads");

    rrb_setup();
    set_mode_all(GRF_MODE_TSO);
    rrb_prog = new("l2 way reads", ncores);
    foreach (loc_l[k]) loc_l[k] = l2_line($sformatf("L%0d", k), (k % 8) * GRF_SETS + 8 + k / 8);
    place(rrb_prog);
    l2_only_lines(loc_l, "l");
    wait_cycles(100);
    if (tb_cl_probe_pkg::data_paths[0].size() == 0) begin
      fail("no L2 data unit found for cluster 0");
      return;
    end
    macro_reads = tb_cl_probe_pkg::l2_macro_reads(0);
    reads       = tb_cl_probe_pkg::data_reads[0];
    hits        = cl_event(0, "l2_hits");
    misses      = cl_event(0, "home_reads");

    // The closing load hits the L1, so the window holds the hits alone.
    foreach (loc_l[k]) rrb_prog.code[0].push_back(gen.load(1 + k % 8, loc_l[k], 1'b0));
    rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
    rrb_prog.code[0].push_back(gen.load(31, loc_l[63], 1'b0));
    run_code("L2 hits");
    wait_home_idle("L2 hits");
    macro_reads = tb_cl_probe_pkg::l2_macro_reads(0) - macro_reads;
    reads       = tb_cl_probe_pkg::data_reads[0] - reads;
    hits        = cl_event(0, "l2_hits") - hits;
    misses      = cl_event(0, "home_reads") - misses;
    $display("tb: cl_fig_wayreads %0d L2 hits, %0d reads to the home, %0d array reads, %0d macro reads",
             hits, misses, reads, macro_reads);
    if (misses != 0) fail($sformatf("%0d L2 misses in the window of L2 hits", misses));
    if (hits == 0 || macro_reads == 0) begin
      fail("no L2 hit or no data macro read counted");
      return;
    end
    print_figure("l2_array_reads_per_hit", real'(reads) / real'(hits));
    print_figure("l2_data_way_reads_per_hit", real'(macro_reads) / real'(2 * hits));
    target("l2_data_way_reads_per_hit", real'(macro_reads) / real'(2 * hits), 1.0, 1'b1);
    settle("L2 hits");
  endtask

endclass
