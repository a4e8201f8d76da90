// ============================================================================
// tb_gen.svh
// Random and directed program generation
// ============================================================================

class tb_gen_knobs;
  int ops = 400;  // random ops per core
  int hot_lines = 4;  // lines every core hammers
  int warm_lines = 24;  // lines shared at a lower rate
  int private_lines = 8;  // lines of one core
  int hot_pct = 35;
  int warm_pct = 40;
  int w_load = 40;
  int w_store = 30;
  int w_amo = 5;
  int w_lrsc = 3;
  int w_fence = 4;
  int w_fence_tso = 1;
  int w_device = 0;
  int dep_pct = 15;  // loads whose address waits on an older load
  int poison_lines = 0;
  int flaky_lines = 0;
  bit private_only[];  // per core: no shared line
  bit same_set;  // every line in one cache set
endclass

class tb_gen;

  tb_rand      rng;
  tb_dtlb      dtlb;
  tb_gen_knobs knobs;

  // Pools of location indices
  int          hot     [ $];
  int          warm    [ $];
  int          priv    [ ]  [$];
  int          counters[ $];
  int          bitlocs [ $];
  int          poison  [ $];
  int          flaky   [ $];
  int          device  [ ]  [$];
  int          drain   [];

  function new(tb_rand rng, tb_dtlb dtlb);
    this.rng  = rng;
    this.dtlb = dtlb;
    knobs     = new();
  endfunction

  // --------------------------------------------------------------------------
  // Locations
  // --------------------------------------------------------------------------

  function int add(tb_program prog, string name, int size, longint unsigned va);
    tb_location location;
    location    = new(name, size, 0);
    location.va = va;
    return prog.add_location(location);
  endfunction

  // One line cut into cells of one or several sizes
  function void add_line(tb_program prog, string prefix, longint unsigned va, ref int pool[$]);
    int layout;
    layout = rng.below(3);
    case (layout)
      0:
      for (int k = 0; k < 8; k++)
      pool.push_back(add(prog, $sformatf("%s_d%0d", prefix, k), GRF_SIZE_D, va + 8 * k));
      1: begin
        for (int k = 0; k < 4; k++)
        pool.push_back(add(prog, $sformatf("%s_w%0d", prefix, k), GRF_SIZE_W, va + 4 * k));
        for (int k = 0; k < 8; k++)
        pool.push_back(add(prog, $sformatf("%s_h%0d", prefix, k), GRF_SIZE_H, va + 16 + 2 * k));
        for (int k = 0; k < 16; k++)
        pool.push_back(add(prog, $sformatf("%s_b%0d", prefix, k), GRF_SIZE_B, va + 32 + k));
        for (int k = 0; k < 2; k++)
        pool.push_back(add(prog, $sformatf("%s_d%0d", prefix, k), GRF_SIZE_D, va + 48 + 8 * k));
      end
      default:
      for (int k = 0; k < 16; k++)
      pool.push_back(add(prog, $sformatf("%s_w%0d", prefix, k), GRF_SIZE_W, va + 4 * k));
    endcase
  endfunction

  // Lines are taken from fresh pages at random offsets, or at one offset
  // when every line must fall in one set.
  function longint unsigned fresh_line();
    return dtlb.fresh_page() + 64 * (knobs.same_set ? 21 : rng.below(64));
  endfunction

  function void add_drain(tb_program prog);
    drain = new[prog.ncores];
    for (int c = 0; c < prog.ncores; c++) begin
      drain[c] = add(prog, $sformatf("drain%0d", c), GRF_SIZE_D, fresh_line());
    end
  endfunction

  function void build_pools(tb_program prog, bit devices);
    hot.delete();
    warm.delete();
    counters.delete();
    bitlocs.delete();
    poison.delete();
    flaky.delete();
    priv   = new[prog.ncores];
    device = new[prog.ncores];
    for (int k = 0; k < knobs.hot_lines; k++)
    add_line(prog, $sformatf("hot%0d", k), fresh_line(), hot);
    for (int k = 0; k < knobs.warm_lines; k++)
    add_line(prog, $sformatf("warm%0d", k), fresh_line(), warm);
    for (int c = 0; c < prog.ncores; c++) begin
      for (int k = 0; k < knobs.private_lines; k++) begin
        add_line(prog, $sformatf("p%0d_%0d", c, k), fresh_line(), priv[c]);
      end
    end
    for (int k = 0; k < 2; k++) begin
      int index;
      index = add(prog, $sformatf("count%0d", k), (k == 0) ? GRF_SIZE_D : GRF_SIZE_W, fresh_line());
      prog.locs[index].counter = 1'b1;
      counters.push_back(index);
      index = add(prog, $sformatf("bits%0d", k), GRF_SIZE_D, fresh_line() + 8);
      prog.locs[index].bits = 1'b1;
      bitlocs.push_back(index);
    end
    for (int k = 0; k < knobs.poison_lines; k++) begin
      int first;
      first = poison.size();
      add_line(prog, $sformatf("poison%0d", k), fresh_line(), poison);
      for (int i = first; i < poison.size(); i++) prog.locs[poison[i]].poisoned = 1'b1;
    end
    for (int k = 0; k < knobs.flaky_lines; k++) begin
      int first;
      first = flaky.size();
      add_line(prog, $sformatf("flaky%0d", k), fresh_line(), flaky);
      for (int i = first; i < flaky.size(); i++) prog.locs[flaky[i]].flaky = 1'b1;
    end
    if (devices) begin
      for (int c = 0; c < prog.ncores; c++) begin
        for (int k = 0; k < 8; k++) begin
          int size;
          int index;
          size = rng.below(4);
          index = add(
              prog,
              $sformatf(
                  "dev%0d_%0d", c, k
              ),
              size,
              TB_DEVICE_VA_BASE + 64'h1_0000 * c + 8 * k + tb_size_bytes(
                  size
              ) * rng.below(
                  8 >> size)
          );
          prog.locs[index].device = 1'b1;
          device[c].push_back(index);
        end
      end
    end
    add_drain(prog);
  endfunction

  // --------------------------------------------------------------------------
  // Values
  // --------------------------------------------------------------------------

  // Stores to one location never repeat a value, so the checker can tell
  // which store every load read.
  function bit can_store(tb_location location);
    if (location.counter || location.bits || location.device) return 1'b0;
    if (location.size == GRF_SIZE_B) return location.writes < 255;
    if (location.size == GRF_SIZE_H) return location.writes < 65535;
    return 1'b1;
  endfunction

  function longint unsigned unique_value(tb_location location);
    longint unsigned value;
    location.writes++;
    value = longint'(location.writes) | (rng.next() << 16);
    return value & tb_size_mask(location.size);
  endfunction

  // --------------------------------------------------------------------------
  // Instructions
  // --------------------------------------------------------------------------

  function tb_instr make(tb_op_e op, int rd, int loc);
    tb_instr instr;
    instr     = new();
    instr.op  = op;
    instr.rd  = rd;
    instr.loc = loc;
    return instr;
  endfunction

  function tb_instr load(int rd, int loc, bit sign);
    tb_instr instr;
    instr      = make(OP_LD, rd, loc);
    instr.sign = sign;
    return instr;
  endfunction

  function tb_instr store(int loc, longint unsigned value);
    tb_instr instr;
    instr         = make(OP_ST, TB_NONE, loc);
    instr.src_imm = value;
    return instr;
  endfunction

  function tb_instr fence(bit [3:0] pred, bit [3:0] succ);
    tb_instr instr;
    instr      = make(OP_FENCE, TB_NONE, TB_NONE);
    instr.pred = pred;
    instr.succ = succ;
    return instr;
  endfunction

  function tb_instr atomic(tb_op_e op, bit [3:0] amo, int rd, int loc, longint unsigned operand);
    tb_instr instr;
    instr         = make(op, rd, loc);
    instr.amo     = amo;
    instr.src_imm = operand;
    instr.aq      = rng.chance(1, 3);
    instr.rl      = rng.chance(1, 3);
    return instr;
  endfunction

  // Fence and load that complete only once every older store has
  function void add_epilogue(tb_program prog, int core);
    prog.code[core].push_back(fence(4'b0011, 4'b0011));
    prog.code[core].push_back(load(31, drain[core], 1'b0));
  endfunction

  function int pick(int pool[$]);
    return pool[rng.below(pool.size())];
  endfunction

  function int pick_data(tb_program prog, int core, bit for_store, bit word_or_dword);
    for (int tries = 0; tries < 32; tries++) begin
      int         roll;
      int         loc;
      tb_location location;
      roll = rng.below(100);
      if (knobs.private_only.size() > core && knobs.private_only[core]) loc = pick(priv[core]);
      else if (roll < knobs.hot_pct && hot.size() > 0) loc = pick(hot);
      else if (roll < knobs.hot_pct + knobs.warm_pct && warm.size() > 0) loc = pick(warm);
      else loc = pick(priv[core]);
      location = prog.locs[loc];
      if (word_or_dword && !(location.size inside {GRF_SIZE_W, GRF_SIZE_D})) continue;
      if (for_store && !can_store(location)) continue;
      return loc;
    end
    return TB_NONE;
  endfunction

  function void random_core(tb_program prog, int core);
    int weights[] = '{
        knobs.w_load,
        knobs.w_store,
        knobs.w_amo,
        knobs.w_lrsc,
        knobs.w_fence,
        knobs.w_fence_tso,
        knobs.w_device,
        (knobs.poison_lines + knobs.flaky_lines > 0) ? 6 : 0
    };
    int next_rd;
    int last_load_rd;
    bit alone;
    next_rd      = 1;
    last_load_rd = TB_NONE;
    alone        = knobs.private_only.size() > core && knobs.private_only[core];
    for (int n = 0; n < knobs.ops; n++) begin
      int kind;
      int loc;
      kind = rng.weighted(weights);
      case (kind)
        0: begin
          tb_instr instr;
          if (!alone && rng.chance(1, 10)) begin
            if (rng.chance(1, 2)) loc = pick(counters);
            else loc = pick(bitlocs);
          end else begin
            loc = pick_data(prog, core, 1'b0, 1'b0);
          end
          instr = load(next_rd, loc, rng.chance(1, 2));
          if (last_load_rd != TB_NONE && rng.chance(knobs.dep_pct, 100)) instr.areg = last_load_rd;
          last_load_rd = next_rd;
          next_rd      = (next_rd % 29) + 1;
          prog.code[core].push_back(instr);
        end
        1: begin
          loc = pick_data(prog, core, 1'b1, 1'b0);
          if (loc != TB_NONE) prog.code[core].push_back(store(loc, unique_value(prog.locs[loc])));
        end
        2: begin
          int roll;
          roll = rng.below(10);
          if (roll < 5 || alone) begin
            loc = pick_data(prog, core, 1'b1, 1'b1);
            if (loc != TB_NONE) begin
              prog.code[core].push_back(
                  atomic(OP_AMO, GRF_AMO_SWAP, next_rd, loc, unique_value(prog.locs[loc])));
            end
          end else if (roll < 8) begin
            loc = pick(counters);
            prog.code[core].push_back(atomic(OP_AMO, GRF_AMO_ADD, next_rd, loc, 1));
          end else begin
            loc = pick(bitlocs);
            if (prog.locs[loc].writes < 64) begin
              prog.code[core].push_back(atomic(
                                        OP_AMO,
                                        rng.chance(
                                            1, 2
                                        ) ? GRF_AMO_OR : GRF_AMO_XOR,
                                        next_rd,
                                        loc,
                                        64'd1 << prog.locs[loc].writes
                                        ));
              prog.locs[loc].writes++;
            end
          end
          next_rd = (next_rd % 29) + 1;
        end
        3: begin
          loc = pick_data(prog, core, 1'b1, 1'b1);
          if (loc != TB_NONE) begin
            prog.code[core].push_back(atomic(OP_LR, 0, next_rd, loc, 0));
            if (rng.chance(1, 4))
              prog.code[core].push_back(load(30, pick_data(prog, core, 1'b0, 1'b0), 1'b0));
            prog.code[core].push_back(atomic(OP_SC, 0, 30, loc, unique_value(prog.locs[loc])));
            next_rd = (next_rd % 29) + 1;
          end
        end
        4: begin
          bit [3:0] pred;
          bit [3:0] succ;
          pred = 4'(rng.range(1, 3));
          succ = 4'(rng.range(1, 3));
          if (knobs.w_device > 0) begin
            pred[GRF_FENCE_I] = rng.chance(1, 3);
            pred[GRF_FENCE_O] = rng.chance(1, 3);
            succ[GRF_FENCE_I] = rng.chance(1, 3);
            succ[GRF_FENCE_O] = rng.chance(1, 3);
          end
          prog.code[core].push_back(fence(pred, succ));
        end
        5: prog.code[core].push_back(make(OP_FENCE_TSO, TB_NONE, TB_NONE));
        6: begin
          loc = pick(device[core]);
          if (rng.chance(1, 2)) begin
            prog.code[core].push_back(load(next_rd, loc, rng.chance(1, 2)));
            next_rd = (next_rd % 29) + 1;
          end else begin
            prog.code[core].push_back(store(loc, rng.next() & tb_size_mask(prog.locs[loc].size)));
          end
        end
        default: begin
          int roll;
          roll = rng.below(10);
          if (flaky.size() > 0 && (roll < 5 || poison.size() == 0)) begin
            prog.code[core].push_back(load(next_rd, pick(flaky), 1'b0));
          end else begin
            loc = pick(poison);
            if (roll < 7) begin
              prog.code[core].push_back(load(next_rd, loc, 1'b0));
              for (int i = 0; i < prog.code[core].size(); i++) begin
                if (prog.code[core][i].op == OP_ST && prog.code[core][i].loc == loc)
                  prog.code[core][$].may_forward = 1'b1;
              end
            end else if (roll < 9) begin
              prog.code[core].push_back(store(loc, rng.next()));
            end else if (prog.locs[loc].size inside {GRF_SIZE_W, GRF_SIZE_D}) begin
              case (rng.below(
                  3
              ))
                0: prog.code[core].push_back(atomic(OP_AMO, GRF_AMO_ADD, next_rd, loc, 1));
                1: prog.code[core].push_back(atomic(OP_LR, 0, next_rd, loc, 0));
                default: prog.code[core].push_back(atomic(OP_SC, 0, next_rd, loc, 1));
              endcase
            end
          end
          next_rd = (next_rd % 29) + 1;
        end
      endcase
    end
    add_epilogue(prog, core);
  endfunction

  function tb_program random_program(string name, int ncores, bit devices);
    tb_program prog;
    prog = new(name, ncores);
    build_pools(prog, devices);
    for (int c = 0; c < ncores; c++) random_core(prog, c);
    return prog;
  endfunction

  // --------------------------------------------------------------------------
  // Directed programs
  // --------------------------------------------------------------------------

  // Every AMO of every size on a location of one core, with operands that
  // always change the value, followed by a load. The sequential result of
  // each is computed here and checked at retirement.
  function void amo_sequence(tb_program prog, int core);
    for (int size = GRF_SIZE_W; size <= GRF_SIZE_D; size++) begin
      int              loc;
      longint unsigned value;
      bit              seen  [longint unsigned];
      loc = add(prog, $sformatf("amo%0d_%0d", core, size), size, fresh_line() + 8);
      value = 0;
      seen[value] = 1'b1;
      for (int round = 0; round < 3; round++) begin
        for (int op = 0; op <= GRF_AMO_MAXU; op++) begin
          tb_instr         instr;
          longint unsigned operand;
          longint unsigned result;
          int              tries;
          tries = 0;
          do begin
            operand = rng.next();
            if (rng.chance(1, 2)) operand = operand ^ (64'd1 << (8 * tb_size_bytes(size) - 1));
            if (op == GRF_AMO_AND) operand = ~(64'd1 << rng.below(8 * tb_size_bytes(size)));
            result = tb_amo_result(4'(op), value, operand, size);
            tries++;
          end while (seen.exists(
              result
          ) && tries < 64);
          if (seen.exists(result)) continue;
          seen[result]         = 1'b1;
          instr                = atomic(OP_AMO, 4'(op), 5, loc, operand);
          instr.check          = 1'b1;
          instr.expected_value = tb_extend(value, size, 1'b1);
          prog.code[core].push_back(instr);
          instr                = load(6, loc, 1'b0);
          instr.check          = 1'b1;
          instr.expected_value = result;
          prog.code[core].push_back(instr);
          value = result;
        end
      end
    end
  endfunction

endclass
