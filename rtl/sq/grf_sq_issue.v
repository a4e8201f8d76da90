// ============================================================================
// grf_sq_issue.v : store issue decode, byte lanes and exceptions
// ============================================================================

module grf_sq_issue (
    op_type,
    offset,
    size,
    data,
    device,
    mask,
    lanes,
    exc,
    has_data,
    completes,
    cacheable,
    writes
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer XW = GRF_DATA_W;
  localparam integer BYTES = GRF_DW_BYTES;

  input [2:0] op_type;
  input [2:0] offset;
  input [1:0] size;
  input [XW-1:0] data;
  input device;
  output [BYTES-1:0] mask;
  output [XW-1:0] lanes;
  output reg [1:0] exc;
  output has_data;
  output completes;
  output cacheable;
  output writes;

  // --------------------------------------------------------------------------
  // Bytes and lanes
  // --------------------------------------------------------------------------

  reg [3:0] bytes;
  reg [BYTES-1:0] size_mask;

  always @(*) begin
    case (size)
      GRF_SIZE_B: begin
        bytes     = 4'd1;
        size_mask = 8'h01;
      end
      GRF_SIZE_H: begin
        bytes     = 4'd2;
        size_mask = 8'h03;
      end
      GRF_SIZE_W: begin
        bytes     = 4'd4;
        size_mask = 8'h0F;
      end
      default: begin
        bytes     = 4'd8;
        size_mask = 8'hFF;
      end
    endcase
  end

  wire [4:0] end_byte = {2'b00, offset} + {1'b0, bytes};
  wire crosses_dword = (end_byte > 5'd8);
  wire natural = ((offset & (bytes[2:0] - 3'd1)) == 3'd0);

  assign mask  = size_mask << offset;
  assign lanes = data << {offset, 3'b000};

  // --------------------------------------------------------------------------
  // Op kind and exceptions
  // --------------------------------------------------------------------------

  wire is_store = (op_type == GRF_SOP_STORE);
  wire is_amo_sc = (op_type == GRF_SOP_AMO) | (op_type == GRF_SOP_SC);
  wire is_atomic = is_amo_sc | (op_type == GRF_SOP_LR);
  wire short_size = (size == GRF_SIZE_B) | (size == GRF_SIZE_H);

  always @(*) begin
    if (crosses_dword | (is_atomic & (short_size | ~natural))) begin
      exc = GRF_EXC_MISALIGN;
    end else if (is_atomic & device) begin
      exc = GRF_EXC_ACCESS;
    end else begin
      exc = GRF_EXC_NONE;
    end
  end

  wire ok = (exc == GRF_EXC_NONE);

  // Stores complete at issue; AMO, LR and SC only when they fault here
  assign has_data  = ok & (is_store | is_amo_sc);
  assign completes = is_store | (is_atomic & ~ok);
  assign cacheable = ok & is_store & ~device;
  assign writes    = ok & ((is_store & ~device) | is_amo_sc);

endmodule
