// ============================================================================
// tb_grf_rrb_tests.svh : directed and random tests of grf_rrb
// ============================================================================

int parks_seen;
int repl_seen;

task automatic expect_that(bit condition, string what);
  checks++;
  if (!condition) fail(what);
endtask

function automatic bit [SSN_W-1:0] store_at(int position);
  return ssn_oldest + SSN_W'(position);
endfunction

function automatic bit [LINE_W-1:0] line_at(int set_index, int way);
  return pool_line(set_index, way);
endfunction

// One cycle with the inputs set by the caller, then the inputs cleared
task automatic step();
  @(cycle_done);
  parks_seen += in.park_valid;
  repl_seen += seen.repl_valid;
  idle_inputs();
endtask

task automatic start(string name);
  test_name = name;
  knobs_off();
  do_reset();
  default_regs();
  parks_seen = 0;
  repl_seen  = 0;
endtask

// Boundary from the SB: the youngest pointer goes with the pulse
task automatic boundary(bit [SSN_W-1:0] ptr);
  expect_that(rrb_group_full === 1'b1, "boundary marked while the group has room");
  in.boundary = 1;
  in.sb_ptr   = ptr;
  step();
endtask

task automatic wait_answers(int count);
  int limit = 60;
  while (rel_answers.size() < count && limit > 0) begin
    step();
    limit--;
  end
  expect_that(rel_answers.size() >= count, $sformatf(
              "%0d released snoops answered, %0d expected", rel_answers.size(), count));
endtask

// --------------------------------------------------------------------------
// Creation and merge
// --------------------------------------------------------------------------

task automatic test_create_merge();
  int parks_before;
  start("create and merge");
  alloc_stores(6);

  sb_request(line_at(0, 0), 0, store_at(0));
  step();
  expect_that(seen.sb_grant, "SB entry not made");

  in.q_set = pool_set[0];
  lq_request(line_at(0, 0), 0, store_at(2));
  step();
  expect_that(seen.lq_grant, "LQ merge refused");
  expect_that(seen.pin_mask[0] && seen.pin_ptr[0] == store_at(0), "entry pointer before the merge");

  in.q_set = pool_set[0];
  lq_request(line_at(0, 0), 0, store_at(1));
  step();
  expect_that(seen.lq_grant, "merge with an older pointer refused");
  expect_that(seen.pin_ptr[0] == store_at(2), "merge did not move the pointer to the younger one");

  in.q_set = pool_set[0];
  step();
  expect_that(seen.pin_ptr[0] == store_at(2), "older pointer moved the entry back");

  // Both ports to one line make one store entry
  sb_request(line_at(0, 1), 1, store_at(1));
  lq_request(line_at(0, 1), 1, store_at(3));
  step();
  expect_that(seen.sb_grant && seen.lq_grant, "same-line requests in one cycle not both granted");
  in.q_set = pool_set[0];
  step();
  expect_that(seen.pin_mask == 8'b0000_0011 && seen.pin_ptr[1] == store_at(3),
              "same-line requests did not make one entry with the younger pointer");
  expect_that(seen.group_full, "group of two not full");

  // A load entry becomes a store entry on an SB merge
  complete_stores(6);
  repeat (4) step();
  expect_that(seen.empty && !seen.group_full, "entries not freed, or group not reopened");
  alloc_stores(4);
  lq_request(line_at(0, 2), 2, store_at(0));
  step();
  expect_that(seen.lq_grant, "load entry not made");
  parks_before = parks_seen;
  add_snoop(line_at(0, 2), 0);
  repeat (3) step();
  expect_that(parks_seen == parks_before, "SnpShared parked on a load entry");
  sb_request(line_at(0, 2), 2, store_at(0));
  step();
  expect_that(seen.sb_grant, "SB merge into a load entry refused");
  add_snoop(line_at(0, 2), 0);
  repeat (3) step();
  expect_that(parks_seen == parks_before + 1, "SnpShared did not park on a store entry");

  // No merge into an entry that holds a parked snoop
  lq_request(line_at(0, 2), 2, store_at(3));
  step();
  expect_that(!seen.lq_grant, "merge into an entry with a parked snoop");
  complete_stores(4);
  repeat (6) step();
endtask

// --------------------------------------------------------------------------
// Parking rules
// --------------------------------------------------------------------------

task automatic test_parking();
  int parks_before;
  start("parking rules");
  alloc_stores(3);
  lq_request(line_at(1, 0), 0, store_at(0));
  step();
  sb_request(line_at(1, 1), 1, store_at(0));
  step();
  expect_that(seen.sb_grant, "store entry not made");

  parks_before = parks_seen;
  add_snoop(line_at(1, 0), 0);
  repeat (3) step();
  expect_that(parks_seen == parks_before, "SnpShared parked on a load entry");

  add_snoop(line_at(1, 0), 1);
  repeat (3) step();
  expect_that(parks_seen == parks_before + 1, "SnpUnique did not park on a load entry");

  add_snoop(line_at(1, 1), 0);
  repeat (3) step();
  expect_that(parks_seen == parks_before + 2, "SnpShared did not park on a store entry");

  add_snoop(line_at(1, 2), 1);
  repeat (3) step();
  expect_that(parks_seen == parks_before + 2, "snoop to a line without an entry parked");

  // A request to the line of a snoop in m1 waits
  add_snoop(line_at(1, 3), 1);
  step();
  lq_request(line_at(1, 3), 3, store_at(1));
  step();
  expect_that(!seen.lq_grant, "entry made for the line of a snoop in m1");
  lq_request(line_at(1, 3), 3, store_at(1));
  step();
  expect_that(!seen.lq_grant, "entry made for the line of a snoop in m2");

  complete_stores(3);
  wait_answers(2);
  repeat (4) step();
  expect_that(seen.empty, "entries left after release");
endtask

// --------------------------------------------------------------------------
// Victim query in the set of a request
// --------------------------------------------------------------------------

task automatic test_victim_query();
  start("victim query");
  alloc_stores(2);
  in.vicq_valid = 1;
  in.q_set = pool_set[1];
  sb_request(line_at(1, 4), 4, store_at(1));
  lq_request(line_at(1, 5), 5, store_at(1));
  step();
  expect_that(!seen.sb_grant && !seen.lq_grant, "entry made in the set of a victim query");
  in.vicq_valid = 1;
  in.q_set = pool_set[2];
  sb_request(line_at(1, 4), 4, store_at(1));
  lq_request(line_at(1, 5), 5, store_at(1));
  step();
  expect_that(seen.sb_grant && seen.lq_grant, "victim query in another set stopped an entry");
  complete_stores(2);
  repeat (4) step();
  expect_that(seen.empty, "entries left");
endtask

// --------------------------------------------------------------------------
// Release timing and the answer bound for one group
// --------------------------------------------------------------------------

task automatic test_release_burst();
  start("release timing and group burst");
  alloc_stores(4);
  sb_request(line_at(0, 0), 0, store_at(0));
  step();
  lq_request(line_at(1, 0), 0, store_at(0));
  step();
  expect_that(seen.lq_grant, "second entry of the group not made");
  add_snoop(line_at(0, 0), 1);
  add_snoop(line_at(1, 0), 1);
  repeat (4) step();
  expect_that(parks_seen == 2, "snoops of the group did not park");

  complete_stores(1);
  step();
  expect_that(!seen.rel_valid, "released in the cycle the pointer was satisfied");
  step();
  expect_that(seen.rel_valid && seen.rel_age == 4'd2 && seen.rel_idx == 0,
              "first release not offered the cycle after, with age 2");
  step();
  expect_that(seen.rel_valid && seen.rel_age == 4'd3,
              "second release not offered next, with age 3");
  step();
  expect_that(!seen.rel_valid, "more releases than parked snoops");
  wait_answers(2);
  foreach (rel_answers[index]) begin
    int latency = rel_answers[index] + 1 - write_cycle;
    $display("tb_grf_rrb: parked answer %0d of the group: %0d cycles", index, latency);
    expect_that(latency <= ANSWER_BOUND, $sformatf("parked answer took %0d cycles", latency));
  end
  complete_stores(3);
  repeat (4) step();
endtask

// --------------------------------------------------------------------------
// Releases one per cycle with a random ready
// --------------------------------------------------------------------------

task automatic test_release_ready();
  start("one release per cycle");
  alloc_stores(6);
  for (int group = 0; group < 3; group++) begin
    sb_request(line_at(group, 0), 0, store_at(group));
    step();
    lq_request(line_at(group, 1), 1, store_at(group));
    step();
    expect_that(seen.lq_grant, $sformatf("entry of group %0d not made", group));
    add_snoop(line_at(group, 0), 1);
    add_snoop(line_at(group, 1), 1);
    if (group < 2) boundary(store_at(group));
  end
  repeat (8) step();
  expect_that(parks_seen == 6, "snoops did not park");

  // Each boundary is written once the group ahead of it is answered. The
  // pipe holds the first group back past the age count.
  for (int group = 0; group < 3; group++) begin
    complete_stores(1);
    for (int count = 0; count < 20; count++) begin
      in.rel_ready = (group == 0 && count < 9) ? 1'b0 : chance(50);
      step();
    end
  end
  expect_that(rel_answers.size() == 6, $sformatf(
              "%0d of 6 released snoops answered", rel_answers.size()));
  complete_stores(3);
  repeat (4) step();
  expect_that(seen.empty, "entries left");
endtask

// --------------------------------------------------------------------------
// Release groups
// --------------------------------------------------------------------------

task automatic test_groups();
  start("release groups");
  alloc_stores(8);
  sb_request(line_at(0, 0), 0, store_at(0));
  step();
  sb_request(line_at(0, 1), 1, store_at(0));
  step();
  expect_that(seen.sb_grant, "second group member refused");
  step();
  expect_that(seen.group_full, "group of two not full");

  lq_request(line_at(0, 2), 2, store_at(1));
  step();
  expect_that(!seen.lq_grant, "new entry with the group full");
  lq_request(line_at(0, 0), 0, store_at(0));
  step();
  expect_that(seen.ev_full, "load refused with the group full not counted");
  expect_that(!seen.lq_grant, "merge with the group full");

  // RRB_FULL counts the boundary and the refused load, not the granted one
  boundary(store_at(1));
  lq_request(line_at(0, 2), 2, store_at(1));
  step();
  expect_that(seen.ev_full, "boundary not counted");
  expect_that(!seen.group_full, "boundary did not open a group");
  expect_that(!seen.lq_grant, "load older than the boundary joined the new group");
  lq_request(line_at(0, 2), 2, store_at(2));
  step();
  expect_that(seen.ev_full, "load older than the boundary not counted");
  expect_that(seen.lq_grant, "load behind the boundary refused");
  sb_request(line_at(0, 3), 3, store_at(3));
  step();
  expect_that(!seen.ev_full, "granted load counted");
  expect_that(seen.sb_grant, "second member of the new group refused");
  step();

  // A merge that moves the pointer of a closed-group entry joins the group
  boundary(store_at(3));
  lq_request(line_at(0, 1), 1, store_at(2));
  step();
  expect_that(!seen.lq_grant, "closed-group entry moved before the boundary");
  lq_request(line_at(0, 1), 1, store_at(0));
  step();
  expect_that(!seen.lq_grant, "load older than the boundary merged");
  lq_request(line_at(0, 0), 0, store_at(4));
  step();
  expect_that(seen.lq_grant, "closed-group entry not moved into the open group");
  lq_request(line_at(1, 0), 0, store_at(5));
  step();
  expect_that(seen.lq_grant, "second member refused");
  step();
  expect_that(seen.group_full, "group of a moved entry and a new one not full");

  // The group reopens once its entries are gone and answered
  complete_stores(8);
  repeat (4) step();
  expect_that(seen.empty && !seen.group_full, "group did not reopen when empty");
endtask

// --------------------------------------------------------------------------
// Pin limit
// --------------------------------------------------------------------------

task automatic test_pin_limit();
  start("pin limit");
  alloc_stores(8);
  for (int way = 0; way < MAX_PINNED - 1; way++) begin
    sb_request(line_at(0, way), way, store_at(way / 2));
    step();
    expect_that(seen.sb_grant, $sformatf("entry for way %0d refused", way));
    if (way % 2 == 1) begin
      step();
      boundary(store_at(way / 2));
    end
  end

  // Six pinned: of two new lines in the set only the SB one is made
  sb_request(line_at(0, MAX_PINNED - 1), MAX_PINNED - 1, store_at(4));
  lq_request(line_at(0, MAX_PINNED), MAX_PINNED, store_at(4));
  step();
  expect_that(seen.sb_grant && !seen.lq_grant, "both ports pinned past the limit");

  in.q_set = pool_set[0];
  sb_request(line_at(0, MAX_PINNED), MAX_PINNED, store_at(5));
  step();
  expect_that(!seen.sb_grant, "eighth way pinned");
  expect_that($countones(seen.pin_mask) == MAX_PINNED,
              "pin query shows a new entry past the limit");
  sb_request(line_at(1, 0), 0, store_at(5));
  step();
  expect_that(seen.sb_grant, "entry in another set refused");
  complete_stores(8);
  repeat (4) step();
  expect_that(seen.empty, "entries left");
endtask

// --------------------------------------------------------------------------
// Every entry in use
// --------------------------------------------------------------------------

task automatic test_full();
  start("full RRB");
  alloc_stores(12);
  for (int entry = 0; entry < ENTRIES; entry++) begin
    sb_request(line_at(entry / MAX_PINNED, entry % MAX_PINNED), entry % MAX_PINNED, store_at(
               entry / 2));
    step();
    expect_that(seen.sb_grant, $sformatf("entry %0d refused", entry));
    if (entry % 2 == 1) begin
      step();
      boundary(store_at(entry / 2));
    end
  end
  lq_request(line_at(2, 5), 5, store_at(9));
  step();
  expect_that(seen.full && !seen.lq_grant, "load granted with every entry in use");
  sb_request(line_at(2, 6), 6, store_at(9));
  step();
  expect_that(seen.ev_full, "load refused with every entry in use not counted");
  expect_that(!seen.sb_grant, "drain granted with every entry in use");
  sb_request(line_at(2, 1), 1, store_at(9));
  step();
  expect_that(seen.ev_full, "refusal for lack of an entry not counted");
  expect_that(seen.sb_grant, "merge refused with every entry in use");
  complete_stores(12);
  repeat (4) step();
  expect_that(seen.empty, "entries left");
endtask

// --------------------------------------------------------------------------
// Flush clamping: an entry named a removed store whose number is reused
// --------------------------------------------------------------------------

task automatic test_flush();
  start("flush clamp");
  alloc_stores(5);
  lq_request(line_at(0, 0), 0, store_at(3));
  step();
  add_snoop(line_at(0, 0), 1);
  repeat (3) step();
  expect_that(parks_seen == 1, "snoop did not park");

  // Stores 2 to 4 go; their numbers are taken again
  in.flush     = 1;
  in.flush_ssn = store_at(1);
  ssn_next     = store_at(2);
  step();
  alloc_stores(3);
  in.q_set = pool_set[0];
  step();
  expect_that(seen.pin_ptr[0] == store_at(1),
              "pointer not clamped to the youngest surviving store");

  complete_stores(2);
  step();
  step();
  expect_that(seen.rel_valid, "entry waits for a store that took a reused number");
  wait_answers(1);
  complete_stores(3);
  repeat (4) step();
  expect_that(seen.empty, "entries left");

  // A load to the line of a drain in the flush cycle is not taken with it
  alloc_stores(3);
  sb_request(line_at(1, 0), 0, store_at(0));
  lq_request(line_at(1, 0), 0, store_at(2));
  in.flush     = 1;
  in.flush_ssn = store_at(1);
  ssn_next     = store_at(2);
  step();
  expect_that(seen.sb_grant && !seen.lq_grant, "load taken with a drain in a flush cycle");
  in.q_set = pool_set[1];
  step();
  expect_that(seen.pin_ptr[0] == store_at(0), "entry took the pointer of a flushed load");
  complete_stores(2);
  repeat (4) step();
endtask

// --------------------------------------------------------------------------
// Mode and enable refusal
// --------------------------------------------------------------------------

task automatic test_mode();
  start("mode refusal");
  alloc_stores(2);
  sb_request(line_at(0, 0), 0, store_at(0));
  step();
  expect_that(seen.sb_grant, "entry refused in TSO with RRB");

  in.mode_pending = 1;
  sb_request(line_at(0, 1), 1, store_at(0));
  lq_request(line_at(0, 2), 2, store_at(0));
  step();
  expect_that(!seen.sb_grant && !seen.lq_grant, "entry made while a mode change is pending");

  // Entries already made still release while the change waits
  in.mode_pending = 1;
  complete_stores(2);
  step();
  in.mode_pending = 1;
  step();
  in.mode_pending = 1;
  step();
  expect_that(seen.empty, "entry not released while the change was pending");

  default_regs();
  in.mode_active = GRF_MODE_TSO;
  alloc_stores(1);
  sb_request(line_at(0, 1), 1, store_at(0));
  step();
  expect_that(!seen.sb_grant, "entry made in TSO with in-order drain");
  in.mode_active = GRF_MODE_RVWMO;
  lq_request(line_at(0, 1), 1, store_at(0));
  step();
  expect_that(!seen.lq_grant, "entry made in RVWMO");
  in.en_rrb = 0;
  lq_request(line_at(0, 1), 1, store_at(0));
  step();
  expect_that(!seen.lq_grant, "entry made with the RRB disabled");
  complete_stores(1);
  repeat (2) step();
endtask

// --------------------------------------------------------------------------
// Replacement slots
// --------------------------------------------------------------------------

task automatic park_fill(int entry, int mshr, bit [SSN_W-1:0] ptr);
  park_next_valid = 1;
  park_next_idx   = entry;
  park_next_mshr  = mshr;
  park_next_ptr   = ptr;
endtask

task automatic test_replacement();
  int repl_before;
  start("replacement slots");
  alloc_stores(3);
  sb_request(line_at(0, 0), 0, store_at(0));
  step();
  lq_request(line_at(0, 1), 1, store_at(1));
  step();

  park_fill(0, 2, store_at(0));
  step();
  in.q_set = pool_set[0];
  step();
  expect_that(seen.pin_busy == 8'b0000_0001, "replacement slot not shown busy");

  // Withdrawn parking is never released
  park_fill(1, 3, store_at(1));
  step();
  withdraw_next_valid = 1;
  withdraw_next_idx   = 3;
  mshr_parked[3]      = 0;
  withdrawn_at[3]     = cycle;
  step();
  in.q_set = pool_set[0];
  step();
  expect_that(seen.pin_busy == 8'b0000_0001, "withdrawn slot still busy");

  repl_before = repl_seen;
  complete_stores(1);
  step();
  step();
  step();
  expect_that(seen.repl_valid && seen.repl_mshr == 2, "parked replacement not released");
  complete_stores(1);
  repeat (4) step();
  expect_that(repl_seen == repl_before + 1, "withdrawn replacement released");
  expect_that(seen.empty, "entries left");

  // Parkings that cannot be kept go straight back
  alloc_stores(2);
  sb_request(line_at(0, 2), 2, store_at(0));
  step();
  park_fill(5, 4, store_at(0));
  step();
  step();
  expect_that(seen.repl_valid && seen.repl_mshr == 4, "park on a free entry not sent back");
  park_fill(0, 5, store_at(1));
  step();
  step();
  expect_that(seen.repl_valid && seen.repl_mshr == 5, "park with a changed pointer not sent back");
  complete_stores(2);
  repeat (4) step();
endtask

// --------------------------------------------------------------------------
// Clock gate
// --------------------------------------------------------------------------

task automatic test_clock_gate();
  start("clock gate");
  repeat (IDLE_CYCLES + 4) step();
  expect_that(seen.clk_gated, "payload clock not gated when idle");
  alloc_stores(2);
  in.q_set = pool_set[1];
  sb_request(line_at(1, 4), 4, store_at(1));
  step();
  expect_that(seen.sb_grant && !seen.clk_gated, "request refused or clock gated while writing");
  in.q_set = pool_set[1];
  step();
  expect_that(seen.pin_mask[4] && seen.pin_ptr[4] == store_at(1), "entry written through the gate");
  in.en_clkgate = 0;
  repeat (IDLE_CYCLES + 4) begin
    in.en_clkgate = 0;
    step();
  end
  expect_that(!seen.clk_gated, "clock gated with gating disabled");
  complete_stores(2);
  repeat (4) step();
endtask

task automatic run_directed();
  test_create_merge();
  test_parking();
  test_victim_query();
  test_release_burst();
  test_release_ready();
  test_groups();
  test_pin_limit();
  test_full();
  test_flush();
  test_mode();
  test_replacement();
  test_clock_gate();
endtask

// --------------------------------------------------------------------------
// Random traffic
// --------------------------------------------------------------------------

bit clock_gating;
int sets_used;
int bound_head_since;
bit [SSN_W-1:0] open_bounds[$];

// The SB writes a boundary only as the oldest store, two cycles after the
// store ahead of it, and with no release unanswered. Completions stop at the
// oldest open boundary.
function automatic int boundary_cap(int count);
  int ahead;
  while (open_bounds.size() != 0 && !model.bound_valid) open_bounds.delete();
  while (open_bounds.size() != 0 && ssn_before(open_bounds[0], ssn_oldest)) void'(open_bounds.pop_front());
  if (open_bounds.size() == 0) return count;
  ahead = int'(SSN_W'(open_bounds[0] - ssn_oldest));
  if (count <= ahead) return count;
  if (ahead > 0) return ahead;
  if (cycle - bound_head_since >= 2 && rrb_rel_pending === 1'b0) return 1;
  return 0;
endfunction

task automatic random_cycle(bit [1:0] mode, int p_pending, int p_off);
  bit [SSN_W-1:0] youngest;
  bit have_youngest;
  default_regs();
  in.mode_active  = mode;
  in.mode_pending = chance(p_pending);
  in.en_rrb       = !chance(p_off);
  in.en_clkgate   = clock_gating;
  in.rel_ready    = chance(p_ready);
  in.q_set        = pool_set[$urandom_range(sets_used-1)];
  in.vicq_valid   = chance(20);

  if (!(open_bounds.size() != 0 && ssn_oldest == open_bounds[0])) bound_head_since = cycle;
  if (chance(p_complete)) complete_stores(boundary_cap($urandom_range(1, 3)));
  if (chance(p_alloc) && ssn_span() < SSN_SPAN) alloc_stores($urandom_range(1, 2));
  if (chance(p_flush)) begin
    in.flush     = 1;
    in.flush_ssn = random_ptr();
    if (model.bound_valid && ssn_before(in.flush_ssn, model.bound_ptr + 1'b1)) begin
      in.flush_ssn = model.bound_ptr + 1'b1;
    end
    ssn_next     = in.flush_ssn + 1'b1;
  end
  if (chance(p_quiet)) return;

  // Boundary when the group is full, younger than every pointer, and never
  // behind a flush point of the same cycle, since it is a committed store
  have_youngest = 0;
  youngest = ssn_oldest - 1'b1;
  foreach (model.entry[index]) begin
    if (model.entry[index].valid) youngest = ssn_later(youngest, model.entry[index].ptr);
  end
  if (rrb_group_full === 1'b1 && chance(p_boundary) && youngest != ssn_next - 1'b1 &&
      !(in.flush && ssn_before(in.flush_ssn, youngest + 1'b1))) begin
    in.boundary = 1;
    in.sb_ptr   = youngest;
    open_bounds.push_back(youngest + 1'b1);
  end else if (chance(p_sb)) begin
    int set_index = $urandom_range(sets_used - 1);
    int way = $urandom_range(WAYS - 1);
    sb_request(line_at(set_index, way), way, random_ptr());
  end
  if (chance(p_lq)) begin
    int set_index = $urandom_range(sets_used - 1);
    int way = $urandom_range(WAYS - 1);
    if (in.sb_valid && chance(p_same)) begin
      lq_request(in.sb_line, in.sb_way, random_ptr());
    end else begin
      lq_request(line_at(set_index, way), way, random_ptr());
    end
  end
  if (chance(p_snoop)) begin
    bit [LINE_W-1:0] line;
    line = chance(10) ? {$urandom, $urandom} :
        line_at($urandom_range(sets_used - 1), $urandom_range(WAYS - 1));
    if (!line_outstanding(line)) add_snoop(line, chance(50));
  end
endtask

task automatic run_random();
  test_name = "random";
  for (int phase = 0; phase < 12; phase++) begin
    bit [1:0] mode = chance(85) ? GRF_MODE_TSO_RRB : GRF_MODE_TSO;
    int p_pending = chance(30) ? 3 : 0;
    int p_off = chance(20) ? 2 : 0;
    knobs_off();
    p_sb         = $urandom_range(10, 60);
    p_lq         = $urandom_range(10, 60);
    p_same       = $urandom_range(0, 40);
    p_snoop      = $urandom_range(10, 50);
    p_ready      = $urandom_range(50, 100);
    p_alloc      = $urandom_range(20, 70);
    p_complete   = $urandom_range(5, 40);
    p_flush      = $urandom_range(0, 3);
    p_boundary   = $urandom_range(20, 80);
    p_park       = $urandom_range(0, 40);
    p_withdraw   = $urandom_range(0, 15);
    p_quiet      = chance(30) ? $urandom_range(50, 95) : 0;
    clock_gating = chance(70);
    sets_used    = $urandom_range(1, SET_POOL);
    if (phase % 3 == 2) begin
      p_complete = $urandom_range(1, 4);
      p_boundary = 90;
      p_quiet    = 0;
    end
    test_name = $sformatf("random phase %0d", phase);
    if (phase % 4 == 0) begin
      new_pool();
      while (preload_next < POOL_LINES) @(cycle_done);
      @(cycle_done);
    end
    for (int count = 0; count < 1500; count++) begin
      if (count % 500 == 499 && chance(50)) begin
        do_reset();
      end
      random_cycle(mode, p_pending, p_off);
      @(cycle_done);
      idle_inputs();
    end
  end
endtask
