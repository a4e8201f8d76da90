// ============================================================================
// tb_grf_lq_model.svh : transaction model of the core, SQ, pipes and LQ
// ============================================================================

// ----------------------------------------------------------------------------
// Types
// ----------------------------------------------------------------------------

typedef enum int {
  K_LOAD,
  K_STORE,
  K_FENCE,
  K_AMO,
  K_LR,
  K_SC
} kind_e;

typedef enum int {
  L_ALLOC,
  L_READY,
  L_PIPE,
  L_WAIT,
  L_DEV,
  L_PERF,
  L_CPL
} lstate_e;

typedef enum int {
  W_LEAVE,
  W_DATA,
  W_FREE,
  W_FILL
} wait_e;

typedef enum int {
  E_LEAVE,
  E_STDATA,
  E_FILL,
  E_ERR,
  E_FREE
} event_e;

class Outcome;
  int kind = GRF_LDRES_DONE;
  int cause = GRF_RPL_BANK;
  int exc = GRF_EXC_NONE;
  int way = 0;
  int mshr = 0;
  int sqi = 0;
  int wake_off = 3;  // wake-up event, cycles after the result
  bit wake_err = 0;  // FILL answered with an error
  bit hit = 1;
endclass

class Op;
  int id;
  int seq;
  kind_e kind;
  int rob;
  bit removed;
  bit retired;
  int alloc_cycle;
  // store-type ops
  int ssn;
  int sq_idx;
  bit aq;
  bit [3:0] pred;
  bit [3:0] succ;
  bit ftso;
  bit makes_wr;
  bit makes_rr;
  int wr_upto;
  int retire_cycle = -1;
  bit has_addr;
  int vis_cycle = -1;
  longint unsigned st_addr;
  bit [7:0] st_mask;
  int rob_cpl_cycle = -1;
  int leave_cycle = -1;
  int done_cycle = -1;
  // loads
  int lq_idx;
  int ptr;
  int wr_seq = -1;
  int rr_seq = -1;
  bit issued;
  int issue_cycle = -1;
  longint unsigned addr;
  int size;
  bit sgn;
  bit dev;
  bit mis;
  lstate_e st = L_ALLOC;
  int ready_from = -1;
  int pass;
  bit way_known;
  int way;
  int exp_exc = GRF_EXC_NONE;
  int perf_cycle = -1;
  bit data_perf;
  int src_seq[8];
  bit fwd;
  int fwd_old_ssn;
  bit hit;
  int hit_way;
  int last_s1 = -1;
  bit cpl;
  int cpl_cycle = -1;
  bit cpl_rvwmo;
  bit rrb_cpl;
  bit lost_after_perf;
  wait_e wkind;
  int wtag;
  int req_cycle = -1;
  int req_deadline = -1;
  bit justified;
  Outcome forced[$];
endclass

class Job;
  Op ld;
  int pass;
  int s0;
  int pipe;
  Outcome out;
  bit computed;
  int src_seq[8];
  int partial_sqi;
  bit partial;
endclass

class Ev;
  int cycle;
  event_e kind;
  int idx;
endclass

// ----------------------------------------------------------------------------
// Model state
// ----------------------------------------------------------------------------

int cyc;
int errors;
int seed;
bit strict_wait;
bit verbose;  // directed tests: a waiting load must not replay unwoken

Op rob_q[$];
Op ssn_q[$];
int atom_leave_q[$];
Op lq[N];
Op lq_retired[$];  // retired loads, freed in the LQ one cycle later
int lq_head, lq_tail, lq_count;
int seq_next, rob_next, ssn_next, sq_alloc_next, sq_resident, op_ids;
Job jobs[$];
Ev events[$];
int last_ev[5][32];

Op squash_x;
int squash_cycle;
int flush_at;
int legal_prev[$];
int legal_cur[$];
Op rrb_grant_prev, rrb_grant_cur;
Op last_wr_op, last_rr_op;
Op  last_retired_wr_op;
int last_retired_rr_seq;

// pending inputs
Op  st_issue_cur;
Op  st_issued_prev;
bit query_answer_valid, query_pending;
bit query_sq_ok, query_sb_ok, pending_sq_ok, pending_sb_ok;
Op  dev_inflight;
bit dev_inflight_dead;
int dev_done_at;
int dev_exc_next;
int dev_req_id;

// maintenance pipe stub
bit m1_valid, m2_valid, m1_unique, m2_unique;
longint unsigned m1_line, m2_line;
bit vic_valid_m1, vic_valid_m2;
int vic_set_m1;
longint unsigned vic_line_m2;
bit lost_pending;
longint unsigned lost_line_q;
int lost_kind_q, lost_cycle_q;

// regs and knobs
int mode;
bit mode_pending;
bit en_rrb;
int p_alloc, p_issue, p_st_issue, p_flush, p_snoop, p_evict, p_commit, p_write, p_rrb_grant;
int p_group_full, p_dev_ready, p_misaligned, p_device, p_store_kind, p_amo, p_fence_wr;
int p_dev_hold;
bit random_traffic;
bit allocating;
bit force_no_grant, force_grant;
longint unsigned line_pool[8];
int line_count;
longint unsigned dev_line;

// directed requests
int d_alloc_loads;
int d_alloc_st;  // -1 none, else kind
int d_alloc_pos;
bit d_fence_set;
bit [3:0] d_pred, d_succ;
bit d_ftso, d_aq;
Op d_last[$];
Op d_issue_q[$];
longint unsigned d_issue_addr[$];
int d_issue_size[$];
bit d_issue_dev[$];
Op d_st_issue;
longint unsigned d_st_addr;
int d_st_size;
bit d_lost_req;
longint unsigned d_lost_line;
int d_lost_kind;
bit d_flush_req;
Op d_flush_op;
bit hold_writes;
bit hold_device;  // fences with O in the predecessor set stay incomplete
int d_m1_hold;
longint unsigned d_m1_line;

// statistics
int n_cpl, n_squash, n_rrb, n_flush, n_races, n_vio, n_loss_req, n_dev, n_mis, n_replay[8];

// ----------------------------------------------------------------------------
// Utility functions
// ----------------------------------------------------------------------------

function automatic void fail(string msg);
  errors++;
  $error("[%0d] %s", cyc, msg);
endfunction

function automatic int rnd(int lo, int hi);
  return lo + ($urandom % (hi - lo + 1));
endfunction

function automatic bit chance(int percent);
  return ($urandom % 100) < percent;
endfunction

function automatic longint unsigned line_of(longint unsigned a);
  return a >> 6;
endfunction

function automatic bit [7:0] bytes_of(longint unsigned a, int size);
  bit [7:0] m;
  m = (size == 0) ? 8'h01 : (size == 1) ? 8'h03 : (size == 2) ? 8'h0F : 8'hFF;
  return m << a[2:0];
endfunction

function automatic bit crosses(longint unsigned a, int size);
  return (a[2:0] + (1 << size)) > 8;
endfunction

function automatic bit is_atomic(kind_e k);
  return (k == K_AMO) || (k == K_LR) || (k == K_SC);
endfunction

function automatic bit has_store_addr(kind_e k);
  return (k == K_STORE) || is_atomic(k);
endfunction

function automatic Op find_rob(int tag);
  foreach (rob_q[i]) if (!rob_q[i].removed && (rob_q[i].rob == tag)) return rob_q[i];
  return null;
endfunction

// every store-type op up to this one is complete by the start of cycle c
function automatic bit fence_o(Op s);
  return (s.kind == K_FENCE) && s.pred[GRF_FENCE_O];
endfunction

function automatic bit ops_done_upto(int upto_seq, int c);
  foreach (ssn_q[i]) begin
    if (ssn_q[i].seq > upto_seq) break;
    if (!((ssn_q[i].done_cycle >= 0) && (ssn_q[i].done_cycle < c))) return 0;
  end
  return 1;
endfunction

function automatic bit perf_by(Op l, int c);
  return (l.perf_cycle >= 0) && (l.perf_cycle < c);
endfunction

function automatic bit older_loads_perf(Op l, int c);
  foreach (rob_q[i]) begin
    if (rob_q[i].seq >= l.seq) break;
    if ((rob_q[i].kind == K_LOAD) && !rob_q[i].removed && !perf_by(rob_q[i], c)) return 0;
  end
  return 1;
endfunction

function automatic bit older_same_line_perf(Op l, int c);
  foreach (rob_q[i]) begin
    Op  o = rob_q[i];
    bit same = (line_of(o.addr) == line_of(l.addr));
    if (o.seq >= l.seq) break;
    if ((o.kind != K_LOAD) || o.removed || o.dev || !o.issued || (o.issue_cycle >= c)) continue;
    if (same && !perf_by(o, c)) return 0;
  end
  return 1;
endfunction

function automatic bit rr_ok(Op l, int c);
  if (l.rr_seq < 0) return 1;
  foreach (rob_q[i]) begin
    if (rob_q[i].seq > l.rr_seq) break;
    if ((rob_q[i].kind == K_LOAD) && !rob_q[i].removed && !perf_by(rob_q[i], c)) return 0;
  end
  return 1;
endfunction

