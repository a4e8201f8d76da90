// ============================================================================
// tb_l2_lsu.svh : LSU model with its L1 shadow and RRB entries
// ============================================================================

// Credits the LSU holds toward the L2
localparam int TB_L2_UP_REQ = 0;
localparam int TB_L2_UP_RSP = 1;
localparam int TB_L2_UP_DAT = 2;

// Credits the L2 holds toward the LSU
localparam int TB_L2_UP_SNP = 0;
localparam int TB_L2_UP_RSPIN = 1;
localparam int TB_L2_UP_DATIN = 2;

localparam int TB_L2_READS = GRF_MSHR_ENTRIES;
localparam int TB_L2_WBS = GRF_WBT_ENTRIES;
localparam int TB_L2_ENTRIES = GRF_RRB_ENTRIES;
localparam int TB_L2_ENTRY_ANSWER_LIMIT = 2000;

// ----------------------------------------------------------------------------
// Knobs
// ----------------------------------------------------------------------------

class tb_l2_lsu_knobs;
  int read_rate         = 0;    // new reads per 100 cycles
  int unique_share      = 40;   // percent of reads that are ReadUnique
  int upgrade_share     = 20;   // percent of reads that upgrade a line held in S
  int store_rate        = 0;    // stores per 100 cycles
  int evict_rate        = 0;    // evictions per 100 cycles
  int entry_rate        = 0;    // entry requests per 100 cycles
  int store_entry_share = 50;
  int entry_life_min    = 4;
  int entry_life_max    = 60;
  int unused_grant      = 10;   // percent of grants returned unused
  int answer_min        = 1;    // unmarked snoop to its answer decision
  int answer_max        = 12;
  int release_max       = 6;    // release decision to the answer flit
  int compack_min       = 1;
  int compack_max       = 12;
  int credit_max        = 3;    // flit taken to its credit returned
  int wb_queue_max      = 6;    // WriteBack queued before its REQ flit
  int max_lines         = 40;   // lines the L1 keeps
  int drop_on_shared    = 30;   // percent of SnpShared of a clean line answered I
  int wb_beat_delay     = 0;    // WriteBack REQ flit to its first beat
  bit hold_snp_credits;         // SNP credits kept back until cleared
  bit [2:0] starve;             // SNP, RSP-in and DAT-in credit returns held in windows
  int starve_on         = 150;
  int starve_off        = 300;
  bit manual_release;           // entries wait for the test to release them
  bit release_on_park;          // an entry is released in the cycle a snoop parks in it
  bit release_unwritten;        // a store entry is released without writing its store
  bit drop_marked_shared;       // a marked SnpShared of a clean line is answered I
  int at_once_hold      = 0;    // marked snoop served at once: arrival to its answer decision
endclass

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------

class tb_l2_lsu_read;
  bit             busy;
  int             txn;
  tb_l2_line_t    line;
  bit             is_unique;
  bit             req_sent;
  longint         req_cycle;
  bit             must_miss;
  bit             beat_seen     [2];
  tb_l2_data_t    data;
  int             grant;
  bit             error;
  longint         first_beat    = -1;
  longint         last_beat     = -1;
  bit             filled;
  longint         compack_due;
  bit             compack_queued;
  bit             home_read;
  bit             home_unique;
  tb_l2_home_read home;
endclass

typedef enum int {
  WB_QUEUED,
  WB_SENT
} tb_l2_wb_e;

class tb_l2_lsu_wb;
  bit          busy;
  int          txn;
  tb_l2_line_t line;
  tb_l2_data_t data;
  tb_l2_wb_e   state;
  longint      send_at;
  bit          req_sent;
  int          beats_sent;
endclass

class tb_l2_lsu_snoop;
  int          id;
  tb_l2_line_t line;
  bit          is_unique;
  bit          mark;
  int          entry;
  int          kind;
  longint      arrive;
  longint      answer_at;
  bit          decided;
  bit          parked;
  bit          at_once;          // marked, served at once
  int          resp;
  bit          has_data;
  bit          rsp_sent;
  int          beats_sent;
endclass

class tb_l2_lsu_entry;
  bit             valid;
  bit             releasing;
  tb_l2_line_t    line;
  bit             store;
  longint         release_at;
  tb_l2_lsu_snoop parked;
endclass

class tb_l2_grant;
  int          idx;
  tb_l2_line_t line;
  bit          store;
  longint      cycle;
  longint      free_cycle = -1;
endclass

class tb_l2_up_flit;
  longint         ready_at;
  bit             raw;            // sent as given, matched to nothing
  int             channel;
  bit             marked;
  int             opcode;
  int             resp;
  int             txn;
  int             id;
  int             beat;
  tb_l2_line_t    line;
  bit     [255:0] data;
  tb_l2_lsu_read  read;
  tb_l2_lsu_wb    wb;
  tb_l2_lsu_snoop snoop;
endclass

class tb_l2_free;
  int     idx;
  longint due;
endclass

// ----------------------------------------------------------------------------
// LSU model
// ----------------------------------------------------------------------------

