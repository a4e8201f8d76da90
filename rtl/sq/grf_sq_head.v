// ============================================================================
// grf_sq_head.v : store queue head entry view
// ============================================================================

module grf_sq_head (
    head_onehot,
    entry_valid,
    entry_committed,
    entry_addr_valid,
    entry_no_exc,
    entry_taken,
    entry_done,
    entry_store,
    entry_atomic,
    entry_fence,
    entry_marker,
    entry_pred_o,
    entry_device,
    entry_type,
    entry_rob,
    entry_ssn,
    entry_amo_op,
    entry_aq,
    entry_rl,
    entry_addr,
    entry_size,
    entry_mask,
    entry_data,
    head_valid,
    head_committed,
    head_addr_valid,
    head_no_exc,
    head_taken,
    head_done,
    head_store,
    head_atomic,
    head_fence,
    head_marker,
    head_pred_o,
    head_device,
    head_type,
    head_rob,
    head_ssn,
    head_amo_op,
    head_aq,
    head_rl,
    head_addr,
    head_size,
    head_mask,
    head_data
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer SW = GRF_SSN_W;
  localparam integer RW = GRF_ROB_TAG_W;
  localparam integer AW = GRF_PA_W;
  localparam integer XW = GRF_DATA_W;
  localparam integer BYTES = GRF_DW_BYTES;

  input [N-1:0] head_onehot;
  input [N-1:0] entry_valid;
  input [N-1:0] entry_committed;
  input [N-1:0] entry_addr_valid;
  input [N-1:0] entry_no_exc;
  input [N-1:0] entry_taken;
  input [N-1:0] entry_done;
  input [N-1:0] entry_store;
  input [N-1:0] entry_atomic;
  input [N-1:0] entry_fence;
  input [N-1:0] entry_marker;
  input [N-1:0] entry_pred_o;
  input [N-1:0] entry_device;
  input [N*3-1:0] entry_type;
  input [N*RW-1:0] entry_rob;
  input [N*SW-1:0] entry_ssn;
  input [N*4-1:0] entry_amo_op;
  input [N-1:0] entry_aq;
  input [N-1:0] entry_rl;
  input [N*AW-1:0] entry_addr;
  input [N*2-1:0] entry_size;
  input [N*BYTES-1:0] entry_mask;
  input [N*XW-1:0] entry_data;

  output reg head_valid;
  output reg head_committed;
  output reg head_addr_valid;
  output reg head_no_exc;
  output reg head_taken;
  output reg head_done;
  output reg head_store;
  output reg head_atomic;
  output reg head_fence;
  output reg head_marker;
  output reg head_pred_o;
  output reg head_device;
  output reg [2:0] head_type;
  output reg [RW-1:0] head_rob;
  output reg [SW-1:0] head_ssn;
  output reg [3:0] head_amo_op;
  output reg head_aq;
  output reg head_rl;
  output reg [AW-1:0] head_addr;
  output reg [1:0] head_size;
  output reg [BYTES-1:0] head_mask;
  output reg [XW-1:0] head_data;

  integer slot;
  always @(*) begin
    head_valid      = 1'b0;
    head_committed  = 1'b0;
    head_addr_valid = 1'b0;
    head_no_exc     = 1'b0;
    head_taken      = 1'b0;
    head_done       = 1'b0;
    head_store      = 1'b0;
    head_atomic     = 1'b0;
    head_fence      = 1'b0;
    head_marker     = 1'b0;
    head_pred_o     = 1'b0;
    head_device     = 1'b0;
    head_type       = 3'd0;
    head_rob        = {RW{1'b0}};
    head_ssn        = {SW{1'b0}};
    head_amo_op     = 4'd0;
    head_aq         = 1'b0;
    head_rl         = 1'b0;
    head_addr       = {AW{1'b0}};
    head_size       = 2'd0;
    head_mask       = {BYTES{1'b0}};
    head_data       = {XW{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      if (head_onehot[slot]) begin
        head_valid      = head_valid | entry_valid[slot];
        head_committed  = head_committed | entry_committed[slot];
        head_addr_valid = head_addr_valid | entry_addr_valid[slot];
        head_no_exc     = head_no_exc | entry_no_exc[slot];
        head_taken      = head_taken | entry_taken[slot];
        head_done       = head_done | entry_done[slot];
        head_store      = head_store | entry_store[slot];
        head_atomic     = head_atomic | entry_atomic[slot];
        head_fence      = head_fence | entry_fence[slot];
        head_marker     = head_marker | entry_marker[slot];
        head_pred_o     = head_pred_o | entry_pred_o[slot];
        head_device     = head_device | entry_device[slot];
        head_type       = head_type | entry_type[slot*3+:3];
        head_rob        = head_rob | entry_rob[slot*RW+:RW];
        head_ssn        = head_ssn | entry_ssn[slot*SW+:SW];
        head_amo_op     = head_amo_op | entry_amo_op[slot*4+:4];
        head_aq         = head_aq | entry_aq[slot];
        head_rl         = head_rl | entry_rl[slot];
        head_addr       = head_addr | entry_addr[slot*AW+:AW];
        head_size       = head_size | entry_size[slot*2+:2];
        head_mask       = head_mask | entry_mask[slot*BYTES+:BYTES];
        head_data       = head_data | entry_data[slot*XW+:XW];
      end
    end
  end

endmodule
