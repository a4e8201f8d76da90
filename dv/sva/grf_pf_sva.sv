// ============================================================================
// grf_pf_sva.sv : bound checker for grf_pf
// ============================================================================

module grf_pf_sva #(
    parameter int STREAMS = 8,
    parameter int SIW     = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               regs_en_prefetch,
    input logic               regs_en_clkgate,
    input logic               pf_req_valid,
    input logic [       37:0] pf_req_line,
    input logic               pf_clk_gated,
    input logic [        2:0] tq_count,
    input logic               tq_pop,
    input logic               push0,
    input logic               push1,
    input logic               gate_enable,
    input logic               used,
    input logic               engine_fire,
    input logic               start_valid,
    input logic [        2:0] engine_count,
    input logic [        2:0] degree,
    input logic [STREAMS-1:0] table_hit,
    input logic [STREAMS-1:0] table_valid,
    input logic [    SIW-1:0] table_age       [STREAMS],
    input logic [        2:0] table_run       [STREAMS],
    input logic               table_train
);

  localparam int TQ_DEPTH = 4;
  localparam int DEGREE_MAX = 4;
  localparam int IDLE_GATE = 16;

  logic ages_distinct;
  int   idle_run;

  // Cycles since the last use, this one included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_run <= 0;
    else if (used) idle_run <= 1;
    else if (idle_run < IDLE_GATE) idle_run <= idle_run + 1;
  end
  logic runs_bounded;

  always_comb begin
    ages_distinct = 1'b1;
    runs_bounded  = 1'b1;
    for (int a = 0; a < STREAMS; a++) begin
      if (table_valid[a] && table_run[a] > DEGREE_MAX) runs_bounded = 1'b0;
      for (int b = a + 1; b < STREAMS; b++) begin
        if (table_age[a] == table_age[b]) ages_distinct = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Known values
  // --------------------------------------------------------------------------

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pf_req_valid, pf_clk_gated, tq_count, degree}
  ))
  else $error("grf_pf: control output unknown");

  a_line_known :
  assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid |-> !$isunknown(pf_req_line))
  else $error("grf_pf: probe line unknown");

  // --------------------------------------------------------------------------
  // Training queue
  // --------------------------------------------------------------------------

  a_tq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tq_count <= TQ_DEPTH)
  else $error("grf_pf: training queue count %0d", tq_count);

  a_tq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(tq_count) + int'(push0) + int'(push1) - int'(tq_pop) <= TQ_DEPTH)
  else $error("grf_pf: training queue overflow");

  a_tq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) tq_pop |-> tq_count != 0)
  else $error("grf_pf: training queue underflow");

  a_pop_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tq_count != 0 && regs_en_prefetch) |-> tq_pop)
  else $error("grf_pf: training event held in the queue");

  c_pop_with_issue :
  cover property (@(posedge clk) disable iff (!rst_n) tq_pop && engine_fire);

  // --------------------------------------------------------------------------
  // Stream table
  // --------------------------------------------------------------------------

  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) table_train |-> $onehot0(
      table_hit & table_valid
  ))
  else $error("grf_pf: a page held by two streams");

  a_lru_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) ages_distinct)
  else $error("grf_pf: LRU ages are not a permutation");

  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) runs_bounded)
  else $error("grf_pf: stream run above the largest degree");

  a_degree_bound :
  assert property (@(posedge clk) disable iff (!rst_n) degree <= DEGREE_MAX)
  else $error("grf_pf: degree %0d", degree);

  // --------------------------------------------------------------------------
  // Probes
  // --------------------------------------------------------------------------

  a_off_no_probe :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_en_prefetch |=> !pf_req_valid)
  else $error("grf_pf: probe offered with the prefetcher off");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_req_valid |-> engine_count >= 3'd1 && engine_count <= DEGREE_MAX)
  else $error("grf_pf: probe run of %0d lines", engine_count);

  // A run moves within its page until a new start replaces it
  a_same_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_req_valid && !start_valid && regs_en_prefetch |=> !pf_req_valid || pf_req_line[37:6] == $past(
      pf_req_line[37:6]
  ))
  else $error("grf_pf: probe run left its page");

  a_start_from_training :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> tq_pop)
  else $error("grf_pf: run started without a training event");

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------

  a_gate_open_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) (tq_pop || engine_fire) |-> gate_enable)
  else $error("grf_pf: table written with its clock gated");

  a_gate_forced_open :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_en_clkgate |-> gate_enable)
  else $error("grf_pf: table clock gated with gating off");

  a_gate_open_on_use :
  assert property (@(posedge clk) disable iff (!rst_n) used |-> gate_enable)
  else $error("grf_pf: table clock gated in a cycle of use");

  a_gate_idle_count :
  assert property (@(posedge clk) disable iff (!rst_n) regs_en_clkgate && !used |-> gate_enable == (idle_run < IDLE_GATE))
  else $error("grf_pf: table clock gate not closed after exactly the idle count");

  a_gated_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 pf_clk_gated == !$past(gate_enable))
  else $error("grf_pf: gate status does not follow the gate");

endmodule

bind grf_pf grf_pf_sva #(
    .STREAMS(GRF_PF_STREAMS),
    .SIW    (SIW)
) u_grf_pf_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_en_prefetch(regs_en_prefetch),
    .regs_en_clkgate (regs_en_clkgate),
    .pf_req_valid    (pf_req_valid),
    .pf_req_line     (pf_req_line),
    .pf_clk_gated    (pf_clk_gated),
    .tq_count        (tq_count_q),
    .tq_pop          (tq_pop),
    .push0           (push0),
    .push1           (push1),
    .gate_enable     (gate_enable),
    .used            (used),
    .engine_fire     (engine_fire),
    .start_valid     (start_valid),
    .engine_count    (engine_count_q),
    .degree          (degree),
    .table_hit       (u_table.hit),
    .table_valid     (u_table.valid_q),
    .table_age       (u_table.age_q),
    .table_run       (u_table.run_q),
    .table_train     (tq_pop)
);
