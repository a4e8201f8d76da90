// ============================================================================
// tb_prog.svh
// Micro-op programs, litmus program files and random programs
// ============================================================================

typedef enum int {
  OP_LD,
  OP_ST,
  OP_AMO,
  OP_LR,
  OP_SC,
  OP_FENCE,
  OP_FENCE_TSO,
  OP_LI,
  OP_MV,
  OP_ALU,
  OP_BEQ,
  OP_BNE,
  OP_J
} tb_op_e;

typedef enum int {
  ALU_ADD,
  ALU_SUB,
  ALU_XOR,
  ALU_AND,
  ALU_OR
} tb_alu_e;

localparam int TB_REGS = 32;
localparam int TB_NONE = -1;

// ----------------------------------------------------------------------------
// Locations
// ----------------------------------------------------------------------------

// A location is one naturally sized cell of memory. Every access to a
// location uses the location's size and offset, so cells never overlap.
class tb_location;
  string           name;
  int              size;  // GRF_SIZE_*
  longint unsigned init;
  longint unsigned va;
  bit              device;
  bit              counter;  // written only by AMO add
  bit              poisoned;  // every fill of its line fails
  bit              flaky;  // fills of its line fail at random
  bit              bits;  // written only by AMO or and xor, one fresh bit each
  int              writes;  // values handed out so far

  function new(string name, int size, longint unsigned init);
    this.name = name;
    this.size = size;
    this.init = init;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Instructions
// ----------------------------------------------------------------------------

class tb_instr;
  tb_op_e op;
  tb_alu_e alu;
  int rd = TB_NONE;
  int loc = TB_NONE;
  int areg = TB_NONE;  // address register (dependency only)
  int src_reg = TB_NONE;
  longint unsigned src_imm;
  int a_reg = TB_NONE;
  longint unsigned a_imm;
  int b_reg = TB_NONE;
  longint unsigned b_imm;
  bit [3:0] amo;
  bit aq;
  bit rl;
  bit [3:0] pred;
  bit [3:0] succ;
  int target = TB_NONE;
  bit sign;
  bit pointer;  // address is the value of areg
  bit may_forward;  // an older store of this core writes the same location
  bit check;  // rd must equal expected_value at retirement
  longint unsigned expected_value;

  function tb_instr clone();
    tb_instr copy;
    copy = new this;
    return copy;
  endfunction

  function bit is_memory();
    return op inside {OP_LD, OP_ST, OP_AMO, OP_LR, OP_SC, OP_FENCE, OP_FENCE_TSO};
  endfunction

  function bit is_load();
    return op == OP_LD;
  endfunction

  function bit is_store_type();
    return op inside {OP_ST, OP_AMO, OP_LR, OP_SC, OP_FENCE, OP_FENCE_TSO};
  endfunction

  function string text();
    case (op)
      OP_LD:        return $sformatf("ld r%0d, L%0d", rd, loc);
      OP_ST:        return $sformatf("st L%0d", loc);
      OP_AMO:       return $sformatf("amo%0d r%0d, L%0d", amo, rd, loc);
      OP_LR:        return $sformatf("lr r%0d, L%0d", rd, loc);
      OP_SC:        return $sformatf("sc r%0d, L%0d", rd, loc);
      OP_FENCE:     return $sformatf("fence %b,%b", pred, succ);
      OP_FENCE_TSO: return "fence.tso";
      default:      return $sformatf("op%0d r%0d", op, rd);
    endcase
  endfunction
endclass

// ----------------------------------------------------------------------------
// Programs
// ----------------------------------------------------------------------------

// One test program: a list of locations shared by the cores and one
// instruction list per core. Litmus programs also name the registers and
// locations of their final state.
class tb_program;
  string      name;
  int         ncores;
  tb_location locs   [$];
  tb_instr    code   []                                                        [$];
  string      keys   [$];  // "c:rN" or a location name, in the checker's order

  function new(string name, int ncores);
    this.name   = name;
    this.ncores = ncores;
    code        = new[ncores];
  endfunction

  function int add_location(tb_location location);
    locs.push_back(location);
    return locs.size() - 1;
  endfunction

  function int find_location(string name);
    foreach (locs[i]) if (locs[i].name == name) return i;
    return TB_NONE;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Litmus program files
// ----------------------------------------------------------------------------

