// ============================================================================
// grf_sq_entry.v : store queue entry state
// ============================================================================

module grf_sq_entry (
    clk,
    rst_n,
    alloc_onehot,
    alloc_type,
    alloc_rob,
    alloc_ssn,
    alloc_amo_op,
    alloc_aq,
    alloc_rl,
    alloc_marker,
    alloc_pred_o,
    leave_onehot,
    flush_remove,
    flush_orphan,
    retire_onehot,
    issue_onehot,
    issue_has_data,
    issue_exc,
    taken_onehot,
    atom_done_valid,
    atom_done_idx,
    entry_valid,
    entry_committed,
    entry_addr_valid,
    entry_data_valid,
    entry_exc,
    entry_taken,
    entry_done,
    entry_type,
    entry_rob,
    entry_ssn,
    entry_amo_op,
    entry_aq,
    entry_rl,
    entry_marker,
    entry_pred_o
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer IW = GRF_SQ_IDX_W;
  localparam integer SW = GRF_SSN_W;
  localparam integer RW = GRF_ROB_TAG_W;

  input clk;
  input rst_n;

  input [N-1:0] alloc_onehot;
  input [2:0] alloc_type;
  input [RW-1:0] alloc_rob;
  input [SW-1:0] alloc_ssn;
  input [3:0] alloc_amo_op;
  input alloc_aq;
  input alloc_rl;
  input alloc_marker;
  input alloc_pred_o;
  input [N-1:0] leave_onehot;
  input [N-1:0] flush_remove;
  input [N-1:0] flush_orphan;
  input [N-1:0] retire_onehot;
  input [N-1:0] issue_onehot;
  input issue_has_data;
  input [1:0] issue_exc;
  input [N-1:0] taken_onehot;
  input atom_done_valid;
  input [IW-1:0] atom_done_idx;

  output [N-1:0] entry_valid;
  output [N-1:0] entry_committed;
  output [N-1:0] entry_addr_valid;
  output [N-1:0] entry_data_valid;
  output [N*2-1:0] entry_exc;
  output [N-1:0] entry_taken;
  output [N-1:0] entry_done;
  output [N*3-1:0] entry_type;
  output [N*RW-1:0] entry_rob;
  output [N*SW-1:0] entry_ssn;
  output [N*4-1:0] entry_amo_op;
  output [N-1:0] entry_aq;
  output [N-1:0] entry_rl;
  output [N-1:0] entry_marker;
  output [N-1:0] entry_pred_o;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      localparam [IW-1:0] INDEX = entry;

      reg           valid_q;
      reg           committed_q;
      reg           addr_valid_q;
      reg           data_valid_q;
      reg  [   1:0] exc_q;
      reg           taken_q;
      reg           done_q;
      reg  [   2:0] type_q;
      reg  [RW-1:0] rob_q;
      reg  [SW-1:0] ssn_q;
      reg  [   3:0] amo_op_q;
      reg           aq_q;
      reg           rl_q;
      reg           marker_q;
      reg           pred_o_q;

      wire          done_here = atom_done_valid & (atom_done_idx == INDEX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q      <= 1'b0;
          committed_q  <= 1'b0;
          addr_valid_q <= 1'b0;
          data_valid_q <= 1'b0;
          exc_q        <= GRF_EXC_NONE;
          taken_q      <= 1'b0;
          done_q       <= 1'b0;
          type_q       <= GRF_SOP_STORE;
          rob_q        <= {RW{1'b0}};
          ssn_q        <= {SW{1'b0}};
          amo_op_q     <= GRF_AMO_SWAP;
          aq_q         <= 1'b0;
          rl_q         <= 1'b0;
          marker_q     <= 1'b0;
          pred_o_q     <= 1'b0;
        end else if (alloc_onehot[entry]) begin
          valid_q      <= 1'b1;
          committed_q  <= 1'b0;
          addr_valid_q <= 1'b0;
          data_valid_q <= 1'b0;
          exc_q        <= GRF_EXC_NONE;
          taken_q      <= 1'b0;
          done_q       <= 1'b0;
          type_q       <= alloc_type;
          rob_q        <= alloc_rob;
          ssn_q        <= alloc_ssn;
          amo_op_q     <= alloc_amo_op;
          aq_q         <= alloc_aq;
          rl_q         <= alloc_rl;
          marker_q     <= alloc_marker;
          pred_o_q     <= alloc_pred_o;
        end else begin
          if (leave_onehot[entry] | flush_remove[entry]) begin
            valid_q <= 1'b0;
          end
          if (retire_onehot[entry] | flush_orphan[entry]) begin
            committed_q <= 1'b1;
          end
          if (issue_onehot[entry]) begin
            addr_valid_q <= 1'b1;
            data_valid_q <= issue_has_data;
            exc_q        <= issue_exc;
          end
          if (taken_onehot[entry]) begin
            taken_q <= 1'b1;
          end
          if (done_here) begin
            done_q <= 1'b1;
          end
        end
      end

      assign entry_valid[entry]       = valid_q;
      assign entry_committed[entry]   = committed_q;
      assign entry_addr_valid[entry]  = addr_valid_q;
      assign entry_data_valid[entry]  = data_valid_q;
      assign entry_exc[entry*2+:2]    = exc_q;
      assign entry_taken[entry]       = taken_q;
      assign entry_done[entry]        = done_q;
      assign entry_type[entry*3+:3]   = type_q;
      assign entry_rob[entry*RW+:RW]  = rob_q;
      assign entry_ssn[entry*SW+:SW]  = ssn_q;
      assign entry_amo_op[entry*4+:4] = amo_op_q;
      assign entry_aq[entry]          = aq_q;
      assign entry_rl[entry]          = rl_q;
      assign entry_marker[entry]      = marker_q;
      assign entry_pred_o[entry]      = pred_o_q;
    end
  endgenerate

endmodule
