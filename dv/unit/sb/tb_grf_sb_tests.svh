// ============================================================================
// tb_grf_sb_tests.svh : directed, throughput and random tests
// ============================================================================

int n_done_ok = 0;
int tp_commits = 0;
int tp_first_commit = -1;
int tp_last_commit = 0;
int tp_fires = 0;
int tp_first_fire = -1;
int tp_last_fire = 0;
bit measuring = 1'b0;
bit reset_seen = 1'b0;
int mark_ev_drain = 0;
int mark_done_ok = 0;

// Throughput and event bookkeeping beside the model
always @(posedge clk) begin
  if (rst_n) begin
    if (dp_drn_done_valid_d2 && dp_drn_done_ok_d2) n_done_ok++;
    if (measuring && sq_cmt_valid && sb_cmt_ready && !sq_cmt_fence) begin
      tp_commits++;
      if (tp_first_commit < 0) tp_first_commit = cycle;
      tp_last_commit = cycle;
    end
    if (measuring && sb_drn_valid_d0 && dp_drn_ready_d0) begin
      tp_fires++;
      if (tp_first_fire < 0) tp_first_fire = cycle;
      tp_last_fire = cycle;
    end
  end
end

// --------------------------------------------------------------------------
// Building blocks
// --------------------------------------------------------------------------

task automatic wait_cycles(int count);
  repeat (count) @(negedge clk);
endtask

task automatic push_store(int line, int dword, logic [7:0] mask, logic [63:0] data);
  op_t op;
  op.kind  = OP_STORE;
  op.line  = line;
  op.dword = dword;
  op.mask  = mask;
  op.data  = data;
  op.delay = 0;
  program_q.push_back(op);
endtask

task automatic push_fence();
  op_t op;
  op.kind  = OP_FENCE;
  op.line  = 0;
  op.dword = 0;
  op.mask  = 0;
  op.data  = 0;
  op.delay = 0;
  program_q.push_back(op);
endtask

// Quiet surroundings for directed cases
task automatic quiet_knobs();
  p_cmt = 100;
  p_fence = 0;
  p_other = 0;
  p_drn_ready = 100;
  p_cancel = 0;
  p_prb_ready = 100;
  p_retry = 0;
  p_err = 0;
  p_fill_s = 0;
  p_spont = 0;
  p_evict = 0;
  p_snoop = 0;
  p_hint = 100;
  p_refuse = 0;
  p_resv = 100;
  p_parked = 100;
  p_fwd = 50;
  p_load_entry = 0;
  p_stale_force = 0;
  rel_lag = 0;
  fill_min = 4;
  fill_max = 8;
  lines_used = LINES;
  x_idle = 0;
  en_rrb_cur = 1;
  group_sticky = 0;
  for (int id = 0; id < LINES; id++) begin
    c_blocked[id] = 0;
    c_error[id]   = 0;
  end
endtask

task automatic set_mode(logic [1:0] mode);
  @(negedge clk);
  if (!model_empty()) $fatal(1, "mode set with stores in the SB");
  mode_cur = mode;
  pending_cur = 0;
  wait_cycles(2);
endtask

task automatic hold_line(int line);
  c_blocked[line] = 1;
  c_owned[line]   = 0;
endtask

task automatic own_line(int line);
  c_blocked[line] = 0;
  c_owned[line]   = 1;
endtask

task automatic release_lines();
  for (int id = 0; id < LINES; id++) begin
    c_blocked[id] = 0;
    c_error[id]   = 0;
  end
  p_err = 0;
endtask

task automatic wait_drained(string name);
  int waited = 0;
  generate_on = 0;
  while (!(program_q.size() == 0 && sq_q.size() == 0 && model_empty() && !d1_valid &&
             !dp_drn_done_valid_d2 && !mode_change)) begin
    @(negedge clk);
    waited++;
    if (waited == 400) release_lines();
    if (waited > 6000) $fatal(1, "%s: SB did not drain", name);
  end
  wait_cycles(3);
endtask

