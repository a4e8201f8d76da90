// ============================================================================
// tb_grf_lq_tests.svh : directed cases and random phases of the LQ test
// ============================================================================

// ----------------------------------------------------------------------------
// Directed steps
// ----------------------------------------------------------------------------

function automatic Outcome mk(int kind, int cause = GRF_RPL_BANK, int wake_off = 3, int idx = 0,
                              bit err = 0);
  Outcome o = new;
  o.kind = kind;
  o.cause = cause;
  o.wake_off = wake_off;
  o.sqi = idx;
  o.mshr = idx;
  o.way = idx % 8;
  o.wake_err = err;
  o.hit = 1;
  return o;
endfunction

function automatic Outcome done();
  return mk(GRF_LDRES_DONE);
endfunction

task automatic d_alloc(int loads, int st_kind = -1, int pos = 0, bit [3:0] pred = 4'b0000,
                       bit [3:0] succ = 4'b0000, bit ftso = 0, bit aq = 0);
  d_alloc_loads = loads;
  d_alloc_st = st_kind;
  d_alloc_pos = pos;
  d_fence_set = (st_kind == K_FENCE);
  d_pred = pred;
  d_succ = succ;
  d_ftso = ftso;
  d_aq = aq;
  step();
endtask

task automatic d_issue(Op l, longint unsigned addr, int size = 3, bit dev = 0);
  d_issue_q.push_back(l);
  d_issue_addr.push_back(addr);
  d_issue_size.push_back(size);
  d_issue_dev.push_back(dev);
endtask

task automatic d_store(Op s, longint unsigned addr, int size = 3);
  d_st_issue = s;
  d_st_addr  = addr;
  d_st_size  = size;
endtask

task automatic d_lose(longint unsigned line, int kind);
  d_lost_req  = 1;
  d_lost_line = line;
  d_lost_kind = kind;
endtask

task automatic wait_cpl(Op l, int limit, string what);
  int start = cyc;
  while (!l.cpl && !l.removed && (cyc - start < limit)) step();
  if (!l.cpl)
    fail($sformatf("%s: load rob %0d did not complete in %0d cycles", what, l.rob, limit));
endtask

task automatic wait_perf(Op l, int limit, string what);
  int start = cyc;
  while ((l.perf_cycle < 0) && (cyc - start < limit)) step();
  if (l.perf_cycle < 0) fail($sformatf("%s: load rob %0d did not perform", what, l.rob));
endtask

task automatic expect_squash(Op l, int limit, string what);
  int start = cyc;
  int count_before = n_squash;
  while ((n_squash == count_before) && (cyc - start < limit)) step();
  if (n_squash == count_before) fail($sformatf("%s: no squash", what));
  else if ((squash_x != null) && (squash_x != l) && !l.removed)
    fail($sformatf("%s: squash of another load", what));
endtask

task automatic expect_no_squash(int cycles, string what);
  int count_before = n_squash;
  steps(cycles);
  if (n_squash != count_before) fail($sformatf("%s: unexpected squash", what));
endtask

function automatic longint unsigned at(int line, int dword, int byte_off = 0);
  return (line_pool[line] << 6) | (longint'(dword) << 3) | byte_off;
endfunction

task automatic quiet(int m);
  random_traffic = 0;
  allocating = 1;
  strict_wait = 1;
  hold_writes = 0;
  hold_device = 0;
  p_dev_hold = 0;
  force_grant = 0;
  force_no_grant = 0;
  mode = m;
  mode_pending = 0;
  en_rrb = 1;
  p_flush = 0;
  p_snoop = 0;
  p_evict = 0;
  p_commit = 100;
  p_write = 100;
  p_st_issue = 100;
  p_issue = 100;
  p_group_full = 0;
  p_dev_ready = 100;
  p_rrb_grant = 100;
endtask

task automatic restart(int m);
  quiet(m);
  if (verbose) $display("[%0d] restart in mode %0d", cyc, m);
  do_reset(3);
endtask

// ----------------------------------------------------------------------------
// Directed cases
// ----------------------------------------------------------------------------

task automatic t_replay_causes(int race);
  Op l[$];
  string name = race ? "wake-up race" : "replay causes";
  restart(GRF_MODE_TSO);
  repeat (5) begin
    d_alloc(2);
    l.push_back(d_last[0]);
    l.push_back(d_last[1]);
  end
  // race offsets put the wake-up in the result cycle or the two count_before it
  l[0].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_BANK), done()};
  l[1].forced = '{
      mk(GRF_LDRES_REPLAY, GRF_RPL_WAY, 0, 5),
      mk(GRF_LDRES_REPLAY, GRF_RPL_BANK),
      done()
  };
  l[2].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_HAZARD), done()};
  l[3].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_PARTIAL, race ? 0 : 5, 3), done()};
  l[4].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_STDATA, race ? -1 : 4, 7), done()};
  l[5].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_MSHR_FULL, race ? -2 : 6), done()};
  l[6].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_FILL, race ? 0 : 5, 2), done()};
  l[7].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_FILL, race ? 0 : 3, 4, 1)};
  l[8].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_PARTIAL, race ? -2 : 9, 11), done()};
  l[9].forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_FILL, race ? -1 : 2, 6), done()};
  foreach (l[i]) begin
    d_issue(l[i], at(i % 4, i % 4));
    if (i % 2 == 1) step();
  end
  foreach (l[i]) wait_cpl(l[i], 200, name);
  if (l[7].exp_exc != GRF_EXC_ACCESS)
    fail($sformatf("%s: fill error did not end in an access fault", name));
  drain(500);
