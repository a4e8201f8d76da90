// ============================================================================
// tb_grf_l2_chk_ref.svh : reference decisions and the cycle step
// ============================================================================

// ----------------------------------------------------------------------------
// Operations in the pipe
// ----------------------------------------------------------------------------

typedef struct {
  int kind;
  int line;
  int id;
  int way;
  int grant;
  bit is_unique;
  bit store;
  int entry;
  int resp;
  bit ans;
  bit released;
} op_t;

// Busy answers the neighbours registered for the op in t1
typedef struct {
  bit coh_busy;
  bit victim;
  bit recall_out;
  bit wbq_hit;
  bit wbq_queued;
  bit unacked;
  bit wbpend;
  logic [WAYS-1:0] reserved;
  logic [WAYS-1:0] forward_ways;
  logic [WAYS-1:0] pins;
} snap_t;

// What one decided op did to a line and a set, for the ops behind it
typedef struct {
  bit valid;
  int line;
  bit snoop;
  bit victim;
  bit recall;
  bit wbq;
  bit unacked;
  bit reserve;
  int reserve_set;
  int reserve_way;
  bit forward;
  int forward_set;
  int forward_way;
  bit grant;
  int grant_set;
  int grant_way;
} made_t;

op_t op_t1;
op_t op_t2;
snap_t snap_t2;
made_t made1;
made_t made2;
bit room_rsp;
bit room_snpq;
bit room_ans;
bit room_wbb;
bit grant_enabled;

// Outcome log for the directed tests
int log_grant_cycle;
int log_grant;
int log_cause;
int log_snoop_cycle;
int log_snoop_out;
int log_snoop_resp;
int log_done_cycle;
int log_done_resp;

// Decisions by kind and outcome, printed at the end
int stats[string];

task automatic count(input string name);
  if (stats.exists(name)) stats[name]++;
  else stats[name] = 1;
endtask

// Offers in place at the ports
int offer_rd;
int offer_wb;
int offer_fill;
int offer_vic;
int offer_snp_slot;
int offer_snp_entry;

task automatic pipe_reset();
  op_t none;
  made_t nothing;
  none.kind = OP_NONE;
  nothing.valid = 0;
  nothing.reserve = 0;
  nothing.forward = 0;
  nothing.grant = 0;
  op_t1 = none;
  op_t2 = none;
  made1 = nothing;
  made2 = nothing;
  offer_rd = -1;
  offer_wb = -1;
  offer_fill = -1;
  offer_vic = -1;
  offer_snp_slot = -1;
  offer_snp_entry = -1;
  free_port_valid = 0;
  req_port_valid = 0;
  room_rsp = 1;
  room_snpq = 1;
  room_ans = 1;
  room_wbb = 1;
endtask

// ----------------------------------------------------------------------------
// PLRU and pins
// ----------------------------------------------------------------------------