// Memory holds, for every byte, the youngest store that was not dropped
task automatic check_memory(string name);
  int checked = 0;
  for (int id = 0; id < LINES; id++) begin
    for (int b = 0; b < BYTES; b++) begin
      int best = -1;
      foreach (stores[seq]) begin
        if (stores[seq].line == id && stores[seq].dword == b / 8 && stores[seq].mask[b%8] &&
              stores[seq].state != 2 && seq > best)
          best = seq;
      end
      if (best < 0) begin
        if (mem_valid[id][b])
          fail($sformatf("%s: line %0d byte %0d written by a dropped store", name, id, b));
      end else if (!mem_valid[id][b] || mem_data[id][b] !== stores[best].data[(b%8)*8+:8]) begin
        fail($sformatf(
             "%s: line %0d byte %0d holds %h, expected %h",
             name,
             id,
             b,
             mem_data[id][b],
             stores[best].data[(b%8)*8+:8]
             ));
      end else begin
        checked++;
      end
    end
  end
  foreach (stores[seq])
    if (stores[seq].state == 0) fail($sformatf("%s: store %0d never written", name, seq));
  if (!reset_seen) begin
    if (n_ev_drain - mark_ev_drain != n_done_ok - mark_done_ok)
      fail($sformatf(
           "%s: %0d drain events for %0d drains",
           name,
           n_ev_drain - mark_ev_drain,
           n_done_ok - mark_done_ok
           ));
  end
  $display("[%0d] %s: %0d bytes checked, %0d stores, errors %0d", cycle, name, checked,
           stores.num(), errors);
  stores.delete();
  for (int id = 0; id < LINES; id++) for (int b = 0; b < BYTES; b++) mem_valid[id][b] = 0;
  reset_seen = 0;
  mark_ev_drain = n_ev_drain;
  mark_done_ok = n_done_ok;
endtask

task automatic expect_count(string what, int delta, int low, int high);
  if (delta < low || delta > high)
    fail($sformatf("%s: %0d, expected %0d to %0d", what, delta, low, high));
endtask

task automatic reset_midway();
  @(negedge clk);
  rst_n = 0;
  clear_model();
  reset_seen = 1;
  wait_cycles(3);
  rst_n = 1;
  wait_cycles(1);
endtask

// --------------------------------------------------------------------------
// Directed cases
// --------------------------------------------------------------------------

task automatic test_tso_inorder();
  int fires;
  int merges;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_TSO);
  hold_line(0);
  own_line(1);
  fires  = n_fire;
  merges = n_merge;
  push_store(0, 0, 8'h0F, 64'h1111_2222_3333_4444);
  push_store(0, 1, 8'hFF, 64'h5555_6666_7777_8888);  // into the tail
  push_store(1, 2, 8'hFF, 64'h9999_AAAA_BBBB_CCCC);
  push_store(0, 0, 8'hF0, 64'hDDDD_EEEE_FFFF_0000);  // tail is line 1: new entry
  wait_cycles(40);
  expect_count("TSO drains behind an unowned head", n_fire - fires, 0, 0);
  expect_count("TSO tail coalescing", n_merge - merges, 1, 1);
  c_blocked[0] = 0;
  wait_drained("tso in-order");
  expect_count("TSO drains", n_fire - fires, 3, 20);
  check_memory("tso in-order");
endtask

task automatic test_rvwmo();
  int fires;
  int merges;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_RVWMO);
  hold_line(0);
  own_line(1);
  own_line(2);
  fires  = n_fire;
  merges = n_merge;
  push_store(0, 0, 8'hFF, 64'h0102_0304_0506_0708);
  push_store(1, 0, 8'hFF, 64'h1112_1314_1516_1718);
  push_store(0, 3, 8'h3C, 64'h2122_2324_2526_2728);  // coalesces past line 1
  wait_cycles(30);
  expect_count("RVWMO drain past an unowned entry", n_fire - fires, 1, 1);
  expect_count("RVWMO coalescing into an older entry", n_merge - merges, 1, 1);
  push_fence();
  push_store(2, 1, 8'hFF, 64'h3132_3334_3536_3738);
  push_store(0, 0, 8'h0F, 64'h4142_4344_4546_4748);  // behind the fence: new entry
  wait_cycles(30);
  expect_count("RVWMO drain past a fence", n_fire - fires, 1, 1);
  expect_count("RVWMO coalescing across a fence", n_merge - merges, 1, 1);
  c_blocked[0] = 0;
  wait_drained("rvwmo");
  check_memory("rvwmo");
endtask

