// ============================================================================
// tb_fig_probe.sv
// Port timing, clock gates, RRB and MSHR use of each unit
// ============================================================================

package tb_fig_probe_pkg;

  localparam int UNITS   = 8;
  localparam int ENTRIES = 32;
  localparam int GATES   = 14;  // POWER_STAT bits 0 to 13
  localparam int LAT_MAX = 64;

  // Gates in POWER_STAT order
  localparam int GATE_LQ   = 0;
  localparam int GATE_SQ   = 1;
  localparam int GATE_SB   = 2;
  localparam int GATE_RRB  = 3;
  localparam int GATE_PF   = 4;
  localparam int GATE_BANK = 5;
  localparam int GATE_MSHR = 13;

  typedef struct {
    longint cycles;

    // Port rates
    longint ld_issues;
    longint ld_data;
    longint ld_cpl;
    longint st_issues;
    longint st_cpl;
    longint ld_allocs;
    longint st_allocs;

    // Issue to data of loads whose first pass was a predicted hit, apart
    // for those that waited in the LQ for a pipe
    longint issue_cycle    [ENTRIES];
    bit     first_result   [ENTRIES];
    bit     predicted_hit  [ENTRIES];
    bit     direct         [ENTRIES];  // entered s0 in its issue cycle
    longint latency_count  [LAT_MAX];
    longint waited_count   [LAT_MAX];
    longint other_count    [LAT_MAX];
    longint replay_cause   [8];
    int     last_latency;
    bit     last_predicted;

    // Store-type issue to completion of the last store
    longint st_issue_cycle;
    int     last_st_latency;

    // Clock gates
    bit     gated          [GATES];
    longint last_active    [GATES];
    longint closures       [GATES];
    int     close_delay    [GATES];
    int     delay_min      [GATES];
    int     delay_max      [GATES];
    bit     imprecise      [GATES];  // last use inferred from a fill or snoop
    longint loose_closures [GATES];
    longint gated_held     [GATES];  // cycles gated while the queue holds entries
    longint gated_used     [GATES];  // cycles gated while used
    longint gated_cycles   [GATES];

    // RRB entries alive, followed from entry grants, pointer releases and
    // snoop hand-backs, and compared with rrb_empty and rrb_full
    int     rrb_live;
    int     rrb_live_max;
    longint rrb_live_disagree;

    // MSHRs in use
    int     mshr_busy;
    int     mshr_busy_max;
  } tb_fig_view_t;

  tb_fig_view_t view[UNITS];

  function automatic void clear_rates(int unit);
    view[unit].ld_issues = 0;
    view[unit].ld_data   = 0;
    view[unit].ld_cpl    = 0;
    view[unit].st_issues = 0;
    view[unit].st_cpl    = 0;
    view[unit].ld_allocs = 0;
    view[unit].st_allocs = 0;
  endfunction

  function automatic void clear_latency(int unit);
    foreach (view[unit].latency_count[n]) begin
      view[unit].latency_count[n] = 0;
      view[unit].waited_count[n]  = 0;
      view[unit].other_count[n]   = 0;
    end
    foreach (view[unit].replay_cause[n]) view[unit].replay_cause[n] = 0;

  endfunction

  function automatic void clear_gates(int unit);
    for (int g = 0; g < GATES; g++) begin
      view[unit].closures[g]       = 0;
      view[unit].delay_min[g]      = 1 << 30;
      view[unit].delay_max[g]      = -1;
      view[unit].loose_closures[g] = 0;
      view[unit].gated_held[g]     = 0;
      view[unit].gated_used[g]     = 0;
      view[unit].gated_cycles[g]   = 0;
    end
  endfunction

  function automatic void clear_live(int unit);
    view[unit].rrb_live_max      = 0;
    view[unit].rrb_live_disagree = 0;
    view[unit].mshr_busy_max     = 0;
  endfunction

  function automatic string gate_name(int gate);
    string names[GATE_BANK] = '{"lq", "sq", "sb", "rrb", "pf"};
    if (gate < GATE_BANK) return names[gate];
    if (gate == GATE_MSHR) return "mshr";
    return $sformatf("bank%0d", gate - GATE_BANK);
  endfunction

endpackage