endtask

task automatic t_violation();
  Op s, s1, s2, ld;
  restart(GRF_MODE_TSO);

  // load performed count_before an older store to its bytes
  d_alloc(0, K_STORE);
  s = d_last[0];
  d_alloc(1);
  ld = d_last[0];
  ld.forced = '{done()};
  d_issue(ld, at(0, 1), 2);
  wait_perf(ld, 20, "violation");
  d_store(s, at(0, 1, 2), 1);
  expect_squash(ld, 6, "violation without forwarding");
  drain(300);

  // forwarded from a younger store: no squash
  d_alloc(0, K_STORE);
  s1 = d_last[0];
  d_alloc(0, K_STORE);
  s2 = d_last[0];
  d_alloc(1);
  ld = d_last[0];
  ld.forced = '{done()};
  d_store(s2, at(1, 2), 3);
  steps(3);
  d_issue(ld, at(1, 2), 3);
  wait_perf(ld, 20, "forwarding");
  if (ld.src_seq[0] != s2.seq) fail("forwarding case: model did not forward");
  d_store(s1, at(1, 2, 4), 2);
  expect_no_squash(10, "violation covered by forwarding");
  drain(300);

  // store address arrives while the load is in the pipe
  d_alloc(0, K_STORE);
  s = d_last[0];
  d_alloc(1);
  ld = d_last[0];
  ld.forced = '{done()};
  d_issue(ld, at(2, 0), 3);
  step();
  d_store(s, at(2, 0), 0);
  expect_squash(ld, 10, "violation in the pipe");
  drain(300);

  // forwarded from a store older than the late one: squash
  p_commit = 0;
  d_alloc(0, K_STORE);
  s1 = d_last[0];
  d_alloc(0, K_STORE);
  s2 = d_last[0];
  d_alloc(1);
  ld = d_last[0];
  ld.forced = '{done()};
  d_store(s1, at(1, 3), 3);
  steps(3);
  d_issue(ld, at(1, 3), 2);
  wait_perf(ld, 20, "forwarding from an older store");
  if (ld.src_seq[0] != s1.seq) fail("forwarding case: model did not forward from the older store");
  d_store(s2, at(1, 3, 2), 1);
  expect_squash(ld, 6, "violation past the forwarding store");
  p_commit = 100;
  drain(300);

  // a younger load elsewhere and an older one to other bytes are left alone
  d_alloc(0, K_STORE);
  s = d_last[0];
  d_alloc(2);
  d_last[0].forced = '{done()};
  d_last[1].forced = '{done()};
  d_issue(d_last[0], at(3, 0, 0), 1);
  d_issue(d_last[1], at(3, 1), 3);
  steps(8);
  d_store(s, at(3, 0, 4), 2);
  expect_no_squash(10, "store to other bytes");
  drain(300);
endtask

task automatic t_late_address(int m);
  Op s, ld, young;
  string name = (m == GRF_MODE_RVWMO) ? "late store address, RVWMO" : "late store address, TSO";
  restart(m);

  // a performed load waits for the older store's address, which then squashes it
  d_alloc(0, K_STORE);
  s = d_last[0];
  d_alloc(2);
  ld = d_last[0];
  young = d_last[1];
  ld.forced = '{done()};
  young.forced = '{done()};
  d_issue(ld, at(0, 1), 3);
  d_issue(young, at(1, 2), 3);
  wait_perf(ld, 20, name);
  wait_perf(young, 20, name);
  steps(10);
  if (ld.cpl || young.cpl) fail($sformatf("%s: load completed before an older store's address", name));
  d_store(s, at(0, 1, 4), 2);
  expect_squash(ld, 8, name);
  if (ld.cpl) fail($sformatf("%s: squashed load had completed", name));
  drain(300);

  // an address to other bytes lets it complete
  d_alloc(0, K_STORE);
  s = d_last[0];
  d_alloc(1);
  ld = d_last[0];
  ld.forced = '{done()};
  d_issue(ld, at(2, 0), 3);
  wait_perf(ld, 20, name);
  steps(6);
  if (ld.cpl) fail($sformatf("%s: load completed before an older store's address", name));
  d_store(s, at(3, 0), 3);
  wait_cpl(ld, 10, name);
  drain(300);
