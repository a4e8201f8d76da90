// ============================================================================
// tb_l2_env.svh : APB master, clock loop, reset and waits
// ============================================================================

localparam int TB_L2_READY_LIMIT = 64;
localparam int TB_L2_WAIT_LIMIT = 50000;
localparam int TB_L2_ERROR_LIMIT = 50;

// ----------------------------------------------------------------------------
// APB master
// ----------------------------------------------------------------------------

class tb_l2_apb_access;
  bit        write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [31:0] rdata;
  bit        slverr;
  bit        done;
  longint    setup_cycle;
endclass

// One access at a time: setup phase in one cycle, access phase in the next,
// where the L2 has no wait states. An access waiting at reset starts in the
// first cycle after it.
class tb_l2_apb;

  virtual tb_grf_l2_if vif;
  tb_l2_board          board;
  tb_rand              rng;
  tb_l2_apb_access     waiting [$];
  tb_l2_apb_access     current;

  function new(virtual tb_grf_l2_if vif, tb_l2_board board, longint unsigned seed);
    this.vif   = vif;
    this.board = board;
    rng        = new(seed, 64'hA9B);
  endfunction

  function void reset_view();
    waiting.delete();
    current = null;
  endfunction

  function void drive_idle();
    vif.apb_psel    = 1'b0;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite  = 1'b0;
    vif.apb_paddr   = '0;
    vif.apb_pwdata  = '0;
  endfunction

  function void drive_garbage();
    vif.apb_psel    = rng.chance(1, 2);
    vif.apb_penable = rng.chance(1, 2);
    vif.apb_pwrite  = rng.chance(1, 2);
    vif.apb_paddr   = 12'(rng.below(12) * 4);
    vif.apb_pwdata  = 32'(rng.next());
  endfunction

  function tb_l2_apb_access push(bit write, bit [11:0] addr, bit [31:0] wdata);
    tb_l2_apb_access access;
    access       = new();
    access.write = write;
    access.addr  = addr;
    access.wdata = wdata;
    waiting.push_back(access);
    return access;
  endfunction

  function void step();
    if (current != null && !current.done) begin
      vif.apb_penable = 1'b1;
      if (vif.apb_pready !== 1'b1) board.fail("apb", $sformatf("PREADY low in the access phase of %h", current.addr));
      current.rdata  = vif.apb_prdata;
      current.slverr = vif.apb_pslverr;
      current.done   = 1'b1;
      return;
    end
    current = null;
    drive_idle();
    if (waiting.size() == 0) return;
    current             = waiting.pop_front();
    current.setup_cycle = board.cycle;
    vif.apb_psel        = 1'b1;
    vif.apb_pwrite      = current.write;
    vif.apb_paddr       = current.addr;
    vif.apb_pwdata      = current.wdata;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------

class tb_l2_env;

  virtual tb_grf_l2_if vif;
  tb_l2_board          board;
  tb_l2_home           home;
  tb_l2_lsu            lsu;
  tb_l2_apb            apb;
  longint unsigned     seed;
  string               test;
  longint              max_cycles = 3_000_000;
  bit                  ready;
  bit                  garbage;
  longint              ready_cycle;
  longint              release_cycle;
  int                  resets;

  function new(virtual tb_grf_l2_if vif, longint unsigned seed);
    this.vif  = vif;
    this.seed = seed;
    board     = new();
    home      = new(vif, board, seed);
    lsu       = new(vif, board, seed);
    apb       = new(vif, board, seed);
    home.lsu  = lsu;
    lsu.home  = home;
  endfunction

  function void fail(string message);
    board.fail("tb", message);
  endfunction

  // --------------------------------------------------------------------------
  // Clock loop
  // --------------------------------------------------------------------------

  // Every model acts once a cycle, at the falling edge. The L2 counts as out
  // of reset from the first cycle in which apb_pready is high, and every
  // model may drive a transfer in that cycle.
  task clock_loop();
    forever begin
      @(negedge vif.clk);
      board.cycle++;
      if (!ready && vif.rst_n === 1'b1 && vif.apb_pready === 1'b1) begin
        ready       = 1'b1;
        ready_cycle = board.cycle;
        lsu.ready   = 1'b1;
        home.ready  = 1'b1;
        lsu.ready_cycle = board.cycle;
      end
      if (!ready) begin
        if (garbage) begin
          lsu.drive_garbage();
          home.drive_garbage();
          apb.drive_garbage();
        end else begin
          lsu.drive_idle();
          home.drive_idle();
          apb.drive_idle();
        end
        if (vif.rst_n === 1'b1 && board.cycle - release_cycle > TB_L2_READY_LIMIT) begin
          $fatal(1, "tb: apb_pready not high %0d cycles after reset", TB_L2_READY_LIMIT);
        end
        continue;
      end
      lsu.step();
      home.step();
      apb.step();
      if (board.cycle > max_cycles) $fatal(1, "tb: cycle limit %0d reached in test %s", max_cycles, test);
      if (board.errors >= TB_L2_ERROR_LIMIT) begin
        report();
        $fatal(1, "tb: %0d errors in test %s, stopped", board.errors, test);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // Reset is asserted just after a rising edge and released at a falling
  // edge. The models drop their view of the L2 at once, and with GARBAGE
  // every input toggles at random until the L2 is out of reset.
  task reset_l2(int hold, bit with_garbage = 1'b0);
    @(posedge vif.clk);
    #0.3;
    vif.rst_n = 1'b0;
    ready     = 1'b0;
    garbage   = with_garbage;
    lsu.reset_view();
    home.reset_view();
    apb.reset_view();
    board.clear_events();
    resets++;
    repeat (hold) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n     = 1'b1;
    release_cycle = board.cycle;
  endtask

  task wait_ready();
    while (!ready) @(posedge vif.clk);
  endtask

  // --------------------------------------------------------------------------
  // Waits
  // --------------------------------------------------------------------------

  task wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task wait_cycle(longint cycle);
    while (board.cycle < cycle) @(posedge vif.clk);
  endtask

  task wait_idle(string what, int limit = TB_L2_WAIT_LIMIT);
    longint start;
    start = board.cycle;
    while (!(lsu.idle() && home.idle() && apb.waiting.size() == 0 && (apb.current == null || apb.current.done))) begin
      @(posedge vif.clk);
      if (board.cycle - start > limit) begin
        fail($sformatf("%s: not idle after %0d cycles (LSU %0d, home %0d, %0d home transactions)", what, limit,
                       lsu.idle(), home.idle(), home.active.size()));
        report();
        $fatal(1, "tb: no progress in test %s", test);
      end
    end
    // Credits come back a few cycles after the last flit
    repeat (2 * (lsu.knobs.credit_max + home.knobs.credit_lat_max) + 4) @(posedge vif.clk);
  endtask

  // Waits for the LSU's read TXN to be acknowledged
  task wait_read(int txn, string what, int limit = TB_L2_WAIT_LIMIT);
    longint start;
    start = board.cycle;
    while (lsu.reads[txn].busy) begin
      @(posedge vif.clk);
      if (board.cycle - start > limit) begin
        fail($sformatf("%s: read txn %0d of line %h not done after %0d cycles", what, txn, lsu.reads[txn].line,
                       limit));
        return;
      end
    end
  endtask

  task wait_fill(int txn, string what, int limit = TB_L2_WAIT_LIMIT);
    longint start;
    start = board.cycle;
    while (!lsu.reads[txn].filled) begin
      @(posedge vif.clk);
      if (board.cycle - start > limit) begin
        fail($sformatf("%s: no fill for read txn %0d after %0d cycles", what, txn, limit));
        return;
      end
    end
  endtask

  task wait_entry_answer(string what, output bit granted);
    longint start;
    start = board.cycle;
    while (lsu.ent_pending) begin
      @(posedge vif.clk);
      if (board.cycle - start > TB_L2_WAIT_LIMIT) begin
        fail($sformatf("%s: no entry answer", what));
        granted = 1'b0;
        return;
      end
    end
    granted = lsu.ent_last_grant;
  endtask

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  task apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit slverr);
    tb_l2_apb_access access;
    access = apb.push(write, addr, wdata);
    while (!access.done) @(posedge vif.clk);
    rdata  = access.rdata;
    slverr = access.slverr;
    if (write && addr == GRF_L2_REG_ENABLE && !slverr) begin
      lsu.grant_enabled = wdata[GRF_L2_EN_GRANT];
      if (!wdata[GRF_L2_EN_GRANT]) lsu.grant_off_cycle = board.cycle;
    end
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] rdata, input bit expect_error = 1'b0);
    bit slverr;
    apb_access(1'b0, addr, '0, rdata, slverr);
    if (slverr != expect_error) fail($sformatf("read of %h gave PSLVERR %0d", addr, slverr));
  endtask

  task reg_write(bit [11:0] addr, bit [31:0] wdata, input bit expect_error = 1'b0);
    bit [31:0] rdata;
    bit        slverr;
    apb_access(1'b1, addr, wdata, rdata, slverr);
    if (slverr != expect_error) fail($sformatf("write of %h gave PSLVERR %0d", addr, slverr));
  endtask

  task reg_expect(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] rdata;
    reg_read(addr, rdata);
    if ((rdata & mask) != value) fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr,
                                                rdata, value, mask));
  endtask

  task read_counter(int index, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    reg_read(GRF_L2_REG_CNT_BASE + 12'(8 * index), low);
    reg_read(GRF_L2_REG_CNT_BASE + 12'(8 * index + 4), high);
    value = {high[15:0], low};
  endtask

  // The event counters against the events seen at the ports. Call only when
  // the L2 is idle. SNP_FILTER is the home snoops that never reached the LSU.
  task check_counters(string what);
    longint unsigned value;
    longint          expected;
    for (int n = 0; n < GRF_L2_EV_COUNT; n++) begin
      read_counter(n, value);
      case (n)
        GRF_L2_EV_CYCLES: begin
          if (value == 0 || value > board.cycle - ready_cycle + 64) begin
            fail($sformatf("%s: CYCLES reads %0d after %0d cycles", what, value, board.cycle - ready_cycle));
          end
          continue;
        end
        GRF_L2_EV_SNP_FILTER: expected = board.events[GRF_L2_EV_SNOOPS] - board.events[GRF_L2_EV_SNP_TO_LSU];
        default: expected = board.events[n];
      endcase
      if (value != expected) fail($sformatf("%s: counter %0d reads %0d, %0d seen at the ports", what, n, value,
                                            expected));
    end
  endtask

  // --------------------------------------------------------------------------
  // Report
  // --------------------------------------------------------------------------

  function void report();
    $display("tb: %0d cycles, %0d resets, %0d errors", board.cycle, resets, board.errors);
    $display("tb: LSU %0d fills (%0d hits), %0d snoops (%0d marked, %0d parked, %0d recalls), %0d WbAcks",
             lsu.fills_done, lsu.hits, lsu.snoops_taken, lsu.marked_taken, lsu.parked_taken, lsu.recalls_taken,
             lsu.writebacks_acked);
    $display("tb: LSU %0d entries granted, %0d refused, worst plain answer %0d cycles", lsu.ent_grants,
             lsu.ent_refusals, lsu.answer_worst);
    $display("tb: home %0d reads, %0d WriteBacks, %0d snoops, %0d error fills, %0d forwards checked",
             home.reads_taken, home.writebacks, home.snoops_sent, home.error_fills, home.forwards_checked);
    $display("tb: worst L2 CompAck wait %0d cycles with credits", home.compack_worst);
    foreach (board.covers[name]) $display("cover %s %0d", name, board.covers[name]);
  endfunction

endclass
