// ============================================================================
// tb_tests_release.svh
// Parked answers released outside an SB drain
// ============================================================================

localparam int TB_RL_LOADS  = GRF_RRB_GROUP;    // load entries, one release group
localparam int TB_RL_PROBES = GRF_RSP_CREDITS;  // plain snoops that spend the free credits
localparam int TB_RL_ROUNDS = 7;
localparam int TB_RL_HOLD   = 64;               // RSP-out credits kept back after the completion
localparam int TB_RL_WAIT   = 2000;

typedef enum int {
  TB_RL_DEVICE,
  TB_RL_FENCE,
  TB_RL_AMO,
  TB_RL_SC
} tb_rl_kind_e;

class tb_tests_release extends tb_tests_credit;

  // Cycles from the start of the AXI writes to the plain snoops, one a round
  int              probe_offset[TB_RL_ROUNDS] = '{-24, -6, -3, 0, 2, 4, 7};

  string           rl_name;
  int              loc_c;
  int              loc_z;
  int              loc_dev;
  int              loc_y      [TB_RL_LOADS];
  int              loc_probe  [TB_RL_PROBES];
  int              rl_drain;
  tb_line_t        line_y     [TB_RL_LOADS];
  longint unsigned stored_y   [TB_RL_LOADS];

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "release_device": test_release_late(TB_RL_DEVICE);
      "release_fence":  test_release_late(TB_RL_FENCE);
      "release_amo":    test_release_atomic(TB_RL_AMO);
      "release_sc":     test_release_atomic(TB_RL_SC);
      default:          super.run_rrb_test(name, known);
    endcase
  endtask

  static function string kind_name(tb_rl_kind_e kind);
    case (kind)
      TB_RL_DEVICE: return "release_device";
      TB_RL_FENCE:  return "release_fence";
      TB_RL_AMO:    return "release_amo";
      default:      return "release_sc";
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Placement and port events
  // --------------------------------------------------------------------------

  // Fresh lines for one run. The Y lines ascend above C, and D lies in the
  // device window below every cacheable page, so a load of Y may complete
  // past C and D under the address rule.
  function void rl_place(string name, int round);
    rl_name  = name;
    rrb_prog = new(name, ncores);
    loc_c    = line_in_set($sformatf("C%0d", round), 9, TB_PLACE_LOW);
    foreach (loc_y[k]) loc_y[k] = line_in_set($sformatf("Y%0d_%0d", round, k), 20 + k, TB_PLACE_HIGH);
    loc_z = line_in_set($sformatf("Z%0d", round), 26);
    foreach (loc_probe[k]) loc_probe[k] = line_in_set($sformatf("P%0d_%0d", round, k), 30 + k);
    loc_dev = gen.add(rrb_prog, $sformatf("D%0d", round), GRF_SIZE_D,
                      TB_LOW_DEVICE_VA_BASE + 64'h100 + 8 * round);
    rrb_prog.locs[loc_dev].device = 1'b1;
    rl_drain = line_in_set($sformatf("drain%0d", round), 3);
    foreach (loc_y[k]) line_y[k] = line_of_loc(loc_y[k]);
    place(rrb_prog);
  endfunction

  // Y lines dirty in unit 0, and Z in the cache when ATOMIC is set, in plain
  // TSO; then TSO with the RRB
  task rl_warm(bit atomic);
    set_mode_all(GRF_MODE_TSO);
    foreach (loc_y[k]) begin
      rrb_prog.code[0].push_back(store_to(loc_y[k]));
      stored_y[k] = rrb_prog.code[0][$].src_imm;
    end
    if (atomic) rrb_prog.code[0].push_back(gen.load(30, loc_z, 1'b0));
    add_end(0, rl_drain);
    run_code({rl_name, " warm-up"});
    wait_home_idle({rl_name, " warm-up"});
    set_mode_all(GRF_MODE_TSO_RRB);
    tb_rrb_probe_pkg::clear_logs(0);
  endtask

  function int sq_used();
    return GRF_SQ_ENTRIES - int'(vifs[0].lsu_sq_free);
  endfunction

  function bit answer_on_port(int id);
    return vifs[0].lsu_rsp_valid && vifs[0].lsu_rsp_opcode == GRF_RSP_SNPRESP &&
        int'(vifs[0].lsu_rsp_id) == id;
  endfunction

  // Each answer must carry the dirty data, and memory must hold it once the
  // line is back at the home.
  function void rl_check_data();
    foreach (line_y[k]) begin
      bit [43:0] pa;
      pa = dtlb.translate(rrb_prog.locs[loc_y[k]].va);
      if (!home.ports[0].last_answer.exists(line_y[k])) begin
        fail($sformatf("%s: no answer of Y%0d seen by the home", rl_name, k));
        continue;
      end
      if (home.ports[0].last_answer[line_y[k]].resp != GRF_SNPRESP_I_D)
        fail($sformatf("%s: Y%0d answered %0d, expected I_D", rl_name, k,
                       home.ports[0].last_answer[line_y[k]].resp));
      if (home.mem.read(pa, GRF_SIZE_D) != stored_y[k])
        fail($sformatf("%s: memory holds %h for Y%0d, the unit wrote %h", rl_name,
                       home.mem.read(pa, GRF_SIZE_D), k, stored_y[k]));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Release by a device store or a fence
  // --------------------------------------------------------------------------

  // Device stores fill the device path while the AXI device refuses every
  // transfer, so the last of them waits in the SQ. A FENCE RW,RW follows,
  // and in the device test one more device store, which the load pointers
  // then name. The loads of Y complete past them into one release group.
  // The home parks a SnpUnique of each dirty Y line and keeps its RSP-out
  // credits back. It snoops the P lines, which the unit does not hold, at
  // an offset from the start of the AXI writes, so that plain answers spend
  // the credits above the reservation before, around or after the
  // completion. The SQ count at the port falls as each waiting device store
  // is taken, and each released answer must leave RSP out within
  // GRF_PARK_ANSWER_BOUND cycles of the fall that completes the pointer,
  // while the credits are still kept back.
  task test_release_late(tb_rl_kind_e kind);
    int worst;
    int short_rounds;

    if (ncores != 2) begin
      fail("release tests run on two units");
      return;
    end
    quiet_models();
    foreach (apbs[c]) apbs[c].write(GRF_REG_ENABLE, 32'hE);

    worst        = 0;
    short_rounds = 0;
    foreach (probe_offset[r]) begin
      int after;
      int rsp_min;
      rl_place($sformatf("%s round %0d", kind_name(kind), r), r);
      rl_round(kind, probe_offset[r], after, rsp_min);
      if (after < 0) return;
      if (after > worst) worst = after;
      if (rsp_min <= TB_RL_LOADS) short_rounds++;
    end

    rl_name = kind_name(kind);
    fig_print({rl_name, "_rounds_short"}, real'(short_rounds));
    fig_print({rl_name, "_answer_worst"}, real'(worst));
    fig_target({rl_name, "_answer_worst"}, real'(worst), real'(GRF_PARK_ANSWER_BOUND), "<=");
    if (short_rounds == 0)
      fail($sformatf("%s: the unit never held only the reserved credits before a completion", rl_name));
    check_park_worst(rl_name);
  endtask

  // AFTER is the latest answer in cycles from the completion, or -1 when the
  // case was not built. RSP_MIN is the fewest RSP-out credits the unit held
  // from the park to the completion.
  task rl_round(tb_rl_kind_e kind, int offset, output int after, output int rsp_min);
    longint entries;
    longint parks;
    longint done_at;
    longint answer_at [TB_RL_LOADS];
    int     id        [TB_RL_LOADS];
    int     left;
    int     waiting;
    bit     ok;

    after = -1;
    rl_warm(1'b0);

    // Load entries behind the waiting device store
    axis[0].knobs.ready_pct = 0;
    entries = probe(0, "load_entries");
    for (int k = 0; k < GRF_DEVQ_ENTRIES + 2; k++)
      rrb_prog.code[0].push_back(gen.store(loc_dev, 64'hD000 + k));
    rrb_prog.code[0].push_back(gen.fence(4'b0011, 4'b0011));
    if (kind == TB_RL_DEVICE) rrb_prog.code[0].push_back(gen.store(loc_dev, 64'hD100));
    foreach (loc_y[k]) rrb_prog.code[0].push_back(checked_load(1 + k, loc_y[k], stored_y[k]));
    cores[0].load(rrb_prog, 0);
    wait_probe(0, "load_entries", entries + TB_RL_LOADS, {rl_name, ": load entries of Y"}, ok);
    if (!ok) return;
    wait_finished(rl_name, TB_RRB_WAIT);

    // The fall to LEFT is the leave of the device store that the pointers
    // name, or of the one just ahead of the fence.
    waiting = sq_used();
    left    = kind == TB_RL_DEVICE ? 0 : 1;
    if (waiting <= left) begin
      fail($sformatf("%s: %0d SQ entries left, no device store waits", rl_name, waiting));
      return;
    end

    // Parked snoops and the credits kept back
    parks = probe(0, "snoop_parks");
    foreach (line_y[k]) home.recall(line_y[k], 1'b1);
    wait_probe(0, "snoop_parks", parks + TB_RL_LOADS, {rl_name, ": SnpUnique of Y parked"}, ok);
    if (!ok) return;
    foreach (id[k]) id[k] = tb_rrb_probe_pkg::parked[0][k].id;
    home.ports[0].hold_until[TB_CH_RSP] = home.cycle + TB_RRB_WAIT;
    rsp_min = home.ports[0].unit_credits[TB_CH_RSP];
    if (offset < 0) begin
      foreach (loc_probe[k]) home.probe(0, line_of_loc(loc_probe[k]), 1'b1);
      wait_cycles(-offset);
    end

    // Completion and answers, counted at the port in one loop
    axis[0].knobs.ready_pct = 100;
    done_at   = -1;
    answer_at = '{default: -1};
    for (int t = 0; t < TB_RL_WAIT; t++) begin
      bit answered;
      if (t == offset) foreach (loc_probe[k]) home.probe(0, line_of_loc(loc_probe[k]), 1'b1);
      @(negedge vifs[0].clk);
      if (done_at < 0 && home.ports[0].unit_credits[TB_CH_RSP] < rsp_min)
        rsp_min = home.ports[0].unit_credits[TB_CH_RSP];
      if (done_at < 0 && sq_used() == left) begin
        done_at = cycle;
        home.ports[0].hold_until[TB_CH_RSP] = home.cycle + TB_RL_HOLD;
      end
      answered = done_at >= 0;
      foreach (id[k]) begin
        if (answer_at[k] < 0 && answer_on_port(id[k])) answer_at[k] = cycle;
        answered &= answer_at[k] >= 0;
      end
      if (answered && t >= offset) break;
    end
    if (done_at < 0) begin
      fail($sformatf("%s: the waiting device store never left the SQ", rl_name));
      return;
    end

    after = 0;
    foreach (answer_at[k]) begin
      if (answer_at[k] < 0) begin
        fail($sformatf("%s: no answer of Y%0d on RSP out", rl_name, k));
        after = TB_RL_WAIT;
      end else if (answer_at[k] - done_at > after) begin
        after = int'(answer_at[k] - done_at);
      end
    end
    $display("tb: %s, plain snoops at %0d: %0d SQ entries waited, RSP-out credits fell to %0d, last answer %0d cycles after the completion",
             rl_name, offset, waiting, rsp_min, after);

    home.ports[0].hold_until[TB_CH_RSP] = home.cycle;
    wait_home_idle(rl_name);
    rl_check_data();
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, rl_drain);
    run_code({rl_name, " end"});
    settle(rl_name);
  endtask

  // --------------------------------------------------------------------------
  // AMO and SC ahead of a load
  // --------------------------------------------------------------------------

  // An AMO, LR or SC completes before any younger store commits, and no load
  // completes past it while it is incomplete, so it can never be the last
  // older operation of an RRB pointer. The test holds the case at its edge:
  // st C (read kept back); an AMO to Z, or LR and SC to Z; loads of the dirty
  // Y lines. The loads must make no entry while the AMO or SC waits for C,
  // and the SnpUnique of each Y line must be answered at once with its dirty
  // data. C's read is then let go, and the AMO or SC must complete before
  // any load of Y does.
  task test_release_atomic(tb_rl_kind_e kind);
    longint entries;
    longint parks;
    longint start;
    int     atomic_pc;
    int     waited;

    if (ncores != 2) begin
      fail("release tests run on two units");
      return;
    end
    quiet_models();
    foreach (apbs[c]) apbs[c].write(GRF_REG_ENABLE, 32'hE);
    rl_place(kind_name(kind), 0);
    rl_warm(1'b1);

    home.hidden_reads[line_of_loc(loc_c)] = 8'b01;
    entries = probe(0, "load_entries");
    parks   = probe(0, "snoop_parks");
    rrb_prog.code[0].push_back(store_to(loc_c));
    if (kind == TB_RL_AMO) begin
      rrb_prog.code[0].push_back(gen.atomic(OP_AMO, GRF_AMO_SWAP, 5, loc_z,
                                            gen.unique_value(rrb_prog.locs[loc_z])));
    end else begin
      rrb_prog.code[0].push_back(gen.atomic(OP_LR, 0, 5, loc_z, 0));
      rrb_prog.code[0].push_back(gen.atomic(OP_SC, 0, 6, loc_z,
                                            gen.unique_value(rrb_prog.locs[loc_z])));
    end
    atomic_pc = rrb_prog.code[0].size() - 1;
    foreach (loc_y[k]) rrb_prog.code[0].push_back(checked_load(1 + k, loc_y[k], stored_y[k]));
    cores[0].load(rrb_prog, 0);
    wait_cycles(200);

    // Snoops of Y while the AMO or SC waits
    foreach (line_y[k]) home.recall(line_y[k], 1'b1);
    foreach (line_y[k]) begin
      wait_line_free(line_y[k], TB_RL_WAIT, waited);
      if (line_busy(line_y[k]))
        fail($sformatf("%s: SnpUnique of Y%0d not answered while C is held", rl_name, k));
    end
    if (probe(0, "load_entries") != entries)
      fail($sformatf("%s: %0d load entries made behind an incomplete %s", rl_name,
                     probe(0, "load_entries") - entries, kind == TB_RL_AMO ? "AMO" : "SC"));
    if (probe(0, "snoop_parks") != parks) fail($sformatf("%s: a snoop of Y parked", rl_name));
    rl_check_data();

    // Completion order once C is written
    home.release_hidden(line_of_loc(loc_c));
    start = cycle;
    while (cycle - start < TB_RL_WAIT) begin
      tb_uop atomic;
      bit    load_done;
      @(negedge vifs[0].clk);
      atomic    = uop_at(0, atomic_pc);
      load_done = 1'b0;
      foreach (loc_y[k]) begin
        tb_uop load;
        load = uop_at(0, atomic_pc + 1 + k);
        if (load != null && load.done) load_done = 1'b1;
      end
      if (load_done && atomic != null && !atomic.done) begin
        fail($sformatf("%s: a load of Y completed before the older %s", rl_name,
                       kind == TB_RL_AMO ? "AMO" : "SC"));
        break;
      end
      if (atomic == null || atomic.done) break;
    end
    wait_finished(rl_name, TB_RRB_WAIT);
    foreach (rrb_prog.code[c]) rrb_prog.code[c].delete();
    add_end(0, rl_drain);
    run_code({rl_name, " end"});
    settle(rl_name);
    check_park_worst(rl_name);
  endtask

endclass