endtask

task automatic t_snoop(int m, int kind, bit same_line, bit expect_it, string what);
  Op a, b;
  restart(m);
  d_alloc(2);
  a = d_last[0];
  b = d_last[1];
  a.forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_FILL, 30, 1), done()};
  b.forced = '{done()};
  d_issue(a, at(same_line ? 4 : 5, 0));
  d_issue(b, at(4, 3));
  wait_perf(b, 20, what);
  d_lose(line_pool[4], kind);
  if (expect_it) expect_squash(b, 8, what);
  else begin
    expect_no_squash(8, what);
    if ((m == GRF_MODE_RVWMO) && !same_line) begin
      wait_cpl(b, 20, what);
      if (a.perf_cycle >= 0) fail($sformatf("%s: younger load waited for the older one", what));
    end
  end
  drain(300);
endtask

task automatic t_rrb();
  Op s, s3, f, ld, ld2, ld3, ld5, ld6, old, young;
  restart(GRF_MODE_TSO_RRB);
  hold_writes = 1;
  force_grant = 1;

  // store to a low line, FENCE W,R, then a load above it: completes through the RRB
  d_alloc(0, K_STORE);
  s = d_last[0];
  d_store(s, at(0, 0));
  d_alloc(0, K_FENCE, 0, 4'b0001, 4'b0010);
  d_alloc(1);
  ld = d_last[0];
  ld.forced = '{done()};
  d_issue(ld, at(3, 1));
  wait_cpl(ld, 60, "RRB grant");
  if (!ld.rrb_cpl) fail("RRB grant: load did not complete through the RRB");
  if (s.done_cycle >= 0) fail("RRB grant: the store was written first");

  // no grant: the load waits for the store
  force_grant = 0;
  force_no_grant = 1;
  d_alloc(1);
  ld2 = d_last[0];
  ld2.forced = '{done()};
  d_issue(ld2, at(4, 2));
  steps(40);
  if (ld2.cpl) fail("RRB refused: load completed past the store");

  // below the store's line: the address rule keeps it waiting
  force_no_grant = 0;
  force_grant = 1;
  d_alloc(1);
  ld3 = d_last[0];
  ld3.forced = '{done()};
  d_issue(ld3, {line_pool[0][37:0] - 38'd1, 6'd0});
  steps(40);
  if (ld3.cpl) fail("address rule: load below the store completed past it");

  // an older store without an address keeps the load off the RRB path
  d_alloc(0, K_STORE);
  s3 = d_last[0];
  d_alloc(0, K_FENCE, 0, 4'b0001, 4'b0010);
  d_alloc(1);
  ld5 = d_last[0];
  ld5.forced = '{done()};
  d_issue(ld5, at(6, 1));
  steps(30);
  if (ld5.cpl) fail("RRB path taken past a store without an address");
  d_store(s3, at(0, 3));
  wait_cpl(ld5, 60, "store address arrived");
  if (!ld5.rrb_cpl) fail("store address arrived: load did not use the RRB");

  // a snoop to the line in the maintenance pipe holds the request back
  d_alloc(1);
  ld6 = d_last[0];
  ld6.forced = '{done()};
  d_m1_line = line_pool[7];
  d_m1_hold = 25;
  d_issue(ld6, at(7, 1));
  steps(20);
  if (ld6.cpl) fail("RRB request while a snoop to its line was in the pipe");
  wait_cpl(ld6, 60, "snoop passed");

  // an older unperformed load holds a younger one off the RRB path
  d_alloc(2);
  old = d_last[0];
  young = d_last[1];
  old.forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_FILL, 25, 3), done()};
  young.forced = '{done()};
  d_issue(old, at(5, 0));
  d_issue(young, at(6, 0));
  steps(15);
  if (young.cpl) fail("RRB path taken with an older load unperformed");
  hold_writes = 0;
  wait_cpl(ld2, 200, "RRB refused");
  wait_cpl(ld3, 200, "address rule");
  wait_cpl(young, 200, "older unperformed");
  drain(400);
endtask

