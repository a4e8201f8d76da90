// ============================================================================
// tb_grf_l2_chk_tests.svh : directed cases and the random run
// ============================================================================

// ----------------------------------------------------------------------------
// Cycle count and watchdog
// ----------------------------------------------------------------------------

int idle_cycles;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (!rst_n || l2p_t2_valid || world_quiet()) begin
    idle_cycles <= 0;
  end else begin
    idle_cycles <= idle_cycles + 1;
    if (idle_cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no pipe activity for %0d cycles", WATCHDOG_CYCLES);
  end
end

function automatic bit world_quiet();
  if (op_t1.kind != OP_NONE || op_t2.kind != OP_NONE || er_phase != ER_IDLE) return 0;
  for (int txn = 0; txn < TXNS; txn++) begin
    if (rd_phase[txn] != RD_IDLE || wb_phase[txn] != WB_IDLE || ms_phase[txn] != MS_IDLE) return 0;
  end
  for (int slot = 0; slot < SLOTS; slot++) if (sn_phase[slot] != SN_IDLE) return 0;
  for (int entry = 0; entry < ENTRIES; entry++) if (pk_phase[entry] != PK_IDLE) return 0;
  return 1;
endfunction

task automatic wait_quiet(input int limit);
  int waited = 0;
  @(negedge clk);
  while (!world_quiet()) begin
    @(negedge clk);
    waited++;
    if (waited > limit) $fatal(1, "cycle %0d: traffic did not drain in %0d cycles", cycle, limit);
  end
  repeat (4) @(negedge clk);
endtask

// ----------------------------------------------------------------------------
// Directed helpers
// ----------------------------------------------------------------------------

// Bring a line into the L1 with a read; the home grants E to a ReadUnique
task automatic bring(input int line, input bit is_unique);
  @(negedge clk);
  rd_phase[0]  = RD_QUEUED;
  rd_line[0]   = line;
  rd_unique[0] = is_unique;
  wait_quiet(400);
endtask

task automatic free_all_entries();
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (ent_valid[entry]) begin
      @(negedge clk);
      lsu_free(entry);
    end
  end
  repeat (4) @(negedge clk);
endtask

task automatic expect_case(input string name, input int grant, input int cause, input int snoop_out,
                           input int done_resp);
  checks++;
  if (log_grant != grant || log_cause != cause) begin
    fail($sformatf("%s: entry grant %0d cause %0d, expected grant %0d cause %0d", name, log_grant, log_cause, grant,
                   cause));
  end
  checks++;
  if (log_snoop_out != snoop_out) begin
    fail($sformatf("%s: snoop outcome %0d, expected %0d", name, log_snoop_out, snoop_out));
  end
  checks++;
  if (done_resp >= 0 && log_done_resp != done_resp) begin
    fail($sformatf("%s: answer to the home %0d, expected %0d", name, log_done_resp, done_resp));
  end
  $display("case %s: grant %0d cause %0d, snoop outcome %0d, completion answer %0d", name, log_grant, log_cause,
           log_snoop_out, log_done_resp);
endtask

// An entry request and a home snoop of one line, granted into the pipe in
// adjacent cycles. REQUEST_FIRST orders them; WRITEBACK puts an LSU
// write-back of the line in flight whose beats are still arriving, or with
// WRITEBACK_PASSED one whose pass is already done.
task automatic pair_case(input string name, input int line, input bit request_first, input bit is_unique,
                         input bit store, input bit writeback, input bit writeback_passed, input int grant,
                         input int cause, input int snoop_out, input int done_resp);
  log_grant = -1;
  log_cause = -1;
  log_snoop_out = -1;
  log_done_resp = -1;
  bring(line, 1'b1);
  checks++;
  if (l1_state[line] != GRF_MESI_E) fail($sformatf("%s: line not owned after its read", name));
  if (writeback) begin
    @(negedge clk);
    l1_state[line] = GRF_MESI_I;
    wb_phase[1] = writeback_passed ? WB_QUEUED : WB_BEATS;
    wb_line[1] = line;
    wb_timer[1] = 12;
    if (writeback_passed) repeat (6) @(negedge clk);
  end else begin
    @(negedge clk);
    l1_state[line] = GRF_MESI_M;
  end

  // The request is at the pipe two cycles after the LSU drives it, and a
  // snoop one cycle after its slot fills.
  @(negedge clk);
  entry_request(3, line, store);
  if (!request_first) begin
    sn_phase[0] = SN_FIRST;
    sn_line[0] = line;
    sn_unique[0] = is_unique;
    sn_way[0] = -1;
  end
  @(negedge clk);
  @(negedge clk);
  if (request_first) begin
    sn_phase[0] = SN_FIRST;
    sn_line[0] = line;
    sn_unique[0] = is_unique;
    sn_way[0] = -1;
  end
  wait_quiet(600);
  free_all_entries();
  wait_quiet(200);
  expect_case(name, grant, cause, snoop_out, done_resp);
endtask

task automatic directed_pairs();
  random_on = 0;
  home_grant_e = 1;
  p_room = 3;

  // Request first: granted; an invalidation or a downgrade on a store entry
  // is marked, a downgrade on a load entry goes to the LSU unmarked.
  pair_case("request first, SnpUnique, load entry", 0, 1, 1, 0, 0, 0, 1, GRF_L2_REFUSE_NONE,
            GRF_L2_SNPOUT_PARK, -1);
  pair_case("request first, SnpShared, store entry", 3, 1, 0, 1, 0, 0, 1, GRF_L2_REFUSE_NONE,
            GRF_L2_SNPOUT_PARK, -1);
  pair_case("request first, SnpShared, load entry", 6, 1, 0, 0, 0, 0, 1, GRF_L2_REFUSE_NONE,
            GRF_L2_SNPOUT_FORWARD, GRF_SNPRESP_S_D);

  // Snoop first: the request is refused while the snoop is in progress
  pair_case("snoop first, SnpUnique", 9, 0, 1, 0, 0, 0, 0, GRF_L2_REFUSE_BUSY, GRF_L2_SNPOUT_FORWARD,
            GRF_SNPRESP_I_D);
  pair_case("snoop first, SnpShared", 12, 0, 0, 1, 0, 0, 0, GRF_L2_REFUSE_BUSY, GRF_L2_SNPOUT_FORWARD,
            GRF_SNPRESP_S_D);

  // LSU write-back in flight, its pass still to come: the record is not yet
  // I, so the request is granted when first. When the snoop is first, the
  // LSU answers it GRF_SNPRESP_I_WB; the completion waits for the
  // write-back pass and the L2 answers with its own data. A correct LSU
  // never asks for an entry of a line it is writing back, so the answer of
  // the marked snoop in the first case is not checked.
  pair_case("request first, SnpUnique, write-back in flight", 15, 1, 1, 0, 1, 0, 1, GRF_L2_REFUSE_NONE,
            GRF_L2_SNPOUT_PARK, -1);
  pair_case("snoop first, SnpUnique, write-back in flight", 18, 0, 1, 0, 1, 0, 0, GRF_L2_REFUSE_BUSY,
            GRF_L2_SNPOUT_FORWARD, GRF_SNPRESP_I_D);
  pair_case("snoop first, SnpShared, write-back in flight", 21, 0, 0, 0, 1, 0, 0, GRF_L2_REFUSE_BUSY,
            GRF_L2_SNPOUT_FORWARD, GRF_SNPRESP_S_D);

  // Write-back pass done before both: record I, so the request is refused by
  // the record and the snoop is answered by the L2 with its data.
  pair_case("request first, write-back passed", 24, 1, 1, 0, 1, 1, 0, GRF_L2_REFUSE_RECORD,
            GRF_L2_SNPOUT_ANSWER, -1);
  pair_case("snoop first, write-back passed", 27, 0, 1, 0, 1, 1, 0, GRF_L2_REFUSE_RECORD,
            GRF_L2_SNPOUT_ANSWER, -1);
  checks++;
  if (log_snoop_resp != GRF_SNPRESP_I_D) fail("filtered SnpUnique of a dirty L2 line not answered I_D");
  home_grant_e = 0;
endtask

// Seven entries pin seven ways of one set; the eighth request of that set is
// refused, and misses take the unpinned way.
task automatic pin_cap_case();
  int lines[8];
  for (int index = 0; index < 8; index++) lines[index] = 1 + SETS_USED * index;
  for (int index = 0; index < 8; index++) bring(lines[index], 1'b0);
  for (int index = 0; index < 8; index++) begin
    @(negedge clk);
    entry_request(index, lines[index], 1'b0);
    wait_quiet(100);
    checks++;
    if (log_grant != ((index < GRF_L2_MAX_PINNED) ? 1 : 0)) fail($sformatf("pin cap: request %0d", index));
  end
  checks++;
  if (log_cause != GRF_L2_REFUSE_PINS) fail("pin cap: eighth request not refused by the cap");
  for (int index = 8; index < TAGS_USED; index++) bring(1 + SETS_USED * index, 1'b0);
  free_all_entries();
  wait_quiet(200);

  // ENABLE.GRANT clear
  en_grant = 0;
  @(negedge clk);
  entry_request(2, lines[0], 1'b0);
  wait_quiet(100);
  checks++;
  if (log_grant != 0 || log_cause != GRF_L2_REFUSE_DISABLED) fail("request granted with ENABLE.GRANT clear");
  en_grant = 1;
endtask

// ----------------------------------------------------------------------------
// Random run
// ----------------------------------------------------------------------------

task automatic random_run(input int cycles);
  random_on = 1;
  for (int index = 0; index < cycles; index++) begin
    @(negedge clk);
    if (index % 2000 == 0) begin
      p_read = rand_range(10, 60);
      p_wb = rand_range(5, 40);
      p_snoop = rand_range(5, 40);
      p_entry = rand_range(5, 50);
      p_free = rand_range(2, 20);
      p_evict = rand_range(1, 10);
      p_dirty = rand_range(5, 40);
      p_room = rand_range(2, 16);
      p_bad_entry = rand_range(0, 20);
      l2r_force_on = chance(30);
      l2r_en_clkgate = chance(80);
    end
    if (index % 1500 == 700) en_grant = 0;
    if (index % 1500 == 760) en_grant = 1;
    if (index == RESET_CYCLE) begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end
  end
  random_on = 0;
endtask

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  errors = 0;
  checks = 0;
  cycle = 0;
  random_on = 0;
  home_grant_e = 0;
  en_grant = 1;
  p_room = 4;
  p_read = 0;
  p_wb = 0;
  p_snoop = 0;
  p_entry = 0;
  p_free = 0;
  p_evict = 0;
  p_dirty = 0;
  p_bad_entry = 0;
  l2r_en_clkgate = 1'b1;
  l2r_force_on = 1'b0;
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;

  directed_pairs();
  pin_cap_case();
  random_run(RANDOM_CYCLES);
  wait_quiet(3000);

  foreach (stats[name]) $display("  %s: %0d", name, stats[name]);
  $display("tb_grf_l2_chk: %0d checks, %0d errors, seed %0d", checks, errors, seed);
  if (errors != 0 || checks == 0) $fatal(1, "FAIL: %0d errors", errors);
  $display("PASS");
  $finish;
end
