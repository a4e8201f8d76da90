// ============================================================================
// tb_grf_regs.sv : unit testbench for grf_regs
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_regs;

  localparam int WATCHDOG_CYCLES = 1000;
  localparam int EVENTS = 18;
  localparam int HISTORY = 8;
  localparam int EV_LOADS = 0;
  localparam int EV_STORES = 1;
  localparam int EV_WAY_READS = 2;
  localparam int EV_WAY_MISPRED = 3;
  localparam int EV_HITS = 4;
  localparam int EV_MISSES = 5;
  localparam int EV_MISS_CYCLES = 6;
  localparam int EV_STORES_DRAIN = 7;
  localparam int EV_SNOOPS = 8;
  localparam int EV_PARKED = 9;
  localparam int EV_PARK_WORST = 10;
  localparam int EV_SNP_SQUASH = 11;
  localparam int EV_RRB_FULL = 12;
  localparam int EV_MSHR_FULL = 13;
  localparam int EV_PF_ISSUED = 14;
  localparam int EV_PF_USED = 15;
  localparam int EV_CYCLES = 16;
  localparam int EV_MISS_MAX = 17;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_MODE = 12'h004;
  localparam logic [11:0] A_MODE_STAT = 12'h008;
  localparam logic [11:0] A_ENABLE = 12'h00C;
  localparam logic [11:0] A_POWER = 12'h010;
  localparam logic [11:0] A_POWER_STAT = 12'h014;
  localparam logic [11:0] A_ERR_STAT = 12'h018;
  localparam logic [11:0] A_ERR_ADDR_L = 12'h01C;
  localparam logic [11:0] A_ERR_ADDR_H = 12'h020;
  localparam logic [11:0] A_IRQ_EN = 12'h024;
  localparam logic [11:0] A_CNT_CTRL = 12'h028;
  localparam logic [11:0] A_CNT_BASE = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4752_4601;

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
  logic        lsu_irq;
  logic [ 1:0] regs_mode_active;
  logic        regs_mode_pending;
  logic        regs_en_prefetch;
  logic        regs_en_waypred;
  logic        regs_en_rrb;
  logic        regs_en_clkgate;
  logic        sb_empty;
  logic        rrb_empty;
  logic        sb_err_drop_valid;
  logic [37:0] sb_err_drop_line;
  logic        atom_err_dev_valid;
  logic [43:0] atom_err_dev_addr;
  logic        lq_clk_gated;
  logic        sq_pwr_gated;
  logic        sb_clk_gated;
  logic        rrb_clk_gated;
  logic        pf_clk_gated;
  logic [ 7:0] dp_bank_gated;
  logic        mshr_clk_gated;
  logic [ 1:0] lq_ev_load;
  logic        sq_ev_store;
  logic [ 1:0] dp_ev_way_read;
  logic [ 1:0] dp_ev_mispred;
  logic [ 1:0] dp_ev_hit;
  logic [ 2:0] mshr_ev_miss;
  logic [ 3:0] mshr_busy_count;
  logic        sb_ev_drain;
  logic        coh_ev_snoop;
  logic        dp_park_valid_m1;
  logic        coh_park_lat_valid;
  logic [ 7:0] coh_park_lat;
  logic        lq_ev_snp_squash;
  logic        sb_ev_rrb_full;
  logic        mshr_ev_full;
  logic        dp_pf_issued;
  logic        dp_pf_used_valid;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_regs u_dut (.*);

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------

  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'(rnd() % 100) < pct;
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------

  // Control registers, as after the last clock edge
  logic   [ 1:0] m_mode_req;
  logic   [ 1:0] m_mode_active;
  logic   [ 3:0] m_enable;
  bit            m_power;
  logic   [ 1:0] m_err;
  logic   [43:0] m_err_addr;
  logic   [ 1:0] m_irq_en;
  bit            m_run;

  // Counters: totals after each cycle's events, kept for a few cycles
  longint        m_count                                                     [ EVENTS];
  longint        m_hist                                                      [HISTORY] [EVENTS];
  int            m_clear_cycle;

  int            cycle;
  int            last_access;
  int            errors;
  int            scale;
  bit            env_started;

  // Knobs
  int            ev_pct;
  int            err_pct;
  bit            empty_random;
  bit            err_on_clear;  // errors in the cycle of an ERR_STATUS write

  // Read expected at the setup phase
  logic   [31:0] exp_rdata;
  bit            exp_slverr;
  bit            exp_counter;
  bit            exp_high;
  int            exp_index;
  longint        exp_low_bound;
  longint        exp_high_bound;
  int            stat_reads;
  int            stat_counter_reads;
  int            stat_mode_changes;
  int            stat_irq;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_reset();
    m_mode_req    = 2'd1;
    m_mode_active = 2'd1;
    m_enable      = 4'hF;
    m_power       = 0;
    m_err         = 2'b00;
    m_err_addr    = '0;
    m_irq_en      = 2'b00;
    m_run         = 1;
    foreach (m_count[n]) begin
      m_count[n] = 0;
      for (int h = 0; h < HISTORY; h++) m_hist[h][n] = 0;
    end
    m_clear_cycle = cycle;
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    if (addr <= A_CNT_CTRL) return 1;
    return addr >= A_CNT_BASE && addr < A_CNT_BASE + 12'(8 * EVENTS);
  endfunction

  // Value a read returns, from the registers before this cycle's edge
  function automatic logic [31:0] read_value(logic [11:0] addr);
    case (addr)
      A_ID: return ID_VALUE;
      A_MODE: return {30'd0, m_mode_req};
      A_MODE_STAT: return {27'd0, m_mode_req != m_mode_active, 2'b00, m_mode_active};
      A_ENABLE: return {28'd0, m_enable};
      A_POWER: return {31'd0, m_power};
      A_POWER_STAT:
      return {
        18'd0,
        mshr_clk_gated,
        dp_bank_gated,
        pf_clk_gated,
        rrb_clk_gated,
        sb_clk_gated,
        sq_pwr_gated,
        lq_clk_gated
      };
      A_ERR_STAT: return {30'd0, m_err};
      A_ERR_ADDR_L: return m_err_addr[31:0];
      A_ERR_ADDR_H: return {20'd0, m_err_addr[43:32]};
      A_IRQ_EN: return {30'd0, m_irq_en};
      A_CNT_CTRL: return {31'd0, m_run};
      default: return 32'd0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  task automatic drive();
    bit events = chance(ev_pct);
    lq_ev_load         = events ? 2'(range(0, 2)) : 2'd0;
    sq_ev_store        = events & chance(50);
    dp_ev_way_read     = events ? 2'(rnd()) : 2'd0;
    dp_ev_mispred      = events ? 2'(rnd()) : 2'd0;
    dp_ev_hit          = events ? 2'(rnd()) : 2'd0;
    mshr_ev_miss       = events ? 3'(range(0, 4)) : 3'd0;
    mshr_busy_count    = events ? 4'(range(0, 8)) : 4'd0;
    sb_ev_drain        = events & chance(50);
    coh_ev_snoop       = events & chance(30);
    dp_park_valid_m1   = events & chance(20);
    coh_park_lat_valid = events & chance(10);
    coh_park_lat       = 8'(rnd());
    lq_ev_snp_squash   = events & chance(10);
    sb_ev_rrb_full     = events & chance(20);
    mshr_ev_full       = events & chance(20);
    dp_pf_issued       = events & chance(30);
    dp_pf_used_valid   = events & chance(30);

    sb_err_drop_valid  = chance(err_pct);
    sb_err_drop_line   = {rnd(), 6'(rnd())};
    atom_err_dev_valid = chance(err_pct);
    if (err_on_clear && apb_psel && apb_penable && apb_pwrite && apb_paddr == A_ERR_STAT) begin
      sb_err_drop_valid  = 1'(rnd());
      atom_err_dev_valid = 1'(rnd());
    end
    atom_err_dev_addr = {12'(rnd()), rnd()};

    {mshr_clk_gated, dp_bank_gated, pf_clk_gated, rrb_clk_gated, sb_clk_gated, sq_pwr_gated,
     lq_clk_gated} = 14'(rnd());
    if (empty_random) begin
      sb_empty  = chance(40);
      rrb_empty = chance(60);
    end
  endtask

  // Increments of this cycle's event inputs
  function automatic void event_increments(output longint inc[EVENTS]);
    inc[EV_LOADS]        = lq_ev_load;
    inc[EV_STORES]       = sq_ev_store;
    inc[EV_WAY_READS]    = dp_ev_way_read[0] + dp_ev_way_read[1];
    inc[EV_WAY_MISPRED]  = dp_ev_mispred[0] + dp_ev_mispred[1];
    inc[EV_HITS]         = dp_ev_hit[0] + dp_ev_hit[1];
    inc[EV_MISSES]       = mshr_ev_miss;
    inc[EV_MISS_CYCLES]  = mshr_busy_count;
    inc[EV_STORES_DRAIN] = sb_ev_drain;
    inc[EV_SNOOPS]       = coh_ev_snoop;
    inc[EV_PARKED]       = dp_park_valid_m1;
    inc[EV_PARK_WORST]   = coh_park_lat_valid ? longint'(coh_park_lat) : -1;
    inc[EV_SNP_SQUASH]   = lq_ev_snp_squash;
    inc[EV_RRB_FULL]     = sb_ev_rrb_full;
    inc[EV_MSHR_FULL]    = mshr_ev_full;
    inc[EV_PF_ISSUED]    = dp_pf_issued;
    inc[EV_PF_USED]      = dp_pf_used_valid;
    inc[EV_CYCLES]       = 1;
    inc[EV_MISS_MAX]     = mshr_busy_count;
  endfunction

  task automatic observe();
    bit setup = apb_psel && !apb_penable;
    bit access = apb_psel && apb_penable;
    bit write = access && apb_pwrite;
    logic [1:0] kept;
    longint inc[EVENTS];

    // Outputs follow the registers
    if (regs_mode_active !== m_mode_active || regs_mode_pending !== (m_mode_req != m_mode_active))
      fail($sformatf(
           "mode active %0d pending %b, model %0d pending %b",
           regs_mode_active,
           regs_mode_pending,
           m_mode_active,
           m_mode_req != m_mode_active
           ));
    if ({regs_en_clkgate, regs_en_rrb, regs_en_waypred, regs_en_prefetch} !==
        {m_enable[3] & !m_power, m_enable[2:0]})
      fail($sformatf(
           "enables %b%b%b%b, model ENABLE %h POWER %0d",
           regs_en_clkgate,
           regs_en_rrb,
           regs_en_waypred,
           regs_en_prefetch,
           m_enable,
           m_power
           ));
    if (lsu_irq !== |(m_err & m_irq_en))
      fail($sformatf("lsu_irq %b, ERR_STATUS %b IRQ_EN %b", lsu_irq, m_err, m_irq_en));
    if (lsu_irq === 1'b1) stat_irq++;
    if (access && apb_pready !== 1'b1) fail("PREADY low in an access phase");

    // Setup phase: the expected read
    if (setup) begin
      exp_slverr  = !mapped(apb_paddr);
      exp_counter = 0;
      exp_rdata   = 32'd0;
      if (!exp_slverr && !apb_pwrite) begin
        if (apb_paddr >= A_CNT_BASE) begin
          exp_counter    = 1;
          exp_index      = int'(apb_paddr - A_CNT_BASE) / 8;
          exp_high       = apb_paddr[2];
          exp_low_bound  = m_hist[(cycle+HISTORY-3)%HISTORY][exp_index];
          exp_high_bound = m_hist[(cycle+HISTORY-1)%HISTORY][exp_index];
          if (cycle - m_clear_cycle <= 3) exp_low_bound = 0;
        end else begin
          exp_rdata = read_value(apb_paddr);
        end
      end
    end

    // Mode change in a cycle with both queues empty
    if (m_mode_req != m_mode_active && sb_empty && rrb_empty) begin
      m_mode_active = m_mode_req;
      stat_mode_changes++;
    end

    // Writes at the end of the access phase
    kept = m_err;
    if (write) begin
      case (apb_paddr)
        A_MODE:     if (apb_pwdata[1:0] != 2'd3) m_mode_req = apb_pwdata[1:0];
        A_ENABLE:   m_enable = apb_pwdata[3:0];
        A_POWER:    m_power = apb_pwdata[0];
        A_ERR_STAT: kept = m_err & ~apb_pwdata[1:0];
        A_IRQ_EN:   m_irq_en = apb_pwdata[1:0];
        A_CNT_CTRL: begin
          m_run = apb_pwdata[0];
          if (apb_pwdata[1]) begin
            foreach (m_count[n]) m_count[n] = 0;
            m_clear_cycle = cycle;
          end
        end
        default:    ;
      endcase
    end

    // Errors: set wins over clear; the address is of the first after a clear
    if ((sb_err_drop_valid || atom_err_dev_valid) && kept == 2'b00)
      m_err_addr = sb_err_drop_valid ? {sb_err_drop_line, 6'd0} : atom_err_dev_addr;
    m_err = kept | {atom_err_dev_valid, sb_err_drop_valid};

    // Events count when counting is on at the end of their cycle
    event_increments(inc);
    if (m_run) begin
      foreach (m_count[n]) begin
        if (n == EV_PARK_WORST || n == EV_MISS_MAX) begin
          if (inc[n] > m_count[n]) m_count[n] = inc[n];
        end else begin
          m_count[n] += inc[n];
        end
      end
    end
    foreach (m_count[n]) m_hist[cycle%HISTORY][n] = m_count[n];
  endtask

  initial begin : env
    wait (env_started);
    forever begin
      @(negedge clk);
      drive();
      #1;
      if (rst_n) observe();
      if (apb_psel && apb_penable) last_access = cycle;
      if (cycle - last_access > WATCHDOG_CYCLES) begin
        $fatal(1, "cycle %0d: no APB transfer for %0d cycles", cycle, WATCHDOG_CYCLES);
      end
      cycle++;
    end
  end

  task automatic settle();
    @(posedge clk);
    #0.2;
  endtask

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                     output bit slverr, input bit idle_after = 1);
    bit expect_error;
    settle();
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    settle();
    apb_penable = 1'b1;
    #1.5;
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    stat_reads++;
    if (slverr !== exp_slverr)
      fail($sformatf("PSLVERR %b at %h, expected %b", slverr, addr, exp_slverr));
    if (!write) begin
      if (exp_counter) begin
        stat_counter_reads++;
        check_counter(rdata);
      end else if (rdata !== exp_rdata) begin
        fail($sformatf("read %h gave %h, expected %h", addr, rdata, exp_rdata));
      end
    end
    if (idle_after) begin
      settle();
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      apb_paddr   = 12'(rnd());
      apb_pwrite  = 1'(rnd());
      apb_pwdata  = rnd();
    end
  endtask

  // A low half checks against the counter's range; a high half completes the
  // value latched with the low half read just before
  logic   [31:0] last_low;
  int            last_low_index;
  longint        last_low_min;
  longint        last_low_max;

  function automatic void check_counter(logic [31:0] rdata);
    if (!exp_high) begin
      if (exp_low_bound[47:32] == exp_high_bound[47:32] &&
          (rdata < exp_low_bound[31:0] || rdata > exp_high_bound[31:0]))
        fail($sformatf(
             "counter %0d low %h outside %h..%h", exp_index, rdata, exp_low_bound, exp_high_bound));
      last_low       = rdata;
      last_low_index = exp_index;
      last_low_min   = exp_low_bound;
      last_low_max   = exp_high_bound;
    end else if (last_low_index == exp_index) begin
      longint value = {rdata[15:0], last_low};
      if (rdata[31:16] != 16'd0 || value < last_low_min || value > last_low_max)
        fail($sformatf(
             "counter %0d reads %h (high %h), expected %h..%h",
             exp_index,
             value,
             rdata,
             last_low_min,
             last_low_max
             ));
    end
  endfunction

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    apb(1'b1, addr, data, rdata, slverr);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb(1'b0, addr, 32'd0, data, slverr);
  endtask

  task automatic check_reg(logic [11:0] addr);
    logic [31:0] data;
    read_reg(addr, data);
  endtask

  task automatic read_counter(int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(A_CNT_BASE + 12'(8 * index), low);
    read_reg(A_CNT_BASE + 12'(8 * index + 4), high);
    value = {high[15:0], low};
  endtask

  // Counter preset through the hierarchy, so that the high half can be reached
  task automatic preset_counter(int index, longint value);
    @(negedge clk);
    #1.1;
    u_dut.u_cnt.count_q[index] = 48'(value);
    if (index == EV_PARK_WORST || index == EV_MISS_MAX) m_count[index] = value;
    else m_count[index] = value + preset_offset(index);
    for (int h = 0; h < HISTORY; h++) m_hist[h][index] = m_count[index];
    repeat (4) settle();
  endtask

  // The preset lands before two more cycles of increments reach the model's
  // total; with events quiet only CYCLES moves
  function automatic longint preset_offset(int index);
    return index == EV_CYCLES ? 2 : 0;
  endfunction

  task automatic do_reset();
    settle();
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    repeat (2) settle();
    model_reset();
    rst_n = 1'b1;
  endtask

  function automatic int times(int count);
    return count * scale;
  endfunction

  `include "tb_grf_regs_tests.svh"

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    rng_state = 64'hA076_1D64_78BD_642F ^ longint'(seed) * 64'h1000_0001;
    void'(rnd());
    errors = 0;
    cycle = 0;
    last_access = 0;
    ev_pct = 0;
    err_pct = 0;
    empty_random = 0;
    err_on_clear = 0;
    sb_empty = 1'b1;
    rrb_empty = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    rst_n = 1'b0;
    env_started = 1'b1;
    repeat (3) settle();
    model_reset();
    rst_n = 1'b1;
    settle();

    run_all_tests();

    $display("reads %0d (counters %0d), mode changes %0d, cycles with lsu_irq %0d", stat_reads,
             stat_counter_reads, stat_mode_changes, stat_irq);
    if (stat_mode_changes == 0 || stat_irq == 0)
      fail("a mode change or an interrupt never happened");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
