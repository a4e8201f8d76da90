// ============================================================================
// grf_coh_snpq.v : snoop queue with the reservation hold
// ============================================================================

module grf_coh_snpq (
    clk,
    rst_n,
    push_valid,
    push_id,
    push_line,
    push_unique,
    resv_valid,
    resv_line,
    resv_hold,
    out_valid,
    out_id,
    out_line,
    out_unique,
    out_ready,
    credit_return
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer COUNT_W = GRF_SNPQ_IDX_W + 1;
  localparam integer HOLD_W = 7;

  localparam [HOLD_W-1:0] HOLD_CAP = GRF_LR_SNOOP_HOLD[HOLD_W-1:0];

  input clk;
  input rst_n;
  input push_valid;
  input [GRF_SNP_ID_W-1:0] push_id;
  input [GRF_LINE_ADDR_W-1:0] push_line;
  input push_unique;
  input resv_valid;
  input [GRF_LINE_ADDR_W-1:0] resv_line;
  input resv_hold;
  output out_valid;
  output [GRF_SNP_ID_W-1:0] out_id;
  output [GRF_LINE_ADDR_W-1:0] out_line;
  output out_unique;
  input out_ready;
  output reg credit_return;

  // --------------------------------------------------------------------------
  // Entries, oldest at 0
  // --------------------------------------------------------------------------

  reg [GRF_SNPQ_ENTRIES-1:0] valid_q;
  reg [GRF_SNP_ID_W-1:0] id_q[0:GRF_SNPQ_ENTRIES-1];
  reg [GRF_LINE_ADDR_W-1:0] line_q[0:GRF_SNPQ_ENTRIES-1];
  reg [GRF_SNPQ_ENTRIES-1:0] unique_q;
  reg [COUNT_W-1:0] count_q;
  reg [HOLD_W-1:0] held_q[0:GRF_SNPQ_ENTRIES-1];

  integer k;

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------

  // Each entry counts the cycles it has been held, so that a snoop waits at
  // most GRF_LR_SNOOP_HOLD cycles in all, even if the hold is never dropped
  // or a new reservation of its line follows.
  reg [GRF_SNPQ_ENTRIES-1:0] held;
  reg sel_found;
  reg [GRF_SNPQ_IDX_W-1:0] sel;

  always @(*) begin
    sel_found = 1'b0;
    sel       = {GRF_SNPQ_IDX_W{1'b0}};
    for (k = GRF_SNPQ_ENTRIES - 1; k >= 0; k = k - 1) begin
      held[k] = valid_q[k] && resv_valid && resv_hold && (line_q[k] == resv_line) &&
                (held_q[k] != HOLD_CAP);
      if (valid_q[k] && !held[k]) begin
        sel_found = 1'b1;
        sel       = k[GRF_SNPQ_IDX_W-1:0];
      end
    end
  end

  assign out_valid  = sel_found;
  assign out_id     = id_q[sel];
  assign out_line   = line_q[sel];
  assign out_unique = unique_q[sel];

  wire               pop = sel_found && out_ready;
  wire [COUNT_W-1:0] push_pos = count_q - {{(COUNT_W - 1) {1'b0}}, pop};

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= {GRF_SNPQ_ENTRIES{1'b0}};
      unique_q      <= {GRF_SNPQ_ENTRIES{1'b0}};
      count_q       <= {COUNT_W{1'b0}};
      credit_return <= 1'b0;
      for (k = 0; k < GRF_SNPQ_ENTRIES; k = k + 1) begin
        id_q[k]   <= {GRF_SNP_ID_W{1'b0}};
        line_q[k] <= {GRF_LINE_ADDR_W{1'b0}};
        held_q[k] <= {HOLD_W{1'b0}};
      end
    end else begin
      credit_return <= pop;

      // collapse over the entry taken
      for (k = 0; k < GRF_SNPQ_ENTRIES; k = k + 1) begin
        if (held[k]) begin
          held_q[k] <= held_q[k] + 1'b1;
        end
        if (pop && k >= sel) begin
          if (k + 1 < GRF_SNPQ_ENTRIES) begin
            valid_q[k]  <= valid_q[k+1];
            id_q[k]     <= id_q[k+1];
            line_q[k]   <= line_q[k+1];
            unique_q[k] <= unique_q[k+1];
            held_q[k]   <= held_q[k+1] + {{(HOLD_W - 1) {1'b0}}, held[k+1]};
          end else begin
            valid_q[k] <= 1'b0;
          end
        end
        if (push_valid && push_pos == k[COUNT_W-1:0]) begin
          valid_q[k]  <= 1'b1;
          id_q[k]     <= push_id;
          line_q[k]   <= push_line;
          unique_q[k] <= push_unique;
          held_q[k]   <= {HOLD_W{1'b0}};
        end
      end

      count_q <= push_pos + {{(COUNT_W - 1) {1'b0}}, push_valid};
    end
  end

endmodule
