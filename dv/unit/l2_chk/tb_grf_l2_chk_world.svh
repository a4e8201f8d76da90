// ============================================================================
// tb_grf_l2_chk_world.svh : LSU, home and neighbour unit models
// ============================================================================

// ----------------------------------------------------------------------------
// Phases
// ----------------------------------------------------------------------------

// LSU read txn
localparam int RD_IDLE = 0;
localparam int RD_WAIT = 1;  // offered again after its timer
localparam int RD_QUEUED = 2;
localparam int RD_PIPE = 3;
localparam int RD_MISS = 4;
localparam int RD_ACK = 5;  // fill sent, CompAck after its timer

// LSU write-back txn
localparam int WB_IDLE = 0;
localparam int WB_BEATS = 1;  // REQ in, beats still coming
localparam int WB_QUEUED = 2;
localparam int WB_PIPE = 3;

// Home snoop slot
localparam int SN_IDLE = 0;
localparam int SN_FIRST = 1;
localparam int SN_FIRST_PIPE = 2;
localparam int SN_AT_LSU = 3;
localparam int SN_DONE = 4;
localparam int SN_DONE_PIPE = 5;
localparam int SN_LEAVING = 6;

// Marked snoop of an entry
localparam int PK_IDLE = 0;
localparam int PK_AT_LSU = 1;
localparam int PK_DONE = 2;
localparam int PK_DONE_PIPE = 3;

// Miss
localparam int MS_IDLE = 0;
localparam int MS_RECALL = 1;
localparam int MS_RECALL_PIPE = 2;
localparam int MS_RECALL_OUT = 3;
localparam int MS_EVICT = 4;
localparam int MS_EVICT_PIPE = 5;
localparam int MS_HOME = 6;
localparam int MS_FILL = 7;
localparam int MS_FILL_PIPE = 8;

// Write-back buffer entry of the L2
localparam int WQ_IDLE = 0;
localparam int WQ_QUEUED = 1;
localparam int WQ_SENT = 2;

// Entry request of the LSU
localparam int ER_IDLE = 0;
localparam int ER_WAIT = 1;  // sent, waiting for the answer

// Pipeline op kinds as the testbench sees them
localparam int OP_NONE = 0;
localparam int OP_FILL = 1;
localparam int OP_WB = 2;
localparam int OP_READ = 3;
localparam int OP_ENTRY = 4;
localparam int OP_SNOOP = 5;
localparam int OP_SNPDONE = 6;
localparam int OP_RECALL = 7;
localparam int OP_EVICT = 8;

// ----------------------------------------------------------------------------
// World state
// ----------------------------------------------------------------------------

// L1 state of each line (GRF_MESI_*)
int l1_state[LINES];

// Reference L2: line index, state and record of each way, PLRU of the set
int ref_line[SETS_USED][WAYS];
int ref_state[SETS_USED][WAYS];
int ref_inc[SETS_USED][WAYS];
logic [GRF_L2_PLRU_W-1:0] ref_plru[SETS_USED];

// LSU reads and write-backs
int rd_phase[TXNS];
int rd_line[TXNS];
bit rd_unique[TXNS];
int rd_timer[TXNS];
int wb_phase[TXNS];
int wb_line[TXNS];
int wb_timer[TXNS];

// Home snoops
int sn_phase[SLOTS];
int sn_line[SLOTS];
bit sn_unique[SLOTS];
int sn_resp[SLOTS];
bit sn_ans[SLOTS];
int sn_way[SLOTS];
int sn_timer[SLOTS];

// Marked snoops, by entry
int pk_phase[ENTRIES];
int pk_line[ENTRIES];
bit pk_unique[ENTRIES];
int pk_resp[ENTRIES];
bit pk_ans[ENTRIES];
int pk_timer[ENTRIES];
int pk_parked[ENTRIES];  // -1 until it reaches the LSU

// Misses, by read txn
int ms_phase[TXNS];
int ms_line[TXNS];
int ms_way[TXNS];
bit ms_unique[TXNS];
bit ms_upgrade[TXNS];
int ms_victim[TXNS];
bit ms_ans[TXNS];
int ms_timer[TXNS];
int ms_grant[TXNS];

