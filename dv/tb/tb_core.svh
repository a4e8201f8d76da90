// ============================================================================
// tb_core.svh
// Out-of-order core model driving one micro-op port
// ============================================================================

localparam int TB_WATCHDOG_CYCLES = 20000;

// ----------------------------------------------------------------------------
// Micro-op in the core's ROB
// ----------------------------------------------------------------------------

class tb_uop;
  bit              [ 7:0] rob;
  int                     pc;
  tb_instr                ins;
  tb_location             location;

  // Port view
  bit                     is_load;
  bit                     is_stype;
  bit              [ 2:0] sop;
  int                     lq_idx              = TB_NONE;
  int                     sq_idx              = TB_NONE;
  bit              [ 7:0] ssn;
  longint                 ready_cycle;
  bit                     issued;
  longint                 issue_cycle;

  // Access
  longint unsigned        va;
  bit              [43:0] pa;
  int                     size;
  bit                     sign;
  bit                     device;
  longint unsigned        operand;

  // Register operands: a producer in the ROB, or a value
  tb_uop                  prod_a;
  tb_uop                  prod_b;
  longint unsigned        val_a;
  longint unsigned        val_b;

  // Results
  bit                     data_valid;
  longint unsigned        data;
  bit                     done;
  bit              [ 1:0] exc;
  longint unsigned        cpl_data;
  bit                     value_valid;
  longint unsigned        value;
  bit                     resolved;
  bit                     taken;

  // Reads of the trace this op's value, address and data depend on
  tb_uop                  taint          [$];
  tb_uop                  addr_taint     [$];
  tb_uop                  data_taint     [$];
  int                     trace_po            = TB_NONE;

  // Expectations
  int                     error_fills;
  bit                     dev_read_sent;
  bit                     dev_read_shared;  // its read may have been a removed load's
  bit                     dev_read_seen;
  bit                     dev_read_error;
  longint unsigned        dev_read_data;

  function bit writes_rd();
    return ins.rd != TB_NONE && ins.op inside {OP_LD, OP_AMO, OP_LR, OP_SC, OP_LI, OP_MV, OP_ALU};
  endfunction

  function bit operand_ready(tb_uop producer);
    return producer == null || producer.value_valid;
  endfunction

  function longint unsigned operand_value(tb_uop producer, longint unsigned value);
    return (producer == null) ? value : producer.value;
  endfunction

  function bit a_ready();
    return operand_ready(prod_a);
  endfunction

  function bit b_ready();
    return operand_ready(prod_b);
  endfunction

  function longint unsigned a_value();
    return operand_value(prod_a, val_a);
  endfunction

  function longint unsigned b_value();
    return operand_value(prod_b, val_b);
  endfunction

  function string describe();
    return $sformatf("rob %0d pc %0d %s pa %h", rob, pc, ins.text(), pa);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Knobs of the core model
// ----------------------------------------------------------------------------

class tb_core_knobs;
  int window          = 64;  // ROB entries in use at most (128 at most)
  int alloc_stop      = 10;  // percent chance to stop allocating in a cycle
  int issue_delay_max = 12;  // random wait between allocation and issue
  int issue_skip      = 20;  // percent chance to leave a ready op for later
  int retire_stop     = 10;  // percent chance to stop retiring in a cycle
  int flush_rate      = 0;  // random flushes per 10,000 cycles
  int squash_delay    = 3;  // cycles at most before a squash is answered
  int junk_data       = 25;  // percent of stores with junk above their size

  // Flushes of a device load at the ROB head: allowed, and percent of the
  // cycles with one issued there that flush at it
  bit flush_device_head = 1'b0;
  int device_flush      = 0;
endclass

// ----------------------------------------------------------------------------
// What a directed flush did in its flush cycle F and apply cycle F+1
// ----------------------------------------------------------------------------

class tb_flush_log;
  longint flush_cycle;
  int     kept_issues   [2];
  int     removed_issues[2];
  int     retired       [2];
  int     stores_retired[2];
  bit     second;
  longint first_alloc;
endclass

// ----------------------------------------------------------------------------
// Core model
// ----------------------------------------------------------------------------

