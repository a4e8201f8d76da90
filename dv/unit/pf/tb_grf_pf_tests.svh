// ============================================================================
// tb_grf_pf_tests.svh : directed and random tests for grf_pf
// ============================================================================

localparam longint PAGE_BASE = 64'h0_0012_3400;

// Misses at line offsets start, start + stride, ... within one page
task automatic walk(longint page, int start, int stride, int count, bit miss = 1);
  int off = start;
  for (int k = 0; k < count && off >= 0 && off < LINES_PER_PAGE; k++) begin
    train(line_at(page, off), miss);
    off += stride;
  end
endtask

// ----------------------------------------------------------------------------
// Stream detection and the page limit
// ----------------------------------------------------------------------------

task automatic test_strides();
  int strides[6] = '{1, -1, 2, -3, 5, 17};
  $display("test strides (cycle %0d)", cycle);
  foreach (strides[k]) begin
    longint page = PAGE_BASE + k;
    int start = strides[k] > 0 ? range(0, 4) : LINES_PER_PAGE - 1 - range(0, 4);
    walk(page, start, strides[k], 40);
  end
endtask

// A stream running into the end of its page stops at the last line
task automatic test_page_limit();
  $display("test page_limit (cycle %0d)", cycle);
  walk(PAGE_BASE + 16, 50, 1, 14);
  walk(PAGE_BASE + 17, 12, -4, 4);
  walk(PAGE_BASE + 18, 0, 21, 4);
  walk(PAGE_BASE + 19, 63, -9, 8);
endtask

// Confidence falls on a broken stride and the stride is relearnt
task automatic test_confidence();
  $display("test confidence (cycle %0d)", cycle);
  walk(PAGE_BASE + 24, 0, 2, 6);
  train(line_at(PAGE_BASE + 24, 20));
  train(line_at(PAGE_BASE + 24, 21));
  walk(PAGE_BASE + 24, 22, 3, 8);
  // the same line again changes nothing
  train(line_at(PAGE_BASE + 24, 46));
  train(line_at(PAGE_BASE + 24, 46));
endtask