task automatic t_fences();
  Op a, b, s, ld;
  // FENCE R,R in RVWMO orders loads to different lines
  restart(GRF_MODE_RVWMO);
  d_alloc(1);
  a = d_last[0];
  d_alloc(0, K_FENCE, 0, 4'b0010, 4'b0010);
  d_alloc(1);
  b = d_last[0];
  a.forced = '{mk(GRF_LDRES_REPLAY, GRF_RPL_FILL, 20, 5), done()};
  b.forced = '{done()};
  d_issue(a, at(0, 0));
  d_issue(b, at(1, 0));
  wait_cpl(b, 100, "FENCE R,R");
  if (b.cpl_cycle <= a.perf_cycle) fail("FENCE R,R: younger load completed first");
  drain(300);

  // FENCE W,R in RVWMO holds the load until the store is written
  restart(GRF_MODE_RVWMO);
  hold_writes = 1;
  d_alloc(0, K_STORE);
  s = d_last[0];
  d_store(s, at(2, 0));
  d_alloc(0, K_FENCE, 0, 4'b0001, 4'b0010);
  d_alloc(1);
  ld = d_last[0];
  ld.forced = '{done()};
  d_issue(ld, at(3, 0));
  steps(30);
  if (ld.cpl) fail("FENCE W,R: load completed count_before the store was written");
  hold_writes = 0;
  wait_cpl(ld, 200, "FENCE W,R");
  drain(300);
endtask

// A fence with O in its predecessor set stays incomplete while the device
// has not answered an older device store. The load behind it must wait for
// the fence itself, not only for the stores ahead of the fence, and must not
// pass it through the RRB.
task automatic t_device_fence(int m, bit [3:0] pred, bit [3:0] succ, string what);
  Op s, ld;
  restart(m);
  force_grant = 1;
  hold_device = 1;
  d_alloc(0, K_STORE);
  s = d_last[0];
  d_store(s, at(2, 0));
  d_alloc(0, K_FENCE, 0, pred, succ);
  d_alloc(1);
  ld = d_last[0];
  ld.forced = '{done()};
  d_issue(ld, at(3, 1));
  wait_perf(ld, 30, what);
  steps(30);
  if (s.done_cycle < 0) fail($sformatf("%s: the store ahead of the fence was not written", what));
  if (ld.cpl) fail($sformatf("%s: load completed while the fence waits for the device", what));
  hold_device = 0;
  wait_cpl(ld, 100, what);
  if (ld.rrb_cpl) fail($sformatf("%s: load completed through the RRB", what));
  drain(300);
endtask

task automatic t_special();
  Op m, d1, d2, l0;
  restart(GRF_MODE_TSO);
  // misaligned: completes with the fault and never enters a pipe
  d_alloc(2);
  m = d_last[0];
  l0 = d_last[1];
  l0.forced = '{done()};
  d_issue(m, at(0, 0, 6), 2);
  d_issue(l0, at(0, 1), 3);
  wait_cpl(m, 20, "misaligned");
  if (m.exp_exc != GRF_EXC_MISALIGN) fail("misaligned load without the fault");
  // issue after the CAM clock has gated: the enable opens in the same cycle
  d_alloc(2);
  d1 = d_last[0];
  d2 = d_last[1];
  d1.forced = '{done()};
  d2.forced = '{done()};
  steps(GRF_IDLE_GATE_CYCLES + 4);
  if (!lq_clk_gated) fail("CAM clock not gated after the idle time");
  d_issue(d1, at(2, 2), 3);
  d_issue(d2, at(3, 1), 2);
  step();
  wait_cpl(d1, 30, "issue into a gated CAM");
  wait_cpl(d2, 30, "issue into a gated CAM");

  // device loads wait for the ROB head; the second one faults
  d_alloc(2);
  d1 = d_last[0];
  d2 = d_last[1];
  d_issue(d1, (dev_line << 6) | 8, 2, 1);
  d_issue(d2, (dev_line << 6) | 16, 3, 1);
  wait_cpl(d1, 100, "device load");
  wait_cpl(d2, 100, "device load");
  drain(300);
endtask