// Write-back buffer of the L2
int wq_phase[WBB];
int wq_line[WBB];
int wq_timer[WBB];

// Claimed lines, freed by their timers
int rsp_timer[RSP_LINES];
int snpq_timer[SNPQ];
int ans_timer[ANS_LINES];

// LSU entries, the reference mirror, parked pins and frees in flight
bit ent_valid[ENTRIES];
int ent_line[ENTRIES];
bit ent_store[ENTRIES];
bit mir_valid[ENTRIES];
int mir_line[ENTRIES];
int mir_way[ENTRIES];
bit mir_store[ENTRIES];
bit pin_valid[ENTRIES];
int pin_set[ENTRIES];
int pin_way[ENTRIES];
bit park_pending[ENTRIES];
int free_timer[ENTRIES];  // cycle whose step applies the free, or 0

// Entry and free ports of the LSU
bit free_port_valid;
int free_port_idx;
bit req_port_valid;

// Entry request of the LSU
int er_phase;
int er_idx;
int er_line;
bit er_store;
int er_expect;
int er_answer_cycle;

// Knobs of the random run
bit random_on;
int p_read;
int p_wb;
int p_snoop;
int p_entry;
int p_free;
int p_evict;
int p_dirty;
int p_room;
int p_bad_entry;
bit en_grant;
bit home_grant_e;

// ----------------------------------------------------------------------------
// Lines
// ----------------------------------------------------------------------------

function automatic logic [LINE_W-1:0] line_addr(input int line);
  logic [LINE_W-SET_W-1:0] tag;
  tag = (LINE_W - SET_W)'(32'h100 + line / SETS_USED);
  return {tag, SET_LIST[line%SETS_USED]};
endfunction

function automatic int line_index(input logic [LINE_W-1:0] addr);
  for (int line = 0; line < LINES; line++) begin
    if (line_addr(line) == addr) return line;
  end
  return -1;
endfunction

function automatic int set_of(input int line);
  return line % SETS_USED;
endfunction

function automatic int set_index(input logic [SET_W-1:0] set);
  for (int index = 0; index < SETS_USED; index++) begin
    if (SET_LIST[index] == set) return index;
  end
  return -1;
endfunction

// Way of a line in the reference L2, or -1
function automatic int ref_way(input int line);
  int set = set_of(line);
  for (int way = 0; way < WAYS; way++) begin
    if (ref_state[set][way] != GRF_MESI_I && ref_line[set][way] == line) return way;
  end
  return -1;
endfunction

function automatic int rand_range(input int low, input int high);
  return low + int'($urandom_range(high - low));
endfunction

function automatic bit chance(input int percent);
  return int'($urandom_range(99)) < percent;
endfunction

// ----------------------------------------------------------------------------
// Busy state as the neighbour units keep it
// ----------------------------------------------------------------------------

function automatic bit coh_busy(input int line);
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (sn_line[slot] == line && sn_phase[slot] >= SN_AT_LSU && sn_phase[slot] <= SN_DONE_PIPE) return 1;
  end
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (pk_line[entry] == line && pk_phase[entry] != PK_IDLE) return 1;
  end
  return 0;
endfunction

function automatic bit any_snoop(input int line);
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (sn_line[slot] == line && sn_phase[slot] != SN_IDLE) return 1;
  end
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (pk_line[entry] == line && pk_phase[entry] != PK_IDLE) return 1;
  end
  return 0;
endfunction

function automatic bit mshr_victim(input int line);
  for (int miss = 0; miss < TXNS; miss++) begin
    if (ms_victim[miss] == line && ms_phase[miss] >= MS_RECALL && ms_phase[miss] <= MS_EVICT_PIPE) return 1;
  end
  return 0;
endfunction

function automatic bit mshr_recall_out(input int line);
  for (int miss = 0; miss < TXNS; miss++) begin
    if (ms_victim[miss] == line && ms_phase[miss] == MS_RECALL_OUT) return 1;
  end
  return 0;
endfunction

