// ============================================================================
// tb_grf_l2_mshr_env.svh : pipe, home, LSU and data models around grf_l2_mshr
// ============================================================================

// ----------------------------------------------------------------------------
// Knobs
// ----------------------------------------------------------------------------

int grant_pct;
int miss_pct;
int check_pct;
int max_misses;
int hot_sets;
int cancel_pct;
int wb_line_pct;
int vic_read_pct;
int error_pct;
int req_ready_pct;
int wbdat_ready_pct;
int compack_ready_pct;
int compack_queue_max;
bit allow_misses;

logic [9:0] set_pool[8];

function automatic void env_defaults();
  grant_pct         = 70;
  miss_pct          = 35;
  check_pct         = 40;
  max_misses        = MISSES;
  hot_sets          = 8;
  cancel_pct        = 30;
  wb_line_pct       = 10;
  vic_read_pct      = 0;
  error_pct         = 5;
  req_ready_pct     = 80;
  wbdat_ready_pct   = 80;
  compack_ready_pct = 80;
  compack_queue_max = 6;
  allow_misses      = 1;
  errors            = 0;
  checks            = 0;
  cycle             = 0;
  phase             = "reset";
  foreach (set_pool[index]) set_pool[index] = 10'($urandom);
endfunction

function automatic bit roll(int pct);
  return int'($urandom % 100) < pct;
endfunction

function automatic int between(int low, int high);
  return low + int'($urandom % (high - low + 1));
endfunction

// ----------------------------------------------------------------------------
// Pipe ops
// ----------------------------------------------------------------------------

typedef enum int {
  OP_IDLE,
  OP_NOISE,
  OP_FILL,
  OP_VIC,
  OP_MISS,
  OP_CHECK
} op_kind_t;

typedef struct {
  op_kind_t      kind;
  int            idx;
  logic [LW-1:0] line;
  bit            evict;
  bit            read_unique;
  answers_t      answers;
} op_t;

op_t           op_t0;
op_t           op_t1;
op_t           op_t2;
bit            pending_idx      [MISSES];
bit            hist_valid       [     4];
logic [LW-1:0] hist_line        [     4];
bit            flit_valid;
logic [   1:0] flit_opcode;
logic [   3:0] flit_txn;
logic [LW-1:0] flit_line;
int            held_tracker;
bit            expect_ev_miss;
bit            expect_ev_wb_out;
bit            ack_scheduled    [   WBT];
int            reset_cycle;

function automatic op_t idle_op();
  op_t op;
  op.kind        = OP_IDLE;
  op.idx         = 0;
  op.line        = '0;
  op.evict       = 0;
  op.read_unique = 0;
  op.answers     = t1_answers(0, '0, '0);
  return op;
endfunction

function automatic bit line_taken(logic [LW-1:0] line);
  if (line_in_use(line)) return 1;
  if (op_t0.kind == OP_MISS && op_t0.line == line) return 1;
  if (op_t1.kind == OP_MISS && op_t1.line == line) return 1;
  if (op_t2.kind == OP_MISS && op_t2.line == line) return 1;
  return 0;
endfunction

