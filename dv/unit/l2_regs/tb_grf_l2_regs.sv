// ============================================================================
// tb_grf_l2_regs.sv : unit testbench for grf_l2_regs
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_l2_regs;

  localparam int EVENTS = 12;
  localparam int EV_CYCLES = 11;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int RANDOM_TRANSFERS = 3000;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_ENABLE = 12'h004;
  localparam logic [11:0] A_POWER = 12'h008;
  localparam logic [11:0] A_POWER_STAT = 12'h00C;
  localparam logic [11:0] A_ERR_STAT = 12'h010;
  localparam logic [11:0] A_ERR_ADDR_L = 12'h014;
  localparam logic [11:0] A_ERR_ADDR_H = 12'h018;
  localparam logic [11:0] A_IRQ_EN = 12'h01C;
  localparam logic [11:0] A_CNT_CTRL = 12'h020;
  localparam logic [11:0] A_CNT_BASE = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4752_4C31;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // --------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        l2_irq;
  logic        l2r_en_grant;
  logic        l2r_en_clkgate;
  logic        l2r_force_on;
  logic        l2p_ev_hit;
  logic        l2m_ev_miss;
  logic        l2c_ev_snoop;
  logic        l2p_ev_snp_filter;
  logic        l2p_ev_snp_to_lsu;
  logic        l2p_ev_parked;
  logic        l2p_ev_recall;
  logic        l2p_ev_wb_in;
  logic        l2m_ev_wb_out;
  logic        l2p_ev_ent_grant;
  logic        l2p_ev_ent_refuse;
  logic        l2p_proto_valid;
  logic [37:0] l2p_proto_line;
  logic        l2u_proto_valid;
  logic [37:0] l2u_proto_line;
  logic        l2u_compack_valid;
  logic        l2m_err_valid;
  logic [ 3:0] l2m_err_txn;
  logic [37:0] l2m_err_line;
  logic [ 3:0] l2d_group_gated;
  logic        l2k_clk_gated;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_l2_regs u_dut (.*);

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------

  // Registers as after the last clock edge
  bit                  m_grant;
  bit                  m_clkgate;
  bit                  m_force;
  logic   [       1:0] m_err;
  logic   [      37:0] m_err_line;
  logic   [       1:0] m_irq_en;
  bit                  m_run;
  longint              m_count           [EVENTS];
  logic   [      15:0] m_latch;
  bit     [EVENTS-1:0] m_event_q;

  int                  cycle;
  int                  errors;
  int                  checks;
  int                  last_access;

  // Knobs of the environment
  int                  event_pct;
  int                  error_pct;
  int                  idle_pct;
  bit                  inject_fill_error;
  logic   [      37:0] inject_line;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_reset();
    m_grant    = 1;
    m_clkgate  = 1;
    m_force    = 0;
    m_err      = 2'b00;
    m_err_line = '0;
    m_irq_en   = 2'b00;
    m_run      = 1;
    m_latch    = '0;
    m_event_q  = '0;
    foreach (m_count[n]) m_count[n] = 0;
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    if (addr <= A_CNT_CTRL) return 1;
    return addr >= A_CNT_BASE && addr < A_CNT_BASE + 12'(8 * EVENTS);
  endfunction

  // Value of a read whose setup phase is in this cycle
  function automatic logic [31:0] read_value(logic [11:0] addr);
    int index;
    if (!mapped(addr)) return 32'd0;
    if (addr >= A_CNT_BASE) begin
      index = int'(addr - A_CNT_BASE) / 8;
      return addr[2] ? {16'd0, m_latch} : m_count[index][31:0];
    end
    case (addr)
      A_ID:         return ID_VALUE;
      A_ENABLE:     return {30'd0, m_clkgate, m_grant};
      A_POWER:      return {31'd0, m_force};
      A_POWER_STAT: return {27'd0, l2d_group_gated, l2k_clk_gated};
      A_ERR_STAT:   return {30'd0, m_err};
      A_ERR_ADDR_L: return {m_err_line[25:0], 6'd0};
      A_ERR_ADDR_H: return {20'd0, m_err_line[37:26]};
      A_IRQ_EN:     return {30'd0, m_irq_en};
      A_CNT_CTRL:   return {31'd0, m_run};
      default:      return 32'd0;
    endcase
  endfunction

  function automatic bit [EVENTS-1:0] event_inputs();
    bit [EVENTS-1:0] events;
    events[0]         = l2p_ev_hit;
    events[1]         = l2m_ev_miss;
    events[2]         = l2c_ev_snoop;
    events[3]         = l2p_ev_snp_filter;
    events[4]         = l2p_ev_snp_to_lsu;
    events[5]         = l2p_ev_parked;
    events[6]         = l2p_ev_recall;
    events[7]         = l2p_ev_wb_in;
    events[8]         = l2m_ev_wb_out;
    events[9]         = l2p_ev_ent_grant;
    events[10]        = l2p_ev_ent_refuse;
    events[EV_CYCLES] = 1'b1;
    return events;
  endfunction

  // One clock edge with this cycle's inputs
  function automatic void model_step();
    bit access = apb_psel && apb_penable;
    bit write = access && apb_pwrite && mapped(apb_paddr);
    bit setup = apb_psel && !apb_penable;
    bit clear = write && apb_paddr == A_CNT_CTRL && apb_pwdata[1];
    logic [1:0] kept = m_err;
    logic [1:0] set = {l2p_proto_valid | l2u_proto_valid, l2m_err_valid};
    int index;

    // Latch of the high half, from the counts before the edge
    if (setup && !apb_pwrite && mapped(apb_paddr) && apb_paddr >= A_CNT_BASE && !apb_paddr[2]) begin
      index   = int'(apb_paddr - A_CNT_BASE) / 8;
      m_latch = 16'(m_count[index] >> 32);
    end

    // Counters take the events of the cycle before
    if (clear) begin
      foreach (m_count[n]) m_count[n] = 0;
      m_latch = '0;
    end else if (m_run) begin
      foreach (m_count[n]) m_count[n] += m_event_q[n];
    end
    m_event_q = event_inputs();

    // Writes end their access phase here
    if (write) begin
      case (apb_paddr)
        A_ENABLE:   {m_clkgate, m_grant} = apb_pwdata[1:0];
        A_POWER:    m_force = apb_pwdata[0];
        A_ERR_STAT: kept = m_err & ~apb_pwdata[1:0];
        A_IRQ_EN:   m_irq_en = apb_pwdata[1:0];
        A_CNT_CTRL: m_run = apb_pwdata[0];
        default:    ;
      endcase
    end

    // Set wins over clear, and the line is that of the first error
    if (set != 2'b00 && kept == 2'b00) begin
      m_err_line = l2m_err_valid ? l2m_err_line : l2p_proto_valid ? l2p_proto_line : l2u_proto_line;
    end
    m_err = kept | set;
  endfunction

  function automatic void check_outputs();
    if ({l2r_en_clkgate, l2r_en_grant} !== {m_clkgate, m_grant})
      fail($sformatf("enables %b%b, model %b%b", l2r_en_clkgate, l2r_en_grant, m_clkgate, m_grant));
    if (l2r_force_on !== m_force)
      fail($sformatf("l2r_force_on %b, model %b", l2r_force_on, m_force));
    if (l2_irq !== |(m_err & m_irq_en))
      fail($sformatf("l2_irq %b, ERR_STATUS %b IRQ_EN %b", l2_irq, m_err, m_irq_en));
  endfunction

  // --------------------------------------------------------------------------
  // APB master and environment
  // --------------------------------------------------------------------------

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    bit          fixed;        // expected value given by the test
    logic [31:0] expect_data;
  } transfer_t;

  transfer_t        queue_q       [$];
  transfer_t        current;
  bit               in_access;
  logic      [31:0] expect_rdata;
  bit               expect_slverr;

  function automatic void push(bit write, logic [11:0] addr, logic [31:0] data);
    transfer_t transfer;
    transfer.write = write;
    transfer.addr  = addr;
    transfer.data  = data;
    transfer.fixed = 0;
    queue_q.push_back(transfer);
  endfunction

  function automatic void push_expect(logic [11:0] addr, logic [31:0] expect_data);
    transfer_t transfer;
    transfer.write       = 0;
    transfer.addr        = addr;
    transfer.data        = 32'(0);
    transfer.fixed       = 1;
    transfer.expect_data = expect_data;
    queue_q.push_back(transfer);
  endfunction

  task automatic drain();
    while (queue_q.size() != 0 || in_access) @(posedge clk);
  endtask

  function automatic void drive_side();
    bit busy = ($urandom % 100) < event_pct;
    {l2p_ev_hit, l2m_ev_miss, l2c_ev_snoop, l2p_ev_snp_filter, l2p_ev_snp_to_lsu, l2p_ev_parked,
     l2p_ev_recall, l2p_ev_wb_in, l2m_ev_wb_out, l2p_ev_ent_grant,
     l2p_ev_ent_refuse} = busy ? 11'($urandom) : 11'd0;
    l2u_compack_valid = busy & $urandom;
    l2m_err_valid = ($urandom % 100) < error_pct;
    l2p_proto_valid = ($urandom % 100) < error_pct;
    l2u_proto_valid = ($urandom % 100) < error_pct;
    l2m_err_txn = 4'($urandom);
    l2m_err_line = {6'($urandom), $urandom};
    l2p_proto_line = {6'($urandom), $urandom};
    l2u_proto_line = {6'($urandom), $urandom};
    {l2d_group_gated, l2k_clk_gated} = 5'($urandom);
    if (inject_fill_error) begin
      l2m_err_valid     = 1'b1;
      l2m_err_line      = inject_line;
      inject_fill_error = 0;
    end
  endfunction

  // Every cycle the outputs are checked, the inputs driven and the model stepped
  always @(negedge clk) begin
    if (!rst_n) begin
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      in_access   = 0;
    end else begin
      check_outputs();

      // Access phase of the transfer set up in the cycle before
      if (in_access) begin
        if (apb_pready !== 1'b1) fail("PREADY low in an access phase");
        if (apb_pslverr !== expect_slverr)
          fail($sformatf("%h PSLVERR %b, expected %b", current.addr, apb_pslverr, expect_slverr));
        if (apb_prdata !== expect_rdata)
          fail($sformatf("%h read %h, expected %h", current.addr, apb_prdata, expect_rdata));
        checks++;
        last_access = cycle;
      end

      // Next phase on the bus
      drive_side();
      if (in_access) begin
        apb_penable = 1'b1;
        in_access   = 0;
      end else if (queue_q.size() != 0 && ($urandom % 100) >= idle_pct) begin
        current       = queue_q.pop_front();
        apb_psel      = 1'b1;
        apb_penable   = 1'b0;
        apb_pwrite    = current.write;
        apb_paddr     = current.addr;
        apb_pwdata    = current.data;
        in_access     = 1;
        expect_slverr = !mapped(current.addr);
        expect_rdata  = current.write ? 32'd0 : read_value(current.addr);
        if (current.fixed && expect_rdata !== current.expect_data) begin
          fail($sformatf(
               "model reads %h at %h, the test expects %h",
               expect_rdata,
               current.addr,
               current.expect_data
               ));
          expect_rdata = current.expect_data;
        end
      end else begin
        apb_psel    = 1'b0;
        apb_penable = 1'b0;
        apb_paddr   = 12'($urandom);
        apb_pwrite  = 1'($urandom);
        apb_pwdata  = $urandom;
      end

      model_step();
      if (cycle - last_access > WATCHDOG_CYCLES) $fatal(1, "watchdog: no APB transfer");
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic reset_cycles(int cycles);
    rst_n = 1'b0;
    model_reset();
    queue_q.delete();
    repeat (cycles) begin
      @(posedge clk);
      #0.1;
      if (apb_pready !== 1'b0 || l2_irq !== 1'b0) fail("PREADY or l2_irq high in reset");
    end
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
  endtask

  task automatic test_reset_values();
    push_expect(A_ID, ID_VALUE);
    push_expect(A_ENABLE, 32'h3);
    push_expect(A_POWER, 32'h0);
    push_expect(A_ERR_STAT, 32'h0);
    push_expect(A_ERR_ADDR_L, 32'h0);
    push_expect(A_ERR_ADDR_H, 32'h0);
    push_expect(A_IRQ_EN, 32'h0);
    push_expect(A_CNT_CTRL, 32'h1);
    for (int n = 0; n < EVENTS; n++) push_expect(A_CNT_BASE + 12'(8 * n + 4), 32'h0);
    drain();
  endtask

  task automatic test_access_types();
    logic [11:0] unmapped[6] = '{12'h024, 12'h0FC, 12'h160, 12'h102, 12'hFFC, 12'h011};

    // Unmapped, unaligned and read-only addresses
    foreach (unmapped[i]) begin
      push(0, unmapped[i], 0);
      push(1, unmapped[i], '1);
    end
    push(1, A_ID, 32'h0);
    push(1, A_POWER_STAT, 32'hFFFF_FFFF);
    push(1, A_ERR_ADDR_L, 32'hFFFF_FFFF);
    push(1, A_CNT_BASE, 32'hFFFF_FFFF);
    push_expect(A_ID, ID_VALUE);

    // Read-write fields and the bits beside them
    push(1, A_ENABLE, 32'hFFFF_FFFC);
    push_expect(A_ENABLE, 32'h0);
    push(1, A_ENABLE, 32'h1);
    push_expect(A_ENABLE, 32'h1);
    push(1, A_POWER, 32'hFFFF_FFFF);
    push_expect(A_POWER, 32'h1);
    push(1, A_IRQ_EN, 32'h3);
    push_expect(A_IRQ_EN, 32'h3);
    push(1, A_ENABLE, 32'h3);
    push(1, A_POWER, 32'h0);
    push(1, A_IRQ_EN, 32'h0);
    drain();
  endtask

  task automatic test_errors();
    error_pct = 0;
    push(1, A_IRQ_EN, 32'h1);
    drain();

    // One fill error, then errors that keep its line
    inject_line       = 38'h12_3456_789A;
    inject_fill_error = 1;
    repeat (2) @(posedge clk);
    push_expect(A_ERR_STAT, 32'h1);
    push_expect(A_ERR_ADDR_L, {26'h056_789A, 6'd0});
    push_expect(A_ERR_ADDR_H, 32'h48D);
    drain();
    error_pct = 30;
    repeat (20) @(posedge clk);
    error_pct = 0;
    push(1, A_ERR_STAT, 32'h3);
    push(1, A_IRQ_EN, 32'h2);
    push(0, A_ERR_STAT, 0);
    drain();

    // Errors in the cycles of ERR_STATUS writes
    error_pct = 40;
    repeat (30) begin
      push(1, A_ERR_STAT, 32'($urandom));
      push(0, A_ERR_ADDR_L, 0);
      push(0, A_ERR_STAT, 0);
    end
    drain();
    error_pct = 0;
    push(1, A_ERR_STAT, 32'h3);
    push_expect(A_ERR_STAT, 32'h0);
    drain();
  endtask

  task automatic test_counters();
    int index;
    event_pct = 70;
    repeat (50) @(posedge clk);
    for (int n = 0; n < EVENTS; n++) begin
      push(0, A_CNT_BASE + 12'(8 * n), 0);
      push(0, A_CNT_BASE + 12'(8 * n + 4), 0);
    end
    push(1, A_CNT_CTRL, 32'h0);
    repeat (4) push(0, A_CNT_BASE + 12'(8 * EV_CYCLES), 0);
    push(1, A_CNT_CTRL, 32'h3);
    push(0, A_CNT_BASE, 0);
    push(1, A_CNT_CTRL, 32'h2);
    push(0, A_CNT_BASE + 12'(8 * EV_CYCLES), 0);
    push(1, A_CNT_CTRL, 32'h1);
    drain();

    // Stopped counters loaded close to 2^32 carry into the high half
    push(1, A_CNT_CTRL, 32'h0);
    drain();
    repeat (2) @(posedge clk);
    #0.5;
    // The checker's step rule would see the load as a jump
    $assertoff(0, u_dut.u_grf_l2_regs_sva);
    for (int n = 0; n < EVENTS; n++) begin
      m_count[n] = 64'h0000_7FFF_FFFF_FFF0 - 64'($urandom % 32);
      u_dut.count_q[n*48+:48] = 48'(m_count[n]);
    end
    repeat (2) @(posedge clk);
    $asserton(0, u_dut.u_grf_l2_regs_sva);
    push(1, A_CNT_CTRL, 32'h1);
    drain();
    repeat (40) @(posedge clk);
    for (int n = 0; n < EVENTS; n++) begin
      index = int'($urandom % EVENTS);
      push(0, A_CNT_BASE + 12'(8 * index), 0);
      push(0, A_CNT_BASE + 12'(8 * index + 4), 0);
      push(0, A_CNT_BASE + 12'(8 * index + 4), 0);
    end
    drain();
    push(1, A_CNT_CTRL, 32'h3);
    drain();
    event_pct = 20;
  endtask

  function automatic logic [11:0] random_addr();
    case ($urandom % 10)
      0: return 12'($urandom);
      1, 2, 3: return 12'(4 * ($urandom % 9));
      default: return A_CNT_BASE + 12'(4 * ($urandom % (2 * EVENTS)));
    endcase
  endfunction

  task automatic test_random(int transfers);
    repeat (transfers) begin
      logic [11:0] addr = random_addr();
      bit write = ($urandom % 4) == 0;
      logic [31:0] data = $urandom;
      // Rare counter clears keep the counts growing
      if (write && addr == A_CNT_CTRL)
        data = {data[31:2], ($urandom % 8) == 0, ($urandom % 4) != 0};
      push(write, addr, data);
      if (($urandom % 50) == 0) idle_pct = int'($urandom % 60);
      if (($urandom % 80) == 0) event_pct = int'($urandom % 100);
      if (($urandom % 80) == 0) error_pct = int'($urandom % 8);
    end
    drain();
  endtask

  // Reset lands in the middle of an access, then a transfer in the first
  // cycle after it
  task automatic test_reset_in_traffic();
    event_pct = 50;
    error_pct = 5;
    idle_pct  = 10;
    for (int n = 0; n < 40; n++) push(n % 3 == 0, random_addr(), $urandom);
    repeat (37) @(posedge clk);
    #0.6;
    reset_cycles(3);
    idle_pct  = 0;
    error_pct = 0;
    test_reset_values();
    idle_pct = 20;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    event_pct         = 20;
    error_pct         = 0;
    idle_pct          = 0;
    inject_fill_error = 0;
    cycle             = 0;
    errors            = 0;
    checks            = 0;
    rst_n             = 1'b0;
    apb_psel          = 1'b0;
    apb_penable       = 1'b0;
    apb_pwrite        = 1'b0;
    apb_paddr         = '0;
    apb_pwdata        = '0;
    drive_side();

    // The first transfer has its setup phase in the first cycle after reset
    reset_cycles(4);
    test_reset_values();
    test_access_types();
    test_errors();
    test_counters();
    idle_pct = 25;
    test_random(RANDOM_TRANSFERS / 2);
    test_reset_in_traffic();
    test_random(RANDOM_TRANSFERS / 2);
    test_counters();

    $display("tb_grf_l2_regs: %0d transfers checked, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