function automatic logic [WAYS-1:0] mshr_reserved(input int set);
  logic [WAYS-1:0] ways = '0;
  for (int miss = 0; miss < TXNS; miss++) begin
    if (ms_phase[miss] != MS_IDLE && set_of(ms_line[miss]) == set) ways[ms_way[miss]] = 1'b1;
  end
  return ways;
endfunction

function automatic bit wbq_hit(input int line, input bit queued_only);
  for (int entry = 0; entry < WBB; entry++) begin
    if (wq_line[entry] == line && wq_phase[entry] != WQ_IDLE && (!queued_only || wq_phase[entry] == WQ_QUEUED))
      return 1;
  end
  return 0;
endfunction

function automatic bit lsu_unacked(input int line);
  for (int txn = 0; txn < TXNS; txn++) begin
    if (rd_line[txn] == line && rd_phase[txn] == RD_ACK) return 1;
  end
  return 0;
endfunction

function automatic bit lsu_wbpend(input int line);
  for (int txn = 0; txn < TXNS; txn++) begin
    if (wb_line[txn] == line && wb_phase[txn] != WB_IDLE) return 1;
  end
  return 0;
endfunction

function automatic logic [WAYS-1:0] forward_ways(input int set);
  logic [WAYS-1:0] ways = '0;
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (sn_phase[slot] >= SN_AT_LSU && sn_phase[slot] <= SN_DONE_PIPE && sn_way[slot] >= 0 &&
        set_of(sn_line[slot]) == set)
      ways[sn_way[slot]] = 1'b1;
  end
  return ways;
endfunction

function automatic bit rsp_free();
  for (int index = 0; index < RSP_LINES; index++) if (rsp_timer[index] == 0) return 1;
  return 0;
endfunction

function automatic bit snpq_free();
  for (int index = 0; index < SNPQ; index++) if (snpq_timer[index] == 0) return 1;
  return 0;
endfunction

function automatic bit ans_free();
  for (int index = 0; index < ANS_LINES; index++) if (ans_timer[index] == 0) return 1;
  return 0;
endfunction

function automatic bit wbb_free();
  for (int entry = 0; entry < WBB; entry++) if (wq_phase[entry] == WQ_IDLE) return 1;
  return 0;
endfunction

// An LSU entry of the line
function automatic int entry_of(input int line);
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (ent_valid[entry] && ent_line[entry] == line) return entry;
  end
  return -1;
endfunction

// ----------------------------------------------------------------------------
// LSU answers
// ----------------------------------------------------------------------------

// The answer of the L1 to a snoop or recall, as in release 1.0
function automatic int lsu_answer(input int line, input bit is_unique);
  int answer;
  if (lsu_wbpend(line)) begin
    answer = GRF_SNPRESP_I_WB;
  end else if (is_unique) begin
    answer = (l1_state[line] == GRF_MESI_M) ? GRF_SNPRESP_I_D : GRF_SNPRESP_I;
    l1_state[line] = GRF_MESI_I;
  end else begin
    case (l1_state[line])
      GRF_MESI_M: answer = GRF_SNPRESP_S_D;
      GRF_MESI_E, GRF_MESI_S: answer = GRF_SNPRESP_S;
      default: answer = GRF_SNPRESP_I;
    endcase
    if (l1_state[line] != GRF_MESI_I) l1_state[line] = GRF_MESI_S;
  end
  return answer;
endfunction

function automatic bit has_data(input int answer);
  return answer == GRF_SNPRESP_I_D || answer == GRF_SNPRESP_S_D;
endfunction

// A parked snoop's answer is released and forwarded by grf_l2_coh. One
// served at once is answered to the home by its completion pass.
function automatic bit pk_released(input int entry);
  return pk_parked[entry] == 1 && pk_resp[entry] != GRF_SNPRESP_I_WB;
endfunction

// ----------------------------------------------------------------------------
// Reset of the world
// ----------------------------------------------------------------------------

