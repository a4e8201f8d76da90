// ============================================================================
// tb_grf_rrb.sv : unit testbench for grf_rrb
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_rrb;

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam int ENTRIES = GRF_RRB_ENTRIES;
  localparam int IDX_W = GRF_RRB_IDX_W;
  localparam int LINE_W = GRF_LINE_ADDR_W;
  localparam int SET_W = GRF_SET_W;
  localparam int WAYS = GRF_WAYS;
  localparam int WAY_W = GRF_WAY_W;
  localparam int SSN_W = GRF_SSN_W;
  localparam int SNP_W = GRF_SNP_ID_W;
  localparam int MSHR_W = GRF_MSHR_IDX_W;
  localparam int MSHRS = GRF_MSHR_ENTRIES;
  localparam int GROUP = GRF_RRB_GROUP;
  localparam int MAX_PINNED = GRF_MAX_PINNED;
  localparam int IDLE_CYCLES = GRF_IDLE_GATE_CYCLES;
  localparam int ANSWER_BOUND = GRF_PARK_ANSWER_BOUND;
  localparam int SET_POOL = 3;
  localparam int SSN_SPAN = 48;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int SB_SLOTS = GRF_SB_ENTRIES;
  localparam int SB_IDX_W = GRF_SB_IDX_W;
  localparam int POOL_LINES = SET_POOL * WAYS;

  `include "tb_grf_rrb_model.svh"

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                  clk;
  logic                  rst_n;
  logic [           1:0] regs_mode_active;
  logic                  regs_mode_pending;
  logic                  regs_en_rrb;
  logic                  regs_en_clkgate;
  logic                  sb_rrb_valid_d0;
  logic [    LINE_W-1:0] sb_rrb_line_d0;
  logic [     WAY_W-1:0] sb_rrb_way_d0;
  logic [     SSN_W-1:0] sb_rrb_ptr_d0;
  logic                  rrb_sb_grant_d0;
  logic [  SB_IDX_W-1:0] sb_drn_idx_d0;
  logic [  SB_SLOTS-1:0] sb_rrb_same_d0;
  logic [  SB_SLOTS-1:0] sb_lq_same;
  logic [  SB_SLOTS-1:0] sb_alloc_vec;
  logic [    LINE_W-1:0] sb_alloc_line;
  logic                  sb_boundary_valid;
  logic                  sb_bound_valid;
  logic [     SSN_W-1:0] sb_bound_ssn;
  logic                  lq_rrb_valid;
  logic                  lq_rrb_held;
  logic [    LINE_W-1:0] lq_rrb_line;
  logic [     WAY_W-1:0] lq_rrb_way;
  logic [     SSN_W-1:0] lq_rrb_ptr;
  logic                  rrb_lq_grant;
  logic [     SSN_W-1:0] sb_ssn_oldest;
  logic                  sb_ssn_any;
  logic                  sq_flush_valid;
  logic [     SSN_W-1:0] sq_flush_ssn;
  logic                  dp_snp_line_valid_m1;
  logic [    LINE_W-1:0] dp_snp_line_m1;
  logic                  dp_snp_unique_m1;
  logic                  dp_snp_line_valid_m2;
  logic [    LINE_W-1:0] dp_snp_line_m2;
  logic                  rrb_snp_park_m1;
  logic [     IDX_W-1:0] rrb_snp_idx_m1;
  logic                  dp_park_valid_m1;
  logic [     IDX_W-1:0] dp_park_idx_m1;
  logic [     SNP_W-1:0] dp_park_snp_id_m1;
  logic                  dp_park_unique_m1;
  logic                  rrb_rel_valid;
  logic [     IDX_W-1:0] rrb_rel_idx;
  logic [    LINE_W-1:0] rrb_rel_line;
  logic [     WAY_W-1:0] rrb_rel_way;
  logic [     SNP_W-1:0] rrb_rel_snp_id;
  logic                  rrb_rel_unique;
  logic [           3:0] rrb_rel_age;
  logic                  rrb_rel_drn_hit;
  logic                  dp_rel_ready;
  logic                  dp_snp_res_valid_m3;
  logic                  dp_snp_res_rel_m3;
  logic                  coh_snp_res_ready;
  logic                  dp_vicq_valid_m1;
  logic [     SET_W-1:0] coh_pin_q_set;
  logic [      WAYS-1:0] rrb_pin_mask;
  logic [WAYS*SSN_W-1:0] rrb_pin_ptr;
  logic [WAYS*IDX_W-1:0] rrb_pin_idx;
  logic [      WAYS-1:0] rrb_pin_slot_busy;
  logic                  coh_repl_park_valid;
  logic [     IDX_W-1:0] coh_repl_park_idx;
  logic [    MSHR_W-1:0] coh_repl_park_mshr;
  logic [     SSN_W-1:0] coh_repl_park_ptr;
  logic                  mshr_repl_withdraw;
  logic [    MSHR_W-1:0] mshr_repl_withdraw_idx;
  logic                  rrb_repl_rel_valid;
  logic [    MSHR_W-1:0] rrb_repl_rel_mshr;
  logic                  rrb_empty;
  logic                  rrb_full;
  logic [     SSN_W-1:0] rrb_max_ptr;
  logic                  rrb_max_ptr_valid;
  logic                  rrb_group_full;
  logic                  rrb_rel_pending;
  logic                  rrb_ev_park;
  logic                  rrb_ev_full;
  logic                  rrb_clk_gated;

  grf_rrb dut (.*);

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------

  rrb_model model = new();
  model_in_t in;
  model_out_t expect_out;
  model_out_t seen;
  int rel_answers[$];

  event cycle_done;
  bit driver_on;
  int seed;
  bit trace;
  int cycle;
  int errors;
  int checks;
  int last_progress;
  string test_name;

  // Cache contents the requesters may name
  bit [SET_W-1:0] pool_set[SET_POOL];
  bit [LINE_W-SET_W-1:0] pool_tag[SET_POOL][WAYS];

  // Store sequence: numbers from oldest up to next - 1 are incomplete
  bit [SSN_W-1:0] ssn_next;
  bit [SSN_W-1:0] ssn_oldest;
  int write_cycle;

  // Maintenance pipe stub
  typedef struct {
    bit valid;
    bit released;
    bit [LINE_W-1:0] line;
    bit uniq;
    bit [SNP_W-1:0] id;
    int write_cycle;
  } snoop_t;

  snoop_t snoop_queue[$];
  snoop_t stage_m1;
  snoop_t stage_m2;
  snoop_t stage_m3;
  bit [SNP_W-1:0] snoop_id_next;
  int answer_worst;
  int answer_count;

  // Coherence and MSHR stubs
  bit park_next_valid;
  bit [IDX_W-1:0] park_next_idx;
  bit [MSHR_W-1:0] park_next_mshr;
  bit [SSN_W-1:0] park_next_ptr;
  bit [MSHRS-1:0] mshr_parked;
  int withdrawn_at[MSHRS];
  bit withdraw_next_valid;
  bit [MSHR_W-1:0] withdraw_next_idx;
  bit [MSHR_W-1:0] released_last_mshr;
  bit released_last_valid;

  // SB stand-in for the RRB's line-match rows. Every pool line has its own
  // slot, loaded while the pool is new, and the spare slots take random
  // pool lines again and again. A slot is not drained in the cycle after
  // its allocation, as in the SB.
  bit [LINE_W-1:0] sb_image[SB_SLOTS];
  bit [SB_SLOTS-1:0] sb_image_valid;
  int preload_next;
  int sb_alloc_slot;
  int sb_recent_slot;

  // Knobs of the random traffic, in percent
  int p_sb;
  int p_lq;
  int p_same;
  int p_snoop;
  int p_ready;
  int p_alloc;
  int p_complete;
  int p_flush;
  int p_boundary;
  int p_park;
  int p_withdraw;
  int p_quiet;
  bit auto_park;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit [LINE_W-1:0] pool_line(int set_index, int way);
    return {pool_tag[set_index][way], pool_set[set_index]};
  endfunction

  function automatic bit [SSN_W-1:0] ssn_span();
    return ssn_next - ssn_oldest;
  endfunction

  // Pointer of an operation: some older store, or the last complete one
  function automatic bit [SSN_W-1:0] random_ptr();
    int span = ssn_span();
    return ssn_oldest - 1'b1 + SSN_W'($urandom_range(span));
  endfunction

  function automatic bit line_outstanding(bit [LINE_W-1:0] line);
    foreach (model.entry[index]) begin
      if (model.entry[index].valid && model.entry[index].home && model.entry[index].line == line) begin
        return 1;
      end
    end
    foreach (snoop_queue[index]) if (snoop_queue[index].line == line) return 1;
    if (stage_m1.valid && stage_m1.line == line) return 1;
    if (stage_m2.valid && stage_m2.line == line) return 1;
    if (stage_m3.valid && stage_m3.line == line) return 1;
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  task automatic fail(string what);
    errors++;
    $error("[%0d] %s: %s", cycle, test_name, what);
  endtask

  task automatic check_bit(string name, logic got, bit want);
    checks++;
    if (got !== want) fail($sformatf("%s is %b, model %b", name, got, want));
  endtask

  task automatic check_vec(string name, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s is %0h, model %0h", name, got, want));
  endtask

  task automatic compare();
    check_bit("rrb_sb_grant_d0", rrb_sb_grant_d0, expect_out.sb_grant);
    check_bit("rrb_lq_grant", rrb_lq_grant, expect_out.lq_grant);
    check_bit("rrb_snp_park_m1", rrb_snp_park_m1, expect_out.snp_park);
    if (expect_out.snp_park) check_vec("rrb_snp_idx_m1", rrb_snp_idx_m1, expect_out.snp_idx);
    check_bit("rrb_rel_valid", rrb_rel_valid, expect_out.rel_valid);
    if (expect_out.rel_valid) begin
      check_vec("rrb_rel_idx", rrb_rel_idx, expect_out.rel_idx);
      check_vec("rrb_rel_line", rrb_rel_line, expect_out.rel_line);
      check_vec("rrb_rel_way", rrb_rel_way, expect_out.rel_way);
      check_vec("rrb_rel_snp_id", rrb_rel_snp_id, expect_out.rel_snp_id);
      check_bit("rrb_rel_unique", rrb_rel_unique, expect_out.rel_unique);
      check_vec("rrb_rel_age", rrb_rel_age, expect_out.rel_age);
    end
    if (sb_image_valid[sb_drn_idx_d0]) begin
      check_bit("rrb_rel_drn_hit", rrb_rel_drn_hit, released_on(sb_image[sb_drn_idx_d0]));
    end
    check_vec("rrb_pin_mask", rrb_pin_mask, expect_out.pin_mask);
    check_vec("rrb_pin_slot_busy", rrb_pin_slot_busy, expect_out.pin_busy);
    for (int way = 0; way < WAYS; way++) begin
      if (expect_out.pin_mask[way]) begin
        check_vec($sformatf("rrb_pin_ptr[%0d]", way), rrb_pin_ptr[way*SSN_W+:SSN_W],
                  expect_out.pin_ptr[way]);
        check_vec($sformatf("rrb_pin_idx[%0d]", way), rrb_pin_idx[way*IDX_W+:IDX_W],
                  expect_out.pin_idx[way]);
      end
    end
    check_bit("rrb_repl_rel_valid", rrb_repl_rel_valid, expect_out.repl_valid);
    if (expect_out.repl_valid)
      check_vec("rrb_repl_rel_mshr", rrb_repl_rel_mshr, expect_out.repl_mshr);
    check_bit("rrb_empty", rrb_empty, expect_out.empty);
    check_bit("rrb_full", rrb_full, expect_out.full);
    check_bit("rrb_max_ptr_valid", rrb_max_ptr_valid, expect_out.max_valid);
    if (expect_out.max_valid) check_vec("rrb_max_ptr", rrb_max_ptr, expect_out.max_ptr);
    check_bit("rrb_group_full", rrb_group_full, expect_out.group_full);
    check_bit("rrb_rel_pending", rrb_rel_pending, expect_out.rel_pending);
    check_bit("rrb_ev_park", rrb_ev_park, expect_out.ev_park);
    check_bit("rrb_ev_full", rrb_ev_full, expect_out.ev_full);
    check_bit("rrb_clk_gated", rrb_clk_gated, expect_out.clk_gated);
  endtask

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------

  // The caller fills 'in' with the requests of the cycle. The stubs add the
  // store sequence, the pipe stages, the coherence park and the withdrawal.
  task automatic drive();
    in.oldest         = sb_ssn_any_value() ? ssn_oldest : SSN_W'($urandom);
    in.any            = sb_ssn_any_value();
    in.m1_valid       = stage_m1.valid;
    in.m1_line        = stage_m1.line;
    in.m1_unique      = stage_m1.uniq;
    in.m2_valid       = stage_m2.valid;
    in.m2_line        = stage_m2.line;
    in.res_valid      = stage_m3.valid;
    in.res_rel        = stage_m3.valid && stage_m3.released;
    in.rp_valid       = park_next_valid;
    in.rp_idx         = park_next_idx;
    in.rp_mshr        = park_next_mshr;
    in.rp_ptr         = park_next_ptr;
    in.wd_valid       = withdraw_next_valid;
    in.wd_idx         = withdraw_next_idx;

    regs_mode_active  = in.mode_active;
    regs_mode_pending = in.mode_pending;
    regs_en_rrb       = in.en_rrb;
    regs_en_clkgate   = in.en_clkgate;
    // The SB and the LQ never offer the line of a snoop in m1 or m2
    if (in.sb_valid && line_in_pipe(in.sb_line)) begin
      in.sb_valid = 0;
      model.note("SB held back: snoop on the line");
    end
    if (in.lq_valid && line_in_pipe(in.lq_line)) begin
      in.lq_valid = 0;
      model.note("LQ held back: snoop on the line");
    end
    // Nor do they offer a pointer outside the SSN window of the oldest
    // incomplete store
    if (in.sb_valid && !ptr_in_window(in.sb_ptr)) begin
      in.sb_valid = 0;
      model.note("SB held back: pointer outside the SSN window");
    end
    if (in.lq_valid && !ptr_in_window(in.lq_ptr)) begin
      in.lq_valid = 0;
      model.note("LQ held back: pointer outside the SSN window");
    end
    drive_sb_rows();

    sb_rrb_valid_d0        = in.sb_valid;
    sb_rrb_line_d0         = in.sb_line;
    sb_rrb_way_d0          = in.sb_way;
    sb_rrb_ptr_d0          = in.sb_ptr;
    sb_boundary_valid      = in.boundary;
    sb_bound_valid         = model.bound_valid;
    sb_bound_ssn           = model.bound_ptr + 1'b1;
    lq_rrb_valid           = in.lq_valid;
    lq_rrb_held            = in.lq_held;
    lq_rrb_line            = in.lq_line;
    lq_rrb_way             = in.lq_way;
    lq_rrb_ptr             = in.lq_ptr;
    sb_ssn_oldest          = in.oldest;
    sb_ssn_any             = in.any;
    sq_flush_valid         = in.flush;
    sq_flush_ssn           = in.flush_ssn;
    dp_snp_line_valid_m1   = in.m1_valid;
    dp_snp_line_m1         = in.m1_line;
    dp_snp_unique_m1       = in.m1_unique;
    dp_snp_line_valid_m2   = in.m2_valid;
    dp_snp_line_m2         = in.m2_line;
    dp_rel_ready           = in.rel_ready;
    dp_snp_res_valid_m3    = in.res_valid;
    dp_snp_res_rel_m3      = in.res_rel;
    coh_snp_res_ready      = 1'b1;
    dp_vicq_valid_m1       = in.vicq_valid;
    coh_pin_q_set          = in.q_set;
    coh_repl_park_valid    = in.rp_valid;
    coh_repl_park_idx      = in.rp_idx;
    coh_repl_park_mshr     = in.rp_mshr;
    coh_repl_park_ptr      = in.rp_ptr;
    mshr_repl_withdraw     = in.wd_valid;
    mshr_repl_withdraw_idx = in.wd_idx;
    dp_park_valid_m1       = 1'b0;
    dp_park_idx_m1         = '0;
    dp_park_snp_id_m1      = '0;
    dp_park_unique_m1      = 1'b0;
  endtask

  // A released snoop of the line is still to be handed out (rule P-6)
  function automatic bit released_on(bit [LINE_W-1:0] line);
    foreach (model.entry[index]) begin
      if (model.entry[index].valid && model.entry[index].rel && model.entry[index].home &&
          model.entry[index].line == line) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit line_in_pipe(bit [LINE_W-1:0] line);
    return (in.m1_valid && in.m1_line == line) || (in.m2_valid && in.m2_line == line);
  endfunction

  function automatic bit [SB_SLOTS-1:0] slots_of(bit [LINE_W-1:0] line);
    bit [SB_SLOTS-1:0] found = '0;
    for (int slot = 0; slot < SB_SLOTS; slot++) begin
      found[slot] = sb_image_valid[slot] && sb_image[slot] == line;
    end
    return found;
  endfunction

  // Allocation of the cycle, the drained slot and the same-line vectors
  task automatic drive_sb_rows();
    bit [SB_SLOTS-1:0] holders;
    int choices[$];

    sb_alloc_slot = -1;
    if (preload_next < POOL_LINES) begin
      sb_alloc_slot = preload_next;
      sb_alloc_line = pool_line(preload_next / WAYS, preload_next % WAYS);
      preload_next++;
    end else if (chance(20)) begin
      sb_alloc_slot = $urandom_range(SB_SLOTS - 1, POOL_LINES);
      sb_alloc_line = pool_line($urandom_range(SET_POOL - 1), $urandom_range(WAYS - 1));
    end else begin
      sb_alloc_line = {$urandom, $urandom};
    end
    sb_alloc_vec = (sb_alloc_slot < 0) ? '0 : SB_SLOTS'(1) << sb_alloc_slot;

    // The RRB writes a row a cycle after the allocation, and the SB never
    // drains an entry in the cycle after its allocation
    holders = slots_of(in.sb_line);
    if (sb_recent_slot >= 0) holders[sb_recent_slot] = 1'b0;
    if (in.sb_valid && holders == '0) fail($sformatf("SB line %h has no slot", in.sb_line));
    for (int slot = 0; slot < SB_SLOTS; slot++) if (holders[slot]) choices.push_back(slot);
    sb_drn_idx_d0 = (choices.size() == 0) ? SB_IDX_W'($urandom) :
        SB_IDX_W'(choices[$urandom_range(choices.size()-1)]);
    sb_rrb_same_d0 = slots_of(in.sb_line);
    sb_lq_same = slots_of(in.lq_line);
  endtask

  task automatic update_sb_image();
    sb_recent_slot = sb_alloc_slot;
    if (sb_alloc_slot >= 0) begin
      sb_image[sb_alloc_slot]       = sb_alloc_line;
      sb_image_valid[sb_alloc_slot] = 1'b1;
    end
  endtask

  function automatic bit ptr_in_window(bit [SSN_W-1:0] ptr);
    return in.any && (ptr == in.oldest || ssn_before(in.oldest, ptr));
  endfunction

  function automatic bit sb_ssn_any_value();
    return ssn_next != ssn_oldest;
  endfunction

  task automatic tick();
    snoop_t handed_snoop;
    bit handed;
    bit [WAYS-1:0] pin_mask;
    bit [WAYS-1:0] pin_busy;
    bit [WAYS*SSN_W-1:0] pin_ptr;
    bit [WAYS*IDX_W-1:0] pin_idx;

    drive();
    #1;

    // The pipe parks a new snoop that the RRB matches
    in.park_valid = 0;
    if (auto_park && stage_m1.valid && !stage_m1.released && rrb_snp_park_m1 === 1'b1) begin
      in.park_valid  = 1;
      in.park_idx    = rrb_snp_idx_m1;
      in.park_id     = stage_m1.id;
      in.park_unique = stage_m1.uniq;
    end
    if (stage_m1.valid && stage_m1.released && rrb_snp_park_m1 === 1'b1) begin
      fail("released snoop matched an entry again");
    end
    dp_park_valid_m1  = in.park_valid;
    dp_park_idx_m1    = in.park_idx;
    dp_park_snp_id_m1 = in.park_id;
    dp_park_unique_m1 = in.park_unique;
    #1;

    if (rst_n) begin
      expect_out = model.comb(in);
      if (trace) show_cycle();
      compare();
    end
    handed   = rrb_rel_valid === 1'b1 && in.rel_ready;
    pin_mask = rrb_pin_mask;
    pin_busy = rrb_pin_slot_busy;
    pin_ptr  = rrb_pin_ptr;
    pin_idx  = rrb_pin_idx;
    sample_seen();
    if (handed) begin
      handed_snoop = '{
          valid: 1,
          released: 1,
          line: rrb_rel_line,
          uniq: rrb_rel_unique,
          id: rrb_rel_snp_id,
          write_cycle: cycle - model.entry[rrb_rel_idx].age
      };
    end
    if (rrb_sb_grant_d0 === 1'b1 || rrb_lq_grant === 1'b1 || handed || rrb_repl_rel_valid === 1'b1) begin
      last_progress = cycle;
    end

    @(posedge clk);
    update_sb_image();
    if (rst_n) model.step(in);
    else model.reset();

    // Answers leave m3 in this cycle, and RSP out in the next
    if (rst_n && stage_m3.valid && stage_m3.released) begin
      int latency = cycle + 1 - stage_m3.write_cycle;
      rel_answers.push_back(cycle);
      answer_count++;
      if (latency > answer_worst) answer_worst = latency;
    end
    cycle++;

    // Pipe stages: a released snoop takes m0 ahead of a new one
    stage_m3 = stage_m2;
    stage_m2 = (stage_m1.valid && !in.park_valid) ? stage_m1 : '{default: 0};
    if (handed) begin
      stage_m1 = handed_snoop;
    end else if (snoop_queue.size() != 0) begin
      stage_m1 = snoop_queue.pop_front();
    end else begin
      stage_m1 = '{default: 0};
    end

    // MSHR stub: releases and withdrawals
    released_last_valid = 0;
    if (rrb_repl_rel_valid === 1'b1) begin
      if (!mshr_parked[rrb_repl_rel_mshr] && withdrawn_at[rrb_repl_rel_mshr] < cycle - 2) begin
        fail($sformatf("MSHR %0d released but not parked", rrb_repl_rel_mshr));
      end
      mshr_parked[rrb_repl_rel_mshr] = 0;
      released_last_valid = 1;
      released_last_mshr = rrb_repl_rel_mshr;
    end
    if (park_next_valid) mshr_parked[park_next_mshr] = 1;
    park_next_valid = 0;
    withdraw_next_valid = 0;

    // Coherence stub: park a fill on a way pinned by an entry
    if (rst_n && chance(p_park)) begin
      int candidates[$];
      for (int way = 0; way < WAYS; way++)
      if (pin_mask[way] && !pin_busy[way]) candidates.push_back(way);
      for (int mshr = 0; mshr < MSHRS && candidates.size() != 0; mshr++) begin
        if (!mshr_parked[mshr]) begin
          int way = candidates[$urandom_range(candidates.size()-1)];
          park_next_valid = 1;
          park_next_idx   = pin_idx[way*IDX_W+:IDX_W];
          park_next_mshr  = mshr;
          park_next_ptr   = pin_ptr[way*SSN_W+:SSN_W];
          break;
        end
      end
    end
    if (rst_n && chance(p_withdraw)) begin
      if (released_last_valid && chance(30)) begin
        withdraw_next_valid = 1;
        withdraw_next_idx   = released_last_mshr;
      end else begin
        for (int mshr = 0; mshr < MSHRS; mshr++) begin
          if (mshr_parked[mshr] && !(park_next_valid && park_next_mshr == mshr)) begin
            withdraw_next_valid = 1;
            withdraw_next_idx   = mshr;
            mshr_parked[mshr]   = 0;
            withdrawn_at[mshr]  = cycle;
            break;
          end
        end
      end
    end
    #1;
  endtask

  task automatic show_cycle();
    $display(
        "[%0d] sb %b %h w%0d p%0d bnd %b | lq %b %h w%0d p%0d | old %0d any %b fl %b %0d | m1 %b %h u%b park %b i%0d | rp %b i%0d m%0d p%0d wd %b m%0d | rdy %b res %b/%b",
        cycle, in.sb_valid, in.sb_line, in.sb_way, in.sb_ptr, in.boundary, in.lq_valid, in.lq_line,
        in.lq_way, in.lq_ptr, in.oldest, in.any, in.flush, in.flush_ssn, in.m1_valid, in.m1_line,
        in.m1_unique, in.park_valid, in.park_idx, in.rp_valid, in.rp_idx, in.rp_mshr, in.rp_ptr,
        in.wd_valid, in.wd_idx, in.rel_ready, in.res_valid, in.res_rel);
    $display("       dut grant %b%b full %b cnt %0d | model grant %b%b full %b cnt %0d",
             rrb_sb_grant_d0, rrb_lq_grant, rrb_group_full, dut.group_count_q, expect_out.sb_grant,
             expect_out.lq_grant, expect_out.group_full, model.group_count);
    foreach (model.entry[index]) begin
      if (model.entry[index].valid || dut.entry_valid[index]) begin
        $display(
            "       e%0d model v%b r%b s%b o%b h%b rp%b %h w%0d p%0d a%0d | dut v%b r%b o%b h%b rp%b p%0d",
            index, model.entry[index].valid, model.entry[index].rel, model.entry[index].store,
            model.entry[index].open, model.entry[index].home, model.entry[index].repl,
            model.entry[index].line, model.entry[index].way, model.entry[index].ptr,
            model.entry[index].age, dut.entry_valid[index], dut.entry_rel[index],
            dut.entry_open[index], dut.entry_home[index], dut.entry_repl[index],
            dut.entry_ptr[index*SSN_W+:SSN_W]);
      end
    end
  endtask

  task automatic sample_seen();
    seen.sb_grant  = rrb_sb_grant_d0;
    seen.lq_grant  = rrb_lq_grant;
    seen.snp_park  = rrb_snp_park_m1;
    seen.snp_idx   = rrb_snp_idx_m1;
    seen.rel_valid = rrb_rel_valid;
    seen.rel_idx   = rrb_rel_idx;
    seen.rel_line  = rrb_rel_line;
    seen.rel_age   = rrb_rel_age;
    seen.pin_mask  = rrb_pin_mask;
    seen.pin_busy  = rrb_pin_slot_busy;
    for (int way = 0; way < WAYS; way++) begin
      seen.pin_ptr[way] = rrb_pin_ptr[way*SSN_W+:SSN_W];
      seen.pin_idx[way] = rrb_pin_idx[way*IDX_W+:IDX_W];
    end
    seen.repl_valid  = rrb_repl_rel_valid;
    seen.repl_mshr   = rrb_repl_rel_mshr;
    seen.empty       = rrb_empty;
    seen.full        = rrb_full;
    seen.max_ptr     = rrb_max_ptr;
    seen.max_valid   = rrb_max_ptr_valid;
    seen.group_full  = rrb_group_full;
    seen.rel_pending = rrb_rel_pending;
    seen.ev_park     = rrb_ev_park;
    seen.ev_full     = rrb_ev_full;
    seen.clk_gated   = rrb_clk_gated;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------

  task automatic idle_inputs();
    in.sb_valid   = 0;
    in.lq_valid   = 0;
    in.boundary   = 0;
    in.flush      = 0;
    in.park_valid = 0;
  endtask

  task automatic default_regs();
    in.mode_active  = GRF_MODE_TSO_RRB;
    in.mode_pending = 0;
    in.en_rrb       = 1;
    in.en_clkgate   = 1;
    in.rel_ready    = 1;
    in.q_set        = pool_set[0];
    in.vicq_valid   = 0;
  endtask

  task automatic sb_request(bit [LINE_W-1:0] line, bit [WAY_W-1:0] way, bit [SSN_W-1:0] ptr);
    in.sb_valid = 1;
    in.sb_line  = line;
    in.sb_way   = way;
    in.sb_ptr   = ptr;
  endtask

  task automatic lq_request(bit [LINE_W-1:0] line, bit [WAY_W-1:0] way, bit [SSN_W-1:0] ptr);
    in.lq_valid = 1;
    in.lq_line  = line;
    in.lq_way   = way;
    in.lq_ptr   = ptr;
  endtask

  task automatic add_snoop(bit [LINE_W-1:0] line, bit uniq);
    snoop_queue.push_back('{valid: 1, released: 0, line: line, uniq: uniq, id: snoop_id_next,
                          write_cycle: -1});
    snoop_id_next++;
  endtask

  task automatic alloc_stores(int count);
    ssn_next += SSN_W'(count);
  endtask

  // Completes the oldest stores before the next cycle. The SB shows the new
  // oldest in that cycle, so the last store was written in this one.
  task automatic complete_stores(int count);
    if (count > ssn_span()) count = ssn_span();
    ssn_oldest += SSN_W'(count);
    write_cycle = cycle - 1;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    default_regs();
    snoop_queue.delete();
    stage_m1 = '{default: 0};
    stage_m2 = '{default: 0};
    stage_m3 = '{default: 0};
    park_next_valid = 0;
    withdraw_next_valid = 0;
    mshr_parked = '0;
    released_last_valid = 0;
    foreach (withdrawn_at[mshr]) withdrawn_at[mshr] = -100;
    ssn_oldest = ssn_next;
    rel_answers.delete();
    repeat (2) @(cycle_done);
    model.reset();
    rst_n = 1'b1;

    // The match rows are written again after reset
    preload_next = 0;
    while (preload_next < POOL_LINES) @(cycle_done);
    @(cycle_done);
    last_progress = cycle;
  endtask

  // Every pool line gets its own SB slot before it is requested
  task automatic new_pool();
    preload_next = 0;
    for (int set_index = 0; set_index < SET_POOL; set_index++) begin
      pool_set[set_index] = SET_W'(set_index * 21 + $urandom_range(20));
      for (int way = 0; way < WAYS; way++) begin
        pool_tag[set_index][way] = {$urandom, $urandom} + way;
      end
    end
  endtask

  task automatic knobs_off();
    p_sb = 0;
    p_lq = 0;
    p_same = 0;
    p_snoop = 0;
    p_ready = 100;
    p_alloc = 0;
    p_complete = 0;
    p_flush = 0;
    p_boundary = 0;
    p_park = 0;
    p_withdraw = 0;
    p_quiet = 0;
    auto_park = 1;
  endtask

  `include "tb_grf_rrb_tests.svh"

  // Every case named here must have happened at least once in the run
  string must_cover[] = '{
      "SB new entry",
      "LQ new entry",
      "SB merge moves pointer",
      "LQ merge moves pointer",
      "LQ merge keeps pointer",
      "LQ merge joins the group",
      "same-line pair granted",
      "SB refused: mode",
      "LQ refused: group full",
      "LQ held back: snoop on the line",
      "LQ refused: flush",
      "SB refused: victim query",
      "LQ refused: victim query",
      "LQ refused: entry released or parked",
      "LQ refused: older than the boundary",
      "SB refused: no free entry",
      "SB refused: pin limit",
      "LQ refused: pin limit",
      "snoop parked",
      "released snoop handed out",
      "hand-out waits for ready",
      "replacement parked",
      "replacement sent back",
      "replacement withdrawn",
      "stale withdrawal ignored",
      "boundary",
      "group reopened",
      "refused for lack of an entry",
      "refused with the group full",
      "all entries in use",
      "pointer clamped by a flush",
      "several released together",
      "payload clock gated",
      "release waits past 7 cycles"
  };

  task automatic report_cover();
    foreach (model.covered[what]) $display("tb_grf_rrb: cover %s: %0d", what, model.covered[what]);
    foreach (must_cover[index]) begin
      if (!model.covered.exists(must_cover[index])) begin
        errors++;
        $error("tb_grf_rrb: case never reached: %s", must_cover[index]);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle driver
  // --------------------------------------------------------------------------

  // Only this process runs tick(). A test sets 'in' when cycle_done fires
  // and waits for the next one; the delay keeps the two from racing.
  initial begin
    wait (driver_on);
    forever begin
      #1;
      tick();
      ->cycle_done;
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > WATCHDOG_CYCLES) begin
      $fatal(1, "[%0d] %s: no grant, release or hand-out for %0d cycles", cycle, test_name,
             WATCHDOG_CYCLES);
    end
  end

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    checks = 0;
    answer_worst = 0;
    answer_count = 0;
    snoop_id_next = 0;
    ssn_next = 8'd10;
    ssn_oldest = 8'd10;
    write_cycle = 0;
    sb_recent_slot = -1;
    test_name = "reset";
    knobs_off();
    new_pool();
    rst_n = 1'b0;
    idle_inputs();
    default_regs();
    driver_on = 1;
    do_reset();

    run_directed();
    run_random();

    report_cover();
    $display(
        "tb_grf_rrb: seed %0d, %0d cycles, %0d checks, %0d errors, worst random answer %0d cycles over %0d",
        seed, cycle, checks, errors, answer_worst, answer_count);
    if (errors != 0) begin
      $fatal(1, "tb_grf_rrb: FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
