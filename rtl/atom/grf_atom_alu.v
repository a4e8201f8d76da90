// ============================================================================
// grf_atom_alu.v : RV64A AMO arithmetic
// ============================================================================

module grf_atom_alu (
    op,
    word,
    old_data,
    operand,
    result
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  input [3:0] op;
  input word;
  input [GRF_DATA_W-1:0] old_data;
  input [GRF_DATA_W-1:0] operand;
  output reg [GRF_DATA_W-1:0] result;

  localparam integer XW = GRF_DATA_W;
  localparam integer HW = GRF_DATA_W / 2;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------

  wire is_signed = (op == GRF_AMO_MIN) | (op == GRF_AMO_MAX);

  // Word operations run on the 64-bit datapath with operands extended from
  // bit 31, sign or zero as the compare needs; only the low half is kept.
  wire a_top = word ? (is_signed & old_data[HW-1]) : old_data[XW-1];
  wire b_top = word ? (is_signed & operand[HW-1]) : operand[XW-1];
  wire [XW-1:0] a = word ? {{HW{a_top}}, old_data[HW-1:0]} : old_data;
  wire [XW-1:0] b = word ? {{HW{b_top}}, operand[HW-1:0]} : operand;

  // --------------------------------------------------------------------------
  // Add and compare
  // --------------------------------------------------------------------------

  wire [XW-1:0] sum = a + b;

  // One extra bit carries the sign for signed compares and zero otherwise
  wire a_ext = is_signed & a[XW-1];
  wire b_ext = is_signed & b[XW-1];
  wire [XW:0] difference = {a_ext, a} - {b_ext, b};
  wire a_less = difference[XW];

  // --------------------------------------------------------------------------
  // Select
  // --------------------------------------------------------------------------

  reg [XW-1:0] wide;

  always @(*) begin
    case (op)
      GRF_AMO_SWAP: wide = b;
      GRF_AMO_ADD:  wide = sum;
      GRF_AMO_AND:  wide = a & b;
      GRF_AMO_OR:   wide = a | b;
      GRF_AMO_XOR:  wide = a ^ b;
      GRF_AMO_MIN:  wide = a_less ? a : b;
      GRF_AMO_MAX:  wide = a_less ? b : a;
      GRF_AMO_MINU: wide = a_less ? a : b;
      GRF_AMO_MAXU: wide = a_less ? b : a;
      default:      wide = b;
    endcase
  end

  always @(*) begin
    if (word) begin
      result = {{HW{wide[HW-1]}}, wide[HW-1:0]};
    end else begin
      result = wide;
    end
  end

endmodule
