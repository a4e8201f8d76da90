// ============================================================================
// tb_tests_wb.svh
// Snoops of dirty lines whose WriteBack waits for a credit
// ============================================================================

localparam int TB_WB_LINES    = 14;  // lines of one set, six more than its ways
localparam int TB_WB_DWORDS   = 4;   // locations per line
localparam int TB_WB_SET      = 37;
localparam int TB_WB_GAP_MIN  = 2;   // cycles between home snoops
localparam int TB_WB_GAP_MAX  = 16;
localparam int TB_WB_READ_PCT = 30;  // unit 1 ops, percent of unit 0 ops

class tb_tests_wb extends tb_tests_fence;

  tb_program       wb_prog;
  int              wb_loc      [TB_WB_LINES][TB_WB_DWORDS];
  tb_line_t        wb_line     [TB_WB_LINES];
  bit              wb_written  [int];
  longint unsigned wb_last     [int];
  bit              wb_snooping;
  int              wb_recalls;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "wb_snoop_late_credit": test_wb_snoop_late_credit();
      default:                super.run_rrb_test(name, known);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------

  function void wb_place();
    wb_prog = new("wb snoop late credit", ncores);
    foreach (wb_loc[k]) begin
      longint unsigned va;
      bit        [43:0] pa;
      va = dtlb.fresh_page() + 64 * TB_WB_SET;
      foreach (wb_loc[k][d]) wb_loc[k][d] = gen.add(wb_prog, $sformatf("L%0d_%0d", k, d), GRF_SIZE_D, va + 8 * d);
      pa         = dtlb.translate(va);
      wb_line[k] = pa[43:6];
    end
    gen.add_drain(wb_prog);
  endfunction

  function int wb_pick();
    return wb_loc[rng.below(TB_WB_LINES)][rng.below(TB_WB_DWORDS)];
  endfunction

  // Unit 0 loads and stores at random over the set, so that most misses
  // evict a dirty line. The last value stored to each location is kept for
  // the check at the end.
  function void wb_writer(int ops);
    int rd;
    rd = 1;
    for (int n = 0; n < ops; n++) begin
      int loc;
      loc = wb_pick();
      if (rng.chance(1, 2)) begin
        longint unsigned value;
        value = gen.unique_value(wb_prog.locs[loc]);
        wb_prog.code[0].push_back(gen.store(loc, value));
        wb_written[loc] = 1'b1;
        wb_last[loc]    = value;
      end else begin
        wb_prog.code[0].push_back(gen.load(rd, loc, 1'b0));
        rd = (rd % 29) + 1;
      end
    end
    gen.add_epilogue(wb_prog, 0);
  endfunction

  // The other units only load the set, which snoops unit 0's dirty lines
  function void wb_reader(int core, int ops);
    int rd;
    rd = 1;
    for (int n = 0; n < ops; n++) begin
      wb_prog.code[core].push_back(gen.load(rd, wb_pick(), 1'b0));
      rd = (rd % 29) + 1;
    end
    gen.add_epilogue(wb_prog, core);
  endfunction

  // --------------------------------------------------------------------------
  // Home snoops of the set
  // --------------------------------------------------------------------------

  // Every few cycles a line that the directory gives to unit 0 is recalled.
  // A line evicted dirty stays with unit 0 at the home until its WriteBack
  // arrives, so these snoops meet WriteBacks in every state.
  task wb_snoop_loop();
    while (wb_snooping) begin
      int          k;
      tb_home_line entry;
      wait_cycles(rng.range(TB_WB_GAP_MIN, TB_WB_GAP_MAX));
      if (!wb_snooping) break;
      k = rng.below(TB_WB_LINES);
      if (!home.lines.exists(wb_line[k])) continue;
      entry = home.lines[wb_line[k]];
      if (entry.owner != 0 || entry.active != null || entry.waiting.size() != 0) continue;
      home.recall(wb_line[k], rng.chance(1, 2));
      wb_recalls++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  // REQ credits come back 1 to 40 cycles late unless +req_lat_max says
  // otherwise, so a WriteBack often waits for one while the home snoops its
  // line.
  task test_wb_snoop_late_credit();
    int latest;
    if (!$value$plusargs("req_lat_max=%d", latest)) latest = 40;
    home.knobs.req_lat_min = latest > 0 ? 1 : 0;
    home.knobs.req_lat_max = latest;
    home.knobs.recall_rate = 0;
    if (mode != GRF_MODE_TSO) set_mode_all(mode);
    wb_place();
    wb_writer(gen.knobs.ops);
    for (int c = 1; c < ncores; c++) wb_reader(c, gen.knobs.ops * TB_WB_READ_PCT / 100);
    place(wb_prog);

    wb_snooping = 1'b1;
    fork
      wb_snoop_loop();
    join_none
    run_program(wb_prog, "wb snoop late credit");
    wb_snooping = 1'b0;
    wait_cycles(TB_WB_GAP_MAX + 1);
    settle("wb snoop late credit");
    check_error_status('0);

    // No write lost: memory holds the last value stored to each location
    foreach (wb_written[loc]) begin
      bit [43:0]       pa;
      longint unsigned value;
      pa    = dtlb.translate(wb_prog.locs[loc].va);
      value = home.mem.read(pa, GRF_SIZE_D);
      if (value != wb_last[loc]) begin
        fail($sformatf("%s at line %h holds %h at the home, the last store wrote %h",
                       wb_prog.locs[loc].name, pa[43:6], value, wb_last[loc]));
      end
    end
    $display("tb: %0d locations written, %0d home snoops of the set, %0d WriteBacks", wb_written.size(),
             wb_recalls, home.writebacks);
    report_counters();
  endtask

endclass
