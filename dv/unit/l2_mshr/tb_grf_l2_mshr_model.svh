// ============================================================================
// tb_grf_l2_mshr_model.svh : reference model of the misses and write-backs
// ============================================================================

// ----------------------------------------------------------------------------
// Misses and trackers
// ----------------------------------------------------------------------------

typedef enum int {
  V_GONE,
  V_RECALL,
  V_SENT,
  V_EVICT
} vic_state_t;

typedef struct {
  bit                active;
  logic [LW-1:0]     line;
  bit                read_unique;
  logic [2:0]        way;
  vic_state_t        vic;
  logic [LW-1:0]     vic_line;
  bit                vic_dirty;
  bit                vic_busy;
  bit                ans_seen;
  bit                ans_data;
  bit                dat_seen;
  logic [1:0]        ans_idx;
  logic [2:0]        resp;
  bit                req_loaded;
  bit                req_sent;
  bit [1:0]          beats;
  logic [1:0]        grant;
  bit                error;
  logic [LINE_W-1:0] data;
  bit                fill_busy;
} miss_t;

typedef enum int {
  T_FREE,
  T_FILL,
  T_QUEUED,
  T_LOADED,
  T_SENT,
  T_DONE
} tracker_state_t;

typedef struct {
  tracker_state_t    state;
  logic [LW-1:0]     line;
  logic [LINE_W-1:0] data;
  bit                acked;
} tracker_t;

miss_t m_miss[MISSES];
bit m_compack[MISSES];  // owed until the CompAck has left RSP out
bit m_compack_taken[MISSES];
int m_compack_queued[MISSES];  // cycles left in the CompAck queue of grf_l2_coh
tracker_t m_wb[WBT];
int m_beat_queue[$];  // trackers whose REQ was taken, in order
bit m_beat_next;

// ----------------------------------------------------------------------------
// Scheduled inputs of the environment
// ----------------------------------------------------------------------------

typedef struct {
  int                due;
  int                idx;
  bit                beat;
  logic [1:0]        grant;
  bit                error;
  logic [BEAT_W-1:0] data;
} fill_beat_t;

typedef struct {
  int         due;
  int         idx;
  logic [2:0] resp;
  logic [1:0] line;
  bit         is_data;
} answer_t;

typedef struct {
  int                due;
  logic [1:0]        dest;
  logic [LINE_W-1:0] data;
  int                tracker;
  bit                keep;
} delivery_t;

typedef struct {
  int due;
  int tracker;
} wback_t;

fill_beat_t q_fill[$];
answer_t q_answer[$];
answer_t q_ansdat[$];
delivery_t q_deliver[$];
wback_t q_wback[$];

int cycle;
int errors;
int checks;
int last_progress;
string phase;

int stat_misses;
int stat_fills;
int stat_error_fills;
int stat_recalls;
int stat_writebacks;
int stat_cancels;
int stat_withdrawn;
int stat_left_at_check;
int stat_vic_reads;

function automatic void fail(string message);
  errors++;
  $error("cycle %0d (%s): %s", cycle, phase, message);
endfunction

function automatic void progress();
  last_progress = cycle;
endfunction

function automatic logic [LINE_W-1:0] random_line();
  logic [LINE_W-1:0] value;
  for (int word = 0; word < LINE_W / 32; word++) value[word*32+:32] = $urandom;
  return value;
endfunction

function automatic void model_reset();
  foreach (m_miss[index]) begin
    m_miss[index].active    = 0;
    m_miss[index].vic       = V_GONE;
    m_miss[index].vic_busy  = 0;
    m_miss[index].fill_busy = 0;
    m_compack[index]        = 0;
    m_compack_taken[index]  = 0;
    m_compack_queued[index] = 0;
  end
  foreach (m_wb[index]) begin
    m_wb[index].state = T_FREE;
    m_wb[index].acked = 0;
  end
  m_beat_queue.delete();
  m_beat_next = 0;
  q_fill.delete();
  q_answer.delete();
  q_ansdat.delete();
  q_deliver.delete();
  q_wback.delete();
  progress();