// every older store-type op that carries an address had it seen before cycle c
function automatic bit older_addr_known(Op l, int c);
  foreach (rob_q[i]) begin
    Op o = rob_q[i];
    if (o.seq >= l.seq) break;
    if (o.removed || !has_store_addr(o.kind)) continue;
    if ((o.vis_cycle < 0) || (o.vis_cycle >= c)) return 0;
  end
  return 1;
endfunction

function automatic bit wr_ok(Op l, int c);
  return (l.wr_seq < 0) || ops_done_upto(l.wr_seq, c);
endfunction

function automatic bit fence_held(Op l, int c);
  return !wr_ok(l, c) || !rr_ok(l, c);
endfunction

function automatic bit in_squash_region(Op l);
  return (squash_x != null) && (l.seq >= squash_x.seq);
endfunction

// A required squash is met by a squash of the load or of an older one.
function automatic void require_squash(Op l, int c, string why);
  if (in_squash_region(l)) return;
  if (l.req_deadline < 0) begin
    l.req_cycle = c;
    l.req_deadline = c + SQUASH_SLACK;
  end
endfunction

// ----------------------------------------------------------------------------
// Reset of the model
// ----------------------------------------------------------------------------

task automatic model_reset();
  rob_q.delete();
  ssn_q.delete();
  atom_leave_q.delete();
  jobs.delete();
  events.delete();
  legal_prev.delete();
  legal_cur.delete();
  foreach (lq[i]) lq[i] = null;
  lq_retired.delete();
  lq_head = 0;
  lq_tail = 0;
  lq_count = 0;
  rob_next = 0;
  ssn_next = 0;
  sq_alloc_next = 0;
  sq_resident = 0;
  squash_x = null;
  flush_at = -1;
  flush_next = null;
  rrb_grant_prev = null;
  rrb_grant_cur = null;
  last_wr_op = null;
  last_rr_op = null;
  last_retired_wr_op = null;
  last_retired_rr_seq = -1;
  st_issue_cur = null;
  st_issued_prev = null;
  query_answer_valid = 0;
  query_pending = 0;
  dev_inflight = null;
  dev_inflight_dead = 0;
  dev_done_at = -1;
  dev_req_id = -1;
  m1_valid = 0;
  m2_valid = 0;
  vic_valid_m1 = 0;
  vic_valid_m2 = 0;
  lost_pending = 0;
  d_alloc_loads = 0;
  d_alloc_st = -1;
  d_issue_q.delete();
  d_issue_addr.delete();
  d_issue_size.delete();
  d_issue_dev.delete();
  d_st_issue  = null;
  d_lost_req  = 0;
  d_flush_req = 0;
  d_m1_hold   = 0;
  foreach (last_ev[k, i]) last_ev[k][i] = -100;
endtask

task automatic drive_idle();
  core_ld_alloc_valid = 0;
  core_ld_alloc_rob = 0;
  core_st_alloc_valid = 0;
  core_st_alloc_type = 0;
  core_st_alloc_pos = 0;
  core_st_alloc_aq = 0;
  core_st_alloc_fence_pred = 0;
  core_st_alloc_fence_succ = 0;
  core_st_alloc_fence_tso = 0;
  sq_ssn_next = ssn_next[7:0];
  core_ld_issue_valid = 0;
  core_ld_issue_lq_idx = 0;
  core_ld_issue_addr = 0;
  core_ld_issue_size = 0;
  core_ld_issue_signed = 0;
  core_ld_issue_device = 0;
  core_retire_ld = 0;
  core_rob_head = rob_next[7:0];
  core_flush_valid = 0;
  core_flush_rob = 0;
  dp_ld_res_valid_s3 = 0;
  dp_ld_res_idx_s3 = 0;
  dp_ld_res_kind_s3 = 0;
  dp_ld_res_cause_s3 = 0;
  dp_ld_res_exc_s3 = 0;
  dp_ld_res_way_s3 = 0;
  dp_ld_res_mshr_s3 = 0;
  dp_ld_res_sq_idx_s3 = 0;
  dp_ld_res_fwd_s3 = 0;
  dp_ld_res_fwd_ssn_s3 = 0;
  dp_ld_res_hit_s3 = 0;
  sq_leave_valid = 0;
  sq_leave_idx = 0;
  sq_stdata_valid = 0;
  sq_stdata_idx = 0;
  mshr_free_valid = 0;
  dp_fill_valid = 0;
  dp_fill_mshr = 0;
  mshr_err_valid = 0;
  mshr_err_idx = 0;
  sb_ssn_oldest = 0;
  sb_ssn_any = 0;
  sq_noaddr_ssn = 0;
  sq_noaddr_any = 0;
  sq_atomic_ssn = 0;
  sq_atomic_any = 0;
  sq_flush_valid = 0;
  sq_flush_ssn = 0;
  sq_st_issued_valid = 0;
  sq_st_issued_dw_addr = 0;
  sq_st_issued_mask = 0;
  sq_st_issued_ssn = 0;
  dp_lost_valid = 0;
  dp_lost_line = 0;
  dp_lost_kind = 0;
  dp_snp_line_valid_m1 = 0;
  dp_snp_line_m1 = 0;
  dp_snp_line_valid_m2 = 0;
  dp_snp_line_m2 = 0;
  dp_vicq_valid_m1 = 0;
  dp_vicq_set_m1 = 0;
  rrb_lq_grant = 0;
  rrb_group_full = 0;
  sq_rrbq_ok = 0;
  sb_rrbq_ok = 0;
  regs_mode_active = mode[1:0];
  regs_mode_pending = mode_pending;
  regs_en_rrb = en_rrb;
  regs_en_clkgate = 1;
  atom_dev_ready = 0;
  atom_dev_done_valid = 0;
  atom_dev_done_idx = 0;
  atom_dev_done_exc = 0;
endtask

// ----------------------------------------------------------------------------
// (A) Registered outputs of the DUT
// ----------------------------------------------------------------------------

function automatic bit is_legal_prev(Op l);
  foreach (legal_prev[i]) if (legal_prev[i] == l.id) return 1;
  return 0;
endfunction

