// ============================================================================
// tb_grf_atom_ref.svh : reference AMO, load and strobe functions
// ============================================================================

localparam logic [3:0] AMO_SWAP = 4'd0;
localparam logic [3:0] AMO_ADD = 4'd1;
localparam logic [3:0] AMO_AND = 4'd2;
localparam logic [3:0] AMO_OR = 4'd3;
localparam logic [3:0] AMO_XOR = 4'd4;
localparam logic [3:0] AMO_MIN = 4'd5;
localparam logic [3:0] AMO_MAX = 4'd6;
localparam logic [3:0] AMO_MINU = 4'd7;
localparam logic [3:0] AMO_MAXU = 4'd8;

localparam logic [1:0] SZ_B = 2'd0;
localparam logic [1:0] SZ_H = 2'd1;
localparam logic [1:0] SZ_W = 2'd2;
localparam logic [1:0] SZ_D = 2'd3;

localparam logic [1:0] EXC_NONE = 2'd0;
localparam logic [1:0] EXC_MISALIGN = 2'd1;
localparam logic [1:0] EXC_ACCESS = 2'd2;

// RV64A semantics on 32-bit or 64-bit integers, written separately for each
// width; the result of a word operation is sign-extended.
function automatic logic [63:0] ref_amo(logic [3:0] op, bit word, logic [63:0] mem_value,
                                        logic [63:0] operand);
  if (word) begin
    int          sa = int'(mem_value[31:0]);
    int          sb = int'(operand[31:0]);
    int unsigned ua = mem_value[31:0];
    int unsigned ub = operand[31:0];
    int          r;
    case (op)
      AMO_SWAP: r = sb;
      AMO_ADD:  r = sa + sb;
      AMO_AND:  r = sa & sb;
      AMO_OR:   r = sa | sb;
      AMO_XOR:  r = sa ^ sb;
      AMO_MIN:  r = (sa < sb) ? sa : sb;
      AMO_MAX:  r = (sa > sb) ? sa : sb;
      AMO_MINU: r = int'((ua < ub) ? ua : ub);
      AMO_MAXU: r = int'((ua > ub) ? ua : ub);
      default:  r = sb;
    endcase
    return {{32{r[31]}}, r};
  end else begin
    longint          sa = longint'(mem_value);
    longint          sb = longint'(operand);
    longint unsigned ua = mem_value;
    longint unsigned ub = operand;
    longint          r;
    case (op)
      AMO_SWAP: r = sb;
      AMO_ADD:  r = sa + sb;
      AMO_AND:  r = sa & sb;
      AMO_OR:   r = sa | sb;
      AMO_XOR:  r = sa ^ sb;
      AMO_MIN:  r = (sa < sb) ? sa : sb;
      AMO_MAX:  r = (sa > sb) ? sa : sb;
      AMO_MINU: r = longint'((ua < ub) ? ua : ub);
      AMO_MAXU: r = longint'((ua > ub) ? ua : ub);
      default:  r = sb;
    endcase
    return r;
  end
endfunction

function automatic int size_bytes(logic [1:0] size);
  return 1 << size;
endfunction

function automatic logic [7:0] size_strobe(logic [1:0] size, logic [2:0] offset);
  logic [7:0] mask;
  mask = 8'((16'(1) << size_bytes(size)) - 1);
  return mask << offset;
endfunction

// Value a load of the given size reads from a dword, extended
function automatic logic [63:0] ref_load(logic [63:0] dword, logic [2:0] offset, logic [1:0] size,
                                         bit sgn);
  logic [63:0] shifted;
  shifted = dword >> (8 * offset);
  case (size)
    SZ_B: return sgn ? {{56{shifted[7]}}, shifted[7:0]} : {56'd0, shifted[7:0]};
    SZ_H: return sgn ? {{48{shifted[15]}}, shifted[15:0]} : {48'd0, shifted[15:0]};
    SZ_W: return sgn ? {{32{shifted[31]}}, shifted[31:0]} : {32'd0, shifted[31:0]};
    default: return shifted;
  endcase
endfunction

// Dword after a store of the low bytes of value at offset
function automatic logic [63:0] ref_merge(logic [63:0] dword, logic [2:0] offset, logic [1:0] size,
                                          logic [63:0] value);
  logic [63:0] result;
  result = dword;
  for (int b = 0; b < size_bytes(size); b++) begin
    result[8*(offset+b)+:8] = value[8*b+:8];
  end
  return result;
endfunction
