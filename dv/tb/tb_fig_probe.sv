// ============================================================================
// tb_fig_probe.sv
// Port timing, clock gates, RRB and MSHR use, squash classes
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

  // --------------------------------------------------------------------------
  // Snoop squash classes
  // --------------------------------------------------------------------------

  localparam int LQ_SLOTS  = 32;
  localparam int SNOOP_IDS = 64;
  localparam int TXNS      = 16;

  // Why a queued snoop waits, read at the head of its queue
  localparam int WAIT_NONE      = 0;
  localparam int WAIT_RESV_PARK = 1;  // reservation short, the head could park
  localparam int WAIT_RESV_ONLY = 2;  // reservation short, the head could not park
  localparam int WAIT_PLAIN     = 3;  // plain answer buffers full
  localparam int WAIT_PIPE      = 4;  // offered, not taken
  localparam int WAIT_REASONS   = 5;

  typedef struct {
    real         pushed;
    real         taken;
    real         in_coh;
    real         answered;
    logic [37:0] line;
    bit          unique_snoop;
    bit          parked;
    real         park_start;
    longint      park_cycles;
    longint      wait_cycles[WAIT_REASONS];
    bit          done;
  } tb_snoop_rec_t;

  typedef struct {
    real         sent;
    real         acked;
    logic [37:0] line;
    longint      compack_wait;
    bit          filled;
    bit          done;
  } tb_read_rec_t;

  // State of a load when a snoop took its line
  typedef struct {
    real         at;
    int          unit;
    string       name;            // location of the squashed load
    logic [37:0] line;
    int          snoop;           // index in snoops of the unit, or -1
    int          older_unperf;    // older loads not yet performed
    string       blocker_name;    // the oldest of them
    logic [37:0] blocker_line;
    bit          blocker_issued;
    int          blocker_cause;   // replay cause of its last pass, or -1
    real         blocker_sent;    // its read on REQ, or -1
    bit          fence_held;
  } tb_loss_rec_t;

  bit            classify_on;
  real           period;
  real           started;
  logic   [37:0] named_line  [$];
  string         named_as    [$];
  tb_snoop_rec_t snoops      [UNITS][$];
  int            snoop_at    [UNITS][SNOOP_IDS];
  int            snoop_queued[UNITS][$];
  tb_read_rec_t  reads       [UNITS][$];
  int            read_at     [UNITS][TXNS];
  tb_loss_rec_t  loss        [UNITS][LQ_SLOTS];
  bit            loss_valid  [UNITS][LQ_SLOTS];
  int            last_cause  [UNITS][LQ_SLOTS];
  string         slot_name   [UNITS][LQ_SLOTS];  // location of the load in each LQ slot
  longint        resv_low    [UNITS];  // cycles without the reservation while the SB holds stores
  tb_loss_rec_t  squashes    [$];

  function automatic void name_line(logic [37:0] line, string name);
    named_line.push_back(line);
    named_as.push_back(name);
  endfunction

  // lock, count, shared, own or other
  function automatic string group_of(string name);
    if (name.len() > 6 && name.substr(0, 5) == "shared") return "shared";
    if (name.len() > 3 && name.substr(0, 2) == "own") return "own";
    if (name == "lock" || name == "count") return name;
    return "other";
  endfunction

  function automatic logic [37:0] line_of(string name);
    foreach (named_as[k]) if (named_as[k] == name) return named_line[k];
    return '1;
  endfunction

  function automatic void clear_classes();
    started = $realtime;
    squashes.delete();
    for (int u = 0; u < UNITS; u++) begin
      snoops[u].delete();
      snoop_queued[u].delete();
      reads[u].delete();
      for (int id = 0; id < SNOOP_IDS; id++) snoop_at[u][id] = -1;
      for (int txn = 0; txn < TXNS; txn++) read_at[u][txn] = -1;
      for (int e = 0; e < LQ_SLOTS; e++) begin
        loss_valid[u][e] = 1'b0;
        last_cause[u][e] = -1;
        slot_name[u][e]  = "";
      end
      resv_low[u] = 0;
    end
  endfunction

  function automatic longint cycles_between(real first, real last);
    if (period <= 0.0) return 0;
    return longint'((last - first) / period);
  endfunction

  // What held the read of the oldest unperformed load: the snoops of its
  // line at other units while the read was open, and their reads of it.
  function automatic string delay_of(tb_loss_rec_t rec);
    bit parked;
    bit resv_wait;
    bit plain_wait;
    bit answer_wait;
    bit compack_wait;
    for (int u = 0; u < UNITS; u++) begin
      if (u == rec.unit) continue;
      for (int k = 0; k < snoops[u].size(); k++) begin
        if (snoops[u][k].line != rec.blocker_line || snoops[u][k].pushed > rec.at) continue;
        if (snoops[u][k].done && snoops[u][k].answered < rec.blocker_sent) continue;
        if (snoops[u][k].parked) parked = 1'b1;
        if (snoops[u][k].wait_cycles[WAIT_RESV_PARK] + snoops[u][k].wait_cycles[WAIT_RESV_ONLY] > 0)
          resv_wait = 1'b1;
        if (snoops[u][k].wait_cycles[WAIT_PLAIN] + snoops[u][k].wait_cycles[WAIT_PIPE] > 2)
          plain_wait = 1'b1;
        if (snoops[u][k].done && cycles_between(snoops[u][k].in_coh, snoops[u][k].answered) > 2)
          answer_wait = 1'b1;
      end
      for (int k = 0; k < reads[u].size(); k++) begin
        if (reads[u][k].line != rec.blocker_line || reads[u][k].sent > rec.at) continue;
        if (reads[u][k].done && reads[u][k].acked < rec.blocker_sent) continue;
        if (reads[u][k].compack_wait > 0) compack_wait = 1'b1;
      end
    end
    if (parked) return "a snoop of its line parked";
    if (resv_wait) return "a snoop of its line held for the reservation";
    if (answer_wait) return "an answer held for a credit";
    if (compack_wait) return "a CompAck held";
    if (plain_wait) return "a snoop held for plain room or the pipe";
    return "no held snoop";
  endfunction

  function automatic string cause_name(int cause);
    string names[8] = '{"bank", "way", "partial store", "store data", "MSHRs full", "fill",
                        "line busy", "cause 7"};
    return names[cause];
  endfunction

  function automatic string class_of(tb_loss_rec_t rec);
    string older;
    string state;
    if (rec.at < 0) return "U state not taken";
    if (rec.older_unperf == 0) return rec.fence_held ? "C fence or AMO" : "B older loads performed";
    case (group_of(rec.blocker_name))
      "count":  older = "A1 count";
      "shared": older = "A2 shared";
      "lock":   older = "A3 lock";
      default:  older = "A4 other";
    endcase
    if (!rec.blocker_issued) state = "not issued";
    else if (rec.blocker_sent >= 0) state = {"read at the home, ", delay_of(rec)};
    else if (rec.blocker_cause >= 0) state = {"replayed for ", cause_name(rec.blocker_cause)};
    else state = "issued";
    return {older, ", ", state};
  endfunction

  function automatic void squash_report(string mode_name);
    int     count  [string];
    longint waits  [WAIT_REASONS];
    longint parks;
    longint park_cycles;
    longint answers_held;
    longint total;
    longint compack;
    longint low;
    string  names  [WAIT_REASONS] = '{"none", "reservation, could park",
                                      "reservation, could not park", "plain room", "pipe"};
    foreach (squashes[k]) begin
      string load;
      string snoop;
      string key;
      load  = squashes[k].at < 0 ? "?" : group_of(squashes[k].name);
      snoop = "?";
      if (squashes[k].snoop >= 0)
        snoop = snoops[squashes[k].unit][squashes[k].snoop].unique_snoop ? "SnpUnique" : "SnpShared";
      key = $sformatf("%s load | %s | %s", load, snoop, class_of(squashes[k]));
      count[key]++;
    end
    foreach (count[key]) $display("tb: squash class %s | %s: %0d", mode_name, key, count[key]);

    total = 0;
    parks = 0;
    park_cycles = 0;
    answers_held = 0;
    compack = 0;
    low = 0;
    foreach (waits[r]) waits[r] = 0;
    for (int u = 0; u < UNITS; u++) begin
      for (int k = 0; k < snoops[u].size(); k++) begin
        total++;
        foreach (waits[r]) waits[r] += snoops[u][k].wait_cycles[r];
        if (snoops[u][k].parked) parks++;
        park_cycles += snoops[u][k].park_cycles;
        if (snoops[u][k].done && snoops[u][k].in_coh >= 0 &&
            cycles_between(snoops[u][k].in_coh, snoops[u][k].answered) > 1)
          answers_held++;
      end
      for (int k = 0; k < reads[u].size(); k++) compack += reads[u][k].compack_wait;
      low += resv_low[u];
    end
    $display("tb: snoop waits %s: %0d cycles, %0d snoops, %0d parked for %0d cycles", mode_name,
             cycles_between(started, $realtime), total, parks, park_cycles);
    $display("tb: snoop waits %s: %0d answers held in grf_coh for more than a cycle", mode_name,
             answers_held);
    $display("tb: snoop waits %s: CompAcks held %0d cycles", mode_name, compack);
    for (int r = 1; r < WAIT_REASONS; r++)
      $display("tb: snoop waits %s: queued behind %s %0d snoop cycles", mode_name, names[r], waits[r]);
    $display("tb: snoop waits %s: reservation not held while the SB holds stores %0d cycles",
             mode_name, low);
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
    parameter int       MSHR_CNT_W  = 4,
    parameter int       SNP_ID_W    = 6,
    parameter int       TXN_W       = 4,
    parameter int       ROB_W       = 8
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
    input logic [MSHR_CNT_W-1:0] mshr_busy_count,
    input logic                 lsu_req_valid,
    input logic [          1:0] lsu_req_opcode,
    input logic [    TXN_W-1:0] lsu_req_txn,
    input logic [   LINE_W-1:0] lsu_req_addr,
    input logic [    TXN_W-1:0] home_dat_txn,
    input logic                 mshr_compack_valid,
    input logic [    TXN_W-1:0] mshr_compack_txn,
    input logic                 coh_compack_ready,
    input logic                 home_snp_opcode,
    input logic [ SNP_ID_W-1:0] home_snp_id,
    input logic [   LINE_W-1:0] home_snp_addr,
    input logic                 snp_queued,
    input logic                 snp_admit,
    input logic                 coh_snp_valid,
    input logic [ SNP_ID_W-1:0] coh_snp_id,
    input logic [   LINE_W-1:0] coh_snp_line,
    input logic                 coh_snp_unique,
    input logic                 dp_snp_ready,
    input logic [          3:0] plain_resp_count,
    input logic [          3:0] plain_data_count,
    input logic [          3:0] resv_flight,
    input logic [RRB_ENTRIES-1:0] rrb_entry_valid,
    input logic [RRB_ENTRIES-1:0] rrb_entry_rel,
    input logic [RRB_ENTRIES-1:0] rrb_entry_store,
    input logic [RRB_ENTRIES*LINE_W-1:0] rrb_entry_line,
    input logic [ SNP_ID_W-1:0] dp_park_snp_id_m1,
    input logic [ SNP_ID_W-1:0] rrb_rel_snp_id,
    input logic                 dp_snp_res_valid_m3,
    input logic [ SNP_ID_W-1:0] dp_snp_res_id_m3,
    input logic                 coh_snp_res_ready,
    input logic                 lsu_rsp_valid,
    input logic                 lsu_rsp_opcode,
    input logic [ SNP_ID_W-1:0] lsu_rsp_id,
    input logic                 dp_lost_valid,
    input logic [          1:0] dp_lost_kind,
    input logic [LQ_ENTRIES-1:0] lq_lost_hit,
    input logic [LQ_ENTRIES-1:0] lq_entry_valid,
    input logic [LQ_ENTRIES*LQ_IDX_W-1:0] lq_entry_age,
    input logic [   LINE_W-1:0] dp_lost_line,
    input logic [LQ_ENTRIES-1:0] lq_entry_unperf,
    input logic [LQ_ENTRIES-1:0] lq_entry_issued,
    input logic [LQ_ENTRIES-1:0] lq_entry_wr_ok,
    input logic [LQ_ENTRIES-1:0] lq_entry_rr_ok,
    input logic [LQ_ENTRIES-1:0] lq_entry_mark_snp,
    input logic [LQ_ENTRIES*ROB_W-1:0] lq_entry_rob,
    input logic                 lsu_squash_valid,
    input logic [    ROB_W-1:0] lsu_squash_rob,
    input logic                 lq_ev_snp_squash,
    input logic                 coh_resv_ok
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

  // --------------------------------------------------------------------------
  // Snoop squash classes
  // --------------------------------------------------------------------------

  // Reads, snoops and their waits are logged for the whole run, and the
  // state of every load whose line a snoop takes is kept until the LQ raises
  // the squash. Nothing is logged unless a test sets classify_on.
  real last_edge;
  bit  plain_ok_q;

  function automatic bit may_park(logic [LINE_W-1:0] line, bit unique_snoop);
    for (int e = 0; e < RRB_ENTRIES; e++)
    if (rrb_entry_valid[e] && !rrb_entry_rel[e] && rrb_entry_line[e*LINE_W+:LINE_W] == line &&
        (unique_snoop || rrb_entry_store[e]))
      return 1'b1;
    return 1'b0;
  endfunction

  // grf_coh admits a snoop on a check made a cycle before. A hold whose plain
  // buffers had room in that cycle was a hold for the reservation.
  function automatic int head_reason();
    if (!snp_queued) return WAIT_NONE;
    if (!snp_admit) begin
      if (!plain_ok_q) return WAIT_PLAIN;
      return may_park(coh_snp_line, coh_snp_unique) ? WAIT_RESV_PARK : WAIT_RESV_ONLY;
    end
    if (!dp_snp_ready) return WAIT_PIPE;
    return WAIT_NONE;
  endfunction

  function automatic real open_read(logic [LINE_W-1:0] line);
    for (int k = reads[unit].size() - 1; k >= 0 && k >= reads[unit].size() - 64; k--)
    if (reads[unit][k].line == line && !reads[unit][k].filled) return reads[unit][k].sent;
    return -1.0;
  endfunction

  function automatic void take_loss(int entry, real now);
    tb_loss_rec_t rec;
    int           age;
    int           oldest_age;
    age                = int'(lq_entry_age[entry*LQ_IDX_W+:LQ_IDX_W]);
    rec.at             = now;
    rec.unit           = unit;
    rec.name           = slot_name[unit][entry];
    rec.line           = dp_lost_line;
    rec.snoop          = -1;
    rec.older_unperf   = 0;
    rec.blocker_name   = "";
    rec.blocker_line   = '0;
    rec.blocker_issued = 1'b0;
    rec.blocker_cause  = -1;
    rec.blocker_sent   = -1.0;
    rec.fence_held     = !lq_entry_wr_ok[entry] || !lq_entry_rr_ok[entry];
    oldest_age         = LQ_ENTRIES;

    // Oldest older load not yet performed
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      int other_age;
      other_age = int'(lq_entry_age[e*LQ_IDX_W+:LQ_IDX_W]);
      if (!lq_entry_valid[e] || !lq_entry_unperf[e] || other_age >= age) continue;
      rec.older_unperf++;
      if (other_age < oldest_age) begin
        oldest_age         = other_age;
        rec.blocker_name   = slot_name[unit][e];
        rec.blocker_line   = line_of(slot_name[unit][e]);
        rec.blocker_issued = lq_entry_issued[e];
        rec.blocker_cause  = last_cause[unit][e];
      end
    end
    if (rec.older_unperf > 0) rec.blocker_sent = open_read(rec.blocker_line);

    // Latest snoop of the line taken into the pipe
    for (int k = snoops[unit].size() - 1; k >= 0 && k >= snoops[unit].size() - 64; k--) begin
      if (snoops[unit][k].line == rec.line && snoops[unit][k].taken >= 0) begin
        rec.snoop = k;
        break;
      end
    end
    loss[unit][entry]       = rec;
    loss_valid[unit][entry] = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && classify_on) begin
      real now;
      int  reason;
      int  index;
      now = $realtime;
      if (last_edge > 0.0 && (period <= 0.0 || now - last_edge < period)) period = now - last_edge;
      last_edge = now;
      if (!coh_resv_ok && !sb_empty) resv_low[unit]++;

      // Replay cause of each load's last pass
      for (int slot = 0; slot < 2; slot++)
      if (core_ld_issue_valid[slot])
        last_cause[unit][int'(core_ld_issue_lq_idx[LQ_IDX_W*slot+:LQ_IDX_W])] = -1;
      for (int pipe = 0; pipe < 2; pipe++)
      if (dp_ld_res_valid_s3[pipe] && dp_ld_res_kind_s3[2*pipe+:2] != LDRES_DONE)
        last_cause[unit][int'(dp_ld_res_idx_s3[LQ_IDX_W*pipe+:LQ_IDX_W])] =
            int'(dp_ld_res_cause_s3[3*pipe+:3]);

      // Reads, their data and CompAcks
      if (lsu_req_valid && lsu_req_opcode != 2'd2) begin
        tb_read_rec_t rec;
        rec.sent         = now;
        rec.acked        = -1.0;
        rec.line         = lsu_req_addr;
        rec.compack_wait = 0;
        rec.filled       = 1'b0;
        rec.done         = 1'b0;
        reads[unit].push_back(rec);
        read_at[unit][lsu_req_txn] = reads[unit].size() - 1;
      end
      if (home_dat_valid) begin
        index = read_at[unit][home_dat_txn];
        if (index >= 0) reads[unit][index].filled = 1'b1;
      end
      if (mshr_compack_valid) begin
        index = read_at[unit][mshr_compack_txn];
        if (index >= 0 && !coh_compack_ready) begin
          reads[unit][index].compack_wait++;
        end else if (index >= 0) begin
          reads[unit][index].done         = 1'b1;
          reads[unit][index].acked        = now;
          read_at[unit][mshr_compack_txn] = -1;
        end
      end

      // Snoop queue waits
      reason = head_reason();
      for (int k = 0; k < snoop_queued[unit].size(); k++)
      snoops[unit][snoop_queued[unit][k]].wait_cycles[reason]++;
      plain_ok_q = int'(plain_resp_count) + int'(resv_flight) + int'(coh_snp_valid && dp_snp_ready) + 1
          <= 4 && int'(plain_data_count) + int'(resv_flight) + int'(coh_snp_valid && dp_snp_ready) + 1
          <= 2;
      if (coh_snp_valid && dp_snp_ready) begin
        index = snoop_at[unit][coh_snp_id];
        if (index >= 0) begin
          snoops[unit][index].taken = now;
          for (int k = 0; k < snoop_queued[unit].size(); k++) begin
            if (snoop_queued[unit][k] == index) begin
              snoop_queued[unit].delete(k);
              break;
            end
          end
        end
      end

      // Parking, release and answers
      if (dp_park_valid_m1) begin
        index = snoop_at[unit][dp_park_snp_id_m1];
        if (index >= 0) begin
          snoops[unit][index].parked     = 1'b1;
          snoops[unit][index].park_start = now;
        end
      end
      if (rrb_rel_valid && dp_rel_ready) begin
        index = snoop_at[unit][rrb_rel_snp_id];
        if (index >= 0 && snoops[unit][index].park_start >= 0)
          snoops[unit][index].park_cycles = cycles_between(snoops[unit][index].park_start, now);
      end
      if (dp_snp_res_valid_m3 && coh_snp_res_ready) begin
        index = snoop_at[unit][dp_snp_res_id_m3];
        if (index >= 0) snoops[unit][index].in_coh = now;
      end
      if (lsu_rsp_valid && lsu_rsp_opcode == 1'b0) begin
        index = snoop_at[unit][lsu_rsp_id];
        if (index >= 0) begin
          snoops[unit][index].answered = now;
          snoops[unit][index].done     = 1'b1;
          snoop_at[unit][lsu_rsp_id]   = -1;
        end
      end

      // New snoops. The home may reuse an ID in the cycle of its answer.
      if (home_snp_valid) begin
        tb_snoop_rec_t rec;
        rec.pushed       = now;
        rec.taken        = -1.0;
        rec.in_coh       = -1.0;
        rec.answered     = -1.0;
        rec.line         = home_snp_addr;
        rec.unique_snoop = home_snp_opcode;
        rec.parked       = 1'b0;
        rec.park_start   = -1.0;
        rec.park_cycles  = 0;
        rec.done         = 1'b0;
        foreach (rec.wait_cycles[r]) rec.wait_cycles[r] = 0;
        snoops[unit].push_back(rec);
        snoop_at[unit][home_snp_id] = snoops[unit].size() - 1;
        snoop_queued[unit].push_back(snoops[unit].size() - 1);
      end

      // Loads whose line a snoop takes, and the squashes raised for them
      for (int e = 0; e < LQ_ENTRIES; e++) if (!lq_entry_valid[e]) loss_valid[unit][e] = 1'b0;
      if (lq_ev_snp_squash && lsu_squash_valid) begin
        tb_loss_rec_t rec;
        rec.at = -1.0;
        for (int e = 0; e < LQ_ENTRIES; e++)
        if (lq_entry_valid[e] && loss_valid[unit][e] && lq_entry_rob[e*ROB_W+:ROB_W] == lsu_squash_rob)
          rec = loss[unit][e];
        squashes.push_back(rec);
      end
      if (dp_lost_valid && dp_lost_kind == 2'd1) begin
        for (int e = 0; e < LQ_ENTRIES; e++)
        if (lq_entry_valid[e] && lq_lost_hit[e] && !lq_entry_mark_snp[e] && !loss_valid[unit][e])
          take_loss(e, now);
      end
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
    .MSHR_CNT_W (GRF_MSHR_IDX_W + 1),
    .SNP_ID_W   (GRF_SNP_ID_W),
    .TXN_W      (GRF_TXN_W),
    .ROB_W      (GRF_ROB_TAG_W)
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
    .mshr_busy_count     (mshr_busy_count),
    .lsu_req_valid       (lsu_req_valid),
    .lsu_req_opcode      (lsu_req_opcode),
    .lsu_req_txn         (lsu_req_txn),
    .lsu_req_addr        (lsu_req_addr),
    .home_dat_txn        (home_dat_txn),
    .mshr_compack_valid  (mshr_compack_valid),
    .mshr_compack_txn    (mshr_compack_txn),
    .coh_compack_ready   (coh_compack_ready),
    .home_snp_opcode     (home_snp_opcode),
    .home_snp_id         (home_snp_id),
    .home_snp_addr       (home_snp_addr),
    .snp_queued          (u_coh.snp_queued),
    .snp_admit           (u_coh.snp_admit),
    .coh_snp_valid       (coh_snp_valid),
    .coh_snp_id          (coh_snp_id),
    .coh_snp_line        (coh_snp_line),
    .coh_snp_unique      (coh_snp_unique),
    .dp_snp_ready        (dp_snp_ready),
    .plain_resp_count    (u_coh.plain_resp_count),
    .plain_data_count    (u_coh.plain_data_count),
    .resv_flight         (u_coh.u_resv.flight_q),
    .rrb_entry_valid     (u_rrb.entry_valid),
    .rrb_entry_rel       (u_rrb.entry_rel),
    .rrb_entry_store     (u_rrb.entry_store),
    .rrb_entry_line      (u_rrb.entry_line),
    .dp_park_snp_id_m1   (dp_park_snp_id_m1),
    .rrb_rel_snp_id      (rrb_rel_snp_id),
    .dp_snp_res_valid_m3 (dp_snp_res_valid_m3),
    .dp_snp_res_id_m3    (dp_snp_res_id_m3),
    .coh_snp_res_ready   (coh_snp_res_ready),
    .lsu_rsp_valid       (lsu_rsp_valid),
    .lsu_rsp_opcode      (lsu_rsp_opcode),
    .lsu_rsp_id          (lsu_rsp_id),
    .dp_lost_valid       (dp_lost_valid),
    .dp_lost_kind        (dp_lost_kind),
    .lq_lost_hit         (u_lq.lost_hit),
    .lq_entry_valid      (u_lq.entry_valid),
    .lq_entry_age        (u_lq.entry_age),
    .dp_lost_line        (dp_lost_line),
    .lq_entry_unperf     (u_lq.entry_unperf),
    .lq_entry_issued     (u_lq.entry_issued),
    .lq_entry_wr_ok      (u_lq.entry_wr_ok),
    .lq_entry_rr_ok      (u_lq.entry_rr_ok),
    .lq_entry_mark_snp   (u_lq.entry_mark_snp),
    .lq_entry_rob        (u_lq.entry_rob),
    .lsu_squash_valid    (lsu_squash_valid),
    .lsu_squash_rob      (lsu_squash_rob),
    .lq_ev_snp_squash    (lq_ev_snp_squash),
    .coh_resv_ok         (coh_resv_ok)
);
