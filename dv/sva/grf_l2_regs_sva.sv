// ============================================================================
// grf_l2_regs_sva.sv : bound checker for grf_l2_regs
// ============================================================================

module grf_l2_regs_sva #(
    parameter int EVENTS = 12,
    parameter int CNT_W  = 48
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [            11:0] apb_paddr,
    input logic [            31:0] apb_prdata,
    input logic                    apb_pready,
    input logic                    apb_pslverr,
    input logic                    l2_irq,
    input logic                    l2r_en_grant,
    input logic                    l2r_en_clkgate,
    input logic                    l2r_force_on,
    input logic [             1:0] err_status,
    input logic [             1:0] err_set,
    input logic [             1:0] irq_en,
    input logic                    err_record,
    input logic                    cnt_clear,
    input logic                    cnt_run,
    input logic [EVENTS*CNT_W-1:0] counts
);

  localparam logic [11:0] ERR_STAT = 12'h010;

  // --------------------------------------------------------------------------
  // Reset and known values
  // --------------------------------------------------------------------------

  // From the second edge in reset, because a reset that starts without a
  // falling edge reaches the flops only at the first
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_pready && !l2_irq)
  else $error("grf_l2_regs: PREADY or l2_irq high in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {apb_pready, apb_pslverr, l2_irq, l2r_en_grant, l2r_en_clkgate, l2r_force_on, err_status}
  ))
  else $error("grf_l2_regs: control output unknown");

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> !$isunknown(
      apb_prdata
  ))
  else $error("grf_l2_regs: read data unknown in an access phase");

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && apb_psel && apb_penable |-> apb_pready)
  else $error("grf_l2_regs: wait state in an access phase");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pslverr |->
                   apb_prdata == 32'd0)
  else $error("grf_l2_regs: PSLVERR with read data");

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pwrite |->
                   apb_prdata == 32'd0)
  else $error("grf_l2_regs: read data in a write");

  // --------------------------------------------------------------------------
  // Error status
  // --------------------------------------------------------------------------

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) l2_irq == |(err_status & irq_en))
  else $error("grf_l2_regs: l2_irq %b with ERR_STATUS %b IRQ_EN %b", l2_irq, err_status, irq_en);

  // A bit rises only on its error, and falls only in the access phase of a
  // write to ERR_STATUS
  a_err_rises_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ((err_status & ~$past(
      err_status
  )) & ~$past(
      err_set
  )) == 2'b00)
  else $error("grf_l2_regs: ERR_STATUS bit set without an error");

  a_err_falls_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (($past(
      err_status
  ) & ~err_status) != 2'b00) |-> $past(
      apb_psel && apb_penable && apb_pwrite && apb_paddr == ERR_STAT
  ))
  else $error("grf_l2_regs: ERR_STATUS bit cleared without a write");

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  logic                    counts_step;
  logic [EVENTS*CNT_W-1:0] counts_before;

  always_ff @(posedge clk) counts_before <= counts;

  always_comb begin
    counts_step = 1'b1;
    for (int n = 0; n < EVENTS; n++) begin
      if (counts[n*CNT_W+:CNT_W] != counts_before[n*CNT_W+:CNT_W] &&
          counts[n*CNT_W+:CNT_W] != counts_before[n*CNT_W+:CNT_W] + 1) begin
        counts_step = 1'b0;
      end
    end
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cnt_clear
  ) |-> counts_step)
  else $error("grf_l2_regs: a counter moved by more than one");

  a_count_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cnt_clear
  ) && !$past(
      cnt_run
  ) |-> counts == counts_before)
  else $error("grf_l2_regs: a stopped counter moved");

  a_count_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      cnt_clear
  ) |-> counts == '0)
  else $error("grf_l2_regs: counters not zero after a clear");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pslverr);
  c_both_errors :
  cover property (@(posedge clk) disable iff (!rst_n) err_set == 2'b11);
  c_error_on_clear :
  cover property (@(posedge clk) disable iff (!rst_n) err_record && (err_status != 2'b00));
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(l2_irq));
  c_clear :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_clear);

endmodule

bind grf_l2_regs grf_l2_regs_sva #(
    .EVENTS(EVENTS),
    .CNT_W (CNT_W)
) u_grf_l2_regs_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .l2_irq        (l2_irq),
    .l2r_en_grant  (l2r_en_grant),
    .l2r_en_clkgate(l2r_en_clkgate),
    .l2r_force_on  (l2r_force_on),
    .err_status    (err_status_q),
    .err_set       (err_set),
    .irq_en        (irq_en_q),
    .err_record    (err_record),
    .cnt_clear     (cnt_clear_q),
    .cnt_run       (cnt_run_q),
    .counts        (count_q)
);