task automatic test_rrb();
  int fires;
  int ooo;
  int bounds;
  int refused;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_TSO_RRB);

  // Greater line passes a smaller one
  hold_line(0);
  own_line(1);
  fires = n_fire;
  ooo   = n_ooo;
  push_store(0, 0, 8'hFF, 64'hA0A0_A0A0_A0A0_A0A0);
  push_store(1, 0, 8'hFF, 64'hA1A1_A1A1_A1A1_A1A1);
  wait_cycles(30);
  expect_count("RRB drain of a greater line", n_ooo - ooo, 1, 1);
  c_blocked[0] = 0;
  wait_drained("rrb greater");
  check_memory("rrb greater");

  // Smaller line never passes a greater one
  hold_line(5);
  own_line(4);
  fires = n_fire;
  push_store(5, 0, 8'hFF, 64'hB5B5_B5B5_B5B5_B5B5);
  push_store(4, 0, 8'hFF, 64'hB4B4_B4B4_B4B4_B4B4);
  wait_cycles(30);
  expect_count("RRB drain of a smaller line", n_fire - fires, 0, 0);
  c_blocked[5] = 0;
  wait_drained("rrb smaller");
  check_memory("rrb smaller");

  // Group of two, then a boundary, then a new group of two. With a late
  // release report the boundary must still wait for the first group.
  for (int lag = 0; lag <= 2; lag += 2) begin
    int boundary_line;
    rel_lag = lag;
    while (!rrb_empty()) @(negedge clk);
    hold_line(0);
    for (int id = 1; id <= 5; id++) own_line(id);
    if (!group_sticky && open_count != 0)
      fail("RRB group not empty at the start of the boundary case");
    boundary_line = 1 + GROUP - open_count;
    ooo = n_ooo;
    bounds = n_boundary;
    push_store(0, 0, 8'hFF, 64'hC0C0_C0C0_C0C0_C0C0);
    for (int id = 1; id <= 5; id++) push_store(id, 0, 8'hFF, {8{8'hC0 + 8'(id)}});
    wait_cycles(40);
    expect_count("RRB drains in two groups", n_ooo - ooo, 4, 4);
    expect_count("RRB boundaries", n_boundary - bounds, 1, 1);
    if (mem_valid[boundary_line][0]) fail("boundary store drained ahead of the older store");
    c_blocked[0] = 0;
    wait_drained("rrb boundary");
    check_memory("rrb boundary");
  end
  rel_lag = 0;

  // An entry older than the boundary may not join the new group
  while (!rrb_empty()) @(negedge clk);
  hold_line(0);
  hold_line(1);
  for (int id = 2; id <= 5; id++) own_line(id);
  ooo = n_ooo;
  bounds = n_boundary;
  for (int id = 0; id <= 5; id++) push_store(id, 1, 8'hFF, {8{8'hE0 + 8'(id)}});
  wait_cycles(40);
  expect_count("RRB drains before the boundary", n_ooo - ooo, 3, 3);
  expect_count("RRB boundaries", n_boundary - bounds, 1, 1);
  own_line(1);
  wait_cycles(30);
  expect_count("RRB drain older than the boundary", n_ooo - ooo, 3, 3);
  c_blocked[0] = 0;
  wait_drained("rrb behind boundary");
  check_memory("rrb behind boundary");

  // Refused entry falls back to in-order drain
  hold_line(0);
  own_line(1);
  p_refuse = 100;
  fires = n_fire;
  refused = n_refused;
  push_store(0, 0, 8'hFF, 64'hD0D0_D0D0_D0D0_D0D0);
  push_store(1, 0, 8'hFF, 64'hD1D1_D1D1_D1D1_D1D1);
  wait_cycles(20);
  p_refuse = 0;
  wait_cycles(30);
  expect_count("RRB refusals", n_refused - refused, 1, 1);
  expect_count("drains after a refusal", n_fire - fires, 0, 0);
  c_blocked[0] = 0;
  wait_drained("rrb refused");
  check_memory("rrb refused");

  // No reordering while a mode change is pending
  hold_line(0);
  hold_line(1);
  ooo = n_ooo;
  push_store(0, 0, 8'hFF, 64'hE0E0_E0E0_E0E0_E0E0);
  push_store(1, 0, 8'hFF, 64'hE1E1_E1E1_E1E1_E1E1);
  wait_cycles(10);
  pending_cur = 1;
  own_line(1);
  wait_cycles(30);
  expect_count("reordering while pending", n_ooo - ooo, 0, 0);
  pending_cur = 0;
  wait_cycles(30);
  expect_count("reordering after pending", n_ooo - ooo, 1, 1);
  c_blocked[0] = 0;
  wait_drained("rrb pending");
  check_memory("rrb pending");
endtask

task automatic test_drop();
  int drops;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_TSO);
  c_error[0] = 1;
  c_owned[0] = 0;
  own_line(1);
  drops = n_drop;
  push_store(0, 0, 8'hFF, 64'hF0F0_F0F0_F0F0_F0F0);
  push_store(0, 1, 8'hFF, 64'hF1F1_F1F1_F1F1_F1F1);
  push_store(1, 0, 8'hFF, 64'hF2F2_F2F2_F2F2_F2F2);
  wait_cycles(40);
  expect_count("dropped entries", n_drop - drops, 1, 1);
  wait_drained("drop");
  check_memory("drop");
endtask

// A store whose fill fails while the answer reservation is short keeps its
// place in the store order until the reservation is back, and is then dropped
task automatic test_drop_held();
  int drops;
  int held;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_TSO);
  p_resv = 0;
  c_error[0] = 1;
  c_owned[0] = 0;
  own_line(1);
  drops = n_drop;
  held = n_drop_held;
  push_store(0, 0, 8'hFF, 64'hE0E0_E0E0_E0E0_E0E0);
  push_store(1, 0, 8'hFF, 64'hE1E1_E1E1_E1E1_E1E1);
  wait_cycles(60);
  expect_count("entries dropped without the reservation", n_drop - drops, 0, 0);
  p_resv = 100;
  wait_cycles(10);
  expect_count("dropped entries", n_drop - drops, 1, 1);
  if (n_drop_held == held) fail("no drop waited for the answer reservation");
  wait_drained("drop held");
  check_memory("drop held");