// Hits train a known page and never allocate one
task automatic test_hits();
  $display("test hits (cycle %0d)", cycle);
  walk(PAGE_BASE + 32, 0, 1, 6, 1'b0);
  walk(PAGE_BASE + 32, 10, 1, 2, 1'b1);
  walk(PAGE_BASE + 32, 12, 1, 10, 1'b0);
endtask

// Nine interleaved pages: the least recently used stream is replaced
task automatic test_lru();
  $display("test lru (cycle %0d)", cycle);
  for (int round = 0; round < 4; round++) begin
    for (int p = 0; p < STREAMS + 1; p++) train(line_at(PAGE_BASE + 40 + p, round * 2));
  end
  for (int round = 0; round < 4; round++) begin
    for (int p = 0; p < STREAMS; p++) train(line_at(PAGE_BASE + 60 + p, round * 3 + p));
    train(line_at(PAGE_BASE + 60, 40 + round));
  end
endtask

// Two events in one cycle, from both load pipes
task automatic test_two_pipes();
  $display("test two_pipes (cycle %0d)", cycle);
  for (int k = 0; k < times(12); k++) begin
    train2(line_at(PAGE_BASE + 80, 2 * k), 1'b1, 1'b1, line_at(PAGE_BASE + 81, 40 - 3 * k), 1'b1);
  end
  for (int k = 0; k < times(6); k++) begin
    train2(line_at(PAGE_BASE + 82, k), 1'b1, 1'b1, line_at(PAGE_BASE + 82, k + 20), 1'b1);
  end
endtask

// ----------------------------------------------------------------------------
// Throttle
// ----------------------------------------------------------------------------

// Useless prefetches lower the degree to 0, saturated strides bring it back
// to 1, and useful prefetches raise it to 4
task automatic test_throttle();
  longint page = PAGE_BASE + 100;
  $display("test throttle (cycle %0d)", cycle);
  used_pct = 0;
  while (model.degree != 0) begin
    walk(page, 0, 1, LINES_PER_PAGE);
    page++;
    if (page > PAGE_BASE + 140) $fatal(1, "degree did not fall to 0");
  end
  $display("  degree 0 at cycle %0d", cycle);
  walk(page, 0, 1, 50);
  page++;
  if (model.degree != 1) fail($sformatf("degree %0d after 32 saturated predictions", model.degree));
  used_pct = 100;
  while (model.degree != DEGREE_MAX) begin
    walk(page, 0, 1, LINES_PER_PAGE);
    page++;
    if (page > PAGE_BASE + 200) $fatal(1, "degree did not rise to %0d", DEGREE_MAX);
  end
  $display("  degree %0d at cycle %0d", DEGREE_MAX, cycle);
  walk(page, 0, 1, 30);

  // Full-degree runs that start close to the end of their page
  walk(page + 1, 57, 1, 7);
  walk(page + 2, 6, -1, 7);
  walk(page + 3, 28, 6, 6);
  walk(page + 4, 48, -7, 6);

  // A run whose stream is replaced before its probes are taken is dropped
  begin
    logic [37:0] lines[$];
    walk(page + 5, 0, 1, 3);
    lines.push_back(line_at(page + 5, 3));
    for (int k = 0; k < STREAMS; k++) lines.push_back(line_at(page + 10 + k, 0));
    train_burst(lines);
    lines.delete();
    walk(page + 20, 0, 2, 3);
    lines.push_back(line_at(page + 20, 6));
    for (int k = 0; k < STREAMS - 1; k++) lines.push_back(line_at(page + 30 + k, 0));
    train_burst(lines);
  end
  used_pct = 50;
  walk(page + 1, 0, 1, 60);
endtask

// ----------------------------------------------------------------------------
// Enable and clock gate
// ----------------------------------------------------------------------------

task automatic test_enable();
  $display("test enable (cycle %0d)", cycle);
  walk(PAGE_BASE + 150, 0, 1, 6);
  regs_en_prefetch = 1'b0;
  model.disable_prefetch();
  walk(PAGE_BASE + 150, 6, 1, 10);
  walk(PAGE_BASE + 151, 0, 1, 10);
  regs_en_prefetch = 1'b1;
  walk(PAGE_BASE + 152, 0, 2, 10);
  // Off while a run is offered: the offer goes at once
  hold_ready_until = cycle + 1000;
  train_next.valid = 2'b01;
  train_next.line[0] = line_at(PAGE_BASE + 152, 20);
  train_next.miss = 2'b01;
  train_pending = 1;
  repeat (6) settle();
  regs_en_prefetch = 1'b0;
  repeat (4) settle();
  hold_ready_until = 0;
  regs_en_prefetch = 1'b1;
  repeat (4) settle();
  got.delete();
  model.reset();
  do_reset();
endtask

task automatic test_clock_gate();
  $display("test clock_gate (cycle %0d)", cycle);
  regs_en_clkgate = 1'b0;
  walk(PAGE_BASE + 160, 0, 1, 8);
  repeat (40) settle();
  regs_en_clkgate = 1'b1;
  repeat (40) settle();
  walk(PAGE_BASE + 160, 8, 1, 8);
  for (int k = 0; k < times(6); k++) begin
    repeat (range(10, 30)) settle();
    train(line_at(PAGE_BASE + 160, 16 + k));
  end
endtask

// ----------------------------------------------------------------------------
// Random traffic
// ----------------------------------------------------------------------------

task automatic test_dense();
  $display("test dense (cycle %0d)", cycle);
  dense = 1;
  for (int k = 0; k < times(3000); k++) begin
    settle();
    if (!train_pending) begin
      for (int p = 0; p < 2; p++) begin
        int stream = range(0, 11);
        train_next.valid[p] = chance(60);
        train_next.line[p] =
            line_at(PAGE_BASE + 300 + stream, (k / 2 * (stream % 4 + 1) + range(0, 1)) % 64);
        train_next.miss[p] = chance(70);
      end
      train_pending = 1;
    end
    ready_pct = (k / 200) % 2 ? 90 : 30;
    if (chance(1)) regs_en_prefetch = !regs_en_prefetch;
    if (k % 1000 == 999) do_reset();
  end
  regs_en_prefetch = 1'b1;
  wait_quiet();
  dense = 0;
  do_reset();
  ready_pct = 70;
endtask

task automatic test_random_spaced();
  $display("test random_spaced (cycle %0d)", cycle);
  for (int k = 0; k < times(300); k++) begin
    int stream = range(0, 9);
    int stride = stream % 5 - 2;
    int off = (k * (stride == 0 ? 1 : stride) + 64 * 8) % 64;
    ready_pct = range(20, 100);
    used_pct  = range(0, 100);
    issue_pct = range(50, 100);
    if (chance(20))
      train2(line_at(PAGE_BASE + 400 + stream, off), chance(80), 1'b1, line_at(
             PAGE_BASE + 400 + range(0, 9), range(0, 63)), chance(80));
    else train(line_at(PAGE_BASE + 400 + stream, off), chance(85));
  end
  default_knobs();
endtask

task automatic run_all_tests();
  test_strides();
  test_page_limit();
  test_confidence();
  test_hits();
  test_lru();
  test_two_pipes();
  test_clock_gate();
  test_throttle();
  test_enable();
  test_random_spaced();
  test_dense();
  test_strides();
endtask
