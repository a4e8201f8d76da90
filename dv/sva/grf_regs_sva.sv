// ============================================================================
// grf_regs_sva.sv : bound checker for grf_regs
// ============================================================================

module grf_regs_sva #(
    parameter int EVENTS = 18
) (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic [31:0] apb_prdata,
    input logic        lsu_irq,
    input logic [ 1:0] regs_mode_active,
    input logic        regs_mode_pending,
    input logic        regs_en_clkgate,
    input logic        sb_empty,
    input logic        rrb_empty,
    input logic [ 1:0] mode_req,
    input logic [ 3:0] enable,
    input logic        power_force,
    input logic [ 1:0] err_status,
    input logic [ 1:0] irq_en,
    input logic        cnt_run,
    input logic        cnt_clear,
    input logic        write_committed,
    input logic [47:0] counts           [EVENTS]
);

  localparam logic [1:0] MODE_IGNORED = 2'd3;

  logic        counts_grow;
  logic        counts_same;
  logic [47:0] counts_before[EVENTS];

  always_ff @(posedge clk) begin
    for (int n = 0; n < EVENTS; n++) counts_before[n] <= counts[n];
  end

  // Counters against the cycle before, one at a time
  always_comb begin
    counts_grow = 1'b1;
    counts_same = 1'b1;
    for (int n = 0; n < EVENTS; n++) begin
      if (counts[n] < counts_before[n]) counts_grow = 1'b0;
      if (counts[n] != counts_before[n]) counts_same = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Known values
  // --------------------------------------------------------------------------

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {apb_pready, apb_pslverr, lsu_irq, regs_mode_active, regs_mode_pending, regs_en_clkgate}
  ))
  else $error("grf_regs: control output unknown");

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && apb_psel && apb_penable |-> apb_pready)
  else $error("grf_regs: wait state in an access phase");

  // Writes are decoded in the setup phase and commit in the next cycle
  a_write_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) write_committed |-> apb_psel && apb_penable && apb_pready)
  else $error("grf_regs: setup phase of a write not followed by its access phase");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pslverr |-> apb_prdata == 0)
  else $error("grf_regs: PSLVERR with data");

  // --------------------------------------------------------------------------
  // Mode
  // --------------------------------------------------------------------------

  a_mode_valid :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mode_active != MODE_IGNORED && mode_req != MODE_IGNORED)
  else $error("grf_regs: mode 3 taken");

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mode_pending == (mode_req != regs_mode_active))
  else $error("grf_regs: pending flag disagrees with the requested mode");

  a_mode_change_empty :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mode_active != $past(
      regs_mode_active
  ) |-> $past(
      regs_mode_pending && sb_empty && rrb_empty
  ))
  else $error("grf_regs: mode changed with the SB or RRB not empty");

  a_mode_change_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mode_pending && sb_empty && rrb_empty |=> regs_mode_active == $past(
      mode_req
  ))
  else $error("grf_regs: mode change did not take effect with both queues empty");

  // --------------------------------------------------------------------------
  // Enables, errors and counters
  // --------------------------------------------------------------------------

  a_clkgate_forced :
  assert property (@(posedge clk) disable iff (!rst_n) regs_en_clkgate == (enable[3] && !power_force))
  else $error("grf_regs: clock gating enable disagrees with ENABLE and POWER");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_irq == |(err_status & irq_en))
  else $error("grf_regs: lsu_irq disagrees with ERR_STATUS and IRQ_EN");

  a_counts_grow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cnt_clear
  ) |-> counts_grow)
  else $error("grf_regs: a counter went down without a clear");

  a_counts_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cnt_run
  ) && !$past(
      cnt_clear
  ) |-> counts_same)
  else $error("grf_regs: a counter moved while stopped");

endmodule

bind grf_regs grf_regs_sva #(
    .EVENTS(GRF_EV_COUNT)
) u_grf_regs_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .apb_prdata       (apb_prdata),
    .lsu_irq          (lsu_irq),
    .regs_mode_active (regs_mode_active),
    .regs_mode_pending(regs_mode_pending),
    .regs_en_clkgate  (regs_en_clkgate),
    .sb_empty         (sb_empty),
    .rrb_empty        (rrb_empty),
    .mode_req         (mode_req_q),
    .enable           (enable_q),
    .power_force      (power_force_q),
    .err_status       (err_status_q),
    .irq_en           (irq_en_q),
    .cnt_run          (cnt_run_q),
    .cnt_clear        (cnt_clear),
    .write_committed  (|write_sel_q),
    .counts           (u_cnt.count_q)
);
