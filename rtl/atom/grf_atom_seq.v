// ============================================================================
// grf_atom_seq.v : AMO, LR and SC sequencing and reservation
// ============================================================================

module grf_atom_seq (
    clk,
    rst_n,
    regs_mode_active,
    regs_mode_pending,
    take_valid,
    take_idx,
    take_type,
    take_amo_op,
    take_rl,
    take_addr,
    take_size,
    take_data,
    take_ssn,
    take_rob,
    seq_idle,
    coh_resv_ok,
    sb_ssn_oldest,
    sb_ssn_any,
    sb_line_busy,
    sq_line_busy,
    atom_line_q,
    atom_mp_valid,
    atom_mp_type,
    atom_mp_amo_op,
    atom_mp_addr,
    atom_mp_size,
    atom_mp_data,
    atom_mp_oldest,
    atom_mp_ssn,
    dp_mp_ready,
    dp_amo_old_valid,
    dp_amo_old_data,
    dp_amo_status,
    dp_amo_mshr,
    atom_amo_new_valid,
    atom_amo_new_data,
    atom_amo_new_write,
    dp_fill_valid,
    dp_fill_mshr,
    mshr_err_valid,
    mshr_err_idx,
    mshr_free_valid,
    dp_lost_valid,
    dp_lost_line,
    atom_resv_valid,
    atom_resv_line,
    atom_resv_hold,
    seq_cpl_valid,
    seq_cpl_rob,
    seq_cpl_exc,
    seq_cpl_data,
    sq_cpl_atom_ready,
    seq_done_valid,
    seq_done_idx
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer IW = GRF_SQ_IDX_W;
  localparam integer AW = GRF_PA_W;
  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer XW = GRF_DATA_W;
  localparam integer SW = GRF_SSN_W;
  localparam integer RW = GRF_ROB_TAG_W;
  localparam integer MW = GRF_MSHR_IDX_W;

  // Sequencer states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_ORDER = 3'd1;
  localparam [2:0] S_ISSUE = 3'd2;
  localparam [2:0] S_PIPE = 3'd3;
  localparam [2:0] S_FILL = 3'd4;
  localparam [2:0] S_BACKOFF = 3'd5;
  localparam [2:0] S_CPL = 3'd6;
  localparam [2:0] S_RESV = 3'd7;

  // Maintenance pipe outcome (1 is a miss with an MSHR asked)
  localparam [1:0] AMO_DONE = 2'd0;
  localparam [1:0] AMO_RETRY = 2'd2;
  localparam [1:0] AMO_FAULT = 2'd3;

  // A retry is for a busy MSHR pool or a write-back hazard, so it waits a
  // little or until an MSHR frees instead of taking every pipe slot.
  localparam integer BACKOFF_W = 3;
  localparam [BACKOFF_W-1:0] BACKOFF_CYCLES = 3'd7;

  localparam integer HOLD_W = 7;
  localparam [HOLD_W-1:0] HOLD_CYCLES = GRF_LR_SNOOP_HOLD[HOLD_W-1:0];

  input clk;
  input rst_n;

  input [1:0] regs_mode_active;
  input regs_mode_pending;

  // op from the SQ
  input take_valid;
  input [IW-1:0] take_idx;
  input [2:0] take_type;
  input [3:0] take_amo_op;
  input take_rl;
  input [AW-1:0] take_addr;
  input [1:0] take_size;
  input [XW-1:0] take_data;
  input [SW-1:0] take_ssn;
  input [RW-1:0] take_rob;
  output seq_idle;
  input coh_resv_ok;

  // ordering
  input [SW-1:0] sb_ssn_oldest;
  input sb_ssn_any;
  input sb_line_busy;
  input sq_line_busy;
  output [LW-1:0] atom_line_q;

  // maintenance pipe
  output atom_mp_valid;
  output [2:0] atom_mp_type;
  output [3:0] atom_mp_amo_op;
  output [AW-1:0] atom_mp_addr;
  output [1:0] atom_mp_size;
  output [XW-1:0] atom_mp_data;
  output atom_mp_oldest;
  output [SW-1:0] atom_mp_ssn;
  input dp_mp_ready;
  input dp_amo_old_valid;
  input [XW-1:0] dp_amo_old_data;
  input [1:0] dp_amo_status;
  input [MW-1:0] dp_amo_mshr;
  output reg atom_amo_new_valid;
  output [XW-1:0] atom_amo_new_data;
  output reg atom_amo_new_write;

  // fills and lost lines
  input dp_fill_valid;
  input [MW-1:0] dp_fill_mshr;
  input mshr_err_valid;
  input [MW-1:0] mshr_err_idx;
  input mshr_free_valid;
  input dp_lost_valid;
  input [LW-1:0] dp_lost_line;

  // reservation
  output reg atom_resv_valid;
  output reg [LW-1:0] atom_resv_line;
  output reg atom_resv_hold;

  // completion and SQ release
  output seq_cpl_valid;
  output [RW-1:0] seq_cpl_rob;
  output reg [1:0] seq_cpl_exc;
  output reg [XW-1:0] seq_cpl_data;
  input sq_cpl_atom_ready;
  output reg seq_done_valid;
  output reg [IW-1:0] seq_done_idx;

  // --------------------------------------------------------------------------
  // Operation register
  // --------------------------------------------------------------------------

  reg [2:0] state_q;
  reg [IW-1:0] idx_q;
  reg [2:0] type_q;
  reg [3:0] amo_op_q;
  reg rl_q;
  reg [AW-1:0] addr_q;
  reg [1:0] size_q;
  reg [XW-1:0] data_q;
  reg [SW-1:0] ssn_q;
  reg [RW-1:0] rob_q;
  reg [MW-1:0] mshr_q;
  reg [BACKOFF_W-1:0] backoff_q;
  reg oldest_q;

  wire take = take_valid & (state_q == S_IDLE);
  wire [LW-1:0] line = addr_q[AW-1:GRF_LINE_OFF_W];
  wire is_lr = (type_q == GRF_SOP_LR);
  wire is_sc = (type_q == GRF_SOP_SC);

  always @(posedge clk) begin
    if (take) begin
      idx_q    <= take_idx;
      type_q   <= take_type;
      amo_op_q <= take_amo_op;
      rl_q     <= take_rl;
      addr_q   <= take_addr;
      size_q   <= take_size;
      data_q   <= take_data;
      ssn_q    <= take_ssn;
      rob_q    <= take_rob;
    end
  end

  assign seq_idle    = (state_q == S_IDLE);
  assign atom_line_q = line;

  // --------------------------------------------------------------------------
  // Ordering
  // --------------------------------------------------------------------------

  // TSO rules also apply while a mode change is pending
  wire strict = (regs_mode_active != GRF_MODE_RVWMO) | regs_mode_pending;
  wire own_oldest = ~sb_ssn_any | (sb_ssn_oldest == ssn_q);
  wire older_done = ~(strict | rl_q) | own_oldest;
  wire order_ok = ~sb_line_busy & ~sq_line_busy & older_done;

  // An op enters the maintenance pipe, and a failed SC that never enters it
  // completes, only while grf_coh holds the answer reservation, so that its
  // completion finds the credits of the answers it may release.
  wire order_go = order_ok & coh_resv_ok;
  wire [2:0] issue_state = coh_resv_ok ? S_ISSUE : S_RESV;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= 1'b0;
    end else begin
      oldest_q <= (state_q != S_IDLE) & ~take & own_oldest;
    end
  end

  // --------------------------------------------------------------------------
  // Reservation
  // --------------------------------------------------------------------------

  reg [HOLD_W-1:0] hold_count_q;

  wire lost_own = dp_lost_valid & (dp_lost_line == line);
  wire lost_resv = dp_lost_valid & (dp_lost_line == atom_resv_line);
  wire resv_match = atom_resv_valid & (atom_resv_line == line) & ~lost_own;

  wire old_here = (state_q == S_PIPE) & dp_amo_old_valid;
  wire performed = old_here & (dp_amo_status == AMO_DONE);
  wire sc_fail_early = (state_q == S_ORDER) & order_go & is_sc & ~resv_match;
  wire lr_set = performed & is_lr;
  wire sc_end = is_sc & (sc_fail_early | old_here);

  // An LR to the line already reserved keeps the running hold, so that a loop
  // of LRs without an SC cannot hold a snoop for longer than the bound.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_resv_valid <= 1'b0;
      atom_resv_line  <= {LW{1'b0}};
      atom_resv_hold  <= 1'b0;
      hold_count_q    <= {HOLD_W{1'b0}};
    end else begin
      if (lr_set & ~resv_match) begin
        atom_resv_valid <= ~lost_own;
        atom_resv_line  <= line;
        atom_resv_hold  <= ~lost_own;
        hold_count_q    <= HOLD_CYCLES - 1'b1;
      end else begin
        if (sc_end | lost_resv) begin
          atom_resv_valid <= 1'b0;
        end
        atom_resv_hold <= atom_resv_valid & ~sc_end & ~lost_resv & (hold_count_q != {HOLD_W{1'b0}});
        if (hold_count_q != {HOLD_W{1'b0}}) begin
          hold_count_q <= hold_count_q - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // AMO value
  // --------------------------------------------------------------------------

  // The old value is registered before the arithmetic, which runs in m4 and
  // feeds the bank write there. The operation registers cannot change in m4,
  // because the sequencer leaves S_PIPE for a state other than S_IDLE.
  reg [XW-1:0] old_q;
  wire [XW-1:0] alu_result;

  always @(posedge clk) begin
    if (old_here) old_q <= dp_amo_old_data;
  end

  grf_atom_alu u_alu (
      .op      (amo_op_q),
      .word    (size_q == GRF_SIZE_W),
      .old_data(old_q),
      .operand (data_q),
      .result  (alu_result)
  );

  wire sc_success = is_sc & resv_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_amo_new_valid <= 1'b0;
      atom_amo_new_write <= 1'b0;
    end else begin
      atom_amo_new_valid <= old_here;
      atom_amo_new_write <= performed & ~is_lr & (~is_sc | sc_success);
    end
  end

  assign atom_amo_new_data = is_sc ? data_q : alu_result;

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  wire fill_here = dp_fill_valid & (dp_fill_mshr == mshr_q);
  wire err_here = mshr_err_valid & (mshr_err_idx == mshr_q);
  wire fill_now = dp_fill_valid & (dp_fill_mshr == dp_amo_mshr);
  wire err_now = mshr_err_valid & (mshr_err_idx == dp_amo_mshr);

  reg [2:0] state_next;
  reg cpl_load;
  reg [1:0] cpl_exc_next;
  reg [XW-1:0] cpl_data_next;

  always @(*) begin
    state_next    = state_q;
    cpl_load      = 1'b0;
    cpl_exc_next  = GRF_EXC_NONE;
    cpl_data_next = dp_amo_old_data;
    case (state_q)
      S_IDLE: begin
        if (take) state_next = S_ORDER;
      end
      S_ORDER: begin
        if (order_go) begin
          if (sc_fail_early) begin
            state_next    = S_CPL;
            cpl_load      = 1'b1;
            cpl_data_next = {{(XW - 1) {1'b0}}, 1'b1};
          end else begin
            state_next = S_ISSUE;
          end
        end
      end
      S_ISSUE: begin
        if (dp_mp_ready) state_next = S_PIPE;
      end
      S_PIPE: begin
        if (dp_amo_old_valid) begin
          case (dp_amo_status)
            AMO_DONE: begin
              state_next = S_CPL;
              cpl_load   = 1'b1;
              if (is_sc) cpl_data_next = {{(XW - 1) {1'b0}}, ~sc_success};
            end
            AMO_FAULT: begin
              state_next    = S_CPL;
              cpl_load      = 1'b1;
              cpl_exc_next  = GRF_EXC_MISALIGN;
              cpl_data_next = {XW{1'b0}};
            end
            AMO_RETRY: begin
              if (is_sc) begin
                state_next    = S_CPL;
                cpl_load      = 1'b1;
                cpl_data_next = {{(XW - 1) {1'b0}}, 1'b1};
              end else begin
                state_next = S_BACKOFF;
              end
            end
            default: begin
              // AMO_MISSED: the line is not owned, so an SC's reservation is gone
              if (is_sc) begin
                state_next    = S_CPL;
                cpl_load      = 1'b1;
                cpl_data_next = {{(XW - 1) {1'b0}}, 1'b1};
              end else if (err_now) begin
                state_next    = S_CPL;
                cpl_load      = 1'b1;
                cpl_exc_next  = GRF_EXC_ACCESS;
                cpl_data_next = {XW{1'b0}};
              end else if (fill_now) begin
                state_next = issue_state;
              end else begin
                state_next = S_FILL;
              end
            end
          endcase
        end
      end
      S_FILL: begin
        if (err_here) begin
          state_next    = S_CPL;
          cpl_load      = 1'b1;
          cpl_exc_next  = GRF_EXC_ACCESS;
          cpl_data_next = {XW{1'b0}};
        end else if (fill_here) begin
          state_next = issue_state;
        end
      end
      S_BACKOFF: begin
        if (mshr_free_valid | (backoff_q == {BACKOFF_W{1'b0}})) state_next = issue_state;
      end
      S_RESV: begin
        if (coh_resv_ok) state_next = S_ISSUE;
      end
      S_CPL: begin
        if (sq_cpl_atom_ready) state_next = S_IDLE;
      end
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= S_IDLE;
      mshr_q         <= {MW{1'b0}};
      backoff_q      <= {BACKOFF_W{1'b0}};
      seq_done_valid <= 1'b0;
      seq_done_idx   <= {IW{1'b0}};
    end else begin
      state_q        <= state_next;
      seq_done_valid <= cpl_load;
      if (cpl_load) seq_done_idx <= idx_q;
      if (old_here) mshr_q <= dp_amo_mshr;
      if (state_q != S_BACKOFF) begin
        backoff_q <= BACKOFF_CYCLES;
      end else if (backoff_q != {BACKOFF_W{1'b0}}) begin
        backoff_q <= backoff_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cpl_load) begin
      seq_cpl_exc  <= cpl_exc_next;
      seq_cpl_data <= cpl_data_next;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign atom_mp_valid  = (state_q == S_ISSUE);
  assign atom_mp_type   = type_q;
  assign atom_mp_amo_op = amo_op_q;
  assign atom_mp_addr   = addr_q;
  assign atom_mp_size   = size_q;
  assign atom_mp_data   = data_q;
  assign atom_mp_oldest = oldest_q;
  assign atom_mp_ssn    = ssn_q;

  assign seq_cpl_valid  = (state_q == S_CPL);
  assign seq_cpl_rob    = rob_q;

endmodule
