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
  localparam integer LEVELS = 6;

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

  // Both carry chains are written as Kogge-Stone prefix trees, because
  // synthesis maps a plain adder to a ripple chain that fills the cycle.
  // A signed compare is an unsigned one with both sign bits inverted, and
  // a is less than b exactly when a + ~b + 1 has no carry out.
  wire [XW-1:0] flip = {is_signed, {(XW - 1) {1'b0}}};
  wire [XW-1:0] a_cmp = a ^ flip;
  wire [XW-1:0] b_cmp = ~(b ^ flip);

  wire [XW-1:0] sum_g[0:LEVELS];
  wire [XW-1:0] sum_p[0:LEVELS];
  wire [XW-1:0] cmp_g[0:LEVELS];
  wire [XW-1:0] cmp_p[0:LEVELS];

  assign sum_g[0] = a & b;
  assign sum_p[0] = a ^ b;
  assign cmp_g[0] = a_cmp & b_cmp;
  assign cmp_p[0] = a_cmp | b_cmp;

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer DISTANCE = 1 << level;
      assign sum_g[level+1] = sum_g[level] |
                              (sum_p[level] & {sum_g[level][XW-1-DISTANCE:0], {DISTANCE{1'b0}}});
      assign sum_p[level+1] = sum_p[level] & {sum_p[level][XW-1-DISTANCE:0], {DISTANCE{1'b1}}};
      assign cmp_g[level+1] = cmp_g[level] |
                              (cmp_p[level] & {cmp_g[level][XW-1-DISTANCE:0], {DISTANCE{1'b0}}});
      assign cmp_p[level+1] = cmp_p[level] & {cmp_p[level][XW-1-DISTANCE:0], {DISTANCE{1'b1}}};
    end
  endgenerate

  wire [XW-1:0] sum = sum_p[0] ^ {sum_g[LEVELS][XW-2:0], 1'b0};
  wire a_less = ~(cmp_g[LEVELS][XW-1] | cmp_p[LEVELS][XW-1]);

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
