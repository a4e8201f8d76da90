// ============================================================================
// tb_grf_mshr.sv : unit testbench for grf_mshr
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_mshr;

  localparam int N = 8;
  localparam int PORTS = 4;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int RANDOM_CYCLES = 12000;

  localparam logic [1:0] K_LOAD = 2'd0;
  localparam logic [1:0] K_STORE = 2'd1;
  localparam logic [1:0] K_ATOMIC = 2'd2;
  localparam logic [1:0] K_PREFETCH = 2'd3;
  localparam logic [1:0] OP_RS = 2'd0;
  localparam logic [1:0] OP_RU = 2'd1;
  localparam logic [1:0] OP_WB = 2'd2;
  localparam logic [1:0] GRANT_S = 2'd1;
  localparam logic [1:0] GRANT_E = 2'd2;
  localparam logic [1:0] GRANT_M = 2'd3;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // --------------------------------------------------------------------------

  logic         clk;
  logic         rst_n;
  int           seed;
  int           cycle;

  logic [  3:0] dp_mreq_valid;
  logic [151:0] dp_mreq_line;
  logic [  7:0] dp_mreq_kind;
  logic [  3:0] dp_mreq_oldest;
  logic [ 31:0] dp_mreq_ssn;
  logic [  3:0] mshr_rsp_valid;
  logic [  3:0] mshr_rsp_ok;
  logic [ 11:0] mshr_rsp_idx;
  logic [  3:0] mshr_rsp_hazard;
  logic         mshr_free_valid;
  logic [  3:0] mshr_busy_count;
  logic         coh_fill_valid;
  logic [  3:0] coh_fill_txn;
  logic         coh_fill_beat;
  logic [  1:0] coh_fill_grant;
  logic         coh_fill_error;
  logic [255:0] coh_fill_data;
  logic         mshr_fill_ready;
  logic         mshr_mpf_valid;
  logic [  2:0] mshr_mpf_idx;
  logic [ 37:0] mshr_mpf_line;
  logic [  1:0] mshr_mpf_beat_mask;
  logic [511:0] mshr_mpf_data;
  logic [  1:0] mshr_mpf_grant;
  logic         mshr_mpf_prefetch;
  logic         dp_mpf_ready;
  logic         dp_mpf_done;
  logic [  2:0] dp_fill_mshr;
  logic         dp_mpf_drop;
  logic [  2:0] dp_mpf_drop_idx;
  logic         dp_vic_valid;
  logic [ 37:0] dp_vic_line;
  logic [511:0] dp_vic_data;
  logic         mshr_wbb_free;
  logic         mshr_err_valid;
  logic [  2:0] mshr_err_idx;
  logic [ 37:0] mshr_err_line;
  logic         mshr_req_valid;
  logic [  1:0] mshr_req_opcode;
  logic [  3:0] mshr_req_txn;
  logic [ 37:0] mshr_req_line;
  logic         coh_req_ready;
  logic         mshr_wbdat_valid;
  logic [  3:0] mshr_wbdat_txn;
  logic         mshr_wbdat_beat;
  logic [255:0] mshr_wbdat_data;
  logic         coh_wbdat_ready;
  logic         mshr_compack_valid;
  logic [  3:0] mshr_compack_txn;
  logic         coh_compack_ready;
  logic         coh_wback_valid;
  logic [  3:0] coh_wback_txn;
  logic         dp_wbq_valid_m1;
  logic [ 37:0] dp_wbq_line_m1;
  logic         mshr_wbq_hit;
  logic         mshr_wbq_queued;
  logic [511:0] mshr_wbq_data;
  logic         dp_wbq_cancel_m2;
  logic [  2:0] coh_mshr_q_idx;
  logic         mshr_q_kept;
  logic         mshr_q_has_store;
  logic [  7:0] mshr_q_store_ssn;
  logic         mshr_q_park_spent;
  logic         coh_repl_park_valid;
  logic [  2:0] coh_repl_park_mshr;
  logic [  7:0] coh_repl_park_ptr;
  logic         mshr_repl_withdraw;
  logic [  2:0] mshr_repl_withdraw_idx;
  logic         rrb_repl_rel_valid;
  logic [  2:0] rrb_repl_rel_mshr;
  logic         dp_fill_used_valid;
  logic [  2:0] dp_fill_used_mshr;
  logic [  2:0] mshr_ev_miss;
  logic         mshr_ev_full;
  logic         regs_en_clkgate;
  logic         mshr_clk_gated;
  logic         strict;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_mshr u_dut (.*);

  tb_grf_mshr_model u_model (.*);

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------

  bit gen_requests;
  bit gen_victims;
  bit gen_snoops;
  int req_rate;
  int pool_size;
  int ready_rate;
  int req_ready_rate;
  int park_rate;
  int drop_rate;
  int beat_gap;
  int abort_rate;
  int pipe_gap;
  bit abort_partial;
  int pipe_busy_until;
  int err_rate;
  int used_rate;
  int beat_delay_max;
  int wback_delay_max;
  int release_delay_max;
  bit home_hold;
  int force_grant;  // -1: random
  bit force_error;
  bit force_park;
  logic [7:0] force_park_ptr;
  bit force_drop;
  int used_delay;  // -1: random, -2: never
  bit beats_reversed;
  logic [7:0] ssn_base;
  bit wb_direct;
  int wb_step;
  logic [37:0] wb_line;
  bit wb_credit;

  // --------------------------------------------------------------------------
  // Responder state
  // --------------------------------------------------------------------------

  typedef struct {
    logic [3:0]   txn;
    bit           beat;
    logic [1:0]   grant;
    bit           error;
    logic [255:0] data;
    int           due;
  } beat_t;

  typedef struct {
    int         idx;
    logic [1:0] beats;
    bit         first;
    bit         final_pass;
    bit         prefetch;
    int         take;
    int         outcome;     // 0 install, 1 park, 2 drop, 3 abandoned
    logic [7:0] ptr;
  } pass_t;

  typedef struct {
    int idx;
    int due;
  } timed_t;

  beat_t         beats             [    $];
  pass_t         passes            [    $];
  timed_t        dones             [    $];
  timed_t        useds             [    $];
  timed_t        parked            [    $];
  timed_t        wbacks            [    $];
  bit     [ 1:0] written           [    N];
  int            inflight_until    [    N];
  int            wb_beats          [   16];
  int            n_wb_sent;
  logic   [ 3:0] script_valid;
  logic   [37:0] script_line       [PORTS];
  logic   [ 1:0] script_kind       [PORTS];
  bit            script_oldest     [PORTS];
  logic   [ 7:0] script_ssn        [PORTS];
  bit            snoop_queued_seen;
  bit            wbb_free_seen;
  bit            last_snoop_valid;
  logic   [37:0] last_snoop_line;

  function automatic logic [37:0] pool_line(int k);
    return 38'h0_1000 + 38'(k) * 38'h41;
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] v;
    for (int w = 0; w < 8; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit ssn_le(logic [7:0] a, logic [7:0] b);
    logic [7:0] d;
    d = b - a;
    return !d[7];
  endfunction

  task automatic clear_responders();
    beats.delete();
    passes.delete();
    dones.delete();
    useds.delete();
    parked.delete();
    wbacks.delete();
    for (int i = 0; i < N; i++) begin
      written[i]        = 2'b00;
      inflight_until[i] = -1;
    end
    for (int t = 0; t < 16; t++) wb_beats[t] = 0;
    script_valid = '0;
    snoop_queued_seen = 0;
  endtask

  // --------------------------------------------------------------------------
  // Observation at the clock edge
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // read REQs to the home
      if (mshr_req_valid && coh_req_ready && mshr_req_opcode != OP_WB) begin
        beat_t b;
        logic [1:0] g;
        bit e;
        int first_beat;
        if (force_grant >= 0) g = force_grant[1:0];
        else if (mshr_req_opcode == OP_RS) g = chance(50) ? GRANT_S : GRANT_E;
        else g = chance(50) ? GRANT_E : GRANT_M;
        e = force_error || chance(err_rate);
        force_error = 0;
        first_beat = beats_reversed ? 1 : ($urandom % 2);
        for (int k = 0; k < 2; k++) begin
          b.txn   = mshr_req_txn;
          b.beat  = (k == 0) ? first_beat[0] : !first_beat[0];
          b.grant = g;
          b.error = e;
          b.data  = random_beat();
          b.due   = cycle + 2 + k + ($urandom % (beat_delay_max + 1)) + ((k == 1) ? beat_gap : 0);
          beats.push_back(b);
        end
      end

      // fill beats taken
      if (coh_fill_valid && mshr_fill_ready) begin
        foreach (beats[k]) begin
          if (beats[k].txn == coh_fill_txn && beats[k].beat == coh_fill_beat) begin
            beats.delete(k);
            break;
          end
        end
      end

      // fill passes taken by the maintenance pipe
      if (mshr_mpf_valid && dp_mpf_ready) begin
        pass_t p;
        p.idx        = mshr_mpf_idx;
        p.beats      = mshr_mpf_beat_mask & ~written[mshr_mpf_idx];
        p.first      = (written[mshr_mpf_idx] == 2'b00);
        p.final_pass = (mshr_mpf_beat_mask | written[mshr_mpf_idx]) == 2'b11;
        p.prefetch   = mshr_mpf_prefetch;
        p.take       = cycle;
        p.outcome    = 0;
        p.ptr        = 8'h00;
        passes.push_back(p);
        inflight_until[p.idx] = cycle + 3;
        pipe_busy_until = cycle + pipe_gap;
      end

      // victim decision in m1, as grf_coh makes it
      foreach (passes[k]) begin
        if (passes[k].take == cycle - 1 && passes[k].first) begin
          logic [7:0] ptr;
          ptr = force_park ? force_park_ptr : ssn_base + 8'($urandom % 24) - 8'd8;
          if (passes[k].prefetch && (force_drop || chance(drop_rate))) begin
            passes[k].outcome = 2;
            force_drop = 0;
          end else if (!mshr_q_kept && !mshr_q_park_spent && !(mshr_q_has_store && ssn_le(
                  mshr_q_store_ssn, ptr
              )) && (force_park || chance(
                  park_rate
              ))) begin
            passes[k].outcome = 1;
            passes[k].ptr     = ptr;
            force_park        = 0;
          end else if (chance(abort_rate) || (abort_partial && partial_fill())) begin
            passes[k].outcome = 3;
          end
        end
      end

      // withdrawn parkings
      if (mshr_repl_withdraw) begin
        foreach (parked[k]) begin
          if (parked[k].idx == mshr_repl_withdraw_idx) begin
            parked.delete(k);
            break;
          end
        end
      end

      // write-back beats and WbAcks
      if (mshr_req_valid && coh_req_ready && mshr_req_opcode == OP_WB) n_wb_sent++;
      if (mshr_wbdat_valid && coh_wbdat_ready) begin
        wb_beats[mshr_wbdat_txn]++;
        if (wb_beats[mshr_wbdat_txn] == 2) begin
          timed_t w;
          wb_beats[mshr_wbdat_txn] = 0;
          w.idx = mshr_wbdat_txn;
          w.due = cycle + 1 + ($urandom % (wback_delay_max + 1));
          wbacks.push_back(w);
        end
      end
      snoop_queued_seen = dp_wbq_valid_m1 && mshr_wbq_queued;
      wbb_free_seen     = mshr_wbb_free;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus for the next cycle
  // --------------------------------------------------------------------------

  task automatic drive_idle();
    dp_mreq_valid       = '0;
    dp_mreq_line        = '0;
    dp_mreq_kind        = '0;
    dp_mreq_oldest      = '0;
    dp_mreq_ssn         = '0;
    coh_fill_valid      = 1'b0;
    coh_fill_txn        = '0;
    coh_fill_beat       = 1'b0;
    coh_fill_grant      = '0;
    coh_fill_error      = 1'b0;
    coh_fill_data       = '0;
    dp_mpf_ready        = 1'b0;
    dp_mpf_done         = 1'b0;
    dp_fill_mshr        = '0;
    dp_mpf_drop         = 1'b0;
    dp_mpf_drop_idx     = '0;
    dp_vic_valid        = 1'b0;
    dp_vic_line         = '0;
    dp_vic_data         = '0;
    coh_req_ready       = 1'b0;
    coh_wbdat_ready     = 1'b0;
    coh_compack_ready   = 1'b0;
    coh_wback_valid     = 1'b0;
    coh_wback_txn       = '0;
    dp_wbq_valid_m1     = 1'b0;
    dp_wbq_line_m1      = '0;
    dp_wbq_cancel_m2    = 1'b0;
    coh_mshr_q_idx      = '0;
    coh_repl_park_valid = 1'b0;
    coh_repl_park_mshr  = '0;
    coh_repl_park_ptr   = '0;
    rrb_repl_rel_valid  = 1'b0;
    rrb_repl_rel_mshr   = '0;
    dp_fill_used_valid  = 1'b0;
    dp_fill_used_mshr   = '0;
  endtask

  task automatic drive_wb_step();
    case (wb_step)
      1: begin
        dp_vic_valid = 1'b1;
        dp_vic_line  = pool_line(50);
        dp_vic_data  = {random_beat(), random_beat()};
      end
      2: begin
        dp_wbq_valid_m1 = 1'b1;
        dp_wbq_line_m1  = pool_line(50);
      end
      4: begin
        dp_vic_valid = 1'b1;
        dp_vic_line  = pool_line(51);
        dp_vic_data  = {random_beat(), random_beat()};
      end
      5: begin
        dp_wbq_valid_m1    = 1'b1;
        dp_wbq_line_m1     = pool_line(51);
        dp_mreq_valid[0]   = 1'b1;
        dp_mreq_line[37:0] = pool_line(51);
        dp_mreq_kind[1:0]  = K_LOAD;
      end
      6: begin
        dp_vic_valid = 1'b1;
        dp_vic_line  = wb_line;
        dp_vic_data  = {random_beat(), random_beat()};
      end
      7: begin
        dp_wbq_valid_m1 = 1'b1;
        dp_wbq_line_m1  = wb_line;
        coh_req_ready   = wb_credit;
      end
      8: begin
        coh_req_ready = 1'b1;
      end
      default: begin
      end
    endcase
  endtask

  always @(negedge clk) begin
    int next;
    bit q_set;
    next = cycle;
    drive_idle();
    if (rst_n) begin
      // readies
      coh_req_ready = chance(ready_rate) && chance(req_ready_rate);
      coh_wbdat_ready = chance(ready_rate);
      coh_compack_ready = chance(ready_rate);
      // the pipe takes an offer with unwritten beats and no pass in flight
      dp_mpf_ready      = mshr_mpf_valid && inflight_until[mshr_mpf_idx] < next &&
          (mshr_mpf_beat_mask & ~written[mshr_mpf_idx]) != 2'b00 && chance(ready_rate) &&
          next > pipe_busy_until;

      // requests
      for (int p = 0; p < PORTS; p++) begin
        if (script_valid[p]) begin
          dp_mreq_valid[p]       = 1'b1;
          dp_mreq_line[p*38+:38] = script_line[p];
          dp_mreq_kind[p*2+:2]   = script_kind[p];
          dp_mreq_oldest[p]      = script_oldest[p];
          dp_mreq_ssn[p*8+:8]    = script_ssn[p];
        end else if (gen_requests && chance(req_rate)) begin
          int r;
          r = $urandom % 100;
          dp_mreq_valid[p] = 1'b1;
          dp_mreq_line[p*38+:38] = pool_line($urandom % pool_size);
          dp_mreq_kind[p*2+:2]   = (r < 45) ? K_LOAD : (r < 65) ? K_STORE : (r < 75) ? K_ATOMIC : K_PREFETCH;
          dp_mreq_oldest[p] = chance(5) && dp_mreq_kind[p*2+:2] != K_PREFETCH;
          dp_mreq_ssn[p*8+:8] = ssn_base + 8'($urandom % 16);
        end
      end
      script_valid = '0;
      if (gen_requests && chance(10)) ssn_base = ssn_base + 8'd1;

      // fill beats from the home
      if (!home_hold) begin
        foreach (beats[k]) begin
          if (beats[k].due <= next) begin
            coh_fill_valid = 1'b1;
            coh_fill_txn   = beats[k].txn;
            coh_fill_beat  = beats[k].beat;
            coh_fill_grant = beats[k].grant;
            coh_fill_error = beats[k].error;
            coh_fill_data  = beats[k].data;
            break;
          end
        end
      end

      // victim query in m1, answer in m2
      q_set = 0;
      foreach (passes[k]) begin
        if (passes[k].take == next - 1 && passes[k].first) begin
          coh_mshr_q_idx = 3'(passes[k].idx);
          q_set = 1;
        end
      end
      // pass outcome in m2; a finished fill is installed in m3
      if (passes.size() > 0 && passes[0].take == next - 2) begin
        pass_t p;
        p = passes.pop_front();
        if (p.outcome == 1) begin
          timed_t r;
          coh_repl_park_valid = 1'b1;
          coh_repl_park_mshr = 3'(p.idx);
          coh_repl_park_ptr = p.ptr;
          r.idx = p.idx;
          r.due = next + 3 + ($urandom % (release_delay_max + 1));
          parked.push_back(r);
        end else if (p.outcome == 2) begin
          dp_mpf_drop     = 1'b1;
          dp_mpf_drop_idx = 3'(p.idx);
        end else if (p.outcome == 0) begin
          written[p.idx] = written[p.idx] | p.beats;
          if (p.final_pass) begin
            timed_t d;
            d.idx = p.idx;
            d.due = next + 1;
            dones.push_back(d);
          end
        end
      end
      if (!q_set) coh_mshr_q_idx = 3'($urandom % N);

      // fills installed
      foreach (dones[k]) begin
        if (dones[k].due <= next) begin
          timed_t u;
          dp_mpf_done           = 1'b1;
          dp_fill_mshr          = 3'(dones[k].idx);
          written[dones[k].idx] = 2'b00;
          if (used_delay >= 0 || (used_delay == -1 && chance(used_rate))) begin
            u.idx = dones[k].idx;
            u.due = next + ((used_delay >= 0) ? used_delay : ($urandom % 24));
            useds.push_back(u);
          end
          dones.delete(k);
          break;
        end
      end
      foreach (useds[k]) begin
        if (useds[k].due <= next) begin
          dp_fill_used_valid = 1'b1;
          dp_fill_used_mshr  = 3'(useds[k].idx);
          useds.delete(k);
          break;
        end
      end

      // parked fills released by the RRB
      foreach (parked[k]) begin
        if (parked[k].due <= next) begin
          rrb_repl_rel_valid = 1'b1;
          rrb_repl_rel_mshr  = 3'(parked[k].idx);
          parked.delete(k);
          break;
        end
      end

      // WbAcks
      foreach (wbacks[k]) begin
        if (wbacks[k].due <= next) begin
          coh_wback_valid = 1'b1;
          coh_wback_txn   = 4'(wbacks[k].idx);
          wbacks.delete(k);
          break;
        end
      end

      // snoops check the write-back buffer, and cancel what they answer
      dp_wbq_cancel_m2 = snoop_queued_seen;
      // the home has one snoop a line in flight, so a line is never in m1
      // and m2 together
      if (gen_snoops && chance(15)) begin
        dp_wbq_valid_m1 = 1'b1;
        if (u_model.wbs.size() > 0 && chance(75)) begin
          dp_wbq_line_m1 = u_model.wbs[$urandom%u_model.wbs.size()].line;
        end else begin
          dp_wbq_line_m1 = pool_line($urandom % pool_size);
        end
        if (last_snoop_valid && dp_wbq_line_m1 == last_snoop_line) dp_wbq_valid_m1 = 1'b0;
      end
      last_snoop_valid = dp_wbq_valid_m1;
      last_snoop_line  = dp_wbq_line_m1;

      // dirty victims
      if (gen_victims && wbb_free_seen && chance(12)) begin
        logic [37:0] line;
        line = pool_line($urandom % (pool_size + 8));
        if (!u_model.line_busy(line)) begin
          dp_vic_valid = 1'b1;
          dp_vic_line  = line;
          dp_vic_data  = {random_beat(), random_beat()};
        end
      end
      if (wb_direct) drive_wb_step();
    end
  end

  // --------------------------------------------------------------------------
  // Directed test tasks
  // --------------------------------------------------------------------------

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // Scripted requests are set just after a rising edge and driven at the
  // following falling edge, in the same cycle.
  task automatic at_cycle_start();
    @(posedge clk);
    #0.1;
  endtask

  task automatic request(int port, logic [37:0] line, logic [1:0] kind, bit oldest = 0,
                         logic [7:0] ssn = 8'h00);
    script_valid[port]  = 1'b1;
    script_line[port]   = line;
    script_kind[port]   = kind;
    script_oldest[port] = oldest;
    script_ssn[port]    = ssn;
  endtask

  task automatic wait_idle(int limit = 2000);
    int waited;
    tick(3);
    waited = 0;
    while ((u_model.busy_count() != 0 || u_model.wbs.size() != 0 || beats.size() != 0 ||
            parked.size() != 0 || wbacks.size() != 0) && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) begin
      $error("wait_idle: unit did not drain (busy %0d, write-backs %0d)", u_model.busy_count(),
             u_model.wbs.size());
    end
    tick(4);
  endtask

  task automatic quiet_knobs();
    gen_requests      = 0;
    gen_victims       = 0;
    gen_snoops        = 0;
    ready_rate        = 100;
    req_ready_rate    = 100;
    park_rate         = 0;
    drop_rate         = 0;
    beat_gap          = 0;
    abort_rate        = 0;
    pipe_gap          = 0;
    abort_partial     = 0;
    pipe_busy_until   = -1;
    err_rate          = 0;
    used_rate         = 0;
    beat_delay_max    = 0;
    wback_delay_max   = 4;
    release_delay_max = 10;
    home_hold         = 0;
    force_grant       = -1;
    force_error       = 0;
    force_park        = 0;
    force_drop        = 0;
    used_delay        = -2;
    beats_reversed    = 0;
    strict            = 1;
  endtask

  // Reset goes low at a falling edge and is released just after a rising
  // edge, so that a request made right after this task is driven in the
  // first cycle out of reset.
  task automatic do_reset(int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    clear_responders();
    repeat (cycles_low) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------

  task automatic test_load_used();
    $display("[%0d] test: load miss, CompAck on use", cycle);
    used_delay = 5;
    at_cycle_start();
    request(0, pool_line(1), K_LOAD);
    wait_idle();
    used_delay = -2;
  endtask

  task automatic test_timeout();
    $display("[%0d] test: CompAck after the timeout", cycle);
    used_delay = -2;
    at_cycle_start();
    request(1, pool_line(2), K_LOAD);
    wait_idle();
    used_delay = 20;
    at_cycle_start();
    request(1, pool_line(3), K_LOAD);
    wait_idle();
    used_delay = 0;
    at_cycle_start();
    request(2, pool_line(4), K_LOAD);
    wait_idle();
    used_delay = -2;
  endtask

  task automatic test_merge_before_issue();
    int ru_before;
    $display("[%0d] test: store merges before the read is sent", cycle);
    ru_before = u_model.n_ru;
    req_ready_rate = 0;
    at_cycle_start();
    request(0, pool_line(16), K_LOAD);
    at_cycle_start();
    request(0, pool_line(5), K_LOAD);
    tick(3);
    at_cycle_start();
    request(2, pool_line(5), K_STORE, 0, 8'h10);
    tick(2);
    req_ready_rate = 100;
    wait_idle();
    if (u_model.n_ru == ru_before) $error("store merge did not make a ReadUnique");
  endtask

  task automatic test_upgrade(logic [1:0] grant, bit expect_ru);
    int ru_before;
    $display("[%0d] test: store after ReadShared, grant %0d", cycle, grant);
    ru_before   = u_model.n_ru;
    force_grant = grant;
    home_hold   = 1;
    at_cycle_start();
    request(0, pool_line(6), K_LOAD);
    tick(4);
    at_cycle_start();
    request(2, pool_line(6), K_STORE, 0, 8'h20);
    tick(2);
    force_grant = GRANT_E;
    home_hold   = 0;
    wait_idle();
    force_grant = -1;
    if ((u_model.n_ru != ru_before) != expect_ru) $error("upgrade ReadUnique count wrong");
  endtask

  task automatic test_same_cycle();
    $display("[%0d] test: four ports on one line in one cycle", cycle);
    at_cycle_start();
    request(0, pool_line(7), K_LOAD);
    request(1, pool_line(7), K_LOAD);
    request(2, pool_line(7), K_STORE, 0, 8'h30);
    request(3, pool_line(7), K_PREFETCH);
    wait_idle();
    at_cycle_start();
    request(0, pool_line(8), K_LOAD);
    request(1, pool_line(9), K_LOAD);
    request(2, pool_line(10), K_STORE, 0, 8'h31);
    request(3, pool_line(11), K_PREFETCH);
    wait_idle();
  endtask

  task automatic test_reserve();
    int full_before;
    $display("[%0d] test: kept MSHR and prefetch reserve", cycle);
    full_before = u_model.n_full;
    home_hold   = 1;
    for (int k = 0; k < 7; k++) begin
      at_cycle_start();
      request(3, pool_line(20 + k), K_PREFETCH);
    end
    at_cycle_start();
    request(0, pool_line(30), K_LOAD);
    at_cycle_start();
    request(0, pool_line(31), K_LOAD);
    at_cycle_start();
    request(1, pool_line(32), K_LOAD, 1);
    at_cycle_start();
    request(1, pool_line(33), K_LOAD, 1);
    tick(3);
    if (u_model.n_full - full_before != 3)
      $error("reserve test saw %0d refusals, expected 3", u_model.n_full - full_before);
    if (mshr_busy_count != 8)
      $error("reserve test left %0d MSHRs busy, expected 8", mshr_busy_count);
    home_hold = 0;
    wait_idle();
  endtask

  task automatic test_error();
    $display("[%0d] test: fill with the error flag", cycle);
    force_error = 1;
    at_cycle_start();
    request(0, pool_line(12), K_LOAD);
    at_cycle_start();
    request(1, pool_line(12), K_LOAD);
    wait_idle();
    if (u_model.n_err == 0) $error("no error broadcast");
  endtask

  task automatic test_reversed_beats();
    $display("[%0d] test: beats in reverse order, slow", cycle);
    beats_reversed = 1;
    beat_delay_max = 6;
    strict = 0;
    for (int k = 0; k < 4; k++) begin
      at_cycle_start();
      request(k, pool_line(40 + k), K_LOAD);
    end
    wait_idle();
    beats_reversed = 0;
    beat_delay_max = 0;
    strict = 1;
  endtask

  function automatic bit parked_line(logic [37:0] line);
    int i;
    i = u_model.find_line(line);
    return i >= 0 && u_model.ph[i] == u_model.M_PARK;
  endfunction

  task automatic test_park();
    int withdraw_before;
    int waited;
    $display("[%0d] test: parked fill, release and withdrawal", cycle);
    force_park = 1;
    force_park_ptr = 8'h40;
    at_cycle_start();
    request(0, pool_line(13), K_LOAD);
    wait_idle();
    withdraw_before = u_model.n_withdraw;
    force_park = 1;
    force_park_ptr = 8'h40;
    release_delay_max = 0;
    at_cycle_start();
    request(0, pool_line(14), K_LOAD);
    waited = 0;
    while (!parked_line(
        pool_line(14)
    ) && waited < 100) begin
      tick();
      waited++;
    end
    if (waited >= 100) $error("fill did not park");
    foreach (parked[k]) parked[k].due = parked[k].due + 500;
    at_cycle_start();
    request(2, pool_line(14), K_STORE, 0, 8'h3E);
    tick(6);
    if (u_model.n_withdraw == withdraw_before) $error("no withdrawal after an older store merged");
    wait_idle();
    release_delay_max = 10;
  endtask

  // The RRB never releases this park; the MSHR withdraws it within the
  // limit, and the next victim choice of the fill may not park again.
  task automatic test_park_timeout();
    int timeout_before;
    int parks_before;
    int waited;
    $display("[%0d] test: park limit and choice after the timeout", cycle);
    timeout_before = u_model.n_park_timeout;
    force_park = 1;
    force_park_ptr = 8'h40;
    release_delay_max = 0;
    at_cycle_start();
    request(0, pool_line(16), K_LOAD);
    waited = 0;
    while (!parked_line(pool_line(16)) && waited < 100) begin
      tick();
      waited++;
    end
    if (waited >= 100) $error("fill did not park");
    foreach (parked[k]) parked[k].due = parked[k].due + 5000;
    parks_before = u_model.n_park;
    park_rate = 100;
    waited = 0;
    while (parked_line(pool_line(16)) && waited < 100) begin
      tick();
      waited++;
    end
    if (waited > 32) $error("park lasted %0d cycles", waited);
    if (u_model.n_park_timeout == timeout_before) $error("park did not time out");
    wait_idle();
    if (u_model.n_park != parks_before) $error("fill parked again after its park ran out");
    park_rate = 0;
    parked.delete();
    release_delay_max = 10;
  endtask

  task automatic test_drop();
    int drop_before;
    $display("[%0d] test: dropped prefetch", cycle);
    drop_before = u_model.n_drop;
    force_drop  = 1;
    at_cycle_start();
    request(3, pool_line(15), K_PREFETCH);
    wait_idle();
    if (u_model.n_drop == drop_before) $error("prefetch was not dropped");
  endtask

  // --------------------------------------------------------------------------
  // Write-back directed sequence (drives inputs itself)
  // --------------------------------------------------------------------------


  task automatic test_drop_race();
    int waited;
    int drop_before;
    $display("[%0d] test: demand merge in the cycle a prefetch is dropped", cycle);
    drop_before = u_model.n_drop;
    force_drop = 1;
    beat_gap = 12;
    at_cycle_start();
    request(3, pool_line(17), K_PREFETCH);
    waited = 0;
    while (!(passes.size() > 0 && passes[0].first && passes[0].take == cycle - 2) && waited < 100) begin
      at_cycle_start();
      waited++;
    end
    request(0, pool_line(17), K_LOAD);
    used_delay = 3;
    beat_gap   = 0;
    wait_idle();
    used_delay = -2;
    if (u_model.n_drop != drop_before)
      $error("prefetch dropped although a load merged in the drop cycle");
  endtask

  // A way taken by a first pass stays reserved until the fill's last pass
  function automatic bit partial_fill();
    for (int i = 0; i < 8; i++) begin
      if (written[i] == 2'b01 || written[i] == 2'b10) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The pipe starts nothing for two cycles after a pass, and first passes
  // are abandoned while another fill holds a way half written, so only the
  // half-written fill's second pass lets the others finish.
  task automatic test_pass_gap();
    for (int offset = 0; offset < 3; offset++) begin
      $display("[%0d] test: fill passes with pipe gaps, offset %0d", cycle, offset);
      pipe_gap      = 2;
      abort_partial = 1;
      beat_gap      = 30 + offset;
      at_cycle_start();
      request(0, pool_line(5), K_LOAD);
      tick(2);
      beat_gap = 0;
      for (int k = 0; k < 5; k++) begin
        at_cycle_start();
        request(k % 2, pool_line(6 + k), K_LOAD);
        tick();
      end
      wait_idle(400);
      pipe_gap      = 0;
      abort_partial = 0;
    end
  endtask

  task automatic test_wb_sequence();
    int cancel_before;
    int hazard_before;
    logic [37:0] line_a;
    logic [37:0] line_b;
    $display("[%0d] test: write-back buffer, snoop checks and hazards", cycle);
    cancel_before = u_model.n_cancel;
    hazard_before = u_model.n_hazard;
    line_a = pool_line(50);
    line_b = pool_line(51);
    wb_direct = 1;

    // victim A, snooped in the next cycle while queued, then cancelled
    wb_step = 1;
    tick(1);
    wb_step = 2;
    tick(1);
    wb_step = 3;
    tick(1);
    wb_step = 0;
    tick(3);
    if (u_model.n_cancel == cancel_before) $error("queued WriteBack was not cancelled");

    // victim B sent; a snoop sees it sent and a miss on it waits
    wb_step = 4;
    tick(1);
    wb_step = 0;
    while (u_model.wbs.size() != 0 && u_model.wbs[0].state inside {u_model.W_QUEUED, u_model.W_LOADED})
      tick();
    wb_step = 5;
    tick(1);
    wb_step = 0;
    tick(1);
    if (u_model.n_hazard == hazard_before) $error("miss on a tracked line did not wait");
    wb_direct = 0;
    wait_idle();
    at_cycle_start();
    request(0, line_b, K_LOAD);
    wait_idle();
  endtask

  // A WriteBack whose REQ flit is loaded but has no credit is still unsent.
  // credit_at_check 0: the snoop finds it queued, takes its data and cancels
  // it, and the flit must not leave although a credit arrives in the cancel
  // cycle. credit_at_check 1: the credit arrives in the check cycle, the flit
  // leaves and the snoop finds the WriteBack sent.
  function automatic bit wb_loaded(logic [37:0] line);
    int e;
    e = u_model.find_wb_line(line);
    return e >= 0 && u_model.wbs[e].state == u_model.W_LOADED;
  endfunction

  task automatic wb_credit_case(logic [37:0] line, bit credit_at_check);
    int cancel_before;
    int withdrawn_before;
    int left_before;
    int sent_before;
    int waited;
    $display("[%0d] test: snoop of a WriteBack waiting for a REQ credit, credit %s", cycle,
             credit_at_check ? "in the check cycle" : "in the cancel cycle");
    cancel_before    = u_model.n_cancel;
    withdrawn_before = u_model.n_wb_withdrawn;
    left_before      = u_model.n_wb_left_at_check;
    sent_before      = n_wb_sent;
    req_ready_rate   = 0;
    wb_direct        = 1;
    wb_line          = line;
    wb_credit        = credit_at_check;

    wb_step = 6;
    tick(1);
    wb_step = 0;
    waited  = 0;
    while (!wb_loaded(line) && waited < 20) begin
      tick();
      waited++;
    end
    if (waited >= 20) $error("WriteBack of %h was not loaded", line);
    tick(3);

    wb_step = 7;
    tick(1);
    wb_step = 8;
    tick(1);
    wb_step = 0;
    req_ready_rate = 100;
    tick(8);
    if (credit_at_check) begin
      if (u_model.n_wb_left_at_check == left_before || n_wb_sent == sent_before)
        $error("WriteBack did not leave in the cycle of the check");
    end else begin
      if (u_model.n_cancel == cancel_before || u_model.n_wb_withdrawn == withdrawn_before)
        $error("loaded WriteBack was not withdrawn");
      if (n_wb_sent != sent_before) $error("withdrawn WriteBack left the port");
    end
    wb_direct = 0;
    wait_idle();
  endtask

  task automatic test_wb_credit();
    wb_credit_case(pool_line(52), 0);
    wb_credit_case(pool_line(53), 1);
  endtask

  // --------------------------------------------------------------------------
  // Random phase
  // --------------------------------------------------------------------------

  task automatic random_phase(int cycles, int reset_at);
    $display("[%0d] test: random traffic, %0d cycles", cycle, cycles);
    strict            = 0;
    gen_requests      = 1;
    gen_victims       = 1;
    gen_snoops        = 1;
    req_rate          = 20;
    pool_size         = 14;
    ready_rate        = 70;
    park_rate         = 15;
    drop_rate         = 30;
    abort_rate        = 10;
    err_rate          = 4;
    used_rate         = 60;
    used_delay        = -1;
    beat_delay_max    = 12;
    wback_delay_max   = 30;
    release_delay_max = 40;
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("[%0d] reset in mid-traffic", cycle);
        do_reset(3);
      end
      if (c % 2000 == 1000) begin
        req_rate   = 5 + ($urandom % 40);
        ready_rate = 30 + ($urandom % 71);
        pool_size  = 6 + ($urandom % 20);
      end
      tick();
    end
    gen_requests = 0;
    gen_victims  = 0;
    gen_snoops   = 0;
    ready_rate   = 100;
    wait_idle(4000);
  endtask

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  int last_progress;
  int stalled;

  always @(posedge clk) begin
    if (!rst_n || u_model.progress != last_progress ||
        (u_model.busy_count() == 0 && u_model.wbs.size() == 0)) begin
      stalled <= 0;
    end else begin
      stalled <= stalled + 1;
    end
    last_progress <= u_model.progress;
    if (stalled > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", WATCHDOG_CYCLES, cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Clock gate of the entry lines
  // --------------------------------------------------------------------------

  // The gate closes after 16 cycles without a request and opens in the cycle
  // of the next one. Answers are checked by the model at the usual latency in
  // every cycle, gated or not.
  localparam int IDLE_GATE_CYCLES = 16;

  int idle_cycles;
  int n_gated;
  int n_wake;
  bit gated_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_cycles <= 0;
      gated_last  <= 0;
    end else begin
      bit gated;
      gated = regs_en_clkgate && !(|dp_mreq_valid) && idle_cycles >= IDLE_GATE_CYCLES;
      if (mshr_clk_gated !== gated)
        $error("[%0d] mshr_clk_gated %b, expected %b", cycle, mshr_clk_gated, gated);
      if (gated) n_gated++;
      if (gated_last && |dp_mreq_valid) n_wake++;
      gated_last  <= gated;
      idle_cycles <= (|dp_mreq_valid) ? 0 : idle_cycles + 1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && chance(1)) regs_en_clkgate = chance(80);
  end

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle     = 0;
    regs_en_clkgate = 1;
    n_gated   = 0;
    n_wake    = 0;
    ssn_base  = 8'h00;
    wb_direct = 0;
    wb_step   = 0;
    wb_line   = '0;
    wb_credit = 0;
    n_wb_sent = 0;
    pool_size = 14;
    req_rate  = 0;
    quiet_knobs();
    clear_responders();
    drive_idle();
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_load_used();
    test_timeout();
    test_merge_before_issue();
    test_upgrade(GRANT_S, 1);
    test_upgrade(GRANT_E, 0);
    test_same_cycle();
    test_reserve();
    test_error();
    test_reversed_beats();
    test_park();
    test_park_timeout();
    test_drop();
    test_drop_race();
    test_wb_sequence();
    test_wb_credit();
    test_pass_gap();

    random_phase(RANDOM_CYCLES, RANDOM_CYCLES / 2 + ($urandom % 1000));
    quiet_knobs();
    strict = 0;

    // an access in the first cycle after reset
    do_reset(2);
    request(0, pool_line(3), K_STORE, 0, 8'h01);
    wait_idle();

    $display("checks %0d, allocations %0d, merges %0d, hazards %0d, refusals %0d", u_model.checks,
             u_model.n_alloc, u_model.n_merge, u_model.n_hazard, u_model.n_full);
    $display(
        "upgrades %0d, parks %0d, withdrawals %0d (timed out %0d), drops %0d, errors %0d, write-backs %0d, cancels %0d",
        u_model.n_upgrade, u_model.n_park, u_model.n_withdraw, u_model.n_park_timeout, u_model.n_drop, u_model.n_err,
        u_model.n_wb, u_model.n_cancel);
    $display("loaded write-backs withdrawn %0d, sent in the cycle of their snoop check %0d",
             u_model.n_wb_withdrawn, u_model.n_wb_left_at_check);
    $display("gated cycles %0d, requests that woke the gate %0d", n_gated, n_wake);
    if (n_gated == 0 || n_wake == 0) $error("the line clock never closed and reopened");
    if (u_model.errors != 0) begin
      $fatal(1, "FAIL: %0d model errors", u_model.errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
