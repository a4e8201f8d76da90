// ============================================================================
// tb_grf_regs_tests.svh : directed and random tests for grf_regs
// ============================================================================

logic [11:0] control_regs[11] = '{
    A_ID,
    A_MODE,
    A_MODE_STAT,
    A_ENABLE,
    A_POWER,
    A_POWER_STAT,
    A_ERR_STAT,
    A_ERR_ADDR_L,
    A_ERR_ADDR_H,
    A_IRQ_EN,
    A_CNT_CTRL
};

task automatic check_all_control();
  foreach (control_regs[k]) check_reg(control_regs[k]);
endtask

task automatic check_all_counters();
  longint value;
  for (int n = 0; n < EVENTS; n++) read_counter(n, value);
endtask

task automatic quiet(int cycles = 6);
  ev_pct  = 0;
  err_pct = 0;
  repeat (cycles) settle();
endtask

// ----------------------------------------------------------------------------
// Map
// ----------------------------------------------------------------------------

task automatic test_reset_values();
  $display("test reset_values (cycle %0d)", cycle);
  check_all_control();
  check_all_counters();
endtask

task automatic test_read_write();
  logic [11:0] read_only[] = '{A_ID, A_MODE_STAT, A_POWER_STAT, A_ERR_ADDR_L, A_ERR_ADDR_H};
  $display("test read_write (cycle %0d)", cycle);
  for (int k = 0; k < times(20); k++) begin
    write_reg(A_ENABLE, rnd());
    write_reg(A_POWER, rnd());
    write_reg(A_IRQ_EN, rnd());
    write_reg(A_MODE, rnd());
    check_all_control();
  end
  foreach (read_only[k]) write_reg(read_only[k], rnd());
  for (int n = 0; n < EVENTS; n++) write_reg(A_CNT_BASE + 12'(8 * n + 4 * range(0, 1)), rnd());
  check_all_control();
  check_all_counters();
  write_reg(A_ENABLE, 32'hF);
  write_reg(A_MODE, 32'h1);
  write_reg(A_POWER, 32'h0);
endtask

// Unmapped, unaligned and gap addresses answer PSLVERR, read zero and
// change nothing
task automatic test_unmapped();
  logic [31:0] data;
  bit slverr;
  $display("test unmapped (cycle %0d)", cycle);
  for (int k = 0; k < times(200); k++) begin
    logic [11:0] addr;
    case (range(
        0, 3
    ))
      0: addr = 12'(rnd());
      1: addr = 12'(range(0, 12'h2F)) | 12'(range(1, 3));
      2: addr = 12'h02C + 12'(4 * range(0, 52));
      default: addr = A_CNT_BASE + 12'(8 * EVENTS) + 12'(4 * range(0, 60));
    endcase
    apb(1'(rnd()), addr, rnd(), data, slverr, 1'(rnd()));
  end
  check_all_control();
endtask

// ----------------------------------------------------------------------------
// Mode change
// ----------------------------------------------------------------------------

task automatic test_mode();
  logic [31:0] data;
  $display("test mode (cycle %0d)", cycle);
  // waits for both queues
  sb_empty  = 1'b0;
  rrb_empty = 1'b0;
  write_reg(A_MODE, 32'h2);
  repeat (10) settle();
  check_reg(A_MODE_STAT);
  sb_empty = 1'b1;
  repeat (5) settle();
  check_reg(A_MODE_STAT);
  sb_empty  = 1'b0;
  rrb_empty = 1'b1;
  repeat (5) settle();
  sb_empty = 1'b1;
  repeat (3) settle();
  check_reg(A_MODE_STAT);
  if (m_mode_active != 2'd2) fail("mode change did not complete");

  // 3 is ignored; writing the active mode back cancels a pending change
  write_reg(A_MODE, 32'h3);
  check_reg(A_MODE);
  sb_empty = 1'b0;
  write_reg(A_MODE, 32'h0);
  repeat (4) settle();
  check_reg(A_MODE_STAT);
  write_reg(A_MODE, 32'h2);
  repeat (4) settle();
  sb_empty = 1'b1;
  check_reg(A_MODE_STAT);

  // every change, with empties at random
  empty_random = 1;
  for (int k = 0; k < times(40); k++) begin
    write_reg(A_MODE, 32'(range(0, 3)));
    repeat (range(0, 6)) settle();
    check_reg(A_MODE_STAT);
  end
  empty_random = 0;
  sb_empty = 1'b1;
  rrb_empty = 1'b1;
  write_reg(A_MODE, 32'h1);
  settle();
endtask

// ----------------------------------------------------------------------------
// Errors, interrupt and power
// ----------------------------------------------------------------------------

task automatic test_errors();
  $display("test errors (cycle %0d)", cycle);
  write_reg(A_IRQ_EN, 32'h3);
  err_pct = 5;
  for (int k = 0; k < times(60); k++) begin
    repeat (range(0, 10)) settle();
    check_reg(A_ERR_STAT);
    check_reg(A_ERR_ADDR_L);
    check_reg(A_ERR_ADDR_H);
    if (chance(50)) write_reg(A_ERR_STAT, 32'(range(0, 3)));
    if (chance(20)) write_reg(A_IRQ_EN, 32'(range(0, 3)));
  end
  err_pct = 0;

  // An error in the cycle of its own clear stays set
  err_on_clear = 1;
  for (int k = 0; k < times(12); k++) begin
    write_reg(A_ERR_STAT, 32'(range(1, 3)));
    check_reg(A_ERR_STAT);
    check_reg(A_ERR_ADDR_L);
  end
  err_on_clear = 0;
  write_reg(A_ERR_STAT, 32'h3);
  check_reg(A_ERR_STAT);
  write_reg(A_IRQ_EN, 32'h0);
endtask

task automatic test_power();
  $display("test power (cycle %0d)", cycle);
  for (int k = 0; k < times(30); k++) begin
    write_reg(A_POWER, 32'(rnd()));
    write_reg(A_ENABLE, 32'(rnd()));
    check_reg(A_POWER_STAT);
    check_reg(A_POWER);
  end
  write_reg(A_POWER, 32'h0);
  write_reg(A_ENABLE, 32'hF);
endtask

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------

task automatic test_counters();
  $display("test counters (cycle %0d)", cycle);
  quiet();
  write_reg(A_CNT_CTRL, 32'h3);
  check_all_counters();
  ev_pct = 60;
  repeat (200) settle();
  quiet();
  check_all_counters();

  // stopped: events pass uncounted
  write_reg(A_CNT_CTRL, 32'h0);
  ev_pct = 80;
  repeat (100) settle();
  quiet();
  check_all_counters();
  check_reg(A_CNT_CTRL);
  write_reg(A_CNT_CTRL, 32'h1);

  // counted while reads go on, cleared while counting
  ev_pct = 50;
  for (int k = 0; k < times(30); k++) begin
    longint value;
    read_counter(range(0, EVENTS - 1), value);
    if (chance(10)) write_reg(A_CNT_CTRL, 32'h3);
  end
  quiet();
  check_all_counters();
endtask

// The high half read after the low half belongs to the same value, also
// when the low half carries into the high half between the two reads
task automatic test_latch();
  $display("test latch (cycle %0d)", cycle);
  quiet();
  preset_counter(EV_CYCLES, 48'h0001_FFFF_FFE0);
  for (int k = 0; k < times(30); k++) begin
    longint value;
    read_counter(EV_CYCLES, value);
  end
  preset_counter(EV_MISS_CYCLES, 48'h7FFE_FFFF_FF00);
  ev_pct = 100;
  for (int k = 0; k < times(30); k++) begin
    longint value;
    read_counter(EV_MISS_CYCLES, value);
  end
  quiet();
  check_all_counters();
endtask

// ----------------------------------------------------------------------------
// Random traffic and reset
// ----------------------------------------------------------------------------

task automatic test_random();
  logic [31:0] data;
  bit slverr;
  $display("test random (cycle %0d)", cycle);
  ev_pct = 50;
  err_pct = 2;
  empty_random = 1;
  for (int k = 0; k < times(600); k++) begin
    logic [11:0] addr;
    case (range(
        0, 5
    ))
      0: addr = control_regs[range(0, 10)];
      1: addr = A_CNT_BASE + 12'(8 * range(0, EVENTS - 1));
      2: addr = A_CNT_BASE + 12'(8 * range(0, EVENTS - 1) + 4);
      3: addr = 12'(rnd());
      default: addr = 12'(4 * range(0, 12));
    endcase
    // Keep writes that clear the counters rare
    data = rnd();
    if (addr == A_CNT_CTRL) data[1] = chance(10);
    apb(chance(40), addr, data, data, slverr, 1'(rnd()));
    if (chance(2)) begin
      do_reset();
      check_all_control();
    end
  end
  empty_random = 0;
  sb_empty = 1'b1;
  rrb_empty = 1'b1;
  quiet();
  check_all_control();
  check_all_counters();
endtask

task automatic run_all_tests();
  test_reset_values();
  test_read_write();
  test_unmapped();
  test_mode();
  test_errors();
  test_power();
  test_counters();
  test_latch();
  test_random();
  do_reset();
  test_reset_values();
endtask
