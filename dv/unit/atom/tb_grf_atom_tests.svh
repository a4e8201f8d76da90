// ============================================================================
// tb_grf_atom_tests.svh : directed and random tests for grf_atom
// ============================================================================

localparam logic [43:0] POOL_BASE = 44'h0_1234_5000;
localparam logic [43:0] DEV_BASE = 44'h8_0000_1000;
localparam int POOL_LINES = 4;

function automatic logic [43:0] pool_addr(int line, int dword, int offset = 0);
  return POOL_BASE + 44'(line * 64 + dword * 8 + offset);
endfunction

function automatic void set_pool();
  line_pool.delete();
  for (int k = 0; k < POOL_LINES; k++) line_pool.push_back(int'(line_of(pool_addr(k, 0))));
endfunction

function automatic logic [1:0] random_mode();
  case (range(
      0, 2
  ))
    0: return MODE_RVWMO;
    1: return MODE_TSO;
    default: return MODE_TSO_RRB;
  endcase
endfunction

// Loop counts go through the scale knob
function automatic int times(int count);
  return count * scale;
endfunction

task automatic begin_test(string name);
  $display("test %s (cycle %0d)", name, cycle);
  default_knobs();
  new_program();
  set_pool();
endtask

task automatic end_test();
  run();
  check_memory();
endtask

// ----------------------------------------------------------------------------
// AMO arithmetic
// ----------------------------------------------------------------------------

task automatic test_alu();
  logic [63:0] corners[$];
  begin_test("alu");
  mode = random_mode();
  own_lines(1);
  corners = '{
      64'd0,
      64'd1,
      '1,
      64'h7FFF_FFFF,
      64'h8000_0000,
      64'hFFFF_FFFF,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h0000_0001_8000_0000,
      64'hFFFF_FFFF_7FFF_FFFF
  };
  for (int c = 0; c < times(108); c++) begin
    int op = c % 9;
    int word = (c / 9) % 2;
    int k = (c / 18) % 6;
    logic [63:0] old_value = k < 3 ? corners[range(0, corners.size()-1)] : rnd64();
    logic [63:0] operand = k % 2 == 0 ? corners[range(0, corners.size()-1)] : rnd64();
    logic [43:0] addr = word ? pool_addr(
        op % POOL_LINES, k % 8, 4 * (k % 2)
    ) : pool_addr(
        op % POOL_LINES, k % 8
    );
    logic [1:0] size = word ? SZ_W : SZ_D;
    amo(AMO_SWAP, addr, size, old_value);
    amo(4'(op), addr, size, operand, k == 4, k == 5);
    amo(AMO_SWAP, addr, size, rnd64());
  end
  end_test();
endtask

// ----------------------------------------------------------------------------
// Ordering
// ----------------------------------------------------------------------------

// DR-4: an atomic waits for an older store to its line, in every mode
task automatic test_order_line();
  logic [1:0] modes[3] = '{MODE_RVWMO, MODE_TSO, MODE_TSO_RRB};
  foreach (modes[m]) begin
    begin_test($sformatf("order_line mode %0d", modes[m]));
    mode = modes[m];
    own_lines(1);
    // store still in the SQ, then in the SB with its ownership delayed
    plain(pool_addr(0, 1), SZ_W, 12, 30);
    amo(AMO_ADD, pool_addr(0, 1), SZ_W, 64'd2);
    plain(pool_addr(1, 3), SZ_D, 0, 40);
    amo(AMO_OR, pool_addr(1, 3), SZ_D, 64'h100);
    plain(pool_addr(2, 0), SZ_B, 0, 25);
    lr(pool_addr(2, 0), SZ_D);
    plain(pool_addr(2, 5), SZ_H, 0, 25);
    sc(pool_addr(2, 0), SZ_D, rnd64());
    end_test();
  end
endtask

// Fences: TSO and rl wait for every older store; plain RVWMO does not
task automatic test_order_fence();
  int store;
  int atomic;

  begin_test("order_fence tso");
  mode = MODE_TSO;
  own_lines(1);
  plain(pool_addr(3, 0), SZ_D, 0, 40);
  amo(AMO_ADD, pool_addr(0, 0), SZ_D, 64'd1);
  plain(pool_addr(3, 1), SZ_D, 5, 20);
  lr(pool_addr(1, 0), SZ_W);
  end_test();

  begin_test("order_fence tso_rrb");
  mode = MODE_TSO_RRB;
  own_lines(1);
  plain(pool_addr(3, 0), SZ_D, 0, 40);
  amo(AMO_SWAP, pool_addr(0, 0), SZ_D, 64'd7);
  end_test();

  begin_test("order_fence rvwmo rl");
  mode = MODE_RVWMO;
  own_lines(1);
  plain(pool_addr(3, 0), SZ_D, 0, 40);
  amo(AMO_ADD, pool_addr(0, 0), SZ_D, 64'd1, 1'b0, 1'b1);
  plain(pool_addr(3, 2), SZ_D, 0, 40);
  sc(pool_addr(0, 0), SZ_D, 64'd1, 1'b1, 1'b1);
  end_test();

  begin_test("order_fence rvwmo pending");
  mode = MODE_RVWMO;
  pending = 1'b1;
  own_lines(1);
  plain(pool_addr(3, 0), SZ_D, 0, 40);
  amo(AMO_ADD, pool_addr(0, 0), SZ_D, 64'd1);
  end_test();

  // An unrelated older store must not hold a plain or acquire AMO in RVWMO
  for (int aq = 0; aq < 2; aq++) begin
    begin_test($sformatf("order_fence rvwmo aq %0d", aq));
    mode = MODE_RVWMO;
    own_lines(1);
    plain(pool_addr(3, 0), SZ_D, 0, 80);
    store = ops.size() - 1;
    amo(AMO_ADD, pool_addr(0, 0), SZ_D, 64'd1, 1'(aq), 1'b0);
    atomic = ops.size() - 1;
    end_test();
    if (ops[atomic].cpl_cycle > ops[store].write_cycle) begin
      fail($sformatf(
           "RVWMO AMO waited for an unrelated store (done %0d, store written %0d)",
           ops[atomic].cpl_cycle,
           ops[store].write_cycle
           ));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Misses, retries, errors and faults
// ----------------------------------------------------------------------------

task automatic test_miss_fill();
  begin_test("miss_fill");
  mode = random_mode();
  own_lines(0);
  fill_lat_max = 0;
  amo(AMO_ADD, pool_addr(0, 0), SZ_D, 64'd3);
  amo(AMO_XOR, pool_addr(0, 1), SZ_W, 64'h55);
  end_test();

  begin_test("miss_fill late");
  mode = random_mode();
  own_lines(0);
  fill_lat_max = 40;
  noise_pct = 20;
  for (int k = 0; k < times(12); k++) begin
    amo(4'(range(0, 8)), pool_addr(k % POOL_LINES, range(0, 7)), SZ_D, rnd64());
    lr(pool_addr((k + 1) % POOL_LINES, 2), SZ_W);
  end
  end_test();
endtask

task automatic test_retry();
  int atomic;
  begin_test("retry");
  mode = random_mode();
  own_lines(1);
  amo(AMO_MAX, pool_addr(1, 1), SZ_W, 64'h1234);
  atomic = ops.size() - 1;
  force_retries = 3;
  end_test();
  if (ops[atomic].mp_fires != 4)
    fail($sformatf("AMO sent %0d times after 3 retries", ops[atomic].mp_fires));

  begin_test("retry random");
  retry_pct = 40;
  own_lines(0);
  for (int k = 0; k < times(10); k++)
    amo(4'(range(0, 8)), pool_addr(k % POOL_LINES, k % 8), SZ_D, rnd64());
  end_test();
endtask

// DR-6: a failed fill completes the atomic with an access fault
task automatic test_fill_error();
  begin_test("fill_error");
  mode = random_mode();
  own_lines(0);
  fill_err_pct = 100;
  amo(AMO_ADD, pool_addr(0, 0), SZ_D, 64'd1);
  amo(AMO_SWAP, pool_addr(1, 2), SZ_W, 64'd9);
  lr(pool_addr(2, 0), SZ_D);
  sc(pool_addr(2, 0), SZ_D, 64'd5);
  end_test();
  foreach (ops[k]) begin
    if (ops[k].kind != K_SC && ops[k].exp_exc != EXC_ACCESS)
      fail($sformatf("op %0d did not fault", k));
  end
endtask

task automatic test_fault();
  begin_test("fault");
  own_lines(1);
  amo(AMO_ADD, pool_addr(0, 0, 2), SZ_W, 64'd1);
  amo(AMO_ADD, pool_addr(0, 1, 4), SZ_D, 64'd1);
  amo(AMO_ADD, pool_addr(0, 2), SZ_D, 64'd1);
  end_test();
endtask

// ----------------------------------------------------------------------------
// LR and SC
// ----------------------------------------------------------------------------

task automatic test_lrsc();
  int sc_op;
  begin_test("lrsc");
  mode = random_mode();
  own_lines(1);

  // success, then an SC with no reservation
  lr(pool_addr(0, 0), SZ_D);
  sc(pool_addr(0, 0), SZ_D, 64'h1111);
  sc_op = ops.size() - 1;
  sc(pool_addr(0, 0), SZ_D, 64'h2222);
  // SC to another line fails and ends the reservation
  lr(pool_addr(1, 0), SZ_W);
  sc(pool_addr(2, 0), SZ_W, 64'h3333);
  sc(pool_addr(1, 0), SZ_W, 64'h4444);
  // an AMO of the same hart keeps the reservation
  lr(pool_addr(3, 2), SZ_D);
  amo(AMO_ADD, pool_addr(3, 3), SZ_D, 64'd1);
  sc(pool_addr(3, 2), SZ_D, 64'h5555);
  end_test();
  if (ops[sc_op].exp_rd != 0) fail("SC after LR did not succeed");
  if (ops[ops.size()-1].exp_rd != 0) fail("SC after an AMO of the same hart failed");

  // a lost line between LR and SC, each kind
  for (int k = 0; k < 3; k++) begin
    begin_test($sformatf("lrsc lost %0d", k));
    own_lines(1);
    lr(pool_addr(k, 1), SZ_D);
    lost_after = ops.size() - 1;
    plain(pool_addr(3, 0), SZ_B, 4, 4);
    sc(pool_addr(k, 1), SZ_D, 64'h6666, 1'b0, 1'b1);
    end_test();
    if (ops[ops.size()-1].exp_rd != 1) fail("SC succeeded after its line was lost");
  end

  // a snoop served in the LR's own m2 slot leaves no reservation
  begin_test("lrsc lost with the LR");
  own_lines(1);
  lr(pool_addr(2, 4), SZ_W);
  lost_at_old = ops.size() - 1;
  sc(pool_addr(2, 4), SZ_W, 64'h7777);
  end_test();
  if (ops[ops.size()-1].exp_rd != 1) fail("SC succeeded after a snoop in the LR's cycle");

  // the line is lost and refilled while the SC waits for the pipe
  begin_test("lrsc lost and refilled");
  own_lines(1);
  lr(pool_addr(1, 5), SZ_D);
  sc(pool_addr(1, 5), SZ_D, 64'h8888);
  steal_state = 1;
  end_test();
  if (ops[1].exp_rd != 1 || ops[1].mp_fires == 0)
    fail("SC succeeded on a refilled line, or never reached the pipe");

  // a loop that retries until the SC succeeds
  begin_test("lrsc loop");
  mode = random_mode();
  own_lines(1);
  lost_pct  = 3;
  noise_pct = 10;
  for (int k = 0; k < times(20); k++) begin
    lr(pool_addr(k % POOL_LINES, 6), SZ_D);
    amo(AMO_ADD, pool_addr((k + 1) % POOL_LINES, 7), SZ_W, 64'd1);
    sc(pool_addr(k % POOL_LINES, 6), SZ_D, rnd64());
  end
  end_test();
endtask

// The snoop hold ends within 64 cycles of the LR, the reservation stays
task automatic test_hold();
  begin_test("hold");
  mode = MODE_TSO;
  own_lines(1);
  lr(pool_addr(0, 0), SZ_D);
  plain(pool_addr(3, 0), SZ_D, 0, 110);
  sc(pool_addr(0, 0), SZ_D, 64'hABCD);
  end_test();
  if (ops[2].exp_rd != 0) fail("SC failed after a long wait with no snoop");

  // A second LR to the reserved line does not restart the hold
  begin_test("hold renewed");
  mode = MODE_TSO;
  own_lines(1);
  lr(pool_addr(0, 1), SZ_D);
  plain(pool_addr(3, 0), SZ_D, 0, 45);
  lr(pool_addr(0, 1), SZ_D);
  plain(pool_addr(3, 1), SZ_D, 0, 45);
  sc(pool_addr(0, 1), SZ_D, 64'h1234);
  end_test();
endtask

// ----------------------------------------------------------------------------
// Device path
// ----------------------------------------------------------------------------

task automatic test_dev_store();
  begin_test("dev_store");
  mode = random_mode();
  axi_err_pct = 30;
  for (int k = 0; k < times(24); k++) begin
    logic [1:0] size = 2'(k % 4);
    int offset = range(0, 8 / size_bytes(size) - 1) * size_bytes(size);
    if (k % 5 == 0) plain(pool_addr(k % POOL_LINES, 1), SZ_W, range(0, 6), range(0, 30));
    dev_store(DEV_BASE + 44'(k * 8 + offset), size, rnd64());
  end
  end_test();
endtask

task automatic test_dev_load();
  begin_test("dev_load");
  mode = random_mode();
  axi_err_pct = 25;
  for (int k = 0; k < times(32); k++) begin
    logic [1:0] size = 2'(k % 4);
    int offset = range(0, 8 / size_bytes(size) - 1) * size_bytes(size);
    if (k % 6 == 0) plain(pool_addr(k % POOL_LINES, 2), SZ_D, range(0, 6), range(10, 40));
    dev_load(DEV_BASE + 44'(k * 8 + offset), size, 1'(k / 4));
  end
  end_test();
endtask

// A device load offered while the SQ head is idle, whose offer fields are
// then unwritten
task automatic test_dev_load_sq_idle();
  begin_test("dev_load_sq_idle");
  mode   = random_mode();
  x_idle = 1'b1;
  for (int k = 0; k < times(16); k++) begin
    if (k % 4 == 0) dev_store(DEV_BASE + 44'(k * 8), SZ_D, rnd64());
    dev_load(DEV_BASE + 44'(k * 8), SZ_D, 1'b0);
  end
  end_test();
  x_idle = 1'b0;
endtask

// Write responses arrive while the answer reservation is short, so the open
// flag of the device path must stay up until the reservation is back
task automatic test_dev_store_open();
  begin_test("dev_store_open");
  mode = random_mode();
  resv_ok_pct = 30;
  axi_ready_pct = 50;
  axi_lat_max = 10;
  for (int k = 0; k < times(24); k++) begin
    if (k % 3 == 0) plain(pool_addr(k % POOL_LINES, 4), SZ_D, range(0, 4), range(0, 20));
    dev_store(DEV_BASE + 44'(k * 8), SZ_D, rnd64());
    if (k % 4 == 0) dev_load(DEV_BASE + 44'(k * 8), SZ_W, 1'b0);
  end
  end_test();
endtask

task automatic test_dev_order();
  begin_test("dev_order");
  mode = random_mode();
  axi_ready_pct = 40;
  axi_lat_max = 12;
  for (int k = 0; k < times(40); k++) begin
    case (range(
        0, 3
    ))
      0: plain(pool_addr(range(0, 3), range(0, 7)), SZ_D, range(0, 8), range(0, 20));
      1, 2: dev_store(DEV_BASE + 44'(range(0, 15) * 8), SZ_D, rnd64());
      default: dev_load(DEV_BASE + 44'(range(0, 15) * 8), SZ_D, 1'b0);
    endcase
  end
  end_test();
endtask

// ----------------------------------------------------------------------------
// Random traffic
// ----------------------------------------------------------------------------

task automatic random_op();
  int pick = range(0, 99);
  logic [1:0] size = 2'(range(0, 3));
  logic [1:0] atom_size = chance(50) ? SZ_W : SZ_D;
  int line = range(0, POOL_LINES - 1);
  int dword = range(0, 7);
  int offset = range(0, 8 / size_bytes(size) - 1) * size_bytes(size);
  int atom_offset = atom_size == SZ_W ? 4 * range(0, 1) : 0;
  if (pick < 30) begin
    plain(pool_addr(line, dword, offset), size);
  end else if (pick < 52) begin
    amo(4'(range(0, 8)), pool_addr(line, dword, atom_offset), atom_size, rnd64(), 1'(chance(30)),
        1'(chance(30)));
  end else if (pick < 66) begin
    lr(pool_addr(line, dword, atom_offset), atom_size, 1'(chance(30)), 1'(chance(30)));
    if (chance(50)) random_op();
    sc(pool_addr(line, dword, atom_offset), atom_size, rnd64(), 1'(chance(30)), 1'(chance(30)));
  end else if (pick < 70) begin
    sc(pool_addr(line, dword, atom_offset), atom_size, rnd64());
  end else if (pick < 85) begin
    dev_store(DEV_BASE + 44'(dword * 8 + offset), size, rnd64());
  end else begin
    dev_load(DEV_BASE + 44'(dword * 8 + offset), size, 1'(chance(50)));
  end
endtask

task automatic random_knobs();
  mode          = random_mode();
  pending       = chance(15);
  mp_ready_pct  = range(20, 100);
  cpl_ready_pct = range(20, 100);
  ld_ready_pct  = range(20, 100);
  axi_ready_pct = range(20, 100);
  axi_lat_max   = range(1, 12);
  axi_err_pct   = range(0, 20);
  sb_rate_pct   = range(10, 80);
  retry_pct     = range(0, 30);
  fill_err_pct  = range(0, 10);
  fill_lat_max  = range(0, 40);
  lost_pct      = range(0, 5);
  noise_pct     = range(0, 20);
  x_idle        = 1'(chance(50));
endtask

task automatic test_random(int programs, int length);
  for (int p = 0; p < times(programs); p++) begin
    begin_test($sformatf("random %0d", p));
    random_knobs();
    for (int k = 0; k < POOL_LINES; k++) owned[38'(line_pool[k])] = chance(60);
    for (int k = 0; k < length; k++) random_op();
    end_test();
  end
endtask

task automatic test_backpressure();
  begin_test("backpressure");
  mode = random_mode();
  mp_ready_pct = 10;
  cpl_ready_pct = 10;
  ld_ready_pct = 10;
  axi_ready_pct = 15;
  axi_lat_max = 20;
  own_lines(1);
  for (int k = 0; k < times(40); k++) random_op();
  end_test();
endtask

// Reset in mid-traffic, then a fresh program on the same memory
task automatic test_reset();
  for (int r = 0; r < times(3); r++) begin
    begin_test($sformatf("reset %0d", r));
    random_knobs();
    own_lines(1);
    for (int k = 0; k < times(60); k++) random_op();
    run(range(40, 200));
    do_reset(range(1, 4));
    begin_test($sformatf("after reset %0d", r));
    random_knobs();
    for (int k = 0; k < times(30); k++) random_op();
    end_test();
  end
endtask

task automatic run_all_tests();
  test_alu();
  test_order_line();
  test_order_fence();
  test_miss_fill();
  test_retry();
  test_fill_error();
  test_fault();
  test_lrsc();
  test_hold();
  test_dev_store();
  test_dev_load();
  test_dev_load_sq_idle();
  test_dev_store_open();
  test_dev_order();
  test_backpressure();
  test_reset();
  test_random(12, 60);
endtask