function automatic logic [LW-1:0] fresh_line(logic [9:0] set);
  logic [LW-1:0] line;
  do begin
    line = {28'($urandom), set};
  end while (line_taken(
      line
  ));
  return line;
endfunction

function automatic logic [LW-1:0] pick_check_line();
  int choices[$];
  if (roll(50)) begin
    foreach (m_wb[index]) if (m_wb[index].state != T_FREE) choices.push_back(index);
    if (choices.size() != 0) return m_wb[choices[$urandom%choices.size()]].line;
  end
  if (roll(50)) begin
    foreach (m_miss[index])
    if (m_miss[index].active && m_miss[index].vic != V_GONE) choices.push_back(index);
    if (choices.size() != 0) return m_miss[choices[$urandom%choices.size()]].vic_line;
  end
  return {28'($urandom), set_pool[$urandom%hot_sets]};
endfunction

function automatic int active_misses();
  int count = 0;
  foreach (m_miss[index]) count += m_miss[index].active || pending_idx[index];
  return count;
endfunction

// Op granted in t0 this cycle
function automatic op_t decide_t0();
  op_t op = idle_op();
  int free_idx[$];
  int busy_wb[$];
  l2p_fill_ready = 1'b0;
  l2p_vic_ready  = 1'b0;
  if (l2m_fill_valid && roll(grant_pct)) begin
    l2p_fill_ready = 1'b1;
    op.kind        = OP_FILL;
    op.idx         = l2m_fill_idx;
    op.line        = l2m_fill_line;
  end else if (l2m_vic_valid && roll(grant_pct)) begin
    l2p_vic_ready = 1'b1;
    op.kind       = OP_VIC;
    op.idx        = l2m_vic_idx;
    op.line       = l2m_vic_line;
    op.evict      = l2m_vic_evict;
  end else if (allow_misses && active_misses() < max_misses && roll(miss_pct)) begin
    foreach (m_miss[index])
    if (!m_miss[index].active && !pending_idx[index]) free_idx.push_back(index);
    op.kind = OP_MISS;
    op.idx = free_idx[$urandom%free_idx.size()];
    op.read_unique = roll(40);
    pending_idx[op.idx] = 1;
    // A read of a line whose WriteBack is out must wait for its WbAck
    foreach (m_wb[index]) if (m_wb[index].state != T_FREE) busy_wb.push_back(index);
    if (busy_wb.size() != 0 && roll(
            wb_line_pct
        ) && !line_taken_by_miss(
            m_wb[busy_wb[0]].line
        )) begin
      op.line = m_wb[busy_wb[0]].line;
    end else begin
      op.line = fresh_line(set_pool[$urandom%hot_sets]);
    end
  end else if (roll(check_pct)) begin
    op.kind = OP_CHECK;
    op.line = pick_check_line();
  end else if (roll(30)) begin
    op.kind = OP_NOISE;
    op.line = {28'($urandom), set_pool[$urandom%hot_sets]};
  end
  return op;
endfunction

function automatic bit line_taken_by_miss(logic [LW-1:0] line);
  foreach (m_miss[index]) begin
    if (m_miss[index].active && (m_miss[index].line == line ||
                                 (m_miss[index].vic != V_GONE && m_miss[index].vic_line == line)))
      return 1;
  end
  if (op_t1.kind == OP_MISS && op_t1.line == line) return 1;
  if (op_t2.kind == OP_MISS && op_t2.line == line) return 1;
  return 0;
endfunction

function automatic void drive_t1(op_t op);
  l2p_t1_valid = op.kind != OP_IDLE;
  l2p_t1_line = op.kind != OP_IDLE ? op.line : LW'({$urandom, $urandom});
  l2p_t1_set = l2p_t1_line[9:0];
  hist_valid[cycle%4] = l2p_t1_valid;
  hist_line[cycle%4] = l2p_t1_line;
endfunction

// ----------------------------------------------------------------------------
// t2 decisions
// ----------------------------------------------------------------------------

typedef struct {
  bit            miss;
  bit            vic;
  logic [1:0]    vic_out;
  bit            claim;
  bit            keep;
  logic [LW-1:0] claim_line;
  bit            cancel;
  int            cancel_tracker;
  bit            fill_done;
  bit            fill_held;
  logic [1:0]    miss_vic;
  logic [LW-1:0] miss_vic_line;
  bit            vic_dirty;
  logic [2:0]    miss_way;
} decision_t;

decision_t dec;

function automatic void schedule_recall_answer(int idx);
  answer_t answer;
  logic [2:0] resp;
  int pick = int'($urandom % 100);
  resp             = pick < 35 ? RESP_I : pick < 75 ? RESP_I_D : RESP_I_WB;
  m_miss[idx].resp = resp;
  answer.idx       = idx;
  answer.resp      = resp;
  answer.line      = 2'($urandom);
  answer.is_data   = 0;
  answer.due       = cycle + between(3, 25);
  q_answer.push_back(answer);
  if (resp == RESP_I_D) begin
    answer.is_data = 1;
    answer.due     = cycle + between(2, 30);
    q_ansdat.push_back(answer);
  end
  if (resp == RESP_I_WB) m_miss[idx].vic_dirty = 1;
  stat_recalls++;
endfunction

function automatic void decide_t2(op_t op);
  dec                  = '{default: 0};
  l2p_t2_miss_valid    = 1'b0;
  l2p_t2_miss_idx      = 3'($urandom);
  l2p_t2_miss_line     = LW'({$urandom, $urandom});
  l2p_t2_miss_unique   = 1'($urandom);
  l2p_t2_miss_way      = 3'($urandom);
  l2p_t2_miss_vic      = 2'($urandom);
  l2p_t2_miss_vic_line = LW'({$urandom, $urandom});
  l2p_t2_vic_valid     = 1'b0;
  l2p_t2_vic_idx       = 3'($urandom);
  l2p_t2_vic_out       = 2'($urandom);
  l2p_t2_wbb_claim     = 1'b0;
  l2p_t2_wbb_dirty     = 1'($urandom);
  l2p_t2_wbq_cancel    = 1'b0;
  l2p_t2_fill_done     = 1'b0;
  l2p_t2_fill_idx      = 3'($urandom);

  case (op.kind)
    OP_FILL: begin
      checks++;
      if (l2m_t2_fill_data !== m_miss[op.idx].data) begin
        fail($sformatf("fill line of miss %0d differs", op.idx));
      end
      if (roll(15)) begin
        dec.fill_held = 1;
      end else begin
        dec.fill_done    = 1;
        l2p_t2_fill_done = 1'b1;
        l2p_t2_fill_idx  = 3'(op.idx);
      end
    end

    OP_VIC: begin
      int pick = int'($urandom % 100);
      bit data = m_miss[op.idx].vic_dirty || (op.evict && m_miss[op.idx].resp == RESP_I_D);
      dec.vic = 1;
      if (op.evict) begin
        dec.vic_out = pick < 80 ? VIC_GONE : VIC_RECALL;
      end else begin
        dec.vic_out = pick < 60 ? VIC_SENT : pick < 85 ? VIC_GONE : VIC_RECALL;
      end
      // A victim with data needs a write-back buffer entry, or it is held
      if (dec.vic_out == VIC_GONE && data && !l2m_wbb_room) dec.vic_out = VIC_RECALL;
      if (dec.vic_out == VIC_GONE && (data || roll(20))) begin
        dec.claim      = 1;
        dec.keep       = data;
        dec.claim_line = m_miss[op.idx].vic_line;
      end
      l2p_t2_vic_valid = 1'b1;
      l2p_t2_vic_idx   = 3'(op.idx);
      l2p_t2_vic_out   = dec.vic_out;
    end

    OP_MISS: begin
      int pick = int'($urandom % 100);
      logic [WAYS-1:0] free_ways = ~op.answers.reserved;
      dec.vic_dirty = roll(50);
      dec.miss_vic = pick < 25 ? VIC_NONE : pick < 55 ? VIC_GONE : pick < 80 ? VIC_RECALL : VIC_SENT;
      if (dec.miss_vic == VIC_GONE && dec.vic_dirty && !l2m_wbb_room) dec.miss_vic = VIC_NONE;
      // Held when every way of the set is reserved
      if (free_ways != '0) begin
        do dec.miss_way = 3'($urandom); while (!free_ways[dec.miss_way]);
        dec.miss = 1;
        dec.miss_vic_line = dec.miss_vic == VIC_NONE ? LW'(0) : fresh_line(op.line[9:0]);

        // A dirty victim on the line of a read still to be sent. The claim holds
        // the read from the next cycle, so the full REQ flop is kept this cycle
        // to avoid loading the read in the claiming pass.
        if (dec.miss_vic == VIC_GONE && dec.vic_dirty && l2m_req_valid && roll(vic_read_pct)) begin
          foreach (m_miss[index]) begin
            if (m_miss[index].active && !m_miss[index].req_loaded && !m_miss[index].req_sent &&
                m_miss[index].line[9:0] == op.line[9:0] && tracker_of(m_miss[index].line) < 0) begin
              dec.miss_vic_line = m_miss[index].line;
              l2c_req_ready     = 1'b0;
              stat_vic_reads++;
            end
          end
        end
        l2p_t2_miss_valid = 1'b1;
        l2p_t2_miss_idx = 3'(op.idx);
        l2p_t2_miss_line = op.line;
        l2p_t2_miss_unique = op.read_unique;
        l2p_t2_miss_way = dec.miss_way;
        l2p_t2_miss_vic = dec.miss_vic;
        l2p_t2_miss_vic_line    = dec.miss_vic == VIC_NONE ? LW'({$urandom, $urandom}) :
                                                             dec.miss_vic_line;
        if (dec.miss_vic == VIC_GONE && (dec.vic_dirty || roll(20))) begin
          dec.claim      = 1;
          dec.keep       = dec.vic_dirty;
          dec.claim_line = dec.miss_vic_line;
        end
      end
    end

    OP_CHECK: begin
      if (op.answers.wbq_queued && roll(cancel_pct)) begin
        checks++;
        if (l2m_t2_wbb_data !== m_wb[op.answers.tracker].data) begin
          fail($sformatf("queued WriteBack line of tracker %0d differs", op.answers.tracker));
        end
        dec.cancel         = 1;
        dec.cancel_tracker = op.answers.tracker;
        l2p_t2_wbq_cancel  = 1'b1;
      end
    end

    default: ;
  endcase

  if (dec.claim) begin
    l2p_t2_wbb_claim = 1'b1;
    l2p_t2_wbb_dirty = dec.keep;
  end
endfunction

// ----------------------------------------------------------------------------
// Home, LSU and data array inputs
// ----------------------------------------------------------------------------

int deliver_tracker;
bit deliver_keep;

function automatic void drive_inputs();
  int pick;

  l2c_req_ready     = roll(req_ready_pct);
  l2c_wbdat_ready   = roll(wbdat_ready_pct);
  l2c_compack_ready = roll(compack_ready_pct);

  // A CompAck taken waits in the queue of grf_l2_coh, and its txn is free
  // once the queue has sent it
  foreach (m_compack_queued[index]) begin
    if (m_compack_taken[index] && m_compack_queued[index] == 0) begin
      m_compack[index]       = 0;
      m_compack_taken[index] = 0;
    end
    l2c_compack_owed[index] = m_compack_queued[index] > 0;
  end

  // One fill beat a cycle, the earliest due
  l2c_fill_valid    = 1'b0;
  l2c_fill_txn      = 4'($urandom);
  l2c_fill_beat     = 1'($urandom);
  l2c_fill_grant    = 2'($urandom);
  l2c_fill_error    = 1'($urandom);
  l2c_fill_data     = {8{$urandom}};
  pick              = -1;
  foreach (q_fill[index]) begin
    if (q_fill[index].due <= cycle && (pick < 0 || q_fill[index].due < q_fill[pick].due))
      pick = index;
  end
  if (pick >= 0) begin
    l2c_fill_valid = 1'b1;
    l2c_fill_txn   = {1'b0, 3'(q_fill[pick].idx)};
    l2c_fill_beat  = q_fill[pick].beat;
    l2c_fill_grant = q_fill[pick].grant;
    l2c_fill_error = q_fill[pick].error;
    l2c_fill_data  = q_fill[pick].data;
    q_fill.delete(pick);
  end

  // WbAck
  l2c_wback_valid = 1'b0;
  l2c_wback_txn   = 4'($urandom);
  foreach (q_wback[index]) begin
    if (q_wback[index].due <= cycle) begin
      l2c_wback_valid = 1'b1;
      l2c_wback_txn   = {1'b1, 3'(q_wback[index].tracker)};
      q_wback.delete(index);
      break;
    end
  end

  // Answers to recalls, and answers of other kinds that the unit ignores
  l2u_ans_valid = 1'b0;
  l2u_ans_kind  = 2'($urandom);
  l2u_ans_idx   = 4'($urandom);
  l2u_ans_resp  = 3'($urandom);
  foreach (q_answer[index]) begin
    if (q_answer[index].due <= cycle) begin
      l2u_ans_valid = 1'b1;
      l2u_ans_kind  = USNP_RECALL;
      l2u_ans_idx   = 4'(q_answer[index].idx);
      l2u_ans_resp  = q_answer[index].resp;
      q_answer.delete(index);
      break;
    end
  end
  if (!l2u_ans_valid && roll(10)) begin
    l2u_ans_valid = 1'b1;
    l2u_ans_kind  = roll(50) ? USNP_HOME : USNP_MARKED;
  end
  l2u_ansdat_valid = 1'b0;
  l2u_ansdat_kind  = 2'($urandom);
  l2u_ansdat_idx   = 4'($urandom);
  l2u_ansdat_line  = 2'($urandom);
  foreach (q_ansdat[index]) begin
    if (q_ansdat[index].due <= cycle) begin
      l2u_ansdat_valid = 1'b1;
      l2u_ansdat_kind  = USNP_RECALL;
      l2u_ansdat_idx   = 4'(q_ansdat[index].idx);
      l2u_ansdat_line  = q_ansdat[index].line;
      q_ansdat.delete(index);
      break;
    end
  end
  if (!l2u_ansdat_valid && roll(10)) begin
    l2u_ansdat_valid = 1'b1;
    l2u_ansdat_kind  = roll(50) ? USNP_HOME : USNP_MARKED;
  end

  // Line of a claim two cycles ago, else lines for other units
  l2d_d2_valid    = 1'b0;
  l2d_d2_dest     = 2'($urandom);
  l2d_d2_tag      = 4'($urandom);
  l2d_d2_data     = random_line();
  deliver_tracker = -1;
  deliver_keep    = 0;
  if (q_deliver.size() != 0 && q_deliver[0].due == cycle) begin
    l2d_d2_valid    = 1'b1;
    l2d_d2_dest     = DEST_WBB;
    l2d_d2_data     = q_deliver[0].data;
    deliver_tracker = q_deliver[0].tracker;
    deliver_keep    = q_deliver[0].keep;
    q_deliver.pop_front();
  end else if (roll(20)) begin
    l2d_d2_valid = 1'b1;
    while (l2d_d2_dest == DEST_WBB) l2d_d2_dest = 2'($urandom);
  end
endfunction

function automatic void drive_idle();
  op_t0 = idle_op();
  op_t1 = idle_op();
  op_t2 = idle_op();
  foreach (pending_idx[index]) pending_idx[index] = 0;
  l2p_fill_ready = 1'b0;
  l2p_vic_ready  = 1'b0;
  drive_t1(op_t1);
  decide_t2(op_t2);
  l2c_req_ready     = 1'b0;
  l2c_wbdat_ready   = 1'b0;
  l2c_compack_ready = 1'b0;
  l2c_compack_owed  = '0;
  l2c_fill_valid    = 1'b0;
  l2c_wback_valid   = 1'b0;
  l2u_ans_valid     = 1'b0;
  l2u_ansdat_valid  = 1'b0;
  l2d_d2_valid      = 1'b0;
  flit_valid        = 0;
  held_tracker      = -1;
  expect_ev_miss    = 0;
  expect_ev_wb_out  = 0;
  foreach (ack_scheduled[index]) ack_scheduled[index] = 0;
endfunction

// ----------------------------------------------------------------------------
// Observation of the outputs after the last edge
// ----------------------------------------------------------------------------

function automatic void observe();
  int idx;
  int tracker;
  bit held;
  answers_t want;

  // A REQ flit stays offered until it is taken, except a WriteBack that the
  // op now in t2 found unsent. That flit is held back in t2, and a cancel in
  // t2 withdraws it.
  held = flit_valid && flit_opcode == REQ_WRITEBACK && op_t2.answers.wbq_queued &&
         op_t2.answers.tracker == int'(flit_txn[2:0]);
  if (flit_valid && l2m_req_valid &&
      {l2m_req_opcode, l2m_req_txn, l2m_req_line} !== {flit_opcode, flit_txn, flit_line}) begin
    fail("REQ flit changed before it was taken");
  end
  if (flit_valid && !l2m_req_valid && !held) fail("REQ flit dropped before it was taken");

  // A REQ first offered now. A WriteBack loaded in the t1 cycle of an op on
  // its line is first offered in t3.
  if (l2m_req_valid && !flit_valid) begin
    flit_valid  = 1;
    flit_opcode = l2m_req_opcode;
    flit_txn    = l2m_req_txn;
    flit_line   = l2m_req_line;
    if (l2m_req_opcode == REQ_WRITEBACK) begin
      tracker = l2m_req_txn[2:0];
      if (m_wb[tracker].state != T_QUEUED || m_wb[tracker].line !== l2m_req_line) begin
        fail($sformatf(
             "WriteBack of tracker %0d loaded in state %s", tracker, m_wb[tracker].state.name()));
      end
      // Loaded in the t2 cycle of a pass, it could no longer be cancelled
      if (hist_valid[(cycle-2)%4] && hist_line[(cycle-2)%4] == l2m_req_line &&
          held_tracker != tracker)
        fail("WriteBack loaded in the t2 cycle of a pass on its line");
      m_wb[tracker].state = T_LOADED;
    end else begin
      idx = l2m_req_txn[2:0];
      if (l2m_req_txn[3] || !m_miss[idx].active || m_miss[idx].req_loaded || m_compack[idx]) begin
        fail($sformatf("read of miss %0d loaded out of turn", idx));
      end else if (l2m_req_line !== m_miss[idx].line ||
                   l2m_req_opcode !== (m_miss[idx].read_unique ? REQ_RD_UNIQUE : REQ_RD_SHARED)) begin
        fail($sformatf("read of miss %0d has wrong fields", idx));
      end
      m_miss[idx].req_loaded = 1;
    end
  end

  // Busy answers of the op now in t2
  want = op_t2.answers;
  if ({l2m_t2_victim, l2m_t2_recall_out, l2m_t2_reserved, l2m_t2_wbq_hit, l2m_t2_wbq_queued} !==
      {want.victim, want.recall_out, want.reserved, want.wbq_hit, want.wbq_queued}) begin
    fail($sformatf(
         "t2 answers victim %b recall %b reserved %b hit %b queued %b, expected %b %b %b %b %b",
         l2m_t2_victim,
         l2m_t2_recall_out,
         l2m_t2_reserved,
         l2m_t2_wbq_hit,
         l2m_t2_wbq_queued,
         want.victim,
         want.recall_out,
         want.reserved,
         want.wbq_hit,
         want.wbq_queued
         ));
  end
  checks++;
  if (l2m_wbb_room !== model_room())
    fail($sformatf("room %b, expected %b", l2m_wbb_room, model_room()));
  if (l2m_ev_miss !== expect_ev_miss || l2m_ev_wb_out !== expect_ev_wb_out) fail("event pulses");
  if (l2m_fill_beat_ready !== 1'b1 && cycle > reset_cycle + 1) fail("fill beat not ready");

  // A fill is offered with both beats in, no error and its victim gone
  if (l2m_fill_valid) begin
    idx = l2m_fill_idx;
    if (!fill_ready(idx) || m_miss[idx].fill_busy)
      fail($sformatf("fill of miss %0d offered early", idx));
    else if (l2m_fill_line !== m_miss[idx].line || l2m_fill_way !== m_miss[idx].way ||
             l2m_fill_grant !== m_miss[idx].grant)
      fail($sformatf("fill offer of miss %0d has wrong fields", idx));
  end

  // A victim pass is offered for a recall or an eviction still to come
  if (l2m_vic_valid) begin
    idx = l2m_vic_idx;
    if (!m_miss[idx].active || m_miss[idx].vic_busy ||
        m_miss[idx].vic != (l2m_vic_evict ? V_EVICT : V_RECALL)) begin
      fail($sformatf("victim pass of miss %0d offered in state %s", idx, m_miss[idx].vic.name()));
    end else if (l2m_vic_line !== m_miss[idx].vic_line || l2m_vic_way !== m_miss[idx].way) begin
      fail($sformatf("victim offer of miss %0d has wrong fields", idx));
    end else if (l2m_vic_evict && (l2m_vic_ans_valid !== (m_miss[idx].ans_data && m_miss[idx].dat_seen) ||
                                   (l2m_vic_ans_valid && l2m_vic_ans_idx !== m_miss[idx].ans_idx))) begin
      fail($sformatf("eviction offer of miss %0d names the wrong answer line", idx));
    end
  end

  // Error fill to the LSU; the miss is freed and owes its CompAck
  if (l2m_err_valid) begin
    idx = l2m_err_txn[2:0];
    if (l2m_err_txn[3] || !error_ready(idx) || l2m_err_line !== m_miss[idx].line) begin
      fail($sformatf("error fill of miss %0d out of turn", idx));
    end else begin
      m_miss[idx].active = 0;
      m_compack[idx]     = 1;
      stat_error_fills++;
      progress();
    end
  end

  if (l2m_compack_valid && (l2m_compack_txn[3] || !m_compack[l2m_compack_txn[2:0]])) begin
    fail($sformatf("CompAck of txn %h not owed", l2m_compack_txn));
  end
endfunction

// ----------------------------------------------------------------------------
// Model step at the coming edge
// ----------------------------------------------------------------------------

function automatic void step(bit fill_grant, bit vic_grant, op_t granted);
  int                      claim_tracker = lowest_free_tracker();
  int                      idx;
  int                      tracker;
  fill_beat_t              beat;
  wback_t                  wback;
  delivery_t               delivery;
  logic       [LINE_W-1:0] half;

  expect_ev_miss   = 0;
  expect_ev_wb_out = 0;

  // REQ flit
  if (l2m_req_valid && l2c_req_ready) begin
    progress();
    flit_valid = 0;
    if (l2m_req_opcode == REQ_WRITEBACK) begin
      tracker = l2m_req_txn[2:0];
      if (m_wb[tracker].state != T_LOADED)
        fail($sformatf(
             "WriteBack of tracker %0d sent in state %s", tracker, m_wb[tracker].state.name()));
      if (op_t2.answers.wbq_queued && op_t2.answers.tracker == tracker)
        fail($sformatf("WriteBack of tracker %0d sent after an op in t2 found it unsent", tracker));
      m_wb[tracker].state = T_SENT;
      m_beat_queue.push_back(tracker);
      expect_ev_wb_out = 1;
      stat_writebacks++;
      if (roll(5)) begin
        wback.due     = cycle + between(1, 6);
        wback.tracker = tracker;
        q_wback.push_back(wback);
        ack_scheduled[tracker] = 1;
      end
    end else begin
      idx = l2m_req_txn[2:0];
      if (tracker_of(m_miss[idx].line) >= 0)
        fail($sformatf("read of miss %0d sent behind a WriteBack", idx));
      if (m_compack[idx]) fail($sformatf("read of miss %0d sent before the last CompAck", idx));
      if (m_miss[idx].req_sent) fail($sformatf("read of miss %0d sent twice", idx));
      m_miss[idx].req_sent = 1;
      m_miss[idx].data     = random_line();
      expect_ev_miss       = 1;
      stat_misses++;
      beat.idx = idx;
      beat.grant = m_miss[idx].read_unique ?
          (roll(50) ? GRANT_E : GRANT_M) : (roll(50) ? GRANT_S : GRANT_E);
      beat.error = roll(error_pct);
      for (int part = 0; part < 2; part++) begin
        beat.beat = part;
        beat.data = m_miss[idx].data[part*BEAT_W+:BEAT_W];
        beat.due  = cycle + between(4, 40);
        q_fill.push_back(beat);
      end
    end
  end

  // CompAck
  foreach (m_compack_queued[index]) begin
    if (m_compack_queued[index] > 0) m_compack_queued[index]--;
  end
  if (l2m_compack_valid && l2c_compack_ready) begin
    idx = l2m_compack_txn[2:0];
    m_compack_taken[idx]  = 1;
    m_compack_queued[idx] = between(1, compack_queue_max);
    progress();
  end

  // WriteBack beats, in REQ order
  if (l2m_wbdat_valid && l2c_wbdat_ready) begin
    progress();
    checks++;
    if (m_beat_queue.size() == 0) begin
      fail("WriteBack beat with no WriteBack sent");
    end else begin
      tracker = m_beat_queue[0];
      half    = m_wb[tracker].data >> (m_beat_next * BEAT_W);
      if (l2m_wbdat_txn !== {1'b1, 3'(tracker)} || l2m_wbdat_beat !== m_beat_next ||
          l2m_wbdat_data !== half[BEAT_W-1:0]) begin
        fail($sformatf(
             "WriteBack beat txn %h beat %0d, expected tracker %0d beat %0d",
             l2m_wbdat_txn,
             l2m_wbdat_beat,
             tracker,
             m_beat_next
             ));
      end
      if (m_beat_next) begin
        void'(m_beat_queue.pop_front());
        if (m_wb[tracker].acked) begin
          m_wb[tracker].state = T_FREE;
        end else begin
          m_wb[tracker].state = T_DONE;
          if (!ack_scheduled[tracker]) begin
            wback.due     = cycle + between(2, 30);
            wback.tracker = tracker;
            q_wback.push_back(wback);
            ack_scheduled[tracker] = 1;
          end
        end
      end
      m_beat_next = !m_beat_next;
    end
  end

  // WbAck
  if (l2c_wback_valid) begin
    tracker = l2c_wback_txn[2:0];
    ack_scheduled[tracker] = 0;
    if (m_wb[tracker].state == T_DONE) m_wb[tracker].state = T_FREE;
    else if (m_wb[tracker].state == T_SENT) m_wb[tracker].acked = 1;
    else fail($sformatf("WbAck for tracker %0d in state %s", tracker, m_wb[tracker].state.name()));
    if (m_wb[tracker].state == T_FREE) m_wb[tracker].acked = 0;
  end

  // Fill beat
  if (l2c_fill_valid) begin
    idx = l2c_fill_txn[2:0];
    m_miss[idx].beats[l2c_fill_beat] = 1;
    m_miss[idx].grant = l2c_fill_grant;
    m_miss[idx].error |= l2c_fill_error;
  end

  // Answers to recalls, in either order
  if (l2u_ans_valid && l2u_ans_kind == USNP_RECALL) begin
    idx = l2u_ans_idx[2:0];
    m_miss[idx].ans_seen = 1;
    m_miss[idx].ans_data = l2u_ans_resp == RESP_I_D;
  end
  if (l2u_ansdat_valid && l2u_ansdat_kind == USNP_RECALL) begin
    idx = l2u_ansdat_idx[2:0];
    m_miss[idx].dat_seen = 1;
    m_miss[idx].ans_idx = l2u_ansdat_line;
  end
  foreach (m_miss[index]) begin
    if (m_miss[index].active && m_miss[index].vic == V_SENT && m_miss[index].ans_seen &&
        (!m_miss[index].ans_data || m_miss[index].dat_seen)) begin
      m_miss[index].vic = V_EVICT;
      progress();
    end
  end

  // t2 cancel, victim line into its entry, claim, then the pass itself
  if (dec.cancel) begin
    if (m_wb[dec.cancel_tracker].state == T_LOADED) stat_withdrawn++;
    if (flit_valid && flit_opcode == REQ_WRITEBACK && int'(flit_txn[2:0]) == dec.cancel_tracker)
      flit_valid = 0;
    m_wb[dec.cancel_tracker].state = T_FREE;
    m_wb[dec.cancel_tracker].acked = 0;
    stat_cancels++;
    progress();
  end
  if (l2d_d2_valid && l2d_d2_dest == DEST_WBB && deliver_keep &&
      m_wb[deliver_tracker].state == T_FILL) begin
    m_wb[deliver_tracker].state = T_QUEUED;
  end
  if (dec.claim) begin
    delivery.due     = cycle + 2;
    delivery.dest    = DEST_WBB;
    delivery.data    = random_line();
    delivery.tracker = dec.keep ? claim_tracker : -1;
    delivery.keep    = dec.keep;
    q_deliver.push_back(delivery);
    if (dec.keep) begin
      m_wb[claim_tracker].state = T_FILL;
      m_wb[claim_tracker].line = dec.claim_line;
      m_wb[claim_tracker].data = delivery.data;
      m_wb[claim_tracker].acked = 0;
      ack_scheduled[claim_tracker] = 0;
    end
  end
  if (dec.miss) begin
    idx = op_t2.idx;
    m_miss[idx].active = 1;
    m_miss[idx].line = op_t2.line;
    m_miss[idx].read_unique = op_t2.read_unique;
    m_miss[idx].way = dec.miss_way;
    m_miss[idx].vic         = dec.miss_vic == VIC_RECALL ? V_RECALL :
                              dec.miss_vic == VIC_SENT ? V_SENT : V_GONE;
    m_miss[idx].vic_line = dec.miss_vic_line;
    m_miss[idx].vic_dirty = dec.vic_dirty;
    m_miss[idx].vic_busy = 0;
    m_miss[idx].ans_seen = 0;
    m_miss[idx].ans_data = 0;
    m_miss[idx].dat_seen = 0;
    m_miss[idx].req_loaded = 0;
    m_miss[idx].req_sent = 0;
    m_miss[idx].beats = 2'b00;
    m_miss[idx].error = 0;
    m_miss[idx].fill_busy = 0;
    if (dec.miss_vic == VIC_SENT) schedule_recall_answer(idx);
    progress();
  end
  if (dec.vic) begin
    idx = op_t2.idx;
    m_miss[idx].vic_busy = 0;
    if (dec.vic_out == VIC_GONE) begin
      m_miss[idx].vic = V_GONE;
    end else if (dec.vic_out == VIC_SENT) begin
      m_miss[idx].vic      = V_SENT;
      m_miss[idx].ans_seen = 0;
      m_miss[idx].ans_data = 0;
      m_miss[idx].dat_seen = 0;
      schedule_recall_answer(idx);
    end
    progress();
  end
  if (dec.fill_done) begin
    m_miss[op_t2.idx].active = 0;
    m_compack[op_t2.idx]     = 1;
    stat_fills++;
    progress();
  end
  if (dec.fill_held) m_miss[op_t2.idx].fill_busy = 0;
  if (op_t2.kind == OP_MISS) pending_idx[op_t2.idx] = 0;

  // t0 grants
  if (fill_grant) m_miss[granted.idx].fill_busy = 1;
  if (vic_grant) m_miss[granted.idx].vic_busy = 1;
endfunction

function automatic void check_idle();
  if (l2m_fill_valid || l2m_vic_valid || l2m_req_valid || l2m_wbdat_valid || l2m_compack_valid ||
      !l2m_wbb_room) begin
    fail($sformatf(
         "unit not idle after the drain: fill %b victim %b REQ %b beat %b CompAck %b room %b",
         l2m_fill_valid,
         l2m_vic_valid,
         l2m_req_valid,
         l2m_wbdat_valid,
         l2m_compack_valid,
         l2m_wbb_room
         ));
  end
endfunction

// ----------------------------------------------------------------------------
// Every cycle
// ----------------------------------------------------------------------------

always @(negedge clk) begin
  if (!rst_n) begin
    drive_idle();
    reset_cycle = cycle;
  end else begin
    bit fill_grant;
    bit vic_grant;

    op_t2 = op_t1;
    op_t1 = op_t0;
    observe();

    // The line in d2 reaches the t2 line of a queued WriteBack
    drive_inputs();
    #0.1;
    decide_t2(op_t2);
    drive_t1(op_t1);
    op_t1.answers = t1_answers(l2p_t1_valid, l2p_t1_line, l2p_t1_set);
    op_t0         = decide_t0();
    fill_grant    = l2p_fill_ready;
    vic_grant     = l2p_vic_ready;
    step(fill_grant, vic_grant, op_t0);

    held_tracker = (!l2m_req_valid && op_t2.answers.wbq_queued) ? op_t2.answers.tracker : -1;
    if (!model_idle() && cycle - last_progress > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles in %s", WATCHDOG_CYCLES, phase);
    end
  end
end

always @(posedge clk) cycle++;
