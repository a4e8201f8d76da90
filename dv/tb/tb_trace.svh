// ============================================================================
// tb_trace.svh
// Trace of retired memory operations and the home's write order
// ============================================================================

function automatic longint unsigned tb_amo_result(bit [3:0] op, longint unsigned old,
                                                  longint unsigned operand, int size);
  longint unsigned mask;
  longint          a;
  longint          b;
  mask    = tb_size_mask(size);
  old     = old & mask;
  operand = operand & mask;
  a       = (size == GRF_SIZE_W) ? longint'(int'(old[31:0])) : longint'(old);
  b       = (size == GRF_SIZE_W) ? longint'(int'(operand[31:0])) : longint'(operand);
  case (op)
    GRF_AMO_SWAP: return operand;
    GRF_AMO_ADD:  return (old + operand) & mask;
    GRF_AMO_AND:  return old & operand;
    GRF_AMO_OR:   return old | operand;
    GRF_AMO_XOR:  return old ^ operand;
    GRF_AMO_MIN:  return ((a < b) ? old : operand);
    GRF_AMO_MAX:  return ((a > b) ? old : operand);
    GRF_AMO_MINU: return ((old < operand) ? old : operand);
    GRF_AMO_MAXU: return ((old > operand) ? old : operand);
    default:      return operand;
  endcase
endfunction

function automatic string tb_amo_name(bit [3:0] op);
  case (op)
    GRF_AMO_SWAP: return "swap";
    GRF_AMO_ADD:  return "add";
    GRF_AMO_AND:  return "and";
    GRF_AMO_OR:   return "or";
    GRF_AMO_XOR:  return "xor";
    GRF_AMO_MIN:  return "min";
    GRF_AMO_MAX:  return "max";
    GRF_AMO_MINU: return "minu";
    GRF_AMO_MAXU: return "maxu";
    default:      return "bad";
  endcase
endfunction

function automatic string tb_fence_set(bit [3:0] bits);
  string text;
  text = "";
  if (bits[GRF_FENCE_I]) text = {text, "i"};
  if (bits[GRF_FENCE_O]) text = {text, "o"};
  if (bits[GRF_FENCE_R]) text = {text, "r"};
  if (bits[GRF_FENCE_W]) text = {text, "w"};
  return (text == "") ? "-" : text;
endfunction

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------

class tb_event;
  int                     core;
  int                     po;
  string                  kind;
  bit              [43:0] addr;
  int                     size;
  bit                     reads;
  bit                     writes;
  bit                     io;
  bit                     sc_ok;
  longint unsigned        rvalue;
  longint unsigned        wvalue;
  string                  amo;
  bit                     aq;
  bit                     rl;
  bit              [ 3:0] pred;
  bit              [ 3:0] succ;
  int                     addr_dep[$];
  int                     data_dep[$];
  int                     ctrl_dep[$];
endclass

class tb_log_entry;
  tb_line_t      line;
  int            core;
  tb_line_data_t data;
endclass

// ----------------------------------------------------------------------------
// Trace
// ----------------------------------------------------------------------------