task automatic world_reset();
  for (int line = 0; line < LINES; line++) l1_state[line] = GRF_MESI_I;
  for (int set = 0; set < SETS_USED; set++) begin
    for (int way = 0; way < WAYS; way++) begin
      ref_line[set][way]  = -1;
      ref_state[set][way] = GRF_MESI_I;
      ref_inc[set][way]   = GRF_L2_INC_I;
    end
    ref_plru[set] = '0;
  end
  for (int txn = 0; txn < TXNS; txn++) begin
    rd_phase[txn] = RD_IDLE;
    rd_line[txn]  = -1;
    wb_phase[txn] = WB_IDLE;
    wb_line[txn]  = -1;
    ms_phase[txn] = MS_IDLE;
    ms_line[txn]  = -1;
    ms_victim[txn] = -1;
  end
  for (int slot = 0; slot < SLOTS; slot++) begin
    sn_phase[slot] = SN_IDLE;
    sn_line[slot]  = -1;
    sn_way[slot]   = -1;
  end
  for (int entry = 0; entry < ENTRIES; entry++) begin
    pk_phase[entry]     = PK_IDLE;
    pk_line[entry]      = -1;
    ent_valid[entry]    = 0;
    mir_valid[entry]    = 0;
    pin_valid[entry]    = 0;
    park_pending[entry] = 0;
    free_timer[entry]   = 0;
  end
  for (int entry = 0; entry < WBB; entry++) begin
    wq_phase[entry] = WQ_IDLE;
    wq_line[entry]  = -1;
  end
  for (int index = 0; index < RSP_LINES; index++) rsp_timer[index] = 0;
  for (int index = 0; index < SNPQ; index++) snpq_timer[index] = 0;
  for (int index = 0; index < ANS_LINES; index++) ans_timer[index] = 0;
  er_phase = ER_IDLE;
  pipe_reset();
endtask

// ----------------------------------------------------------------------------
// Claims of shared resources
// ----------------------------------------------------------------------------

task automatic claim_rsp();
  for (int index = 0; index < RSP_LINES; index++) begin
    if (rsp_timer[index] == 0) begin
      rsp_timer[index] = rand_range(2, p_room);
      return;
    end
  end
  fail("response line claimed with none free");
endtask

task automatic claim_snpq();
  for (int index = 0; index < SNPQ; index++) begin
    if (snpq_timer[index] == 0) begin
      snpq_timer[index] = rand_range(1, p_room);
      return;
    end
  end
  fail("up snoop queue entry claimed with none free");
endtask

task automatic claim_ans();
  for (int index = 0; index < ANS_LINES; index++) begin
    if (ans_timer[index] == 0) begin
      ans_timer[index] = rand_range(2, p_room);
      return;
    end
  end
  fail("coh answer line claimed with none free");
endtask

task automatic claim_wbb(input int line);
  for (int entry = 0; entry < WBB; entry++) begin
    if (wq_phase[entry] == WQ_IDLE) begin
      wq_phase[entry] = WQ_QUEUED;
      wq_line[entry]  = line;
      wq_timer[entry] = rand_range(2, 12);
      return;
    end
  end
  fail("write-back buffer entry claimed with none free");
endtask

// ----------------------------------------------------------------------------
// Timed events of the models
// ----------------------------------------------------------------------------

task automatic tick(inout int timer);
  if (timer > 0) timer--;
endtask