class tb_core;

  int                     id;
  virtual tb_grf_if       vif;
  tb_rand                 rng;
  tb_core_knobs           knobs;
  tb_dtlb                 dtlb;
  tb_trace                trace;
  tb_home                 home;
  tb_axi                  axi;

  // Program
  tb_program              prog;
  tb_instr                code            [      $];
  int                     pc;
  longint unsigned        regs            [TB_REGS];
  bit                     running;

  // Trace dependencies of the retired registers and of retired branches
  tb_uop                  reg_taint       [TB_REGS] [$];
  tb_uop                  ctrl_taint      [      $];

  // ROB, oldest first
  tb_uop                  rob             [      $];
  bit               [7:0] next_tag;
  tb_uop                  blocked_on;

  // Squash and flush
  tb_uop                  squash_uop;
  int                     squash_wait;
  int                     squashes;
  int                     flushes;
  bit                     flushed_last;
  bit                     flushed_before;
  longint                 removed         [bit [7:0]];
  tb_uop                  removed_reads   [      $];  // removed device loads, reads may follow
  tb_uop                  read_owner;  // op of the AXI read in flight
  int                     device_flushes;
  int                     flush_ssn                      = TB_NONE;
  int                     directed_flush_pc              = TB_NONE;  // flush at this op once
  int                     directed_restart_pc;
  bit                     hold_issue      [int];  // ops at these pcs wait to issue

  // Directed flush cycles: work in the flush cycle itself, ops held until the
  // flush cycle or the apply cycle after it and issued there, retirement held
  // from a pc on until the flush cycle, a flush only in a cycle that shows a
  // load completion, and a second flush in the apply cycle
  bit                     flush_work;
  bit                     issue_at_flush  [int];
  bit                     issue_at_apply  [int];
  int                     hold_retire_pc                 = TB_NONE;
  int                     flush_retires                  = 2;
  int                     race_cpl_pc                    = TB_NONE;
  longint                 race_cpl_cycle;
  int                     second_flush_pc                = TB_NONE;
  int                     second_restart_pc;
  bit                     check_flush_tails;
  tb_uop                  late_issue      [$];
  tb_flush_log            flush_log;
  int                     flush_lq_tail                  = TB_NONE;
  int                     flush_sq_tail                  = TB_NONE;
  int                     expect_ssn      [2]            = '{TB_NONE, TB_NONE};
  int                     expect_lq_tail  [2]            = '{TB_NONE, TB_NONE};
  int                     expect_sq_tail  [2]            = '{TB_NONE, TB_NONE};

  // Port state seen last cycle
  bit                     ready_seen;
  int                     last_ld_allocs;
  int                     last_st_allocs;
  bit               [4:0] last_lq_tail;
  bit               [4:0] last_sq_tail;
  bit               [7:0] last_ssn;
  bit                     last_valid;

  // Progress
  longint                 cycle;
  longint                 last_retire;
  int                     retired;
  int                     retired_memory;
  int                     retired_stores;
  int                     errors;
  bit                     hung;
  int                     poisoned_stores;
  int                     count_stores_to                = TB_NONE;
  int                     counted_stores;
  bit                     log_on;

  function new(int id, virtual tb_grf_if vif, longint unsigned seed, tb_dtlb dtlb);
    this.id   = id;
    this.vif  = vif;
    this.dtlb = dtlb;
    rng       = new(seed, 64'hC0DE + id);
    knobs     = new();
    log_on    = $test$plusargs("log");
    reset_state();
  endfunction

  function void fail(string message);
    errors++;
    $error("core %0d cycle %0d: %s", id, cycle, message);
  endfunction

  // Port events, printed with +log
  function void note(string message);
    if (log_on) $display("log core %0d cycle %0d: %s", id, cycle, message);
  endfunction

  // --------------------------------------------------------------------------
  // Program control
  // --------------------------------------------------------------------------

  function void reset_state();
    rob.delete();
    next_tag       = 8'd0;
    blocked_on     = null;
    squash_uop     = null;
    squash_wait    = 0;
    ready_seen     = 1'b0;
    last_valid     = 1'b0;
    last_ld_allocs = 0;
    last_st_allocs = 0;
    flushed_last   = 1'b0;
    flushed_before = 1'b0;
    last_retire    = cycle;
    removed.delete();
    removed_reads.delete();
    read_owner     = null;
    late_issue.delete();
    expect_ssn     = '{TB_NONE, TB_NONE};
    expect_lq_tail = '{TB_NONE, TB_NONE};
    expect_sq_tail = '{TB_NONE, TB_NONE};
  endfunction

  function void load(tb_program prog, int core_of_program);
    this.prog   = prog;
    code        = prog.code[core_of_program];
    pc          = 0;
    running     = 1'b1;
    last_retire = cycle;
    foreach (regs[r]) regs[r] = 0;
    foreach (reg_taint[r]) reg_taint[r].delete();
    ctrl_taint.delete();
  endfunction

  function bit finished();
    return !running || (pc >= code.size() && rob.size() == 0);
  endfunction

  // A reset in mid-traffic discards everything in flight.
  function void discard();
    reset_state();
    running = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function int find(bit [7:0] tag);
    foreach (rob[i]) if (rob[i].rob == tag) return i;
    return TB_NONE;
  endfunction

  // A read the checker is not given (device, or a line whose fills fail)
  // carries no dependency.
  static function bit untraced_read(tb_uop uop);
    return uop.location != null && (uop.location.device || uop.location.poisoned ||
                                    uop.location.flaky && uop.ins.op != OP_LD);
  endfunction

  function int index_of(tb_uop uop);
    foreach (rob[i]) if (rob[i] == uop) return i;
    return TB_NONE;
  endfunction

  function tb_uop producer_of(int reg_index);
    for (int i = rob.size() - 1; i >= 0; i--) begin
      if (rob[i].writes_rd() && rob[i].ins.rd == reg_index) return rob[i];
    end
    return null;
  endfunction

  static function void merge(ref tb_uop into[$], input tb_uop from[$]);
    foreach (from[i]) begin
      bit found;
      found = 1'b0;
      foreach (into[k]) found |= into[k] == from[i];
      if (!found) into.push_back(from[i]);
    end
  endfunction

  // Reads of the trace a register operand depends on
  function void operand_taint(int reg_index, ref tb_uop into[$]);
    tb_uop producer;
    if (reg_index == TB_NONE) return;
    producer = producer_of(reg_index);
    if (producer != null) merge(into, producer.taint);
    else merge(into, reg_taint[reg_index]);
  endfunction

  function void bind_operand(int reg_index, longint unsigned imm, output tb_uop producer,
                             output longint unsigned value);
    producer = null;
    value    = imm;
    if (reg_index == TB_NONE) return;
    producer = producer_of(reg_index);
    if (producer == null) value = regs[reg_index];
  endfunction

  static function longint unsigned alu(tb_alu_e kind, longint unsigned a, longint unsigned b);
    case (kind)
      ALU_ADD: return a + b;
      ALU_SUB: return a - b;
      ALU_XOR: return a ^ b;
      ALU_AND: return a & b;
      default: return a | b;
    endcase
  endfunction

  // Bytes an access touches lie in one dword
  static function bit crosses(bit [43:0] pa, int size);
    return (int'(pa[2:0]) + tb_size_bytes(size)) > 8;
  endfunction

  static function bit natural(bit [43:0] pa, int size);
    return (pa & 44'(tb_size_bytes(size) - 1)) == 0;
  endfunction

  // --------------------------------------------------------------------------
  // Exceptions the port may report for an op
  // --------------------------------------------------------------------------

  // The set of GRF_EXC_* codes allowed, as a mask over the codes
  function bit [3:0] allowed_exc(tb_uop uop);
    bit atomic;
    atomic = uop.ins.op inside {OP_AMO, OP_LR, OP_SC};
    if (crosses(uop.pa, uop.size)) begin
      return 4'b0001 << GRF_EXC_MISALIGN;
    end
    if (atomic && (!(uop.size inside {GRF_SIZE_W, GRF_SIZE_D}) || !natural(
            uop.pa, uop.size
        ) || uop.device)) begin
      return (4'b0001 << GRF_EXC_MISALIGN) | (4'b0001 << GRF_EXC_ACCESS);
    end
    if (uop.device) begin
      if (uop.is_load && uop.dev_read_seen && uop.dev_read_error) begin
        return 4'b0001 << GRF_EXC_ACCESS;
      end
      return 4'b0001 << GRF_EXC_NONE;
    end
    if ((uop.is_load || atomic) && home != null) begin
      // A load may still take its bytes from an older store of its own core
      // before that store is dropped.
      // An SC without a reservation fails at once and needs no fill.
      if (home.poisoned(uop.pa[43:6])) begin
        if (uop.is_load && uop.ins.may_forward)
          return (4'b0001 << GRF_EXC_NONE) | (4'b0001 << GRF_EXC_ACCESS);
        if (uop.ins.op == OP_SC && uop.cpl_data == 1)
          return (4'b0001 << GRF_EXC_NONE) | (4'b0001 << GRF_EXC_ACCESS);
        return 4'b0001 << GRF_EXC_ACCESS;
      end
      if (home.error_fills_to(id, uop.pa[43:6]) != uop.error_fills) begin
        return (4'b0001 << GRF_EXC_NONE) | (4'b0001 << GRF_EXC_ACCESS);
      end
    end
    return 4'b0001 << GRF_EXC_NONE;
  endfunction

  function void check_exc(tb_uop uop);
    bit [3:0] allowed;
    allowed = allowed_exc(uop);
    if (!allowed[uop.exc]) begin
      fail($sformatf(
           "completion exception %0d not allowed (mask %b) for %s", uop.exc, allowed, uop.describe()
           ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Results from the port
  // --------------------------------------------------------------------------

  // The unit applies a flush one cycle after the port, so from the second
  // cycle after the flush on no result names a removed op. The outputs of
  // the flush cycle itself were taken before the flush was made, and those
  // of the next cycle that name a removed op are ignored.
  function bit stale(bit [7:0] tag);
    return removed.exists(tag) && cycle - removed[tag] == 1;
  endfunction

  function string absent(bit [7:0] tag);
    if (removed.exists(tag))
      return $sformatf("which a flush removed %0d cycles ago", cycle - removed[tag]);
    return "which is not in the ROB";
  endfunction

  function bit younger_than_squash(int index);
    int squash_index;
    if (squash_uop == null) return 1'b0;
    squash_index = index_of(squash_uop);
    return squash_index != TB_NONE && index >= squash_index;
  endfunction

  function void take_load_data(int port);
    bit              [7:0] tag;
    int                    index;
    tb_uop                 uop;
    longint unsigned       data;
    tag   = vif.lsu_ld_data_rob[8*port+:8];
    data  = vif.lsu_ld_data[64*port+:64];
    index = find(tag);
    note($sformatf("data port %0d rob %0d lq %0d %h", port, tag, vif.lsu_ld_data_lq_idx[5*port+:5],
                   data));
    if (index == TB_NONE && stale(tag)) return;
    if (index == TB_NONE) begin
      fail($sformatf("load data on port %0d for rob %0d, %s", port, tag, absent(tag)));
      return;
    end
    uop = rob[index];
    if (!uop.is_load || !uop.issued) begin
      fail($sformatf(
           "load data on port %0d for an op not issued as a load: %s", port, uop.describe()));
      return;
    end
    if (vif.lsu_ld_data_lq_idx[5*port+:5] != uop.lq_idx[4:0]) begin
      fail($sformatf(
           "load data names LQ index %0d, the load has %0d: %s",
           vif.lsu_ld_data_lq_idx[5*port+:5],
           uop.lq_idx,
           uop.describe()
           ));
    end
    if (uop.data_valid) begin
      fail($sformatf("second load data without a squash: %s", uop.describe()));
    end
    if (uop.done) begin
      fail($sformatf("load data after completion: %s", uop.describe()));
    end
    if (tb_extend(data, uop.size, uop.sign) != data) begin
      fail($sformatf(
           "load data %h is not %s-extended from size %0d: %s",
           data,
           uop.sign ? "sign" : "zero",
           uop.size,
           uop.describe()
           ));
    end
    if (uop.device) begin
      longint unsigned expected;
      if (!uop.dev_read_seen) begin
        fail($sformatf("device load data before its AXI read returned: %s", uop.describe()));
      end else if (!uop.dev_read_error) begin
        expected = tb_extend(uop.dev_read_data >> (8 * int'(uop.pa[2:0])), uop.size, uop.sign);
        if (data != expected) begin
          fail($sformatf(
               "device load data %h, the device gave %h: %s", data, expected, uop.describe()));
        end
      end
    end
    uop.data_valid  = 1'b1;
    uop.data        = data;
    uop.value_valid = 1'b1;
    uop.value       = data;
  endfunction

  function void take_load_cpl(int port);
    bit    [7:0] tag;
    int          index;
    tb_uop       uop;
    tag   = vif.lsu_ld_cpl_rob[8*port+:8];
    index = find(tag);
    note($sformatf("ld cpl port %0d rob %0d exc %0d", port, tag, vif.lsu_ld_cpl_exc[2*port+:2]));
    if (index != TB_NONE && rob[index].pc == race_cpl_pc) race_cpl_cycle = cycle;
    if (index == TB_NONE && stale(tag)) return;
    if (index == TB_NONE) begin
      fail($sformatf("load completion on port %0d for rob %0d, %s", port, tag, absent(tag)));
      return;
    end
    uop = rob[index];
    if (!uop.is_load || !uop.issued) begin
      fail($sformatf("load completion for an op not issued as a load: %s", uop.describe()));
      return;
    end
    if (uop.done) begin
      fail($sformatf("second load completion: %s", uop.describe()));
      return;
    end
    if (younger_than_squash(index)) begin
      fail($sformatf(
           "load completion at or after squashed rob %0d before the flush: %s",
           squash_uop.rob,
           uop.describe()
           ));
    end
    uop.exc  = vif.lsu_ld_cpl_exc[2*port+:2];
    uop.done = 1'b1;
    if (uop.exc == GRF_EXC_NONE && !uop.data_valid) begin
      fail($sformatf("load completed without data: %s", uop.describe()));
    end
    check_exc(uop);
  endfunction

  function void take_store_cpl();
    bit    [7:0] tag;
    int          index;
    tb_uop       uop;
    tag   = vif.lsu_st_cpl_rob;
    index = find(tag);
    note($sformatf("st cpl rob %0d exc %0d data %h", tag, vif.lsu_st_cpl_exc, vif.lsu_st_cpl_data));
    if (index == TB_NONE && stale(tag)) return;
    if (index == TB_NONE) begin
      fail($sformatf("store-type completion for rob %0d, %s", tag, absent(tag)));
      return;
    end
    uop = rob[index];
    if (!uop.is_stype || (!uop.issued && uop.sop != GRF_SOP_FENCE)) begin
      fail($sformatf("store-type completion for an op not issued: %s", uop.describe()));
      return;
    end
    if (uop.done) begin
      fail($sformatf("second store-type completion: %s", uop.describe()));
      return;
    end
    uop.exc      = vif.lsu_st_cpl_exc;
    uop.cpl_data = vif.lsu_st_cpl_data;
    uop.done     = 1'b1;
    check_exc(uop);

    // A flush of anything older would repeat the memory update, so an AMO
    // or SC is performed only as the oldest op in the ROB.
    if (uop.exc == GRF_EXC_NONE && uop.ins.op inside {OP_AMO, OP_SC} && index != 0) begin
      fail($sformatf(
           "%s completed while %0d older ops are in the ROB: %s",
           uop.ins.op == OP_AMO ? "AMO" : "SC",
           index,
           uop.describe()
           ));
    end
    if (uop.ins.op inside {OP_AMO, OP_LR, OP_SC}) begin
      uop.value_valid = 1'b1;
      uop.value       = uop.cpl_data;
      if (uop.exc == GRF_EXC_NONE && uop.ins.op == OP_SC && uop.cpl_data > 1) begin
        fail($sformatf("SC result %h is neither 0 nor 1: %s", uop.cpl_data, uop.describe()));
      end
      if (uop.exc == GRF_EXC_NONE && uop.ins.op != OP_SC && tb_extend(
              uop.cpl_data, uop.size, 1'b1
          ) != uop.cpl_data) begin
        fail($sformatf("AMO or LR result %h is not sign-extended: %s", uop.cpl_data, uop.describe()
             ));
      end
    end
  endfunction

  function void take_squash();
    int index;
    index = find(vif.lsu_squash_rob);
    note($sformatf("squash rob %0d", vif.lsu_squash_rob));
    if (index == TB_NONE && stale(vif.lsu_squash_rob)) return;
    if (index == TB_NONE) begin
      fail($sformatf("squash names rob %0d, %s", vif.lsu_squash_rob, absent(vif.lsu_squash_rob)));
      return;
    end
    if (!rob[index].is_load) begin
      fail($sformatf("squash names an op that is not a load: %s", rob[index].describe()));
      return;
    end
    if (rob[index].done) begin
      fail($sformatf("squash names a completed load: %s", rob[index].describe()));
    end
    squashes++;
    if (squash_uop == null || index < index_of(squash_uop)) begin
      squash_uop  = rob[index];
      squash_wait = rng.range(0, knobs.squash_delay);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Port checks on the allocation state
  // --------------------------------------------------------------------------

  function void check_alloc_state();
    int loads;
    int stypes;
    loads  = 0;
    stypes = 0;
    foreach (rob[i]) begin
      loads += rob[i].is_load;
      stypes += rob[i].is_stype;
    end
    if (int'(vif.lsu_lq_free) > GRF_LQ_ENTRIES - loads) begin
      fail($sformatf("LQ free %0d with %0d loads allocated", vif.lsu_lq_free, loads));
    end
    if (int'(vif.lsu_sq_free) > GRF_SQ_ENTRIES - stypes) begin
      fail($sformatf("SQ free %0d with %0d store-type ops allocated", vif.lsu_sq_free, stypes));
    end
    // Counts and indices reflect a flush from the second cycle after it on
    if (last_valid && !flushed_before) begin
      if (vif.lsu_lq_tail != 5'((int'(last_lq_tail) + last_ld_allocs) % GRF_LQ_ENTRIES)) begin
        fail($sformatf(
             "LQ tail %0d after %0d loads from %0d", vif.lsu_lq_tail, last_ld_allocs, last_lq_tail
             ));
      end
      if (vif.lsu_sq_tail != 5'((int'(last_sq_tail) + last_st_allocs) % GRF_SQ_ENTRIES)) begin
        fail($sformatf(
             "SQ tail %0d after %0d ops from %0d", vif.lsu_sq_tail, last_st_allocs, last_sq_tail));
      end
      if (vif.lsu_ssn_next != last_ssn + 8'(last_st_allocs)) begin
        fail($sformatf(
             "next SSN %0d after %0d ops from %0d", vif.lsu_ssn_next, last_st_allocs, last_ssn));
      end
    end
    // Numbers of removed store-type ops are taken again from the oldest on.
    if (last_valid && flushed_before) begin
      bit [7:0] expected;
      expected = (expect_ssn[1] != TB_NONE) ? 8'(expect_ssn[1]) : last_ssn;
      if (vif.lsu_ssn_next != expected) begin
        fail($sformatf("next SSN %0d after a flush, expected %0d", vif.lsu_ssn_next, expected));
      end
    end
    // Tails of a directed flush: the oldest removed entry, or unchanged
    if (last_valid && flushed_before && check_flush_tails) begin
      bit [4:0] expected;
      expected = (expect_lq_tail[1] != TB_NONE) ? 5'(expect_lq_tail[1]) : last_lq_tail;
      if (vif.lsu_lq_tail != expected)
        fail($sformatf("LQ tail %0d after a flush, expected %0d", vif.lsu_lq_tail, expected));
      expected = (expect_sq_tail[1] != TB_NONE) ? 5'(expect_sq_tail[1]) : last_sq_tail;
      if (vif.lsu_sq_tail != expected)
        fail($sformatf("SQ tail %0d after a flush, expected %0d", vif.lsu_sq_tail, expected));
    end
    last_lq_tail = vif.lsu_lq_tail;
    last_sq_tail = vif.lsu_sq_tail;
    last_ssn     = vif.lsu_ssn_next;
    last_valid   = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Non-memory ops and branches
  // --------------------------------------------------------------------------

  function void evaluate(tb_uop uop);
    if (uop.ins.is_memory() || uop.done) return;
    case (uop.ins.op)
      OP_LI: begin
        uop.value = uop.ins.a_imm;
        uop.value_valid = 1'b1;
        uop.done = 1'b1;
      end
      OP_MV: begin
        if (uop.a_ready()) begin
          uop.value = uop.a_value();
          uop.value_valid = 1'b1;
          uop.done = 1'b1;
        end
      end
      OP_ALU: begin
        if (uop.a_ready() && uop.b_ready()) begin
          uop.value = alu(uop.ins.alu, uop.a_value(), uop.b_value());
          uop.value_valid = 1'b1;
          uop.done = 1'b1;
        end
      end
      OP_BEQ, OP_BNE: begin
        if (uop.a_ready() && uop.b_ready()) begin
          uop.taken    = (uop.a_value() == uop.b_value()) == (uop.ins.op == OP_BEQ);
          uop.resolved = 1'b1;
          uop.done     = 1'b1;
        end
      end
      default: uop.done = 1'b1;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------

  function void flush_at(int index, int restart_pc, string reason);
    tb_uop target;
    target = rob[index];
    note($sformatf("flush (%s) at %s, %0d ops removed", reason, target.describe(),
                   rob.size() - index));
    vif.core_flush_valid = 1'b1;
    vif.core_flush_rob = target.rob;
    if (squash_uop != null && index_of(squash_uop) >= index) squash_uop = null;
    // An AMO, LR or SC that completed and was not refused at issue
    // (misaligned, or to a device address) was taken by the unit and keeps
    // its SSN (interface 3.4), so numbering restarts behind it.
    flush_ssn     = TB_NONE;
    flush_sq_tail = TB_NONE;
    for (int i = index; i < rob.size(); i++) begin
      if (rob[i].is_stype) begin
        if (rob[i].done && rob[i].exc != GRF_EXC_MISALIGN && !rob[i].device &&
            rob[i].sop inside {GRF_SOP_AMO, GRF_SOP_LR, GRF_SOP_SC}) begin
          flush_ssn     = int'(rob[i].ssn) + 1;
          flush_sq_tail = (rob[i].sq_idx + 1) % GRF_SQ_ENTRIES;
          continue;
        end
        flush_ssn     = rob[i].ssn;
        flush_sq_tail = rob[i].sq_idx;
        break;
      end
    end
    flush_lq_tail = TB_NONE;
    for (int i = rob.size() - 1; i >= index; i--) if (rob[i].is_load) flush_lq_tail = rob[i].lq_idx;

    // Removed ops that a directed test issues in the apply cycle
    for (int i = index; i < rob.size(); i++) begin
      if (!rob[i].issued && issue_at_apply.exists(rob[i].pc)) late_issue.push_back(rob[i]);
    end

    // Device loads issued before the flush cycle may still be read on the bus
    for (int i = index; i < rob.size(); i++) begin
      if (rob[i].is_load && rob[i].device && rob[i].issued && rob[i].issue_cycle < cycle &&
          (!rob[i].dev_read_sent || rob[i].dev_read_shared))
        removed_reads.push_back(rob[i]);
    end
    while (rob.size() > index) removed[rob.pop_back().rob] = cycle;
    next_tag   = target.rob;
    pc         = restart_pc;
    blocked_on = null;
    flushes++;
  endfunction

  // The op at the head may be in the middle of being performed (a device
  // load, an AMO or SC), so a flush not caused by the op itself starts
  // behind it unless it is a plain load, or a device load when the knob
  // allows it.
  function bit flushable(int index);
    return index != 0 || rob[0].is_load && (!rob[0].device || knobs.flush_device_head);
  endfunction

  // Issues what is ready and counts the ops issued ahead of TARGET (kept)
  // and from it on (removed)
  function void issue_counted(int phase, tb_uop target);
    tb_uop waiting[$];
    int    boundary;
    foreach (rob[i]) if (!rob[i].issued) waiting.push_back(rob[i]);
    issue();
    boundary = (target == null) ? rob.size() : index_of(target);
    foreach (waiting[k]) begin
      if (!waiting[k].issued) continue;
      if (index_of(waiting[k]) < boundary) flush_log.kept_issues[phase]++;
      else flush_log.removed_issues[phase]++;
    end
  endfunction

  function void retire_counted(int phase, int limit, tb_uop stop, bit held);
    int ops;
    int stores;
    ops    = retired;
    stores = retired_stores;
    retire(limit, stop, held);
    flush_log.retired[phase] += retired - ops;
    flush_log.stores_retired[phase] += retired_stores - stores;
  endfunction

  // In a directed flush cycle the ops older than the target retire and the
  // ops held for this cycle issue, the removed ones among them included.
  function void flush_cycle_work(tb_uop target);
    flush_log             = new();
    flush_log.flush_cycle = cycle;
    if (!flush_work) return;
    retire_counted(0, flush_retires, target, 1'b0);
    hold_retire_pc = TB_NONE;
    issue_at_flush.delete();
    issue_counted(0, target);
  endfunction

  // In the apply cycle the ops held for it issue, and the removed ones among
  // them go out on the slots left.
  function void apply_cycle_work();
    retire_counted(1, 6, null, 1'b1);
    issue_at_apply.delete();
    issue_counted(1, null);
    foreach (late_issue[k]) begin
      tb_uop uop;
      int    slot;
      uop = late_issue[k];
      if (uop.is_load) begin
        slot = !vif.core_ld_issue_valid[0] ? 0 : !vif.core_ld_issue_valid[1] ? 1 : TB_NONE;
        if (slot == TB_NONE) continue;
        prepare_access(uop);
        vif.core_ld_issue_valid[slot]       = 1'b1;
        vif.core_ld_issue_lq_idx[5*slot+:5] = 5'(uop.lq_idx);
        vif.core_ld_issue_addr[44*slot+:44] = uop.pa;
        vif.core_ld_issue_size[2*slot+:2]   = 2'(uop.size);
        vif.core_ld_issue_signed[slot]      = uop.sign;
        vif.core_ld_issue_device[slot]      = uop.device;
      end else begin
        if (vif.core_st_issue_valid) continue;
        prepare_access(uop);
        vif.core_st_issue_valid  = 1'b1;
        vif.core_st_issue_sq_idx = 5'(uop.sq_idx);
        vif.core_st_issue_addr   = uop.pa;
        vif.core_st_issue_size   = 2'(uop.size);
        vif.core_st_issue_data   = uop.operand;
        vif.core_st_issue_device = uop.device;
      end
      uop.issued      = 1'b1;
      uop.issue_cycle = cycle;
      flush_log.removed_issues[1]++;
      note($sformatf("issue removed %s size %0d", uop.describe(), uop.size));
    end
    late_issue.delete();
  endfunction

  // A second directed flush in the apply cycle of the first
  function bit try_second_flush();
    foreach (rob[i]) begin
      if (rob[i].pc == second_flush_pc && flushable(i)) begin
        second_flush_pc  = TB_NONE;
        flush_log.second = 1'b1;
        late_issue.delete();
        flush_at(i, second_restart_pc, "second");
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Returns 1 when this cycle is a flush cycle.
  function bit try_flush();
    // Exception at the head
    if (rob.size() > 0 && rob[0].done && rob[0].exc != GRF_EXC_NONE) begin
      tb_uop head;
      head = rob[0];
      if (head.writes_rd()) begin
        regs[head.ins.rd] = 0;
        reg_taint[head.ins.rd].delete();
      end
      flush_at(0, head.pc + 1, "exception");
      last_retire = cycle;
      return 1'b1;
    end

    // Flush asked for by a directed test, restarting at its own pc, in a
    // cycle that shows the completion of the load at race_cpl_pc when one is
    // named
    if (directed_flush_pc != TB_NONE && (race_cpl_pc == TB_NONE || race_cpl_cycle == cycle)) begin
      foreach (rob[i]) begin
        if (rob[i].pc == directed_flush_pc && flushable(i)) begin
          tb_uop target;
          target            = rob[i];
          directed_flush_pc = TB_NONE;
          race_cpl_pc       = TB_NONE;
          flush_cycle_work(target);
          flush_at(index_of(target), directed_restart_pc, "directed");
          return 1'b1;
        end
      end
    end

    // Squash
    if (squash_uop != null) begin
      if (squash_wait > 0) begin
        squash_wait--;
      end else begin
        int index;
        index = index_of(squash_uop);
        if (rng.chance(1, 4) && index > 0) begin
          index = rng.below(index + 1);
          if (!flushable(index)) index = index_of(squash_uop);
        end
        flush_at(index, rob[index].pc, "squash");
        return 1'b1;
      end
    end

    // Flush at a device load that may be on the bus
    if (rob.size() > 0 && rob[0].is_load && rob[0].device && rob[0].issued && !rob[0].done &&
        knobs.flush_device_head && rng.chance(knobs.device_flush, 100)) begin
      device_flushes++;
      flush_at(0, rob[0].pc, "device");
      return 1'b1;
    end

    // Random flush
    if (rob.size() > 0 && knobs.flush_rate > 0 && rng.chance(knobs.flush_rate, 10000)) begin
      int index;
      index = rng.below(rob.size());
      if (!flushable(index)) index++;
      if (index < rob.size()) begin
        flush_at(index, rob[index].pc, "random");
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Retire
  // --------------------------------------------------------------------------

  function void retire(int limit = 6, tb_uop stop = null, bit held = 1'b1);
    int loads;
    int stypes;
    int count;
    loads  = 0;
    stypes = 0;
    count  = 0;
    while (rob.size() > 0 && count < limit) begin
      tb_uop head;
      head = rob[0];
      if (head == stop) break;
      if (held && hold_retire_pc != TB_NONE && head.pc >= hold_retire_pc) break;
      if (!head.done || head.exc != GRF_EXC_NONE) break;
      if (head.is_load && loads == 2) break;
      if (head.is_stype && stypes == 1) break;
      if (rng.chance(knobs.retire_stop, 100)) break;
      loads += head.is_load;
      stypes += head.is_stype;
      count++;
      if (head.writes_rd()) begin
        regs[head.ins.rd]      = head.value;
        reg_taint[head.ins.rd] = head.taint;
      end
      if (head.ins.op inside {OP_BEQ, OP_BNE}) merge(ctrl_taint, head.taint);
      if (head.ins.check && head.value != head.ins.expected_value) begin
        fail($sformatf(
             "result %h, the sequential model gives %h: %s",
             head.value,
             head.ins.expected_value,
             head.describe()
             ));
      end
      if (head.ins.is_memory()) begin
        if (head.device && head.ins.op == OP_ST) axi.expect_write(head.pa, head.size, head.operand);
        trace.retire(id, head, head.addr_taint, head.data_taint, ctrl_taint);
        if (head.ins.op == OP_ST && head.location != null && head.location.poisoned)
          poisoned_stores++;
        if (head.ins.op == OP_ST && head.ins.loc == count_stores_to && count_stores_to != TB_NONE)
          counted_stores++;
        retired_memory++;
      end
      retired++;
      retired_stores += head.is_stype;
      last_retire = cycle;
      note($sformatf("retire %s", head.describe()));
      void'(rob.pop_front());
    end
    vif.core_retire_ld = (loads == 2) ? 2'b11 : (loads == 1) ? 2'b01 : 2'b00;
    vif.core_retire_st = stypes != 0;
  endfunction

  // --------------------------------------------------------------------------
  // Allocate
  // --------------------------------------------------------------------------

  function void allocate();
    int lq_left;
    int sq_left;
    int loads;
    int stypes;
    int count;
    lq_left = vif.lsu_lq_free;
    sq_left = vif.lsu_sq_free;
    loads = 0;
    stypes = 0;
    count = 0;
    last_ld_allocs = 0;
    last_st_allocs = 0;
    if (blocked_on != null) begin
      if (!blocked_on.resolved) return;
      pc         = blocked_on.taken ? blocked_on.ins.target : blocked_on.pc + 1;
      blocked_on = null;
    end
    while (running && pc < code.size() && rob.size() < knobs.window && count < 6) begin
      tb_instr instr;
      tb_uop   uop;
      instr = code[pc];
      if (rng.chance(knobs.alloc_stop, 100)) break;
      if (instr.is_load() && (loads == 2 || lq_left == 0)) break;
      if (instr.is_store_type() && (stypes == 1 || sq_left == 0)) break;

      uop             = new();
      uop.rob         = next_tag;
      uop.pc          = pc;
      uop.ins         = instr;
      uop.ready_cycle = cycle + 1 + rng.range(0, knobs.issue_delay_max);
      uop.is_load     = instr.is_load();
      uop.is_stype    = instr.is_store_type();
      if (instr.loc != TB_NONE) begin
        uop.location = prog.locs[instr.loc];
        uop.size     = uop.location.size;
      end
      uop.sign = instr.sign;
      if (instr.is_memory()) begin
        operand_taint(instr.areg, uop.addr_taint);
        operand_taint(instr.src_reg, uop.data_taint);
        bind_operand(instr.areg, 0, uop.prod_a, uop.val_a);
        bind_operand(instr.src_reg, instr.src_imm, uop.prod_b, uop.val_b);
        if (instr.op inside {OP_LD, OP_AMO, OP_LR} && !untraced_read(uop)) uop.taint.push_back(uop);
      end else begin
        operand_taint(instr.a_reg, uop.taint);
        operand_taint(instr.b_reg, uop.taint);
        bind_operand(instr.a_reg, instr.a_imm, uop.prod_a, uop.val_a);
        bind_operand(instr.b_reg, instr.b_imm, uop.prod_b, uop.val_b);
      end

      if (uop.is_load) begin
        vif.core_ld_alloc_valid[loads]    = 1'b1;
        vif.core_ld_alloc_rob[8*loads+:8] = uop.rob;
        uop.lq_idx = (int'(vif.lsu_lq_tail) + loads) % GRF_LQ_ENTRIES;
        if (tb_fig_probe_pkg::classify_on && uop.location != null)
          tb_fig_probe_pkg::slot_name[id][uop.lq_idx] = uop.location.name;
        loads++;
        lq_left--;
      end else if (uop.is_stype) begin
        vif.core_st_alloc_valid      = 1'b1;
        vif.core_st_alloc_rob        = uop.rob;
        vif.core_st_alloc_pos        = 2'(loads);
        vif.core_st_alloc_amo_op     = instr.amo;
        vif.core_st_alloc_aq         = instr.aq;
        vif.core_st_alloc_rl         = instr.rl;
        vif.core_st_alloc_fence_pred = instr.pred;
        vif.core_st_alloc_fence_succ = instr.succ;
        vif.core_st_alloc_fence_tso  = instr.op == OP_FENCE_TSO;
        case (instr.op)
          OP_ST:   uop.sop = GRF_SOP_STORE;
          OP_AMO:  uop.sop = GRF_SOP_AMO;
          OP_LR:   uop.sop = GRF_SOP_LR;
          OP_SC:   uop.sop = GRF_SOP_SC;
          default: uop.sop = GRF_SOP_FENCE;
        endcase
        if (instr.op == OP_FENCE_TSO) begin
          vif.core_st_alloc_fence_pred = 4'b0011;
          vif.core_st_alloc_fence_succ = 4'b0011;
        end
        vif.core_st_alloc_type = uop.sop;
        uop.sq_idx = vif.lsu_sq_tail;
        uop.ssn    = vif.lsu_ssn_next;
        stypes++;
        sq_left--;
      end

      rob.push_back(uop);
      removed.delete(uop.rob);
      note($sformatf("alloc rob %0d pc %0d %s lq %0d sq %0d ssn %0d", uop.rob, uop.pc, instr.text(),
                     uop.lq_idx, uop.sq_idx, uop.ssn));
      next_tag++;
      count++;
      evaluate(uop);

      // Control flow
      if (instr.op == OP_J) begin
        pc = instr.target;
      end else if (instr.op inside {OP_BEQ, OP_BNE}) begin
        if (uop.resolved) begin
          pc = uop.taken ? instr.target : pc + 1;
        end else begin
          pc         = pc + 1;
          blocked_on = uop;
          break;
        end
      end else begin
        pc++;
      end
    end
    last_ld_allocs = loads;
    last_st_allocs = stypes;
    if (count > 0 && flush_log != null && flush_log.first_alloc == 0) flush_log.first_alloc = cycle;
  endfunction

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  function bit issuable(tb_uop uop, int index);
    if (uop.issued || !uop.ins.is_memory()) return 1'b0;
    if (uop.ins.op inside {OP_FENCE, OP_FENCE_TSO}) return 1'b0;
    if (cycle < uop.ready_cycle) return 1'b0;
    if (hold_issue.exists(uop.pc)) return 1'b0;
    if (issue_at_flush.exists(uop.pc) || issue_at_apply.exists(uop.pc)) return 1'b0;
    if (!uop.a_ready()) return 1'b0;
    if (uop.ins.op inside {OP_ST, OP_AMO, OP_SC} && !uop.b_ready()) return 1'b0;
    if (younger_than_squash(index)) return 1'b0;
    return 1'b1;
  endfunction

  function void prepare_access(tb_uop uop);
    if (uop.ins.pointer) begin
      uop.va = uop.a_value();
    end else begin
      // An address register adds a dependency but leaves the address alone.
      uop.va = uop.location.va + (uop.a_value() ^ uop.a_value());
    end
    uop.pa      = dtlb.translate(uop.va);
    uop.device  = tb_is_device_pa(uop.pa);
    uop.operand = uop.b_value();
    if (home != null) uop.error_fills = home.error_fills_to(id, uop.pa[43:6]);
  endfunction

  function void issue();
    int order  [$];
    int loads;
    int stypes;
    loads  = 0;
    stypes = 0;
    foreach (rob[i]) if (issuable(rob[i], i)) order.push_back(i);
    order.shuffle();
    foreach (order[k]) begin
      tb_uop uop;
      int    slot;
      uop = rob[order[k]];
      if (rng.chance(knobs.issue_skip, 100)) continue;
      if (uop.is_load) begin
        if (loads == 2) continue;
        slot = rng.below(2);
        if (vif.core_ld_issue_valid[slot]) slot = 1 - slot;
        prepare_access(uop);
        vif.core_ld_issue_valid[slot]       = 1'b1;
        vif.core_ld_issue_lq_idx[5*slot+:5] = 5'(uop.lq_idx);
        vif.core_ld_issue_addr[44*slot+:44] = uop.pa;
        vif.core_ld_issue_size[2*slot+:2]   = 2'(uop.size);
        vif.core_ld_issue_signed[slot]      = uop.sign;
        vif.core_ld_issue_device[slot]      = uop.device;
        loads++;
      end else begin
        longint unsigned data;
        if (stypes == 1) continue;
        prepare_access(uop);
        data = uop.operand;
        if (uop.ins.op == OP_ST && rng.chance(knobs.junk_data, 100)) begin
          data = (data & tb_size_mask(uop.size)) | (rng.next() & ~tb_size_mask(uop.size));
        end
        vif.core_st_issue_valid  = 1'b1;
        vif.core_st_issue_sq_idx = 5'(uop.sq_idx);
        vif.core_st_issue_addr   = uop.pa;
        vif.core_st_issue_size   = 2'(uop.size);
        vif.core_st_issue_data   = data;
        vif.core_st_issue_device = uop.device;
        stypes++;
      end
      uop.issued      = 1'b1;
      uop.issue_cycle = cycle;
      note($sformatf("issue %s size %0d", uop.describe(), uop.size));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Device path hooks, called by the AXI model
  // --------------------------------------------------------------------------

  static function bit reads(tb_uop uop, bit [43:0] addr, int size);
    return uop.pa == addr && uop.size == size;
  endfunction

  // Reads come in program order, so a read of a removed load comes ahead of
  // the head's own read, and a removed load that does not match the read was
  // dropped before the bus. A read that matches both a removed load and the
  // waiting head is taken as the head's, until a second read of the head
  // shows that it was the removed load's.
  function void device_read(bit [43:0] addr, int size);
    tb_uop head;
    bit    head_waits;
    while (removed_reads.size() > 0 && !reads(removed_reads[0], addr, size))
      void'(removed_reads.pop_front());
    head       = (rob.size() > 0) ? rob[0] : null;
    head_waits = head != null && head.is_load && head.device && head.issued &&
        head.issue_cycle < cycle && reads(head, addr, size);

    // A further read of the head shows that the one before was a removed
    // load's, and this one may be another removed load's as well.
    if (head_waits && head.dev_read_shared) begin
      if (head.data_valid)
        fail($sformatf("device load took the data of a removed load's read: %s", head.describe()));
      head.dev_read_seen   = 1'b0;
      head.dev_read_shared = removed_reads.size() > 0;
      if (head.dev_read_shared) void'(removed_reads.pop_front());
      read_owner = head;
      return;
    end

    // Read of a removed load
    if (removed_reads.size() > 0 && !(head_waits && !head.dev_read_sent)) begin
      read_owner = removed_reads.pop_front();
      note($sformatf("AXI read of removed %s", read_owner.describe()));
      return;
    end

    if (!head_waits) begin
      if (head == null || !head.is_load || !head.device || !head.issued)
        fail($sformatf("AXI read of %h while the ROB head is not an issued device load", addr));
      else fail($sformatf("AXI read of %h size %0d for %s", addr, size, head.describe()));
      return;
    end
    if (head.dev_read_sent) fail($sformatf("second AXI read for %s", head.describe()));
    read_owner         = head;
    head.dev_read_sent = 1'b1;
    if (removed_reads.size() > 0) begin
      void'(removed_reads.pop_front());
      head.dev_read_shared = 1'b1;
    end
  endfunction

  // Data of a removed load's read goes nowhere.
  function void device_read_data(longint unsigned data, bit error);
    tb_uop owner;
    owner      = read_owner;
    read_owner = null;
    if (owner == null) begin
      fail("AXI read data with no read in flight");
      return;
    end
    if (index_of(owner) == TB_NONE) return;
    owner.dev_read_seen  = 1'b1;
    owner.dev_read_error = error;
    owner.dev_read_data  = data;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  function void drive_idle();
    vif.core_ld_alloc_valid      = '0;
    vif.core_ld_alloc_rob        = '0;
    vif.core_st_alloc_valid      = 1'b0;
    vif.core_st_alloc_rob        = '0;
    vif.core_st_alloc_type       = '0;
    vif.core_st_alloc_pos        = '0;
    vif.core_st_alloc_amo_op     = '0;
    vif.core_st_alloc_aq         = 1'b0;
    vif.core_st_alloc_rl         = 1'b0;
    vif.core_st_alloc_fence_pred = '0;
    vif.core_st_alloc_fence_succ = '0;
    vif.core_st_alloc_fence_tso  = 1'b0;
    vif.core_ld_issue_valid      = '0;
    vif.core_ld_issue_lq_idx     = '0;
    vif.core_ld_issue_addr       = '0;
    vif.core_ld_issue_size       = '0;
    vif.core_ld_issue_signed     = '0;
    vif.core_ld_issue_device     = '0;
    vif.core_st_issue_valid      = 1'b0;
    vif.core_st_issue_sq_idx     = '0;
    vif.core_st_issue_addr       = '0;
    vif.core_st_issue_size       = '0;
    vif.core_st_issue_data       = '0;
    vif.core_st_issue_device     = 1'b0;
    vif.core_retire_ld           = '0;
    vif.core_retire_st           = 1'b0;
    vif.core_rob_head            = (rob.size() > 0) ? rob[0].rob : next_tag;
    vif.core_flush_valid         = 1'b0;
    vif.core_flush_rob           = '0;
  endfunction

  function void step();
    bit flushed;
    cycle++;
    drive_idle();
    if (!vif.rst_n) begin
      if (rob.size() > 0 || ready_seen) discard();
      return;
    end
    if (!vif.lsu_core_ready) begin
      if (ready_seen) fail("lsu_core_ready fell outside reset");
      last_retire = cycle;
      return;
    end
    ready_seen = 1'b1;

    // Results of the previous cycle
    for (int port = 0; port < GRF_LD_PORTS; port++) begin
      if (vif.lsu_ld_data_valid[port]) take_load_data(port);
    end
    for (int port = 0; port < GRF_LD_PORTS; port++) begin
      if (vif.lsu_ld_cpl_valid[port]) take_load_cpl(port);
    end
    if (vif.lsu_st_cpl_valid) take_store_cpl();
    if (vif.lsu_squash_valid) take_squash();
    check_alloc_state();
    foreach (rob[i]) evaluate(rob[i]);

    // This cycle
    // Nothing is allocated in the cycle after a flush, which the unit spends
    // applying it, and a second flush comes there only from a directed test.
    if (flushed_last && second_flush_pc != TB_NONE) flushed = try_second_flush();
    else flushed = !flushed_last && try_flush();
    if (!flushed && flushed_last && flush_log != null && flush_log.flush_cycle == cycle - 1) begin
      apply_cycle_work();
    end else if (!flushed) begin
      retire();
      if (!flushed_last) allocate();
      issue();
    end
    if (flushed || flushed_last) begin
      last_ld_allocs = 0;
      last_st_allocs = 0;
    end
    flushed_before    = flushed_last;
    flushed_last      = flushed;
    expect_ssn[1]     = expect_ssn[0];
    expect_lq_tail[1] = expect_lq_tail[0];
    expect_sq_tail[1] = expect_sq_tail[0];
    expect_ssn[0]     = flushed ? flush_ssn : TB_NONE;
    expect_lq_tail[0] = flushed ? flush_lq_tail : TB_NONE;
    expect_sq_tail[0] = flushed ? flush_sq_tail : TB_NONE;

    if (!finished() && cycle - last_retire > TB_WATCHDOG_CYCLES) begin
      fail($sformatf(
           "no retirement for %0d cycles, ROB head %s",
           TB_WATCHDOG_CYCLES,
           (rob.size() > 0) ? rob[0].describe() : "empty"
           ));
      last_retire = cycle;
      hung        = 1'b1;
    end
  endfunction

endclass
