// ============================================================================
// tb_l2_tests.svh : test sequences selected by +test
// ============================================================================

class tb_l2_tests extends tb_l2_env;

  function new(virtual tb_grf_l2_if vif, longint unsigned seed);
    super.new(vif, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Line of L2 set SET with tag TAG
  static function tb_l2_line_t line_at(int set, int tag);
    return {GRF_L2_TAG_W'(tag), GRF_L2_SET_W'(set)};
  endfunction

  function void print_figure(string name, real value);
    $display("FIGURE %s %0.3f", name, value);
  endfunction

  function void target(string name, real value, real limit, bit at_most);
    bit met;
    met = at_most ? value <= limit : value >= limit;
    $display("TARGET %s %0.3f %s %0.3f %s", name, value, at_most ? "<=" : ">=", limit,
             tb_l2_board::choose(met, "met", "MISSED"));
    if (!met) fail($sformatf("target %s missed: %0.3f", name, value));
  endfunction

  // Reads LINE and waits for its CompAck. GRANT and MISS are checked unless
  // negative.
  task fetch(tb_l2_line_t line, bit is_unique, int grant, int miss, string what);
    int            txn;
    tb_l2_lsu_read read;
    txn = lsu.read(line, is_unique);
    if (txn == TB_L2_NONE) begin
      fail($sformatf("%s: no read txn free", what));
      return;
    end
    read = lsu.reads[txn];
    wait_read(txn, what);
    if (!read.filled) return;
    if (grant >= 0 && !read.error && read.grant != grant) begin
      fail($sformatf("%s: line %h granted %0d, expected %0d", what, line, read.grant, grant));
    end
    if (miss >= 0 && read.home_read != miss) begin
      fail($sformatf("%s: line %h %s in the L2, expected a %s", what, line,
                     tb_l2_board::choose(read.home_read, "missed", "hit"),
                     tb_l2_board::choose(miss != 0, "miss", "hit")));
    end
  endtask

  // A snoop of the home from another core; waits until it is answered
  task home_snoop(tb_l2_line_t line, bit is_unique, output int resp, input longint at = 0);
    tb_l2_home_txn txn;
    longint        start;
    txn   = home.core_request(line, is_unique, is_unique ? GRF_SNP_UNIQUE : GRF_SNP_SHARED, at);
    start = board.cycle;
    while (txn.state != HTXN_DONE) begin
      @(posedge vif.clk);
      if (board.cycle - start > TB_L2_WAIT_LIMIT) begin
        fail($sformatf("home snoop of line %h not answered", line));
        resp = TB_L2_NONE;
        return;
      end
    end
    resp = txn.snoop == null ? TB_L2_NONE : txn.snoop.resp;
  endtask

  // l2_irq between edges, two cycles after the change that moves it
  task expect_irq(bit expected, string what);
    wait_cycles(2);
    @(negedge vif.clk);
    if (vif.l2_irq !== expected) fail($sformatf("l2_irq is %b %s", vif.l2_irq, what));
  endtask

  task wait_parked(int count, string what);
    longint start;
    start = board.cycle;
    while (lsu.parked_taken < count) begin
      @(posedge vif.clk);
      if (board.cycle - start > 2000) begin
        fail($sformatf("%s: %0d snoops parked, %0d expected", what, lsu.parked_taken, count));
        return;
      end
    end
  endtask

  task expect_resp(int resp, int expected, string what);
    if (resp != expected) fail($sformatf("%s: the L2 answered the home %0d, expected %0d", what, resp, expected));
  endtask

  task make_entry(int idx, tb_l2_line_t line, bit store, int expected, string what, bit keep = 1'b1);
    bit granted;
    if (!lsu.request_entry(idx, line, store, 0, keep)) begin
      fail($sformatf("%s: entry %0d cannot be requested", what, idx));
      return;
    end
    wait_entry_answer(what, granted);
    if (expected >= 0 && granted != expected) begin
      fail($sformatf("%s: %s entry %0d of line %h %s", what, tb_l2_board::choose(store, "store", "load"), idx,
                     line, granted ? "granted" : "refused"));
    end
    wait_cycles(2);
  endtask

  task release_all();
    lsu.knobs.manual_release  = 1'b0;
    lsu.knobs.release_on_park = 1'b0;
    foreach (lsu.entries[i]) if (lsu.entries[i].valid) lsu.release_entry(i);
  endtask

  // Another core takes every line, so that memory ends with the latest data
  // of each, and the LSU and the L2 hold nothing.
  task sweep(string what);
    tb_l2_line_t all[$];
    int          resp;
    release_all();
    foreach (home.lines[line]) all.push_back(line);
    foreach (lsu.l1_state[line]) if (!home.lines.exists(line)) all.push_back(line);
    foreach (all[i]) begin
      if (home.lines.exists(all[i]) && home.lines[all[i]].l2 == TB_L2_DIR_I && lsu.state_of(all[i]) == GRF_MESI_I)
        continue;
      home_snoop(all[i], 1'b1, resp);
    end
    wait_idle(what);
    foreach (all[i]) begin
      if (home.read_memory(all[i]) != board.latest(all[i])) begin
        fail($sformatf("%s: memory of line %h lacks its latest data", what, all[i]));
      end
      if (lsu.state_of(all[i]) != GRF_MESI_I) fail($sformatf("%s: the L1 still holds line %h", what, all[i]));
    end
  endtask

  // Checks at the end of every test
  task finish(string what);
    sweep(what);
    lsu.check_credits_home(what);
    if (home.l2_credits[TB_L2_CH_REQ] != GRF_L2_REQ_CREDITS || home.l2_credits[TB_L2_CH_RSP] != GRF_L2_RSP_CREDITS ||
        home.l2_credits[TB_L2_CH_DAT] != GRF_L2_DAT_CREDITS) begin
      fail($sformatf("%s: the home has not returned every credit", what));
    end
    if (home.home_credits[TB_L2_CH_SNP] != GRF_L2_SNP_CREDITS ||
        home.home_credits[TB_L2_CH_RSPIN] != GRF_L2_RSPIN_CREDITS ||
        home.home_credits[TB_L2_CH_DATIN] != GRF_L2_DATIN_CREDITS) begin
      fail($sformatf("%s: the L2 holds %0d SNP, %0d RSP-in and %0d DAT-in credits of the home", what,
                     GRF_L2_SNP_CREDITS - home.home_credits[TB_L2_CH_SNP],
                     GRF_L2_RSPIN_CREDITS - home.home_credits[TB_L2_CH_RSPIN],
                     GRF_L2_DATIN_CREDITS - home.home_credits[TB_L2_CH_DATIN]));
    end
    check_counters(what);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  task main();
    int value;
    if (!$value$plusargs("test=%s", test)) test = "read";
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    $display("tb: test %s, seed %0d", test, seed);

    lsu.drive_idle();
    home.drive_idle();
    apb.drive_idle();
    fork
      clock_loop();
    join_none
    reset_l2(8);
    wait_ready();

    case (test)
      "read":                 test_read();
      "writeback":            test_writeback();
      "snoop":                test_snoop();
      "recall":               test_recall();
      "ent_order":            test_ent_order();
      "park":                 test_park();
      "dr32":                 test_dr32();
      "dr33":                 test_dr33();
      "dr34":                 test_dr34();
      "dr35":                 test_dr35();
      "fig_hit":              test_fig_hit();
      "reset":                test_reset();
      "fill_err":             test_fill_err();
      "regs":                 test_regs();
      "random":               test_random(0);
      "random_set":           test_random(1);
      "backpressure":         test_random(2);
      "wb_snoop_late_credit": test_wb_snoop_late_credit();
      "marked_wb_race":       test_marked_wb_race();
      "marked_shared_i":      test_marked_shared_i();
      "marked_atonce_credit": test_marked_atonce_credit();
      default:                fail($sformatf("unknown test %s", test));
    endcase

    report();
    if (board.errors > 0) $fatal(1, "tb: TEST FAILED %s, %0d errors", test, board.errors);
    $display("tb: TEST PASSED %s", test);
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Reads: hits and misses
  // --------------------------------------------------------------------------

  task test_read();
    tb_l2_line_t a;
    tb_l2_line_t b;
    tb_l2_line_t c;
    a = line_at(5, 1);
    b = line_at(6, 1);
    c = line_at(7, 1);
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;

    // Miss granted E, then hits on the L2's E copy
    fetch(a, 1'b0, GRF_GRANT_E, 1, "first read of a line");
    void'(lsu.evict(a));
    fetch(a, 1'b0, GRF_GRANT_E, 0, "ReadShared hit on E");
    void'(lsu.evict(a));
    fetch(a, 1'b1, GRF_GRANT_E, 0, "ReadUnique hit on E");

    // Home grants S: hits are S and a ReadUnique goes to the home
    home.share_with_others(b);
    fetch(b, 1'b0, GRF_GRANT_S, 1, "ReadShared granted S by the home");
    void'(lsu.evict(b));
    fetch(b, 1'b0, GRF_GRANT_S, 0, "ReadShared hit on S");
    fetch(b, 1'b1, GRF_GRANT_E, 1, "ReadUnique of a line held in S");
    void'(lsu.evict(b));
    fetch(b, 1'b0, GRF_GRANT_E, 0, "ReadShared hit after the upgrade");

    // Home grants M: the LSU gets E
    home.knobs.grant_m = 100;
    fetch(c, 1'b1, GRF_GRANT_E, 1, "ReadUnique granted M by the home");
    void'(lsu.store(c));
    void'(lsu.evict(c));
    wait_idle("write-back of c");
    fetch(c, 1'b0, GRF_GRANT_E, 0, "ReadShared hit on the written-back line");

    // Another core writes a line the L2 holds; the next read misses
    home.knobs.grant_m = 0;
    void'(lsu.evict(b));
    wait_idle("before the write of another core");
    void'(home.core_request(b, 1'b1));
    wait_idle("write of another core");
    fetch(b, 1'b0, -1, 1, "read after another core wrote the line");

    // Reads of eight lines in flight together
    for (int k = 0; k < TB_L2_READS; k++) void'(lsu.read(line_at(40 + k, 2), k % 2 == 1));
    wait_idle("eight reads");
    finish("read");
  endtask

  // --------------------------------------------------------------------------
  // LSU write-backs
  // --------------------------------------------------------------------------

  task test_writeback();
    tb_l2_line_t a;
    tb_l2_line_t b;
    int          resp;
    int          seen;
    a = line_at(9, 2);
    b = line_at(10, 2);
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;

    // Written back: WbAck, record I, and an entry of the line is refused
    fetch(a, 1'b1, GRF_GRANT_E, 1, "read before the write-back");
    void'(lsu.store(a));
    void'(lsu.evict(a));
    wait_idle("write-back");
    if (lsu.writebacks_acked != 1) fail("the WriteBack got no WbAck");
    make_entry(0, a, 1'b0, 0, "entry of a written-back line", 1'b0);

    // A home snoop is answered by the L2 from its own data
    seen = lsu.snoops_taken;
    home_snoop(a, 1'b0, resp);
    if (lsu.snoops_taken != seen) fail("snoop of a line with L1 record I reached the LSU");
    expect_resp(resp, GRF_SNPRESP_S_D, "SnpShared of a dirty line the L1 does not hold");
    fetch(a, 1'b0, GRF_GRANT_S, 0, "ReadShared hit after the downgrade");

    // A written-back line hits with the written data, E because the L2 holds M
    fetch(b, 1'b1, GRF_GRANT_E, 1, "read of b");
    void'(lsu.store(b));
    void'(lsu.evict(b));
    wait_idle("write-back of b");
    fetch(b, 1'b0, GRF_GRANT_E, 0, "ReadShared hit on a written-back line");

    // The L1 holds b clean and the L2 dirty: the LSU answers I and the L2 sends its data
    seen = lsu.snoops_taken;
    home_snoop(b, 1'b1, resp);
    if (lsu.snoops_taken != seen + 1) fail("SnpUnique of a line the L1 may hold did not reach the LSU");
    expect_resp(resp, GRF_SNPRESP_I_D, "SnpUnique of a dirty L2 line held clean by the L1");

    // Write-backs of eight lines in flight together
    for (int k = 0; k < TB_L2_WBS; k++) fetch(line_at(60 + k, 3), 1'b1, GRF_GRANT_E, 1, "read before the burst");
    for (int k = 0; k < TB_L2_WBS; k++) begin
      void'(lsu.store(line_at(60 + k, 3)));
      void'(lsu.evict(line_at(60 + k, 3), 0));
    end
    wait_idle("eight write-backs");
    finish("writeback");
  endtask

  // --------------------------------------------------------------------------
  // Home snoops
  // --------------------------------------------------------------------------

  task test_snoop();
    tb_l2_line_t line;
    int          resp;
    int          seen;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;

    // Dirty in the L1: SnpShared answered S_D with the LSU's data
    line = line_at(12, 4);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before SnpShared");
    void'(lsu.store(line));
    home_snoop(line, 1'b0, resp);
    expect_resp(resp, GRF_SNPRESP_S_D, "SnpShared of a line dirty in the L1");
    if (lsu.state_of(line) != GRF_MESI_S) fail("the L1 copy is not S after SnpShared");

    // Clean everywhere: SnpUnique answered without data
    line = line_at(13, 4);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before SnpUnique");
    home_snoop(line, 1'b1, resp);
    if (!(resp inside {GRF_SNPRESP_I, GRF_SNPRESP_I_D})) expect_resp(resp, GRF_SNPRESP_I, "SnpUnique of a clean line");

    // Dirty in the L2 only: the L2's data goes to the home
    home.knobs.grant_m = 100;
    line = line_at(14, 4);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read granted M");
    home_snoop(line, 1'b1, resp);
    expect_resp(resp, GRF_SNPRESP_I_D, "SnpUnique of a line M in the L2 and clean in the L1");
    home.knobs.grant_m = 0;

    // Queued WriteBack: the LSU answers with its data and cancels it
    line = line_at(15, 4);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the queued WriteBack");
    void'(lsu.store(line));
    void'(lsu.evict(line, 200));
    home_snoop(line, 1'b1, resp);
    expect_resp(resp, GRF_SNPRESP_I_D, "SnpUnique meeting a queued WriteBack");
    if (lsu.wb_of(line) != null) fail("the queued WriteBack was not cancelled");

    // Sent WriteBack whose beats wait: the LSU answers I_WB and the L2 answers with data
    line = line_at(16, 4);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the sent WriteBack");
    void'(lsu.store(line));
    lsu.knobs.wb_beat_delay = 40;
    void'(lsu.evict(line, 0));
    wait_cycles(3);
    home_snoop(line, 1'b1, resp);
    lsu.knobs.wb_beat_delay = 0;
    expect_resp(resp, GRF_SNPRESP_I_D, "SnpUnique meeting a sent WriteBack");
    if (lsu.last_snoop == null || lsu.last_snoop.line != line || lsu.last_snoop.resp != GRF_SNPRESP_I_WB) begin
      fail("the snoop meeting a sent WriteBack was not answered I_WB by the LSU");
    end
    wait_idle("sent WriteBack");

    // A line the L2 never held
    seen = lsu.snoops_taken;
    home_snoop(line_at(17, 4), 1'b0, resp);
    expect_resp(resp, GRF_SNPRESP_I, "snoop of a line never read");
    if (lsu.snoops_taken != seen) fail("snoop of a line the L2 never held reached the LSU");

    // Held in S by the L1: SnpShared answered S or I without data
    line = line_at(18, 4);
    home.share_with_others(line);
    fetch(line, 1'b0, GRF_GRANT_S, 1, "read granted S");
    home_snoop(line, 1'b0, resp);
    if (!(resp inside {GRF_SNPRESP_S, GRF_SNPRESP_I})) expect_resp(resp, GRF_SNPRESP_S, "SnpShared of a line in S");

    // LSU read and home snoop of one line, in both orders, a cycle apart.
    // The CompAck waits, so a snoop behind a hit must wait for it.
    lsu.knobs.compack_min = 20;
    lsu.knobs.compack_max = 30;
    for (int d = -4; d <= 4; d++) begin
      longint at;
      line = line_at(80 + d + 4, 5);
      fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the sweep");
      void'(lsu.evict(line));
      wait_idle("before a read and a snoop");
      at = board.cycle + 4;
      void'(lsu.read(line, 1'b0, TB_L2_NONE, at));
      void'(home.core_request(line, 1'b1, GRF_SNP_UNIQUE, at + d));
      wait_idle("read and snoop of one line");
    end
    lsu.knobs.compack_min = 1;
    lsu.knobs.compack_max = 12;
    finish("snoop");
  endtask

  // --------------------------------------------------------------------------
  // Recalls
  // --------------------------------------------------------------------------

  // Fills the eight ways of SET with lines the L1 holds, then misses a ninth.
  task recall_round(int set, int mode, string what);
    tb_l2_line_t lines[9];
    int          recalls;
    int          victim;
    for (int k = 0; k < 9; k++) lines[k] = line_at(set, 200 + k);
    for (int k = 0; k < 8; k++) begin
      fetch(lines[k], 1'b1, GRF_GRANT_E, 1, what);
      if (mode >= 1) void'(lsu.store(lines[k]));
    end
    if (mode == 2) begin
      lsu.knobs.wb_beat_delay = 60;
      for (int k = 0; k < 8; k++) void'(lsu.evict(lines[k], 0));
      wait_cycles(4);
    end
    recalls = lsu.recalls_taken;
    fetch(lines[8], 1'b0, -1, 1, what);
    lsu.knobs.wb_beat_delay = 0;
    wait_idle(what);
    if (lsu.recalls_taken != recalls + 1) begin
      fail($sformatf("%s: %0d recalls for one miss into a full set", what, lsu.recalls_taken - recalls));
      return;
    end
    victim = TB_L2_NONE;
    for (int k = 0; k < 8; k++) if (lines[k] == lsu.last_recall_line) victim = k;
    if (victim == TB_L2_NONE) fail($sformatf("%s: recall of line %h, not in the set", what, lsu.last_recall_line));
    if (lsu.last_snoop.resp != (mode == 0 ? GRF_SNPRESP_I : mode == 1 ? GRF_SNPRESP_I_D : GRF_SNPRESP_I_WB)) begin
      fail($sformatf("%s: the recall was answered %0d", what, lsu.last_snoop.resp));
    end
    board.hit($sformatf("l2_recall_%0d", lsu.last_snoop.resp));
    if (victim != TB_L2_NONE) fetch(lines[victim], 1'b0, -1, 1, {what, ", victim read again"});
  endtask

  task test_recall();
    tb_l2_line_t lines[9];
    longint      acked;
    int          recalls;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;
    recall_round(21, 0, "recall answered I");
    recall_round(22, 1, "recall answered I_D");
    recall_round(23, 2, "recall answered I_WB");

    // Seven fills not yet acknowledged: the recall of one waits for its CompAck
    for (int k = 0; k < 9; k++) lines[k] = line_at(24, 300 + k);
    lsu.knobs.compack_min = 150;
    lsu.knobs.compack_max = 150;
    for (int k = 1; k < 8; k++) void'(lsu.read(lines[k], 1'b1));
    for (int k = 1; k < 8; k++) begin
      for (int txn = 0; txn < TB_L2_READS; txn++) begin
        if (lsu.reads[txn].busy && lsu.reads[txn].line == lines[k]) wait_fill(txn, "fill of an unacknowledged line");
      end
    end
    lsu.knobs.compack_min = 1;
    lsu.knobs.compack_max = 3;
    fetch(lines[0], 1'b1, GRF_GRANT_E, 1, "eighth line of the set");
    recalls = lsu.recalls_taken;
    fetch(lines[8], 1'b1, GRF_GRANT_E, 1, "miss whose victim has an unacknowledged fill");
    wait_idle("recall behind a CompAck");
    if (lsu.recalls_taken != recalls + 1) fail("no recall for a miss into a full set");
    acked = lsu.fill_acked.exists(lsu.last_recall_line) ? lsu.fill_acked[lsu.last_recall_line] : -1;
    if (acked >= 0 && lsu.last_recall_cycle > acked) board.hit("l2_recall_after_compack");
    lsu.knobs.compack_max = 12;
    finish("recall");
  endtask

  // --------------------------------------------------------------------------
  // Entry request and snoop of one line, in both orders
  // --------------------------------------------------------------------------

  task test_ent_order();
    tb_l2_line_t line;
    tb_l2_line_t other;
    longint      at;
    bit          granted;
    int          trial;
    int          grants_seen;
    int          refusals_seen;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;

    // At an idle L2 the answer is at the port 4 cycles after the request
    line = line_at(30, 6);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the idle request");
    wait_idle("before the idle request");
    void'(lsu.request_entry(0, line, 1'b0, 0, 1'b0));
    while (!lsu.ent_sent) @(posedge vif.clk);
    at = lsu.ent_sent_cycle;
    wait_entry_answer("idle request", granted);
    if (!granted) fail("entry request at an idle L2 refused");
    print_figure("l2_entry_answer_cycles", lsu.ent_last_cycle - at);
    if (lsu.ent_last_cycle - at != 4) fail($sformatf("entry answer %0d cycles after the request at an idle L2, not 4",
                                                      lsu.ent_last_cycle - at));
    wait_idle("idle request");

    // Free and request of one index in one cycle: the free is applied first
    other = line_at(31, 6);
    fetch(other, 1'b1, GRF_GRANT_E, 1, "read of the second line");
    lsu.knobs.manual_release = 1'b1;
    make_entry(3, line, 1'b0, 1, "entry before the free");
    at = board.cycle + 3;
    lsu.entries[3].valid     = 1'b0;
    lsu.entries[3].releasing = 1'b1;
    lsu.queue_free(3, at);
    lsu.ent_pending = 1'b1;
    lsu.ent_sent    = 1'b0;
    lsu.ent_idx     = 3;
    lsu.ent_line    = other;
    lsu.ent_store   = 1'b1;
    lsu.ent_keep    = 1'b1;
    lsu.ent_at      = at;
    wait_entry_answer("request in the cycle of the free", granted);
    if (!granted) fail("request of an index freed in the same cycle refused");
    release_all();
    wait_idle("free and request");

    // Sweep of the request against the snoop for the four kinds of pair
    lsu.knobs.answer_min = 15;
    lsu.knobs.answer_max = 15;
    lsu.knobs.entry_life_min = 20;
    lsu.knobs.entry_life_max = 20;
    trial = 0;
    for (int kind = 0; kind < 4; kind++) begin
      bit is_unique;
      bit store_entry;
      is_unique     = kind < 2;
      store_entry   = kind % 2 == 1;
      grants_seen   = 0;
      refusals_seen = 0;
      for (int d = -8; d <= 8; d++) begin
        int     resp;
        line = line_at(64 + trial % 256, 400 + trial);
        trial++;
        fetch(line, 1'b1, GRF_GRANT_E, 1, "read before a pair");
        wait_idle("before a pair");
        at = board.cycle + 10;
        void'(lsu.request_entry(trial % TB_L2_ENTRIES, line, store_entry, at));
        home_snoop(line, is_unique, resp, at - d);
        wait_entry_answer("pair", granted);
        wait_idle("pair");
        if (granted) grants_seen++;
        else refusals_seen++;
        if (d == -8 && !granted) fail($sformatf("request 8 cycles ahead of the snoop refused (pair %0d)", kind));
        if (d == 8 && granted) fail($sformatf("request 8 cycles behind the snoop granted (pair %0d)", kind));
      end
      print_figure($sformatf("l2_pair_%s_%s_grants", is_unique ? "unique" : "shared",
                             tb_l2_board::choose(store_entry, "store", "load")), grants_seen);
    end
    lsu.knobs.answer_min = 1;
    lsu.knobs.answer_max = 12;
    finish("ent_order");
  endtask

  // --------------------------------------------------------------------------
  // Marked snoops: park and release
  // --------------------------------------------------------------------------

  // Parks a snoop of LINE in entry IDX, holds it HOLD cycles, releases it
  // and checks the answer to the home.
  task park_case(int idx, tb_l2_line_t line, bit store_entry, bit is_unique, int expected, string what,
                 int hold = 30);
    tb_l2_home_txn txn;
    int            parked;
    longint        start;
    make_entry(idx, line, store_entry, 1, what);
    parked = lsu.parked_taken;
    txn    = home.core_request(line, is_unique, is_unique ? GRF_SNP_UNIQUE : GRF_SNP_SHARED);
    start  = board.cycle;
    while (lsu.parked_taken == parked && board.cycle - start < 200) @(posedge vif.clk);
    if (lsu.parked_taken == parked) begin
      fail($sformatf("%s: the snoop did not park", what));
      release_all();
      return;
    end
    wait_cycles(hold);
    if (txn.snoop == null || txn.snoop.responded) fail($sformatf("%s: the home got an answer before the release",
                                                                   what));
    lsu.release_entry(idx);
    while (txn.state != HTXN_DONE && board.cycle - start < 2000) @(posedge vif.clk);
    if (txn.snoop != null && txn.snoop.resp != expected) begin
      fail($sformatf("%s: released answer forwarded as %0d, expected %0d", what, txn.snoop.resp, expected));
    end
    wait_idle(what);
  endtask

  task test_park();
    tb_l2_line_t line;
    tb_l2_line_t other;
    int          resp;
    int          seen;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;
    lsu.knobs.manual_release = 1'b1;

    line = line_at(33, 7);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read");
    park_case(1, line, 1'b1, 1'b1, GRF_SNPRESP_I_D, "SnpUnique on a store entry");

    line = line_at(34, 7);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read");
    park_case(2, line, 1'b0, 1'b1, GRF_SNPRESP_I, "SnpUnique on a load entry, clean everywhere");

    line = line_at(35, 7);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read");
    park_case(3, line, 1'b1, 1'b0, GRF_SNPRESP_S_D, "SnpShared on a store entry");

    home.knobs.grant_m = 100;
    line = line_at(36, 7);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read granted M");
    park_case(4, line, 1'b0, 1'b1, GRF_SNPRESP_I_D, "SnpUnique on a load entry, L2 dirty");
    home.knobs.grant_m = 0;

    // A downgrade on a load entry is not marked and is served at once
    line = line_at(37, 7);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read");
    make_entry(5, line, 1'b0, 1, "load entry");
    seen = lsu.parked_taken;
    home_snoop(line, 1'b0, resp);
    if (lsu.parked_taken != seen) fail("SnpShared on a load entry parked");
    if (lsu.last_snoop == null || lsu.last_snoop.line != line || lsu.last_snoop.mark) begin
      fail("SnpShared on a load entry did not reach the LSU unmarked");
    end
    release_all();
    wait_idle("SnpShared on a load entry");
    lsu.knobs.manual_release = 1'b1;

    // Free against the snoop: a snoop decided before the free is applied is
    // still marked and the LSU serves it at once
    for (int d = -6; d <= 2; d++) begin
      longint at;
      line = line_at(40 + d + 6, 8);
      fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the free");
      make_entry(6, line, 1'b0, 1, "entry before the free");
      at = board.cycle + 8;
      lsu.release_entry(6, at);
      void'(home.core_request(line, 1'b1, GRF_SNP_UNIQUE, at + d));
      wait_idle("free against the snoop");
    end

    // Entry index reused for another line while its marked snoop waits for a
    // SNP credit
    for (int k = 0; k < GRF_L2_UP_SNP_CREDITS; k++) begin
      home.share_with_others(line_at(50 + k, 8));
      fetch(line_at(50 + k, 8), 1'b0, GRF_GRANT_S, 1, "read to use SNP credits");
    end
    line  = line_at(60, 8);
    other = line_at(61, 8);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read");
    fetch(other, 1'b1, GRF_GRANT_E, 1, "read");
    make_entry(7, line, 1'b1, 1, "store entry before reuse");
    lsu.knobs.hold_snp_credits = 1'b1;
    for (int k = 0; k < GRF_L2_UP_SNP_CREDITS; k++) begin
      void'(home.core_request(line_at(50 + k, 8), 1'b0, GRF_SNP_SHARED));
    end
    wait_cycles(60);
    seen = lsu.snoops_taken;
    void'(home.core_request(line, 1'b1, GRF_SNP_UNIQUE));
    wait_cycles(20);
    if (lsu.snoops_taken != seen) fail("snoop sent to the LSU without a SNP credit");
    lsu.release_entry(7);
    wait_cycles(6);
    make_entry(7, other, 1'b0, 1, "entry index reused for another line");
    lsu.knobs.hold_snp_credits = 1'b0;
    wait_cycles(40);
    if (lsu.last_snoop == null || lsu.last_snoop.line != line || !lsu.last_snoop.mark || !lsu.last_snoop.at_once) begin
      fail("the marked snoop for a reused entry was not served at once");
    end
    release_all();
    wait_idle("reused entry");
    finish("park");
  endtask

  // --------------------------------------------------------------------------
  // Design review cases at the L2's ports
  // --------------------------------------------------------------------------

  // DR-32: a downgrade parked in the cycle its last older store is written
  task test_dr32();
    tb_l2_line_t line;
    int          resp;
    home.knobs.grant_s_alone = 0;
    lsu.knobs.manual_release  = 1'b1;
    lsu.knobs.release_on_park = 1'b1;
    for (int k = 0; k < 8; k++) begin
      tb_l2_home_txn txn;
      line = line_at(90 + k, 9);
      home.knobs.grant_m = k % 2 == 0 ? 0 : 100;
      lsu.knobs.release_max = 1 + k / 2;
      fetch(line, 1'b1, GRF_GRANT_E, 1, "read before DR-32");
      make_entry(k, line, 1'b1, 1, "store entry of DR-32");
      home_snoop(line, 1'b0, resp);
      expect_resp(resp, GRF_SNPRESP_S_D, "DR-32 released downgrade");
      if (home.read_memory(line) != lsu.l1_data[line]) fail("DR-32: the home lacks the released store");
      wait_idle("DR-32");
    end
    lsu.knobs.release_max = 6;
    finish("dr32");
  endtask

  // DR-33: a parked invalidation and a younger store to another line of its L1 set
  task test_dr33();
    tb_l2_line_t line;
    tb_l2_line_t other;
    tb_l2_home_txn txn;
    int          resp;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;
    lsu.knobs.manual_release = 1'b1;
    for (int k = 0; k < 4; k++) begin
      line  = line_at(64 * k + 5, 10);
      other = line_at(64 * k + 5 + 128, 10);
      fetch(line, 1'b1, GRF_GRANT_E, 1, "read before DR-33");
      make_entry(k, line, 1'b1, 1, "store entry of DR-33");
      txn = home.core_request(line, 1'b1, GRF_SNP_UNIQUE);
      wait_cycles(20);
      fetch(other, 1'b1, GRF_GRANT_E, 1, "read of another line of the L1 set while parked");
      void'(lsu.store(other));
      for (int m = 0; m < 8; m++) begin
        fetch(line_at(64 * k + 5, 30 + m), 1'b0, -1, 1, "fill of the L1 and L2 sets while parked");
        void'(lsu.evict(line_at(64 * k + 5, 30 + m)));
      end
      if (txn.snoop.responded) fail("DR-33: the parked snoop was answered before its release");
      lsu.release_entry(k);
      wait_idle("DR-33 release");
      if (txn.snoop.resp != GRF_SNPRESP_I_D) fail($sformatf("DR-33: released invalidation answered %0d",
                                                             txn.snoop.resp));
      home_snoop(other, 1'b1, resp);
      expect_resp(resp, GRF_SNPRESP_I_D, "DR-33 younger store");
    end
    finish("dr33");
  endtask

  // DR-34: releases while the home withholds RSP-out credits from the L2
  task test_dr34();
    tb_l2_line_t lines[3];
    tb_l2_home_txn txns[3];
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;
    lsu.knobs.manual_release = 1'b1;
    for (int round = 0; round < 2; round++) begin
      int parked;
      for (int k = 0; k < 3; k++) begin
        lines[k] = line_at(110 + 4 * round + k, 11);
        fetch(lines[k], 1'b1, GRF_GRANT_E, 1, "read before DR-34");
        make_entry(k, lines[k], 1'b1, 1, "store entry of DR-34");
      end
      parked = lsu.parked_taken;
      for (int k = 0; k < 2 + round; k++) txns[k] = home.core_request(lines[k], 1'b1, GRF_SNP_UNIQUE);
      wait_parked(parked + 2 + round, "DR-34 parks");

      // The home keeps RSP-out credits back while CompAcks want them
      home.hold_until[TB_L2_CH_RSP] = board.cycle + 400;
      for (int k = 0; k < 6; k++) void'(lsu.read(line_at(120 + 8 * round + k, 11), 1'b0));
      wait_cycles(150);
      for (int k = 0; k < 2 + round; k++) lsu.release_entry(k);
      wait_cycles(100);
      for (int k = 0; k < 2 + round; k++) begin
        if (!txns[k].snoop.responded && round == 0) fail("DR-34: released answer not forwarded while credits are held");
      end
      release_all();
      wait_idle("DR-34");
      lsu.knobs.manual_release = 1'b1;
    end
    print_figure("l2_forwards_checked", home.forwards_checked);
    finish("dr34");
  endtask

  // DR-35: seven pinned ways, the PLRU way among them, and a miss into the set
  task test_dr35();
    tb_l2_line_t lines[9];
    longint      start;
    int          recalls;
    int          txn;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;
    lsu.knobs.manual_release = 1'b1;
    for (int k = 0; k < 9; k++) lines[k] = line_at(140, 500 + k);
    for (int k = 0; k < 8; k++) fetch(lines[k], 1'b1, GRF_GRANT_E, 1, "read before DR-35");
    for (int k = 0; k < 7; k++) make_entry(k, lines[k], 1'b0, 1, "pin of DR-35");
    make_entry(7, lines[7], 1'b0, 0, "eighth pin of one L2 set", 1'b0);
    make_entry(0, lines[0], 1'b1, 1, "store entry on a way already pinned");
    board.hit("l2_set_pins_max");

    recalls = lsu.recalls_taken;
    start   = board.cycle;
    txn     = lsu.read(lines[8], 1'b1);
    wait_read(txn, "DR-35 miss", 3000);
    print_figure("l2_dr35_miss_cycles", board.cycle - start);
    if (lsu.recalls_taken != recalls + 1 || lsu.last_recall_line != lines[7]) begin
      fail($sformatf("DR-35: the miss recalled line %h, the only unpinned line is %h", lsu.last_recall_line,
                     lines[7]));
    end
    release_all();
    wait_idle("DR-35");
    finish("dr35");
  endtask

  // DR-36: first beat of a hit at an idle L2, and hits streaming
  task test_fig_hit();
    tb_l2_line_t lines[TB_L2_READS];
    int          worst;
    longint      first;
    longint      last;
    longint      sent;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;
    lsu.knobs.credit_max     = 1;
    for (int k = 0; k < TB_L2_READS; k++) lines[k] = line_at(150 + 37 * k, 12);
    for (int k = 0; k < TB_L2_READS; k++) begin
      fetch(lines[k], 1'b0, GRF_GRANT_E, 1, "read before the figures");
      void'(lsu.evict(lines[k]));
    end
    wait_idle("before the first-beat figure");

    // One hit at a time
    worst = 0;
    for (int k = 0; k < TB_L2_READS; k++) begin
      int txn;
      txn = lsu.read(lines[k], 1'b0);
      wait_read(txn, "single hit");
      if (lsu.reads[txn].home_read) fail("single hit missed");
      if (lsu.reads[txn].first_beat - lsu.reads[txn].req_cycle > worst)
        worst = int'(lsu.reads[txn].first_beat - lsu.reads[txn].req_cycle);
      void'(lsu.evict(lines[k]));
      wait_idle("single hit");
    end
    print_figure("l2_hit_first_beat_worst", worst);
    target("l2_hit_first_beat", worst, GRF_L2_HIT_LATENCY, 1'b1);

    // Eight hits in consecutive cycles
    for (int k = 0; k < TB_L2_READS; k++) void'(lsu.read(lines[k], 1'b0, k));
    for (int k = 0; k < TB_L2_READS; k++) wait_read(k, "hit stream");
    first = lsu.reads[0].first_beat;
    last  = 0;
    sent  = lsu.reads[0].req_cycle;
    for (int k = 0; k < TB_L2_READS; k++) begin
      if (lsu.reads[k].home_read) fail("hit of the stream missed");
      if (lsu.reads[k].first_beat < first) first = lsu.reads[k].first_beat;
      if (lsu.reads[k].last_beat > last) last = lsu.reads[k].last_beat;
      if (lsu.reads[k].req_cycle > sent + k) fail("the stream's requests were not sent in consecutive cycles");
    end
    print_figure("l2_hit_stream_first_beat", first - sent);
    print_figure("l2_hit_stream_cycles_per_line", real'(last - first + 1) / TB_L2_READS);
    target("l2_hit_stream_cycles_per_line", real'(last - first + 1) / TB_L2_READS, 2.0, 1'b1);
    lsu.knobs.credit_max = 3;
    finish("fig_hit");
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic
  // --------------------------------------------------------------------------

  task random_knobs(int flavour);
    lsu.auto_run             = 1'b1;
    lsu.knobs.read_rate      = 30;
    lsu.knobs.store_rate     = 20;
    lsu.knobs.evict_rate     = 8;
    lsu.knobs.entry_rate     = flavour == 1 ? 15 : 8;
    lsu.knobs.max_lines      = 24;
    home.knobs.core_rate    = 25;
    home.knobs.entry_bias    = 40;
    home.knobs.grant_s_alone = 20;
    home.knobs.grant_m       = 50;
    if (flavour == 2) begin
      home.knobs.starve         = 3'b111;
      lsu.knobs.starve          = 3'b111;
      lsu.knobs.starve_on       = 40;
      home.knobs.credit_lat_max = 12;
      lsu.knobs.credit_max      = 10;
      lsu.knobs.answer_max      = 60;
      lsu.knobs.compack_max     = 40;
      home.knobs.lat_max        = 80;
    end
  endtask

  task stop_random(string what);
    lsu.auto_run          = 1'b0;
    home.knobs.core_rate = 0;
    home.knobs.starve     = '0;
    lsu.knobs.starve      = '0;
    release_all();
    wait_idle(what);
  endtask

  task test_reset();
    tb_l2_line_t line;
    tb_l2_line_t probe;
    random_knobs(0);
    for (int k = 0; k < 48; k++) begin
      lsu.pool.push_back(line_at(k % 6 + 200, 600 + k));
      home.pool.push_back(line_at(k % 6 + 200, 600 + k));
    end
    for (int round = 0; round < 3; round++) begin
      tb_l2_apb_access access;
      tb_l2_home_txn   snoop;
      int              txn;
      bit              granted;
      int              resp;
      wait_cycles(1500 + 700 * round);

      // Reset with every input toggling, then one of each transfer in the
      // first cycle after reset
      @(posedge vif.clk);
      #0.3;
      vif.rst_n = 1'b0;
      ready     = 1'b0;
      garbage   = 1'b1;
      lsu.reset_view();
      home.reset_view();
      apb.reset_view();
      board.clear_events();
      resets++;
      wait_cycles(5 + 7 * round);
      line  = line_at(250, 700 + round);
      probe = line_at(251, 700 + round);
      txn = lsu.read(line, 1'b0);
      void'(lsu.request_entry(0, probe, 1'b0, 0, 1'b0));
      snoop = home.core_request(probe, 1'b1, GRF_SNP_UNIQUE);
      access = apb.push(1'b0, GRF_L2_REG_ID, '0);
      @(negedge vif.clk);
      vif.rst_n     = 1'b1;
      release_cycle = board.cycle;
      wait_ready();
      wait_cycles(1);
      if (access.setup_cycle != ready_cycle) fail("the APB access did not start in the first cycle after reset");
      if (lsu.ent_sent_cycle != ready_cycle) fail("the entry request did not go in the first cycle after reset");
      if (lsu.reads[txn].req_cycle != ready_cycle) fail("the read did not go in the first cycle after reset");
      if (snoop.snoop == null || snoop.snoop.sent_cycle != ready_cycle) begin
        fail("the home snoop did not go in the first cycle after reset");
      end
      while (!access.done) @(posedge vif.clk);
      if (access.rdata != GRF_L2_ID_VALUE) fail($sformatf("ID read in the first cycle after reset gave %h",
                                                          access.rdata));
      wait_entry_answer("entry request after reset", granted);
      if (granted) fail("entry request of a line the L1 never held granted after reset");
      wait_read(txn, "read after reset");
      reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h0, "ERR_STATUS after reset with toggling inputs");
      reg_expect(GRF_L2_REG_ENABLE, 32'h3, 32'h3, "ENABLE after reset");
      reg_expect(GRF_L2_REG_CNT_CTRL, 32'h1, 32'h1, "CNT_CTRL after reset");
      board.hit("l2_first_cycle_access");
    end
    wait_cycles(2000);
    stop_random("reset");
    finish("reset");
  endtask

  // --------------------------------------------------------------------------
  // Fill errors
  // --------------------------------------------------------------------------

  task test_fill_err();
    tb_l2_line_t line;
    tb_l2_line_t lines[9];
    bit [31:0]   value;
    int          recalls;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;

    // Miss: the LSU's fill carries the error and the line is not installed
    line = line_at(160, 13);
    home.poison[line] = 1'b1;
    fetch(line, 1'b0, -1, 1, "miss with a fill error");
    if (lsu.state_of(line) != GRF_MESI_I) fail("error fill installed in the L1");
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h1, "ERR_STATUS after a fill error");
    reg_expect(GRF_L2_REG_ERR_ADDR_L, 32'hFFFF_FFC0, {line[25:0], 6'b0}, "ERR_ADDR_L of the fill error");
    reg_expect(GRF_L2_REG_ERR_ADDR_H, 32'hFFF, 32'(line[37:26]), "ERR_ADDR_H of the fill error");
    expect_irq(1'b0, "with IRQ_EN clear");
    reg_write(GRF_L2_REG_IRQ_EN, 32'h1);
    expect_irq(1'b1, "with FILL_ERR set and enabled");
    reg_write(GRF_L2_REG_ERR_STAT, 32'h1);
    expect_irq(1'b0, "after FILL_ERR was cleared");
    reg_write(GRF_L2_REG_IRQ_EN, 32'h0);
    home.poison.delete(line);
    fetch(line, 1'b0, GRF_GRANT_E, 1, "read after the error fill");

    // Upgrade: the L2 keeps its S copy
    line = line_at(161, 13);
    home.share_with_others(line);
    fetch(line, 1'b0, GRF_GRANT_S, 1, "read granted S");
    home.poison[line] = 1'b1;
    fetch(line, 1'b1, -1, 1, "upgrade with a fill error");
    home.poison.delete(line);
    fetch(line, 1'b0, GRF_GRANT_S, 0, "ReadShared after the failed upgrade");
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h1, "ERR_STATUS after the upgrade error");
    reg_write(GRF_L2_REG_ERR_STAT, 32'h1);

    // Miss with a recalled victim: the victim leaves and the error line is not installed
    for (int k = 0; k < 9; k++) lines[k] = line_at(162, 800 + k);
    for (int k = 0; k < 8; k++) begin
      fetch(lines[k], 1'b1, GRF_GRANT_E, 1, "read of the set");
      void'(lsu.store(lines[k]));
    end
    home.poison[lines[8]] = 1'b1;
    recalls = lsu.recalls_taken;
    fetch(lines[8], 1'b0, -1, 1, "miss with a victim and a fill error");
    wait_idle("victim of an error fill");
    if (lsu.recalls_taken != recalls + 1) fail("no recall for the victim of an error fill");
    home.poison.delete(lines[8]);
    fetch(lsu.last_recall_line, 1'b0, -1, 1, "victim of the error fill read again");
    fetch(lines[8], 1'b0, -1, 1, "error line read again");
    reg_read(GRF_L2_REG_ERR_STAT, value);
    if (value[0] !== 1'b1) fail("FILL_ERR not set by the victim case");
    reg_write(GRF_L2_REG_ERR_STAT, 32'h3);
    finish("fill_err");
  endtask

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  task test_regs();
    bit [31:0]   value;
    bit [11:0]   unmapped[$];
    tb_l2_line_t line;
    longint unsigned count;
    longint unsigned again;

    // Reset values
    reg_expect(GRF_L2_REG_ID, 32'hFFFF_FFFF, GRF_L2_ID_VALUE, "ID");
    reg_expect(GRF_L2_REG_ENABLE, 32'h3, 32'h3, "ENABLE reset");
    reg_expect(GRF_L2_REG_POWER, 32'h1, 32'h0, "POWER reset");
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h0, "ERR_STATUS reset");
    reg_expect(GRF_L2_REG_ERR_ADDR_L, 32'hFFFF_FFFF, 32'h0, "ERR_ADDR_L reset");
    reg_expect(GRF_L2_REG_ERR_ADDR_H, 32'hFFF, 32'h0, "ERR_ADDR_H reset");
    reg_expect(GRF_L2_REG_IRQ_EN, 32'h3, 32'h0, "IRQ_EN reset");
    reg_expect(GRF_L2_REG_CNT_CTRL, 32'h1, 32'h1, "CNT_CTRL reset");
    for (int n = 0; n < GRF_L2_EV_COUNT; n++) begin
      read_counter(n, count);
      if (n != GRF_L2_EV_CYCLES && count != 0) fail($sformatf("counter %0d reads %0d after reset", n, count));
      if (n == GRF_L2_EV_CYCLES && count == 0) fail("CYCLES does not count");
    end

    // Read-write and read-only
    reg_write(GRF_L2_REG_ENABLE, 32'h2);
    reg_expect(GRF_L2_REG_ENABLE, 32'h3, 32'h2, "ENABLE written");
    reg_write(GRF_L2_REG_POWER, 32'h1);
    reg_expect(GRF_L2_REG_POWER, 32'h1, 32'h1, "POWER written");
    reg_write(GRF_L2_REG_POWER, 32'h0);
    reg_write(GRF_L2_REG_IRQ_EN, 32'h3);
    reg_expect(GRF_L2_REG_IRQ_EN, 32'h3, 32'h3, "IRQ_EN written");
    reg_write(GRF_L2_REG_IRQ_EN, 32'h0);
    reg_write(GRF_L2_REG_ID, 32'hFFFF_FFFF);
    reg_expect(GRF_L2_REG_ID, 32'hFFFF_FFFF, GRF_L2_ID_VALUE, "ID after a write");
    reg_write(GRF_L2_REG_ERR_ADDR_L, 32'hFFFF_FFFF);
    reg_expect(GRF_L2_REG_ERR_ADDR_L, 32'hFFFF_FFFF, 32'h0, "ERR_ADDR_L after a write");
    reg_write(GRF_L2_REG_POWER_STAT, 32'hFFFF_FFFF);

    // ENABLE.GRANT clear: every entry request is refused
    line = line_at(170, 14);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the refused request");
    make_entry(0, line, 1'b0, 0, "request with ENABLE.GRANT clear", 1'b0);
    reg_write(GRF_L2_REG_ENABLE, 32'h3);
    make_entry(0, line, 1'b0, 1, "request with ENABLE.GRANT set", 1'b0);
    wait_idle("grant enable");

    // Unmapped addresses: PSLVERR, zero data, no effect
    unmapped = '{12'h024, 12'h0FC, 12'h100 + 12'(8 * GRF_L2_EV_COUNT), 12'h800, 12'hFFC};
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], value, 1'b1);
      if (value != 0) fail($sformatf("unmapped read of %h gave %h", unmapped[i], value));
      reg_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    reg_expect(GRF_L2_REG_ENABLE, 32'h3, 32'h3, "ENABLE after unmapped writes");
    reg_expect(GRF_L2_REG_POWER, 32'h1, 32'h0, "POWER after unmapped writes");
    reg_expect(GRF_L2_REG_IRQ_EN, 32'h3, 32'h0, "IRQ_EN after unmapped writes");
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h0, "ERR_STATUS after unmapped writes");

    // Error status: a fill error first, then a CompAck with no fill out
    line = line_at(171, 14);
    home.poison[line] = 1'b1;
    fetch(line, 1'b0, -1, 1, "read with a fill error");
    home.poison.delete(line);
    lsu.send_raw_rsp(GRF_RSP_COMPACK, 0, 5);
    wait_cycles(10);
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h3, "ERR_STATUS with both errors");
    reg_expect(GRF_L2_REG_ERR_ADDR_L, 32'hFFFF_FFC0, {line[25:0], 6'b0}, "ERR_ADDR_L keeps the first error");
    reg_write(GRF_L2_REG_IRQ_EN, 32'h2);
    expect_irq(1'b1, "with UP_PROTO set and enabled");
    reg_write(GRF_L2_REG_ERR_STAT, 32'h0);
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h3, "ERR_STATUS after writing zeros");
    reg_write(GRF_L2_REG_ERR_STAT, 32'h1);
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h2, "ERR_STATUS after clearing FILL_ERR");
    reg_write(GRF_L2_REG_ERR_STAT, 32'h2);
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h0, "ERR_STATUS after clearing UP_PROTO");
    expect_irq(1'b0, "with ERR_STATUS clear");
    reg_write(GRF_L2_REG_IRQ_EN, 32'h0);

    // An answer whose id has no snoop out
    lsu.send_raw_rsp(GRF_RSP_SNPRESP, GRF_SNPRESP_I, 6'h3F);
    wait_cycles(10);
    reg_expect(GRF_L2_REG_ERR_STAT, 32'h3, 32'h2, "ERR_STATUS after an answer with no snoop out");
    reg_write(GRF_L2_REG_ERR_STAT, 32'h3);

    // Counters: traffic, then the counts against the ports
    line = line_at(172, 14);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "counted miss");
    void'(lsu.evict(line));
    fetch(line, 1'b0, GRF_GRANT_E, 0, "counted hit");
    wait_idle("counted traffic");
    check_counters("counters after traffic");

    // Counters stopped, then cleared
    reg_write(GRF_L2_REG_CNT_CTRL, 32'h0);
    read_counter(GRF_L2_EV_CYCLES, count);
    void'(lsu.evict(line));
    fetch(line, 1'b0, GRF_GRANT_E, 0, "hit with the counters stopped");
    wait_idle("counters stopped");
    read_counter(GRF_L2_EV_CYCLES, again);
    if (again != count) fail("CYCLES counts with CNT_CTRL[0] clear");
    read_counter(GRF_L2_EV_HITS, again);
    if (again != board.events[GRF_L2_EV_HITS] - 1) fail("HITS counts with CNT_CTRL[0] clear");
    reg_write(GRF_L2_REG_CNT_CTRL, 32'h3);
    board.clear_events();
    for (int n = 0; n < GRF_L2_EV_COUNT; n++) begin
      read_counter(n, count);
      if (n != GRF_L2_EV_CYCLES && count != 0) fail($sformatf("counter %0d reads %0d after the clear", n, count));
      if (n == GRF_L2_EV_CYCLES && (count == 0 || count > 200)) fail($sformatf("CYCLES reads %0d after the clear",
                                                                              count));
    end
    reg_expect(GRF_L2_REG_CNT_CTRL, 32'h1, 32'h1, "CNT_CTRL after the clear");
    finish("regs");
  endtask

  // --------------------------------------------------------------------------
  // Random runs
  // --------------------------------------------------------------------------

  // FLAVOUR 0: lines over six L2 sets. 1: every line in one L2 set, with
  // more entries. 2: as 0, with every credit return of the home starved in
  // windows and slow answers and credits.
  task test_random(int flavour);
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    random_knobs(flavour);
    for (int k = 0; k < (flavour == 1 ? 16 : 60); k++) begin
      tb_l2_line_t line;
      line = flavour == 1 ? line_at(333, 900 + k) : line_at(k % 6 * 37 + 7, 900 + k / 6);
      lsu.pool.push_back(line);
      home.pool.push_back(line);
    end
    if (flavour == 0) begin
      home.knobs.flaky_rate = 3;
    end
    wait_cycles(cycles);
    home.knobs.flaky_rate = 0;
    stop_random("random");
    print_figure("l2_random_fills", lsu.fills_done);
    print_figure("l2_random_marked", lsu.marked_taken);
    print_figure("l2_random_recalls", lsu.recalls_taken);
    finish(test);
  endtask

  // --------------------------------------------------------------------------
  // Home snoops of dirty victims whose WriteBack waits for a REQ credit
  // --------------------------------------------------------------------------

  // Fourteen lines of one L2 set, so that misses evict dirty lines, while
  // the home returns REQ credits 1 to 40 cycles late and, every few cycles,
  // snoops a line that the directory gives to the L2. A victim stays with
  // the L2 at the home until its WriteBack arrives. The sweep at the end
  // checks that memory holds the latest data of every line.
  task test_wb_snoop_late_credit();
    int          cycles;
    int          latest;
    int          snooped;
    longint      start;
    tb_rand      pick;
    tb_l2_line_t set_lines[$];
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    if (!$value$plusargs("req_lat_max=%d", latest)) latest = 40;
    pick = new(seed, 64'hB1C);
    random_knobs(1);
    home.knobs.req_lat_min = latest > 0 ? 1 : 0;
    home.knobs.req_lat_max = latest;
    for (int k = 0; k < 14; k++) begin
      set_lines.push_back(line_at(401, 700 + k));
      lsu.pool.push_back(set_lines[k]);
      home.pool.push_back(set_lines[k]);
    end
    snooped = 0;
    start = board.cycle;
    while (board.cycle - start < cycles) begin
      tb_l2_line_t line;
      wait_cycles(pick.range(2, 16));
      line = set_lines[pick.below(set_lines.size())];
      if (home.l2_owns(line) && home.line_idle(line)) begin
        void'(home.core_request(line, pick.chance(1, 2)));
        snooped++;
      end
    end
    stop_random(test);
    print_figure("l2_wb_snoops_of_owned_lines", snooped);
    print_figure("l2_wb_writebacks", home.writebacks);
    finish(test);
  endtask

  `include "tb_l2_tests_wb_race.svh"
  `include "tb_l2_tests_shared_i.svh"
  `include "tb_l2_tests_atonce.svh"

endclass
