// ============================================================================
// tb_tests_fence.svh
// Fences between device and memory accesses
// ============================================================================

localparam int TB_FD_ITERS = 16;
localparam int TB_FD_WAIT = 4000;  // cycles a held device transfer waits for its event
localparam int TB_FD_LOOK = 600;  // cycles the observer of y is given while D is held

typedef enum int {
  TB_FD_R,  // device store, fence, load of y
  TB_FD_W,  // device store, fence, store to y
  TB_FD_I   // device load, fence, load of y
} tb_fd_kind_e;

typedef enum int {
  TB_FD_COLD,
  TB_FD_READ,
  TB_FD_SHARED,
  TB_FD_DIRTY
} tb_fd_warm_e;

class tb_tests_fence extends tb_tests_release;

  string                  fd_name;
  int                     fd_loc_y;
  int                     fd_loc_dev;
  bit              [43:0] fd_pa_y;
  tb_line_t               fd_line_y;
  longint unsigned        fd_old;
  longint unsigned        fd_new;
  int                     fd_observed;

  // Loads watched by core and pc through squashes and re-execution
  int                     fd_core     [2];
  int                     fd_pc       [2];
  tb_uop                  fd_uop      [2];
  longint                 fd_done     [2];
  longint unsigned        fd_value    [2];

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
  endfunction

  task run_rrb_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "fence_device_r": test_fence_device(TB_FD_R);
      "fence_device_w": test_fence_device(TB_FD_W);
      "fence_device_i": test_fence_device(TB_FD_I);
      default:          super.run_rrb_test(name, known);
    endcase
  endtask

  static function string warm_name(tb_fd_warm_e warm);
    case (warm)
      TB_FD_COLD:   return "y in no cache";
      TB_FD_READ:   return "y read by unit 0";
      TB_FD_SHARED: return "y read by both units";
      default:      return "y dirty in unit 0";
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Watching loads
  // --------------------------------------------------------------------------

  function void fd_watch(int slot, int core, int pc);
    fd_core[slot]  = core;
    fd_pc[slot]    = pc;
    fd_uop[slot]   = null;
    fd_done[slot]  = -1;
    fd_value[slot] = 0;
  endfunction

  // A retired load leaves the ROB, so its last uop is kept. A new uop at the
  // same pc is a re-execution, whose result replaces the old one.
  function void fd_sample();
    foreach (fd_pc[k]) begin
      tb_uop uop;
      if (fd_pc[k] == TB_NONE) continue;
      uop = uop_at(fd_core[k], fd_pc[k]);
      if (uop != null && uop != fd_uop[k]) begin
        fd_uop[k]  = uop;
        fd_done[k] = -1;
      end
      if (fd_uop[k] != null && fd_uop[k].done && fd_done[k] < 0) begin
        fd_done[k]  = cycle;
        fd_value[k] = fd_uop[k].value;
      end
    end
  endfunction

  // Port outputs are read after the rising edge has settled
  task fd_step(int count = 1);
    repeat (count) begin
      @(posedge vifs[0].clk);
      #0.2;
      fd_sample();
    end
  endtask

  // --------------------------------------------------------------------------
  // Waiting
  // --------------------------------------------------------------------------

  task fd_wait_offer(bit write, output longint at, output bit ok);
    longint start;
    start = cycle;
    ok    = 1'b1;
    while (!(write ? vifs[0].m_axi_awvalid : vifs[0].m_axi_arvalid)) begin
      fd_step();
      if (cycle - start > TB_FD_WAIT) begin
        fail($sformatf("%s: no AXI address within %0d cycles", fd_name, TB_FD_WAIT));
        ok = 1'b0;
        return;
      end
    end
    at = cycle;
  endtask

  task fd_wait_core(int core, string what, output bit ok);
    longint start;
    start = cycle;
    ok    = 1'b1;
    while (!cores[core].finished()) begin
      fd_step();
      check_hung();
      if (cycle - start > TB_FD_WAIT) begin
        fail($sformatf(
             "%s: unit %0d did not finish %s within %0d cycles", fd_name, core, what, TB_FD_WAIT));
        ok = 1'b0;
        return;
      end
    end
  endtask

  function bit fd_new_at_home();
    return home.mem.read(fd_pa_y, GRF_SIZE_D) == fd_new;
  endfunction

  // Unit 1's store of y is visible once the home's memory holds it. The line
  // is recalled until then, which also takes it out of every cache.
  task fd_wait_visible(output longint at, output bit ok);
    longint start;
    start = cycle;
    ok    = 1'b1;
    while (!fd_new_at_home()) begin
      if (cores[1].finished() && !line_busy(fd_line_y)) home.recall(fd_line_y, 1'b1);
      fd_step();
      if (cycle - start > TB_FD_WAIT) begin
        fail($sformatf(
             "%s: unit 1's store of y not at the home after %0d cycles, device access held",
             fd_name,
             TB_FD_WAIT
             ));
        ok = 1'b0;
        return;
      end
    end
    at = cycle;
  endtask

  // A device store is taken once both its address and data are, and a
  // device load once its address is.
  function longint fd_taken_at(bit write);
    if (!write) return axis[0].ar_taken;
    return (axis[0].aw_taken > axis[0].w_taken) ? axis[0].aw_taken : axis[0].w_taken;
  endfunction

  function bit fd_answered(bit write, longint offer_at);
    if (write) return fd_taken_at(1'b1) >= offer_at && !axis[0].b_pending;
    return fd_taken_at(1'b0) >= offer_at && !axis[0].r_pending;
  endfunction

  task fd_wait_taken(bit write, longint offer_at);
    longint start;
    bit     answered;
    start    = cycle;
    answered = fd_answered(write, offer_at);
    while (!answered) begin
      fd_step();
      answered = fd_answered(write, offer_at);
      if (cycle - start > TB_FD_WAIT) begin
        fail($sformatf(
             "%s: the held device access not answered within %0d cycles", fd_name, TB_FD_WAIT));
        return;
      end
    end
  endtask

  task fd_wait_all();
    while (!all_finished()) begin
      fd_step();
      check_hung();
    end
  endtask

  // --------------------------------------------------------------------------
  // One case
  // --------------------------------------------------------------------------

  // Fresh y, initially 0, and a device dword in the high window or in the
  // one below every cacheable page
  function void fd_place(int iteration, bit low);
    longint unsigned va;
    rrb_prog = new(fd_name, ncores);
    fd_loc_y = line_in_set($sformatf("Y%0d", iteration), rng.below(64));
    va       = low ? TB_LOW_DEVICE_VA_BASE + 64'h400 + 8 * iteration :
        TB_DEVICE_VA_BASE + 64'h3_0000 + 8 * iteration;
    fd_loc_dev = gen.add(rrb_prog, $sformatf("D%0d", iteration), GRF_SIZE_D, va);
    rrb_prog.locs[fd_loc_dev].device = 1'b1;
    place(rrb_prog);
    fd_pa_y   = dtlb.translate(rrb_prog.locs[fd_loc_y].va);
    fd_line_y = fd_pa_y[43:6];
  endfunction

  task fd_warm(tb_fd_warm_e warm);
    fd_old = 0;
    case (warm)
      TB_FD_READ: rrb_prog.code[0].push_back(gen.load(20, fd_loc_y, 1'b0));
      TB_FD_SHARED: begin
        rrb_prog.code[0].push_back(gen.load(20, fd_loc_y, 1'b0));
        rrb_prog.code[1].push_back(gen.load(20, fd_loc_y, 1'b0));
      end
      TB_FD_DIRTY: begin
        fd_old = gen.unique_value(rrb_prog.locs[fd_loc_y]);
        rrb_prog.code[0].push_back(gen.store(fd_loc_y, fd_old));
      end
      default: ;
    endcase
    if (warm != TB_FD_COLD) run_code({fd_name, " warm-up"});
    fd_new = gen.unique_value(rrb_prog.locs[fd_loc_y]);
  endtask

  // Timing of the core, the home and the device's write response
  function void fd_shuffle();
    foreach (cores[c]) begin
      cores[c].knobs.issue_delay_max = rng.range(0, 6);
      cores[c].knobs.issue_skip      = rng.range(0, 30);
    end
    home.knobs.lat_max      = rng.range(4, 30);
    axis[0].knobs.lat_max   = rng.range(0, 20);
    axis[0].knobs.ready_pct = 100;
  endfunction

  task fd_load_core(int core);
    cores[core].load(rrb_prog, core);
    rrb_prog.code[core].delete();
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  // Every iteration takes fresh lines. The fence is the narrow one of the
  // case or IORW,IORW, the device dword lies above or below every cacheable
  // page, and y starts in no cache, read, shared or dirty.
  task test_fence_device(tb_fd_kind_e kind);
    int    count;
    string prefix;
    if (ncores != 2) begin
      fail("fence tests run on two units");
      return;
    end
    if (!$value$plusargs("iters=%d", count)) count = TB_FD_ITERS;
    prefix = (kind == TB_FD_R) ? "fence_device_r" : (kind == TB_FD_W) ? "fence_device_w" :
        "fence_device_i";
    quiet_models();
    set_mode_all(mode);
    fd_observed = 0;
    fd_pc       = '{TB_NONE, TB_NONE};

    for (int i = 0; i < count; i++) begin
      bit                wide;
      bit                low;
      string             fence_text;
      string             place_text;
      tb_fd_warm_e       warm;
      bit          [3:0] pred;
      bit          [3:0] succ;
      wide = i % 2;
      low  = (i / 2) % 2;
      warm = tb_fd_warm_e'((i / 4) % 4);
      case (kind)
        TB_FD_R: {pred, succ} = {4'b0100, 4'b0010};
        TB_FD_W: {pred, succ} = {4'b0100, 4'b0001};
        default: {pred, succ} = {4'b1000, 4'b0010};
      endcase
      if (wide) {pred, succ} = 8'hFF;
      fence_text = {tb_fence_set(pred), ",", tb_fence_set(succ)};
      place_text = low ? "device low" : "device high";
      fd_name = $sformatf("%s %0d (fence %s, %s, %s)", prefix, i, fence_text, place_text,
                          warm_name(warm));
      fd_shuffle();
      fd_place(i, low);
      fd_warm(warm);
      if (kind == TB_FD_W) fd_round_w(pred, succ);
      else fd_round_read(kind, pred, succ);
      fd_pc = '{TB_NONE, TB_NONE};
      settle(fd_name);
    end

    if (kind == TB_FD_W && fd_observed == 0)
      fail($sformatf(
           "%s: unit 1 never read y while the device store was held, nothing checked", prefix));
  endtask

  // Unit 0: a device access, the fence, a load of y. The device holds the
  // access and first lets unit 1 store y, which must reach the home, so the
  // load must return the new value and complete after the device took the
  // access.
  task fd_round_read(tb_fd_kind_e kind, bit [3:0] pred, bit [3:0] succ);
    bit     write;
    bit     ok;
    bit     visible;
    longint offer_at;
    longint visible_at;
    longint taken_at;

    write = kind == TB_FD_R;
    if (write) axis[0].hold_writes = 1'b1;
    else axis[0].hold_reads = 1'b1;
    if (write) rrb_prog.code[0].push_back(gen.store(fd_loc_dev, rng.next()));
    else rrb_prog.code[0].push_back(gen.load(2, fd_loc_dev, 1'b0));
    rrb_prog.code[0].push_back(gen.fence(pred, succ));
    rrb_prog.code[0].push_back(gen.load(1, fd_loc_y, 1'b0));
    fd_watch(0, 0, 2);
    fd_load_core(0);

    fd_wait_offer(write, offer_at, ok);
    visible = 1'b0;
    if (ok) begin
      fd_step(rng.range(1, 40));
      rrb_prog.code[1].push_back(gen.store(fd_loc_y, fd_new));
      fd_load_core(1);
      fd_wait_visible(visible_at, visible);
    end
    axis[0].hold_writes = 1'b0;
    axis[0].hold_reads  = 1'b0;
    if (ok) fd_wait_taken(write, offer_at);
    fd_wait_all();
    if (!ok) return;

    taken_at = fd_taken_at(write);
    $display("tb: %s: device access offered at %0d, y = %h at the home at %0d, taken at %0d",
             fd_name, offer_at, fd_new, visible ? visible_at : -1, taken_at);
    $display("tb: %s: load of y done at %0d with %h", fd_name, fd_done[0], fd_value[0]);
    if (!visible) return;
    if (fd_done[0] < 0) begin
      fail($sformatf("%s: no completion of the load of y seen", fd_name));
    end else if (fd_value[0] != fd_new || fd_done[0] <= taken_at) begin
      fail($sformatf(
           "%s: load of y done at %0d with %h, device taken at %0d, y = %h at the home at %0d",
           fd_name,
           fd_done[0],
           fd_value[0],
           taken_at,
           fd_new,
           visible_at
           ));
    end
  endtask

  // Unit 0: a device store, the fence, a store to y. While the device holds
  // the device store, unit 1 loads y. A load that completes before the
  // device takes the store must return the old value. One that waits for
  // the store is not checked, and at least one iteration of the test must
  // read y early.
  task fd_round_w(bit [3:0] pred, bit [3:0] succ);
    bit     ok;
    longint offer_at;
    longint release_at;
    longint taken_at;
    longint start;

    axis[0].hold_writes = 1'b1;
    rrb_prog.code[0].push_back(gen.store(fd_loc_dev, rng.next()));
    rrb_prog.code[0].push_back(gen.fence(pred, succ));
    rrb_prog.code[0].push_back(gen.store(fd_loc_y, fd_new));
    fd_load_core(0);

    fd_wait_offer(1'b1, offer_at, ok);
    if (ok) fd_wait_core(0, "its program", ok);
    if (ok) begin
      fd_step(rng.range(10, 150));
      rrb_prog.code[1].push_back(gen.load(1, fd_loc_y, 1'b0));
      fd_watch(1, 1, 0);
      fd_load_core(1);
      start = cycle;
      while (fd_done[1] < 0 && cycle - start < TB_FD_LOOK) fd_step();
    end
    release_at          = cycle;
    axis[0].hold_writes = 1'b0;
    if (ok) fd_wait_taken(1'b1, offer_at);
    fd_wait_all();
    if (!ok) return;

    taken_at = fd_taken_at(1'b1);
    $display("tb: %s: device store offered at %0d, let go at %0d, taken at %0d", fd_name, offer_at,
             release_at, taken_at);
    $display("tb: %s: unit 1's load of y done at %0d with %h (old %h, new %h)", fd_name,
             fd_done[1], fd_value[1], fd_old, fd_new);
    if (fd_done[1] < 0) begin
      fail($sformatf("%s: no completion of unit 1's load of y seen", fd_name));
    end else if (fd_done[1] <= taken_at) begin
      fd_observed++;
      if (fd_value[1] != fd_old)
        fail($sformatf(
             "%s: unit 1 read y = %h at %0d, before the device took the older device store at %0d",
             fd_name,
             fd_value[1],
             fd_done[1],
             taken_at
             ));
    end
  endtask

endclass