// Rank of a way in PLRU order: at each node on its path, a way in the half
// that the node bit points at comes first.
function automatic int plru_rank(input logic [GRF_L2_PLRU_W-1:0] bits, input int way);
  int node = 0;
  int rank = 0;
  for (int level = 0; level < WAY_W; level++) begin
    int half = (way >> (WAY_W - 1 - level)) & 1;
    rank = rank * 2 + ((half != int'(bits[node])) ? 1 : 0);
    node = 2 * node + 1 + half;
  end
  return rank;
endfunction

// First way of MASK in PLRU order, or -1
function automatic int plru_first(input logic [GRF_L2_PLRU_W-1:0] bits, input logic [WAYS-1:0] mask);
  int best = -1;
  for (int way = 0; way < WAYS; way++) begin
    if (mask[way] && (best < 0 || plru_rank(bits, way) < plru_rank(bits, best))) best = way;
  end
  return best;
endfunction

function automatic logic [GRF_L2_PLRU_W-1:0] plru_use(input logic [GRF_L2_PLRU_W-1:0] bits, input int way);
  logic [GRF_L2_PLRU_W-1:0] result = bits;
  int node = 0;
  for (int level = 0; level < WAY_W; level++) begin
    int half = (way >> (WAY_W - 1 - level)) & 1;
    result[node] = (half == 0);
    node = 2 * node + 1 + half;
  end
  return result;
endfunction

function automatic logic [WAYS-1:0] pinned_ways(input int set);
  logic [WAYS-1:0] ways = '0;
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (mir_valid[entry] && set_of(mir_line[entry]) == set) ways[mir_way[entry]] = 1'b1;
    if (pin_valid[entry] && pin_set[entry] == set) ways[pin_way[entry]] = 1'b1;
  end
  return ways;
endfunction

function automatic int mirror_match(input int line);
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (mir_valid[entry] && mir_line[entry] == line) return entry;
  end
  return -1;
endfunction

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------

task automatic expect_bit(input string name, input logic seen, input bit expected);
  checks++;
  if (seen !== expected) fail($sformatf("%s: seen %0b, expected %0b", name, seen, expected));
endtask

task automatic expect_int(input string name, input int seen, input int expected);
  checks++;
  if (seen != expected) fail($sformatf("%s: seen %0d, expected %0d", name, seen, expected));
endtask

// Data access of the op
task automatic expect_access(input string what, input bit acc, input int way, input bit wr, input int wsrc,
                             input bit out, input bit out_src, input int dest, input int tag);
  expect_bit({what, " acc"}, l2p_t2_acc, acc);
  if (acc) expect_int({what, " acc way"}, int'(l2p_t2_acc_way), way);
  if (acc) expect_bit({what, " wr"}, l2p_t2_wr, wr);
  if ((acc && wr) || (out && out_src)) expect_int({what, " wsrc"}, int'(l2p_t2_wsrc), wsrc);
  expect_bit({what, " out"}, l2p_t2_out, out);
  if (out) begin
    expect_bit({what, " out src"}, l2p_t2_out_src, out_src);
    expect_int({what, " out dest"}, int'(l2p_t2_out_dest), dest);
    expect_int({what, " out tag"}, int'(l2p_t2_out_tag), tag);
  end
endtask

task automatic expect_quiet(input string what);
  expect_bit({what, " acc"}, l2p_t2_acc, 0);
  expect_bit({what, " out"}, l2p_t2_out, 0);
  expect_bit({what, " usnp"}, l2p_t2_usnp_valid, 0);
  expect_bit({what, " rsp"}, l2p_t2_rsp_valid, 0);
  expect_bit({what, " wbb claim"}, l2p_t2_wbb_claim, 0);
  expect_bit({what, " ans claim"}, l2p_t2_ans_claim, 0);
  expect_bit({what, " miss"}, l2p_t2_miss_valid, 0);
  expect_bit({what, " park"}, l2p_t2_park_valid, 0);
endtask

task automatic expect_usnp(input string what, input bit is_unique, input int line, input int kind, input int index);
  checks++;
  if (lsu_snoop_out(line)) fail($sformatf("%s: a snoop or recall of line %0d is already out at the LSU", what, line));
  expect_bit({what, " usnp"}, l2p_t2_usnp_valid, 1);
  expect_bit({what, " usnp is_unique"}, l2p_t2_usnp_unique, is_unique);
  checks++;
  if (l2p_t2_usnp_line !== line_addr(line)) fail({what, " usnp line"});
  expect_int({what, " usnp kind"}, int'(l2p_t2_usnp_kind), kind);
  expect_int({what, " usnp idx"}, int'(l2p_t2_usnp_idx), index);
endtask

// A snoop, marked snoop or recall of the line is at the LSU
function automatic bit lsu_snoop_out(input int line);
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (sn_line[slot] == line && sn_phase[slot] == SN_AT_LSU) return 1;
  end
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (pk_line[entry] == line && pk_phase[entry] == PK_AT_LSU) return 1;
  end
  for (int miss = 0; miss < TXNS; miss++) begin
    if (ms_victim[miss] == line && ms_phase[miss] == MS_RECALL_OUT) return 1;
  end
  return 0;
endfunction

// ----------------------------------------------------------------------------
// Reference decision of the op in t2
// ----------------------------------------------------------------------------

task automatic ref_t2(input op_t op, input snap_t snap);
  int set;
  int way;
  bit hit;
  int state;
  int inc;
  bit dirty;
  bit made_snoop;
  bit made_victim;
  bit made_recall;
  bit made_wbq;
  bit made_unacked;
  logic [WAYS-1:0] reserved;
  logic [WAYS-1:0] busy_ways;
  logic [WAYS-1:0] pins;
  made_t made;
  string what;

  set   = set_of(op.line);
  way   = ref_way(op.line);
  hit   = way >= 0;
  state = hit ? ref_state[set][way] : GRF_MESI_I;
  inc   = hit ? ref_inc[set][way] : GRF_L2_INC_I;
  dirty = hit && state == GRF_MESI_M;
  // Pins are matched in t1; the grant of the op one ahead is added in t2
  pins  = snap.pins;
  if (made1.grant && made1.grant_set == set) pins[made1.grant_way] = 1'b1;

  // What the two ops ahead did to this line, which the registered answers of
  // the neighbours do not show yet
  made_snoop = 0;
  made_victim = 0;
  made_recall = 0;
  made_wbq = 0;
  made_unacked = 0;
  reserved = snap.reserved;
  busy_ways = snap.forward_ways;
  if (made1.valid && made1.line == op.line) begin
    made_snoop |= made1.snoop;
    made_victim |= made1.victim;
    made_recall |= made1.recall;
    made_wbq |= made1.wbq;
    made_unacked |= made1.unacked;
  end
  if (made2.valid && made2.line == op.line) begin
    made_snoop |= made2.snoop;
    made_victim |= made2.victim;
    made_recall |= made2.recall;
    made_wbq |= made2.wbq;
    made_unacked |= made2.unacked;
  end
  if (made1.reserve && made1.reserve_set == set) reserved[made1.reserve_way] = 1'b1;
  if (made1.forward && made1.forward_set == set) busy_ways[made1.forward_way] = 1'b1;

  made.valid = 0;
  made.line = op.line;
  made.snoop = 0;
  made.victim = 0;
  made.recall = 0;
  made.wbq = 0;
  made.unacked = 0;
  made.reserve = 0;
  made.forward = 0;
  made.grant = 0;

  checks++;
  if (l2p_t2_line !== line_addr(op.line)) fail($sformatf("t2 line of op kind %0d", op.kind));

  case (op.kind)

    // ------------------------------------------------------------------------
    OP_FILL: begin
      bit held;
      what = $sformatf("fill %0d", op.id);
      held = snap.coh_busy || made_snoop || !room_rsp;
      expect_bit({what, " done"}, l2p_t2_fill_done, !held);
      count(held ? "fill held" : "fill");
      if (held) begin
        expect_quiet(what);
        ms_phase[op.id] = MS_FILL;
      end else begin
        expect_int({what, " idx"}, int'(l2p_t2_fill_idx), op.id);
        expect_bit({what, " rsp"}, l2p_t2_rsp_valid, 1);
        expect_int({what, " rsp txn"}, int'(l2p_t2_rsp_txn), op.id);
        expect_int({what, " rsp grant"}, int'(l2p_t2_rsp_grant),
                   (op.grant == GRF_GRANT_S) ? GRF_GRANT_S : GRF_GRANT_E);
        expect_access(what, 1, op.way, 1, GRF_L2_WSRC_FILL, 1, 1, GRF_L2_DEST_UP, op.id);
        ref_line[set][op.way]  = op.line;
        ref_state[set][op.way] = op.grant;
        ref_inc[set][op.way]   = (op.grant == GRF_GRANT_S) ? GRF_L2_INC_S : GRF_L2_INC_EM;
        ref_plru[set]          = plru_use(ref_plru[set], op.way);
        ms_phase[op.id]        = MS_IDLE;
        claim_rsp();
        rd_phase[op.id]        = RD_ACK;
        rd_timer[op.id]        = rand_range(2, 12);
        l1_state[op.line]      = (op.grant == GRF_GRANT_S) ? GRF_MESI_S : GRF_MESI_E;
        made.valid             = 1;
        made.unacked           = 1;
      end
    end

    // ------------------------------------------------------------------------
    OP_WB: begin
      what = $sformatf("write-back %0d", op.id);
      expect_bit({what, " done"}, l2p_t2_wb_done, 1);
      expect_int({what, " txn"}, int'(l2p_t2_wb_txn), op.id + TXNS);
      count("write-back");
      if (hit) begin
        expect_access(what, 1, way, 1, GRF_L2_WSRC_WB, 0, 0, 0, 0);
        ref_state[set][way] = GRF_MESI_M;
        ref_inc[set][way]   = GRF_L2_INC_I;
      end else begin
        fail($sformatf("%s missed in the reference L2", what));
      end
      wb_phase[op.id] = WB_IDLE;
    end

    // ------------------------------------------------------------------------
    OP_READ: begin
      bit busy;
      bit serve;
      bit upgrade;
      bit held;
      int grant;
      what = $sformatf("read %0d", op.id);
      busy    = snap.coh_busy || snap.victim || snap.wbq_hit || made_snoop || made_victim || made_recall ||
                made_wbq;
      serve   = hit && (!op.is_unique || state == GRF_MESI_E || state == GRF_MESI_M);
      upgrade = hit && op.is_unique && state == GRF_MESI_S;
      grant   = (!op.is_unique && state == GRF_MESI_S) ? GRF_GRANT_S : GRF_GRANT_E;
      held    = 0;
      expect_int({what, " txn"}, int'(l2p_t2_rd_txn), op.id);
      if (busy) begin
        held = 1;
      end else if (serve) begin
        held = !room_rsp;
        if (!held) begin
          expect_bit({what, " rsp"}, l2p_t2_rsp_valid, 1);
          expect_int({what, " rsp txn"}, int'(l2p_t2_rsp_txn), op.id);
          expect_int({what, " rsp grant"}, int'(l2p_t2_rsp_grant), grant);
          expect_bit({what, " miss"}, l2p_t2_miss_valid, 0);
          expect_access(what, 1, way, 0, 0, 1, 0, GRF_L2_DEST_UP, op.id);
          ref_inc[set][way] = (grant == GRF_GRANT_S) ? GRF_L2_INC_S : GRF_L2_INC_EM;
          ref_plru[set] = plru_use(ref_plru[set], way);
          claim_rsp();
          rd_phase[op.id] = RD_ACK;
          rd_timer[op.id] = rand_range(2, 12);
          l1_state[op.line] = (grant == GRF_GRANT_S) ? GRF_MESI_S : GRF_MESI_E;
          made.valid = 1;
          made.unacked = 1;
        end
      end else begin
        int victim;
        int victim_kind;
        logic [WAYS-1:0] candidates;
        logic [WAYS-1:0] invalid;
        victim_kind = GRF_L2_VIC_NONE;
        if (upgrade) begin
          victim = way;
        end else begin
          candidates = ~pins & ~reserved & ~busy_ways;
          invalid = '0;
          for (int candidate = 0; candidate < WAYS; candidate++) begin
            invalid[candidate] = candidates[candidate] && ref_state[set][candidate] == GRF_MESI_I;
          end
          victim = (invalid != '0) ? plru_first(ref_plru[set], invalid) : plru_first(ref_plru[set], candidates);
          if (victim < 0) begin
            held = 1;
          end else if (ref_state[set][victim] != GRF_MESI_I) begin
            if (ref_inc[set][victim] == GRF_L2_INC_I) begin
              held = ref_state[set][victim] == GRF_MESI_M && !room_wbb;
              victim_kind = GRF_L2_VIC_GONE;
            end else begin
              victim_kind = GRF_L2_VIC_RECALL;
            end
          end
        end
        if (!held) begin
          expect_bit({what, " rsp"}, l2p_t2_rsp_valid, 0);
          expect_bit({what, " miss"}, l2p_t2_miss_valid, 1);
          expect_int({what, " miss idx"}, int'(l2p_t2_miss_idx), op.id);
          expect_bit({what, " miss is_unique"}, l2p_t2_miss_unique, op.is_unique);
          expect_int({what, " miss way"}, int'(l2p_t2_miss_way), victim);
          expect_int({what, " miss victim"}, int'(l2p_t2_miss_vic), victim_kind);
          checks++;
          if (victim_kind == GRF_L2_VIC_RECALL && l2p_t2_miss_vic_line !== line_addr(ref_line[set][victim]))
            fail({what, " victim line"});
          ms_phase[op.id]   = MS_HOME;
          ms_line[op.id]    = op.line;
          ms_way[op.id]     = victim;
          ms_unique[op.id]  = op.is_unique;
          ms_upgrade[op.id] = upgrade;
          ms_victim[op.id]  = -1;
          ms_timer[op.id]   = rand_range(3, 30);
          ms_grant[op.id]   = home_grant_e ? GRF_GRANT_E :
                              op.is_unique ? (chance(50) ? GRF_GRANT_M : GRF_GRANT_E) :
                              (chance(50) ? GRF_GRANT_S : GRF_GRANT_E);
          rd_phase[op.id]   = RD_MISS;
          made.valid        = 1;
          made.reserve      = 1;
          made.reserve_set  = set;
          made.reserve_way  = victim;
          if (victim_kind == GRF_L2_VIC_GONE) begin
            bit victim_dirty = ref_state[set][victim] == GRF_MESI_M;
            expect_bit({what, " wbb claim"}, l2p_t2_wbb_claim, victim_dirty);
            if (victim_dirty) begin
              expect_access(what, 1, victim, 0, 0, 1, 0, GRF_L2_DEST_WBB, op.id);
              claim_wbb(ref_line[set][victim]);
              made.line = ref_line[set][victim];
              made.wbq  = 1;
            end else begin
              expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
            end
            ref_state[set][victim] = GRF_MESI_I;
            ref_inc[set][victim]   = GRF_L2_INC_I;
          end else begin
            expect_bit({what, " wbb claim"}, l2p_t2_wbb_claim, 0);
            expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
            if (victim_kind == GRF_L2_VIC_RECALL) begin
              ms_phase[op.id]  = MS_RECALL;
              ms_victim[op.id] = ref_line[set][victim];
              made.line        = ref_line[set][victim];
              made.victim      = 1;
            end
          end
        end
      end
      expect_bit({what, " held"}, l2p_t2_rd_held, held);
      count(held ? "read held" : serve ? "read hit" : upgrade ? "read upgrade" : "read miss");
      if (!held && !serve && !upgrade && l2p_t2_miss_vic == GRF_L2_VIC_RECALL) count("read miss, victim recalled");
      if (!held && !serve && !upgrade && l2p_t2_miss_vic == GRF_L2_VIC_GONE) count("read miss, victim gone");
      expect_bit({what, " done"}, l2p_t2_rd_done, !held);
      if (held) begin
        expect_quiet(what);
        rd_phase[op.id] = RD_WAIT;
        rd_timer[op.id] = rand_range(0, 3);
      end
    end

    // ------------------------------------------------------------------------
    OP_ENTRY: begin
      int cause;
      what = $sformatf("entry %0d", op.id);
      if (!grant_enabled) begin
        cause = GRF_L2_REFUSE_DISABLED;
      end else if (!hit || inc == GRF_L2_INC_I || (op.store && inc != GRF_L2_INC_EM)) begin
        cause = GRF_L2_REFUSE_RECORD;
      end else if (snap.coh_busy || snap.victim || snap.recall_out || made_snoop || made_victim ||
                   made_recall || made_wbq) begin
        cause = GRF_L2_REFUSE_BUSY;
      end else if (snap.unacked || made_unacked) begin
        cause = GRF_L2_REFUSE_COMPACK;
      end else if ($countones(pins) >= GRF_L2_MAX_PINNED && !pins[way]) begin
        cause = GRF_L2_REFUSE_PINS;
      end else begin
        cause = GRF_L2_REFUSE_NONE;
      end
      expect_bit({what, " decided"}, l2p_t2_grant_valid, 1);
      count($sformatf("entry cause %0d", cause));
      expect_bit({what, " grant"}, l2p_t2_grant, cause == GRF_L2_REFUSE_NONE);
      expect_int({what, " cause"}, int'(l2p_t2_refuse_cause), cause);
      expect_int({what, " idx"}, int'(l2p_t2_grant_idx), op.id);
      expect_bit({what, " store"}, l2p_t2_grant_store, op.store);
      expect_quiet(what);
      if (cause == GRF_L2_REFUSE_NONE) begin
        expect_int({what, " way"}, int'(l2p_t2_grant_way), way);
        mir_valid[op.id]  = 1;
        mir_line[op.id]   = op.line;
        mir_way[op.id]    = way;
        mir_store[op.id]  = op.store;
        made.grant        = 1;
        made.grant_set    = set;
        made.grant_way    = way;
      end
      er_expect       = (cause == GRF_L2_REFUSE_NONE) ? 1 : 0;
      er_answer_cycle = cycle + 1;
      log_grant_cycle = cycle;
      log_grant       = er_expect;
      log_cause       = cause;
    end

    // ------------------------------------------------------------------------
    OP_SNOOP: begin
      bit busy;
      bit lsu_hold;
      bit held;
      int match;
      bit mark;
      int outcome;
      int answer;
      what = $sformatf("snoop %0d", op.id);
      busy = snap.coh_busy || snap.recall_out || (snap.victim && hit && inc != GRF_L2_INC_I) || made_snoop ||
             made_victim || made_recall || made_wbq;
      lsu_hold = snap.unacked || made_unacked || !room_snpq;
      match = mirror_match(op.line);
      mark = hit && match >= 0 && (op.is_unique || mir_store[match]);
      held = 0;
      outcome = GRF_L2_SNPOUT_HELD;
      answer = GRF_SNPRESP_I;
      expect_bit({what, " valid"}, l2p_t2_snp_valid, 1);
      expect_bit({what, " done"}, l2p_t2_snp_done, 0);
      expect_int({what, " slot"}, int'(l2p_t2_snp_slot), op.id);
      if (busy) begin
        held = 1;
      end else if (!hit) begin
        if (snap.wbq_hit && snap.wbq_queued) begin
          held = !room_ans;
          answer = GRF_SNPRESP_I_D;
        end else if (snap.wbq_hit) begin
          answer = GRF_SNPRESP_I_WB;
        end
        if (!held) begin
          outcome = GRF_L2_SNPOUT_ANSWER;
          expect_int({what, " resp"}, int'(l2p_t2_snp_resp), answer);
          expect_bit({what, " cancel"}, l2p_t2_wbq_cancel, answer == GRF_SNPRESP_I_D);
          expect_bit({what, " ans claim"}, l2p_t2_ans_claim, answer == GRF_SNPRESP_I_D);
          if (answer == GRF_SNPRESP_I_D) begin
            expect_int({what, " adsrc"}, int'(l2p_t2_snp_adsrc), GRF_L2_ADSRC_ANS);
            expect_access(what, 0, 0, 0, GRF_L2_WSRC_WBB, 1, 1, GRF_L2_DEST_ANS, op.id);
            claim_ans();
            for (int entry = 0; entry < WBB; entry++) begin
              if (wq_line[entry] == op.line && wq_phase[entry] == WQ_QUEUED) begin
                wq_phase[entry] = WQ_IDLE;
                wq_line[entry]  = -1;
              end
            end
          end else begin
            expect_int({what, " adsrc"}, int'(l2p_t2_snp_adsrc), GRF_L2_ADSRC_NONE);
            expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
          end
        end
      end else if (mark) begin
        held = lsu_hold || park_pending[match];
        if (!held) begin
          outcome = GRF_L2_SNPOUT_PARK;
          expect_int({what, " entry"}, int'(l2p_t2_snp_entry), match);
          expect_bit({what, " dirty"}, l2p_t2_snp_dirty, dirty);
          expect_usnp(what, op.is_unique, op.line, GRF_L2_USNP_MARKED, match);
          expect_bit({what, " park"}, l2p_t2_park_valid, 1);
          expect_int({what, " park idx"}, int'(l2p_t2_park_idx), match);
          if (dirty) expect_access(what, 1, way, 0, 0, 1, 0, GRF_L2_DEST_PARK, match);
          else expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
          claim_snpq();
          park_pending[match] = 1;
          pin_valid[match] = 1;
          pin_set[match] = set;
          pin_way[match] = mir_way[match];
          pk_phase[match] = PK_AT_LSU;
          pk_line[match] = op.line;
          pk_unique[match] = op.is_unique;
          pk_parked[match] = -1;
          pk_timer[match] = 1;
          sn_phase[op.id] = SN_LEAVING;
          sn_timer[op.id] = 1;
          made.valid = 1;
          made.snoop = 1;
        end
      end else if (inc == GRF_L2_INC_I) begin
        held = dirty && !room_ans;
        if (!held) begin
          outcome = GRF_L2_SNPOUT_ANSWER;
          if (op.is_unique) answer = dirty ? GRF_SNPRESP_I_D : GRF_SNPRESP_I;
          else answer = dirty ? GRF_SNPRESP_S_D : GRF_SNPRESP_S;
          expect_int({what, " resp"}, int'(l2p_t2_snp_resp), answer);
          expect_bit({what, " ans claim"}, l2p_t2_ans_claim, dirty);
          expect_int({what, " adsrc"}, int'(l2p_t2_snp_adsrc), dirty ? GRF_L2_ADSRC_ANS : GRF_L2_ADSRC_NONE);
          if (dirty) begin
            expect_access(what, 1, way, 0, 0, 1, 0, GRF_L2_DEST_ANS, op.id);
            claim_ans();
          end else begin
            expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
          end
          ref_state[set][way] = op.is_unique ? GRF_MESI_I : GRF_MESI_S;
        end
      end else begin
        held = lsu_hold;
        if (!held) begin
          outcome = GRF_L2_SNPOUT_FORWARD;
          expect_usnp(what, op.is_unique, op.line, GRF_L2_USNP_HOME, op.id);
          expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
          claim_snpq();
          sn_phase[op.id] = SN_AT_LSU;
          sn_timer[op.id] = rand_range(2, 12);
          sn_way[op.id] = way;
          made.valid = 1;
          made.snoop = 1;
          made.forward = 1;
          made.forward_set = set;
          made.forward_way = way;
        end
      end
      expect_int({what, " out"}, int'(l2p_t2_snp_out), outcome);
      count($sformatf("snoop outcome %0d", outcome));
      if (outcome != GRF_L2_SNPOUT_PARK) expect_bit({what, " park"}, l2p_t2_park_valid, 0);
      if (held) begin
        expect_quiet(what);
        sn_phase[op.id] = SN_FIRST;
      end else if (outcome == GRF_L2_SNPOUT_ANSWER) begin
        sn_phase[op.id] = SN_LEAVING;
        sn_timer[op.id] = rand_range(1, 3);
      end
      log_snoop_cycle = cycle;
      log_snoop_out   = outcome;
      log_snoop_resp  = answer;
    end

    // ------------------------------------------------------------------------
    OP_SNPDONE: begin
      bit marked;
      bit lsu_has_data;
      bit l2_answers;
      bit use_l2_data;
      bit held;
      int new_state;
      int new_inc;
      int answer;
      marked = op.entry >= 0;
      what = marked ? $sformatf("marked completion %0d", op.entry) : $sformatf("completion %0d", op.id);
      lsu_has_data = has_data(op.resp);
      l2_answers = !marked || !op.released;
      use_l2_data = l2_answers && !lsu_has_data && dirty;
      held = snap.wbpend || (use_l2_data && !room_ans);
      new_state = GRF_MESI_I;
      new_inc = GRF_L2_INC_I;
      if (op.is_unique) begin
        answer = (lsu_has_data || dirty) ? GRF_SNPRESP_I_D : GRF_SNPRESP_I;
      end else if (op.resp == GRF_SNPRESP_I_D) begin
        answer = GRF_SNPRESP_I_D;
      end else if (op.resp == GRF_SNPRESP_S_D) begin
        answer = GRF_SNPRESP_S_D;
        new_state = GRF_MESI_S;
        new_inc = GRF_L2_INC_S;
      end else begin
        answer = dirty ? GRF_SNPRESP_S_D : GRF_SNPRESP_S;
        new_state = GRF_MESI_S;
        new_inc = (op.resp == GRF_SNPRESP_S) ? GRF_L2_INC_S : GRF_L2_INC_I;
      end
      expect_bit({what, " valid"}, l2p_t2_snp_valid, 1);
      expect_bit({what, " done"}, l2p_t2_snp_done, 1);
      expect_bit({what, " marked"}, l2p_t2_snp_marked, marked);
      expect_int({what, " out"}, int'(l2p_t2_snp_out), held ? GRF_L2_SNPOUT_HELD : GRF_L2_SNPOUT_ANSWER);
      expect_bit({what, " parkdone"}, l2p_t2_parkdone_valid, marked && !held);
      if (marked) expect_int({what, " entry"}, int'(l2p_t2_snp_entry), op.entry);
      count($sformatf("%s completion%s, lsu answer %0d", marked ? (op.released ? "released" : "at-once") : "plain",
                      held ? " held" : "", op.resp));
      expect_bit({what, " release"}, l2p_t2_ans_release, op.ans && !held);
      if (held) begin
        expect_quiet(what);
        if (marked) pk_phase[op.entry] = PK_DONE;
        else sn_phase[op.id] = SN_DONE;
      end else begin
        if (l2_answers) expect_int({what, " resp"}, int'(l2p_t2_snp_resp), answer);
        log_done_cycle = cycle;
        log_done_resp  = l2_answers ? answer : -1;
        if (l2_answers && lsu_has_data) begin
          expect_int({what, " adsrc"}, int'(l2p_t2_snp_adsrc), GRF_L2_ADSRC_UPANS);
        end else if (use_l2_data) begin
          expect_int({what, " adsrc"}, int'(l2p_t2_snp_adsrc), GRF_L2_ADSRC_ANS);
        end else if (l2_answers) begin
          expect_int({what, " adsrc"}, int'(l2p_t2_snp_adsrc), GRF_L2_ADSRC_NONE);
        end
        expect_bit({what, " ans claim"}, l2p_t2_ans_claim, use_l2_data);
        if (use_l2_data) begin
          expect_access(what, 1, way, 0, 0, 1, 0, GRF_L2_DEST_ANS, marked ? op.entry : op.id);
          claim_ans();
        end else if (!op.is_unique && op.resp == GRF_SNPRESP_S_D && hit) begin
          expect_access(what, 1, way, 1, GRF_L2_WSRC_ANS, 0, 0, 0, 0);
        end else begin
          expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
        end
        if (hit) begin
          ref_state[set][way] = new_state;
          ref_inc[set][way]   = new_inc;
        end
        if (marked) begin
          expect_int({what, " parkdone idx"}, int'(l2p_t2_parkdone_idx), op.entry);
          pk_phase[op.entry] = PK_IDLE;
          pk_line[op.entry] = -1;
          park_pending[op.entry] = 0;
          pin_valid[op.entry] = 0;
        end else begin
          sn_phase[op.id] = SN_LEAVING;
          sn_timer[op.id] = rand_range(1, 3);
        end
      end
    end

    // ------------------------------------------------------------------------
    OP_RECALL, OP_EVICT: begin
      bit here;
      bit held;
      int outcome;
      bit to_wbb;
      what = $sformatf("%s %0d", (op.kind == OP_RECALL) ? "recall" : "evict", op.id);
      here = hit && way == op.way;
      held = 0;
      to_wbb = 0;
      outcome = GRF_L2_VIC_GONE;
      expect_bit({what, " valid"}, l2p_t2_vic_valid, 1);
      expect_int({what, " idx"}, int'(l2p_t2_vic_idx), op.id);
      if (op.kind == OP_RECALL && (snap.coh_busy || made_snoop || snap.unacked || made_unacked)) begin
        held = 1;
      end else if (op.kind == OP_RECALL && here && inc != GRF_L2_INC_I) begin
        held = !room_snpq;
        outcome = GRF_L2_VIC_SENT;
        if (!held) begin
          expect_usnp(what, 1, op.line, GRF_L2_USNP_RECALL, op.id);
          expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
          claim_snpq();
          ms_phase[op.id] = MS_RECALL_OUT;
          ms_timer[op.id] = rand_range(2, 12);
          made.valid = 1;
          made.recall = 1;
        end
      end else begin
        to_wbb = (op.kind == OP_EVICT && op.ans) || (here && dirty);
        held = snap.wbpend || (to_wbb && !room_wbb);
        if (!held) begin
          expect_bit({what, " wbb claim"}, l2p_t2_wbb_claim, to_wbb);
          if (op.kind == OP_EVICT && op.ans) begin
            expect_access(what, 0, 0, 0, GRF_L2_WSRC_ANS, 1, 1, GRF_L2_DEST_WBB, op.id);
            expect_bit({what, " release"}, l2p_t2_ans_release, 1);
          end else if (to_wbb) begin
            expect_access(what, 1, way, 0, 0, 1, 0, GRF_L2_DEST_WBB, op.id);
          end else begin
            expect_access(what, 0, 0, 0, 0, 0, 0, 0, 0);
          end
          if (to_wbb) begin
            claim_wbb(op.line);
            made.valid = 1;
            made.wbq = 1;
          end
          if (here) begin
            ref_state[set][way] = GRF_MESI_I;
            ref_inc[set][way]   = GRF_L2_INC_I;
          end
          ms_phase[op.id] = MS_HOME;
          ms_timer[op.id] = rand_range(2, 20);
        end
      end
      expect_int({what, " out"}, int'(l2p_t2_vic_out), held ? GRF_L2_VIC_RECALL : outcome);
      count($sformatf("%s%s, out %0d", (op.kind == OP_RECALL) ? "recall" : "evict", held ? " held" : "", outcome));
      if (held) begin
        expect_quiet(what);
        ms_phase[op.id] = (op.kind == OP_RECALL) ? MS_RECALL : MS_EVICT;
      end
    end

    default: begin
      fail($sformatf("op kind %0d in t2", op.kind));
    end
  endcase

  made2 = made1;
  made1 = made;
endtask

// ----------------------------------------------------------------------------
// Inclusion: the record covers what the L1 holds
// ----------------------------------------------------------------------------

task automatic check_inclusion();
  for (int line = 0; line < LINES; line++) begin
    int way;
    if (l1_state[line] == GRF_MESI_I) continue;
    way = ref_way(line);
    checks++;
    if (way < 0) begin
      fail($sformatf("L1 holds line %0d, which the reference L2 lacks", line));
    end else if (ref_inc[set_of(line)][way] == GRF_L2_INC_I ||
               (l1_state[line] != GRF_MESI_S && ref_inc[set_of(line)][way] != GRF_L2_INC_EM)) begin
      fail($sformatf("record of line %0d below the L1 state %0d", line, l1_state[line]));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Cycle step
// ----------------------------------------------------------------------------

task automatic step();
  op_t granted;
  snap_t snap;
  bit answer_due;

  // The mirror and its parked pins match the reference
  for (int entry = 0; entry < ENTRIES; entry++) begin
    checks++;
    if (u_chk.mirror_valid[entry] !== mir_valid[entry] || u_chk.park_valid[entry] !== pin_valid[entry] ||
        (mir_valid[entry] && u_chk.mirror_line[entry] !== line_addr(mir_line[entry])))
      fail($sformatf("mirror entry %0d: valid %0b park %0b, reference valid %0b park %0b", entry,
                     u_chk.mirror_valid[entry], u_chk.park_valid[entry], mir_valid[entry], pin_valid[entry]));
  end

  // Busy answers of the neighbours for the op in t1, registered now
  snap.coh_busy = 0;
  snap.victim = 0;
  snap.recall_out = 0;
  snap.wbq_hit = 0;
  snap.wbq_queued = 0;
  snap.unacked = 0;
  snap.wbpend = 0;
  snap.reserved = '0;
  snap.forward_ways = '0;
  snap.pins = '0;
  if (op_t1.kind != OP_NONE) begin
    checks++;
    if (!l2p_t1_valid || l2p_t1_line !== line_addr(op_t1.line)) fail("t1 op does not match the grant");
    snap.coh_busy = coh_busy(op_t1.line);
    snap.victim = mshr_victim(op_t1.line);
    snap.recall_out = mshr_recall_out(op_t1.line);
    snap.wbq_hit = wbq_hit(op_t1.line, 0);
    snap.wbq_queued = wbq_hit(op_t1.line, 1);
    snap.unacked = lsu_unacked(op_t1.line);
    snap.wbpend = lsu_wbpend(op_t1.line);
    snap.reserved = mshr_reserved(set_of(op_t1.line));
    snap.forward_ways = forward_ways(set_of(op_t1.line));
    snap.pins = pinned_ways(set_of(op_t1.line));
  end else begin
    checks++;
    if (l2p_t1_valid) fail("t1 valid with no grant");
  end

  // Decision of the op in t2
  checks++;
  if (l2p_t2_valid !== (op_t2.kind != OP_NONE)) fail("t2 valid does not match the grants");
  if (op_t2.kind != OP_NONE) begin
    ref_t2(op_t2, snap_t2);
  end else begin
    made2 = made1;
    made1.valid = 0;
    made1.reserve = 0;
    made1.forward = 0;
    made1.grant = 0;
  end

  // Entry answer at the port, the cycle after its decision
  answer_due = er_phase == ER_WAIT && er_expect >= 0 && er_answer_cycle == cycle;
  checks++;
  if (l2_ent_rsp_valid !== answer_due) fail($sformatf("entry answer valid %0b, expected %0b", l2_ent_rsp_valid,
                                                      answer_due));
  if (answer_due) begin
    expect_int("entry answer idx", int'(l2_ent_rsp_idx), er_idx);
    expect_bit("entry answer grant", l2_ent_rsp_grant, er_expect == 1);
    er_phase = ER_IDLE;
    if (er_expect == 1) begin
      ent_valid[er_idx] = 1;
      ent_line[er_idx]  = er_line;
      ent_store[er_idx] = er_store;
    end
  end

  // Grants of this cycle enter t1
  granted.kind = OP_NONE;
  checks++;
  if ($countones({l2p_fill_ready, l2p_wb_ready, l2p_rd_ready, l2p_ent_ready, l2p_snp_ready, l2p_vic_ready}) > 1)
    fail("more than one source granted");
  if (l2p_fill_ready) begin
    if (offer_fill < 0) fail("fill granted with no offer");
    granted.kind = OP_FILL;
    granted.line = ms_line[offer_fill];
    granted.id = offer_fill;
    granted.way = ms_way[offer_fill];
    granted.grant = ms_grant[offer_fill];
    ms_phase[offer_fill] = MS_FILL_PIPE;
    offer_fill = -1;
  end
  if (l2p_wb_ready) begin
    if (offer_wb < 0) fail("write-back granted with no offer");
    granted.kind = OP_WB;
    granted.line = wb_line[offer_wb];
    granted.id = offer_wb;
    wb_phase[offer_wb] = WB_PIPE;
    offer_wb = -1;
  end
  if (l2p_rd_ready) begin
    if (offer_rd < 0) fail("read granted with no offer");
    granted.kind = OP_READ;
    granted.line = rd_line[offer_rd];
    granted.id = offer_rd;
    granted.is_unique = rd_unique[offer_rd];
    rd_phase[offer_rd] = RD_PIPE;
    offer_rd = -1;
  end
  if (l2p_ent_ready) begin
    if (!l2k_ent_valid) fail("entry request granted with no offer");
    granted.kind = OP_ENTRY;
    granted.line = er_line;
    granted.id = er_idx;
    granted.store = er_store;
  end
  if (l2p_snp_ready) begin
    if (offer_snp_slot < 0 && offer_snp_entry < 0) fail("snoop granted with no offer");
    if (offer_snp_entry >= 0) begin
      granted.kind = OP_SNPDONE;
      granted.line = pk_line[offer_snp_entry];
      granted.id = 0;
      granted.entry = offer_snp_entry;
      granted.is_unique = pk_unique[offer_snp_entry];
      granted.resp = pk_resp[offer_snp_entry];
      granted.ans = pk_ans[offer_snp_entry];
      granted.released = pk_released(offer_snp_entry);
      pk_phase[offer_snp_entry] = PK_DONE_PIPE;
    end else begin
      granted.kind = (sn_phase[offer_snp_slot] == SN_DONE) ? OP_SNPDONE : OP_SNOOP;
      granted.line = sn_line[offer_snp_slot];
      granted.id = offer_snp_slot;
      granted.entry = -1;
      granted.is_unique = sn_unique[offer_snp_slot];
      granted.resp = sn_resp[offer_snp_slot];
      granted.ans = sn_ans[offer_snp_slot];
      sn_phase[offer_snp_slot] = (granted.kind == OP_SNPDONE) ? SN_DONE_PIPE : SN_FIRST_PIPE;
    end
    offer_snp_slot = -1;
    offer_snp_entry = -1;
  end
  if (l2p_vic_ready) begin
    if (offer_vic < 0) fail("victim pass granted with no offer");
    granted.kind = (ms_phase[offer_vic] == MS_EVICT) ? OP_EVICT : OP_RECALL;
    granted.line = ms_victim[offer_vic];
    granted.id = offer_vic;
    granted.way = ms_way[offer_vic];
    granted.ans = ms_ans[offer_vic];
    ms_phase[offer_vic] = (granted.kind == OP_EVICT) ? MS_EVICT_PIPE : MS_RECALL_PIPE;
    offer_vic = -1;
  end

  // Models move on
  world_events();
  if (random_on) random_traffic();
  check_inclusion();

  // Pipe registers of the testbench
  op_t2 = op_t1;
  op_t1 = granted;
  snap_t2 = snap;

  drive_ports(snap);
  free_port_valid = 0;
  req_port_valid = 0;
endtask

// ----------------------------------------------------------------------------
// Port drive
// ----------------------------------------------------------------------------

task automatic pick_offers();
  int start;
  if (offer_rd < 0) begin
    start = int'($urandom_range(TXNS - 1));
    for (int step_index = 0; step_index < TXNS; step_index++) begin
      int txn = (start + step_index) % TXNS;
      if (offer_rd < 0 && rd_phase[txn] == RD_QUEUED) offer_rd = txn;
    end
  end
  if (offer_wb < 0) begin
    for (int txn = 0; txn < TXNS; txn++) if (offer_wb < 0 && wb_phase[txn] == WB_QUEUED) offer_wb = txn;
  end
  if (offer_fill < 0) begin
    for (int miss = 0; miss < TXNS; miss++) if (offer_fill < 0 && ms_phase[miss] == MS_FILL) offer_fill = miss;
  end
  if (offer_vic < 0) begin
    start = int'($urandom_range(TXNS - 1));
    for (int step_index = 0; step_index < TXNS; step_index++) begin
      int miss = (start + step_index) % TXNS;
      if (offer_vic < 0 && (ms_phase[miss] == MS_RECALL || ms_phase[miss] == MS_EVICT)) offer_vic = miss;
    end
  end
  if (offer_snp_slot < 0 && offer_snp_entry < 0) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (offer_snp_entry < 0 && pk_phase[entry] == PK_DONE) offer_snp_entry = entry;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (offer_snp_entry < 0 && offer_snp_slot < 0 && sn_phase[slot] == SN_DONE) offer_snp_slot = slot;
    end
    start = int'($urandom_range(SLOTS - 1));
    for (int step_index = 0; step_index < SLOTS; step_index++) begin
      int slot = (start + step_index) % SLOTS;
      if (offer_snp_entry < 0 && offer_snp_slot < 0 && sn_phase[slot] == SN_FIRST) offer_snp_slot = slot;
    end
  end
endtask

task automatic drive_ports(input snap_t snap);
  pick_offers();

  l2c_t2_busy <= snap.coh_busy;
  for (int entry = 0; entry < ENTRIES; entry++) l2c_park_used[entry] <= park_pending[entry];
  l2m_t2_victim <= snap.victim;
  l2m_t2_recall_out <= snap.recall_out;
  l2m_t2_wbq_hit <= snap.wbq_hit;
  l2m_t2_wbq_queued <= snap.wbq_queued;
  l2u_t2_unacked <= snap.unacked;
  l2u_t2_wbpend <= snap.wbpend;
  l2m_t2_reserved <= snap.reserved;

  room_rsp = rsp_free();
  room_snpq = snpq_free();
  room_ans = ans_free();
  room_wbb = wbb_free();
  grant_enabled = en_grant;
  l2u_rsp_room <= room_rsp;
  l2u_snpq_room <= room_snpq;
  l2c_ans_room <= room_ans;
  l2m_wbb_room <= room_wbb;
  l2r_en_grant <= en_grant;

  l2u_rd_valid <= offer_rd >= 0;
  l2u_rd_txn <= GRF_TXN_W'((offer_rd >= 0) ? offer_rd : 0);
  l2u_rd_line <= line_addr((offer_rd >= 0) ? rd_line[offer_rd] : 0);
  l2u_rd_unique <= (offer_rd >= 0) ? rd_unique[offer_rd] : 1'b0;

  l2u_wb_valid <= offer_wb >= 0;
  l2u_wb_txn <= GRF_TXN_W'(8 + ((offer_wb >= 0) ? offer_wb : 0));
  l2u_wb_line <= line_addr((offer_wb >= 0) ? wb_line[offer_wb] : 0);

  l2m_fill_valid <= offer_fill >= 0;
  l2m_fill_idx <= GRF_L2_MSHR_IDX_W'((offer_fill >= 0) ? offer_fill : 0);
  l2m_fill_line <= line_addr((offer_fill >= 0) ? ms_line[offer_fill] : 0);
  l2m_fill_way <= WAY_W'((offer_fill >= 0) ? ms_way[offer_fill] : 0);
  l2m_fill_grant <= GRF_GRANT_W'((offer_fill >= 0) ? ms_grant[offer_fill] : GRF_GRANT_S);

  l2m_vic_valid <= offer_vic >= 0;
  l2m_vic_idx <= GRF_L2_MSHR_IDX_W'((offer_vic >= 0) ? offer_vic : 0);
  l2m_vic_line <= line_addr((offer_vic >= 0 && ms_victim[offer_vic] >= 0) ? ms_victim[offer_vic] : 0);
  l2m_vic_way <= WAY_W'((offer_vic >= 0) ? ms_way[offer_vic] : 0);
  l2m_vic_evict <= offer_vic >= 0 && ms_phase[offer_vic] == MS_EVICT;
  l2m_vic_ans_valid <= offer_vic >= 0 && ms_phase[offer_vic] == MS_EVICT && ms_ans[offer_vic];
  l2m_vic_ans_idx <= GRF_L2_UP_ANS_LINE_W'((offer_vic >= 0) ? offer_vic : 0);

  l2c_snp_valid <= offer_snp_slot >= 0 || offer_snp_entry >= 0;
  if (offer_snp_entry >= 0) begin
    l2c_snp_slot <= '0;
    l2c_snp_entry <= IDX_W'(offer_snp_entry);
    l2c_snp_line <= line_addr(pk_line[offer_snp_entry]);
    l2c_snp_unique <= pk_unique[offer_snp_entry];
    l2c_snp_done <= 1'b1;
    l2c_snp_marked <= 1'b1;
    l2c_snp_lsu_resp <= GRF_SNPRESP_W'(pk_resp[offer_snp_entry]);
    l2c_snp_ans_valid <= pk_ans[offer_snp_entry];
    l2c_snp_ans_idx <= GRF_L2_UP_ANS_LINE_W'(offer_snp_entry);
    l2c_snp_released <= pk_released(offer_snp_entry);
  end else begin
    int slot = (offer_snp_slot >= 0) ? offer_snp_slot : 0;
    l2c_snp_slot <= GRF_L2_SNPQ_IDX_W'(slot);
    l2c_snp_entry <= '0;
    l2c_snp_line <= line_addr((sn_line[slot] >= 0) ? sn_line[slot] : 0);
    l2c_snp_unique <= sn_unique[slot];
    l2c_snp_done <= sn_phase[slot] == SN_DONE;
    l2c_snp_marked <= 1'b0;
    l2c_snp_lsu_resp <= GRF_SNPRESP_W'(sn_resp[slot]);
    l2c_snp_ans_valid <= sn_phase[slot] == SN_DONE && sn_ans[slot];
    l2c_snp_ans_idx <= GRF_L2_UP_ANS_LINE_W'(slot);
    l2c_snp_released <= 1'b0;
  end

  lsu_ent_req_valid <= req_port_valid;
  lsu_ent_req_idx <= IDX_W'(er_idx);
  lsu_ent_req_line <= line_addr((er_line >= 0) ? er_line : 0);
  lsu_ent_req_store <= er_store;
  lsu_ent_free_valid <= free_port_valid;
  lsu_ent_free_idx <= IDX_W'(free_port_idx);
endtask

task automatic drive_idle();
  l2u_rd_valid <= 1'b0;
  l2u_wb_valid <= 1'b0;
  l2m_fill_valid <= 1'b0;
  l2m_vic_valid <= 1'b0;
  l2c_snp_valid <= 1'b0;
  lsu_ent_req_valid <= 1'b0;
  lsu_ent_free_valid <= 1'b0;
  l2u_rsp_room <= 1'b1;
  l2u_snpq_room <= 1'b1;
  l2c_ans_room <= 1'b1;
  l2m_wbb_room <= 1'b1;
  l2c_t2_busy <= 1'b0;
  l2c_park_used <= '0;
  l2m_t2_victim <= 1'b0;
  l2m_t2_recall_out <= 1'b0;
  l2m_t2_wbq_hit <= 1'b0;
  l2m_t2_wbq_queued <= 1'b0;
  l2u_t2_unacked <= 1'b0;
  l2u_t2_wbpend <= 1'b0;
  l2m_t2_reserved <= '0;
  l2r_en_grant <= en_grant;
endtask

// The reset edge drives the ports at once, so that no input is unknown at
// the first clock edge
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    world_reset();
    drive_idle();
  end else begin
    step();
  end
end