class tb_trace;

  typedef struct {
    bit [43:0]       addr;
    int              size;
    longint unsigned value;
  } init_t;

  int          ncores;
  tb_event     events         [        $];
  tb_log_entry log            [        $];
  init_t       inits          [        $];
  int          po             [       ];
  bit          dropped        [tb_line_t];
  int          kept;
  int          mark;
  bit          initialised[bit             [43:0]];
  string       model                                = "tso";
  bit          keep_ctrl                            = 1'b1;

  function new(int ncores);
    this.ncores = ncores;
    po          = new[ncores];
  endfunction

  // Operations on lines whose fills always fail never perform, and flaky
  // lines are only read, so neither is given to the checker. Device
  // accesses go in with io=1, which the checker skips.
  function bit excluded(tb_uop uop);
    return uop.location != null && (uop.location.poisoned || uop.location.flaky && uop.ins.op != OP_LD);
  endfunction

  function void retire(int core, tb_uop uop, tb_uop addr_taint[$], tb_uop data_taint[$],
                       tb_uop ctrl_taint[$]);
    tb_event ev;
    if (excluded(uop)) return;
    ev           = new();
    ev.core      = core;
    ev.po        = po[core]++;
    ev.addr      = uop.pa;
    ev.size      = uop.size;
    ev.io        = uop.device;
    ev.aq        = uop.ins.aq;
    ev.rl        = uop.ins.rl;
    ev.pred      = uop.ins.pred;
    ev.succ      = uop.ins.succ;
    uop.trace_po = ev.po;
    case (uop.ins.op)
      OP_LD: begin
        ev.kind   = "ld";
        ev.reads  = 1'b1;
        ev.rvalue = uop.data & tb_size_mask(uop.size);
      end
      OP_ST: begin
        ev.kind   = "st";
        ev.writes = 1'b1;
        ev.wvalue = uop.operand & tb_size_mask(uop.size);
      end
      OP_AMO: begin
        ev.kind   = "amo";
        ev.amo    = tb_amo_name(uop.ins.amo);
        ev.reads  = 1'b1;
        ev.writes = 1'b1;
        ev.rvalue = uop.cpl_data & tb_size_mask(uop.size);
        ev.wvalue = uop.operand & tb_size_mask(uop.size);
      end
      OP_LR: begin
        ev.kind   = "lr";
        ev.reads  = 1'b1;
        ev.rvalue = uop.cpl_data & tb_size_mask(uop.size);
      end
      OP_SC: begin
        ev.kind   = "sc";
        ev.sc_ok  = uop.cpl_data == 0;
        ev.writes = 1'b1;
        ev.wvalue = uop.operand & tb_size_mask(uop.size);
      end
      OP_FENCE: ev.kind = "fence";
      default:  ev.kind = "fence.tso";
    endcase
    foreach (addr_taint[i]) ev.addr_dep.push_back(addr_taint[i].trace_po);
    foreach (data_taint[i]) ev.data_dep.push_back(data_taint[i].trace_po);
    if (keep_ctrl) foreach (ctrl_taint[i]) ev.ctrl_dep.push_back(ctrl_taint[i].trace_po);
    events.push_back(ev);
  endfunction

  function void initial_value(bit [43:0] addr, int size, longint unsigned value);
    init_t entry;
    if (value == 0 || initialised.exists(addr)) return;
    initialised[addr] = 1'b1;
    entry.addr = addr;
    entry.size = size;
    entry.value = value;
    inits.push_back(entry);
  endfunction

  function void log_data(tb_line_t line, int core, tb_line_data_t data);
    tb_log_entry entry;
    entry      = new();
    entry.line = line;
    entry.core = core;
    entry.data = data;
    log.push_back(entry);
  endfunction

  // A system reset loses dirty data, so the run is checked from the reset on.
  function void restart();
    events.delete();
    log.delete();
    inits.delete();
    initialised.delete();
    mark = 0;
    foreach (po[c]) po[c] = 0;
  endfunction

  // A unit reset alone loses that unit's dirty lines. Its events and every
  // record of the lines it touched are left out; the test keeps its lines
  // private to it.
  // Events before the mark stay in the trace when one unit is reset.
  function void set_mark();
    mark = events.size();
  endfunction

  function void drop_core(int core);
    for (int i = events.size() - 1; i >= mark; i--) begin
      if (events[i].core == core) begin
        if (!(events[i].kind inside {"fence", "fence.tso"}) && !events[i].io) begin
          dropped[events[i].addr[43:6]] = 1'b1;
        end
        events.delete(i);
      end
    end
  endfunction

  static function string po_list(int pos[$]);
    string text;
    text = "";
    foreach (pos[i]) text = {text, (i == 0) ? "" : ",", $sformatf("%0d", pos[i])};
    return text;
  endfunction

  function string format(tb_event ev);
    string text;
    if (ev.kind == "fence")
      return $sformatf(
          "fence core=%0d po=%0d pred=%s succ=%s",
          ev.core,
          ev.po,
          tb_fence_set(
              ev.pred
          ),
          tb_fence_set(
              ev.succ
          )
      );
    if (ev.kind == "fence.tso") return $sformatf("fence.tso core=%0d po=%0d", ev.core, ev.po);
    text = $sformatf("%s core=%0d po=%0d addr=0x%0h size=%0d", ev.kind, ev.core, ev.po, ev.addr,
                     1 << ev.size);
    if (ev.kind == "amo") text = {text, " op=", ev.amo};
    if (ev.reads) text = {text, $sformatf(" rdata=0x%0h", ev.rvalue)};
    if (ev.writes) text = {text, $sformatf(" wdata=0x%0h", ev.wvalue)};
    if (ev.kind == "sc") text = {text, $sformatf(" ok=%0d", ev.sc_ok)};
    if (ev.kind inside {"amo", "lr", "sc"}) begin
      if (ev.aq) text = {text, " aq=1"};
      if (ev.rl) text = {text, " rl=1"};
    end
    if (ev.io) text = {text, " io=1"};
    if (ev.addr_dep.size() > 0) text = {text, " addr_dep=", po_list(ev.addr_dep)};
    if (ev.data_dep.size() > 0) text = {text, " data_dep=", po_list(ev.data_dep)};
    if (ev.ctrl_dep.size() > 0) text = {text, " ctrl_dep=", po_list(ev.ctrl_dep)};
    return text;
  endfunction

  // The events of each core in program order, the initial values, and the
  // line records the home made whenever a line's data came back to it
  function bit write(string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $error("tb: cannot write trace %s", path);
      return 1'b0;
    end
    $fdisplay(fd, "# cores %0d, checked as %s", ncores, model);
    foreach (inits[i]) begin
      if (dropped.exists(inits[i].addr[43:6])) continue;
      $fdisplay(fd, "init addr=0x%0h size=%0d value=0x%0h", inits[i].addr, 1 << inits[i].size,
                inits[i].value);
    end
    kept = 0;
    foreach (events[i]) begin
      tb_event ev;
      ev = events[i];
      if (!ev.io && !(ev.kind inside {"fence", "fence.tso"}) && dropped.exists(ev.addr[43:6]))
        continue;
      kept++;
      $fdisplay(fd, "%s", format(ev));
    end
    foreach (log[i]) begin
      if (dropped.exists(log[i].line)) continue;
      $fdisplay(fd, "line addr=0x%0h data=0x%0h", {log[i].line, 6'b0}, log[i].data);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

endclass