task automatic t_reset_mid_traffic();
  Op l;
  restart(GRF_MODE_TSO);
  random_knobs();
  steps(400);
  // allocate in the cycle that releases reset, and issue in the next
  quiet(GRF_MODE_TSO);
  reset_left = 3;
  while (reset_left > 1) step();
  d_alloc_loads = 1;
  d_alloc_st = -1;
  d_alloc_pos = 0;
  d_fence_set = 0;
  step();
  if (rst_n !== 1'b1) fail("reset still asserted in the allocation cycle");
  l = d_last[0];
  l.forced = '{done()};
  d_issue(l, at(1, 1));
  wait_cpl(l, 30, "first cycle after reset");
  drain(300);
endtask

// ----------------------------------------------------------------------------
// Random phases
// ----------------------------------------------------------------------------

task automatic random_knobs();
  random_traffic = 1;
  allocating = 1;
  strict_wait = 0;
  hold_writes = 0;
  force_grant = 0;
  force_no_grant = 0;
  p_alloc = 55;
  p_issue = 60;
  p_st_issue = 45;
  p_flush = 1;
  p_snoop = 4;
  p_evict = 2;
  p_commit = 40;
  p_write = 25;
  p_rrb_grant = 70;
  p_group_full = 10;
  p_dev_ready = 60;
  p_misaligned = 2;
  p_device = 3;
  p_store_kind = 62;
  p_amo = 5;
  p_fence_wr = 0;
  p_dev_hold = 60;
  hold_device = 0;
endtask

task automatic random_phase(int m, int cycles, int flush_rate, string name);
  int c0 = n_cpl, s0 = n_squash, r0 = n_rrb;
  restart(m);
  random_knobs();
  p_flush = flush_rate;
  if (m == GRF_MODE_TSO_RRB) begin
    p_fence_wr = 60;
    p_store_kind = 50;
    p_write = 8;
  end
  steps(cycles);
  drain(3000);
  $display("PHASE %s: completions %0d squashes %0d rrb %0d", name, n_cpl - c0, n_squash - s0,
           n_rrb - r0);
endtask

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  verbose = $test$plusargs("verbose");
  void'($urandom(seed));
  errors = 0;
  cyc = 0;
  mode = GRF_MODE_TSO;
  mode_pending = 0;
  en_rrb = 1;
  allocating = 1;
  line_count = 8;
  // ascending, so that the pool index orders the lines for the address rule
  for (int i = 0; i < 8; i++) line_pool[i] = 38'h100 + (i * 38'h1041) + ($urandom % 4) * 38'h400;
  dev_line = 38'h3F_0000_0000;
  rst_n = 0;
  model_reset();
  drive_idle();
  do_reset(3);

  t_replay_causes(0);
  t_replay_causes(1);
  t_violation();
  t_late_address(GRF_MODE_TSO);
  t_late_address(GRF_MODE_RVWMO);
  t_snoop(GRF_MODE_TSO, 1, 0, 1, "TSO snoop");
  t_snoop(GRF_MODE_TSO, 0, 0, 1, "TSO eviction");
  t_snoop(GRF_MODE_TSO, 2, 0, 0, "TSO downgrade");
  t_snoop(GRF_MODE_RVWMO, 1, 0, 0, "RVWMO snoop, other line");
  t_snoop(GRF_MODE_RVWMO, 1, 1, 1, "RVWMO snoop, same line");
  t_rrb();
  t_fences();
  t_device_fence(GRF_MODE_TSO, 4'b0100, 4'b0010, "FENCE O,R, TSO");
  t_device_fence(GRF_MODE_TSO_RRB, 4'b1111, 4'b1111, "FENCE IORW,IORW, TSO with RRB");
  t_device_fence(GRF_MODE_RVWMO, 4'b0100, 4'b0010, "FENCE O,R, RVWMO");
  t_special();
  t_reset_mid_traffic();

  random_phase(GRF_MODE_TSO, 3000, 1, "TSO");
  random_phase(GRF_MODE_RVWMO, 3000, 1, "RVWMO");
  random_phase(GRF_MODE_TSO_RRB, 3000, 1, "TSO with RRB");
  random_phase(GRF_MODE_TSO, 1500, 8, "TSO, frequent flushes");

  $display(
      "STATS completions %0d squashes %0d rrb %0d flushes %0d races %0d violations %0d losses %0d device %0d misaligned %0d",
      n_cpl, n_squash, n_rrb, n_flush, n_races, n_vio, n_loss_req, n_dev, n_mis);
  $display(
      "STATS replays bank %0d way %0d partial %0d stdata %0d mshr_full %0d fill %0d hazard %0d",
      n_replay[GRF_RPL_BANK], n_replay[GRF_RPL_WAY], n_replay[GRF_RPL_PARTIAL],
      n_replay[GRF_RPL_STDATA], n_replay[GRF_RPL_MSHR_FULL], n_replay[GRF_RPL_FILL],
      n_replay[GRF_RPL_HAZARD]);
  if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
  $display("PASS");
  $finish;
end

initial begin
  #50_000_000;
  $fatal(1, "time limit reached");
end