endfunction

// ----------------------------------------------------------------------------
// Views of the model
// ----------------------------------------------------------------------------

function automatic int slots_used();
  int used = 0;
  foreach (m_wb[index]) begin
    if (m_wb[index].state inside {T_FILL, T_QUEUED, T_LOADED, T_SENT}) used++;
  end
  return used;
endfunction

function automatic int lowest_free_tracker();
  foreach (m_wb[index]) begin
    if (m_wb[index].state == T_FREE) return index;
  end
  return -1;
endfunction

function automatic bit model_room();
  return lowest_free_tracker() >= 0 && slots_used() < SLOTS;
endfunction

function automatic int tracker_of(logic [LW-1:0] line);
  foreach (m_wb[index]) begin
    if (m_wb[index].state != T_FREE && m_wb[index].line == line) return index;
  end
  return -1;
endfunction

function automatic bit fill_ready(int idx);
  return m_miss[idx].active && m_miss[idx].beats == 2'b11 && !m_miss[idx].error &&
         m_miss[idx].vic == V_GONE;
endfunction

function automatic bit error_ready(int idx);
  return m_miss[idx].active && m_miss[idx].beats == 2'b11 && m_miss[idx].error &&
         m_miss[idx].vic == V_GONE;
endfunction

// Line used by any miss, victim or tracker
function automatic bit line_in_use(logic [LW-1:0] line);
  foreach (m_miss[index]) begin
    if (m_miss[index].active && m_miss[index].line == line) return 1;
    if (m_miss[index].active && m_miss[index].vic != V_GONE && m_miss[index].vic_line == line)
      return 1;
  end
  return tracker_of(line) >= 0;
endfunction

function automatic bit model_idle();
  foreach (m_miss[index]) begin
    if (m_miss[index].active || m_compack[index]) return 0;
  end
  foreach (m_wb[index]) begin
    if (m_wb[index].state != T_FREE) return 0;
  end
  return q_fill.size() == 0 && q_answer.size() == 0 && q_ansdat.size() == 0 &&
         q_wback.size() == 0 && q_deliver.size() == 0;
endfunction

// ----------------------------------------------------------------------------
// Busy answers of t2, from the state seen by the op in t1
// ----------------------------------------------------------------------------

// A WriteBack counts as sent from the cycle its REQ flit is taken
function automatic bit wb_taken_now(int tracker);
  return l2m_req_valid && l2c_req_ready && l2m_req_opcode == REQ_WRITEBACK &&
         l2m_req_txn[2:0] == 3'(tracker);
endfunction

typedef struct {
  bit              victim;
  bit              recall_out;
  logic [WAYS-1:0] reserved;
  bit              wbq_hit;
  bit              wbq_queued;
  int              tracker;
} answers_t;

function automatic answers_t t1_answers(bit valid, logic [LW-1:0] line, logic [9:0] set);
  answers_t answers;
  answers.victim     = 0;
  answers.recall_out = 0;
  answers.reserved   = '0;
  answers.wbq_hit    = 0;
  answers.wbq_queued = 0;
  answers.tracker    = -1;
  if (!valid) return answers;
  foreach (m_miss[index]) begin
    if (!m_miss[index].active) continue;
    if (m_miss[index].line[9:0] == set) answers.reserved[m_miss[index].way] = 1'b1;
    if (m_miss[index].vic != V_GONE && m_miss[index].vic_line == line) begin
      answers.victim = 1;
      if (m_miss[index].vic == V_SENT && !m_miss[index].ans_seen) answers.recall_out = 1;
    end
  end
  answers.tracker = tracker_of(line);
  if (answers.tracker >= 0) begin
    bit leaving = m_wb[answers.tracker].state == T_LOADED && wb_taken_now(answers.tracker);
    answers.wbq_hit    = 1;
    answers.wbq_queued = m_wb[answers.tracker].state inside {T_FILL, T_QUEUED, T_LOADED} && !leaving;
    if (leaving) stat_left_at_check++;
  end
  return answers;
endfunction
