// ============================================================================
// tb_cl_tests_rules.svh
// DR-32 to DR-35 and rules C-1 to C-5 on the clusters
// ============================================================================

class tb_cl_tests extends tb_cl_tests_base;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  virtual task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "cl_regs":                        test_cl_regs();
      "cl_reset":                       test_cl_reset();
      "cl_fill_err":                    test_cl_fill_err();
      "cl_ent_refuse":                  test_cl_ent_refuse();
      "cl_pin7":                        test_cl_pin7();
      "cl_fig_l2hit":                   test_cl_fig_l2hit();
      "cl_fig_wayreads":                test_cl_fig_wayreads();
      "cl_dr32":                        test_cl_dr32();
      "cl_dr33":                        test_cl_dr33();
      "cl_dr34_lr":                     test_cl_dr34_lr();
      "cl_dr34_credits":                test_cl_dr34_credits();
      "cl_dr35":                        test_cl_dr35();
      "entry_request_after_refill":     test_entry_request_after_refill();
      "snoop_after_free_and_writeback": writeback_race("snoop_after_free_and_writeback", 1'b1);
      "evict_during_entry_request":     test_evict_during_entry_request();
      "marked_snoop_before_grant":      test_marked_snoop_before_grant();
      "marked_answer_in_writeback":     writeback_race("marked_answer_in_writeback", 1'b0);
      default:                          super.run_rrb_test(name, known);
    endcase
  endtask

  function bit need_two(string what);
    if (ncores >= 2) return 1'b1;
    fail($sformatf("%s runs on two clusters", what));
    return 1'b0;
  endfunction

  function longint unsigned memory_of(int loc);
    return home.mem.read(dtlb.translate(rrb_prog.locs[loc].va), rrb_prog.locs[loc].size);
  endfunction

  // --------------------------------------------------------------------------
  // DR-32: downgrade parked as its last older store is written
  // --------------------------------------------------------------------------

  // Unit 0 stores to B, whose read the home keeps back, and to A (A > B),
  // which drains past B under a store entry. The home's SnpShared of A and
  // the release of B's read are swept against each other one cycle at a
  // time, so that the snoop meets the write of B from parked before it to
  // served after it. The home must hold St A's value once the downgrade is
  // answered, in every round. The sweep must reach a park within two cycles
  // of B's write and a round in which the snoop comes too late to park.
  task test_cl_dr32();
    int rounds;
    int closest;
    int late;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 32;
    rrb_setup();
    closest = -1000;
    late    = 0;
    for (int r = 0; r < rounds; r++) begin
      int              loc_a;
      int              loc_b;
      int              drain;
      int              parks;
      int              offset;
      int              waited;
      tb_line_t        line_a;
      tb_line_t        line_b;
      longint unsigned value_a;
      longint unsigned memory_a;
      longint          entries;
      bit              ok;
      rrb_prog = new($sformatf("dr32_%0d", r), ncores);
      loc_b    = line_in_set($sformatf("B%0d", r), 9 + r % 4, TB_PLACE_LOW);
      loc_a    = line_in_set($sformatf("A%0d", r), 21 + r % 4, TB_PLACE_HIGH);
      drain    = line_in_set($sformatf("drain%0d", r), 3);
      line_a   = line_of_loc(loc_a);
      line_b   = line_of_loc(loc_b);
      place(rrb_prog);
      rrb_prog.code[0].push_back(store_to(loc_a));
      add_end(0, drain);
      run_code("dr32 warm-up");

      home.hidden_reads[line_b] = 8'b01;
      entries = probe(0, "entries");
      parks   = tb_cl_probe_pkg::park_count(0);
      value_a = gen.unique_value(rrb_prog.locs[loc_a]);
      rrb_prog.code[0].push_back(store_to(loc_b));
      rrb_prog.code[0].push_back(gen.store(loc_a, value_a));
      add_end(0, drain);
      start_program(rrb_prog, 0);
      wait_probe(0, "entries", entries + 1, "store entry for A", ok);
      if (!ok) return;
      wait_cycles(20);

      // B's read goes first by OFFSET cycles, or the SnpShared of A
      offset = r - rounds / 2;
      if (offset >= 0) begin
        home.release_hidden(line_b);
        wait_cycles(offset);
        home.recall(line_a, 1'b0);
      end else begin
        home.recall(line_a, 1'b0);
        wait_cycles(-offset);
        home.release_hidden(line_b);
      end
      wait_line_free(line_a, 4000, waited);
      if (line_busy(line_a)) begin
        fail($sformatf("dr32 round %0d: SnpShared of A not answered", r));
        return;
      end
      memory_a = memory_of(loc_a);
      if (memory_a != value_a)
        fail($sformatf("dr32 round %0d: the home holds A = %h after the downgrade, St A wrote %h", r,
                       memory_a, value_a));
      wait_finished("dr32", TB_RRB_WAIT);
      rrb_prog.code[0].delete();
      if (tb_cl_probe_pkg::park_count(0) > parks) begin
        tb_cl_probe_pkg::park_t park;
        park = park_record(0, parks);
        $display("tb: dr32 round %0d offset %0d: parked %0d cycles after the write of B", r, offset,
                 park.park_cycle - park.write_cycle);
        if (park.write_cycle >= 0 && park.park_cycle - park.write_cycle > closest)
          closest = int'(park.park_cycle - park.write_cycle);
      end else begin
        $display("tb: dr32 round %0d offset %0d: the snoop did not park", r, offset);
        late++;
      end
    end
    $display("tb: dr32 latest park %0d cycles after the write of B, %0d rounds too late to park", closest, late);
    if (closest < -2 || late == 0) fail("dr32: the sweep did not carry the downgrade across the write of B");
    settle("dr32");
    check_park_worst("dr32");
  endtask

  // --------------------------------------------------------------------------
  // DR-33: parked invalidation and younger traffic in its L1 set
  // --------------------------------------------------------------------------

  // Unit 0 stores to C (held back) and to A, which drains past it under an
  // entry; unit 1's store to A parks a SnpUnique there. Younger loads of
  // ten lines of A's L1 set and a store to X in the same set then fill and
  // evict around A's pinned way. A's answer must carry St A, and X's store
  // must survive.
  task test_cl_dr33();
    int              loc_c;
    int              loc_a;
    int              loc_x;
    int              loc_e  [10];
    int              drain  [2];
    tb_line_t        line_a;
    tb_line_t        line_c;
    longint unsigned value_a;
    longint unsigned value_a1;
    longint unsigned value_x;
    longint          entries;
    int              parks;
    int              waited;
    bit              ok;
    if (!need_two("dr33")) return;
    rrb_setup();
    rrb_prog = new("dr33", ncores);
    loc_c    = line_in_set("C", 9, TB_PLACE_LOW);
    loc_a    = line_in_set("A", 21, TB_PLACE_HIGH);
    loc_x    = line_in_set("X", 21, TB_PLACE_HIGH);
    foreach (loc_e[k]) loc_e[k] = line_in_set($sformatf("E%0d", k), 21);
    foreach (drain[c]) drain[c] = line_in_set($sformatf("drain%0d", c), 3 + c);
    line_a = line_of_loc(loc_a);
    line_c = line_of_loc(loc_c);
    place(rrb_prog);
    rrb_prog.code[0].push_back(store_to(loc_a));
    rrb_prog.code[0].push_back(store_to(loc_x));
    add_end(0, drain[0]);
    run_code("dr33 warm-up");

    home.hidden_reads[line_c] = 8'b01;
    entries  = probe(0, "entries");
    parks    = tb_cl_probe_pkg::park_count(0);
    value_a  = gen.unique_value(rrb_prog.locs[loc_a]);
    value_x  = gen.unique_value(rrb_prog.locs[loc_x]);
    value_a1 = gen.unique_value(rrb_prog.locs[loc_a]);
    rrb_prog.code[0].push_back(store_to(loc_c));
    rrb_prog.code[0].push_back(gen.store(loc_a, value_a));
    foreach (loc_e[k]) rrb_prog.code[0].push_back(gen.load(10 + k, loc_e[k], 1'b0));
    rrb_prog.code[0].push_back(gen.store(loc_x, value_x));
    add_end(0, drain[0]);
    rrb_prog.code[1].push_back(gen.store(loc_a, value_a1));
    add_end(1, drain[1]);
    cores[0].load(rrb_prog, 0);
    wait_probe(0, "entries", entries + 1, "store entry for A", ok);
    if (!ok) return;
    cores[1].load(rrb_prog, 1);
    wait_cl(0, "parks", parks + 1, "SnpUnique of A parked", ok);
    if (!ok) return;
    wait_cycles(400);
    if (!line_busy(line_a)) fail("dr33: the parked invalidation of A was answered before C was written");
    home.release_hidden(line_c);
    wait_line_free(line_a, 4000, waited);
    if (memory_of(loc_a) != value_a)
      fail($sformatf("dr33: the home took A = %h from the parked answer, St A wrote %h", memory_of(loc_a),
                     value_a));
    wait_finished("dr33", TB_RRB_WAIT);
    settle("dr33");
    if (memory_of(loc_x) != value_x) fail($sformatf("dr33: X ends at %h, its store wrote %h", memory_of(loc_x), value_x));
    if (memory_of(loc_a) != value_a1) fail($sformatf("dr33: A ends at %h, unit 1 wrote %h", memory_of(loc_a), value_a1));
    check_park_worst("dr33");
  endtask

  // --------------------------------------------------------------------------
  // DR-34: release with an LR held on the line, and with credits held back
  // --------------------------------------------------------------------------

  // Unit 0 runs LR Y, then a store to C (held back), a fence and a load of
  // Y that completes past C under a load entry, then SC Y. Unit 1's store
  // to Y parks a SnpUnique in the entry while the reservation is held. C is
  // released 0 to 40 cycles after the park, and the released answer must
  // leave within the bound; the SC must then fail.
  task test_cl_dr34_lr();
    int delays[4] = '{0, 4, 16, 40};
    if (!need_two("dr34_lr")) return;
    rrb_setup();
    foreach (delays[r]) begin
      int       loc_c;
      int       loc_y;
      int       drain [2];
      int       parks;
      tb_line_t line_c;
      tb_instr  instr;
      longint   entries;
      bit       ok;
      rrb_prog = new($sformatf("dr34_lr_%0d", r), ncores);
      loc_c    = line_in_set($sformatf("C%0d", r), 9 + r, TB_PLACE_LOW);
      loc_y    = line_in_set($sformatf("Y%0d", r), 21 + r);
      foreach (drain[c]) drain[c] = line_in_set($sformatf("drain%0d_%0d", c, r), 3 + c);
      line_c = line_of_loc(loc_c);
      place(rrb_prog);
      rrb_prog.code[0].push_back(gen.load(30, loc_y, 1'b0));
      add_end(0, drain[0]);
      run_code("dr34_lr warm-up");

      home.hidden_reads[line_c] = 8'b01;
      entries = probe(0, "load_entries");
      parks   = tb_cl_probe_pkg::park_count(0);
      rrb_prog.code[0].push_back(gen.atomic(OP_LR, 0, 5, loc_y, 0));
      rrb_prog.code[0].push_back(store_to(loc_c));
      rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
      rrb_prog.code[0].push_back(gen.load(6, loc_y, 1'b0));
      instr                = gen.atomic(OP_SC, 0, 7, loc_y, gen.unique_value(rrb_prog.locs[loc_y]));
      instr.check          = 1'b1;
      instr.expected_value = 1;
      rrb_prog.code[0].push_back(instr);
      add_end(0, drain[0]);
      rrb_prog.code[1].push_back(store_to(loc_y));
      add_end(1, drain[1]);
      cores[0].load(rrb_prog, 0);
      wait_probe(0, "load_entries", entries + 1, "load entry for Y", ok);
      if (!ok) return;
      cores[1].load(rrb_prog, 1);
      wait_cl(0, "parks", parks + 1, "SnpUnique of Y parked", ok);
      if (!ok) return;
      wait_cycles(delays[r]);
      home.release_hidden(line_c);
      wait_finished("dr34_lr", TB_RRB_WAIT);
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
      begin
        tb_cl_probe_pkg::park_t park;
        park = park_record(0, parks);
        if (park.forward_cycle < 0 || park.write_cycle < 0) begin
          fail($sformatf("dr34_lr round %0d: the parked answer was not seen at lsu_rsp and l2_rsp", r));
        end else begin
          $display("tb: dr34_lr release %0d cycles after the park: answer at lsu_rsp W+%0d, at l2_rsp W+%0d",
                   delays[r], park.answer_cycle - park.write_cycle, park.forward_cycle - park.write_cycle);
        end
      end
    end
    settle("dr34_lr");
    check_park_worst("dr34_lr");
  endtask

  // Unit 0 makes a group of two store entries, X1 and X2, behind a store to
  // C, and unit 1's stores park two SnpUniques there. The home then keeps
  // back the RSP-out credits of cluster 0 while the reads of six lines take
  // the L2's free credits with their CompAcks, and C is released during the
  // hold. Both released answers must leave within the bound on the credits
  // that the L2 reserved.
  task test_cl_dr34_credits();
    int holds[4] = '{300, 500, 700, 900};
    if (!need_two("dr34_credits")) return;
    rrb_setup();
    foreach (holds[r]) begin
      int       loc_c;
      int       loc_w;
      int       loc_x  [2];
      int       loc_m  [6];
      int       drain  [2];
      int       parks;
      int       in_hold;
      tb_line_t line_c;
      tb_line_t line_w;
      longint   entries;
      longint   hold_end;
      bit       ok;
      rrb_prog = new($sformatf("dr34_credits_%0d", r), ncores);
      loc_c    = line_in_set($sformatf("C%0d", r), 9 + r, TB_PLACE_LOW);
      loc_x[0] = line_in_set($sformatf("X1_%0d", r), 21 + r, TB_PLACE_HIGH);
      loc_x[1] = line_in_set($sformatf("X2_%0d", r), 26 + r, TB_PLACE_HIGH);
      loc_w    = line_in_set($sformatf("W%0d", r), 31 + r);
      foreach (loc_m[k]) loc_m[k] = line_in_set($sformatf("M%0d_%0d", k, r), 40 + k);
      foreach (drain[c]) drain[c] = line_in_set($sformatf("drain%0d_%0d", c, r), 3 + c);
      line_c = line_of_loc(loc_c);
      line_w = line_of_loc(loc_w);
      place(rrb_prog);
      foreach (loc_x[k]) rrb_prog.code[0].push_back(store_to(loc_x[k]));
      add_end(0, drain[0]);
      run_code("dr34_credits warm-up");

      home.hidden_reads[line_c] = 8'b01;
      home.hidden_reads[line_w] = 8'b01;
      entries = probe(0, "entries");
      parks   = tb_cl_probe_pkg::park_count(0);
      rrb_prog.code[0].push_back(store_to(loc_c));
      foreach (loc_x[k]) rrb_prog.code[0].push_back(store_to(loc_x[k]));
      rrb_prog.code[0].push_back(gen.load(8, loc_w, 1'b0));
      foreach (loc_m[k]) begin
        tb_instr instr;
        instr      = gen.load(9 + k, loc_m[k], 1'b0);
        instr.areg = 8;
        rrb_prog.code[0].push_back(instr);
      end
      add_end(0, drain[0]);
      foreach (loc_x[k]) rrb_prog.code[1].push_back(store_to(loc_x[k]));
      add_end(1, drain[1]);
      cores[0].load(rrb_prog, 0);
      wait_probe(0, "entries", entries + 2, "store entries for X1 and X2", ok);
      if (!ok) return;
      cores[1].load(rrb_prog, 1);
      wait_cl(0, "parks", parks + 2, "SnpUniques of X1 and X2 parked", ok);
      if (!ok) return;

      home.ports[0].hold_until[TB_CH_RSP] = home.cycle + holds[r];
      hold_end = tb_cl_probe_pkg::cycle + holds[r];
      home.release_hidden(line_w);
      wait_cycles(150);
      home.release_hidden(line_c);
      wait_finished("dr34_credits", TB_RRB_WAIT);
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();

      in_hold = 0;
      for (int k = parks; k < parks + 2; k++) begin
        tb_cl_probe_pkg::park_t park;
        park = park_record(0, k);
        if (park.forward_cycle < 0 || park.write_cycle < 0) begin
          fail($sformatf("dr34_credits round %0d: a parked answer was not seen at lsu_rsp and l2_rsp", r));
          continue;
        end
        if (park.forward_cycle < hold_end) in_hold++;
        $display("tb: dr34_credits hold %0d: answer at l2_rsp W+%0d, %0d cycles before the credits came back",
                 holds[r], park.forward_cycle - park.write_cycle, hold_end - park.forward_cycle);
      end
      if (in_hold == 0) fail($sformatf("dr34_credits round %0d: no release while the home held the credits", r));
    end
    settle("dr34_credits");
    check_park_worst("dr34_credits");
  endtask

  // --------------------------------------------------------------------------
  // DR-35: an L2 victim whose PLRU way is pinned, on two clusters at once
  // --------------------------------------------------------------------------

  // Each cluster fills its own L2 set S with A first and seven other lines,
  // so that the PLRU points at A's way, and then makes a store entry for A
  // behind a store to C that the home keeps back. In the first variant a
  // load of B, in S and waiting for a held read of W, misses into S after
  // the pin. In the second, a store to B older than A misses as in the
  // review's case. The L2 must choose an unpinned way, and both clusters
  // must finish within the watchdog.
  task test_cl_dr35();
    if (!need_two("dr35")) return;
    rrb_setup();
    for (int variant = 0; variant < 2; variant++) begin
      int       set    [2];
      int       loc_a  [2];
      int       loc_b  [2];
      int       loc_c  [2];
      int       loc_w  [2];
      int       loc_l  [2] [7];
      int       drain  [2];
      tb_line_t line_c [2];
      tb_line_t line_w [2];
      longint   entries[2];
      longint   recalls[2];
      bit       ok;
      rrb_prog = new($sformatf("dr35_%0d", variant), ncores);
      for (int c = 0; c < 2; c++) begin
        set[c]   = GRF_SETS * rng.below(TB_CL_COLORS) + 12 + 4 * variant + c;
        loc_c[c] = line_in_set($sformatf("C%0d", c), 9 + 2 * variant + c, TB_PLACE_LOW);
        loc_b[c] = l2_line($sformatf("B%0d", c), set[c], TB_PLACE_HIGH);
        loc_a[c] = l2_line($sformatf("A%0d", c), set[c], TB_PLACE_HIGH);
        loc_w[c] = line_in_set($sformatf("W%0d", c), 50 + c);
        for (int k = 0; k < 7; k++) loc_l[c][k] = l2_line($sformatf("L%0d_%0d", c, k), set[c]);
        drain[c]  = line_in_set($sformatf("drain%0d", c), 3 + c);
        line_c[c] = line_of_loc(loc_c[c]);
        line_w[c] = line_of_loc(loc_w[c]);
      end
      place(rrb_prog);
      for (int c = 0; c < 2; c++) begin
        rrb_prog.code[c].push_back(store_to(loc_a[c]));
        for (int k = 0; k < 7; k++) rrb_prog.code[c].push_back(gen.load(30, loc_l[c][k], 1'b0));
        add_end(c, drain[c]);
      end
      run_code("dr35 warm-up");

      for (int c = 0; c < 2; c++) begin
        home.hidden_reads[line_c[c]] = 8'(1 << c);
        home.hidden_reads[line_w[c]] = 8'(1 << c);
        entries[c] = probe(c, "entries");
        recalls[c] = cl_event(c, "recalls");
        rrb_prog.code[c].push_back(store_to(loc_c[c]));
        if (variant == 0) begin
          tb_instr instr;
          rrb_prog.code[c].push_back(store_to(loc_a[c]));
          rrb_prog.code[c].push_back(gen.load(7, loc_w[c], 1'b0));
          instr      = gen.load(8, loc_b[c], 1'b0);
          instr.areg = 7;
          rrb_prog.code[c].push_back(instr);
        end else begin
          rrb_prog.code[c].push_back(store_to(loc_b[c]));
          rrb_prog.code[c].push_back(store_to(loc_a[c]));
        end
        add_end(c, drain[c]);
      end
      start_program(rrb_prog, 0);
      for (int c = 0; c < 2; c++) begin
        wait_probe(c, "entries", entries[c] + 1, "store entry for A", ok);
        if (!ok) return;
      end
      for (int c = 0; c < 2; c++) home.release_hidden(line_w[c]);
      wait_cycles(400);
      for (int c = 0; c < 2; c++) home.release_hidden(line_c[c]);
      wait_finished($sformatf("dr35 variant %0d", variant), TB_RRB_WAIT);
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
      for (int c = 0; c < 2; c++) begin
        $display("tb: dr35 variant %0d cluster %0d: %0d recalls", variant, c,
                 cl_event(c, "recalls") - recalls[c]);
      end
    end
    settle("dr35");
    check_park_worst("dr35");
  endtask

  // --------------------------------------------------------------------------
  // C-1: an entry request just after the line's refill
  // --------------------------------------------------------------------------

  // L2 set S holds Y and seven F lines, with the PLRU at Y, while the L1
  // keeps Y and has dropped the F lines. Unit 0 then stores to C (held
  // back), loads Z of S, which recalls Y, and stores to Y. The store's
  // ReadUnique brings Y back, and its drain past C asks for an entry while
  // the LSU's CompAck of that fill may still be out. The link checker fails
  // any grant made while a fill of the line waits for CompAck. Home latencies
  // grow from round to round.
  task test_entry_request_after_refill();
    rrb_setup();
    for (int r = 0; r < 6; r++) begin
      int       set;
      int       loc_y;
      int       loc_z;
      int       loc_c;
      int       loc_f   [7];
      int       drain;
      tb_line_t line_c;
      tb_line_t line_y;
      longint   recalls;
      longint   refusals;
      rrb_prog = new($sformatf("refill_%0d", r), ncores);
      set      = GRF_SETS * rng.below(TB_CL_COLORS) + 16 + r;
      loc_y    = l2_line($sformatf("Y%0d", r), set, TB_PLACE_HIGH);
      foreach (loc_f[k]) loc_f[k] = l2_line($sformatf("F%0d_%0d", k, r), set);
      loc_z  = l2_line($sformatf("Z%0d", r), set);
      loc_c  = line_in_set($sformatf("C%0d", r), 9 + r % 4, TB_PLACE_LOW);
      drain  = line_in_set($sformatf("drain%0d", r), 3);
      line_c = line_of_loc(loc_c);
      line_y = line_of_loc(loc_y);
      place(rrb_prog);

      // Y enters the L2 set first; a second load keeps it in the L1
      rrb_prog.code[0].push_back(store_to(loc_y));
      foreach (loc_f[k]) rrb_prog.code[0].push_back(gen.load(30, loc_f[k], 1'b0));
      rrb_prog.code[0].push_back(gen.load(30, loc_y, 1'b0));
      push_out_of_l1(0, loc_f[0], 7, $sformatf("f%0d", r));
      add_end(0, drain);
      run_code("refill warm-up");

      home.knobs.lat_min        = 2 + r;
      home.knobs.lat_max        = 4 + 6 * r;
      home.hidden_reads[line_c] = 8'b01;
      recalls                   = cl_event(0, "recalls");
      refusals                  = cl_event(0, "refusals");
      rrb_prog.code[0].push_back(store_to(loc_c));
      rrb_prog.code[0].push_back(gen.load(5, loc_z, 1'b0));
      rrb_prog.code[0].push_back(store_to(loc_y));
      add_end(0, drain);
      start_program(rrb_prog, 0);
      wait_cycles(600);
      home.release_hidden(line_c);
      wait_finished("refill", TB_RRB_WAIT);
      rrb_prog.code[0].delete();
      $display("tb: refill round %0d: %0d recalls, %0d entry requests for Y in all, %0d refusals", r,
               cl_event(0, "recalls") - recalls,
               tb_cl_probe_pkg::requested_lines[0].exists(line_y) ? tb_cl_probe_pkg::requested_lines[0][line_y] : 0,
               cl_event(0, "refusals") - refusals);
    end
    quiet_models();
    settle("refill");
    check_park_worst("refill");
  endtask

  // --------------------------------------------------------------------------
  // C-2 and C-5: a snoop of a line just freed and written back
  // --------------------------------------------------------------------------

  // Unit 0 stores to C (held back) and to Y, which drains past C under a
  // store entry. C is released, which frees the entry, and around it ten
  // loads push Y out of the L1, so that it is written back, while unit 1
  // loads Y. The two events are swept against the release. The load must
  // read unit 0's value, and the home must hold it. With L2_DIRTY the L2's
  // own copy of Y is dirty (C-2); otherwise it is clean, so that a marked
  // snoop answered "data in WriteBack" must wait for that WriteBack (C-5).
  task writeback_race(string name, bit l2_dirty);
    int rounds;
    if (!need_two(name)) return;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
    rrb_setup();
    for (int r = 0; r < rounds; r++) begin
      int              loc_c;
      int              loc_y;
      int              loc_w;
      int              drain      [2];
      int              evict_delay;
      int              read_delay;
      int              first_evict;
      tb_line_t        line_c;
      tb_line_t        line_w;
      tb_line_t        line_y;
      longint unsigned value_y;
      longint          entries;
      int              waited;
      bit              ok;
      rrb_prog = new($sformatf("%s_%0d", name, r), ncores);
      loc_c    = line_in_set($sformatf("C%0d", r), 9 + r % 4, TB_PLACE_LOW);
      loc_y    = line_in_set($sformatf("Y%0d", r), 21 + r % 4, TB_PLACE_HIGH);
      loc_w    = line_in_set($sformatf("W%0d", r), 31 + r % 4);
      foreach (drain[c]) drain[c] = line_in_set($sformatf("drain%0d_%0d", c, r), 3 + c);
      line_c = line_of_loc(loc_c);
      line_w = line_of_loc(loc_w);
      line_y = line_of_loc(loc_y);
      place(rrb_prog);

      // Y dirty in the L1, and in the L2 as well with L2_DIRTY
      if (l2_dirty) begin
        rrb_prog.code[0].push_back(store_to(loc_y));
        push_out_of_l1(0, loc_y, 10, $sformatf("w%0d", r));
        rrb_prog.code[0].push_back(store_to(loc_y));
      end else begin
        rrb_prog.code[0].push_back(gen.load(30, loc_y, 1'b0));
        rrb_prog.code[0].push_back(store_to(loc_y));
      end
      add_end(0, drain[0]);
      run_code($sformatf("%s warm-up", name));

      home.hidden_reads[line_c] = 8'b01;
      home.hidden_reads[line_w] = 8'b01;
      entries = probe(0, "entries");
      value_y = gen.unique_value(rrb_prog.locs[loc_y]);
      rrb_prog.code[0].push_back(store_to(loc_c));
      rrb_prog.code[0].push_back(gen.store(loc_y, value_y));
      rrb_prog.code[0].push_back(gen.load(8, loc_w, 1'b0));
      first_evict = rrb_prog.code[0].size();
      push_out_of_l1(0, loc_y, 10, $sformatf("e%0d", r));
      for (int k = first_evict; k < rrb_prog.code[0].size(); k++) rrb_prog.code[0][k].areg = 8;
      add_end(0, drain[0]);
      rrb_prog.code[1].push_back(checked_load(1, loc_y, value_y));
      add_end(1, drain[1]);
      cores[0].load(rrb_prog, 0);
      wait_probe(0, "entries", entries + 1, "store entry for Y", ok);
      if (!ok) return;
      wait_cycles(20);

      evict_delay = r % 8;
      read_delay  = 3 * (r / 8);
      home.release_hidden(line_c);
      if (evict_delay <= read_delay) begin
        wait_cycles(evict_delay);
        home.release_hidden(line_w);
        wait_cycles(read_delay - evict_delay);
        cores[1].load(rrb_prog, 1);
      end else begin
        wait_cycles(read_delay);
        cores[1].load(rrb_prog, 1);
        wait_cycles(evict_delay - read_delay);
        home.release_hidden(line_w);
      end
      wait_finished(name, TB_RRB_WAIT);
      wait_line_free(line_y, 4000, waited);
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
      if (memory_of(loc_y) != value_y)
        fail($sformatf("%s round %0d: the home holds Y = %h, unit 0 wrote %h", name, r, memory_of(loc_y), value_y));
    end
    settle(name);
    check_park_worst(name);
  endtask

  // --------------------------------------------------------------------------
  // C-3: the L1 keeps a line whose entry is asked for
  // --------------------------------------------------------------------------

  // Unit 0 stores to C (held back) and to Y, owned and dirty, with twelve
  // loads of Y's L1 set placed around the store: K of them before it, the
  // rest after. The loads fill and evict around Y while its drain asks for
  // a store entry. The link checker fails a WriteBack or a read of Y from
  // the request until the entry is freed.
  task test_evict_during_entry_request();
    rrb_setup();
    for (int k = 0; k <= 12; k += 2) begin
      int       loc_c;
      int       loc_y;
      int       drain;
      tb_line_t line_c;
      longint   writebacks;
      rrb_prog = new($sformatf("evict_%0d", k), ncores);
      loc_c    = line_in_set($sformatf("C%0d", k), 9 + k % 4, TB_PLACE_LOW);
      loc_y    = line_in_set($sformatf("Y%0d", k), 21 + k % 4, TB_PLACE_HIGH);
      drain    = line_in_set($sformatf("drain%0d", k), 3);
      line_c   = line_of_loc(loc_c);
      place(rrb_prog);
      rrb_prog.code[0].push_back(store_to(loc_y));
      add_end(0, drain);
      run_code("evict warm-up");

      home.hidden_reads[line_c] = 8'b01;
      writebacks = cl_event(0, "writebacks");
      rrb_prog.code[0].push_back(store_to(loc_c));
      push_out_of_l1(0, loc_y, 12, $sformatf("e%0d", k));
      rrb_prog.code[0].insert(1 + k, store_to(loc_y));
      add_end(0, drain);
      start_program(rrb_prog, 0);
      wait_cycles(400);
      home.release_hidden(line_c);
      wait_finished("evict", TB_RRB_WAIT);
      rrb_prog.code[0].delete();
      $display("tb: evict round %0d: %0d WriteBacks from the LSU", k, cl_event(0, "writebacks") - writebacks);
    end
    settle("evict");
    check_park_worst("evict");
  endtask

  // --------------------------------------------------------------------------
  // C-4: a marked snoop and the grant of its entry
  // --------------------------------------------------------------------------

  // Unit 0 stores to C (held back), fences and loads Y, which completes
  // past C under a load entry. Unit 1's store to Y starts D cycles after
  // unit 0's program, for D from 0 to 23, so that its SnpUnique meets the
  // entry request in the L2 in both orders. The link checker fails a marked
  // snoop at the LSU's port before the cycle after its grant. A snoop that
  // parks must wait for C.
  task test_marked_snoop_before_grant();
    int close_rounds;
    if (!need_two("marked_snoop_before_grant")) return;
    rrb_setup();
    close_rounds = 0;
    for (int d = 0; d < 24; d++) begin
      int       loc_c;
      int       loc_y;
      int       drain [2];
      int       parks;
      tb_line_t line_c;
      tb_line_t line_y;
      longint   marked;
      rrb_prog = new($sformatf("before_grant_%0d", d), ncores);
      loc_c    = line_in_set($sformatf("C%0d", d), 9 + d % 4, TB_PLACE_LOW);
      loc_y    = line_in_set($sformatf("Y%0d", d), 21 + d % 4);
      foreach (drain[c]) drain[c] = line_in_set($sformatf("drain%0d_%0d", c, d), 3 + c);
      line_c = line_of_loc(loc_c);
      line_y = line_of_loc(loc_y);
      place(rrb_prog);
      rrb_prog.code[0].push_back(gen.load(30, loc_y, 1'b0));
      add_end(0, drain[0]);
      run_code("before_grant warm-up");

      home.hidden_reads[line_c] = 8'b01;
      parks  = tb_cl_probe_pkg::park_count(0);
      marked = cl_event(0, "marked");
      rrb_prog.code[0].push_back(store_to(loc_c));
      rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
      rrb_prog.code[0].push_back(gen.load(1, loc_y, 1'b0));
      add_end(0, drain[0]);
      rrb_prog.code[1].push_back(store_to(loc_y));
      add_end(1, drain[1]);
      cores[0].load(rrb_prog, 0);
      wait_cycles(d);
      cores[1].load(rrb_prog, 1);
      wait_cycles(300);
      if (tb_cl_probe_pkg::park_count(0) > parks && !line_busy(line_y))
        fail($sformatf("before_grant round %0d: the parked snoop of Y was answered before C was written", d));
      home.release_hidden(line_c);
      wait_finished("before_grant", TB_RRB_WAIT);
      foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
      if (cl_event(0, "marked") > marked) begin
        $display("tb: before_grant delay %0d: marked snoop at the LSU %0d cycles after the grant", d,
                 tb_cl_probe_pkg::view[0].mark_gap_last);
        if (tb_cl_probe_pkg::view[0].mark_gap_last <= 4) close_rounds++;
      end else begin
        $display("tb: before_grant delay %0d: the snoop was not marked", d);
      end
    end
    if (close_rounds == 0) fail("before_grant: no marked snoop reached the LSU within 4 cycles of its grant");
    settle("before_grant");
    check_park_worst("before_grant");
  endtask

endclass
