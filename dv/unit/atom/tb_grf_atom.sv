// ============================================================================
// tb_grf_atom.sv : unit testbench for grf_atom
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_atom;

  `include "tb_grf_atom_ref.svh"

  localparam int WATCHDOG_CYCLES = 2000;
  localparam int HOLD_CYCLES = 64;
  localparam int SQ_ENTRIES = 24;
  localparam int LQ_ENTRIES = 32;
  localparam int MSHRS = 8;
  localparam logic [1:0] MODE_RVWMO = 2'd0;
  localparam logic [1:0] MODE_TSO = 2'd1;
  localparam logic [1:0] MODE_TSO_RRB = 2'd2;
  localparam logic [1:0] ST_DONE = 2'd0;
  localparam logic [1:0] ST_MISSED = 2'd1;
  localparam logic [1:0] ST_RETRY = 2'd2;
  localparam logic [1:0] ST_FAULT = 2'd3;
  localparam logic [2:0] SOP_STORE = 3'd0;
  localparam logic [2:0] SOP_AMO = 3'd1;
  localparam logic [2:0] SOP_LR = 3'd2;
  localparam logic [2:0] SOP_SC = 3'd3;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // --------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;

  logic [ 1:0] regs_mode_active;
  logic        regs_mode_pending;
  logic        sq_atom_valid;
  logic [ 4:0] sq_atom_idx;
  logic [ 2:0] sq_atom_type;
  logic [ 3:0] sq_atom_amo_op;
  logic        sq_atom_aq;
  logic        sq_atom_rl;
  logic        sq_atom_device;
  logic [43:0] sq_atom_addr;
  logic [ 1:0] sq_atom_size;
  logic [63:0] sq_atom_data;
  logic [ 7:0] sq_atom_ssn;
  logic [ 7:0] sq_atom_rob;
  logic        atom_sq_ready;
  logic        atom_done_valid;
  logic [ 4:0] atom_done_idx;
  logic        atom_cpl_valid;
  logic [ 7:0] atom_cpl_rob;
  logic [ 1:0] atom_cpl_exc;
  logic [63:0] atom_cpl_data;
  logic        sq_cpl_atom_ready;
  logic [ 7:0] sb_ssn_oldest;
  logic        sb_ssn_any;
  logic        coh_resv_ok;
  logic        sb_line_busy;
  logic        sq_line_busy;
  logic [37:0] atom_line_q;
  logic        atom_mp_valid;
  logic [ 2:0] atom_mp_type;
  logic [ 3:0] atom_mp_amo_op;
  logic [43:0] atom_mp_addr;
  logic [ 1:0] atom_mp_size;
  logic [63:0] atom_mp_data;
  logic        atom_mp_oldest;
  logic [ 7:0] atom_mp_ssn;
  logic        dp_mp_ready;
  logic        dp_amo_old_valid;
  logic [63:0] dp_amo_old_data;
  logic [ 1:0] dp_amo_status;
  logic [ 2:0] dp_amo_mshr;
  logic        atom_amo_new_valid;
  logic [63:0] atom_amo_new_data;
  logic        atom_amo_new_write;
  logic        dp_fill_valid;
  logic [ 2:0] dp_fill_mshr;
  logic        mshr_err_valid;
  logic [ 2:0] mshr_err_idx;
  logic        mshr_free_valid;
  logic        dp_lost_valid;
  logic [37:0] dp_lost_line;
  logic        atom_resv_valid;
  logic [37:0] atom_resv_line;
  logic        atom_resv_hold;
  logic        lq_dev_valid;
  logic [ 4:0] lq_dev_idx;
  logic [43:0] lq_dev_addr;
  logic [ 1:0] lq_dev_size;
  logic        lq_dev_signed;
  logic [ 7:0] lq_dev_rob;
  logic [ 7:0] lq_dev_ptr;
  logic        atom_dev_ready;
  logic        atom_dev_done_valid;
  logic [ 4:0] atom_dev_done_idx;
  logic [ 1:0] atom_dev_done_exc;
  logic        atom_ld_data_valid;
  logic [ 7:0] atom_ld_data_rob;
  logic [ 4:0] atom_ld_data_idx;
  logic [63:0] atom_ld_data;
  logic        dp_atom_ld_ready;
  logic        atom_dev_st_open;
  logic        atom_err_dev_valid;
  logic [43:0] atom_err_dev_addr;
  logic [ 3:0] m_axi_awid;
  logic [43:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic [ 3:0] m_axi_awqos;
  logic        m_axi_awvalid;
  logic        m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  logic [ 3:0] m_axi_bid;
  logic [ 1:0] m_axi_bresp;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic [ 3:0] m_axi_arid;
  logic [43:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic        m_axi_arlock;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic [ 3:0] m_axi_arqos;
  logic        m_axi_arvalid;
  logic        m_axi_arready;
  logic [ 3:0] m_axi_rid;
  logic [63:0] m_axi_rdata;
  logic [ 1:0] m_axi_rresp;
  logic        m_axi_rlast;
  logic        m_axi_rvalid;
  logic        m_axi_rready;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_atom u_dut (.*);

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

  function automatic logic [63:0] rnd64();
    return {rnd(), rnd()};
  endfunction

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------

  int         scale;  // +scale=N lengthens every test loop
  logic [1:0] mode;
  bit         pending;
  int         mp_ready_pct;
  int         cpl_ready_pct;
  int         resv_ok_pct;
  int         ld_ready_pct;
  int         axi_ready_pct;
  int         axi_lat_max;
  int         axi_err_pct;
  int         sb_rate_pct;
  int         retry_pct;
  int         fill_err_pct;
  int         fill_lat_max;
  int         lost_pct;
  int         noise_pct;
  bit         x_idle;  // SQ offer fields unknown while nothing is offered
  int         force_retries;

  task automatic default_knobs();
    mode          = MODE_TSO;
    pending       = 1'b0;
    mp_ready_pct  = 70;
    cpl_ready_pct = 70;
    resv_ok_pct   = 85;
    ld_ready_pct  = 70;
    axi_ready_pct = 70;
    axi_lat_max   = 6;
    axi_err_pct   = 0;
    sb_rate_pct   = 30;
    retry_pct     = 0;
    fill_err_pct  = 0;
    fill_lat_max  = 20;
    lost_pct      = 0;
    noise_pct     = 0;
    x_idle        = 1'b0;
    force_retries = 0;
  endtask

  // --------------------------------------------------------------------------
  // Program model
  // --------------------------------------------------------------------------

  typedef enum int {
    K_PLAIN,
    K_AMO,
    K_LR,
    K_SC,
    K_DST,
    K_DLD
  } kind_t;

  typedef struct {
    kind_t       kind;
    int          ssn;
    int          ptr;
    logic [3:0]  amo_op;
    bit          aq;
    bit          rl;
    logic [43:0] addr;
    logic [1:0]  size;
    bit          sgn;
    logic [63:0] data;
    int          sq_cycles;
    int          sb_cycles;
    int          idx;
    logic [7:0]  rob;
    bit          queued;
    bit          taken;
    bit          done;
    bit          cpl;
    bit          complete;
    int          head_cycle;
    int          done_cycle;
    int          cpl_cycle;
    int          write_cycle;
    int          mp_fires;
    bit          exp_valid;
    logic [63:0] exp_rd;
    logic [1:0]  exp_exc;
    logic [63:0] exp_new;
    bit          exp_write;
    bit          resv_gone;
  } op_t;

  op_t ops[$];
  int head;  // next op to retire
  int next_ssn;
  int next_sq_idx;
  int next_lq_idx;
  int next_rob;
  int sq_fifo[$];  // committed store-type ops and the atomic at the head
  int sq_head_cycle;
  int sb_list[$];  // plain stores not yet written
  int cycle;
  int last_progress;
  int errors;
  int line_pool[$];

  logic [63:0] mem[logic [40:0]];  // cache contents
  logic [63:0] arch[logic [40:0]];  // program-order memory
  bit owned[logic [37:0]];
  int lost_block[logic [37:0]];  // no snoop of a line until its fill is used

  // Coverage of the outcomes the tests are meant to reach
  int stat_status[4];
  int stat_sc_ok;
  int stat_sc_fail;
  int stat_fill_error;
  int stat_dev_store;
  int stat_dev_load;
  int stat_axi_error;
  int stat_open_held;

  // Device stores taken and not yet answered, and the expected open flag
  int st_unanswered;
  bit st_open_exp;
  int stat_amo_op[9];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [63:0] mem_read(logic [40:0] dw);
    if (!mem.exists(dw)) begin
      mem[dw] = rnd64();
      if (!arch.exists(dw)) arch[dw] = mem[dw];
    end
    return mem[dw];
  endfunction

  function automatic logic [63:0] arch_read(logic [40:0] dw);
    if (!arch.exists(dw)) arch[dw] = mem_read(dw);
    return arch[dw];
  endfunction

  function automatic logic [37:0] line_of(logic [43:0] addr);
    return addr[43:6];
  endfunction

  function automatic bit is_atomic(kind_t kind);
    return kind == K_AMO || kind == K_LR || kind == K_SC;
  endfunction

  function automatic bit is_store_type(kind_t kind);
    return kind != K_DLD;
  endfunction

  function automatic void add_op(op_t op);
    if (is_store_type(op.kind)) begin
      op.ssn = next_ssn;
      next_ssn++;
    end
    op.ptr = next_ssn - 1;
    op.rob = 8'(next_rob);
    next_rob++;
    op.queued      = 0;
    op.taken       = 0;
    op.done        = 0;
    op.cpl         = 0;
    op.complete    = 0;
    op.mp_fires    = 0;
    op.exp_valid   = 0;
    op.resv_gone   = 0;
    op.done_cycle  = -1;
    op.cpl_cycle   = -1;
    op.write_cycle = -1;
    if (op.kind == K_DLD) begin
      op.idx = next_lq_idx;
      next_lq_idx = (next_lq_idx + 1) % LQ_ENTRIES;
    end else begin
      op.idx = next_sq_idx;
      next_sq_idx = (next_sq_idx + 1) % SQ_ENTRIES;
    end
    ops.push_back(op);
  endfunction

  function automatic op_t blank(kind_t kind, logic [43:0] addr, logic [1:0] size);
    op_t op;
    op.kind      = kind;
    op.addr      = addr;
    op.size      = size;
    op.amo_op    = AMO_ADD;
    op.aq        = 0;
    op.rl        = 0;
    op.sgn       = 0;
    op.data      = rnd64();
    op.sq_cycles = range(0, 3);
    op.sb_cycles = range(0, 10);
    return op;
  endfunction

  task automatic plain(logic [43:0] addr, logic [1:0] size, int sq_cycles = -1, int sb_cycles = -1);
    op_t op = blank(K_PLAIN, addr, size);
    if (sq_cycles >= 0) op.sq_cycles = sq_cycles;
    if (sb_cycles >= 0) op.sb_cycles = sb_cycles;
    add_op(op);
  endtask

  task automatic amo(logic [3:0] amo_op, logic [43:0] addr, logic [1:0] size, logic [63:0] data,
                     bit aq = 0, bit rl = 0);
    op_t op = blank(K_AMO, addr, size);
    op.amo_op = amo_op;
    op.data   = data;
    op.aq     = aq;
    op.rl     = rl;
    add_op(op);
  endtask

  task automatic lr(logic [43:0] addr, logic [1:0] size, bit aq = 0, bit rl = 0);
    op_t op = blank(K_LR, addr, size);
    op.aq = aq;
    op.rl = rl;
    add_op(op);
  endtask

  task automatic sc(logic [43:0] addr, logic [1:0] size, logic [63:0] data, bit aq = 0, bit rl = 0);
    op_t op = blank(K_SC, addr, size);
    op.data = data;
    op.aq   = aq;
    op.rl   = rl;
    add_op(op);
  endtask

  task automatic dev_store(logic [43:0] addr, logic [1:0] size, logic [63:0] data);
    op_t op = blank(K_DST, addr, size);
    op.data = data;
    add_op(op);
  endtask

  task automatic dev_load(logic [43:0] addr, logic [1:0] size, bit sgn);
    op_t op = blank(K_DLD, addr, size);
    op.sgn = sgn;
    add_op(op);
  endtask

  // --------------------------------------------------------------------------
  // Store sequence status
  // --------------------------------------------------------------------------

  // An op is incomplete from commit until written (plain), taken (device
  // store) or done (atomic)
  function automatic bit incomplete(int i);
    case (ops[i].kind)
      K_PLAIN: return !ops[i].complete;
      K_DST:   return !ops[i].taken;
      K_DLD:   return 0;
      default: return !ops[i].done;
    endcase
  endfunction

  function automatic int oldest_incomplete();
    int oldest = -1;
    foreach (sq_fifo[k]) begin
      if (incomplete(sq_fifo[k]) && (oldest < 0 || ops[sq_fifo[k]].ssn < oldest))
        oldest = ops[sq_fifo[k]].ssn;
    end
    foreach (sb_list[k]) begin
      if (oldest < 0 || ops[sb_list[k]].ssn < oldest) oldest = ops[sb_list[k]].ssn;
    end
    return oldest;
  endfunction

  function automatic bit line_pending(logic [37:0] line, bit in_sb);
    if (in_sb) begin
      foreach (sb_list[k]) if (line_of(ops[sb_list[k]].addr) == line) return 1;
    end else begin
      foreach (sq_fifo[k]) begin
        if (ops[sq_fifo[k]].kind == K_PLAIN && line_of(ops[sq_fifo[k]].addr) == line) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit strict_mode();
    return mode != MODE_RVWMO || pending;
  endfunction

  // --------------------------------------------------------------------------
  // Reservation model
  // --------------------------------------------------------------------------

  bit          resv_valid;
  logic [37:0] resv_line;
  int          resv_cycle;

  function automatic void resv_lost(logic [37:0] line);
    if (resv_valid && resv_line == line) resv_valid = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Maintenance pipe, fills and lost lines
  // --------------------------------------------------------------------------

  typedef struct {
    int op;
    int due;
  } pipe_t;

  typedef struct {
    int          due;
    logic [2:0]  mshr;
    logic [37:0] line;
    bit          error;
  } fill_t;

  pipe_t pipe_q[$];
  fill_t fill_q[$];
  int new_due;  // cycle in which atom_amo_new_valid must be high
  int new_op;
  bit lost_now;  // a lost line driven this cycle
  logic [37:0] lost_now_line;
  int lost_at_old;  // directed: lose this op's line in the cycle of its old value
  int lost_after;  // directed: lose this op's line once it has completed
  bit old_fill_error;  // the miss in m3 ends in a fill error
  int steal_state;  // directed: lose and refill an SC's line while it waits for the pipe
  int steal_cycle;

  // An MSHR index that no pending fill uses
  function automatic logic [2:0] free_mshr();
    logic [MSHRS-1:0] waited = '0;
    int start = range(0, MSHRS - 1);
    foreach (fill_q[k]) waited[fill_q[k].mshr] = 1'b1;
    for (int k = 0; k < MSHRS; k++) begin
      if (!waited[(start+k)%MSHRS]) return 3'((start + k) % MSHRS);
    end
    return 3'(start);
  endfunction

  function automatic void schedule_fill(logic [2:0] idx, logic [37:0] line, int delay, bit error);
    fill_t fill;
    fill.due   = cycle + delay;
    fill.mshr  = idx;
    fill.line  = line;
    fill.error = error;
    foreach (fill_q[k]) if (fill_q[k].due == fill.due) fill.due++;
    fill_q.push_back(fill);
  endfunction

  // --------------------------------------------------------------------------
  // AXI device
  // --------------------------------------------------------------------------

  int dev_order[$];  // device ops in the order the unit took them
  int dev_last;  // last device op taken
  int dev_cur;  // op of the access on the bus, or -1
  bit aw_seen;
  bit w_seen;
  int b_due;
  int r_due;
  logic [1:0] b_resp_q;
  logic [1:0] r_resp_q;
  logic [63:0] r_data_q;
  logic [43:0] err_exp[$];
  int ld_exp[$];  // loads whose data or error is due
  logic [63:0] ld_value[int];
  logic [1:0] ld_exc[int];
  int ld_data_seen;  // load whose data was given, waiting for done

  // --------------------------------------------------------------------------
  // Drive
  // --------------------------------------------------------------------------

  int atomic_offer;  // op offered on sq_atom, or -1
  int load_offer;  // op offered on lq_dev, or -1

  task automatic drive();
    int sq_head;
    lost_now = 0;

    regs_mode_active = mode;
    regs_mode_pending = pending;

    // SQ offer: the head entry, a device store or an atomic at the ROB head
    atomic_offer = -1;
    sq_atom_valid = 1'b0;
    if (sq_fifo.size() != 0) begin
      sq_head = sq_fifo[0];
      if (!ops[sq_head].taken && (ops[sq_head].kind == K_DST || (is_atomic(
              ops[sq_head].kind
          ) && head == sq_head)))
        atomic_offer = sq_head;
    end
    if (atomic_offer >= 0) begin
      op_t op = ops[atomic_offer];
      sq_atom_valid = 1'b1;
      sq_atom_idx   = 5'(op.idx);
      case (op.kind)
        K_AMO:   sq_atom_type = SOP_AMO;
        K_LR:    sq_atom_type = SOP_LR;
        K_SC:    sq_atom_type = SOP_SC;
        default: sq_atom_type = SOP_STORE;
      endcase
      sq_atom_amo_op = op.amo_op;
      sq_atom_aq     = op.aq;
      sq_atom_rl     = op.rl;
      sq_atom_device = op.kind == K_DST;
      sq_atom_addr   = op.addr;
      sq_atom_size   = op.size;
      sq_atom_data   = op.data;
      sq_atom_ssn    = 8'(op.ssn);
      sq_atom_rob    = op.rob;
    end else if (x_idle) begin
      sq_atom_idx    = 'x;
      sq_atom_type   = 'x;
      sq_atom_amo_op = 'x;
      sq_atom_aq     = 'x;
      sq_atom_rl     = 'x;
      sq_atom_device = 'x;
      sq_atom_addr   = 'x;
      sq_atom_size   = 'x;
      sq_atom_data   = 'x;
      sq_atom_ssn    = 'x;
      sq_atom_rob    = 'x;
    end else begin
      sq_atom_idx    = 5'(rnd());
      sq_atom_type   = 3'(rnd());
      sq_atom_amo_op = 4'(rnd());
      sq_atom_aq     = 1'(rnd());
      sq_atom_rl     = 1'(rnd());
      sq_atom_device = 1'(rnd());
      sq_atom_addr   = 44'(rnd64());
      sq_atom_size   = 2'(rnd());
      sq_atom_data   = rnd64();
      sq_atom_ssn    = 8'(rnd());
      sq_atom_rob    = 8'(rnd());
    end
    sq_cpl_atom_ready = chance(cpl_ready_pct);
    coh_resv_ok = chance(resv_ok_pct);

    // Store sequence status
    begin
      int oldest = oldest_incomplete();
      sb_ssn_any    = oldest >= 0;
      sb_ssn_oldest = oldest >= 0 ? 8'(oldest) : 8'(rnd());
    end
    sb_line_busy = line_pending(atom_line_q, 1);
    sq_line_busy = line_pending(atom_line_q, 0);

    // LQ offer: a device load at the program head
    load_offer   = -1;
    lq_dev_valid = 1'b0;
    if (head < ops.size() && ops[head].kind == K_DLD && !ops[head].taken) load_offer = head;
    if (load_offer >= 0) begin
      lq_dev_valid  = 1'b1;
      lq_dev_idx    = 5'(ops[load_offer].idx);
      lq_dev_addr   = ops[load_offer].addr;
      lq_dev_size   = ops[load_offer].size;
      lq_dev_signed = ops[load_offer].sgn;
      lq_dev_rob    = ops[load_offer].rob;
      lq_dev_ptr    = 8'(ops[load_offer].ptr);
    end else begin
      lq_dev_idx    = 5'(rnd());
      lq_dev_addr   = 44'(rnd64());
      lq_dev_size   = 2'(rnd());
      lq_dev_signed = 1'(rnd());
      lq_dev_rob    = 8'(rnd());
      lq_dev_ptr    = 8'(rnd());
    end
    dp_atom_ld_ready = chance(ld_ready_pct);

    // Maintenance pipe
    dp_mp_ready = chance(mp_ready_pct);
    if (steal_state != 0) drive_steal();
    dp_amo_old_valid = 1'b0;
    dp_amo_old_data = rnd64();
    dp_amo_status = 2'(rnd());
    dp_amo_mshr = 3'(rnd());
    if (pipe_q.size() != 0 && pipe_q[0].due == cycle) drive_old();

    // Fills, errors and noise
    dp_fill_valid  = 1'b0;
    dp_fill_mshr   = 3'(rnd());
    mshr_err_valid = 1'b0;
    mshr_err_idx   = 3'(rnd());
    foreach (fill_q[k]) begin
      if (fill_q[k].due == cycle) begin
        if (fill_q[k].error) begin
          mshr_err_valid = 1'b1;
          mshr_err_idx   = fill_q[k].mshr;
        end else begin
          dp_fill_valid = 1'b1;
          dp_fill_mshr  = fill_q[k].mshr;
        end
      end
    end
    if (!dp_fill_valid && chance(noise_pct)) begin
      dp_fill_valid = 1'b1;
      dp_fill_mshr  = free_mshr();
      if (!mshr_err_valid && chance(30)) begin
        mshr_err_valid = 1'b1;
        mshr_err_idx   = free_mshr();
      end
    end
    mshr_free_valid = chance(10);

    // Lost lines, never while an atomic is in the pipe
    dp_lost_valid = 1'b0;
    dp_lost_line = 38'(rnd64());
    if (pipe_q.size() == 0 && new_due < cycle && line_pool.size() != 0 && chance(lost_pct)) begin
      logic [37:0] line = 38'(line_pool[range(0, line_pool.size()-1)]);
      if (!lost_block.exists(line) || lost_block[line] < cycle) begin
        dp_lost_valid = 1'b1;
        dp_lost_line  = line;
      end
    end
    if (lost_after >= 0 && (ops[lost_after].cpl || steal_state == 2) && pipe_q.size() == 0 && new_due < cycle) begin
      dp_lost_valid = 1'b1;
      dp_lost_line  = line_of(ops[lost_after].addr);
      lost_after    = -1;
    end
    if (dp_amo_old_valid && lost_at_old >= 0 && pipe_q[0].op == lost_at_old) begin
      dp_lost_valid = 1'b1;
      dp_lost_line  = line_of(ops[lost_at_old].addr);
      lost_at_old   = -1;
    end

    drive_axi();
  endtask

  // Another request refills the line between the snoop and the SC, so only
  // the reservation tells that the SC must fail
  task automatic drive_steal();
    logic [37:0] line;
    if (head >= ops.size() || ops[head].kind != K_SC || atom_mp_valid !== 1'b1) return;
    line = line_of(ops[head].addr);
    dp_mp_ready = 1'b0;
    if (steal_state == 1) begin
      steal_state = 2;
      steal_cycle = cycle;
      lost_after  = head;
    end else if (steal_state == 2 && cycle == steal_cycle + 3) begin
      schedule_fill(free_mshr(), line, 0, 1'b0);
    end else if (steal_state == 2 && cycle >= steal_cycle + 6) begin
      steal_state = 0;
      dp_mp_ready = 1'b1;
    end
  endtask

  // Old value for the atomic in m3; the pipe decides hit or miss here
  task automatic drive_old();
    int i = pipe_q[0].op;
    logic [37:0] line = line_of(ops[i].addr);
    logic [40:0] dw = ops[i].addr[43:3];
    logic [2:0] offset = ops[i].addr[2:0];
    bit aligned = (ops[i].size == SZ_D && offset == 0) || (ops[i].size == SZ_W && offset[1:0] == 0);
    dp_amo_old_valid = 1'b1;
    dp_amo_old_data  = ref_load(mem_read(dw), offset, ops[i].size, 1'b1);
    if (!aligned) begin
      dp_amo_status = ST_FAULT;
    end else if (owned.exists(line) && owned[line] && force_retries == 0) begin
      dp_amo_status = ST_DONE;
    end else if (force_retries > 0 || chance(retry_pct)) begin
      dp_amo_status = ST_RETRY;
      if (force_retries > 0) force_retries--;
    end else begin
      dp_amo_status = ST_MISSED;
      dp_amo_mshr = free_mshr();
      old_fill_error = chance(fill_err_pct);
      if (ops[i].kind != K_SC)
        schedule_fill(dp_amo_mshr, line, range(0, fill_lat_max), old_fill_error);
    end
  endtask

  task automatic drive_axi();
    m_axi_awready = chance(axi_ready_pct);
    m_axi_wready  = chance(axi_ready_pct);
    m_axi_arready = chance(axi_ready_pct);
    m_axi_bid     = 4'd0;
    m_axi_rid     = 4'd0;
    m_axi_rlast   = 1'b1;
    m_axi_bvalid  = dev_cur >= 0 && b_due >= 0 && cycle >= b_due;
    m_axi_bresp   = m_axi_bvalid ? b_resp_q : 2'(rnd());
    m_axi_rvalid  = dev_cur >= 0 && r_due >= 0 && cycle >= r_due;
    m_axi_rresp   = m_axi_rvalid ? r_resp_q : 2'(rnd());
    m_axi_rdata   = m_axi_rvalid ? r_data_q : rnd64();
  endtask

  // --------------------------------------------------------------------------
  // Checks against the models, then model updates
  // --------------------------------------------------------------------------

  task automatic observe();
    check_dev_open();
    check_resv();
    sample_sq();
    sample_pipe();
    sample_completion();
    sample_device();
    advance_program();
    advance_stores();
    if (dp_lost_valid) begin
      owned[dp_lost_line] = 0;
      resv_lost(dp_lost_line);
      if (head < ops.size() && ops[head].kind == K_SC && ops[head].taken)
        ops[head].resv_gone |= !resv_valid;
    end
    if (dp_fill_valid) begin
      foreach (fill_q[k]) begin
        if (fill_q[k].due == cycle && !fill_q[k].error && fill_q[k].mshr == dp_fill_mshr) begin
          owned[fill_q[k].line] = 1;
          lost_block[fill_q[k].line] = cycle + 24;
        end
      end
    end
    for (int k = fill_q.size() - 1; k >= 0; k--) if (fill_q[k].due <= cycle) fill_q.delete(k);
  endtask

  function automatic bit sc_in_flight();
    return head < ops.size() && ops[head].kind == K_SC && ops[head].taken && !ops[head].cpl;
  endfunction

  // An SC may drop the reservation when it decides, which the model only
  // learns at its completion, so the compare pauses while an SC is in flight.
  task automatic check_resv();
    if (sc_in_flight()) begin
      if (atom_resv_valid === 1'b1 && !resv_valid) fail("reservation valid with none in the model");
    end else if (atom_resv_valid !== resv_valid) begin
      fail($sformatf("reservation valid %b, model %b", atom_resv_valid, resv_valid));
    end else if (resv_valid && atom_resv_line !== resv_line) begin
      fail($sformatf("reservation line %h, model %h", atom_resv_line, resv_line));
    end
    if (atom_resv_hold === 1'b1 && (!resv_valid || cycle - resv_cycle > HOLD_CYCLES)) begin
      fail($sformatf("snoop hold %0d cycles after the LR", cycle - resv_cycle));
    end
    if (resv_valid && cycle == resv_cycle + 1 && atom_resv_hold !== 1'b1) begin
      fail("snoop hold not raised after the LR");
    end
  endtask

  task automatic sample_sq();
    int i;
    if ((sq_atom_valid || lq_dev_valid) && $isunknown({atom_sq_ready, atom_dev_ready})) begin
      fail("ready unknown beside an offer");
    end
    if (sq_atom_valid && atom_sq_ready === 1'b1) begin
      i = atomic_offer;
      if (ops[i].kind == K_DST && oldest_incomplete() != ops[i].ssn) begin
        fail($sformatf("device store %0d taken with SSN %0d incomplete", i, oldest_incomplete()));
      end
      ops[i].taken = 1;
      if (ops[i].kind == K_DST) begin
        take_device(i);
      end else if (ops[i].kind == K_SC) begin
        ops[i].resv_gone = !(resv_valid && resv_line == line_of(ops[i].addr));
      end
    end
    if (atom_done_valid === 1'b1) begin
      if (sq_fifo.size() == 0) begin
        fail("done with an empty SQ");
      end else begin
        i = sq_fifo[0];
        if (!ops[i].taken || ops[i].done || atom_done_idx !== 5'(ops[i].idx)) begin
          fail($sformatf(
               "done for SQ entry %0d, head is op %0d entry %0d taken %0d done %0d",
               atom_done_idx,
               i,
               ops[i].idx,
               ops[i].taken,
               ops[i].done
               ));
        end
        if (is_atomic(ops[i].kind) && !ops[i].exp_valid && ops[i].kind != K_SC) begin
          fail($sformatf("atomic %0d done before it was performed", i));
        end
        ops[i].done = 1;
        ops[i].done_cycle = cycle;
        last_progress = cycle;
      end
    end
  endtask

  task automatic sample_pipe();
    int i;

    // New value, exactly one cycle after the old value
    if (atom_amo_new_valid === 1'b1 && new_due != cycle)
      fail("new value without an old value one cycle before");
    if (new_due == cycle) begin
      i = new_op;
      if (atom_amo_new_valid !== 1'b1) begin
        fail("no new value one cycle after the old value");
      end else if (atom_amo_new_write !== ops[i].exp_write) begin
        fail($sformatf("op %0d write %b, expected %b", i, atom_amo_new_write, ops[i].exp_write));
      end else if (ops[i].exp_write) begin
        logic [63:0] expect_value = ops[i].exp_new;
        logic [63:0] got = atom_amo_new_data;
        if (ops[i].size == SZ_W) begin
          expect_value = {32'd0, expect_value[31:0]};
          got = {32'd0, got[31:0]};
        end
        if (got !== expect_value) begin
          fail($sformatf("op %0d new value %h, expected %h", i, atom_amo_new_data, ops[i].exp_new));
        end
        mem[ops[i].addr[43:3]] = ref_merge(mem_read(ops[i].addr[43:3]), ops[i].addr[2:0],
                                           ops[i].size, atom_amo_new_data);
      end
    end

    // Request
    if (atom_mp_valid === 1'b1 && dp_mp_ready) begin
      i = head;
      if (i >= ops.size() || !is_atomic(ops[i].kind) || !ops[i].taken || pipe_q.size() != 0) begin
        fail("maintenance pipe request with no atomic waiting");
      end else begin
        check_order(i);
        if (atom_mp_addr !== ops[i].addr || atom_mp_size !== ops[i].size || atom_mp_ssn !== 8'(ops[i].ssn))
          fail($sformatf(
               "op %0d sent as %h size %0d ssn %0d", i, atom_mp_addr, atom_mp_size, atom_mp_ssn));
        if (atom_mp_oldest === 1'b1 && oldest_incomplete() != ops[i].ssn)
          fail($sformatf(
               "op %0d claims the kept MSHR while SSN %0d is incomplete", i, oldest_incomplete()));
        ops[i].mp_fires++;
        begin
          pipe_t entry;
          entry.op  = i;
          entry.due = cycle + 3;
          pipe_q.push_back(entry);
        end
      end
    end

    // Old value
    if (dp_amo_old_valid) begin
      i = pipe_q[0].op;
      void'(pipe_q.pop_front());
      new_due = cycle + 1;
      new_op  = i;
      result(i);
    end
  endtask

  // Ordering rules for an atomic entering the maintenance pipe
  function automatic void check_order(int i);
    logic [37:0] line = line_of(ops[i].addr);
    int oldest = oldest_incomplete();
    if (line_pending(line, 1) || line_pending(line, 0)) begin
      fail($sformatf("op %0d sent while an older store to line %h is pending", i, line));
    end
    if ((strict_mode() || ops[i].rl) && oldest != ops[i].ssn) begin
      fail($sformatf(
           "op %0d sent while SSN %0d is incomplete (mode %0d, rl %0d)", i, oldest, mode, ops[i].rl
           ));
    end
  endfunction

  // Expected result of an atomic from its old value and program-order memory
  task automatic result(int i);
    logic [37:0] line = line_of(ops[i].addr);
    logic [40:0] dw = ops[i].addr[43:3];
    logic [63:0] arch_value = ref_load(arch_read(dw), ops[i].addr[2:0], ops[i].size, 1'b1);
    bit same_cycle_lost = dp_lost_valid && dp_lost_line == line;
    ops[i].exp_write = 0;
    ops[i].exp_exc   = EXC_NONE;
    stat_status[dp_amo_status]++;
    if (dp_amo_status == ST_DONE && ops[i].kind == K_AMO) stat_amo_op[ops[i].amo_op]++;
    case (dp_amo_status)
      ST_DONE: begin
        case (ops[i].kind)
          K_AMO: begin
            ops[i].exp_valid = 1;
            ops[i].exp_rd    = arch_value;
            ops[i].exp_new   = ref_amo(ops[i].amo_op, ops[i].size == SZ_W, arch_value, ops[i].data);
            ops[i].exp_write = 1;
          end
          K_LR: begin
            ops[i].exp_valid = 1;
            ops[i].exp_rd    = arch_value;
            // An LR to the line already reserved keeps the hold that runs
            if (!same_cycle_lost) begin
              if (!(resv_valid && resv_line == line)) resv_cycle = cycle;
              resv_valid = 1;
              resv_line  = line;
            end else begin
              resv_valid = 0;
            end
          end
          default: begin
            bit ok = resv_valid && resv_line == line && !same_cycle_lost;
            ops[i].exp_valid = 1;
            ops[i].exp_rd    = ok ? 64'd0 : 64'd1;
            ops[i].exp_new   = ops[i].data;
            ops[i].exp_write = ok;
            resv_valid = 0;
          end
        endcase
      end
      ST_FAULT: begin
        ops[i].exp_valid = 1;
        ops[i].exp_exc   = EXC_MISALIGN;
        if (ops[i].kind == K_SC) resv_valid = 0;
      end
      ST_RETRY: begin
        if (ops[i].kind == K_SC) begin
          ops[i].exp_valid = 1;
          ops[i].exp_rd    = 64'd1;
          resv_valid = 0;
        end
      end
      default: begin
        if (ops[i].kind == K_SC) begin
          ops[i].exp_valid = 1;
          ops[i].exp_rd    = 64'd1;
          resv_valid = 0;
        end else begin
          if (old_fill_error) begin
            stat_fill_error++;
            ops[i].exp_valid = 1;
            ops[i].exp_exc   = EXC_ACCESS;
          end
        end
      end
    endcase
  endtask

  task automatic sample_completion();
    int i;
    if (atom_cpl_valid === 1'b1 && sq_cpl_atom_ready) begin
      i = head;
      if (i >= ops.size() || !is_atomic(ops[i].kind) || !ops[i].taken || ops[i].cpl) begin
        fail("completion with no atomic waiting");
        return;
      end
      if (!ops[i].exp_valid) begin
        // Only an SC without its reservation may finish outside the pipe
        if (ops[i].kind != K_SC || ops[i].mp_fires != 0) begin
          fail($sformatf("op %0d completed without a result", i));
        end else if (!ops[i].resv_gone) begin
          fail($sformatf("SC %0d failed at once with its reservation held", i));
        end
        ops[i].exp_valid = 1;
        ops[i].exp_rd    = 64'd1;
        ops[i].exp_exc   = EXC_NONE;
        resv_valid = 0;
      end
      if (atom_cpl_rob !== ops[i].rob || atom_cpl_exc !== ops[i].exp_exc) begin
        fail($sformatf(
             "op %0d completion rob %h exc %0d, expected rob %h exc %0d",
             i,
             atom_cpl_rob,
             atom_cpl_exc,
             ops[i].rob,
             ops[i].exp_exc
             ));
      end else if (ops[i].exp_exc == EXC_NONE && atom_cpl_data !== ops[i].exp_rd) begin
        fail($sformatf(
             "op %0d (%s %0d) rd %h, expected %h",
             i,
             ops[i].kind.name(),
             ops[i].amo_op,
             atom_cpl_data,
             ops[i].exp_rd
             ));
      end
      if (ops[i].exp_exc == EXC_NONE && (ops[i].exp_write)) begin
        logic [40:0] dw = ops[i].addr[43:3];
        arch[dw] = ref_merge(arch_read(dw), ops[i].addr[2:0], ops[i].size, ops[i].exp_new);
      end
      if (ops[i].kind == K_SC) begin
        if (ops[i].exp_rd == 0) stat_sc_ok++;
        else stat_sc_fail++;
      end
      ops[i].cpl = 1;
      ops[i].cpl_cycle = cycle;
      last_progress = cycle;
    end
  endtask

  task automatic sample_device();
    int i;

    // Device load taken
    if (lq_dev_valid && atom_dev_ready === 1'b1) begin
      i = load_offer;
      ops[i].taken = 1;
      begin
        int oldest = oldest_incomplete();
        if (oldest >= 0 && oldest <= ops[i].ptr)
          fail($sformatf("device load %0d taken with older SSN %0d incomplete", i, oldest));
      end
      take_device(i);
    end

    // AXI requests
    if (m_axi_awvalid === 1'b1 && m_axi_awready) axi_start(1'b1, 1'b0);
    if (m_axi_wvalid === 1'b1 && m_axi_wready) axi_start(1'b0, 1'b1);
    if (m_axi_arvalid === 1'b1 && m_axi_arready) axi_read();

    // Responses
    if (m_axi_bvalid && m_axi_bready === 1'b1) begin
      stat_dev_store++;
      if (b_resp_q[1]) stat_axi_error++;
      if (b_resp_q[1]) err_exp.push_back(ops[dev_cur].addr);
      void'(dev_order.pop_front());
      dev_cur = -1;
      b_due = -1;
      last_progress = cycle;
    end
    if (m_axi_rvalid && m_axi_rready === 1'b1) begin
      i = dev_cur;
      stat_dev_load++;
      if (r_resp_q[1]) stat_axi_error++;
      ld_exp.push_back(i);
      ld_exc[i]   = r_resp_q[1] ? EXC_ACCESS : EXC_NONE;
      ld_value[i] = ref_load(r_data_q, ops[i].addr[2:0], ops[i].size, ops[i].sgn);
      void'(dev_order.pop_front());
      dev_cur = -1;
      r_due = -1;
      last_progress = cycle;
    end

    // Load data and done
    if (atom_ld_data_valid === 1'b1 && dp_atom_ld_ready) begin
      if (ld_exp.size() == 0 || ld_data_seen >= 0) begin
        fail("device load data not expected");
      end else begin
        i = ld_exp[0];
        if (ld_exc[i] != EXC_NONE)
          fail($sformatf("data given for device load %0d answered with an error", i));
        if (atom_ld_data !== ld_value[i] || atom_ld_data_rob !== ops[i].rob || atom_ld_data_idx !== 5'(ops[i].idx))
          fail($sformatf(
               "device load %0d data %h rob %h idx %0d, expected %h rob %h idx %0d",
               i,
               atom_ld_data,
               atom_ld_data_rob,
               atom_ld_data_idx,
               ld_value[i],
               ops[i].rob,
               ops[i].idx
               ));
        ld_data_seen = i;
      end
    end
    if (atom_dev_done_valid === 1'b1) begin
      if (ld_exp.size() == 0) begin
        fail("device load done not expected");
      end else begin
        i = ld_exp.pop_front();
        if (atom_dev_done_idx !== 5'(ops[i].idx) || atom_dev_done_exc !== ld_exc[i])
          fail($sformatf(
               "device load %0d done idx %0d exc %0d, expected idx %0d exc %0d",
               i,
               atom_dev_done_idx,
               atom_dev_done_exc,
               ops[i].idx,
               ld_exc[i]
               ));
        if (ld_exc[i] == EXC_NONE && ld_data_seen != i)
          fail($sformatf("device load %0d done before its data", i));
        ld_data_seen = -1;
        ops[i].done = 1;
        ops[i].cpl = 1;
        last_progress = cycle;
      end
    end

    // Device store errors
    if (atom_err_dev_valid === 1'b1) begin
      if (err_exp.size() == 0)
        fail($sformatf("device store error %h not expected", atom_err_dev_addr));
      else begin
        logic [43:0] addr = err_exp.pop_front();
        if (atom_err_dev_addr !== addr)
          fail($sformatf("device store error at %h, expected %h", atom_err_dev_addr, addr));
      end
    end
  endtask

  // The open flag covers every device store from its take to its write
  // response, and falls only in a cycle after one with the reservation
  task automatic check_dev_open();
    bit take = sq_atom_valid === 1'b1 && sq_atom_device === 1'b1 && atom_sq_ready === 1'b1;
    bit answer = m_axi_bvalid && m_axi_bready === 1'b1;
    if (atom_dev_st_open !== st_open_exp)
      fail($sformatf(
           "device store open flag %b, expected %b (%0d stores unanswered)",
           atom_dev_st_open,
           st_open_exp,
           st_unanswered
           ));
    if (st_open_exp && st_unanswered == 0) stat_open_held++;
    st_unanswered = st_unanswered + int'(take) - int'(answer);
    st_open_exp   = st_unanswered != 0 || (st_open_exp && !coh_resv_ok);
  endtask

  function automatic void take_device(int i);
    if (i < dev_last) fail($sformatf("device op %0d taken after the younger op %0d", i, dev_last));
    dev_last = i;
    dev_order.push_back(i);
  endfunction

  function automatic void axi_start(bit aw, bit w);
    int i;
    if (dev_order.size() == 0) begin
      fail("AXI write with no device op taken");
      return;
    end
    i = dev_order[0];
    if (dev_cur >= 0 && dev_cur != i) fail("second AXI access while one is outstanding");
    dev_cur = i;
    if (ops[i].kind != K_DST) begin
      fail($sformatf("AXI write, oldest device op %0d is a load", i));
      return;
    end
    if (aw) begin
      if (aw_seen) fail("second AW for one store");
      aw_seen = 1;
      if (m_axi_awaddr !== ops[i].addr || m_axi_awsize !== {1'b0, ops[i].size})
        fail($sformatf(
             "AW %h size %0d for store %0d at %h size %0d",
             m_axi_awaddr,
             m_axi_awsize,
             i,
             ops[i].addr,
             ops[i].size
             ));
      if (m_axi_awlen !== 8'd0 || m_axi_awid !== 4'd0 || m_axi_awburst !== 2'b01)
        fail("AW is not a single INCR beat with ID 0");
      if (m_axi_awcache !== 4'b0000 || m_axi_awprot !== 3'b000 || m_axi_awlock !== 1'b0 ||
          m_axi_awqos !== 4'd0)
        fail("AW is not a device non-bufferable, unprivileged, normal access");
    end
    if (w) begin
      logic [7:0] strb = size_strobe(ops[i].size, ops[i].addr[2:0]);
      if (w_seen) fail("second W for one store");
      w_seen = 1;
      if (m_axi_wstrb !== strb || m_axi_wlast !== 1'b1)
        fail($sformatf("WSTRB %b for store %0d, expected %b", m_axi_wstrb, i, strb));
      for (int b = 0; b < size_bytes(ops[i].size); b++) begin
        if (m_axi_wdata[8*(ops[i].addr[2:0]+b)+:8] !== ops[i].data[8*b+:8]) begin
          fail($sformatf(
               "WDATA %h for store %0d data %h at %h", m_axi_wdata, i, ops[i].data, ops[i].addr));
          break;
        end
      end
    end
    if (aw_seen && w_seen) begin
      aw_seen  = 0;
      w_seen   = 0;
      b_due    = cycle + range(1, axi_lat_max);
      b_resp_q = chance(axi_err_pct) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
    end
  endfunction

  function automatic void axi_read();
    int i;
    if (dev_order.size() == 0) begin
      fail("AXI read with no device op taken");
      return;
    end
    i = dev_order[0];
    if (dev_cur >= 0) fail("AXI read while an access is outstanding");
    dev_cur = i;
    if (ops[i].kind != K_DLD) begin
      fail($sformatf("AXI read, oldest device op %0d is a store", i));
      return;
    end
    if (m_axi_arcache !== 4'b0000 || m_axi_arprot !== 3'b000 || m_axi_arlock !== 1'b0 ||
        m_axi_arqos !== 4'd0 || m_axi_arburst !== 2'b01)
      fail("AR is not a single device non-bufferable, unprivileged, normal access");
    if (m_axi_araddr !== ops[i].addr || m_axi_arsize !== {1'b0, ops[i].size} || m_axi_arlen !== 8'd0 ||
        m_axi_arid !== 4'd0)
      fail($sformatf(
           "AR %h size %0d for load %0d at %h size %0d",
           m_axi_araddr,
           m_axi_arsize,
           i,
           ops[i].addr,
           ops[i].size
           ));
    r_due    = cycle + range(1, axi_lat_max);
    r_resp_q = chance(axi_err_pct) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
    r_data_q = rnd64();
  endfunction

  // --------------------------------------------------------------------------
  // Program and store progress
  // --------------------------------------------------------------------------

  task automatic advance_program();
    int i;
    if (head >= ops.size()) return;
    i = head;
    case (ops[i].kind)
      K_PLAIN, K_DST: begin
        // Committed: into the SQ; the store writes memory in program order
        if (ops[i].kind == K_PLAIN) begin
          logic [40:0] dw = ops[i].addr[43:3];
          arch[dw] = ref_merge(arch_read(dw), ops[i].addr[2:0], ops[i].size, ops[i].data);
        end
        sq_fifo.push_back(i);
        head++;
        last_progress = cycle;
      end
      K_DLD: begin
        if (ops[i].cpl) begin
          head++;
          last_progress = cycle;
        end
      end
      default: begin
        if (!ops[i].queued) begin
          ops[i].queued = 1;
          ops[i].head_cycle = cycle;
          sq_fifo.push_back(i);
        end else if (ops[i].cpl && ops[i].done) begin
          head++;
          last_progress = cycle;
        end
      end
    endcase
  endtask

  task automatic advance_stores();
    int i;

    // SQ head
    if (sq_fifo.size() != 0) begin
      i = sq_fifo[0];
      if (ops[i].kind == K_PLAIN) begin
        if (cycle - sq_head_cycle >= ops[i].sq_cycles) begin
          sb_list.push_back(i);
          ops[i].head_cycle = cycle;
          void'(sq_fifo.pop_front());
          sq_head_cycle = cycle + 1;
          last_progress = cycle;
        end
      end else if ((ops[i].kind == K_DST && ops[i].done) || (is_atomic(
              ops[i].kind
          ) && ops[i].done && ops[i].cpl)) begin
        void'(sq_fifo.pop_front());
        sq_head_cycle = cycle + 1;
      end
    end

    // SB writes: the oldest only in TSO, any in RVWMO with same-line order kept
    for (int k = 0; k < sb_list.size(); k++) begin
      bit same_line_older = 0;
      i = sb_list[k];
      for (int j = 0; j < k; j++) begin
        if (line_of(ops[sb_list[j]].addr) == line_of(ops[i].addr)) same_line_older = 1;
      end
      if (!same_line_older && cycle - ops[i].head_cycle >= ops[i].sb_cycles && chance(sb_rate_pct)) begin
        logic [40:0] dw = ops[i].addr[43:3];
        mem[dw] = ref_merge(mem_read(dw), ops[i].addr[2:0], ops[i].size, ops[i].data);
        ops[i].complete = 1;
        ops[i].write_cycle = cycle;
        sb_list.delete(k);
        last_progress = cycle;
        break;
      end
      if (mode != MODE_RVWMO) break;
    end
  endtask

  // --------------------------------------------------------------------------
  // Running
  // --------------------------------------------------------------------------

  // The environment runs in one process: inputs change at the falling edge
  // and the cycle is sampled just before the rising edge. Tests run in
  // another process and act just after the rising edge.
  bit env_started;

  initial begin : env
    wait (env_started);
    forever begin
      @(negedge clk);
      drive();
      #1;
      if (rst_n) observe();
      cycle++;
    end
  end

  task automatic settle();
    @(posedge clk);
    #0.2;
  endtask

  function automatic void clear_models();
    ops.delete();
    sq_fifo.delete();
    sb_list.delete();
    pipe_q.delete();
    fill_q.delete();
    dev_order.delete();
    err_exp.delete();
    ld_exp.delete();
    ld_value.delete();
    ld_exc.delete();
    owned.delete();
    lost_block.delete();
    head          = 0;
    sq_head_cycle = cycle;
    resv_valid    = 0;
    new_due       = -10;
    new_op        = -1;
    lost_at_old   = -1;
    dev_cur       = -1;
    aw_seen       = 0;
    w_seen        = 0;
    b_due         = -1;
    r_due         = -1;
    ld_data_seen  = -1;
    dev_last      = -1;
    lost_after    = -1;
    steal_state   = 0;
    st_unanswered = 0;
    st_open_exp   = 0;
    // Everything in flight is lost on reset, so memory is what was written
    arch          = mem;
  endfunction

  task automatic do_reset(int cycles = 3);
    settle();
    rst_n = 1'b0;
    clear_models();
    repeat (cycles) settle();
    rst_n = 1'b1;
  endtask

  // A new program starts on an idle unit
  function automatic void new_program();
    if (!program_done()) $fatal(1, "new program while the last one runs");
    ops.delete();
    head = 0;
    dev_last = -1;
  endfunction

  function automatic bit program_done();
    return head >= ops.size() && sq_fifo.size() == 0 && sb_list.size() == 0 && dev_order.size() == 0 &&
        ld_exp.size() == 0 && err_exp.size() == 0 && dev_cur < 0;
  endfunction

  // Runs until the program is finished, or for a number of cycles
  task automatic run(int max_cycles = 100000);
    int start = cycle;
    last_progress = cycle;
    while (!program_done() && cycle - start < max_cycles) begin
      settle();
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        $fatal(1, "cycle %0d: no progress for %0d cycles (head %0d of %0d)", cycle,
               WATCHDOG_CYCLES, head, ops.size());
      end
    end
    if (max_cycles >= 100000 && !program_done()) $fatal(1, "program did not finish");
  endtask

  // Final memory check: every written dword matches program order
  function automatic void check_memory();
    foreach (arch[dw]) begin
      if (mem_read(dw) !== arch[dw])
        fail($sformatf("dword %h holds %h, program order gives %h", dw, mem[dw], arch[dw]));
    end
  endfunction

  function automatic void own_lines(bit value);
    foreach (line_pool[k]) owned[38'(line_pool[k])] = value;
  endfunction

  `include "tb_grf_atom_tests.svh"

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'h1000_0001;
    void'(rnd());
    errors      = 0;
    cycle       = 0;
    next_ssn    = 200;
    next_sq_idx = 0;
    next_lq_idx = 0;
    next_rob    = 0;
    default_knobs();
    rst_n = 1'b0;
    clear_models();
    env_started = 1'b1;
    repeat (3) settle();
    rst_n = 1'b1;

    run_all_tests();

    $display("pipe outcomes: done %0d, missed %0d, retry %0d, fault %0d; fill errors %0d",
             stat_status[ST_DONE], stat_status[ST_MISSED], stat_status[ST_RETRY],
             stat_status[ST_FAULT], stat_fill_error);
    $display("SC success %0d, fail %0d; device stores %0d, loads %0d, AXI errors %0d", stat_sc_ok,
             stat_sc_fail, stat_dev_store, stat_dev_load, stat_axi_error);
    $display("device path held open for the reservation in %0d cycles", stat_open_held);
    foreach (stat_amo_op[k])
    if (stat_amo_op[k] == 0) fail($sformatf("AMO operation %0d never performed", k));
    if (stat_sc_ok == 0 || stat_sc_fail == 0 || stat_fill_error == 0 || stat_axi_error == 0 ||
        stat_open_held == 0)
      fail("an outcome was never reached");
    for (int k = 0; k < 4; k++)
    if (stat_status[k] == 0) fail($sformatf("pipe outcome %0d never reached", k));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
