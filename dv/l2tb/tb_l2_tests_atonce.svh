// ============================================================================
// tb_l2_tests_atonce.svh : marked snoops served at once, late RSP-out credits
// ============================================================================

  // --------------------------------------------------------------------------
  // Marked snoops as seen at the ports
  // --------------------------------------------------------------------------

  typedef struct {
    int             home_id;
    tb_l2_line_t    line;
    bit             is_unique;
    int             up_id;
    int             entry;
    longint         arrive;      // at up_snp_*
    longint         grant;       // grant of the entry it was marked for
    longint         free;        // first free of that entry after the grant
    longint         released_at; // release of its entry by the LSU model
    longint         lsu_cycle;   // answer at lsu_rsp_*
    int             lsu_resp;
    bit             at_once;
    bit             reported;
    longint         home_cycle;  // answer at l2_rsp_*
    tb_l2_lsu_snoop model;
  } atonce_mark_t;

  typedef struct {
    int          idx;
    tb_l2_line_t line;
    longint      cycle;
  } atonce_grant_t;

  atonce_mark_t  atonce_marks      [$];
  atonce_grant_t atonce_grants     [$];
  int            atonce_home_id    [tb_l2_line_t];
  bit            atonce_home_unique[tb_l2_line_t];
  longint        atonce_last_free  [TB_L2_ENTRIES];
  int            atonce_req_idx;
  tb_l2_line_t   atonce_req_line;
  int            atonce_credits;

  function bit atonce_code_ok(bit is_unique, int lsu_resp, int resp);
    case (lsu_resp)
      GRF_SNPRESP_I_D: return resp == GRF_SNPRESP_I_D;
      GRF_SNPRESP_S_D: return resp == GRF_SNPRESP_S_D && !is_unique;
      default:         return is_unique ? resp inside {GRF_SNPRESP_I, GRF_SNPRESP_I_D} :
                                          resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D};
    endcase
  endfunction

  // Marked snoops other than SKIP that the L2 counted in its reservation
  // at CYCLE: seen at up_snp_* three cycles before and not yet answered to
  // the home
  function int atonce_others(longint cycle, int skip);
    int count;
    count = 0;
    foreach (atonce_marks[i]) begin
      if (i != skip && atonce_marks[i].arrive <= cycle - 3 && atonce_marks[i].home_cycle < 0) count++;
    end
    return count < GRF_RRB_GROUP ? count : GRF_RRB_GROUP;
  endfunction

  function void atonce_new_mark();
    atonce_mark_t mark;
    mark.line        = vif.up_snp_addr;
    mark.up_id       = vif.up_snp_id;
    mark.entry       = vif.up_snp_entry;
    mark.arrive      = board.cycle;
    mark.grant       = -1;
    mark.free        = -1;
    mark.released_at = -1;
    mark.lsu_cycle   = -1;
    mark.home_cycle  = -1;
    mark.reported    = 1'b0;
    mark.at_once     = 1'b0;
    mark.model       = lsu.snoops.exists(mark.up_id) ? lsu.snoops[mark.up_id] : null;
    if (!atonce_home_id.exists(mark.line)) begin
      fail($sformatf("marked snoop of line %h, which the home never snooped", mark.line));
      return;
    end
    mark.home_id   = atonce_home_id[mark.line];
    mark.is_unique = atonce_home_unique[mark.line];
    foreach (atonce_grants[i]) begin
      if (atonce_grants[i].idx == mark.entry && atonce_grants[i].line == mark.line &&
          atonce_grants[i].cycle < mark.arrive)
        mark.grant = atonce_grants[i].cycle;
    end
    if (mark.grant >= 0 && atonce_last_free[mark.entry] > mark.grant) mark.free = atonce_last_free[mark.entry];
    atonce_marks.push_back(mark);
  endfunction

  // An answer that arrives after the free of its entry was served at once
  function void atonce_lsu_answer(int up_id, int resp);
    int spare;
    foreach (atonce_marks[i]) begin
      if (atonce_marks[i].up_id != up_id || atonce_marks[i].lsu_cycle >= 0) continue;
      atonce_marks[i].lsu_cycle = board.cycle;
      atonce_marks[i].lsu_resp  = resp;
      atonce_marks[i].at_once   = atonce_marks[i].free >= 0 && atonce_marks[i].free < board.cycle;
      if (atonce_marks[i].model != null && atonce_marks[i].model.at_once != atonce_marks[i].at_once) begin
        fail($sformatf("the LSU model %s the marked snoop of line %h, and its entry's free says otherwise",
                       tb_l2_board::choose(atonce_marks[i].model.at_once, "served at once", "parked"),
                       atonce_marks[i].line));
      end
      if (!atonce_marks[i].at_once) begin
        board.hit("atonce_released");
        return;
      end
      board.hit("atonce_at_once");
      board.hit($sformatf("atonce_arrive_after_free_%s", atonce_marks[i].arrive - atonce_marks[i].free > 6 ?
                          "over_6" : $sformatf("%0d", atonce_marks[i].arrive - atonce_marks[i].free)));
      spare = atonce_credits - atonce_others(board.cycle, i);
      board.note("atonce", $sformatf("served at once: line %h, arrived %0d, free %0d, %0d credits, %0d spare, %s",
                                     atonce_marks[i].line, atonce_marks[i].arrive, atonce_marks[i].free,
                                     atonce_credits, spare,
                                     tb_l2_board::choose(vif.l2_resv_ok, "l2_resv_ok high", "l2_resv_ok low")));
      if (spare <= 0) board.hit("atonce_answer_meets_no_spare_credit");
      if (atonce_credits == 0 && !vif.l2_resv_ok) board.hit("atonce_answer_meets_no_credit_resv_low");
      return;
    end
    fail($sformatf("LSU answer with id %0d, and no marked snoop of that id is out", up_id));
  endfunction

  function void atonce_home_answer(int id, int resp);
    foreach (atonce_marks[i]) begin
      int reserved;
      if (atonce_marks[i].home_id != id || atonce_marks[i].home_cycle >= 0 ||
          atonce_marks[i].arrive >= board.cycle)
        continue;
      if (atonce_marks[i].lsu_cycle < 0) begin
        fail($sformatf("marked snoop of line %h answered to the home before the LSU answered it",
                       atonce_marks[i].line));
      end else if (!atonce_marks[i].at_once) begin
        if (atonce_marks[i].released_at >= 0 &&
            board.cycle - atonce_marks[i].released_at > GRF_PARK_ANSWER_BOUND) begin
          fail($sformatf("released answer of line %h at l2_rsp %0d cycles after its release, bound %0d",
                         atonce_marks[i].line, board.cycle - atonce_marks[i].released_at, GRF_PARK_ANSWER_BOUND));
        end
      end else begin
        reserved = atonce_others(board.cycle, i);
        board.note("atonce", $sformatf("answer served at once of line %h at the home %0d cycles after the LSU's, %s",
                                       atonce_marks[i].line, board.cycle - atonce_marks[i].lsu_cycle,
                                       $sformatf("%0d credits, %0d reserved", atonce_credits, reserved)));
        if (board.cycle <= atonce_marks[i].lsu_cycle + GRF_L2_FORWARD_CYCLES) begin
          fail($sformatf("answer served at once of line %h forwarded in the cycle after it arrived",
                         atonce_marks[i].line));
        end
        if (atonce_credits <= reserved) begin
          fail($sformatf({"answer served at once of line %h sent on a reserved RSP-out credit: %0d held, ",
                          "%0d reserved for other marked snoops"}, atonce_marks[i].line, atonce_credits, reserved));
        end
      end
      if (!atonce_code_ok(atonce_marks[i].is_unique, atonce_marks[i].lsu_resp, resp)) begin
        fail($sformatf("marked %s of line %h: LSU answer %0d given to the home as %0d",
                       atonce_marks[i].is_unique ? "SnpUnique" : "SnpShared", atonce_marks[i].line,
                       atonce_marks[i].lsu_resp, resp));
      end
      atonce_marks[i].home_cycle = board.cycle;
      return;
    end
  endfunction

  // Called once a cycle after every model has acted
  function void atonce_sample();
    longint cycle;
    cycle = board.cycle;

    // Answers to the home, and RSP-out credits usable in this cycle
    if (vif.l2_rsp_valid) begin
      if (atonce_credits == 0) fail("RSP-out flit without a credit");
      if (vif.l2_rsp_opcode == GRF_RSP_SNPRESP) atonce_home_answer(vif.l2_rsp_id, vif.l2_rsp_resp);
      if (atonce_credits > 0) atonce_credits--;
    end
    foreach (atonce_marks[i]) begin
      if (atonce_marks[i].at_once || atonce_marks[i].lsu_cycle != cycle - GRF_L2_FORWARD_CYCLES ||
          atonce_marks[i].home_cycle >= 0 || atonce_marks[i].reported)
        continue;
      atonce_marks[i].reported = 1'b1;
      fail($sformatf("released answer of line %h (LSU resp %0d) not at l2_rsp in the cycle after it arrived",
                     atonce_marks[i].line, atonce_marks[i].lsu_resp));
    end
    if (vif.home_rsp_credit) atonce_credits++;

    // Snoops
    if (vif.home_snp_valid) begin
      atonce_home_id[vif.home_snp_addr]     = vif.home_snp_id;
      atonce_home_unique[vif.home_snp_addr] = vif.home_snp_opcode == GRF_SNP_UNIQUE;
    end
    if (vif.up_snp_valid && vif.up_snp_mark) atonce_new_mark();

    // Entry grants and frees
    if (vif.lsu_ent_req_valid) begin
      atonce_req_idx  = vif.lsu_ent_req_idx;
      atonce_req_line = vif.lsu_ent_req_line;
    end
    if (vif.l2_ent_rsp_valid && vif.l2_ent_rsp_grant) begin
      atonce_grant_t grant;
      grant.idx   = atonce_req_idx;
      grant.line  = atonce_req_line;
      grant.cycle = cycle;
      atonce_grants.push_back(grant);
    end
    if (vif.lsu_ent_free_valid) begin
      atonce_last_free[vif.lsu_ent_free_idx] = cycle;
      foreach (atonce_marks[i]) begin
        if (atonce_marks[i].entry == vif.lsu_ent_free_idx && atonce_marks[i].free < 0 &&
            atonce_marks[i].lsu_cycle < 0 && atonce_marks[i].grant >= 0 && atonce_marks[i].grant < cycle)
          atonce_marks[i].free = cycle;
      end
    end

    // LSU answers
    if (vif.lsu_rsp_valid && vif.lsu_rsp_opcode == GRF_RSP_SNPRESP &&
        vif.lsu_rsp_id >> GRF_L2_UP_SNP_IDX_W == GRF_L2_USNP_MARKED)
      atonce_lsu_answer(vif.lsu_rsp_id, vif.lsu_rsp_resp);

    // The LSU model releases a parked snoop only while l2_resv_ok is high
    foreach (atonce_marks[i]) begin
      if (atonce_marks[i].released_at >= 0 || atonce_marks[i].model == null || !atonce_marks[i].model.parked ||
          !atonce_marks[i].model.decided)
        continue;
      atonce_marks[i].released_at = cycle;
      if (!vif.l2_resv_ok) fail($sformatf("entry of line %h released with l2_resv_ok low",
                                          atonce_marks[i].line));
    end
  endfunction

  // The models act at the falling edge, so the ports are read just after it
  task atonce_monitor();
    atonce_credits = GRF_L2_RSP_CREDITS;
    foreach (atonce_last_free[i]) atonce_last_free[i] = -1;
    forever begin
      @(negedge vif.clk);
      #0.1;
      if (ready) atonce_sample();
    end
  endtask

  // --------------------------------------------------------------------------
  // Rounds
  // --------------------------------------------------------------------------

  // Frees entry IDX at cycle AT as a release with nothing parked, or
  // releases it as usual if a snoop has parked in it by then
  task atonce_free_at(int idx, longint at);
    wait_cycle(at - 1);
    if (board.cycle != at - 1) fail($sformatf("free of entry %0d planned for cycle %0d too late", idx, at));
    if (lsu.entries[idx].parked != null) begin
      lsu.release_entry(idx);
      return;
    end
    if (lsu.entries[idx].store) void'(lsu.store(lsu.entries[idx].line));
    lsu.entries[idx].valid     = 1'b0;
    lsu.entries[idx].releasing = 1'b1;
    lsu.queue_free(idx, at);
  endtask

  // Uses every SNP credit toward the LSU with plain snoops whose credits
  // the LSU keeps, so that the next marked snoop waits in the L2
  task atonce_hold_snoops(int point, string what);
    tb_l2_line_t   lines[$];
    tb_l2_home_txn txns[$];
    longint        start;
    int            seen;
    bit            done;
    for (int k = 0; k < GRF_L2_UP_SNP_CREDITS; k++) begin
      lines.push_back(line_at(900 + k, 40 + point));
      home.share_with_others(lines[k]);
      fetch(lines[k], 1'b0, GRF_GRANT_S, 1, what);
    end
    wait_cycles(4);
    lsu.knobs.hold_snp_credits = 1'b1;
    seen = lsu.snoops_taken;
    foreach (lines[k]) txns.push_back(home.core_request(lines[k], 1'b0, GRF_SNP_SHARED));
    start = board.cycle;
    do begin
      @(posedge vif.clk);
      done = lsu.snoops_taken == seen + GRF_L2_UP_SNP_CREDITS;
      foreach (txns[k]) done &= txns[k].state == HTXN_DONE;
    end while (!done && board.cycle - start < 5000);
    if (!done) fail($sformatf("%s: the plain snoops that use the SNP credits were not answered", what));
  endtask

  // One point of the sweep. Snoops parked on B and C hold the reservation
  // while entry a of line A is freed at cycle F and the home snoops A at
  // F + OFFSET, so that the snoop parks, is served at once or is plain.
  // Misses keep CompAcks waiting for RSP-out credits through the window.
  // KIND 0 is a SnpShared on a store entry, 1 a SnpUnique on a store entry,
  // 2 a SnpUnique on a load entry. PATTERN 0 releases B and C together
  // around F, so that their answers take the last credits, 1 releases B
  // early and C well after F, 2 both well after F, and 3 each at random
  // around F. With HOLD the marked snoop of A waits in the L2 for an SNP
  // credit until well after the free.
  task atonce_point(int point, int kind, int offset, int pattern, bit hold, tb_rand pick);
    tb_l2_line_t   lines[3];
    int            index[3];
    tb_l2_home_txn txns [3];
    longint        free_at;
    int            parked;
    bit            a_store;
    bit            a_unique;
    longint        release_b;
    longint        release_c;
    string         what;
    a_store  = kind != 2;
    a_unique = kind != 0;
    what     = $sformatf("at-once point %0d (kind %0d, offset %0d, pattern %0d%s)", point, kind, offset, pattern,
                         tb_l2_board::choose(hold, ", held", ""));
    for (int k = 0; k < 3; k++) begin
      lines[k] = line_at(100 + 3 * point + k, 30);
      index[k] = (3 * point + k) % TB_L2_ENTRIES;
      fetch(lines[k], 1'b1, GRF_GRANT_E, 1, what);
    end
    make_entry(index[1], lines[1], 1'b1, 1, what);
    make_entry(index[2], lines[2], 1'b1, 1, what);
    make_entry(index[0], lines[0], a_store, 1, what);

    parked  = lsu.parked_taken;
    txns[1] = home.core_request(lines[1], 1'b0, GRF_SNP_SHARED);
    txns[2] = home.core_request(lines[2], 1'b1, GRF_SNP_UNIQUE);
    wait_parked(parked + 2, what);
    if (hold) atonce_hold_snoops(point, what);

    // Window
    free_at = board.cycle + 40;
    board.note("atonce", $sformatf("%s: free at %0d", what, free_at));
    for (int m = 0; m < TB_L2_READS; m++) begin
      void'(lsu.read(line_at(100 + 3 * point + m % 3, 31 + m), 1'b0, TB_L2_NONE, free_at - 38 + 3 * m));
    end
    fork
      atonce_free_at(index[0], free_at);
    join_none
    txns[0] = home.core_request(lines[0], a_unique, a_unique ? GRF_SNP_UNIQUE : GRF_SNP_SHARED, free_at + offset);
    case (pattern)
      0: begin
        release_b = free_at + pick.range(-3, 3);
        release_c = release_b;
      end
      1: begin
        release_b = free_at + pick.range(-4, 2);
        release_c = free_at + pick.range(12, 30);
      end
      2: begin
        release_b = free_at + pick.range(12, 30);
        release_c = free_at + pick.range(12, 30);
      end
      default: begin
        release_b = free_at + pick.range(-4, 8);
        release_c = free_at + pick.range(-4, 8);
      end
    endcase
    lsu.release_entry(index[1], release_b);
    lsu.release_entry(index[2], release_c);
    if (hold) begin
      wait_cycle(free_at + 12);
      lsu.knobs.hold_snp_credits = 1'b0;
    end
    wait_idle(what);

    expect_resp(txns[1].snoop.resp, GRF_SNPRESP_S_D, {what, ", SnpShared parked on a store entry"});
    expect_resp(txns[2].snoop.resp, GRF_SNPRESP_I_D, {what, ", SnpUnique parked on a store entry"});
    expect_resp(txns[0].snoop.resp, a_store ? (a_unique ? GRF_SNPRESP_I_D : GRF_SNPRESP_S_D) : GRF_SNPRESP_I,
                {what, ", snoop of A"});
  endtask

  task test_marked_atonce_credit();
    tb_rand pick;
    int     point;
    string  needed[$];
    pick = new(seed, 64'hA70C);
    home.knobs.grant_s_alone = 0;
    home.knobs.grant_m       = 0;
    home.knobs.rsp_lat_min   = 10;
    home.knobs.rsp_lat_max   = 60;
    lsu.knobs.manual_release = 1'b1;
    fork
      atonce_monitor();
    join_none

    // Each kind swept from parked to plain, then the cycles around the
    // free again with the releases of B and C placed
    point = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = -12; offset <= 2; offset++) begin
        atonce_point(point, kind, offset, 3, 1'b0, pick);
        point++;
      end
      for (int pattern = 0; pattern < 3; pattern++) begin
        for (int offset = -8; offset <= -2; offset++) begin
          atonce_point(point, kind, offset, pattern, 1'b0, pick);
          point++;
        end
      end
      atonce_point(point, kind, -10, 3, 1'b1, pick);
      point++;
    end
    home.knobs.rsp_lat_min = 0;
    home.knobs.rsp_lat_max = 0;
    finish("marked_atonce_credit");

    // The rounds must have reached every case
    needed = '{"atonce_released", "atonce_at_once", "atonce_arrive_after_free_0",
               "atonce_arrive_after_free_over_6", "atonce_answer_meets_no_spare_credit",
               "atonce_answer_meets_no_credit_resv_low"};
    foreach (needed[i]) begin
      print_figure(needed[i], board.covers.exists(needed[i]) ? board.covers[needed[i]] : 0);
      if (!board.covers.exists(needed[i])) fail($sformatf("the rounds never reached %s", needed[i]));
    end
  endtask