// The file holds one or more tests, each written by dv/tb/tb_litmus.py:
//   test NAME NCORES
//   loc NAME INIT_HEX SIZE
//   key KEY
//   core N
//   OP RD LOC AREG SRC_REG SRC_HEX A_REG A_HEX B_REG B_HEX AMO AQ RL PRED SUCC TARGET SIZE SIGN POINTER
//   end
class tb_prog_file;

  static function tb_op_e decode_op(string word, output tb_alu_e alu, output bit ok);
    ok  = 1'b1;
    alu = ALU_ADD;
    case (word)
      "ld":        return OP_LD;
      "st":        return OP_ST;
      "amo":       return OP_AMO;
      "lr":        return OP_LR;
      "sc":        return OP_SC;
      "fence":     return OP_FENCE;
      "fence.tso": return OP_FENCE_TSO;
      "li":        return OP_LI;
      "mv":        return OP_MV;
      "add": begin
        alu = ALU_ADD;
        return OP_ALU;
      end
      "sub": begin
        alu = ALU_SUB;
        return OP_ALU;
      end
      "xor": begin
        alu = ALU_XOR;
        return OP_ALU;
      end
      "and": begin
        alu = ALU_AND;
        return OP_ALU;
      end
      "or": begin
        alu = ALU_OR;
        return OP_ALU;
      end
      "beq":       return OP_BEQ;
      "bne":       return OP_BNE;
      "j":         return OP_J;
      default: begin
        ok = 1'b0;
        return OP_LI;
      end
    endcase
  endfunction

  static function bit read(string path, ref tb_program programs[$]);
    int        fd;
    string     line;
    string     word;
    string     name;
    int        count;
    int        number;
    int        core;
    tb_program prog;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("tb: cannot open program file %s", path);
      return 1'b0;
    end
    number = 0;
    core   = TB_NONE;
    prog   = null;
    while ($fgets(
        line, fd
    ) > 0) begin
      number++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      void'($sscanf(line, "%s", word));
      if (word == "test") begin
        int ncores;
        count = $sscanf(line, "test %s %d", name, ncores);
        if (count != 2) begin
          $error("tb: %s:%0d: bad test line", path, number);
          $fclose(fd);
          return 1'b0;
        end
        prog = new(name, ncores);
        core = TB_NONE;
      end else if (prog == null) begin
        $error("tb: %s:%0d: line before the first test", path, number);
        $fclose(fd);
        return 1'b0;
      end else if (word == "loc") begin
        string           loc_name;
        longint unsigned init;
        tb_location      location;
        int              size;
        count = $sscanf(line, "loc %s %h %d", loc_name, init, size);
        if (count != 3 || size < 0 || size > 3) begin
          $error("tb: %s:%0d: bad loc line", path, number);
          $fclose(fd);
          return 1'b0;
        end
        location = new(loc_name, size, init);
        void'(prog.add_location(location));
      end else if (word == "key") begin
        string key;
        void'($sscanf(line, "key %s", key));
        prog.keys.push_back(key);
      end else if (word == "core") begin
        count = $sscanf(line, "core %d", core);
        if (count != 1 || core < 0 || core >= prog.ncores) begin
          $error("tb: %s:%0d: bad core line", path, number);
          $fclose(fd);
          return 1'b0;
        end
      end else if (word == "end") begin
        programs.push_back(prog);
        prog = null;
      end else begin
        tb_instr         instr;
        tb_alu_e         alu;
        bit              ok;
        int              field [15];
        longint unsigned imm   [ 3];
        instr    = new();
        instr.op = decode_op(word, alu, ok);
        if (!ok || core == TB_NONE) begin
          $error("tb: %s:%0d: unknown line '%s'", path, number, word);
          $fclose(fd);
          return 1'b0;
        end
        count = $sscanf(
            line,
            "%s %d %d %d %d %h %d %h %d %h %d %d %d %d %d %d %d %d %d",
            word,
            field[0],
            field[1],
            field[2],
            field[3],
            imm[0],
            field[4],
            imm[1],
            field[5],
            imm[2],
            field[6],
            field[7],
            field[8],
            field[9],
            field[10],
            field[11],
            field[12],
            field[13],
            field[14]
        );
        if (count != 19) begin
          $error("tb: %s:%0d: %0d fields, expected 19", path, number, count);
          $fclose(fd);
          return 1'b0;
        end
        instr.alu     = alu;
        instr.rd      = field[0];
        instr.loc     = field[1];
        instr.areg    = field[2];
        instr.src_reg = field[3];
        instr.src_imm = imm[0];
        instr.a_reg   = field[4];
        instr.a_imm   = imm[1];
        instr.b_reg   = field[5];
        instr.b_imm   = imm[2];
        instr.amo     = field[6][3:0];
        instr.aq      = field[7][0];
        instr.rl      = field[8][0];
        instr.pred    = field[9][3:0];
        instr.succ    = field[10][3:0];
        instr.target  = field[11];
        instr.sign    = field[13][0];
        instr.pointer = field[14][0];
        if (instr.loc >= prog.locs.size()) begin
          $error("tb: %s:%0d: location %0d out of range", path, number, instr.loc);
          $fclose(fd);
          return 1'b0;
        end
        if (instr.loc >= 0) begin
          if (field[12] != prog.locs[instr.loc].size) begin
            $error("tb: %s:%0d: size differs from the location's", path, number);
            $fclose(fd);
            return 1'b0;
          end
        end
        prog.code[core].push_back(instr);
      end
    end
    $fclose(fd);
    if (prog != null) begin
      $error("tb: %s: test %s has no end line", path, prog.name);
      return 1'b0;
    end
    return 1'b1;
  endfunction

endclass