module tb_fig_probe #(
    parameter int       LQ_IDX_W    = 5,
    parameter int       LQ_ENTRIES  = 32,
    parameter int       SQ_ENTRIES  = 24,
    parameter int       PA_W        = 44,
    parameter int       BANKS       = 8,
    parameter bit [1:0] LDRES_DONE  = 2'd0,
    parameter int       LINE_W      = 38,
    parameter int       SSN_W       = 8,
    parameter int       RRB_ENTRIES = 16,
    parameter int       MSHR_CNT_W  = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          1:0] core_ld_alloc_valid,
    input logic                 core_st_alloc_valid,
    input logic [          1:0] core_ld_issue_valid,
    input logic [2*LQ_IDX_W-1:0] core_ld_issue_lq_idx,
    input logic                 core_st_issue_valid,
    input logic [          1:0] lsu_ld_data_valid,
    input logic [2*LQ_IDX_W-1:0] lsu_ld_data_lq_idx,
    input logic [          1:0] lsu_ld_cpl_valid,
    input logic                 lsu_st_cpl_valid,
    input logic [          5:0] lsu_lq_free,
    input logic [          5:0] lsu_sq_free,
    input logic [          1:0] lq_ld_valid_s0,
    input logic [2*LQ_IDX_W-1:0] lq_ld_idx_s0,
    input logic [   2*PA_W-1:0] lq_ld_addr_s0,
    input logic [          1:0] dp_ld_res_valid_s3,
    input logic [2*LQ_IDX_W-1:0] dp_ld_res_idx_s3,
    input logic [          3:0] dp_ld_res_kind_s3,
    input logic [          5:0] dp_ld_res_cause_s3,
    input logic [          1:0] dp_ld_res_hit_s3,
    input logic                 sq_cmt_valid,
    input logic                 sb_cmt_ready,
    input logic                 sq_st_issued_valid,
    input logic                 sq_empty,
    input logic                 sb_empty,
    input logic                 rrb_empty,
    input logic                 sb_rrb_valid_d0,
    input logic                 rrb_sb_grant_d0,
    input logic                 lq_rrb_valid,
    input logic                 rrb_lq_grant,
    input logic                 sb_drn_valid_d0,
    input logic [         63:0] sb_drn_mask_d0,
    input logic [          1:0] dp_pf_train_valid_s3,
    input logic                 pf_req_valid,
    input logic                 dp_pf_issued,
    input logic                 dp_pf_dropped,
    input logic                 home_dat_valid,
    input logic                 home_snp_valid,
    input logic                 lq_clk_gated,
    input logic                 sq_pwr_gated,
    input logic                 sb_clk_gated,
    input logic                 rrb_clk_gated,
    input logic                 pf_clk_gated,
    input logic [    BANKS-1:0] dp_bank_gated,
    input logic [          3:0] dp_mreq_valid,
    input logic                 mshr_clk_gated,
    input logic                 rrb_full,
    input logic [   LINE_W-1:0] sb_rrb_line_d0,
    input logic [    SSN_W-1:0] sb_rrb_ptr_d0,
    input logic [   LINE_W-1:0] lq_rrb_line,
    input logic [    SSN_W-1:0] lq_rrb_ptr,
    input logic [    SSN_W-1:0] sb_ssn_oldest,
    input logic                 sb_ssn_any,
    input logic                 sq_flush_valid,
    input logic [    SSN_W-1:0] sq_flush_ssn,
    input logic                 dp_park_valid_m1,
    input logic [   LINE_W-1:0] dp_snp_line_m1,
    input logic                 rrb_rel_valid,
    input logic [   LINE_W-1:0] rrb_rel_line,
    input logic                 dp_rel_ready,
    input logic [MSHR_CNT_W-1:0] mshr_busy_count
);

  import tb_fig_probe_pkg::*;

  // Every bank is taken busy for this long after a fill beat or a snoop,
  // which covers the maintenance pipe's line reads and writes.
  localparam int MAINT_BUSY = 8;

  int         unit;
  logic [BANKS-1:0] bank_s1;
  logic [BANKS-1:0] bank_d1;
  logic             ld_issued;
  int         maint_left;
  bit         log_on;

  initial begin
    unit   = tb_rrb_probe_pkg::unit_of($sformatf("%m"));
    log_on = $test$plusargs("log");
    clear_rates(unit);
    clear_latency(unit);
    clear_gates(unit);
    clear_live(unit);
  end

  function automatic logic [BANKS-1:0] bank_of(logic [PA_W-1:0] addr);
    return BANKS'(1) << addr[5:3];
  endfunction

  function automatic logic [BANKS-1:0] banks_of_mask(logic [63:0] mask);
    logic [BANKS-1:0] banks;
    for (int b = 0; b < BANKS; b++) banks[b] = |mask[8*b+:8];
    return banks;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_s1    <= '0;
      bank_d1    <= '0;
      ld_issued  <= 1'b0;
      maint_left <= 0;
    end else begin
      ld_issued <= |core_ld_issue_valid;
      bank_s1 <= (lq_ld_valid_s0[0] ? bank_of(lq_ld_addr_s0[0+:PA_W]) : '0) |
                 (lq_ld_valid_s0[1] ? bank_of(lq_ld_addr_s0[PA_W+:PA_W]) : '0);
      bank_d1 <= sb_drn_valid_d0 ? banks_of_mask(sb_drn_mask_d0) : '0;
      if (home_dat_valid || home_snp_valid) maint_left <= MAINT_BUSY;
      else if (maint_left > 0) maint_left <= maint_left - 1;
    end
  end

  // A queue's CAM is used when an address is written into it: a load's
  // address the cycle after its issue, a store's when it arrives in the SQ,
  // a commit into the SB, an RRB entry made or updated. The prefetcher is
  // used by a training event, a probe or a probe's result, a bank by a read
  // or a write.
  function automatic bit busy(int gate);
    case (gate)
      GATE_LQ:  return ld_issued;
      GATE_SQ:  return sq_st_issued_valid;
      GATE_SB:  return sq_cmt_valid && sb_cmt_ready;
      GATE_RRB: return sb_rrb_valid_d0 && rrb_sb_grant_d0 || lq_rrb_valid && rrb_lq_grant;
      GATE_PF:  return dp_pf_train_valid_s3 != 0 || pf_req_valid || dp_pf_issued || dp_pf_dropped;
      GATE_MSHR: return dp_mreq_valid != 0;
      default:
      return bank_s1[gate-GATE_BANK] || bank_d1[gate-GATE_BANK] || maint_left > 0;
    endcase
  endfunction

  function automatic bit holding(int gate);
    case (gate)
      GATE_LQ:  return lsu_lq_free != 6'(LQ_ENTRIES);
      GATE_SQ:  return !sq_empty;
      GATE_SB:  return !sb_empty;
      GATE_RRB: return !rrb_empty;
      default:  return 1'b0;
    endcase
  endfunction

  function automatic bit loose(int gate);
    return gate >= GATE_BANK && gate < GATE_MSHR && maint_left > 0 && !bank_s1[gate-GATE_BANK] &&
        !bank_d1[gate-GATE_BANK];
  endfunction

  function automatic bit status(int gate);
    case (gate)
      GATE_LQ:  return lq_clk_gated;
      GATE_SQ:  return sq_pwr_gated;
      GATE_SB:  return sb_clk_gated;
      GATE_RRB: return rrb_clk_gated;
      GATE_PF:  return pf_clk_gated;
      GATE_MSHR: return mshr_clk_gated;
      default:  return dp_bank_gated[gate-GATE_BANK];
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      longint now;
      view[unit].cycles++;
      now = view[unit].cycles;

      // Port rates
      view[unit].ld_allocs += $countones(core_ld_alloc_valid);
      view[unit].st_allocs += core_st_alloc_valid;
      view[unit].ld_issues += $countones(core_ld_issue_valid);
      view[unit].st_issues += core_st_issue_valid;
      view[unit].ld_data   += $countones(lsu_ld_data_valid);
      view[unit].ld_cpl    += $countones(lsu_ld_cpl_valid);
      view[unit].st_cpl    += lsu_st_cpl_valid;

      // Issue, first pass and data of each load
      for (int slot = 0; slot < 2; slot++) begin
        if (core_ld_issue_valid[slot]) begin
          int idx;
          idx = int'(core_ld_issue_lq_idx[LQ_IDX_W*slot+:LQ_IDX_W]);
          view[unit].issue_cycle[idx]   = now;
          view[unit].first_result[idx]  = 1'b0;
          view[unit].predicted_hit[idx] = 1'b0;
          view[unit].direct[idx]        = 1'b0;
          for (int pipe = 0; pipe < 2; pipe++)
          if (lq_ld_valid_s0[pipe] && int'(lq_ld_idx_s0[LQ_IDX_W*pipe+:LQ_IDX_W]) == idx)
            view[unit].direct[idx] = 1'b1;
        end
      end
      for (int pipe = 0; pipe < 2; pipe++) begin
        if (dp_ld_res_valid_s3[pipe]) begin
          int idx;
          idx = int'(dp_ld_res_idx_s3[LQ_IDX_W*pipe+:LQ_IDX_W]);
          if (!view[unit].first_result[idx]) begin
            view[unit].first_result[idx]  = 1'b1;
            view[unit].predicted_hit[idx] = dp_ld_res_kind_s3[2*pipe+:2] == LDRES_DONE &&
                dp_ld_res_hit_s3[pipe];
          end
          if (dp_ld_res_kind_s3[2*pipe+:2] != LDRES_DONE)
            view[unit].replay_cause[dp_ld_res_cause_s3[3*pipe+:3]]++;
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (lsu_ld_data_valid[port]) begin
          int idx;
          int latency;
          idx     = int'(lsu_ld_data_lq_idx[LQ_IDX_W*port+:LQ_IDX_W]);
          latency = int'(now - view[unit].issue_cycle[idx]);
          if (latency >= LAT_MAX) latency = LAT_MAX - 1;
          if (latency < 0) latency = 0;
          view[unit].last_latency   = latency;
          view[unit].last_predicted = view[unit].predicted_hit[idx];
          if (!view[unit].predicted_hit[idx]) view[unit].other_count[latency]++;
          else if (view[unit].direct[idx]) view[unit].latency_count[latency]++;
          else view[unit].waited_count[latency]++;
        end
      end
      // Only meaningful with one store-type op in flight
      if (lsu_st_cpl_valid) view[unit].last_st_latency = int'(now - view[unit].st_issue_cycle);
      if (core_st_issue_valid) view[unit].st_issue_cycle = now;
    end
  end

  // Gate closures and their idle cycles
  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < GATES; g++) begin
        bit now_gated;
        now_gated = status(g);
        if (now_gated) begin
          view[unit].gated_cycles[g]++;
          if (holding(g)) view[unit].gated_held[g]++;
          if (busy(g)) view[unit].gated_used[g]++;
        end

        // The first closure after reset and closures after a fill or snoop
        // have no exact last use, so they are counted apart.
        if (now_gated && !view[unit].gated[g]) begin
          int delay;
          delay = int'(view[unit].cycles - view[unit].last_active[g] - 1);
          view[unit].close_delay[g] = delay;
          if (log_on)
            $display("log gate %0d time %0t: %s gated after %0d idle cycles", unit, $time,
                     gate_name(g), delay);
          if (view[unit].last_active[g] == 0 || view[unit].imprecise[g]) begin
            view[unit].loose_closures[g]++;
          end else begin
            view[unit].closures[g]++;
            if (delay < view[unit].delay_min[g]) view[unit].delay_min[g] = delay;
            if (delay > view[unit].delay_max[g]) view[unit].delay_max[g] = delay;
          end
        end
        if (busy(g) && log_on && g == GATE_PF)
          $display("log gate %0d time %0t: pf used, training %b probe %b issued %b dropped %b", unit,
                   $time, dp_pf_train_valid_s3, pf_req_valid, dp_pf_issued, dp_pf_dropped);
        if (busy(g)) begin
          view[unit].last_active[g] = view[unit].cycles;
          view[unit].imprecise[g]   = loose(g);
        end
        if (!now_gated && view[unit].gated[g] && log_on)
          $display("log gate %0d time %0t: %s open", unit, $time, gate_name(g));
        view[unit].gated[g] = now_gated;
      end
    end else begin
      for (int g = 0; g < GATES; g++) view[unit].gated[g] = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // RRB entries alive
  // --------------------------------------------------------------------------

  // An entry is taken to be alive from the cycle after its grant until the
  // cycle after its pointer is satisfied, or until its parked snoop is handed
  // back. A parked replacement is not followed, and the cycles in which the
  // view disagrees with rrb_empty or rrb_full are counted.
  bit                live_valid  [RRB_ENTRIES];
  logic [LINE_W-1:0] live_line   [RRB_ENTRIES];
  logic [ SSN_W-1:0] live_ptr    [RRB_ENTRIES];
  bit                live_parked [RRB_ENTRIES];
  bit                live_release[RRB_ENTRIES];

  function automatic bit ssn_before(logic [SSN_W-1:0] first, logic [SSN_W-1:0] second);
    logic [SSN_W-1:0] difference;
    difference = first - second;
    return difference[SSN_W-1];
  endfunction

  function automatic bit satisfied(logic [SSN_W-1:0] pointer);
    return !sb_ssn_any || ssn_before(pointer, sb_ssn_oldest);
  endfunction

  function automatic void live_grant(logic [LINE_W-1:0] line, logic [SSN_W-1:0] pointer);
    int slot;
    slot = -1;
    for (int e = 0; e < RRB_ENTRIES; e++) begin
      if (live_valid[e] && live_line[e] == line) begin
        if (ssn_before(live_ptr[e], pointer)) live_ptr[e] = pointer;
        live_release[e] = 1'b0;
        return;
      end
    end
    for (int e = 0; e < RRB_ENTRIES && slot < 0; e++) if (!live_valid[e]) slot = e;
    if (slot < 0) return;
    live_valid[slot]   = 1'b1;
    live_line[slot]    = line;
    live_ptr[slot]     = pointer;
    live_parked[slot]  = 1'b0;
    live_release[slot] = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < RRB_ENTRIES; e++) live_valid[e] = 1'b0;
      view[unit].rrb_live = 0;
    end else begin
      int count;

      // This cycle's view against the status signals
      count = 0;
      for (int e = 0; e < RRB_ENTRIES; e++) count += live_valid[e];
      view[unit].rrb_live = count;
      if (count > view[unit].rrb_live_max) view[unit].rrb_live_max = count;
      if ((count == 0) != rrb_empty || rrb_full && count != RRB_ENTRIES)
        view[unit].rrb_live_disagree++;
      view[unit].mshr_busy = int'(mshr_busy_count);
      if (int'(mshr_busy_count) > view[unit].mshr_busy_max)
        view[unit].mshr_busy_max = int'(mshr_busy_count);

      // Releases and hand-backs
      for (int e = 0; e < RRB_ENTRIES; e++) begin
        if (!live_valid[e]) continue;
        if (live_release[e] && !live_parked[e]) live_valid[e] = 1'b0;
        else if (live_parked[e] && rrb_rel_valid && dp_rel_ready && rrb_rel_line == live_line[e])
          live_valid[e] = 1'b0;
      end

      // Flush clamp, then the pointers satisfied this cycle
      for (int e = 0; e < RRB_ENTRIES; e++) begin
        if (!live_valid[e]) continue;
        if (sq_flush_valid && ssn_before(sq_flush_ssn, live_ptr[e])) live_ptr[e] = sq_flush_ssn;
        if (satisfied(live_ptr[e])) live_release[e] = 1'b1;
        if (dp_park_valid_m1 && dp_snp_line_m1 == live_line[e]) live_parked[e] = 1'b1;
      end

      // Entries made or joined
      if (sb_rrb_valid_d0 && rrb_sb_grant_d0) live_grant(sb_rrb_line_d0, sb_rrb_ptr_d0);
      if (lq_rrb_valid && rrb_lq_grant) live_grant(lq_rrb_line, lq_rrb_ptr);
    end
  end

endmodule

bind grf_top tb_fig_probe #(
    .LQ_IDX_W   (GRF_LQ_IDX_W),
    .LQ_ENTRIES (GRF_LQ_ENTRIES),
    .SQ_ENTRIES (GRF_SQ_ENTRIES),
    .PA_W       (GRF_PA_W),
    .BANKS      (GRF_BANKS),
    .LDRES_DONE (GRF_LDRES_DONE),
    .LINE_W     (GRF_LINE_ADDR_W),
    .SSN_W      (GRF_SSN_W),
    .RRB_ENTRIES(GRF_RRB_ENTRIES),
    .MSHR_CNT_W (GRF_MSHR_IDX_W + 1)
) u_tb_fig_probe (
    .clk                 (clk),
    .rst_n               (rst_n),
    .core_ld_alloc_valid (core_ld_alloc_valid),
    .core_st_alloc_valid (core_st_alloc_valid),
    .core_ld_issue_valid (core_ld_issue_valid),
    .core_ld_issue_lq_idx(core_ld_issue_lq_idx),
    .core_st_issue_valid (core_st_issue_valid),
    .lsu_ld_data_valid   (lsu_ld_data_valid),
    .lsu_ld_data_lq_idx  (lsu_ld_data_lq_idx),
    .lsu_ld_cpl_valid    (lsu_ld_cpl_valid),
    .lsu_st_cpl_valid    (lsu_st_cpl_valid),
    .lsu_lq_free         (lsu_lq_free),
    .lsu_sq_free         (lsu_sq_free),
    .lq_ld_valid_s0      (lq_ld_valid_s0),
    .lq_ld_idx_s0        (lq_ld_idx_s0),
    .lq_ld_addr_s0       (lq_ld_addr_s0),
    .dp_ld_res_valid_s3  (dp_ld_res_valid_s3),
    .dp_ld_res_idx_s3    (dp_ld_res_idx_s3),
    .dp_ld_res_kind_s3   (dp_ld_res_kind_s3),
    .dp_ld_res_cause_s3  (dp_ld_res_cause_s3),
    .dp_ld_res_hit_s3    (dp_ld_res_hit_s3),
    .sq_cmt_valid        (sq_cmt_valid),
    .sb_cmt_ready        (sb_cmt_ready),
    .sq_st_issued_valid  (sq_st_issued_valid),
    .sq_empty            (sq_empty),
    .sb_empty            (sb_empty),
    .rrb_empty           (rrb_empty),
    .sb_rrb_valid_d0     (sb_rrb_valid_d0),
    .rrb_sb_grant_d0     (rrb_sb_grant_d0),
    .lq_rrb_valid        (lq_rrb_valid),
    .rrb_lq_grant        (rrb_lq_grant),
    .sb_drn_valid_d0     (sb_drn_valid_d0),
    .sb_drn_mask_d0      (sb_drn_mask_d0),
    .dp_pf_train_valid_s3(dp_pf_train_valid_s3),
    .pf_req_valid        (pf_req_valid),
    .dp_pf_issued        (dp_pf_issued),
    .dp_pf_dropped       (dp_pf_dropped),
    .home_dat_valid      (home_dat_valid),
    .home_snp_valid      (home_snp_valid),
    .lq_clk_gated        (lq_clk_gated),
    .sq_pwr_gated        (sq_pwr_gated),
    .sb_clk_gated        (sb_clk_gated),
    .rrb_clk_gated       (rrb_clk_gated),
    .pf_clk_gated        (pf_clk_gated),
    .dp_bank_gated       (dp_bank_gated),
    .dp_mreq_valid       (dp_mreq_valid),
    .mshr_clk_gated      (mshr_clk_gated),
    .rrb_full            (rrb_full),
    .sb_rrb_line_d0      (sb_rrb_line_d0),
    .sb_rrb_ptr_d0       (sb_rrb_ptr_d0),
    .lq_rrb_line         (lq_rrb_line),
    .lq_rrb_ptr          (lq_rrb_ptr),
    .sb_ssn_oldest       (sb_ssn_oldest),
    .sb_ssn_any          (sb_ssn_any),
    .sq_flush_valid      (sq_flush_valid),
    .sq_flush_ssn        (sq_flush_ssn),
    .dp_park_valid_m1    (dp_park_valid_m1),
    .dp_snp_line_m1      (dp_snp_line_m1),
    .rrb_rel_valid       (rrb_rel_valid),
    .rrb_rel_line        (rrb_rel_line),
    .dp_rel_ready        (dp_rel_ready),
    .mshr_busy_count     (mshr_busy_count)
);