task automatic sample_outputs();
  int ncpl = 0;
  Op  cpl_now[$];

  // completions
  for (int p = 0; p < 2; p++) begin
    if (lsu_ld_cpl_valid[p]) begin
      Op  l = find_rob(lsu_ld_cpl_rob[p*8+:8]);
      int exc = lsu_ld_cpl_exc[p*2+:2];
      ncpl++;
      if ((l == null) || (l.kind != K_LOAD)) begin
        fail($sformatf("completion for ROB tag %0d, which is no live load", lsu_ld_cpl_rob[p*8+:8]
             ));
        continue;
      end
      if (l.cpl) fail($sformatf("load rob %0d completed twice", l.rob));
      if ((squash_x != null) && (l.seq >= squash_x.seq) && (squash_cycle < cyc))
        fail($sformatf("load rob %0d completed after a squash at or before it", l.rob));
      if (rrb_grant_prev == l) begin
        if (exc != GRF_EXC_NONE) fail("RRB completion with an exception");
        l.rrb_cpl = 1;
        n_rrb++;
      end else begin
        if (!is_legal_prev(l)) begin
          fail($sformatf("load rob %0d seq %0d completed against the rules", l.rob, l.seq));
          explain(l, cyc - 1);
        end
        if (exc != l.exp_exc)
          fail($sformatf(
               "load rob %0d completed with exception %0d, expected %0d", l.rob, exc, l.exp_exc));
      end
      cpl_now.push_back(l);
      l.cpl = 1;
      l.cpl_cycle = cyc - 1;
      l.cpl_rvwmo = (mode == GRF_MODE_RVWMO);
      l.st = L_CPL;
      n_cpl++;
    end
  end
  if (lq_ev_load != ncpl) fail("load event count differs from completions");
  if (lsu_ld_cpl_valid == 2'b10) fail("completion on port 1 alone");

  // squash
  if (lq_ev_snp_squash && !lsu_squash_valid) fail("snoop squash event without a squash");
  if (lsu_squash_valid) begin
    Op x = find_rob(lsu_squash_rob);
    n_squash++;
    if ((x == null) || (x.kind != K_LOAD))
      fail($sformatf("squash of ROB tag %0d, which is no live load", lsu_squash_rob));
    else begin
      if (!x.justified) fail($sformatf("squash of load rob %0d without a cause", x.rob));
      if ((squash_x != null) && (x.seq >= squash_x.seq))
        fail("squash inside a squash already raised");
      foreach (cpl_now[i])
      if (cpl_now[i].seq >= x.seq)
        fail($sformatf("load rob %0d completed in the cycle of a squash of rob %0d", cpl_now[i].rob,
                       x.rob));
      if ((squash_x == null) || (x.seq < squash_x.seq)) begin
        squash_x = x;
        squash_cycle = cyc;
        flush_at = cyc + rnd(0, 3);
      end
      foreach (rob_q[i]) if (rob_q[i].seq >= x.seq) rob_q[i].req_deadline = -1;
    end
  end

  // line losses of the previous cycle, now that its completions are known
  if (lost_pending) begin
    lost_pending = 0;
    apply_loss(lost_line_q, lost_kind_q, lost_cycle_q);
  end

  // required squashes overdue
  foreach (rob_q[i]) begin
    Op l = rob_q[i];
    if (!l.removed && (l.req_deadline >= 0) && (cyc > l.req_deadline)) begin
      fail($sformatf(
           "load rob %0d seq %0d needed a squash from cycle %0d", l.rob, l.seq, l.req_cycle));
      l.req_deadline = -1;
    end
  end

  // device request
  if (lq_dev_valid && (dev_req_id < 0)) begin
    Op l = lq[lq_dev_idx];
    Op oldest_load = null;
    foreach (rob_q[i])
    if ((rob_q[i].kind == K_LOAD) && !rob_q[i].removed) begin
      oldest_load = rob_q[i];
      break;
    end
    if ((l == null) || !l.dev || (l.st != L_DEV))
      fail("device request for an entry without a waiting device load");
    else begin
      if (oldest_load != l) fail("device load sent while an older load is in the queue");
      if (!((rob_q.size() > 0) && (rob_q[0] == l)))
        fail("device load sent before it reached the ROB head");
      if ((lq_dev_addr != l.addr) || (lq_dev_size != l.size) || (lq_dev_signed != l.sgn) || (lq_dev_rob != l.rob) ||
          (lq_dev_ptr != l.ptr[7:0]))
        fail("device request fields differ from the load");
      if (!wr_ok(l, cyc - 1)) fail("device load sent past an unsatisfied fence");
      dev_req_id = l.id;
    end
  end
  if (!lq_dev_valid) dev_req_id = -1;

  // RRB address query, answered in the cycle after the request
  query_answer_valid = query_pending;
  query_sq_ok = pending_sq_ok;
  query_sb_ok = pending_sb_ok;
  query_pending = 0;
  if (lq_rrbq_valid) begin
    query_pending = 1;
    pending_sq_ok = 1;
    pending_sb_ok = 1;
    // entries without an address take no part in the compare
    foreach (ssn_q[i]) begin
      Op s = ssn_q[i];
      if (s.removed || (s.kind == K_FENCE)) continue;
      if (s.has_addr && (line_of(s.st_addr) >= lq_rrbq_line)) begin
        if (s.leave_cycle < 0) pending_sq_ok = 0;
        else pending_sb_ok = 0;
      end
      if (s.ssn[7:0] == lq_rrbq_ptr) break;
    end
  end

  // counts
  if (lsu_lq_free != (N - lq_count))
    fail($sformatf("free count %0d, model %0d", lsu_lq_free, N - lq_count));
  if (lsu_lq_tail != lq_tail[IW-1:0]) fail($sformatf("tail %0d, model %0d", lsu_lq_tail, lq_tail));
endtask

// ----------------------------------------------------------------------------
// Line loss rules
// ----------------------------------------------------------------------------

task automatic apply_loss(longint unsigned line, int kind, int c);
  foreach (rob_q[i]) begin
    Op  l = rob_q[i];
    bit in_pipe = 0;
    bit read_before = 0;
    int r = -1;
    if (l.removed || (l.kind != K_LOAD) || l.dev || !l.issued || (line_of(l.addr) != line))
      continue;
    if ((l.cpl_cycle >= 0) && (l.cpl_cycle <= c)) continue;
    foreach (jobs[j])
    if ((jobs[j].ld == l) && (jobs[j].pass == l.pass) && (jobs[j].s0 <= c)) begin
      in_pipe = 1;
      r = jobs[j].s0 + 3;
      read_before = (jobs[j].s0 + 1 <= c) && (jobs[j].out.kind == GRF_LDRES_DONE) && !jobs[j].partial;
    end
    if (l.data_perf && (l.perf_cycle == c)) begin
      in_pipe = 1;
      read_before = 1;
      r = c;
    end
    if (kind == 2) continue;
    if (in_pipe || (l.data_perf && (l.perf_cycle < c))) l.justified = 1;
    if (l.data_perf && (l.perf_cycle <= c)) l.lost_after_perf = 1;
    if (l.data_perf && (l.perf_cycle < c) && (l.exp_exc == GRF_EXC_NONE)) begin
      if ((mode != GRF_MODE_RVWMO) || !older_same_line_perf(l, c + 1) || fence_held(l, c)) begin
        require_squash(l, c, "line lost");
        n_loss_req++;
      end
    end else if (in_pipe && read_before) begin
      bit older_open = 0;
      foreach (rob_q[k]) begin
        Op o = rob_q[k];
        if (o.seq >= l.seq) break;
        if ((o.kind == K_LOAD) && !o.removed && !((o.perf_cycle >= 0) && (o.perf_cycle <= c))) begin
          if ((mode != GRF_MODE_RVWMO) || (o.issued && (line_of(o.addr) == line))) older_open = 1;
        end
      end
      if (older_open || fence_held(l, c)) begin
        require_squash(l, (r > c) ? r : c, "line lost in the pipe");
        n_loss_req++;
      end
    end
  end
endtask

// ----------------------------------------------------------------------------
// Pipe outcomes
// ----------------------------------------------------------------------------

function automatic Outcome random_outcome(Op l);
  Outcome o = new;
  int roll = rnd(0, 99);
  o.way = rnd(0, 7);
  o.mshr = rnd(0, 7);
  o.sqi = rnd(0, SQ_N - 1);
  o.hit = chance(90);
  o.wake_off = chance(30) ? rnd(-2, 0) : rnd(1, 12);
  if (roll < 55) o.kind = GRF_LDRES_DONE;
  else if (roll < 57) begin
    o.kind = GRF_LDRES_FAULT;
    o.exc  = GRF_EXC_ACCESS;
  end else begin
    o.kind = GRF_LDRES_REPLAY;
    if (roll < 64) o.cause = GRF_RPL_BANK;
    else if (roll < 71) o.cause = GRF_RPL_WAY;
    else if (roll < 75) o.cause = GRF_RPL_HAZARD;
    else if (roll < 79) o.cause = GRF_RPL_PARTIAL;
    else if (roll < 83) o.cause = GRF_RPL_STDATA;
    else if (roll < 88) o.cause = GRF_RPL_MSHR_FULL;
    else begin
      o.cause = GRF_RPL_FILL;
      o.wake_err = chance(10);
    end
  end
  return o;
endfunction

task automatic schedule(event_e kind, int at, int idx);
  Ev e = new;
  e.kind  = kind;
  e.cycle = at;
  e.idx   = idx;
  events.push_back(e);
endtask

// forwarding seen in s1 of the job
task automatic compute_forwarding(Job j, int s1);
  Op l = j.ld;
  bit [7:0] m = bytes_of(l.addr, l.size);
  int covered = 0, total = 0;
  Op supplier[8];
  j.partial = 0;
  for (int b = 0; b < 8; b++) begin
    j.src_seq[b] = -1;
    supplier[b]  = null;
    if (!m[b]) continue;
    total++;
    for (int i = ssn_q.size() - 1; i >= 0; i--) begin
      Op s = ssn_q[i];
      if (s.removed || (s.seq > l.seq) || !has_store_addr(s.kind) || (s.kind == K_LR)) continue;
      if ((s.vis_cycle < 0) || (s.vis_cycle > s1)) continue;
      if ((s.st_addr >> 3) != (l.addr >> 3) || !s.st_mask[b]) continue;
      if ((s.leave_cycle >= 0) && (s.leave_cycle < s1)) break;
      supplier[b] = s;
      break;
    end
    if (supplier[b] != null) begin
      covered++;
      j.src_seq[b] = supplier[b].seq;
      if (supplier[b].kind != K_STORE) begin
        j.partial = 1;
        j.partial_sqi = supplier[b].sq_idx;
      end
    end
  end
  if ((covered > 0) && (covered < total)) begin
    j.partial = 1;
    for (int b = 0; b < 8; b++) if (supplier[b] != null) j.partial_sqi = supplier[b].sq_idx;
  end
  j.computed = 1;
endtask

// ----------------------------------------------------------------------------
// (B) Inputs
// ----------------------------------------------------------------------------

Op alloc_now[$];
Op flush_op;
Op flush_next;
int n_ld_retire;
Op issue_now[2];

task automatic drive_inputs();
  drive_idle();
  flush_op = null;
  alloc_now.delete();
  issue_now[0] = null;
  issue_now[1] = null;

  // The LQ applies a flush one cycle after the port. The flush applied in
  // this cycle was chosen, and put on the port, in the previous one, and no
  // flush is chosen in the cycle that applies one.
  flush_op   = flush_next;
  flush_next = null;
  if (flush_op == null) begin
    // flush: answer to a squash, directed or random
    if ((flush_at >= 0) && (cyc >= flush_at) && (squash_x != null) && !squash_x.removed) begin
      Op cand[$];
      foreach (rob_q[i])
      if (!rob_q[i].removed && (rob_q[i].seq <= squash_x.seq)) cand.push_back(rob_q[i]);
      flush_next = chance(70) ? squash_x : cand[rnd(0, cand.size()-1)];
      flush_at   = -1;
    end else if (d_flush_req) begin
      flush_next  = d_flush_op;
      d_flush_req = 0;
    end else if (random_traffic && chance(p_flush) && (rob_q.size() > 0)) begin
      flush_next = rob_q[rnd(0, rob_q.size()-1)];
    end
  end
  if (flush_next != null) begin
    core_flush_valid = 1;
    core_flush_rob   = flush_next.rob[7:0];
  end
  if (flush_op != null) begin
    Op first_st = null;
    foreach (rob_q[i])
    if ((rob_q[i].seq >= flush_op.seq) && (rob_q[i].kind != K_LOAD)) begin
      first_st = rob_q[i];
      break;
    end
    if (first_st != null) begin
      sq_flush_valid = 1;
      sq_flush_ssn   = first_st.ssn[7:0] - 8'd1;
    end
    n_flush++;
  end

  core_rob_head = (rob_q.size() > 0) ? rob_q[0].rob[7:0] : rob_next[7:0];
  drive_store_status();

  // retire in program order
  n_ld_retire = 0;
  begin
    int n_st = 0;
    foreach (rob_q[i]) begin
      Op o = rob_q[i];
      if ((flush_op != null) && (o.seq >= flush_op.seq)) break;
      if ((flush_next != null) && (o.seq >= flush_next.seq)) break;
      if (o.kind == K_LOAD) begin
        if (!o.cpl || in_squash_region(o) || (n_ld_retire == 2)) break;
        n_ld_retire++;
      end else begin
        if ((o.rob_cpl_cycle < 0) || (o.rob_cpl_cycle > cyc) || (n_st == 1)) break;
        n_st++;
      end
      o.retired = 1;
      o.retire_cycle = cyc;
    end
  end
  core_retire_ld = (n_ld_retire == 2) ? 2'b11 : (n_ld_retire == 1) ? 2'b01 : 2'b00;

  // allocation, never in the cycle of a flush on the port or the next one
  if ((flush_op == null) && (flush_next == null) && allocating) drive_alloc();

  // load issue; nothing issues in a flush cycle
  st_issue_cur = null;
  if (flush_op == null) drive_issue();

  // store-type issue of the previous cycle; LR writes nothing
  if ((st_issued_prev != null) && !st_issued_prev.removed) begin
    st_issued_prev.vis_cycle = cyc;
    if (st_issued_prev.kind != K_LR) begin
      sq_st_issued_valid = 1;
      sq_st_issued_dw_addr = st_issued_prev.st_addr[43:3];
      sq_st_issued_mask = st_issued_prev.st_mask;
      sq_st_issued_ssn = st_issued_prev.ssn[7:0];
    end
  end

  // pipe results
  foreach (jobs[i]) begin
    Job j = jobs[i];
    if (j.s0 + 3 != cyc) continue;
    dp_ld_res_valid_s3[j.pipe] = 1;
    dp_ld_res_idx_s3[j.pipe*IW+:IW] = j.ld.lq_idx[IW-1:0];
    if (j.partial && (j.out.kind == GRF_LDRES_DONE)) begin
      dp_ld_res_kind_s3[j.pipe*2+:2] = GRF_LDRES_REPLAY;
      dp_ld_res_cause_s3[j.pipe*3+:3] = GRF_RPL_PARTIAL;
      dp_ld_res_sq_idx_s3[j.pipe*SQW+:SQW] = j.partial_sqi[SQW-1:0];
    end else begin
      dp_ld_res_kind_s3[j.pipe*2+:2] = j.out.kind[1:0];
      dp_ld_res_cause_s3[j.pipe*3+:3] = j.out.cause[2:0];
      dp_ld_res_exc_s3[j.pipe*2+:2] = j.out.exc[1:0];
      dp_ld_res_way_s3[j.pipe*3+:3] = j.out.way[2:0];
      dp_ld_res_mshr_s3[j.pipe*MW+:MW] = j.out.mshr[MW-1:0];
      dp_ld_res_sq_idx_s3[j.pipe*SQW+:SQW] = j.out.sqi[SQW-1:0];
      dp_ld_res_hit_s3[j.pipe] = j.out.hit;
      if (j.out.kind == GRF_LDRES_DONE) begin
        int old_seq = -1;
        int old_ssn = 0;
        bit any = 0;
        for (int b = 0; b < 8; b++)
        if (j.src_seq[b] >= 0) begin
          any = 1;
          if ((old_seq < 0) || (j.src_seq[b] < old_seq)) begin
            old_seq = j.src_seq[b];
            foreach (ssn_q[k]) if (ssn_q[k].seq == old_seq) old_ssn = ssn_q[k].ssn;
          end
        end
        dp_ld_res_fwd_s3[j.pipe] = any;
        dp_ld_res_fwd_ssn_s3[j.pipe*8+:8] = old_ssn[7:0];
      end
    end
  end

  drive_events();
  drive_maintenance();

  // RRB address query answer
  if (query_answer_valid) begin
    sq_rrbq_ok = query_sq_ok;
    sb_rrbq_ok = query_sb_ok;
  end else begin
    sq_rrbq_ok = chance(50);
    sb_rrbq_ok = chance(50);
  end
  rrb_group_full = chance(p_group_full);

  // device path
  atom_dev_ready = chance(p_dev_ready);
  if ((dev_done_at >= 0) && (cyc == dev_done_at)) begin
    atom_dev_done_valid = 1;
    atom_dev_done_idx   = dev_inflight.lq_idx[IW-1:0];
    atom_dev_done_exc   = dev_exc_next[1:0];
  end
endtask

task automatic drive_alloc();
  int want_ld = 0;
  int want_st = -1;
  int pos = 0;
  int rob_used = rob_q.size();
  bit directed = (d_alloc_loads > 0) || (d_alloc_st >= 0);
  if (directed) begin
    want_ld = d_alloc_loads;
    want_st = d_alloc_st;
    pos = d_alloc_pos;
    d_alloc_loads = 0;
    d_alloc_st = -1;
    d_last.delete();
  end else if (random_traffic && chance(p_alloc)) begin
    want_ld = rnd(0, 2);
    if (chance(40)) begin
      int roll = rnd(0, 99);
      want_st = (roll < p_store_kind) ? K_STORE : (roll < p_store_kind + 12) ? K_FENCE :
                (roll < p_store_kind + 12 + p_amo) ? K_AMO : (roll < p_store_kind + 14 + p_amo) ? K_LR :
                (roll < p_store_kind + 16 + p_amo) ? K_SC : K_STORE;
    end
    pos = rnd(0, want_ld);
  end
  if (want_ld > (N - lq_count)) want_ld = N - lq_count;
  if (want_ld > lsu_lq_free) want_ld = lsu_lq_free;
  if (rob_used + want_ld + 1 > ROB_LIMIT) begin
    want_ld = 0;
    want_st = -1;
  end
  if ((want_st >= 0) && ((sq_resident >= SQ_N) || (ssn_q.size() >= 100))) want_st = -1;
  if (pos > want_ld) pos = want_ld;
  if (want_st < 0) pos = want_ld;

  for (int slot = 0; slot <= want_ld; slot++) begin
    if ((want_st >= 0) && (slot == pos)) begin
      Op s = new;
      s.id = op_ids++;
      s.kind = kind_e'(want_st);
      s.ssn = ssn_next;
      s.sq_idx = sq_alloc_next;
      s.alloc_cycle = cyc;
      if (s.kind == K_FENCE) begin
        if (directed && d_fence_set) begin
          s.pred = d_pred;
          s.succ = d_succ;
          s.ftso = d_ftso;
        end else if (chance(p_fence_wr)) begin
          s.pred = 4'b0001;
          s.succ = 4'b0010;
          s.ftso = 0;
        end else begin
          s.pred = $urandom;
          s.succ = $urandom;
          s.ftso = chance(15);
        end
        s.rob_cpl_cycle = cyc + 1;
      end
      s.aq = is_atomic(s.kind) ? (directed ? d_aq : chance(50)) : 0;
      core_st_alloc_valid = 1;
      core_st_alloc_type = (s.kind == K_STORE) ? GRF_SOP_STORE : (s.kind == K_FENCE) ? GRF_SOP_FENCE :
                           (s.kind == K_AMO) ? GRF_SOP_AMO : (s.kind == K_LR) ? GRF_SOP_LR : GRF_SOP_SC;
      core_st_alloc_pos = slot[1:0];
      core_st_alloc_aq = s.aq;
      core_st_alloc_fence_pred = s.pred;
      core_st_alloc_fence_succ = s.succ;
      core_st_alloc_fence_tso = s.ftso;
      alloc_now.push_back(s);
    end
    if (slot < want_ld) begin
      Op l = new;
      l.id = op_ids++;
      l.kind = K_LOAD;
      l.alloc_cycle = cyc;
      core_ld_alloc_valid[slot] = 1;
      alloc_now.push_back(l);
    end
  end
  // ROB tags in program order
  foreach (alloc_now[i]) begin
    alloc_now[i].rob = (rob_next + i) % 256;
    alloc_now[i].seq = seq_next + i;
  end
  begin
    int slot = 0;
    foreach (alloc_now[i])
    if (alloc_now[i].kind == K_LOAD) begin
      core_ld_alloc_rob[slot*8+:8] = alloc_now[i].rob[7:0];
      slot++;
    end
  end
  if (directed) foreach (alloc_now[i]) d_last.push_back(alloc_now[i]);
endtask

task automatic drive_issue();
  int port = 0;
  // directed issues first
  while ((d_issue_q.size() > 0) && (port < 2)) begin
    Op l = d_issue_q.pop_front();
    longint unsigned a = d_issue_addr.pop_front();
    int sz = d_issue_size.pop_front();
    bit dv = d_issue_dev.pop_front();
    set_issue(port, l, a, sz, dv);
    port++;
  end
  if (random_traffic || !allocating) begin
    Op cand[$];
    foreach (rob_q[i]) begin
      Op  o = rob_q[i];
      bit waits = (o.kind == K_LOAD) && !o.issued && (o.alloc_cycle < cyc);
      if (waits && !o.removed) cand.push_back(o);
    end
    while ((port < 2) && (cand.size() > 0)) begin
      if (!chance(p_issue)) break;
      issue_random(port, cand);
      port++;
    end
  end

  // store-type issue
  st_issue_cur = null;
  if (d_st_issue != null) begin
    issue_store(d_st_issue, d_st_addr, d_st_size);
    d_st_issue = null;
  end else if ((random_traffic || !allocating) && chance(p_st_issue)) begin
    Op cand[$];
    foreach (ssn_q[i]) begin
      Op  o = ssn_q[i];
      bit waits = has_store_addr(o.kind) && !o.has_addr;
      if (!o.removed && waits && (o.alloc_cycle < cyc)) cand.push_back(o);
    end
    if (cand.size() > 0) begin
      Op s = cand[chance(50)?0 : rnd(0, cand.size()-1)];
      int sz = is_atomic(s.kind) ? rnd(2, 3) : rnd(0, 3);
      longint unsigned a = (line_pool[rnd(0, line_count-1)] << 6) | (longint'(rnd(0, 3)) << 3);
      a = a | ((rnd(0, 7) >> sz) << sz);
      issue_store(s, a, sz);
    end
  end
endtask

// one random load from the candidates, at a random address
task automatic issue_random(int port, ref Op cand[$]);
  int k = rnd(0, cand.size() - 1);
  Op l = cand[k];
  longint unsigned a;
  int sz = rnd(0, 3);
  bit dv = chance(p_device);
  cand.delete(k);
  if (dv) a = (dev_line << 6) | (longint'(rnd(0, 7)) << 3);
  else a = (line_pool[rnd(0, line_count-1)] << 6) | (longint'(rnd(0, 3)) << 3);
  if (chance(p_misaligned)) a = a | rnd(1, 7);
  else if (chance(10)) a = a | rnd(0, 7);
  else a = a | ((rnd(0, 7) >> sz) << sz);
  if (crosses(a, sz) && !chance(p_misaligned * 3)) sz = 0;
  set_issue(port, l, a, sz, dv);
endtask

task automatic set_issue(int port, Op l, longint unsigned a, int sz, bit dv);
  core_ld_issue_valid[port] = 1;
  core_ld_issue_lq_idx[port*IW+:IW] = l.lq_idx[IW-1:0];
  core_ld_issue_addr[port*44+:44] = a[43:0];
  core_ld_issue_size[port*2+:2] = sz[1:0];
  l.sgn = chance(50);
  core_ld_issue_signed[port] = l.sgn;
  core_ld_issue_device[port] = dv;
  l.addr = a;
  l.size = sz;
  l.dev = dv;
  l.mis = crosses(a, sz);
  issue_now[port] = l;
endtask

task automatic issue_store(Op s, longint unsigned a, int sz);
  s.has_addr = 1;
  s.st_addr = a;
  s.st_mask = bytes_of(a, sz);
  st_issue_cur = s;
  if (s.kind == K_STORE) s.rob_cpl_cycle = cyc + 2;
endtask

task automatic drive_events();
  int leave_real = -1;
  // atomics leave when done, stores when committed in order; the slot is
  // shared with wake-ups
  if (atom_leave_q.size() > 0) leave_real = atom_leave_q.pop_front();
  else
    foreach (ssn_q[i]) begin
      Op s = ssn_q[i];
      if ((s.kind == K_STORE) && s.retired && (s.retire_cycle < cyc) && (s.leave_cycle < 0)) begin
        if (chance(p_commit)) begin
          s.leave_cycle = cyc;
          leave_real = s.sq_idx;
        end
        break;
      end
    end
  if (leave_real >= 0) begin
    sq_leave_valid = 1;
    sq_leave_idx = leave_real[SQW-1:0];
    last_ev[E_LEAVE][leave_real] = cyc;
  end
  for (int k = 0; k < 5; k++) begin
    int best = -1;
    if ((k == E_LEAVE) && (leave_real >= 0)) continue;
    foreach (events[i])
    if ((events[i].kind == event_e'(k)) && (events[i].cycle <= cyc)) begin
      if ((best < 0) || (events[i].cycle < events[best].cycle)) best = i;
    end
    if (best < 0) continue;
    case (k)
      E_LEAVE: begin
        sq_leave_valid = 1;
        sq_leave_idx   = events[best].idx[SQW-1:0];
      end
      E_STDATA: begin
        sq_stdata_valid = 1;
        sq_stdata_idx   = events[best].idx[SQW-1:0];
      end
      E_FILL: begin
        dp_fill_valid = 1;
        dp_fill_mshr  = events[best].idx[MW-1:0];
      end
      E_ERR: begin
        mshr_err_valid = 1;
        mshr_err_idx   = events[best].idx[MW-1:0];
      end
      default: mshr_free_valid = 1;
    endcase
    last_ev[k][events[best].idx] = cyc;
    if (k == E_FREE) begin
      for (int i = events.size() - 1; i >= 0; i--)
      if ((events[i].kind == E_FREE) && (events[i].cycle <= cyc)) events.delete(i);
    end else events.delete(best);
  end
endtask

task automatic drive_store_status();
  bit noaddr_done = 0, atomic_done = 0;
  if (ssn_q.size() > 0) begin
    sb_ssn_any = 1;
    sb_ssn_oldest = ssn_q[0].ssn[7:0];
  end
  foreach (ssn_q[i]) begin
    Op s = ssn_q[i];
    if (!noaddr_done && has_store_addr(s.kind) && !s.has_addr) begin
      noaddr_done   = 1;
      sq_noaddr_any = 1;
      sq_noaddr_ssn = s.ssn[7:0];
    end
    if (!atomic_done && (is_atomic(s.kind) || fence_o(s))) begin
      atomic_done   = 1;
      sq_atomic_any = 1;
      sq_atomic_ssn = s.ssn[7:0];
    end
  end
  sq_ssn_next = ssn_next[7:0];
endtask

task automatic drive_maintenance();
  // snoop m1 -> m2 -> loss broadcast, eviction victim query m1 -> loss
  if (m2_valid) begin
    dp_snp_line_valid_m2 = 1;
    dp_snp_line_m2 = m2_line[37:0];
    dp_lost_valid = 1;
    dp_lost_line = m2_line[37:0];
    dp_lost_kind = m2_unique ? 2'd1 : 2'd2;
  end else if (vic_valid_m2) begin
    dp_lost_valid = 1;
    dp_lost_line  = vic_line_m2[37:0];
    dp_lost_kind  = 2'd0;
  end else if (d_lost_req) begin
    dp_lost_valid = 1;
    dp_lost_line = d_lost_line[37:0];
    dp_lost_kind = d_lost_kind[1:0];
    d_lost_req = 0;
  end
  if (m1_valid) begin
    dp_snp_line_valid_m1 = 1;
    dp_snp_line_m1 = m1_line[37:0];
  end
  if (vic_valid_m1) begin
    dp_vicq_valid_m1 = 1;
    dp_vicq_set_m1   = vic_set_m1[5:0];
  end
endtask

// ----------------------------------------------------------------------------
// (C) Loads that may complete this cycle
// ----------------------------------------------------------------------------

function automatic bit legal_now(Op l, int c);
  if (l.removed || l.cpl || (l.kind != K_LOAD)) return 0;
  if (!perf_by(l, c)) return 0;
  if (in_squash_region(l)) return 0;
  if ((l.req_cycle >= 0) && (l.req_cycle < c) && (l.req_deadline >= 0)) return 0;
  if (l.exp_exc != GRF_EXC_NONE) return 1;
  if (!older_addr_known(l, c)) return 0;
  if (!wr_ok(l, c)) return 0;
  if (mode != GRF_MODE_RVWMO) return older_loads_perf(l, c);
  return older_same_line_perf(l, c) && rr_ok(l, c);
endfunction

task automatic explain(Op l, int c);
  $display(
      "  perf %0d squash-region %0d req %0d/%0d exc %0d addr %0d wr %0d (upto %0d) older-perf %0d same-line %0d rr %0d (upto %0d) mode %0d",
      l.perf_cycle, in_squash_region(l), l.req_cycle, l.req_deadline, l.exp_exc,
      older_addr_known(l, c), wr_ok(l, c),
      l.wr_seq, older_loads_perf(l, c), older_same_line_perf(l, c), rr_ok(l, c), l.rr_seq, mode);
  foreach (rob_q[i]) begin
    Op o = rob_q[i];
    longint unsigned line = line_of(o.addr);
    if (o.seq >= l.seq) break;
    if (o.kind == K_LOAD)
      $display(
          "    older load seq %0d line %0h issued %0d/%0d perf %0d",
          o.seq,
          line,
          o.issued,
          o.issue_cycle,
          o.perf_cycle
      );
    else
      $display(
          "    older %s seq %0d done %0d", rob_q[i].kind.name(), rob_q[i].seq, rob_q[i].done_cycle
      );
  end
  $display("    this load line %0h", line_of(l.addr));
endtask

task automatic compute_legal();
  legal_cur.delete();
  foreach (rob_q[i])
    if ((rob_q[i].kind == K_LOAD) && legal_now(rob_q[i], cyc)) legal_cur.push_back(rob_q[i].id);
endtask

// ----------------------------------------------------------------------------
// (D) Combinational outputs: s0 and the RRB request
// ----------------------------------------------------------------------------

task automatic sample_comb();
  Op sel[2];
  Op oldest_unperf = null;
  foreach (rob_q[i])
    if ((rob_q[i].kind == K_LOAD) && !rob_q[i].removed && !perf_by(rob_q[i], cyc)) begin
      oldest_unperf = rob_q[i];
      break;
    end
  for (int p = 0; p < 2; p++) begin
    sel[p] = null;
    if (!lq_ld_valid_s0[p]) continue;
    begin
      Op  l = lq[lq_ld_idx_s0[p*IW+:IW]];
      bit fresh = (issue_now[0] == l) || (issue_now[1] == l);
      if (l == null) begin
        fail($sformatf("pipe %0d given free entry %0d", p, lq_ld_idx_s0[p*IW+:IW]));
        continue;
      end
      sel[p] = l;
      if (!fresh && (l.st != L_READY) && (l.st != L_WAIT))
        fail($sformatf("pipe %0d given load rob %0d in state %s", p, l.rob, l.st.name()));
      if (!fresh && (l.st == L_WAIT) && strict_wait)
        fail($sformatf("load rob %0d replayed before its wake-up", l.rob));
      if (!fresh && (l.st == L_READY) && (l.ready_from > cyc))
        fail($sformatf("load rob %0d replayed early", l.rob));
      if (in_squash_region(l)) fail("pipe given a load at or after a raised squash");
      if (l.dev || l.mis) fail("device or misaligned load sent to a pipe");
      if ((lq_ld_rob_s0[p*8+:8] != l.rob) || (lq_ld_addr_s0[p*44+:44] != l.addr[43:0]) ||
          (lq_ld_size_s0[p*2+:2] != l.size) || (lq_ld_signed_s0[p] != l.sgn) ||
          (lq_ld_ptr_s0[p*8+:8] != l.ptr[7:0]))
        fail($sformatf("pipe %0d fields differ for load rob %0d", p, l.rob));
      if (fresh && lq_ld_way_known_s0[p]) fail("new load sent with a known way");
      if (!fresh && (lq_ld_way_known_s0[p] != l.way_known))
        fail($sformatf(
             "load rob %0d way-known %0d, model %0d", l.rob, lq_ld_way_known_s0[p], l.way_known));
      if (!fresh && l.way_known && (lq_ld_way_s0[p*3+:3] != l.way)) fail("known way differs");
      if (lq_ld_oldest_s0[p] != ((oldest_unperf == l) && !sb_ssn_any))
        fail($sformatf("oldest flag %0d wrong for load rob %0d", lq_ld_oldest_s0[p], l.rob));
    end
  end
  if ((sel[0] != null) && (sel[0] == sel[1])) fail("one load in both pipes");

  // The device load in flight is killed from the apply cycle of the flush
  // that removes it until its read finishes
  begin
    bit kill_expected;
    kill_expected = (dev_inflight != null) && (dev_inflight_dead || dev_inflight.removed ||
        ((flush_op != null) && (dev_inflight.seq >= flush_op.seq)));
    if (lq_dev_kill !== kill_expected) begin
      fail($sformatf("lq_dev_kill %b, expected %b", lq_dev_kill, kill_expected));
    end
  end

  // oldest ready first, and ready the cycle after its wake-up
  foreach (rob_q[i]) begin
    Op  l = rob_q[i];
    int older_taken = 0;
    if ((l.kind != K_LOAD) || l.removed || (l.st != L_READY) || (l.ready_from > cyc)) continue;
    if (in_squash_region(l)) continue;
    if ((sel[0] == l) || (sel[1] == l)) continue;
    for (int p = 0; p < 2; p++)
    if ((sel[p] != null) && (sel[p].seq < l.seq) && (issue_now[0] != sel[p]) && (issue_now[1] != sel[p]))
      older_taken++;
    if (older_taken < 2) fail($sformatf("ready load rob %0d passed over", l.rob));
  end

  // new jobs
  for (int p = 0; p < 2; p++) begin
    if (sel[p] != null) begin
      Job j = new;
      Op  l = sel[p];
      j.ld   = l;
      j.s0   = cyc;
      j.pipe = p;
      l.pass++;
      j.pass = l.pass;
      j.out  = (l.forced.size() > 0) ? l.forced.pop_front() : random_outcome(l);
      jobs.push_back(j);
      l.st = L_PIPE;
      if ((j.out.kind == GRF_LDRES_REPLAY) && (j.out.cause inside {GRF_RPL_PARTIAL, GRF_RPL_STDATA, GRF_RPL_MSHR_FULL, GRF_RPL_FILL})) begin
        event_e k = (j.out.cause == GRF_RPL_PARTIAL) ? E_LEAVE : (j.out.cause == GRF_RPL_STDATA) ? E_STDATA :
                    (j.out.cause == GRF_RPL_MSHR_FULL) ? E_FREE : j.out.wake_err ? E_ERR : E_FILL;
        int idx = (k == E_LEAVE || k == E_STDATA) ? j.out.sqi : (k == E_FREE) ? 0 : j.out.mshr;
        schedule(k, cyc + 3 + j.out.wake_off, idx);
        if (j.out.wake_off <= 0) n_races++;
      end
    end
  end

  // RRB request
  rrb_grant_cur = null;
  if (lq_rrb_valid) begin
    Op l = lq[u_dut.u_cpl.cand_idx_q];
    if (l == null) fail("RRB request for a free entry");
    else begin
      check_rrb(l);
      if (force_grant || (!force_no_grant && chance(p_rrb_grant))) begin
        rrb_lq_grant  = 1;
        rrb_grant_cur = l;
      end
    end
  end
endtask

task automatic check_rrb(Op l);
  if (mode != GRF_MODE_TSO_RRB || !en_rrb || mode_pending || rrb_group_full)
    fail("RRB request outside TSO with the RRB");
  if (!l.data_perf || !perf_by(l, cyc) || l.cpl || !l.hit || (l.exp_exc != GRF_EXC_NONE))
    fail($sformatf("RRB request for load rob %0d, not performed in the cache", l.rob));
  if (!older_loads_perf(l, cyc)) fail("RRB request with an older load unperformed");
  if (l.lost_after_perf) fail("RRB request for a load whose line was lost");
  if ((l.req_deadline >= 0) && (l.req_cycle < cyc))
    fail("RRB request for a load that needs a squash");
  if ((lq_rrb_line != line_of(l.addr)) || (lq_rrb_way != l.hit_way) || (lq_rrb_ptr != l.ptr[7:0]))
    fail("RRB request fields differ");
  if ((dp_snp_line_valid_m1 && (dp_snp_line_m1 == lq_rrb_line)) || (dp_snp_line_valid_m2 && (dp_snp_line_m2 == lq_rrb_line)) ||
      (dp_lost_valid && (dp_lost_kind != 2) && (dp_lost_line == lq_rrb_line)) || (dp_vicq_valid_m1 && (dp_vicq_set_m1 == lq_rrb_line[5:0])))
    fail("RRB request while its line is in the maintenance pipe");
  foreach (ssn_q[i]) begin
    Op s = ssn_q[i];
    if (s.seq > l.seq) break;
    if (!s.removed && fence_o(s)) fail("RRB request past a fence with O waiting for the device");
    if (s.removed || (s.kind == K_FENCE)) continue;
    if (!s.has_addr) fail("RRB request with an older store without address");
    else if (is_atomic(s.kind)) fail("RRB request past an incomplete atomic");
    else if (line_of(s.st_addr) >= line_of(l.addr)) fail("RRB request breaks the address rule");
  end
endtask

// ----------------------------------------------------------------------------
// (E) State at the end of the cycle
// ----------------------------------------------------------------------------

function automatic bit recent(event_e k, int idx, int r, int back);
  return (last_ev[k][idx] >= r - back) && (last_ev[k][idx] <= r);
endfunction

// a fill of the MSHR, or an error before the result cycle, wakes the load
function automatic bit fill_seen(int mshr, int r);
  return recent(E_FILL, mshr, r, 2) || recent(E_ERR, mshr, r - 1, 1);
endfunction

task automatic apply_effects();
  // results
  for (int i = jobs.size() - 1; i >= 0; i--) begin
    Job j = jobs[i];
    Op  l = j.ld;
    if (j.s0 + 3 != cyc) continue;
    jobs.delete(i);
    if (l.removed || (l.pass != j.pass) || (l.st != L_PIPE)) continue;
    if (j.partial && (j.out.kind == GRF_LDRES_DONE)) begin
      l.way_known = 0;
      n_replay[GRF_RPL_PARTIAL]++;
      if (recent(E_LEAVE, j.partial_sqi, cyc, 2)) begin
        l.st = L_READY;
        l.ready_from = cyc + 1;
      end else begin
        l.st = L_WAIT;
        l.wkind = W_LEAVE;
        l.wtag = j.partial_sqi;
      end
      continue;
    end
    case (j.out.kind)
      GRF_LDRES_DONE: begin
        l.st = L_PERF;
        l.perf_cycle = cyc;
        l.data_perf = 1;
        l.hit = j.out.hit;
        l.hit_way = j.out.way;
        l.src_seq = j.src_seq;
        l.last_s1 = j.s0 + 1;
      end
      GRF_LDRES_FAULT: begin
        l.st = L_PERF;
        l.perf_cycle = cyc;
        l.exp_exc = (j.out.exc == GRF_EXC_NONE) ? GRF_EXC_ACCESS : j.out.exc;
      end
      default: begin
        n_replay[j.out.cause]++;
        if (j.out.cause != GRF_RPL_BANK) l.way_known = 0;
        l.st = L_READY;
        l.ready_from = cyc + 1;
        case (j.out.cause)
          GRF_RPL_WAY: begin
            l.way_known = 1;
            l.way = j.out.way;
          end
          GRF_RPL_PARTIAL:
          if (!recent(E_LEAVE, j.out.sqi, cyc, 2)) begin
            l.st = L_WAIT;
            l.wkind = W_LEAVE;
            l.wtag = j.out.sqi;
          end
          GRF_RPL_STDATA:
          if (!recent(E_STDATA, j.out.sqi, cyc, 2) && !recent(E_LEAVE, j.out.sqi, cyc, 2)) begin
            l.st = L_WAIT;
            l.wkind = W_DATA;
            l.wtag = j.out.sqi;
          end
          GRF_RPL_MSHR_FULL:
          if (!recent(E_FREE, 0, cyc, 2)) begin
            l.st = L_WAIT;
            l.wkind = W_FREE;
          end
          GRF_RPL_FILL: begin
            if (last_ev[E_ERR][j.out.mshr] == cyc) begin
              l.st = L_PERF;
              l.perf_cycle = cyc;
              l.exp_exc = GRF_EXC_ACCESS;
            end else if (!fill_seen(j.out.mshr, cyc)) begin
              l.st = L_WAIT;
              l.wkind = W_FILL;
              l.wtag = j.out.mshr;
            end
          end
          default: ;
        endcase
      end
    endcase
  end

  // wake-ups of waiting loads
  foreach (rob_q[i]) begin
    Op l = rob_q[i];
    if ((l.kind != K_LOAD) || (l.st != L_WAIT)) continue;
    case (l.wkind)
      W_LEAVE: if (last_ev[E_LEAVE][l.wtag] == cyc) l.st = L_READY;
      W_DATA:
      if ((last_ev[E_STDATA][l.wtag] == cyc) || (last_ev[E_LEAVE][l.wtag] == cyc)) l.st = L_READY;
      W_FREE: if (last_ev[E_FREE][0] == cyc) l.st = L_READY;
      default: begin
        if (last_ev[E_ERR][l.wtag] == cyc) begin
          l.st = L_PERF;
          l.perf_cycle = cyc;
          l.exp_exc = GRF_EXC_ACCESS;
        end else if (last_ev[E_FILL][l.wtag] == cyc) l.st = L_READY;
      end
    endcase
    if (l.st == L_READY) l.ready_from = cyc + 1;
  end

  // device path
  if ((dev_done_at >= 0) && (cyc == dev_done_at)) begin
    if (!dev_inflight_dead && !dev_inflight.removed) begin
      dev_inflight.st = L_PERF;
      dev_inflight.perf_cycle = cyc;
      dev_inflight.exp_exc = dev_exc_next;
    end
    dev_inflight = null;
    dev_done_at  = -1;
  end
  if (lq_dev_valid && atom_dev_ready) begin
    dev_inflight = lq[lq_dev_idx];
    dev_inflight_dead = (flush_op != null) && (dev_inflight.seq >= flush_op.seq);
    dev_done_at = cyc + rnd(2, 8);
    dev_exc_next = chance(15) ? GRF_EXC_ACCESS : GRF_EXC_NONE;
    dev_req_id = -1;
    n_dev++;
  end

  // load issue
  for (int p = 0; p < 2; p++) begin
    Op l = issue_now[p];
    if (l == null) continue;
    if ((flush_op != null) && (l.seq >= flush_op.seq)) continue;
    l.issued = 1;
    l.issue_cycle = cyc;
    check_late_issue(l);
    // The entry takes the issue a cycle after the port
    if (l.mis) begin
      l.st = L_PERF;
      l.perf_cycle = cyc + 1;
      l.exp_exc = GRF_EXC_MISALIGN;
      n_mis++;
    end else if (l.dev) l.st = L_DEV;
    else if (l.st != L_PIPE) begin
      l.st = L_READY;
      l.ready_from = cyc + 2;
    end
  end

  // forwarding of jobs in s1
  foreach (jobs[i]) if (jobs[i].s0 + 1 == cyc) compute_forwarding(jobs[i], cyc);

  // store address reported this cycle: order violations
  if (sq_st_issued_valid && (st_issued_prev != null)) begin
    Op s = st_issued_prev;
    foreach (rob_q[i]) begin
      Op l = rob_q[i];
      bit [7:0] overlap;
      bit stale = 0;
      int r = -1;
      bit live = 0;
      if ((l.kind != K_LOAD) || l.removed || (l.seq < s.seq) || !l.issued || l.dev || l.mis)
        continue;
      overlap = bytes_of(l.addr, l.size) & s.st_mask;
      if (((l.addr >> 3) != (s.st_addr >> 3)) || (overlap == 0)) continue;
      foreach (jobs[k])
      if ((jobs[k].ld == l) && (jobs[k].pass == l.pass)) begin
        live = 1;
        if ((jobs[k].s0 + 1 < cyc) && (jobs[k].out.kind == GRF_LDRES_DONE) && !jobs[k].partial) begin
          r = jobs[k].s0 + 3;
          for (int b = 0; b < 8; b++) if (overlap[b] && (jobs[k].src_seq[b] < s.seq)) stale = 1;
        end
      end
      if (l.data_perf && (l.exp_exc == GRF_EXC_NONE)) begin
        live = 1;
        r = cyc;
        for (int b = 0; b < 8; b++) if (overlap[b] && (l.src_seq[b] < s.seq)) stale = 1;
      end
      if (live) l.justified = 1;
      if (stale && l.cpl)
        fail($sformatf("order violation on load rob %0d, which has completed", l.rob));
      if (stale) begin
        require_squash(l, (r > cyc) ? r : cyc, "order violation");
        n_vio++;
      end
    end
  end
  st_issued_prev = st_issue_cur;

  // losses, evaluated next cycle after that cycle's completions
  if (dp_lost_valid) begin
    lost_pending = 1;
    lost_line_q  = dp_lost_line;
    lost_kind_q  = dp_lost_kind;
    lost_cycle_q = cyc;
  end
  m2_valid = m1_valid;
  m2_line = m1_line;
  m2_unique = m1_unique;
  vic_valid_m2 = vic_valid_m1 && chance(50);
  if (vic_valid_m2) begin
    vic_line_m2 = line_pool[rnd(0, line_count-1)];
    vic_line_m2[5:0] = vic_set_m1[5:0];
  end
  m1_valid = random_traffic && chance(p_snoop);
  if (d_m1_hold > 0) begin
    d_m1_hold--;
    m1_valid  = 1;
    m1_line   = d_m1_line;
    m1_unique = 0;
  end else if (m1_valid) begin
    Op l = null;
    if (chance(70))
      foreach (rob_q[i])
      if ((rob_q[i].kind == K_LOAD) && rob_q[i].data_perf && !rob_q[i].cpl && chance(40))
        l = rob_q[i];
    m1_line   = (l != null) ? line_of(l.addr) : line_pool[rnd(0, line_count-1)];
    m1_unique = chance(60);
  end
  vic_valid_m1 = random_traffic && chance(p_evict);
  vic_set_m1   = line_pool[rnd(0, line_count-1)][5:0];

  // retire: the LQ frees the entries of the previous cycle's retirement
  foreach (lq_retired[i]) begin
    Op o = lq_retired[i];
    if (lq[o.lq_idx] != o) fail("retire order differs from the queue");
    lq[o.lq_idx] = null;
    lq_head = (lq_head + 1) % N;
    lq_count--;
  end
  lq_retired.delete();
  while ((rob_q.size() > 0) && rob_q[0].retired) begin
    Op o = rob_q.pop_front();
    if (o.kind == K_LOAD) begin
      lq_retired.push_back(o);
      if (o.rr_seq > last_retired_rr_seq) last_retired_rr_seq = o.rr_seq;
    end else if (o.makes_wr) last_retired_wr_op = o;
  end
  if (core_retire_ld != 2'b00 && n_ld_retire == 0) fail("model retire mismatch");

  // SSN completion: stores in order after they left the SQ, fences at the front,
  // atomics when they reach the ROB head
  if (ssn_q.size() > 0) begin
    Op  s = ssn_q[0];
    bit left = (s.leave_cycle >= 0) && (s.leave_cycle < cyc);
    bit at_head = (rob_q.size() > 0) && (rob_q[0] == s);
    if ((s.kind == K_STORE) && left && !hold_writes && chance(p_write)) s.done_cycle = cyc;
    else if ((s.kind == K_FENCE) && !(fence_o(s) && (hold_device || chance(p_dev_hold))))
      s.done_cycle = cyc;
    else if (is_atomic(s.kind) && at_head && s.has_addr && !hold_writes && chance(30)) begin
      s.done_cycle = cyc;
      s.rob_cpl_cycle = cyc + 1;
      s.leave_cycle = cyc + 1;
      atom_leave_q.push_back(s.sq_idx);
    end
  end

  // flush
  if (flush_op != null) begin
    Op  first_st = null;
    int removed_loads = 0;
    foreach (rob_q[i])
    if (rob_q[i].seq >= flush_op.seq) begin
      Op o = rob_q[i];
      o.removed = 1;
      if (o.kind == K_LOAD) begin
        lq[o.lq_idx] = null;
        removed_loads++;
      end else if (first_st == null) first_st = o;
    end
    for (int i = rob_q.size() - 1; i >= 0; i--) if (rob_q[i].removed) rob_q.delete(i);
    for (int i = ssn_q.size() - 1; i >= 0; i--) if (ssn_q[i].removed) ssn_q.delete(i);
    lq_count -= removed_loads;
    lq_tail = (lq_head + lq_count) % N;
    if (first_st != null) begin
      ssn_next = first_st.ssn;
      sq_alloc_next = first_st.sq_idx;
    end
    rob_next = flush_op.rob;
    seq_next = flush_op.seq;
    if ((squash_x != null) && squash_x.removed) squash_x = null;
    if ((last_wr_op != null) && last_wr_op.removed) begin
      last_wr_op = last_retired_wr_op;
      foreach (rob_q[i]) if (rob_q[i].makes_wr) last_wr_op = rob_q[i];
    end
    if ((last_rr_op != null) && last_rr_op.removed) begin
      last_rr_op = null;
      foreach (rob_q[i]) if (rob_q[i].makes_rr) last_rr_op = rob_q[i];
    end
    if (dev_inflight != null && dev_inflight.removed) dev_inflight_dead = 1;
  end

  // allocation
  foreach (alloc_now[i]) begin
    Op o = alloc_now[i];
    rob_q.push_back(o);
    if (o.kind == K_LOAD) begin
      o.lq_idx = lq_tail;
      lq[lq_tail] = o;
      lq_tail = (lq_tail + 1) % N;
      lq_count++;
      o.ptr = (ssn_next - 1) & 255;
      foreach (alloc_now[k])
      if ((alloc_now[k].kind != K_LOAD) && (alloc_now[k].seq < o.seq))
        o.ptr = alloc_now[k].ssn & 255;
      o.wr_seq = (last_wr_op != null) ? last_wr_op.wr_upto : -1;
      o.rr_seq = (last_rr_op != null) ? last_rr_op.seq - 1 : -1;
    end else begin
      o.ssn = ssn_next & 255;
      ssn_next = (ssn_next + 1) & 255;
      sq_alloc_next = (sq_alloc_next + 1) % SQ_N;
      sq_resident++;
      ssn_q.push_back(o);
      // barriers as the spec gives them: FENCE W,R orders every older store,
      // and FENCE O,R the fence itself, which completes once the device has
      // the older device stores; in TSO an atomic orders the stores older
      // than it, with aq in RVWMO the atomic itself
      if ((o.kind == K_FENCE) && !o.ftso && (o.pred[GRF_FENCE_W] || o.pred[GRF_FENCE_O]) &&
          o.succ[GRF_FENCE_R]) begin
        o.makes_wr = 1;
        o.wr_upto  = o.pred[GRF_FENCE_O] ? o.seq : o.seq - 1;
        last_wr_op = o;
      end
      if (is_atomic(o.kind) && ((mode != GRF_MODE_RVWMO) || mode_pending)) begin
        o.makes_wr = 1;
        o.wr_upto  = o.seq - 1;
        last_wr_op = o;
      end else if (is_atomic(o.kind) && o.aq) begin
        o.makes_wr = 1;
        o.wr_upto  = o.seq;
        last_wr_op = o;
      end
      if ((o.kind == K_FENCE) && (mode == GRF_MODE_RVWMO) && (o.ftso || (o.pred[GRF_FENCE_R] && o.succ[GRF_FENCE_R]))) begin
        o.makes_rr = 1;
        last_rr_op = o;
      end
    end
  end
  rob_next = (rob_next + alloc_now.size()) % 256;
  seq_next = seq_next + alloc_now.size();

  // pop complete SSNs
  while ((ssn_q.size() > 0) && (ssn_q[0].done_cycle >= 0)) void'(ssn_q.pop_front());
  sq_resident = 0;
  foreach (ssn_q[i]) if (ssn_q[i].leave_cycle < 0) sq_resident++;

  legal_prev = legal_cur;
  rrb_grant_prev = rrb_grant_cur;
endtask

// An older load that issues to the line of a younger load already complete
// in RVWMO broke the same-line order.
task automatic check_late_issue(Op l);
  if (l.dev || l.mis) return;
  foreach (rob_q[i]) begin
    Op y = rob_q[i];
    if ((y.kind != K_LOAD) || (y.seq <= l.seq) || y.removed || !y.cpl || !y.cpl_rvwmo || y.rrb_cpl)
      continue;
    if ((y.exp_exc == GRF_EXC_NONE) && y.issued && (line_of(y.addr) == line_of(l.addr)))
      fail($sformatf(
           "load rob %0d completed before older load rob %0d to its line issued", y.rob, l.rob));
  end
endtask

// ----------------------------------------------------------------------------
// One cycle
// ----------------------------------------------------------------------------

int   idle_cycles;
int   reset_left;
event cycle_done;

// The model runs from this one process; test sequences wait for its event.
always @(negedge clk) begin
  if (reset_left > 0) begin
    reset_left--;
    if (reset_left == 0) rst_n = 1;
    else begin
      rst_n = 0;
      model_reset();
      drive_idle();
    end
  end
  if (rst_n) step_body();
  ->cycle_done;
end

task automatic step();
  @(cycle_done);
endtask

task automatic step_body();
  int count_before = n_cpl;
  cyc++;
  sample_outputs();
  drive_inputs();
  compute_legal();
  #1;
  sample_comb();
  apply_effects();
  if ((n_cpl != count_before) || (rob_q.size() == 0) || (core_retire_ld != 0)) idle_cycles = 0;
  else idle_cycles++;
  if (idle_cycles > WATCHDOG) begin
    fail($sformatf("no progress for %0d cycles with %0d ops in flight", WATCHDOG, rob_q.size()));
    dump_ops();
    $fatal(1, "watchdog");
  end
endtask

task automatic steps(int n);
  repeat (n) step();
endtask

// the cycle that releases reset is the first one with traffic
task automatic do_reset(int cycles);
  reset_left = cycles + 1;
  while (reset_left > 0) step();
endtask

task automatic dump_ops();
  foreach (rob_q[i]) begin
    Op o = rob_q[i];
    if (o.kind == K_LOAD)
      $display(
          "  load rob %0d seq %0d idx %0d state %s wait %s/%0d perf %0d cpl %0d req %0d",
          o.rob,
          o.seq,
          o.lq_idx,
          o.st.name(),
          o.wkind.name(),
          o.wtag,
          o.perf_cycle,
          o.cpl,
          o.req_deadline
      );
    else
      $display(
          "  %s rob %0d seq %0d ssn %0d sq %0d addr %0d cpl %0d retired %0d leave %0d done %0d",
          o.kind.name(),
          o.rob,
          o.seq,
          o.ssn,
          o.sq_idx,
          o.has_addr,
          o.rob_cpl_cycle,
          o.retired,
          o.leave_cycle,
          o.done_cycle
      );
  end
  foreach (ssn_q[i])
    if (ssn_q[i].retired)
      $display(
          "  retired %s ssn %0d sq %0d leave %0d done %0d",
          ssn_q[i].kind.name(),
          ssn_q[i].ssn,
          ssn_q[i].sq_idx,
          ssn_q[i].leave_cycle,
          ssn_q[i].done_cycle
      );
  $display("  squash_x %0d flush_at %0d", (squash_x != null) ? squash_x.seq : -1, flush_at);
endtask

// run until every op retired and every store written
task automatic drain(int limit);
  bit saved = random_traffic;
  int start = cyc;
  random_traffic = 0;
  allocating = 0;
  while (((rob_q.size() > 0) || (ssn_q.size() > 0)) && (cyc - start < limit)) step();
  if ((rob_q.size() > 0) || (ssn_q.size() > 0)) begin
    fail($sformatf("drain left %0d ops and %0d SSNs", rob_q.size(), ssn_q.size()));
    dump_ops();
  end
  steps(4);
  random_traffic = saved;
  allocating = 1;
endtask