task automatic world_events();
  // Claimed lines free themselves
  for (int index = 0; index < RSP_LINES; index++) tick(rsp_timer[index]);
  for (int index = 0; index < SNPQ; index++) tick(snpq_timer[index]);
  for (int index = 0; index < ANS_LINES; index++) tick(ans_timer[index]);

  // LSU reads
  for (int txn = 0; txn < TXNS; txn++) begin
    case (rd_phase[txn])
      RD_WAIT: begin
        tick(rd_timer[txn]);
        if (rd_timer[txn] == 0) rd_phase[txn] = RD_QUEUED;
      end
      RD_ACK: begin
        tick(rd_timer[txn]);
        if (rd_timer[txn] == 0) rd_phase[txn] = RD_IDLE;
      end
      default: begin
      end
    endcase
  end

  // LSU write-back beats
  for (int txn = 0; txn < TXNS; txn++) begin
    if (wb_phase[txn] == WB_BEATS) begin
      tick(wb_timer[txn]);
      if (wb_timer[txn] == 0) wb_phase[txn] = WB_QUEUED;
    end
  end

  // Home snoops at the LSU, and slots leaving
  for (int slot = 0; slot < SLOTS; slot++) begin
    case (sn_phase[slot])
      SN_AT_LSU: begin
        tick(sn_timer[slot]);
        if (sn_timer[slot] == 0) begin
          sn_resp[slot]  = lsu_answer(sn_line[slot], sn_unique[slot]);
          sn_ans[slot]   = has_data(sn_resp[slot]);
          sn_phase[slot] = SN_DONE;
        end
      end
      SN_LEAVING: begin
        tick(sn_timer[slot]);
        if (sn_timer[slot] == 0) sn_phase[slot] = SN_IDLE;
      end
      default: begin
      end
    endcase
  end

  // Marked snoops: served at release, or at once when the entry is gone
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (pk_phase[entry] == PK_AT_LSU) begin
      if (pk_parked[entry] < 0) begin
        pk_parked[entry] = (ent_valid[entry] && ent_line[entry] == pk_line[entry]) ? 1 : 0;
        pk_timer[entry]  = (pk_parked[entry] == 1) ? rand_range(4, 25) : rand_range(1, 3);
      end
      tick(pk_timer[entry]);
      if (pk_timer[entry] == 0 &&
          (pk_parked[entry] == 0 || (!free_port_valid && !(er_phase == ER_WAIT && er_idx == entry)))) begin
        pk_resp[entry]  = lsu_answer(pk_line[entry], pk_unique[entry]);
        pk_ans[entry]   = has_data(pk_resp[entry]);
        pk_phase[entry] = PK_DONE;
        if (pk_parked[entry] == 1) lsu_free(entry);
      end
    end
  end

  // Misses: recall answers and the home's fills
  for (int miss = 0; miss < TXNS; miss++) begin
    case (ms_phase[miss])
      MS_RECALL_OUT: begin
        tick(ms_timer[miss]);
        if (ms_timer[miss] == 0) begin
          ms_ans[miss]   = lsu_answer(ms_victim[miss], 1'b1) == GRF_SNPRESP_I_D;
          ms_phase[miss] = MS_EVICT;
        end
      end
      MS_HOME: begin
        tick(ms_timer[miss]);
        if (ms_timer[miss] == 0 && !any_snoop(ms_line[miss])) ms_phase[miss] = MS_FILL;
      end
      default: begin
      end
    endcase
  end

  // Write-back buffer: WriteBack sent, then WbAck
  for (int entry = 0; entry < WBB; entry++) begin
    if (wq_phase[entry] != WQ_IDLE) begin
      tick(wq_timer[entry]);
      if (wq_timer[entry] == 0) begin
        if (wq_phase[entry] == WQ_QUEUED) begin
          wq_phase[entry] = WQ_SENT;
          wq_timer[entry] = rand_range(2, 12);
        end else begin
          wq_phase[entry] = WQ_IDLE;
          wq_line[entry]  = -1;
        end
      end
    end
  end

  // Frees reach the reference mirror at the end of the cycle after the port
  for (int entry = 0; entry < ENTRIES; entry++) begin
    if (free_timer[entry] > 0 && free_timer[entry] == cycle) begin
      free_timer[entry] = 0;
      mir_valid[entry] = 0;
    end
  end
endtask

// The LSU frees an entry: the port carries it in the next cycle

task automatic lsu_free(input int entry);
  if (free_port_valid) begin
    fail("two entry frees in one cycle in the LSU model");
  end
  ent_valid[entry]  = 0;
  free_port_valid   = 1;
  free_port_idx     = entry;
  free_timer[entry] = cycle + 2;
endtask

// ----------------------------------------------------------------------------
// Random LSU and home traffic
// ----------------------------------------------------------------------------

function automatic bit line_quiet_at_lsu(input int line);
  for (int txn = 0; txn < TXNS; txn++) begin
    if (rd_line[txn] == line && rd_phase[txn] != RD_IDLE) return 0;
    if (wb_line[txn] == line && wb_phase[txn] != WB_IDLE) return 0;
  end
  return 1;
endfunction

task automatic random_traffic();
  int line;
  int txn;
  int slot;
  int entry;

  // Read of a line the L1 lacks, or an upgrade of an S line
  if (chance(p_read)) begin
    txn  = int'($urandom_range(TXNS - 1));
    line = int'($urandom_range(LINES - 1));
    if (rd_phase[txn] == RD_IDLE && line_quiet_at_lsu(line) && ms_line[txn] != line &&
        (l1_state[line] == GRF_MESI_I || l1_state[line] == GRF_MESI_S) && ms_phase[txn] == MS_IDLE) begin
      rd_phase[txn]  = RD_QUEUED;
      rd_line[txn]   = line;
      rd_unique[txn] = (l1_state[line] == GRF_MESI_S) ? 1'b1 : chance(40);
    end
  end

  // Stores dirty an owned line, and clean lines leave silently
  line = int'($urandom_range(LINES - 1));
  if (l1_state[line] == GRF_MESI_E && chance(p_dirty)) l1_state[line] = GRF_MESI_M;
  line = int'($urandom_range(LINES - 1));
  if ((l1_state[line] == GRF_MESI_S || l1_state[line] == GRF_MESI_E) && chance(p_evict) &&
      entry_of(line) < 0 && line_quiet_at_lsu(line))
    l1_state[line] = GRF_MESI_I;

  // Write-back of a dirty line
  if (chance(p_wb)) begin
    txn  = int'($urandom_range(TXNS - 1));
    line = int'($urandom_range(LINES - 1));
    if (wb_phase[txn] == WB_IDLE && l1_state[line] == GRF_MESI_M && entry_of(line) < 0 &&
        line_quiet_at_lsu(line)) begin
      wb_phase[txn]   = WB_BEATS;
      wb_line[txn]    = line;
      wb_timer[txn]   = rand_range(0, 3);
      l1_state[line]  = GRF_MESI_I;
    end
  end

  // Home snoop of a line with no snoop and no fill of it in flight
  if (chance(p_snoop)) begin
    slot = int'($urandom_range(SLOTS - 1));
    line = int'($urandom_range(LINES - 1));
    if (sn_phase[slot] == SN_IDLE && !any_snoop(line) && !fill_in_flight(line)) begin
      sn_phase[slot]  = SN_FIRST;
      sn_line[slot]   = line;
      sn_unique[slot] = chance(50);
      sn_way[slot]    = -1;
    end
  end

  // Entry request: a new entry on a held line, or a load entry turned into a
  // store entry. A few ask for lines the L1 does not hold.
  if (er_phase == ER_IDLE && chance(p_entry)) begin
    entry = int'($urandom_range(ENTRIES - 1));
    if (ent_valid[entry] && !ent_store[entry] && l1_state[ent_line[entry]] != GRF_MESI_S &&
        l1_state[ent_line[entry]] != GRF_MESI_I) begin
      entry_request(entry, ent_line[entry], 1'b1);
    end else if (!ent_valid[entry] && pk_phase[entry] == PK_IDLE && free_timer[entry] == 0) begin
      line = int'($urandom_range(LINES - 1));
      if (entry_of(line) < 0 && (l1_state[line] != GRF_MESI_I || chance(p_bad_entry))) begin
        entry_request(entry, line, (l1_state[line] == GRF_MESI_E || l1_state[line] == GRF_MESI_M) && chance(50));
      end
    end
  end

  // Frees of entries without a parked snoop or a request in flight
  if (chance(p_free)) begin
    entry = int'($urandom_range(ENTRIES - 1));
    if (ent_valid[entry] && pk_phase[entry] == PK_IDLE && !free_port_valid &&
        !(er_phase == ER_WAIT && er_idx == entry))
      lsu_free(entry);
  end
endtask

function automatic bit fill_in_flight(input int line);
  for (int miss = 0; miss < TXNS; miss++) begin
    if (ms_line[miss] == line && ms_phase[miss] >= MS_FILL) return 1;
  end
  return 0;
endfunction

task automatic entry_request(input int entry, input int line, input bit store);
  er_phase       = ER_WAIT;
  er_idx         = entry;
  er_line        = line;
  er_store       = store;
  er_expect      = -1;
  req_port_valid = 1;
endtask