class tb_l2_lsu;

  virtual tb_grf_l2_if vif;
  tb_l2_board          board;
  tb_l2_home           home;
  tb_l2_lsu_knobs      knobs;
  tb_rand              rng;
  bit                  ready;
  bit                  garbage;
  bit                  auto_run;
  bit                  grant_enabled;
  longint              grant_off_cycle = -1;
  longint              ready_cycle;

  // L1 shadow
  int                  l1_state          [tb_l2_line_t];
  tb_l2_data_t         l1_data           [tb_l2_line_t];
  tb_l2_line_t         pool              [$];

  tb_l2_lsu_read       reads             [TB_L2_READS];
  tb_l2_lsu_wb         wbs               [TB_L2_WBS];
  tb_l2_lsu_snoop      snoops            [int];
  tb_l2_lsu_snoop      line_snoop        [tb_l2_line_t];
  tb_l2_lsu_snoop      waiting_marked    [$];
  tb_l2_lsu_entry      entries           [TB_L2_ENTRIES];
  tb_l2_grant          grants            [$];
  tb_l2_free           frees             [$];

  // Entry request in flight
  bit                  ent_pending;
  bit                  ent_sent;
  longint              ent_at;
  longint              ent_sent_cycle;
  int                  ent_idx;
  tb_l2_line_t         ent_line;
  bit                  ent_store;
  bit                  ent_keep;
  int                  ent_grants;
  int                  ent_refusals;
  bit                  ent_last_grant;
  longint              ent_last_cycle;
  int                  make_idx          [$];

  // Outgoing flits
  tb_l2_up_flit        req_q             [$];
  tb_l2_up_flit        rsp_q             [$];
  tb_l2_up_flit        dat_q             [$];
  int                  marked_inflight;

  // Credits
  int                  credits           [3];
  bit                  credit_back       [3];
  int                  l2_credits        [3];
  longint              return_due        [3][$];
  bit                  starving          [3];
  longint              starve_switch     [3];

  // Per-line history for the ordering checks
  longint              snoop_sent        [tb_l2_line_t];
  longint              snoop_done        [tb_l2_line_t];
  longint              fill_first        [tb_l2_line_t];
  longint              fill_acked        [tb_l2_line_t];
  longint              block_load        [tb_l2_line_t];
  longint              block_store       [tb_l2_line_t];
  longint              last_read         [tb_l2_line_t];
  longint              last_fill         [tb_l2_line_t];
  bit                  may_hold          [tb_l2_line_t];
  longint              marked_answer     [tb_l2_line_t];
  int                  snoop_answer      [tb_l2_line_t];  // last answer to a home snoop, marked or not
  longint              snoop_answer_cycle[tb_l2_line_t];
  bit                  resv_ok;

  // Measurements
  int                  fills_done;
  int                  hits;
  int                  snoops_taken;
  int                  marked_taken;
  int                  parked_taken;
  int                  recalls_taken;
  int                  writebacks_acked;
  int                  answer_worst;
  tb_l2_line_t         last_recall_line;
  longint              last_recall_cycle = -1;
  int                  last_recall_index;
  tb_l2_lsu_snoop      last_snoop;
  longint              first_beat_of     [TB_L2_READS];

  function new(virtual tb_grf_l2_if vif, tb_l2_board board, longint unsigned seed);
    this.vif      = vif;
    this.board    = board;
    knobs         = new();
    rng           = new(seed, 64'h15D);
    grant_enabled = 1'b1;
    foreach (reads[i]) begin
      reads[i]     = new();
      reads[i].txn = i;
    end
    foreach (wbs[i]) begin
      wbs[i]     = new();
      wbs[i].txn = GRF_WBT_ENTRIES + i;
    end
    foreach (entries[i]) entries[i] = new();
    reset_view();
  endfunction

  function void fail(string message);
    board.fail("lsu", message);
  endfunction

  function void note(string message);
    board.note("lsu", message);
  endfunction

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  function void reset_view();
    ready = 1'b0;
    l1_state.delete();
    l1_data.delete();
    foreach (reads[i]) begin
      reads[i]           = new();
      reads[i].txn       = i;
    end
    foreach (wbs[i]) wbs[i].busy = 1'b0;
    foreach (entries[i]) entries[i] = new();
    snoops.delete();
    line_snoop.delete();
    waiting_marked.delete();
    grants.delete();
    frees.delete();
    make_idx.delete();
    req_q.delete();
    rsp_q.delete();
    dat_q.delete();
    ent_pending     = 1'b0;
    ent_sent        = 1'b0;
    marked_inflight = 0;
    credits[TB_L2_UP_REQ]      = GRF_REQ_CREDITS;
    credits[TB_L2_UP_RSP]      = GRF_RSP_CREDITS;
    credits[TB_L2_UP_DAT]      = GRF_DAT_CREDITS;
    l2_credits[TB_L2_UP_SNP]   = GRF_L2_UP_SNP_CREDITS;
    l2_credits[TB_L2_UP_RSPIN] = GRF_L2_UP_RSPIN_CREDITS;
    l2_credits[TB_L2_UP_DATIN] = GRF_L2_UP_DATIN_CREDITS;
    credit_back = '{default: 1'b0};
    foreach (return_due[ch]) return_due[ch].delete();
    snoop_sent.delete();
    snoop_done.delete();
    fill_first.delete();
    fill_acked.delete();
    block_load.delete();
    block_store.delete();
    last_read.delete();
    last_fill.delete();
    may_hold.delete();
    marked_answer.delete();
    snoop_answer.delete();
    snoop_answer_cycle.delete();
    resv_ok         = 1'b0;
    grant_enabled   = 1'b1;
    grant_off_cycle = -1;
  endfunction

  // --------------------------------------------------------------------------
  // Queries
  // --------------------------------------------------------------------------

  function int state_of(tb_l2_line_t line);
    return l1_state.exists(line) ? l1_state[line] : GRF_MESI_I;
  endfunction

  function tb_l2_lsu_read read_of(tb_l2_line_t line);
    foreach (reads[i]) if (reads[i].busy && reads[i].line == line) return reads[i];
    return null;
  endfunction

  function tb_l2_lsu_wb wb_of(tb_l2_line_t line);
    foreach (wbs[i]) if (wbs[i].busy && wbs[i].line == line) return wbs[i];
    return null;
  endfunction

  // Entry of the line, counting one granted and made in the next cycle
  function int entry_of(tb_l2_line_t line);
    foreach (entries[i]) if ((entries[i].valid || entries[i].releasing) && entries[i].line == line) return i;
    foreach (make_idx[i]) begin
      foreach (grants[k]) if (grants[k].idx == make_idx[i] && grants[k].line == line) return make_idx[i];
    end
    return TB_L2_NONE;
  endfunction

  function int free_read();
    foreach (reads[i]) if (!reads[i].busy) return i;
    return TB_L2_NONE;
  endfunction

  function int free_wb();
    foreach (wbs[i]) if (!wbs[i].busy) return i;
    return TB_L2_NONE;
  endfunction

  function bit free_pending(int idx);
    foreach (frees[i]) if (frees[i].idx == idx) return 1'b1;
    return 1'b0;
  endfunction

  function bit entry_free(int idx);
    return !entries[idx].valid && !entries[idx].releasing && !free_pending(idx) && !(ent_pending && ent_idx == idx) &&
        !(idx inside {make_idx});
  endfunction

  function int held_lines();
    int count;
    count = 0;
    foreach (l1_state[line]) if (l1_state[line] != GRF_MESI_I) count++;
    return count;
  endfunction

  function bit marked_answered(tb_l2_line_t line, longint since);
    return marked_answer.exists(line) && marked_answer[line] >= since;
  endfunction

  // The LSU's answer to the home snoop of LINE sent to the L2 in cycle SINCE
  // or later, TB_L2_NONE when it has not answered one
  function int answer_since(tb_l2_line_t line, longint since);
    if (!snoop_answer_cycle.exists(line) || snoop_answer_cycle[line] < since) return TB_L2_NONE;
    return snoop_answer[line];
  endfunction

  function bit idle();
    foreach (return_due[ch]) if (return_due[ch].size() != 0) return 1'b0;
    foreach (reads[i]) if (reads[i].busy) return 1'b0;
    foreach (wbs[i]) if (wbs[i].busy) return 1'b0;
    if (snoops.size() != 0 || waiting_marked.size() != 0 || ent_pending || frees.size() != 0) return 1'b0;
    if (req_q.size() != 0 || rsp_q.size() != 0 || dat_q.size() != 0 || make_idx.size() != 0) return 1'b0;
    foreach (entries[i]) if (entries[i].valid || entries[i].releasing) return 1'b0;
    return 1'b1;
  endfunction

  // Every credit is back on both sides
  function void check_credits_home(string what);
    if (credits[TB_L2_UP_REQ] != GRF_REQ_CREDITS || credits[TB_L2_UP_RSP] != GRF_RSP_CREDITS ||
        credits[TB_L2_UP_DAT] != GRF_DAT_CREDITS) begin
      fail($sformatf("%s: the LSU holds %0d REQ, %0d RSP and %0d DAT credits of %0d each", what,
                     credits[TB_L2_UP_REQ], credits[TB_L2_UP_RSP], credits[TB_L2_UP_DAT], GRF_REQ_CREDITS));
    end
    if (l2_credits[TB_L2_UP_SNP] != GRF_L2_UP_SNP_CREDITS || l2_credits[TB_L2_UP_RSPIN] != GRF_L2_UP_RSPIN_CREDITS ||
        l2_credits[TB_L2_UP_DATIN] != GRF_L2_UP_DATIN_CREDITS) begin
      fail($sformatf("%s: the L2 holds %0d SNP, %0d RSP-in and %0d DAT-in credits toward the LSU", what,
                     l2_credits[TB_L2_UP_SNP], l2_credits[TB_L2_UP_RSPIN], l2_credits[TB_L2_UP_DATIN]));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks that the home model asks for
  // --------------------------------------------------------------------------

  // The L2 sends read n to the home only for the LSU's read n of the line.
  function void home_read_seen(tb_l2_home_read home_read);
    tb_l2_lsu_read pending;
    int            txn;
    tb_l2_line_t   line;
    bit            is_unique;
    txn       = home_read.txn;
    line      = home_read.line;
    is_unique = home_read.is_unique;
    pending      = reads[txn];
    if (!pending.busy || !pending.req_sent || pending.line != line) begin
      fail($sformatf("home read txn %0d of line %h, and the LSU's read %0d is not of that line", txn, line, txn));
      return;
    end
    if (pending.home_read) fail($sformatf("second home read for the LSU's read %0d", txn));
    if (pending.filled) fail($sformatf("home read for the LSU's read %0d after its fill", txn));
    if (is_unique != pending.is_unique) begin
      fail($sformatf("LSU %s of line %h sent to the home as %s", pending.is_unique ? "ReadUnique" : "ReadShared",
                     line, is_unique ? "ReadUnique" : "ReadShared"));
    end
    pending.home_read   = 1'b1;
    pending.home_unique = is_unique;
    pending.home        = home_read;
  endfunction

  // At the L2's answer to a home snoop no copy above the answer stays in the L1
  function void check_after_snoop(tb_l2_line_t line, bit is_unique);
    int state;
    state = state_of(line);
    if (is_unique && state != GRF_MESI_I) begin
      fail($sformatf("L2 answered a SnpUnique of line %h while the L1 holds it in state %0d", line, state));
    end
    if (!is_unique && state inside {GRF_MESI_E, GRF_MESI_M}) begin
      fail($sformatf("L2 answered a SnpShared of line %h while the L1 holds it in state %0d", line, state));
    end
  endfunction

  // The L2 has given up its copy, so the next read of the line must miss
  function void l2_dropped(tb_l2_line_t line);
    may_hold[line] = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Operations
  // --------------------------------------------------------------------------

  function tb_l2_up_flit new_flit(int channel, longint ready_at);
    tb_l2_up_flit flit;
    flit          = new();
    flit.channel  = channel;
    flit.ready_at = ready_at;
    return flit;
  endfunction

  function int read(tb_l2_line_t line, bit is_unique, int txn = TB_L2_NONE, longint at = 0);
    tb_l2_lsu_read r;
    tb_l2_up_flit  flit;
    if (txn == TB_L2_NONE) txn = free_read();
    if (txn == TB_L2_NONE || reads[txn].busy) return TB_L2_NONE;
    r           = new();
    r.busy      = 1'b1;
    r.txn       = txn;
    r.line      = line;
    r.is_unique = is_unique;
    reads[txn]  = r;
    flit        = new_flit(TB_L2_UP_REQ, at > board.cycle ? at : board.cycle);
    flit.opcode = is_unique ? GRF_REQ_RD_UNIQUE : GRF_REQ_RD_SHARED;
    flit.txn    = txn;
    flit.line   = line;
    flit.read   = r;
    req_q.push_back(flit);
    return txn;
  endfunction

  function bit store(tb_l2_line_t line);
    tb_l2_data_t data;
    int          dword;
    if (!(state_of(line) inside {GRF_MESI_E, GRF_MESI_M})) return 1'b0;
    data = l1_data[line];
    dword = rng.below(GRF_DW_PER_LINE);
    data[64*dword+:64] = rng.next();
    l1_data[line]  = data;
    l1_state[line] = GRF_MESI_M;
    board.write(line, data);
    board.hit("lsu_store");
    return 1'b1;
  endfunction

  // A clean line leaves silently and a dirty one through a WriteBack
  function bit evict(tb_l2_line_t line, int queue_cycles = TB_L2_NONE);
    int           state;
    int           index;
    tb_l2_lsu_wb  wb;
    state = state_of(line);
    if (state == GRF_MESI_I || entry_of(line) != TB_L2_NONE || read_of(line) != null) return 1'b0;
    if (ent_pending && ent_line == line) return 1'b0;
    if (state != GRF_MESI_M) begin
      l1_state[line] = GRF_MESI_I;
      return 1'b1;
    end
    index = free_wb();
    if (index == TB_L2_NONE) return 1'b0;
    wb            = wbs[index];
    wb.busy       = 1'b1;
    wb.line       = line;
    wb.data       = l1_data[line];
    wb.state      = WB_QUEUED;
    wb.req_sent   = 1'b0;
    wb.beats_sent = 0;
    wb.send_at    = board.cycle + (queue_cycles == TB_L2_NONE ? rng.range(0, knobs.wb_queue_max) : queue_cycles);
    l1_state[line] = GRF_MESI_I;
    return 1'b1;
  endfunction

  // Drives one entry request at cycle AT (now when 0). KEEP=0 returns a
  // grant unused.
  function bit request_entry(int idx, tb_l2_line_t line, bit store_entry, longint at = 0, bit keep = 1'b1);
    if (ent_pending) return 1'b0;
    if (!entry_free(idx) && !(entries[idx].valid && !entries[idx].releasing && entries[idx].line == line)) return 1'b0;
    ent_pending = 1'b1;
    ent_sent    = 1'b0;
    ent_idx     = idx;
    ent_line    = line;
    ent_store   = store_entry;
    ent_keep    = keep;
    ent_at      = at > board.cycle ? at : board.cycle;

    // The LSU drives its ports from flops, so it can send the next request
    // in the cycle after an answer at the earliest.
    if (ent_at <= ent_last_cycle) ent_at = ent_last_cycle + 1;
    return 1'b1;
  endfunction

  function void release_entry(int idx, longint at = 0);
    entries[idx].release_at = at > board.cycle ? at : board.cycle;
  endfunction

  // A flit that matches no transaction of the L2, for the protocol error
  function void send_raw_rsp(int opcode, int resp, int id);
    tb_l2_up_flit flit;
    flit        = new_flit(TB_L2_UP_RSP, board.cycle);
    flit.raw    = 1'b1;
    flit.opcode = opcode;
    flit.resp   = resp;
    flit.id     = id;
    rsp_q.push_back(flit);
  endfunction

  function void queue_free(int idx, longint due);
    tb_l2_free free;
    free     = new();
    free.idx = idx;
    free.due = due;
    frees.push_back(free);
  endfunction

  // --------------------------------------------------------------------------
  // Snoop answers
  // --------------------------------------------------------------------------

  function void answer(tb_l2_lsu_snoop snoop, longint ready_at);
    tb_l2_lsu_wb  wb;
    tb_l2_data_t  data;
    int           state;
    tb_l2_up_flit flit;
    bit           released;
    wb       = wb_of(snoop.line);
    state    = state_of(snoop.line);
    released = snoop.mark && !snoop.at_once;
    snoop.has_data = 1'b0;
    if (wb != null && wb.state == WB_QUEUED) begin
      snoop.resp     = GRF_SNPRESP_I_D;
      snoop.has_data = 1'b1;
      data           = wb.data;
      wb.busy        = 1'b0;
      board.hit("lsu_answer_cancels_writeback");
    end else if (wb != null) begin
      snoop.resp = GRF_SNPRESP_I_WB;
    end else if (snoop.is_unique) begin
      snoop.resp     = state == GRF_MESI_M ? GRF_SNPRESP_I_D : GRF_SNPRESP_I;
      snoop.has_data = state == GRF_MESI_M;
      if (state == GRF_MESI_M) data = l1_data[snoop.line];
      l1_state[snoop.line] = GRF_MESI_I;
    end else if (state == GRF_MESI_M) begin
      snoop.resp           = GRF_SNPRESP_S_D;
      snoop.has_data       = 1'b1;
      data                 = l1_data[snoop.line];
      l1_state[snoop.line] = GRF_MESI_S;
    end else if (state == GRF_MESI_I || snoop.mark && knobs.drop_marked_shared ||
                 rng.chance(knobs.drop_on_shared, 100) && entry_of(snoop.line) == TB_L2_NONE) begin
      snoop.resp           = GRF_SNPRESP_I;
      l1_state[snoop.line] = GRF_MESI_I;
    end else begin
      snoop.resp           = GRF_SNPRESP_S;
      l1_state[snoop.line] = GRF_MESI_S;
    end
    snoop.decided = 1'b1;
    board.hit($sformatf("lsu_answer_%s_%0d", snoop.mark ? "marked" :
                        tb_l2_board::choose(snoop.kind == GRF_L2_USNP_RECALL, "recall", "plain"), snoop.resp));

    flit        = new_flit(TB_L2_UP_RSP, ready_at);
    flit.marked = released;
    flit.opcode = GRF_RSP_SNPRESP;
    flit.resp   = snoop.resp;
    flit.id     = snoop.id;
    flit.line   = snoop.line;
    flit.snoop  = snoop;
    rsp_q.push_back(flit);
    if (snoop.has_data) begin
      for (int beat = 0; beat < 2; beat++) begin
        flit        = new_flit(TB_L2_UP_DAT, ready_at);
        flit.marked = released;
        flit.opcode = GRF_DAT_SNP;
        flit.id     = snoop.id;
        flit.beat   = beat;
        flit.data   = data[256*beat+:256];
        flit.line   = snoop.line;
        flit.snoop  = snoop;
        dat_q.push_back(flit);
      end
    end
  endfunction

  function void finish_snoop(tb_l2_lsu_snoop snoop);
    snoops.delete(snoop.id);
    if (line_snoop.exists(snoop.line) && line_snoop[snoop.line] == snoop) line_snoop.delete(snoop.line);
    snoop_done[snoop.line] = board.cycle;
  endfunction

  // A release writes the store of a store entry and answers the parked
  // snoop; its answer leaves within release_max cycles. Released answers
  // are made only while l2_resv_ok is high and at most GRF_RRB_GROUP are in
  // flight, as the LSU's in-order drain and release groups allow.
  function bit release_gate();
    return resv_ok && marked_inflight < GRF_RRB_GROUP && credits[TB_L2_UP_RSP] > marked_inflight;
  endfunction

  function void release_now(int idx);
    tb_l2_lsu_entry entry;
    entry = entries[idx];
    if (entry.store && !knobs.release_unwritten) begin
      if (!store(entry.line)) begin
        fail($sformatf("store entry %0d of line %h: the line is not owned at its release (state %0d)", idx,
                       entry.line, state_of(entry.line)));
      end
    end
    entry.valid     = 1'b0;
    entry.releasing = 1'b1;
    if (entry.parked != null) begin
      marked_inflight++;
      answer(entry.parked, board.cycle + rng.range(1, knobs.release_max));
      board.hit(tb_l2_board::choose(entry.store, "release_store_entry", "release_load_entry"));
    end else begin
      queue_free(idx, board.cycle + rng.range(1, 3));
    end
  endfunction

  // A marked snoop served at once is answered as a plain one, in a cycle
  // after the free of the entry it names has left
  function void serve_marked_at_once();
    tb_l2_lsu_snoop kept[$];
    foreach (waiting_marked[i]) begin
      if (waiting_marked[i].answer_at > board.cycle || free_pending(waiting_marked[i].entry)) begin
        kept.push_back(waiting_marked[i]);
      end else begin
        answer(waiting_marked[i], board.cycle + rng.range(1, knobs.release_max));
      end
    end
    waiting_marked = kept;
  endfunction

  // --------------------------------------------------------------------------
  // Grant rules seen at the ports
  // --------------------------------------------------------------------------

  function longint get_or(ref longint values[tb_l2_line_t], input tb_l2_line_t line, input longint fallback);
    return values.exists(line) ? values[line] : fallback;
  endfunction

  // A record lowered at cycle B stays low until a read of the line is sent
  // or a fill of it arrives from cycle B on.
  function void check_grant(int idx, tb_l2_line_t line, bit store_entry);
    longint decision;
    longint blocked;
    longint read_at;
    decision = board.cycle - 1;
    read_at  = get_or(last_read, line, -1);
    if (get_or(last_fill, line, -1) > read_at) read_at = get_or(last_fill, line, -1);
    if (!grant_enabled && decision > grant_off_cycle) begin
      fail($sformatf("entry %0d of line %h granted with ENABLE.GRANT clear", idx, line));
    end
    blocked = get_or(block_load, line, ready_cycle);
    if (blocked <= decision && read_at < blocked) begin
      fail($sformatf("entry %0d of line %h granted while the L1 record must be I (since cycle %0d)", idx, line,
                     blocked));
    end
    blocked = get_or(block_store, line, ready_cycle);
    if (store_entry && blocked <= decision && read_at < blocked) begin
      fail($sformatf("store entry %0d of line %h granted while the L1 record cannot be E/M (since cycle %0d)", idx,
                     line, blocked));
    end
    if (snoop_sent.exists(line) && snoop_sent[line] <= decision &&
        (line_snoop.exists(line) || get_or(snoop_done, line, -1) >= decision)) begin
      fail($sformatf("entry %0d of line %h granted while a snoop of the line sent in cycle %0d is in progress",
                     idx, line, snoop_sent[line]));
    end
    read_at = get_or(fill_acked, line, -1);
    if (fill_first.exists(line) && fill_first[line] <= decision &&
        (read_at < fill_first[line] || read_at > decision)) begin
      fail($sformatf("entry %0d of line %h granted while its fill from cycle %0d waits for the LSU's CompAck", idx,
                     line, fill_first[line]));
    end
  endfunction

  // An entry granted no later than cycle S whose free reached the L2 no
  // earlier than S-1, so that the mirror held it when a snoop at the LSU
  // port in cycle S was decided
  function int live_entry(tb_l2_line_t line, longint s, bit need_store);
    foreach (grants[i]) begin
      if (grants[i].line == line && grants[i].cycle <= s && (!need_store || grants[i].store) &&
          (grants[i].free_cycle < 0 || grants[i].free_cycle >= s - 1))
        return grants[i].idx;
    end
    return TB_L2_NONE;
  endfunction

  function bit granted_before(int idx, tb_l2_line_t line, longint s, bit need_store);
    foreach (grants[i]) begin
      if (grants[i].idx == idx && grants[i].line == line && grants[i].cycle < s && (!need_store || grants[i].store))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Flits from the L2
  // --------------------------------------------------------------------------

  function void take_credit(int channel, string what);
    if (l2_credits[channel] == 0) fail($sformatf("%s without a credit", what));
    else l2_credits[channel]--;
    return_due[channel].push_back(board.cycle + rng.range(1, knobs.credit_max));
  endfunction

  function void take_fill();
    tb_l2_lsu_read pending;
    int            txn;
    int            beat;
    txn  = vif.up_dat_txn;
    beat = vif.up_dat_beat;
    take_credit(TB_L2_UP_DATIN, "fill beat");
    if (txn >= TB_L2_READS || !reads[txn].busy || !reads[txn].req_sent || reads[txn].req_cycle >= board.cycle) begin
      fail($sformatf("fill beat for txn %0d, which has no read outstanding", txn));
      return;
    end
    pending = reads[txn];
    if (pending.beat_seen[beat]) begin
      fail($sformatf("fill txn %0d beat %0d twice", txn, beat));
      return;
    end
    if (!(vif.up_dat_grant inside {GRF_GRANT_S, GRF_GRANT_E}) && !vif.up_dat_error) begin
      fail($sformatf("fill of line %h with grant %0d", pending.line, vif.up_dat_grant));
    end
    if (pending.is_unique && vif.up_dat_grant != GRF_GRANT_E && !vif.up_dat_error) begin
      fail($sformatf("ReadUnique of line %h granted %0d", pending.line, vif.up_dat_grant));
    end
    if (vif.up_dat_error && vif.up_dat_data != '0) fail($sformatf("error fill of line %h with data", pending.line));

    if (!pending.beat_seen[0] && !pending.beat_seen[1]) begin
      pending.first_beat  = board.cycle;
      pending.grant       = vif.up_dat_grant;
      pending.error       = vif.up_dat_error;
      fill_first[pending.line] = board.cycle;
      first_beat_of[txn] = board.cycle;
      if (line_snoop.exists(pending.line)) begin
        fail($sformatf("fill of line %h while a snoop of it, id %0d, is out at the LSU", pending.line,
                       line_snoop[pending.line].id));
      end
      if (pending.home_read) begin
        if (pending.home == null || pending.home.beats_sent < 2 || pending.home.last_beat_cycle >= board.cycle) begin
          fail($sformatf("fill of line %h to the LSU before the home's fill reached the L2", pending.line));
        end else begin
          if (pending.home.error != vif.up_dat_error) begin
            fail($sformatf("fill of line %h: error %0d from the home passed on as %0d", pending.line,
                           pending.home.error, vif.up_dat_error));
          end
          if (!pending.home.error &&
              vif.up_dat_grant != (pending.home.grant == GRF_GRANT_S ? GRF_GRANT_S : GRF_GRANT_E)) begin
            fail($sformatf("fill of line %h: home grant %0d passed on as %0d", pending.line, pending.home.grant,
                           vif.up_dat_grant));
          end
        end
      end else if (pending.must_miss) begin
        fail($sformatf("read of line %h hit in the L2, which cannot hold the line", pending.line));
      end
    end else if (pending.grant != vif.up_dat_grant || pending.error != vif.up_dat_error) begin
      fail($sformatf("fill beats of line %h differ in grant or error", pending.line));
    end
    pending.beat_seen[beat]       = 1'b1;
    pending.data[256*beat+:256] = vif.up_dat_data;
    if (!(pending.beat_seen[0] && pending.beat_seen[1])) return;

    // Both beats in
    pending.filled    = 1'b1;
    pending.last_beat = board.cycle;
    fills_done++;
    if (!pending.home_read) begin
      hits++;
      board.count(GRF_L2_EV_HITS);
    end
    board.hit(pending.error ? "lsu_fill_error" : $sformatf("lsu_fill_grant_%0d_%s", pending.grant,
                                                        tb_l2_board::choose(pending.home_read, "miss", "hit")));
    if (pending.error) begin
      l1_state[pending.line] = GRF_MESI_I;
      block_store[pending.line] = board.cycle;
      if (!pending.is_unique) block_load[pending.line] = board.cycle;
    end else begin
      if (pending.data != board.latest(pending.line)) begin
        fail($sformatf("fill of line %h: data is not the latest data of the line", pending.line));
      end
      if (pending.grant == GRF_GRANT_E && !home.l2_owns(pending.line)) begin
        fail($sformatf("line %h granted E to the LSU while the home has not given the L2 a writable copy",
                       pending.line));
      end
      l1_state[pending.line] = pending.grant == GRF_GRANT_E ? GRF_MESI_E : GRF_MESI_S;
      l1_data[pending.line]   = pending.data;
      may_hold[pending.line]  = 1'b1;
      last_fill[pending.line] = pending.first_beat;
    end
    pending.compack_due = board.cycle + rng.range(knobs.compack_min, knobs.compack_max);
  endfunction

  function void take_wback();
    int txn;
    take_credit(TB_L2_UP_RSPIN, "WbAck");
    txn = vif.up_rspin_txn;
    if (txn < GRF_WBT_ENTRIES || !wbs[txn-GRF_WBT_ENTRIES].busy || wbs[txn-GRF_WBT_ENTRIES].state != WB_SENT ||
        wbs[txn-GRF_WBT_ENTRIES].beats_sent < 2) begin
      fail($sformatf("WbAck for txn %0d, which has no WriteBack with both beats sent", txn));
      return;
    end
    wbs[txn-GRF_WBT_ENTRIES].busy = 1'b0;
    block_load[wbs[txn-GRF_WBT_ENTRIES].line]  = board.cycle;
    block_store[wbs[txn-GRF_WBT_ENTRIES].line] = board.cycle;
    writebacks_acked++;
    board.count(GRF_L2_EV_WB_IN);
  endfunction

  function void take_snoop();
    tb_l2_lsu_snoop snoop;
    int             live;
    snoop           = new();
    snoop.id        = vif.up_snp_id;
    snoop.line      = vif.up_snp_addr;
    snoop.is_unique = vif.up_snp_opcode == GRF_SNP_UNIQUE;
    snoop.mark      = vif.up_snp_mark;
    snoop.entry     = vif.up_snp_entry;
    snoop.kind      = snoop.id >> GRF_L2_UP_SNP_IDX_W;
    snoop.arrive    = board.cycle;
    take_credit(TB_L2_UP_SNP, "snoop");
    snoops_taken++;
    note($sformatf("snoop id %0d opcode %0d mark %0d entry %0d line %h", snoop.id, snoop.is_unique, snoop.mark,
                   snoop.entry, snoop.line));

    // Id and kind
    if (snoop.mark != (snoop.kind == GRF_L2_USNP_MARKED)) begin
      fail($sformatf("snoop id %0d of kind %0d with mark %0d", snoop.id, snoop.kind, snoop.mark));
    end
    if (snoop.mark && snoop.id % (1 << GRF_L2_UP_SNP_IDX_W) != snoop.entry) begin
      fail($sformatf("marked snoop id %0d names entry %0d", snoop.id, snoop.entry));
    end
    if (snoop.kind == GRF_L2_USNP_RECALL && !snoop.is_unique) fail("recall sent as SnpShared");
    if (snoop.kind > GRF_L2_USNP_RECALL) fail($sformatf("snoop id %0d of unknown kind", snoop.id));
    if (snoops.exists(snoop.id)) fail($sformatf("snoop id %0d reused before its answer", snoop.id));

    // The home's guarantees, given by the L2
    if (line_snoop.exists(snoop.line)) begin
      fail($sformatf("second snoop of line %h while id %0d is out", snoop.line, line_snoop[snoop.line].id));
    end
    foreach (reads[i]) begin
      if (reads[i].busy && reads[i].line == snoop.line && reads[i].first_beat >= 0) begin
        fail($sformatf("snoop of line %h while its fill waits for the LSU's CompAck", snoop.line));
      end
    end

    // Entry rules
    if (snoop.mark) begin
      if (!granted_before(snoop.entry, snoop.line, board.cycle, !snoop.is_unique)) begin
        fail($sformatf("marked %s of line %h for entry %0d, which was not granted %sfor it before", snoop.is_unique ?
                       "SnpUnique" : "SnpShared", snoop.line, snoop.entry,
                       tb_l2_board::choose(snoop.is_unique, "", "as a store entry ")));
      end
      home.marked_at_lsu(snoop.line);
      marked_taken++;
      board.count(GRF_L2_EV_PARKED);
      board.count(GRF_L2_EV_SNP_TO_LSU);
    end else begin
      live = live_entry(snoop.line, board.cycle, !snoop.is_unique);
      if (live != TB_L2_NONE) begin
        fail($sformatf("%s of line %h sent unmarked while entry %0d holds the line",
                       tb_l2_board::choose(snoop.kind == GRF_L2_USNP_RECALL, "recall",
                                           snoop.is_unique ? "SnpUnique" : "SnpShared"), snoop.line, live));
      end
      if (snoop.kind == GRF_L2_USNP_RECALL) begin
        recalls_taken++;
        board.count(GRF_L2_EV_RECALLS);
      end else begin
        board.count(GRF_L2_EV_SNP_TO_LSU);
        if (!snoop.is_unique && live_entry(snoop.line, board.cycle, 1'b0) != TB_L2_NONE)
          board.hit("l2_fwd_shared_load_entry");
      end
    end

    snoops[snoop.id]       = snoop;
    line_snoop[snoop.line] = snoop;
    last_snoop             = snoop;
    if (snoop.is_unique) may_hold[snoop.line] = 1'b0;
    if (snoop.kind == GRF_L2_USNP_RECALL) begin
      last_recall_line  = snoop.line;
      last_recall_cycle = board.cycle;
      last_recall_index = snoop.id % (1 << GRF_L2_UP_SNP_IDX_W);
    end
    snoop_sent[snoop.line] = board.cycle;
    block_store[snoop.line] = board.cycle;
    if (snoop.is_unique) block_load[snoop.line] = board.cycle;

    // Park, serve a marked snoop at once, or answer later
    if (snoop.mark) begin
      if (entries[snoop.entry].valid && entries[snoop.entry].line == snoop.line) begin
        snoop.parked                = 1'b1;
        entries[snoop.entry].parked = snoop;
        parked_taken++;
        if (knobs.release_on_park) entries[snoop.entry].release_at = board.cycle;
        board.hit(snoop.is_unique ? tb_l2_board::choose(entries[snoop.entry].store, "l2_park_unique_store",
                                                        "l2_park_unique_load") : "l2_park_shared_store");
      end else begin
        snoop.at_once = 1'b1;
        snoop.answer_at = board.cycle + knobs.at_once_hold;
        waiting_marked.push_back(snoop);
        board.hit("l2_marked_after_release");
      end
    end else begin
      snoop.answer_at = board.cycle + rng.range(knobs.answer_min, knobs.answer_max);
    end
  endfunction

  function void take_entry_answer();
    if (!ent_pending || !ent_sent || ent_sent_cycle >= board.cycle) begin
      fail("entry answer without an entry request");
      return;
    end
    if (vif.l2_ent_rsp_idx != ent_idx) begin
      fail($sformatf("entry answer names index %0d, the request %0d", vif.l2_ent_rsp_idx, ent_idx));
    end
    ent_pending    = 1'b0;
    ent_last_grant = vif.l2_ent_rsp_grant;
    ent_last_cycle = board.cycle;
    note($sformatf("entry %0d of line %h %s", ent_idx, ent_line, vif.l2_ent_rsp_grant ? "granted" : "refused"));
    if (!vif.l2_ent_rsp_grant) begin
      ent_refusals++;
      board.count(GRF_L2_EV_ENT_REFUSE);
      board.hit("entry_refused");
      return;
    end
    begin
      tb_l2_grant grant;
      check_grant(ent_idx, ent_line, ent_store);
      ent_grants++;
      board.count(GRF_L2_EV_ENT_GRANT);
      board.hit(entries[ent_idx].valid ? "entry_upgraded" :
                tb_l2_board::choose(ent_store, "entry_store", "entry_load"));
      grant       = new();
      grant.idx   = ent_idx;
      grant.line  = ent_line;
      grant.store = ent_store;
      grant.cycle = board.cycle;
      grants.push_back(grant);
      if (ent_keep) begin
        make_idx.push_back(ent_idx);
      end else if (!entries[ent_idx].valid) begin
        queue_free(ent_idx, board.cycle + 1);
      end
    end
  endfunction

  // The LSU makes or changes the entry in the cycle after the grant arrives
  function void make_entries();
    while (make_idx.size() > 0) begin
      int         idx;
      tb_l2_grant grant;
      idx   = make_idx.pop_front();
      grant = null;
      for (int i = grants.size() - 1; i >= 0 && grant == null; i--) if (grants[i].idx == idx) grant = grants[i];
      if (entries[idx].valid) begin
        entries[idx].store |= grant.store;
        continue;
      end
      entries[idx].valid      = 1'b1;
      entries[idx].releasing  = 1'b0;
      entries[idx].line       = grant.line;
      entries[idx].store      = grant.store;
      entries[idx].parked     = null;
      entries[idx].release_at = knobs.manual_release ? 64'h7FFF_FFFF_FFFF_FFFF :
          board.cycle + rng.range(knobs.entry_life_min, knobs.entry_life_max);
    end
  endfunction

  function void sample();
    // Credits the L2 returned in the previous cycle are usable now
    for (int ch = 0; ch < 3; ch++) if (credit_back[ch]) credits[ch]++;
    credit_back[TB_L2_UP_REQ] = vif.up_req_credit;
    credit_back[TB_L2_UP_RSP] = vif.up_rsp_credit;
    credit_back[TB_L2_UP_DAT] = vif.up_dat_credit;
    if (credits[TB_L2_UP_REQ] + credit_back[TB_L2_UP_REQ] > GRF_REQ_CREDITS)
      fail("REQ credit returned that the LSU never used");
    if (credits[TB_L2_UP_RSP] + credit_back[TB_L2_UP_RSP] > GRF_RSP_CREDITS)
      fail("RSP credit returned that the LSU never used");
    if (credits[TB_L2_UP_DAT] + credit_back[TB_L2_UP_DAT] > GRF_DAT_CREDITS)
      fail("DAT credit returned that the LSU never used");

    make_entries();
    resv_ok = vif.l2_resv_ok;
    if (!resv_ok && (marked_inflight > 0 || home.parked_old(0) > 0)) board.hit("l2_resv_low_parked");
    if (vif.up_dat_valid) take_fill();
    if (vif.up_rspin_valid) take_wback();
    if (vif.up_snp_valid) take_snoop();
    if (vif.l2_ent_rsp_valid) take_entry_answer();
  endfunction

  // --------------------------------------------------------------------------
  // Work of the cycle
  // --------------------------------------------------------------------------

  function void progress();
    // Unmarked snoops answered when due
    foreach (snoops[id]) begin
      if (!snoops[id].mark && !snoops[id].decided && board.cycle >= snoops[id].answer_at) begin
        answer(snoops[id], board.cycle);
        if (board.cycle - snoops[id].arrive > answer_worst) answer_worst = int'(board.cycle - snoops[id].arrive);
      end
    end

    // Releases
    serve_marked_at_once();
    foreach (entries[i]) begin
      if (ent_pending && ent_idx == i) continue;

      // An entry whose grant arrived this cycle is changed in the next one,
      // so it is not released in between
      if (i inside {make_idx}) continue;
      if (entries[i].valid && board.cycle >= entries[i].release_at) begin
        if (entries[i].parked == null) release_now(i);
        else if (release_gate()) release_now(i);
      end
    end

    // CompAcks when due
    foreach (reads[i]) begin
      if (reads[i].busy && reads[i].filled && !reads[i].compack_queued && board.cycle >= reads[i].compack_due) begin
        tb_l2_up_flit flit;
        flit        = new_flit(TB_L2_UP_RSP, board.cycle);
        flit.opcode = GRF_RSP_COMPACK;
        flit.id     = i;
        flit.line   = reads[i].line;
        flit.read   = reads[i];
        rsp_q.push_back(flit);
        reads[i].compack_queued = 1'b1;
      end
    end

    // WriteBacks leave the queue
    foreach (wbs[i]) begin
      if (wbs[i].busy && wbs[i].state == WB_QUEUED && board.cycle >= wbs[i].send_at) begin
        tb_l2_up_flit flit;
        flit        = new_flit(TB_L2_UP_REQ, board.cycle);
        flit.opcode = GRF_REQ_WRITEBACK;
        flit.txn    = wbs[i].txn;
        flit.line   = wbs[i].line;
        flit.wb     = wbs[i];
        req_q.push_back(flit);
        wbs[i].state = WB_SENT;
        for (int beat = 0; beat < 2; beat++) begin
          flit        = new_flit(TB_L2_UP_DAT, board.cycle + knobs.wb_beat_delay);
          flit.opcode = GRF_DAT_WB;
          flit.id     = wbs[i].txn;
          flit.beat   = beat;
          flit.data   = wbs[i].data[256*beat+:256];
          flit.line   = wbs[i].line;
          flit.wb     = wbs[i];
          dat_q.push_back(flit);
        end
      end
    end

    if (auto_run) random_work();

    // Entry requests that get no answer
    if (ent_pending && ent_sent && board.cycle - ent_sent_cycle == TB_L2_ENTRY_ANSWER_LIMIT) begin
      fail($sformatf("no answer to the entry request of index %0d in %0d cycles", ent_idx, TB_L2_ENTRY_ANSWER_LIMIT));
    end
  endfunction

  function void random_work();
    tb_l2_line_t line;
    if (pool.size() == 0) return;

    // Reads
    if (rng.chance(knobs.read_rate, 100) && free_read() != TB_L2_NONE) begin
      line = pool[rng.below(pool.size())];
      if (read_of(line) == null && wb_of(line) == null) begin
        if (state_of(line) == GRF_MESI_I) begin
          if (held_lines() < knobs.max_lines) void'(read(line, rng.chance(knobs.unique_share, 100)));
        end else if (state_of(line) == GRF_MESI_S && rng.chance(knobs.upgrade_share, 100)) begin
          void'(read(line, 1'b1));
        end
      end
    end

    // Stores
    if (rng.chance(knobs.store_rate, 100)) begin
      line = pool[rng.below(pool.size())];
      if (wb_of(line) == null && entry_of(line) == TB_L2_NONE) void'(store(line));
    end

    // Evictions
    if (rng.chance(knobs.evict_rate, 100) || held_lines() >= knobs.max_lines) begin
      line = pool[rng.below(pool.size())];
      void'(evict(line));
    end

    // Entry requests
    if (!ent_pending && rng.chance(knobs.entry_rate, 100)) begin
      int idx;
      int state;
      bit store_entry;
      line  = pool[rng.below(pool.size())];
      state = state_of(line);
      idx   = entry_of(line);
      store_entry = state inside {GRF_MESI_E, GRF_MESI_M} && rng.chance(knobs.store_entry_share, 100);
      if (idx != TB_L2_NONE) begin
        if (entries[idx].valid && !entries[idx].store && store_entry && !(idx inside {make_idx})) begin
          void'(request_entry(idx, line, 1'b1, 0, 1'b1));
        end
      end else if (state != GRF_MESI_I && wb_of(line) == null && entries_in_set(line) < GRF_MAX_PINNED) begin
        idx = rng.below(TB_L2_ENTRIES);
        for (int k = 0; k < TB_L2_ENTRIES; k++) begin
          if (entry_free((idx + k) % TB_L2_ENTRIES)) begin
            void'(request_entry((idx + k) % TB_L2_ENTRIES, line, store_entry, 0,
                                !rng.chance(knobs.unused_grant, 100)));
            break;
          end
        end
      end
    end
  endfunction

  // Entries on lines of one L1 set, for the LSU's own pin cap
  function int entries_in_set(tb_l2_line_t line);
    int count;
    count = 0;
    foreach (entries[i]) begin
      if ((entries[i].valid || entries[i].releasing) && entries[i].line[GRF_SET_W-1:0] == line[GRF_SET_W-1:0])
        count++;
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  function void drive_idle();
    vif.lsu_req_valid      = 1'b0;
    vif.lsu_req_opcode     = '0;
    vif.lsu_req_txn        = '0;
    vif.lsu_req_addr       = '0;
    vif.lsu_rsp_valid      = 1'b0;
    vif.lsu_rsp_opcode     = 1'b0;
    vif.lsu_rsp_resp       = '0;
    vif.lsu_rsp_id         = '0;
    vif.lsu_dat_valid      = 1'b0;
    vif.lsu_dat_kind       = 1'b0;
    vif.lsu_dat_id         = '0;
    vif.lsu_dat_beat       = 1'b0;
    vif.lsu_dat_data       = '0;
    vif.lsu_snp_credit     = 1'b0;
    vif.lsu_rspin_credit   = 1'b0;
    vif.lsu_datin_credit   = 1'b0;
    vif.lsu_ent_req_valid  = 1'b0;
    vif.lsu_ent_req_idx    = '0;
    vif.lsu_ent_req_line   = '0;
    vif.lsu_ent_req_store  = 1'b0;
    vif.lsu_ent_free_valid = 1'b0;
    vif.lsu_ent_free_idx   = '0;
  endfunction

  function void drive_garbage();
    vif.lsu_req_valid      = rng.chance(1, 2);
    vif.lsu_req_opcode     = 2'(rng.below(3));
    vif.lsu_req_txn        = 4'(rng.next());
    vif.lsu_req_addr       = 38'(rng.next());
    vif.lsu_rsp_valid      = rng.chance(1, 2);
    vif.lsu_rsp_opcode     = rng.chance(1, 2);
    vif.lsu_rsp_resp       = 3'(rng.below(5));
    vif.lsu_rsp_id         = 6'(rng.next());
    vif.lsu_dat_valid      = rng.chance(1, 2);
    vif.lsu_dat_kind       = rng.chance(1, 2);
    vif.lsu_dat_id         = 6'(rng.next());
    vif.lsu_dat_beat       = rng.chance(1, 2);
    vif.lsu_dat_data       = {4{rng.next()}};
    vif.lsu_snp_credit     = rng.chance(1, 2);
    vif.lsu_rspin_credit   = rng.chance(1, 2);
    vif.lsu_datin_credit   = rng.chance(1, 2);
    vif.lsu_ent_req_valid  = rng.chance(1, 2);
    vif.lsu_ent_req_idx    = 4'(rng.next());
    vif.lsu_ent_req_line   = 38'(rng.next());
    vif.lsu_ent_req_store  = rng.chance(1, 2);
    vif.lsu_ent_free_valid = rng.chance(1, 2);
    vif.lsu_ent_free_idx   = 4'(rng.next());
  endfunction

  // A WriteBack beat waits for its REQ flit, which may leave in the same
  // cycle, because the L2 drops a beat of a WriteBack it has not seen.
  function bit flit_ready(tb_l2_up_flit flit);
    if (flit.ready_at > board.cycle) return 1'b0;
    return !(flit.channel == TB_L2_UP_DAT && flit.wb != null && !flit.wb.req_sent);
  endfunction

  // First ready flit of a queue, marked ones first when asked
  function int pick(ref tb_l2_up_flit flits[$], input bit marked_first);
    if (marked_first) begin
      foreach (flits[i]) if (flits[i].marked && flit_ready(flits[i])) return i;
    end
    foreach (flits[i]) if (flit_ready(flits[i])) return i;
    return TB_L2_NONE;
  endfunction

  function void send_req();
    int           i;
    tb_l2_up_flit flit;
    if (credits[TB_L2_UP_REQ] == 0) return;
    i = pick(req_q, 1'b0);
    if (i == TB_L2_NONE) return;
    flit = req_q[i];
    req_q.delete(i);
    credits[TB_L2_UP_REQ]--;
    vif.lsu_req_valid  = 1'b1;
    vif.lsu_req_opcode = 2'(flit.opcode);
    vif.lsu_req_txn    = 4'(flit.txn);
    vif.lsu_req_addr   = flit.line;
    note($sformatf("REQ opcode %0d txn %0d line %h", flit.opcode, flit.txn, flit.line));
    if (flit.wb != null) flit.wb.req_sent = 1'b1;
    if (flit.read != null) begin
      flit.read.req_sent  = 1'b1;
      flit.read.req_cycle = board.cycle;
      flit.read.must_miss = !(may_hold.exists(flit.line) && may_hold[flit.line]);
      last_read[flit.line] = board.cycle;
    end
  endfunction

  function void send_rsp();
    int           i;
    tb_l2_up_flit flit;
    i = pick(rsp_q, 1'b1);
    if (i == TB_L2_NONE) return;
    flit = rsp_q[i];
    if (flit.marked ? credits[TB_L2_UP_RSP] == 0 : credits[TB_L2_UP_RSP] <= marked_inflight) return;
    rsp_q.delete(i);
    credits[TB_L2_UP_RSP]--;
    vif.lsu_rsp_valid  = 1'b1;
    vif.lsu_rsp_opcode = flit.opcode[0];
    vif.lsu_rsp_resp   = 3'(flit.resp);
    vif.lsu_rsp_id     = 6'(flit.id);
    note($sformatf("RSP opcode %0d resp %0d id %0d line %h", flit.opcode, flit.resp, flit.id, flit.line));
    if (flit.raw) return;
    if (flit.opcode == GRF_RSP_COMPACK) begin
      fill_acked[flit.line] = board.cycle;
      flit.read.busy = 1'b0;
      return;
    end
    flit.snoop.rsp_sent = 1'b1;
    if (flit.snoop.kind != GRF_L2_USNP_RECALL) begin
      snoop_answer[flit.line]       = flit.resp;
      snoop_answer_cycle[flit.line] = board.cycle;
    end
    if (flit.marked) begin
      marked_inflight--;
      marked_answer[flit.line] = board.cycle;
      if (flit.snoop.parked && flit.resp != GRF_SNPRESP_I_WB) home.expect_forward(flit.line, flit.resp);
      if (flit.snoop.parked) begin
        entries[flit.snoop.entry].parked = null;
        queue_free(flit.snoop.entry, board.cycle + rng.range(0, 3));
      end
    end
    if (!flit.snoop.has_data || flit.snoop.beats_sent == 2) finish_snoop(flit.snoop);
  endfunction

  function void send_dat();
    int           i;
    tb_l2_up_flit flit;
    if (credits[TB_L2_UP_DAT] == 0) return;
    i = pick(dat_q, 1'b1);
    if (i == TB_L2_NONE) return;
    flit = dat_q[i];
    dat_q.delete(i);
    credits[TB_L2_UP_DAT]--;
    vif.lsu_dat_valid = 1'b1;
    vif.lsu_dat_kind  = flit.opcode[0];
    vif.lsu_dat_id    = 6'(flit.id);
    vif.lsu_dat_beat  = flit.beat[0];
    vif.lsu_dat_data  = flit.data;
    if (flit.wb != null) begin
      flit.wb.beats_sent++;
    end else begin
      flit.snoop.beats_sent++;
      if (flit.snoop.beats_sent == 2 && flit.snoop.rsp_sent) finish_snoop(flit.snoop);
    end
  endfunction

  function void drive();
    drive_idle();
    send_req();
    send_rsp();
    send_dat();

    // Credits back to the L2
    for (int ch = 0; ch < 3; ch++) begin
      if (ch == TB_L2_UP_SNP && knobs.hold_snp_credits || starving[ch]) continue;
      if (return_due[ch].size() > 0 && return_due[ch][0] <= board.cycle) begin
        void'(return_due[ch].pop_front());
        l2_credits[ch]++;
        case (ch)
          TB_L2_UP_SNP:   vif.lsu_snp_credit = 1'b1;
          TB_L2_UP_RSPIN: vif.lsu_rspin_credit = 1'b1;
          default:        vif.lsu_datin_credit = 1'b1;
        endcase
      end
    end

    // Entry request and free
    if (ent_pending && !ent_sent && board.cycle >= ent_at) begin
      vif.lsu_ent_req_valid = 1'b1;
      vif.lsu_ent_req_idx   = 4'(ent_idx);
      vif.lsu_ent_req_line  = ent_line;
      vif.lsu_ent_req_store = ent_store;
      ent_sent              = 1'b1;
      ent_sent_cycle        = board.cycle;
      note($sformatf("entry request %0d line %h store %0d", ent_idx, ent_line, ent_store));
    end
    for (int i = 0; i < frees.size(); i++) begin
      if (frees[i].due <= board.cycle) begin
        int idx;
        idx = frees[i].idx;
        frees.delete(i);
        vif.lsu_ent_free_valid = 1'b1;
        vif.lsu_ent_free_idx   = 4'(idx);
        entries[idx].valid     = 1'b0;
        entries[idx].releasing = 1'b0;
        entries[idx].parked    = null;
        foreach (grants[k]) if (grants[k].idx == idx && grants[k].free_cycle < 0) grants[k].free_cycle = board.cycle;
        note($sformatf("entry free %0d", idx));
        break;
      end
    end
  endfunction

  function void update_starvation();
    for (int ch = 0; ch < 3; ch++) begin
      if (!knobs.starve[ch]) begin
        starving[ch] = 1'b0;
        continue;
      end
      if (board.cycle >= starve_switch[ch]) begin
        starving[ch]      = !starving[ch];
        starve_switch[ch] = board.cycle + (starving[ch] ?
            rng.range(knobs.starve_on / 2, knobs.starve_on * 3 / 2) :
            rng.range(knobs.starve_off / 2, knobs.starve_off * 3 / 2));
      end
    end
  endfunction

  function void step();
    update_starvation();
    sample();
    progress();
    drive();
  endfunction

endclass