endtask

// A drop frees a slot whose probe result is still due; the slot must stay
// out of allocation until the result arrives.
task automatic test_reserve();
  int reserved = n_drop_reserved;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_RVWMO);
  for (int latency = 0; latency < 6; latency++) begin
    fill_min   = latency;
    fill_max   = latency;
    c_error[0] = 1;
    c_owned[0] = 0;
    for (int id = 1; id <= 6; id++) own_line(id);
    push_store(0, 0, 8'hFF, 64'h5050_5050_5050_5050);
    push_fence();
    push_store(0, 1, 8'hFF, 64'h5151_5151_5151_5151);
    for (int id = 1; id <= 6; id++) push_store(id, 0, 8'hFF, {8{8'h50 + 8'(id)}});
    wait_drained("reserve");
    check_memory("reserve");
  end
  if (n_drop_reserved == reserved) fail("no drop while a probe was out");
endtask

// A full SB with no offer sees the unwritten address of an idle SQ head;
// its ready must stay known and low, and the next store must wait.
task automatic test_full_idle();
  int waited;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_TSO);
  x_idle = 1;
  hold_line(0);
  hold_line(1);
  for (int k = 0; k <= ENTRIES; k++) push_store(k % 2, 0, 8'hFF, {8{8'(8'h60 + k)}});
  waited = 0;
  while (!(program_q.size() == 0 && sq_q.size() == 1)) begin
    wait_cycles(1);
    if (++waited > 400) $fatal(1, "full_idle: SB did not fill");
  end
  p_cmt = 0;
  wait_cycles(8);
  if (sb_cmt_ready !== 1'b0) fail("full SB ready with no offer");
  p_cmt = 100;
  wait_cycles(8);
  if (sq_q.size() != 1) fail("store taken by a full SB");
  own_line(0);
  own_line(1);
  wait_drained("full_idle");
  check_memory("full_idle");
  x_idle = 0;
endtask

// Query answered by the SB two cycles after it is set up here
// Entries whose lines are held keep probing; every probe must go to the
// oldest entry that needs one, which the step check compares each cycle.
task automatic test_probe_order();
  int probes;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_TSO_RRB);
  for (int id = 0; id < 10; id++) hold_line(id);
  for (int id = 0; id < 10; id++) push_store(id, 0, 8'hFF, {8{8'(8'h70 + id)}});
  probes = n_probe;
  wait_cycles(40);
  if (n_probe - probes < 12) fail("probe_order: too few probes while the lines are held");
  release_lines();
  wait_drained("probe_order");
  check_memory("probe_order");
endtask

task automatic rrbq_query(logic [LINE_W-1:0] line, bit expect_ok);
  @(negedge clk);
  q_force_line = line;
  q_force_ok = expect_ok;
  q_force = 1;
  wait_cycles(3);
endtask

task automatic test_rrbq();
  int checked;
  quiet_knobs();
  sorted_pool();
  p_rrbq = 0;
  set_mode(GRF_MODE_TSO);
  hold_line(2);
  own_line(5);
  checked = n_rrbq_directed;
  push_store(2, 0, 8'hFF, 64'h7272_7272_7272_7272);
  push_store(5, 1, 8'hFF, 64'h7575_7575_7575_7575);
  wait_cycles(20);
  rrbq_query(pool[5] + 1'b1, 1'b1);
  rrbq_query(pool[5], 1'b0);  // same line
  rrbq_query(pool[5] - 1'b1, 1'b0);
  rrbq_query(pool[2] + 1'b1, 1'b0);  // above line 2, below line 5
  rrbq_query('1, 1'b1);
  rrbq_query('0, 1'b0);
  c_blocked[2] = 0;
  wait_drained("rrbq");
  rrbq_query('0, 1'b1);  // nothing left
  expect_count("directed queries checked", n_rrbq_directed - checked, 7, 7);
  check_memory("rrbq");
  p_rrbq = 30;
endtask

task automatic test_forward();
  int bytes;
  quiet_knobs();
  sorted_pool();
  set_mode(GRF_MODE_RVWMO);
  hold_line(0);
  p_fwd = 100;
  bytes = n_fwd_bytes;
  push_store(0, 2, 8'h0F, 64'h0000_0000_A3A2_A1A0);
  push_store(0, 2, 8'h3C, 64'h0000_B5B4_B3B2_0000);
  push_fence();
  push_store(0, 2, 8'hF0, 64'hC7C6_C5C4_0000_0000);
  wait_cycles(60);
  if (n_fwd_bytes == bytes) fail("no bytes forwarded");
  c_blocked[0] = 0;
  wait_drained("forward");
  check_memory("forward");
endtask

// --------------------------------------------------------------------------
// Throughput with owned lines and no coalescing
// --------------------------------------------------------------------------

task automatic test_throughput(logic [1:0] mode, int lines, string name);
  real commit_rate;
  real drain_rate;
  quiet_knobs();
  sorted_pool();
  p_fwd = 0;
  set_mode(mode);
  for (int id = 0; id < lines; id++) own_line(id);
  tp_commits = 0;
  tp_first_commit = -1;
  tp_fires = 0;
  tp_first_fire = -1;
  measuring = 1;
  for (int index = 0; index < 400; index++)
    push_store(index % lines, (index / lines) % 8, 8'hFF, {rnd32(), rnd32()});
  wait_drained(name);
  measuring   = 0;
  commit_rate = real'(tp_commits) / real'(tp_last_commit - tp_first_commit + 1);
  drain_rate  = real'(tp_fires) / real'(tp_last_fire - tp_first_fire + 1);
  $display("FIGURE sb_commits_per_cycle_%s %0.3f", name, commit_rate);
  $display("FIGURE sb_drains_per_cycle_%s %0.3f", name, drain_rate);
  if (commit_rate < 0.98)
    fail($sformatf("%s: %0.3f stores committed per cycle", name, commit_rate));
  if ((mode != GRF_MODE_RVWMO || lines > 3) && drain_rate < 0.98)
    fail($sformatf("%s: %0.3f drains per cycle", name, drain_rate));
  check_memory(name);
endtask

// --------------------------------------------------------------------------
// Random traffic
// --------------------------------------------------------------------------

task automatic random_knobs();
  int level = pick(0, 2);
  p_cmt = pick(40, 100);
  p_fence = pick(0, 8);
  p_other = pick(0, 8);
  p_same_line = pick(10, 70);
  p_drn_ready = level == 0 ? 100 : pick(30, 100);
  p_cancel = pick(0, 6);
  p_prb_ready = pick(30, 100);
  p_retry = pick(0, 40);
  p_err = chance(40) ? pick(1, 5) : 0;
  p_fill_s = pick(0, 10);
  p_spont = pick(0, 5);
  p_evict = pick(0, 5);
  p_snoop = pick(0, 10);
  p_hint = pick(0, 100);
  p_refuse = pick(0, 40);
  p_resv = pick(60, 100);
  p_parked = pick(0, 100);
  p_fwd = pick(20, 100);
  p_load_entry = chance(50) ? pick(1, 10) : 0;
  p_stale_force = pick(0, 30);
  rel_lag = pick(0, 2);
  fill_min = pick(2, 10);
  fill_max = fill_min + pick(0, 60);
  lines_used = pick(2, LINES);
  en_rrb_cur = chance(85);
  group_sticky = chance(50);
  en_gate_cur = chance(80);
  x_idle = chance(50);
  for (int id = 0; id < LINES; id++) begin
    c_blocked[id] = chance(5);
    c_error[id]   = 0;
  end
endtask

task automatic test_random(logic [1:0] mode, int cycles, bit with_reset, bit switch_modes,
                           string name);
  new_pool();
  random_knobs();
  set_mode(mode);
  generate_on = 1;
  for (int done = 0; done < cycles; done += 100) begin
    wait_cycles(100);
    if (with_reset && done == cycles / 2) reset_midway();
    if (chance(20)) random_knobs();
    if (switch_modes && !mode_change && chance(30)) begin
      mode_request = 2'(pick(0, 2));
      mode_change  = 1;
    end
  end
  wait_drained(name);
  check_memory(name);
endtask

// --------------------------------------------------------------------------
// Sequence
// --------------------------------------------------------------------------

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  trace_on  = $test$plusargs("trace");
  rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hD1B5_4A32_D192_ED03);
  repeat (8) void'(rnd32());
  $display("tb_grf_sb: seed %0d", seed);

  new_pool();
  clear_model();
  quiet_knobs();
  for (int k = 0; k < ENTRIES; k++) m_line[k] = -1;
  rst_n = 0;
  wait_cycles(4);
  rst_n = 1;
  wait_cycles(2);

  test_tso_inorder();
  test_rvwmo();
  test_rrb();
  test_drop();
  test_drop_held();
  test_forward();
  test_rrbq();
  test_reserve();
  test_full_idle();
  test_probe_order();
  test_throughput(GRF_MODE_TSO, 2, "tso");
  test_throughput(GRF_MODE_TSO_RRB, 2, "tso_rrb");
  test_throughput(GRF_MODE_RVWMO, 2, "rvwmo");
  test_throughput(GRF_MODE_RVWMO, 4, "rvwmo_4_lines");
  test_random(GRF_MODE_TSO, 3000, 1, 0, "random tso");
  test_random(GRF_MODE_RVWMO, 3000, 0, 0, "random rvwmo");
  test_random(GRF_MODE_TSO_RRB, 4000, 0, 0, "random tso-rrb");
  test_random(GRF_MODE_TSO_RRB, 3000, 1, 1, "random mode changes");

  $display("tb_grf_sb: commits %0d merges %0d drains %0d (reordered %0d, chained %0d) cancels %0d",
           n_commit, n_merge, n_fire, n_ooo, n_chain, n_cancel);
  $display("tb_grf_sb: boundaries %0d refusals %0d drops %0d probes %0d forwarded bytes %0d",
           n_boundary, n_refused, n_drop, n_probe, n_fwd_bytes);
  $display(
      "tb_grf_sb: RRB entries %0d, most released at once %0d, chained cancels %0d, gated cycles %0d",
      n_rrb_made, max_released, n_chain_cancel, n_gated);
  $display("tb_grf_sb: load entries %0d, held by a boundary %0d, stale probe results %0d, drops with a probe out %0d",
           n_load_entries, n_load_held, n_stale, n_drop_reserved);
  $display("tb_grf_sb: drops held for the answer reservation %0d", n_drop_held);
  $display("tb_grf_sb: queries ok %0d refused %0d, ok past a store drained that cycle %0d",
           n_rrbq_ok, n_rrbq_refused, n_rrbq_drained);
  if (n_merge == 0 || n_ooo == 0 || n_chain == 0 || n_boundary == 0 || n_refused == 0 || n_drop == 0 ||
        n_cancel == 0 || n_fwd_bytes == 0 || n_gated == 0 || n_chain_cancel == 0 || n_load_entries == 0 ||
        n_stale == 0 || n_drop_reserved == 0 || n_drop_held == 0 || n_rrbq_ok == 0 || n_rrbq_refused == 0)
    fail("a feature was never exercised");
  if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
  $display("PASS");
  $finish;
end
