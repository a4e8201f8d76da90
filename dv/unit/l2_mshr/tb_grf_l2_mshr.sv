// ============================================================================
// tb_grf_l2_mshr.sv : unit testbench for grf_l2_mshr
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_l2_mshr;

  localparam int MISSES = 8;
  localparam int WBT = 8;
  localparam int SLOTS = 4;
  localparam int WAYS = 8;
  localparam int LW = 38;
  localparam int LINE_W = 512;
  localparam int BEAT_W = 256;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int DRAIN_LIMIT = 5000;

  // Encodings of the specification
  localparam logic [1:0] REQ_RD_SHARED = 2'd0;
  localparam logic [1:0] REQ_RD_UNIQUE = 2'd1;
  localparam logic [1:0] REQ_WRITEBACK = 2'd2;
  localparam logic [2:0] RESP_I = 3'd0;
  localparam logic [2:0] RESP_S = 3'd1;
  localparam logic [2:0] RESP_I_D = 3'd2;
  localparam logic [2:0] RESP_I_WB = 3'd4;
  localparam logic [1:0] GRANT_S = 2'd1;
  localparam logic [1:0] GRANT_E = 2'd2;
  localparam logic [1:0] GRANT_M = 2'd3;
  localparam logic [1:0] VIC_NONE = 2'd0;
  localparam logic [1:0] VIC_GONE = 2'd1;
  localparam logic [1:0] VIC_RECALL = 2'd2;
  localparam logic [1:0] VIC_SENT = 2'd3;
  localparam logic [1:0] USNP_HOME = 2'd0;
  localparam logic [1:0] USNP_MARKED = 2'd1;
  localparam logic [1:0] USNP_RECALL = 2'd2;
  localparam logic [1:0] DEST_UP = 2'd0;
  localparam logic [1:0] DEST_WBB = 2'd1;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // --------------------------------------------------------------------------

  logic              clk;
  logic              rst_n;
  logic              l2p_fill_ready;
  logic              l2p_vic_ready;
  logic              l2p_t1_valid;
  logic [    LW-1:0] l2p_t1_line;
  logic [       9:0] l2p_t1_set;
  logic              l2p_t2_miss_valid;
  logic [       2:0] l2p_t2_miss_idx;
  logic [    LW-1:0] l2p_t2_miss_line;
  logic              l2p_t2_miss_unique;
  logic [       2:0] l2p_t2_miss_way;
  logic [       1:0] l2p_t2_miss_vic;
  logic [    LW-1:0] l2p_t2_miss_vic_line;
  logic              l2p_t2_vic_valid;
  logic [       2:0] l2p_t2_vic_idx;
  logic [       1:0] l2p_t2_vic_out;
  logic              l2p_t2_wbb_claim;
  logic              l2p_t2_wbb_dirty;
  logic              l2p_t2_wbq_cancel;
  logic              l2p_t2_fill_done;
  logic [       2:0] l2p_t2_fill_idx;
  logic              l2d_d2_valid;
  logic [       1:0] l2d_d2_dest;
  logic [       3:0] l2d_d2_tag;
  logic [LINE_W-1:0] l2d_d2_data;
  logic              l2u_ans_valid;
  logic [       1:0] l2u_ans_kind;
  logic [       3:0] l2u_ans_idx;
  logic [       2:0] l2u_ans_resp;
  logic              l2u_ansdat_valid;
  logic [       1:0] l2u_ansdat_kind;
  logic [       3:0] l2u_ansdat_idx;
  logic [       1:0] l2u_ansdat_line;
  logic              l2c_req_ready;
  logic              l2c_wbdat_ready;
  logic              l2c_compack_ready;
  logic [MISSES-1:0] l2c_compack_owed;
  logic              l2c_fill_valid;
  logic [       3:0] l2c_fill_txn;
  logic              l2c_fill_beat;
  logic [       1:0] l2c_fill_grant;
  logic              l2c_fill_error;
  logic [BEAT_W-1:0] l2c_fill_data;
  logic              l2c_wback_valid;
  logic [       3:0] l2c_wback_txn;
  logic              l2m_fill_valid;
  logic [       2:0] l2m_fill_idx;
  logic [    LW-1:0] l2m_fill_line;
  logic [       2:0] l2m_fill_way;
  logic [       1:0] l2m_fill_grant;
  logic [LINE_W-1:0] l2m_t2_fill_data;
  logic              l2m_vic_valid;
  logic [       2:0] l2m_vic_idx;
  logic [    LW-1:0] l2m_vic_line;
  logic [       2:0] l2m_vic_way;
  logic              l2m_vic_evict;
  logic              l2m_vic_ans_valid;
  logic [       1:0] l2m_vic_ans_idx;
  logic              l2m_t2_victim;
  logic              l2m_t2_recall_out;
  logic [  WAYS-1:0] l2m_t2_reserved;
  logic              l2m_t2_wbq_hit;
  logic              l2m_t2_wbq_queued;
  logic [LINE_W-1:0] l2m_t2_wbb_data;
  logic              l2m_wbb_room;
  logic              l2m_req_valid;
  logic [       1:0] l2m_req_opcode;
  logic [       3:0] l2m_req_txn;
  logic [    LW-1:0] l2m_req_line;
  logic              l2m_wbdat_valid;
  logic [       3:0] l2m_wbdat_txn;
  logic              l2m_wbdat_beat;
  logic [BEAT_W-1:0] l2m_wbdat_data;
  logic              l2m_compack_valid;
  logic [       3:0] l2m_compack_txn;
  logic              l2m_fill_beat_ready;
  logic              l2m_err_valid;
  logic [       3:0] l2m_err_txn;
  logic [    LW-1:0] l2m_err_line;
  logic              l2m_ev_miss;
  logic              l2m_ev_wb_out;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_l2_mshr u_dut (.*);

  `include "tb_grf_l2_mshr_model.svh"
  `include "tb_grf_l2_mshr_env.svh"

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  task automatic run_phase(string name, int cycles);
    phase = name;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(string name);
    phase = name;
    allow_misses = 0;
    fork
      while (!model_idle()) @(posedge clk);
      begin
        repeat (DRAIN_LIMIT) @(posedge clk);
        $fatal(1, "%s: not idle after %0d cycles", name, DRAIN_LIMIT);
      end
    join_any
    disable fork;
    repeat (10) @(posedge clk);
    #0.5;
    check_idle();
    allow_misses = 1;
  endtask

  task automatic reset_now(int cycles);
    rst_n = 1'b0;
    model_reset();
    repeat (cycles) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    env_defaults();
    rst_n = 1'b0;
    model_reset();
    drive_idle();
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;

    // Misses one at a time with every victim kind, no backpressure
    max_misses = 1;
    run_phase("single misses", 1500);
    drain("single drain");

    // Full traffic, then each home channel starved in turn
    max_misses = MISSES;
    run_phase("full traffic", 4000);
    req_ready_pct = 15;
    run_phase("REQ starved", 1500);
    req_ready_pct   = 80;
    wbdat_ready_pct = 10;
    run_phase("DAT out starved", 1500);
    wbdat_ready_pct   = 80;
    compack_ready_pct = 10;
    compack_queue_max = 40;
    run_phase("CompAck starved", 1500);
    compack_ready_pct = 80;
    compack_queue_max = 6;
    grant_pct = 10;
    run_phase("pipe grants starved", 1500);
    grant_pct = 70;
    drain("traffic drain");

    // Few sets and lines, for reserved ways, reads behind WriteBacks and cancels
    hot_sets = 2;
    cancel_pct = 60;
    wb_line_pct = 30;
    run_phase("hot sets", 4000);
    drain("hot sets drain");

    // Dirty victims on the lines of reads held at a slow REQ port
    req_ready_pct = 30;
    vic_read_pct = 100;
    run_phase("victims of waiting reads", 3000);
    drain("victims of waiting reads drain");
    vic_read_pct = 0;

    // WriteBacks held in the REQ flop for credits while ops check their lines
    req_ready_pct = 5;
    check_pct = 70;
    cancel_pct = 50;
    run_phase("WriteBacks waiting for credits", 3000);
    drain("WriteBacks waiting for credits drain");
    req_ready_pct = 80;
    check_pct = 40;
    hot_sets = 8;
    cancel_pct = 30;
    wb_line_pct = 10;

    // Reset in the middle of traffic, then traffic again
    run_phase("before reset", 700);
    #0.6;
    reset_now(3);
    run_phase("after reset", 3000);
    error_pct = 30;
    run_phase("fill errors", 1500);
    error_pct = 5;
    drain("final drain");

    $display(
        "tb_grf_l2_mshr: %0d misses, %0d fills, %0d error fills, %0d recalls, %0d WriteBacks, %0d cancels, %0d victims of waiting reads, %0d checks, %0d failures",
        stat_misses, stat_fills, stat_error_fills, stat_recalls, stat_writebacks, stat_cancels,
        stat_vic_reads, checks, errors);
    $display("tb_grf_l2_mshr: %0d loaded WriteBacks withdrawn, %0d sent in the t1 cycle of a check",
             stat_withdrawn, stat_left_at_check);
    if (errors != 0 || stat_fills == 0 || stat_writebacks == 0 || stat_cancels == 0 ||
        stat_recalls == 0 || stat_error_fills == 0 || stat_vic_reads == 0 || stat_withdrawn == 0 ||
        stat_left_at_check == 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
