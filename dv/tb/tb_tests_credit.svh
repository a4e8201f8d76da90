// ============================================================================
// tb_tests_credit.svh
// Parked answers against RSP-out and DAT-out credit contention
// ============================================================================

localparam int TB_RC_ROUNDS      = 8;
localparam int TB_RC_EARLY       = 3;   // dirty lines snooped while the group waits
localparam int TB_RC_PLAIN       = 3;   // dirty lines snooped around the release
localparam int TB_RC_EARLY_LOADS = 2;
localparam int TB_RC_LOADS       = 4;   // load fills let go around the release
localparam int TB_RC_HOLD        = 40;  // cycles the home keeps RSP and DAT credits back
localparam int TB_RH_ROUNDS      = 2;
localparam int TB_RH_HOLD        = 3 * GRF_COMPACK_BOUND;

class tb_tests_credit extends tb_tests_flush;

  // Cycles from the plain traffic to the release of A's fill, one a round
  int release_offset[TB_RC_ROUNDS] = '{-6, -3, 0, 2, 4, 6, 9, 12};

  // Locations of every round, placed once
  int loc_a[TB_RC_ROUNDS];
  int loc_p[TB_RC_ROUNDS][2];
  int loc_e[TB_RC_ROUNDS][TB_RC_EARLY];
  int loc_s[TB_RC_ROUNDS][TB_RC_PLAIN];
  int loc_l[TB_RC_ROUNDS][TB_RC_EARLY_LOADS + TB_RC_LOADS];
  int loc_drain[2];

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  // Sets 60 and up are left to the drain lines
  static function int rc_set(int role, int round);
    return (8 * role + round) % 60;
  endfunction

  task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "release_credits": test_release_credits();
      "parked_rsp_hold": test_parked_rsp_hold();
      default:           super.run_rrb_test(name, known);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // A release group parked on dirty lines
  // --------------------------------------------------------------------------

  // Waits until every line of LINES is free at the home and unit 0 has sent
  // ACKS CompAcks in all; a time-out fails the test.
  task wait_answered(tb_line_t lines[$], int acks, int limit, string why, output bit ok);
    longint start;
    bit     busy;
    start = cycle;
    do begin
      busy = home.ports[0].compack_waits.size() < acks;
      foreach (lines[k]) busy |= line_busy(lines[k]);
      if (!busy) break;
      @(posedge vifs[0].clk);
    end while (cycle - start <= limit);
    ok = !busy;
    if (!ok) fail($sformatf("%s: snoops or CompAcks still open after %0d cycles", why, limit));
  endtask

  // Each role of a round in a set of its own
  function void rc_place(int rounds);
    rrb_prog = new("release credits", ncores);
    for (int r = 0; r < rounds; r++) begin
      loc_a[r] = line_in_set($sformatf("A%0d", r), rc_set(0, r), TB_PLACE_LOW);
      foreach (loc_p[r][k])
        loc_p[r][k] = line_in_set($sformatf("P%0d_%0d", r, k), rc_set(1 + k, r), TB_PLACE_HIGH);
      foreach (loc_e[r][k]) loc_e[r][k] = line_in_set($sformatf("E%0d_%0d", r, k), rc_set(3 + k, r));
      foreach (loc_s[r][k]) loc_s[r][k] = line_in_set($sformatf("S%0d_%0d", r, k), rc_set(6 + k, r));
      foreach (loc_l[r][k]) loc_l[r][k] = line_in_set($sformatf("L%0d_%0d", r, k), rc_set(9 + k, r));
    end
    foreach (loc_drain[c]) loc_drain[c] = line_in_set($sformatf("drain%0d", c), 60 + c);
    place(rrb_prog);
  endfunction

  // In plain TSO unit 0 makes P0, P1, the E lines and the S lines dirty. In
  // TSO with the RRB it then runs st A; st P0; st P1 and loads of the L
  // lines, with the reads of A and L held, so that P0 and P1 drain past A
  // into one release group. Unit 1 stores to P0 and loads P1, and both
  // snoops park on dirty lines.
  task rc_park_group(int r, string what, output bit ok);
    longint entries;
    longint parks;
    set_mode_all(GRF_MODE_TSO);
    foreach (loc_p[r][k]) rrb_prog.code[0].push_back(store_to(loc_p[r][k]));
    foreach (loc_e[r][k]) rrb_prog.code[0].push_back(store_to(loc_e[r][k]));
    foreach (loc_s[r][k]) rrb_prog.code[0].push_back(store_to(loc_s[r][k]));
    add_end(0, loc_drain[0]);
    run_code({what, " warm-up"});
    wait_home_idle({what, " warm-up"});
    set_mode_all(GRF_MODE_TSO_RRB);
    tb_rrb_probe_pkg::clear_logs(0);

    home.held_reads[line_of_loc(loc_a[r])] = 8'b01;
    foreach (loc_l[r][k]) home.held_reads[line_of_loc(loc_l[r][k])] = 8'b01;
    entries = probe(0, "entries");
    parks   = probe(0, "snoop_parks");
    rrb_prog.code[0].push_back(store_to(loc_a[r]));
    foreach (loc_p[r][k]) rrb_prog.code[0].push_back(store_to(loc_p[r][k]));
    foreach (loc_l[r][k]) rrb_prog.code[0].push_back(gen.load(1 + k, loc_l[r][k], 1'b0));
    add_end(0, loc_drain[0]);
    cores[0].load(rrb_prog, 0);
    wait_probe(0, "entries", entries + GRF_RRB_GROUP, {what, ": entries of P0 and P1"}, ok);
    if (!ok) return;

    rrb_prog.code[1].push_back(store_to(loc_p[r][0]));
    rrb_prog.code[1].push_back(gen.load(1, loc_p[r][1], 1'b0));
    add_end(1, loc_drain[1]);
    cores[1].load(rrb_prog, 1);
    wait_probe(0, "snoop_parks", parks + 2, {what, ": snoops of P0 and P1"}, ok);
  endtask

  // Every credit back at the unit, as the home counts them
  task rc_credits_back();
    longint start;
    start = cycle;
    while ((home.ports[0].unit_credits[TB_CH_RSP] < GRF_RSP_CREDITS ||
            home.ports[0].unit_credits[TB_CH_DAT] < GRF_DAT_CREDITS) && cycle - start < 200)
      @(posedge vifs[0].clk);
  endtask

  // Waits for the end of the round and checks each released answer against
  // the write of A. WORST is the latest answer and DATA_WORST the latest
  // data beat, both counted from that write.
  task rc_end_round(int r, string what, tb_line_t lines[$], output int worst,
                    output int data_worst);
    tb_line_t line_a;
    tb_line_t order [$];
    int       older [tb_line_t];
    bit       ok;
    line_a     = line_of_loc(loc_a[r]);
    data_worst = 0;
    wait_finished(what, TB_RRB_WAIT);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    wait_answered(lines, 0, TB_RRB_WAIT, {what, ": plain snoops"}, ok);
    wait_home_idle(what);

    order.push_back(line_a);
    foreach (loc_p[r][k]) begin
      order.push_back(line_of_loc(loc_p[r][k]));
      older[line_of_loc(loc_p[r][k])] = k + 1;
    end
    check_answers(what, order, older, worst);
    if (tb_rrb_probe_pkg::parked[0].size() != 2)
      fail($sformatf("%s: %0d snoops parked, expected 2", what, tb_rrb_probe_pkg::parked[0].size()));

    foreach (tb_rrb_probe_pkg::parked[0][k]) begin
      tb_rrb_probe_pkg::tb_rrb_snoop_t parked;
      tb_home_snoop                    snoop;
      longint                          written;
      longint                          answer;
      int                              data_at;
      parked  = tb_rrb_probe_pkg::parked[0][k];
      written = tb_rrb_probe_pkg::write_of(0, line_a);
      answer  = tb_rrb_probe_pkg::answer_of(0, parked.id, parked.cycle);
      if (written < 0 || answer < 0 || !home.ports[0].last_answer.exists(parked.line)) continue;
      snoop = home.ports[0].last_answer[parked.line];
      if (!(snoop.resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D})) begin
        fail($sformatf("%s: released answer of line %h is %0d, without data", what, parked.line,
                       snoop.resp));
        continue;
      end
      data_at = int'(answer - written + snoop.data_cycle - snoop.rsp_cycle);
      $display("tb: %s, last data beat of line %h %0d cycles after A's write", what, parked.line,
               data_at);
      if (data_at > data_worst) data_worst = data_at;
    end
  endtask

  // --------------------------------------------------------------------------
  // Credits taken just before a release
  // --------------------------------------------------------------------------

  // While the group waits, the home snoops the E lines and lets two L fills
  // go, and those answers and CompAcks must leave. The home then keeps RSP
  // and DAT credits back for TB_RC_HOLD cycles, snoops the S lines, lets the
  // other L fills go and lets A's fill go RELEASE_OFFSET cycles later. Each
  // released answer must leave within the parked-answer bound of A's write.
  task test_release_credits();
    int answer_worst;
    int data_worst;
    int short_rounds;
    bit ok;

    if (ncores != 2) begin
      fail("release_credits runs on two units");
      return;
    end
    quiet_models();
    foreach (apbs[c]) apbs[c].write(GRF_REG_ENABLE, 32'hE);
    rc_place(TB_RC_ROUNDS);

    answer_worst = 0;
    data_worst   = 0;
    short_rounds = 0;
    for (int r = 0; r < TB_RC_ROUNDS; r++) begin
      string    what;
      tb_line_t line_a;
      tb_line_t early    [$];
      tb_line_t plain    [$];
      longint   start;
      longint   plain_at;
      int       acks;
      int       rsp_min;
      int       dat_min;
      int       worst;
      int       data_at;

      what   = $sformatf("release credits round %0d", r);
      line_a = line_of_loc(loc_a[r]);
      foreach (loc_e[r][k]) early.push_back(line_of_loc(loc_e[r][k]));
      foreach (loc_s[r][k]) plain.push_back(line_of_loc(loc_s[r][k]));
      rc_park_group(r, what, ok);
      if (!ok) return;

      // Plain answers and CompAcks while the group waits
      acks = home.ports[0].compack_waits.size();
      foreach (early[k]) home.recall(early[k], k % 2 == 0);
      for (int k = 0; k < TB_RC_EARLY_LOADS; k++) home.held_reads.delete(line_of_loc(loc_l[r][k]));
      wait_answered(early, acks + TB_RC_EARLY_LOADS, 4 * GRF_COMPACK_BOUND,
                    {what, ": while the group waits"}, ok);
      if (!ok) return;
      if (tb_rrb_probe_pkg::parked[0].size() != 2 || tb_rrb_probe_pkg::releases[0].size() != 0)
        fail($sformatf("%s: the snoops of P0 and P1 did not stay parked", what));

      // Credits kept back; plain traffic and A's fill around the release
      rc_credits_back();
      home.ports[0].hold_until[TB_CH_RSP] = home.cycle + TB_RC_HOLD;
      home.ports[0].hold_until[TB_CH_DAT] = home.cycle + TB_RC_HOLD;
      if (release_offset[r] < 0) begin
        home.held_reads.delete(line_a);
        wait_cycles(-release_offset[r]);
      end
      plain_at = cycle;
      foreach (plain[k]) home.recall(plain[k], k % 2 == 1);
      for (int k = TB_RC_EARLY_LOADS; k < TB_RC_EARLY_LOADS + TB_RC_LOADS; k++)
        home.held_reads.delete(line_of_loc(loc_l[r][k]));
      if (release_offset[r] >= 0) begin
        wait_cycles(release_offset[r]);
        home.held_reads.delete(line_a);
      end

      // Fewest credits the unit held before A's write
      rsp_min = GRF_RSP_CREDITS;
      dat_min = GRF_DAT_CREDITS;
      start   = cycle;
      while (tb_rrb_probe_pkg::write_of(0, line_a) < 0 && cycle - start < TB_RRB_WAIT) begin
        @(negedge vifs[0].clk);
        if (home.ports[0].unit_credits[TB_CH_RSP] < rsp_min)
          rsp_min = home.ports[0].unit_credits[TB_CH_RSP];
        if (home.ports[0].unit_credits[TB_CH_DAT] < dat_min)
          dat_min = home.ports[0].unit_credits[TB_CH_DAT];
      end
      if (rsp_min < GRF_RRB_GROUP || dat_min < 2 * GRF_RRB_GROUP) short_rounds++;
      $display("tb: %s, A let go at %0d, its write seen %0d cycles after the plain traffic, credits fell to RSP %0d DAT %0d",
               what, release_offset[r], cycle - plain_at, rsp_min, dat_min);

      rc_end_round(r, what, plain, worst, data_at);
      if (worst > answer_worst) answer_worst = worst;
      if (data_at > data_worst) data_worst = data_at;
    end

    fig_print("release_credits_rounds_short", real'(short_rounds));
    fig_print("release_credits_data_worst", real'(data_worst));
    fig_print("release_credits_answer_worst", real'(answer_worst));
    fig_target("release_credits_answer_worst", real'(answer_worst), real'(GRF_PARK_ANSWER_BOUND),
               "<=");
    if (short_rounds == 0)
      fail("release_credits: the unit never held fewer credits than a release group needs before its release");
    settle("release credits");
  endtask

  // --------------------------------------------------------------------------
  // RSP-out credits kept back while a group waits
  // --------------------------------------------------------------------------

  // The group of P0 and P1 is parked as above. The home keeps RSP-out
  // credits back for TB_RH_HOLD cycles and returns DAT-out credits as usual,
  // snoops the E and S lines and lets every L fill go. The CompAcks and the
  // plain answers need more RSP-out credits than the unit holds, so some of
  // them wait for the hold to end. The home counts their wait in the cycles
  // in which the unit holds an RSP-out and a DAT-out credit, against the
  // CompAck bound, and A's fill goes only once all of them have left.
  task test_parked_rsp_hold();
    int answer_worst;
    int data_worst;
    int waiting_rounds;
    bit ok;

    if (ncores != 2) begin
      fail("parked_rsp_hold runs on two units");
      return;
    end
    quiet_models();
    foreach (apbs[c]) apbs[c].write(GRF_REG_ENABLE, 32'hE);
    rc_place(TB_RH_ROUNDS);

    answer_worst   = 0;
    data_worst     = 0;
    waiting_rounds = 0;
    for (int r = 0; r < TB_RH_ROUNDS; r++) begin
      string    what;
      tb_line_t snooped [$];
      int       acks;
      int       rsp_max;
      int       worst;
      int       data_at;
      bit       waiting;

      what = $sformatf("parked RSP hold round %0d", r);
      foreach (loc_e[r][k]) snooped.push_back(line_of_loc(loc_e[r][k]));
      foreach (loc_s[r][k]) snooped.push_back(line_of_loc(loc_s[r][k]));
      rc_park_group(r, what, ok);
      if (!ok) return;

      rc_credits_back();
      acks = home.ports[0].compack_waits.size();
      home.ports[0].hold_until[TB_CH_RSP] = home.cycle + TB_RH_HOLD;
      foreach (snooped[k]) home.recall(snooped[k], k % 2 == 0);
      foreach (loc_l[r][k]) home.held_reads.delete(line_of_loc(loc_l[r][k]));

      // RSP-out credits the unit kept through the hold
      rsp_max = 0;
      repeat (TB_RH_HOLD - 2 * GRF_COMPACK_BOUND) @(posedge vifs[0].clk);
      repeat (GRF_COMPACK_BOUND) begin
        @(negedge vifs[0].clk);
        if (home.ports[0].unit_credits[TB_CH_RSP] > rsp_max)
          rsp_max = home.ports[0].unit_credits[TB_CH_RSP];
      end
      waiting = home.ports[0].compack_waits.size() < acks + TB_RC_EARLY_LOADS + TB_RC_LOADS;
      foreach (snooped[k]) waiting |= line_busy(snooped[k]);
      if (waiting) waiting_rounds++;
      $display("tb: %s, RSP-out credits held late in the hold: at most %0d, answers waiting %0d",
               what, rsp_max, waiting);

      wait_answered(snooped, acks + TB_RC_EARLY_LOADS + TB_RC_LOADS, TB_RH_HOLD + 4 * GRF_COMPACK_BOUND,
                    {what, ": while the group waits"}, ok);
      if (!ok) return;
      if (tb_rrb_probe_pkg::parked[0].size() != 2 || tb_rrb_probe_pkg::releases[0].size() != 0)
        fail($sformatf("%s: the snoops of P0 and P1 did not stay parked", what));
      home.held_reads.delete(line_of_loc(loc_a[r]));

      rc_end_round(r, what, snooped, worst, data_at);
      if (worst > answer_worst) answer_worst = worst;
      if (data_at > data_worst) data_worst = data_at;
    end

    fig_print("parked_rsp_hold_data_worst", real'(data_worst));
    fig_print("parked_rsp_hold_answer_worst", real'(answer_worst));
    fig_target("parked_rsp_hold_answer_worst", real'(answer_worst), real'(GRF_PARK_ANSWER_BOUND),
               "<=");
    if (waiting_rounds == 0)
      fail("parked_rsp_hold: no CompAck or plain answer waited for the end of the hold");
    settle("parked RSP hold");
  endtask

endclass
