// ============================================================================
// tb_l2_tests_wb_race.svh : marked snoops served at once after a WriteBack
// ============================================================================

  // --------------------------------------------------------------------------
  // Marked snoop served at once after the LSU wrote the line back
  // --------------------------------------------------------------------------

  // Lines the LSU holds in S, whose snoops use up the SNP credits toward the LSU
  tb_l2_line_t wb_race_credit_lines[$];

  // Every SNP credit toward the LSU is used by a plain snoop and kept by the
  // LSU, so that a later snoop waits in the L2 until the credits come back.
  task wb_race_hold_snoops(string what);
    tb_l2_home_txn txns[$];
    longint        start;
    bit            busy;
    lsu.knobs.hold_snp_credits = 1'b1;
    foreach (wb_race_credit_lines[i]) begin
      txns.push_back(home.core_request(wb_race_credit_lines[i], 1'b0, GRF_SNP_SHARED));
    end
    start = board.cycle;
    do begin
      @(posedge vif.clk);
      busy = lsu.l2_credits[TB_L2_UP_SNP] != 0;
      foreach (txns[i]) busy |= txns[i].state != HTXN_DONE;
      if (busy && board.cycle - start > 1000) begin
        fail($sformatf("%s: %0d SNP credits left toward the LSU after the plain snoops", what,
                       lsu.l2_credits[TB_L2_UP_SNP]));
        return;
      end
    end while (busy);
  endtask

  // One race on LINE with entry IDX. DIRTY makes the L2's copy M at park.
  // HOLD is the LSU's wait from the snoop's arrival to its answer, and
  // BEAT_DELAY the wait from the WriteBack's REQ flit to its first beat.
  // SNOOP_FIRST has the snoop reach the LSU a cycle or two ahead of the
  // WriteBack's REQ flit, and behind it otherwise.
  task wb_race_case(int idx, tb_l2_line_t line, bit dirty, bit is_unique, int hold, int beat_delay,
                    bit snoop_first);
    string          what;
    tb_l2_home_txn  txn;
    tb_l2_lsu_wb    wb;
    tb_l2_lsu_snoop snoop;
    tb_l2_lsu_read  read;
    tb_l2_data_t    park_data;
    tb_l2_data_t    written;
    int             seen;
    int             marked;
    int             acks;
    int             expected;
    int             read_txn;
    longint         start;
    longint         free_cycle;
    longint         wb_cycle;
    longint         arrive_cycle;
    longint         wback_cycle;
    longint         decide_cycle;
    longint         answer_cycle;
    what = $sformatf("%s at %s park, %s, LSU %s", tb_l2_board::choose(is_unique, "SnpUnique", "SnpShared"),
                     tb_l2_board::choose(dirty, "dirty", "clean"),
                     tb_l2_board::choose(snoop_first, "snoop ahead of the WriteBack", "snoop behind the WriteBack"),
                     tb_l2_board::choose(hold > 0, $sformatf("holding the snoop %0d cycles", hold),
                                         $sformatf("answering at once, beats %0d cycles late", beat_delay)));

    // L1 in M over an L2 copy clean (E) or dirty (M with older data)
    fetch(line, 1'b1, GRF_GRANT_E, 1, what);
    if (dirty) begin
      void'(lsu.store(line));
      void'(lsu.evict(line, 0));
      wait_idle(what);
      fetch(line, 1'b1, GRF_GRANT_E, 0, what);
    end
    park_data = board.latest(line);
    void'(lsu.store(line));
    make_entry(idx, line, 1'b1, 1, what);

    // Home snoop marked for the entry and held in the L2
    wb_race_hold_snoops(what);
    seen   = lsu.snoops_taken;
    marked = lsu.marked_taken;
    acks   = lsu.writebacks_acked;
    txn    = home.core_request(line, 1'b0, is_unique ? GRF_SNP_UNIQUE : GRF_SNP_SHARED);
    wait_cycles(30);
    if (txn.snoop == null || !txn.snoop.sent) fail($sformatf("%s: the home snoop was not sent", what));
    else if (txn.snoop.responded) fail($sformatf("%s: the L2 answered the home before the LSU", what));
    if (lsu.snoops_taken != seen) fail($sformatf("%s: a snoop reached the LSU without a SNP credit", what));

    // Entry released and freed
    lsu.release_entry(idx);
    start = board.cycle;
    while ((lsu.entries[idx].valid || lsu.entries[idx].releasing || lsu.free_pending(idx)) &&
           board.cycle - start < 100) begin
      @(posedge vif.clk);
    end
    free_cycle   = board.cycle;
    written      = board.latest(line);
    arrive_cycle = -1;
    wback_cycle  = -1;
    decide_cycle = -1;
    snoop        = null;
    lsu.knobs.at_once_hold = hold;

    // The marked snoop reaches the LSU ahead of the WriteBack, or behind it
    if (snoop_first) begin
      lsu.knobs.hold_snp_credits = 1'b0;
      start = board.cycle;
      while (lsu.marked_taken == marked && board.cycle - start < 100) @(posedge vif.clk);
      if (lsu.marked_taken != marked) begin
        snoop        = lsu.last_snoop;
        arrive_cycle = board.cycle;
      end
    end
    lsu.knobs.wb_beat_delay = beat_delay;
    if (!lsu.evict(line, snoop_first)) begin
      fail($sformatf("%s: the line cannot be written back after the entry's release", what));
    end
    wb    = lsu.wb_of(line);
    start = board.cycle;
    while (wb != null && !wb.req_sent && board.cycle - start < 100) @(posedge vif.clk);
    wb_cycle = board.cycle;
    lsu.knobs.wb_beat_delay = 0;
    if (wb == null || !wb.req_sent) fail($sformatf("%s: the WriteBack did not leave", what));
    lsu.knobs.hold_snp_credits = 1'b0;

    start = board.cycle;
    while (txn.state != HTXN_DONE && board.cycle - start < 3000) begin
      @(posedge vif.clk);
      if (snoop == null && lsu.marked_taken != marked) begin
        snoop        = lsu.last_snoop;
        arrive_cycle = board.cycle;
      end
      if (wback_cycle < 0 && lsu.writebacks_acked != acks) wback_cycle = board.cycle;
      if (snoop != null && decide_cycle < 0 && snoop.decided) decide_cycle = board.cycle;
    end
    lsu.knobs.at_once_hold = 0;
    if (txn.state != HTXN_DONE) begin
      fail($sformatf("%s: the home snoop was not answered", what));
      release_all();
      lsu.knobs.manual_release = 1'b1;
      return;
    end
    answer_cycle = lsu.marked_answer.exists(line) ? lsu.marked_answer[line] : -1;
    $display("tb: %s: %s", what, {$sformatf("free %0d, WriteBack %0d, snoop at the LSU %0d, WbAck %0d, ", free_cycle,
             wb_cycle, arrive_cycle, wback_cycle), $sformatf("LSU answer %0d in %0d, home answer %0d in %0d",
             snoop == null ? -1 : snoop.resp, answer_cycle, txn.snoop.resp, txn.snoop.rsp_cycle)});

    // The race must have formed as planned
    if (snoop == null || snoop.line != line || !snoop.mark || !snoop.at_once) begin
      fail($sformatf("%s: no marked snoop of line %h was served at once by the LSU", what, line));
    end else begin
      if (snoop_first ? arrive_cycle >= wb_cycle : arrive_cycle <= wb_cycle) begin
        fail($sformatf("%s: the snoop reached the LSU in cycle %0d and the WriteBack left in %0d", what, arrive_cycle,
                       wb_cycle));
      end
      expected = hold > 0 ? GRF_SNPRESP_I : GRF_SNPRESP_I_WB;
      if (snoop.resp != expected) begin
        fail($sformatf("%s: the LSU answered %0d, the case needs %0d (WbAck in cycle %0d, answer decided in %0d)",
                       what, snoop.resp, expected, wback_cycle, decide_cycle));
      end
      if (answer_cycle - arrive_cycle >= GRF_L2_LSU_ANSWER_BOUND) begin
        fail($sformatf("%s: the LSU answered %0d cycles after the snoop, beyond the bound", what,
                       answer_cycle - arrive_cycle));
      end
      board.hit($sformatf("wb_race_lsu_%0d_%s", snoop.resp, tb_l2_board::choose(dirty, "dirty", "clean")));
    end
    if (dirty && park_data == written) fail($sformatf("%s: the release store left the data unchanged", what));

    // Home answer with the LSU's written data, which memory then holds
    expected = is_unique ? GRF_SNPRESP_I_D : GRF_SNPRESP_S_D;
    if (txn.snoop.resp != expected) begin
      fail($sformatf("%s: the L2 answered the home %0d, expected %0d with the LSU's written-back data", what,
                     txn.snoop.resp, expected));
    end else if (txn.snoop.data != written) begin
      fail($sformatf("%s: the L2 answered the home %0d with %s", what, txn.snoop.resp,
                     tb_l2_board::choose(dirty && txn.snoop.data == park_data, "the data it held at park",
                                         "data other than the LSU's written-back data")));
    end else if (home.read_memory(line) != written) begin
      fail($sformatf("%s: memory of line %h lacks the LSU's written-back data after the answer", what, line));
    end

    // A later read returns the written data, from the L2 after SnpShared
    // and from the home after SnpUnique
    wait_idle(what);
    read_txn = lsu.read(line, 1'b0);
    read     = lsu.reads[read_txn];
    wait_read(read_txn, what);
    if (read.filled && (read.error || read.data != written)) begin
      fail($sformatf("%s: the next read of line %h returned data other than the written-back data", what, line));
    end
    if (read.filled && read.home_read != is_unique) begin
      fail($sformatf("%s: the next read of line %h %s in the L2", what, line,
                     tb_l2_board::choose(read.home_read, "missed", "hit")));
    end
    void'(lsu.evict(line));
    wait_idle(what);
  endtask

  task test_marked_wb_race();
    int holds       [5] = '{40, 100, 0, 0, 40};
    int beat_delays [5] = '{0, 0, 0, 30, 0};
    bit snoop_first [5] = '{0, 0, 0, 0, 1};
    int trial;
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;
    home.knobs.fixed_latency = 4;
    lsu.knobs.manual_release = 1'b1;
    lsu.knobs.drop_on_shared = 0;

    for (int k = 0; k < GRF_L2_UP_SNP_CREDITS; k++) begin
      wb_race_credit_lines.push_back(line_at(600 + k, 20));
      home.share_with_others(wb_race_credit_lines[k]);
      fetch(wb_race_credit_lines[k], 1'b0, GRF_GRANT_S, 1, "line for the SNP credits");
    end

    // Clean and dirty at park, SnpUnique and SnpShared, and the LSU's
    // answer after its WbAck (I) and before it (I_WB)
    trial = 0;
    for (int dirty = 0; dirty < 2; dirty++) begin
      for (int is_unique = 1; is_unique >= 0; is_unique--) begin
        foreach (holds[k]) begin
          wb_race_case(trial % TB_L2_ENTRIES, line_at(620 + trial, 21), dirty != 0, is_unique != 0, holds[k],
                       beat_delays[k], snoop_first[k]);
          trial++;
        end
      end
    end
    finish("marked_wb_race");
  endtask
