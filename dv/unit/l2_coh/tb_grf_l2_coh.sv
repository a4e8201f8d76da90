// ============================================================================
// tb_grf_l2_coh.sv : unit testbench for grf_l2_coh
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_l2_coh;

  localparam int SLOTS = 8;
  localparam int ENTRIES = 16;
  localparam int MISSES = 8;
  localparam int WBTS = 8;
  localparam int UP_LINES = 4;
  localparam int IDS = 64;
  localparam int POOL = 12;
  localparam int REQ_CREDITS = 4;
  localparam int RSP_CREDITS = 4;
  localparam int DAT_CREDITS = 4;
  localparam int SNP_CREDITS = 8;
  localparam int RSPIN_CREDITS = 4;
  localparam int DATIN_CREDITS = 4;
  localparam int GROUP = 2;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 3000;

  localparam logic [1:0] RD_SHARED = 2'd0;
  localparam logic [1:0] RD_UNIQUE = 2'd1;
  localparam logic [1:0] WRITEBACK = 2'd2;
  localparam logic RSP_SNPRESP = 1'b0;
  localparam logic RSP_COMPACK = 1'b1;
  localparam logic [2:0] R_I = 3'd0;
  localparam logic [2:0] R_S = 3'd1;
  localparam logic [2:0] R_I_D = 3'd2;
  localparam logic [2:0] R_S_D = 3'd3;
  localparam logic [2:0] R_I_WB = 3'd4;
  localparam logic DAT_WB = 1'b0;
  localparam logic DAT_SNP = 1'b1;
  localparam logic [1:0] GRANT_S = 2'd1;
  localparam logic [1:0] GRANT_E = 2'd2;

  localparam logic [1:0] USNP_HOME = 2'd0;
  localparam logic [1:0] USNP_MARKED = 2'd1;
  localparam logic [1:0] DEST_UP = 2'd0;
  localparam logic [1:0] DEST_ANS = 2'd2;
  localparam logic [1:0] DEST_PARK = 2'd3;
  localparam logic [1:0] OUT_ANSWER = 2'd0;
  localparam logic [1:0] OUT_FORWARD = 2'd1;
  localparam logic [1:0] OUT_PARK = 2'd2;
  localparam logic [1:0] OUT_HELD = 2'd3;
  localparam logic [1:0] SRC_NONE = 2'd0;
  localparam logic [1:0] SRC_ANS = 2'd1;
  localparam logic [1:0] SRC_UPANS = 2'd2;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic         clk;
  logic         rst_n;
  int           seed;
  int           cycle;
  int           errors;
  int           checks;
  int           progress;

  logic         l2_req_valid;
  logic [  1:0] l2_req_opcode;
  logic [  3:0] l2_req_txn;
  logic [ 37:0] l2_req_addr;
  logic         home_req_credit;
  logic         l2_rsp_valid;
  logic         l2_rsp_opcode;
  logic [  2:0] l2_rsp_resp;
  logic [  5:0] l2_rsp_id;
  logic         home_rsp_credit;
  logic         l2_dat_valid;
  logic         l2_dat_kind;
  logic [  5:0] l2_dat_id;
  logic         l2_dat_beat;
  logic [255:0] l2_dat_data;
  logic         home_dat_credit;
  logic         home_snp_valid;
  logic         home_snp_opcode;
  logic [  5:0] home_snp_id;
  logic [ 37:0] home_snp_addr;
  logic         l2_snp_credit;
  logic         home_rspin_valid;
  logic         home_rspin_opcode;
  logic [  3:0] home_rspin_txn;
  logic         l2_rspin_credit;
  logic         home_dat_valid;
  logic [  3:0] home_dat_txn;
  logic         home_dat_beat;
  logic [  1:0] home_dat_grant;
  logic         home_dat_error;
  logic [255:0] home_dat_data;
  logic         l2_datin_credit;
  logic         l2_resv_ok;
  logic         lsu_ent_free_valid;
  logic [  3:0] lsu_ent_free_idx;
  logic         l2c_snp_valid;
  logic [  2:0] l2c_snp_slot;
  logic [  3:0] l2c_snp_entry;
  logic [ 37:0] l2c_snp_line;
  logic         l2c_snp_unique;
  logic         l2c_snp_done;
  logic         l2c_snp_marked;
  logic [  2:0] l2c_snp_lsu_resp;
  logic         l2c_snp_ans_valid;
  logic [  1:0] l2c_snp_ans_idx;
  logic         l2c_snp_released;
  logic         l2c_t2_busy;
  logic [ 15:0] l2c_park_used;
  logic         l2c_ans_room;
  logic [  1:0] l2c_ansbuf_idx;
  logic         l2c_ans_release;
  logic [  1:0] l2c_ans_release_idx;
  logic         l2c_req_ready;
  logic         l2c_wbdat_ready;
  logic         l2c_compack_ready;
  logic [  7:0] l2c_compack_owed;
  logic         l2c_fill_valid;
  logic [  3:0] l2c_fill_txn;
  logic         l2c_fill_beat;
  logic [  1:0] l2c_fill_grant;
  logic         l2c_fill_error;
  logic [255:0] l2c_fill_data;
  logic         l2c_wback_valid;
  logic [  3:0] l2c_wback_txn;
  logic         l2c_ev_snoop;
  logic         l2p_snp_ready;
  logic         l2p_t1_valid;
  logic [ 37:0] l2p_t1_line;
  logic         l2p_t2_snp_valid;
  logic [  2:0] l2p_t2_snp_slot;
  logic         l2p_t2_snp_done;
  logic         l2p_t2_snp_marked;
  logic [  1:0] l2p_t2_snp_out;
  logic [  3:0] l2p_t2_snp_entry;
  logic         l2p_t2_snp_dirty;
  logic [  2:0] l2p_t2_snp_resp;
  logic [  1:0] l2p_t2_snp_adsrc;
  logic [  3:0] l2p_t2_snp_adidx;
  logic         l2p_t2_ans_claim;
  logic         l2d_d2_valid;
  logic [  1:0] l2d_d2_dest;
  logic [  3:0] l2d_d2_tag;
  logic [511:0] l2d_d2_data;
  logic         l2u_ans_valid;
  logic [  1:0] l2u_ans_kind;
  logic [  3:0] l2u_ans_idx;
  logic [  2:0] l2u_ans_resp;
  logic         l2u_ansdat_valid;
  logic [  1:0] l2u_ansdat_kind;
  logic [  3:0] l2u_ansdat_idx;
  logic [  1:0] l2u_ansdat_line;
  logic         l2u_fwd_valid;
  logic [  3:0] l2u_fwd_entry;
  logic [  2:0] l2u_fwd_resp;
  logic [511:0] l2u_ansbuf_data;
  logic         l2m_req_valid;
  logic [  1:0] l2m_req_opcode;
  logic [  3:0] l2m_req_txn;
  logic [ 37:0] l2m_req_line;
  logic         l2m_wbdat_valid;
  logic [  3:0] l2m_wbdat_txn;
  logic         l2m_wbdat_beat;
  logic [255:0] l2m_wbdat_data;
  logic         l2m_compack_valid;
  logic [  3:0] l2m_compack_txn;
  logic         l2m_fill_beat_ready;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_l2_coh u_dut (.*);

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [511:0] random_line();
    logic [511:0] v;
    for (int w = 0; w < 16; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  function automatic logic [37:0] pool_line(int k);
    return 38'h2_0000 + 38'(k) * 38'h83;
  endfunction

  function automatic bit has_data(logic [2:0] resp);
    return resp == R_I_D || resp == R_S_D;
  endfunction

  // Answer to the home for a released answer, from the LSU's answer, the
  // snoop and the L2 copy when the snoop parked
  function automatic logic [2:0] released(logic [2:0] lsu, bit is_unique, bit dirty);
    if (has_data(lsu)) return lsu;
    if (is_unique) return dirty ? R_I_D : R_I;
    return dirty ? R_S_D : R_S;
  endfunction

  // LSU answer to a marked snoop; the last choice is I_WB for wb_percent of
  // the draws, and for 100 it draws nothing more
  function automatic logic [2:0] random_answer(bit is_unique, int wb_percent);
    case ($urandom % 5)
      0: return R_I;
      1: return is_unique ? R_I : R_S;
      2: return is_unique ? R_I_D : R_S_D;
      3: return R_I_D;
      default: return (wb_percent >= 100 || chance(wb_percent)) ? R_I_WB : R_I;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------

  bit traffic;
  int snoop_rate;
  int grant_rate;
  int forward_rate;
  int park_rate;
  int held_rate;
  int answer_delay;
  int release_rate;
  int free_rate;
  int req_rate;
  int home_delay;
  int credit_rate;
  int fill_take_rate;
  int wbdat_rate;
  int look_rate;
  bit hold_rsp_credits;

  // --------------------------------------------------------------------------
  // Home model
  // --------------------------------------------------------------------------

  // Snoop ids of the home; a snoop is open until its answer and data
  bit           id_open      [IDS];
  int           id_pool      [IDS];
  bit           id_unique    [IDS];
  bit           id_decided   [IDS];
  logic [  2:0] id_resp      [IDS];
  logic [511:0] id_data      [IDS];
  bit           id_rsp_seen  [IDS];
  logic [  1:0] id_beats     [IDS];
  bit           id_released  [IDS];
  bit           id_parked    [IDS];
  bit           req_exp_valid;
  logic [ 43:0] req_exp;
  bit           rsp_returned;
  bit           rsp_returned_before;
  int           park_at      [$];
  int           id_fwd_at    [IDS];
  int           line_id      [POOL];  // snoop open on a pool line, or -1

  int           snp_credits;
  int           rsp_held;
  int           dat_held;
  int           req_held;
  int           rsp_owed;
  int           dat_owed;
  int           req_owed;
  int           snp_returned;
  int           rspin_credits;
  int           datin_credits;
  int           datin_returned;

  // Reads and WriteBacks of the miss unit, as the home sees them
  bit           rd_open      [MISSES];
  logic [511:0] rd_data      [MISSES];
  logic [  1:0] rd_beats_sent[MISSES];
  logic [  1:0] rd_beats_took[MISSES];
  logic [  1:0] rd_grant     [MISSES];
  bit           rd_error     [MISSES];
  int           rd_fill_at   [MISSES];
  bit           rd_compack   [MISSES];
  bit           wb_open      [WBTS];
  logic [511:0] wb_data      [WBTS];
  logic [  1:0] wb_beats     [WBTS];
  bit           wb_acked     [WBTS];
  int           wback_due    [$];

  // --------------------------------------------------------------------------
  // Pipe and LSU models
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic        valid;
    logic        done;
    logic        marked;
    logic [2:0]  slot;
    logic [3:0]  entry;
    logic [37:0] line;
    logic        unique_snp;
    logic [2:0]  lsu_resp;
    logic        ans_valid;
    logic [1:0]  ans_idx;
    logic        released;
    logic        look;
  } op_t;

  typedef struct packed {
    logic [1:0] out;
    logic [2:0] resp;
    logic [1:0] src;
    logic       dirty;
    logic [3:0] entry;
    logic       claim;
    logic       busy_exp;
  } dec_t;

  op_t          t1_op;
  op_t          t2_op;
  dec_t         t2_dec;
  logic         snp_allow;

  // Slots as the pipe learns them from offers
  int           slot_id      [SLOTS];
  int           slot_stage   [SLOTS];  // 0 free, 1 out at the LSU, 2 answered
  int           slot_ans_at  [SLOTS];
  logic [  2:0] slot_lsu     [SLOTS];
  int           slot_line    [SLOTS];  // up line of the LSU's data, or -1
  int           slot_wb_holds[SLOTS];

  // Parked snoops by entry
  int           park_id      [ENTRIES];
  int           park_pool    [ENTRIES];
  int           park_stage   [ENTRIES];  // 0 free, 1 parked, 2 answered, 3 completed
  bit           park_dirty   [ENTRIES];
  logic [511:0] park_data    [ENTRIES];
  logic [  2:0] park_lsu     [ENTRIES];
  int           park_line    [ENTRIES];
  int           park_wb_holds[ENTRIES];
  bit           park_freed   [ENTRIES];  // free since the first pass read the mirror
  bit           park_released[ENTRIES];
  int           parked_count;

  // Lines that are busy for the pipe: first pass done, completion not yet
  bit           pool_busy    [POOL];

  // LSU answer lines in grf_l2_up
  bit           up_busy      [UP_LINES];
  logic [511:0] up_data      [UP_LINES];
  bit           up_coh_user  [UP_LINES];
  bit           up_pipe_user [UP_LINES];

  // Data in d2
  logic         d1_valid;
  logic [  1:0] d1_dest;
  logic [  3:0] d1_tag;
  logic [511:0] d1_data;
  logic         d2_valid;
  logic [  1:0] d2_dest;
  logic [  3:0] d2_tag;
  logic [511:0] d2_data;

  // LSU answers waiting to reach the unit: parked snoops wait for their
  // release, and those whose entry was freed are served at once
  int           release_wait [$];
  int           at_once_wait [$];
  int           at_once_at   [ENTRIES];

  // Entry frees at the port, by the cycle in which they were driven
  int           free_driven  [int];
  int           free_queue   [$];
  int           free_with_answer;  // entry of a released answer in this cycle, or -1
  int           park_now;          // entry of the PARK decided in this cycle, or -1
  int           releases_left;
  int           release_gap;
  int           group_rest;

  // Counts
  int           n_snoops;
  int           n_answered;
  int           n_forward;
  int           n_parked;
  int           n_released;
  int           n_at_once;
  int           n_freed_at_park;
  int           n_freed_in_t1;
  int           n_free_with_answer;
  int           n_late;
  int           n_iwb;
  int           n_reads;
  int           n_wbs;
  int           n_compacks;
  int           n_looks;
  int           n_busy;
  int           n_resv_low;

  assign l2p_snp_ready     = snp_allow && l2c_snp_valid;
  assign l2p_t1_valid      = t1_op.valid;
  assign l2p_t1_line       = t1_op.line;

  // A pass that needs an answer line and finds none is held
  wire t2_hold = t2_dec.claim && !l2c_ans_room;

  assign l2p_t2_snp_valid  = t2_op.valid && !t2_op.look;
  assign l2p_t2_snp_slot   = t2_op.slot;
  assign l2p_t2_snp_done   = t2_op.done;
  assign l2p_t2_snp_marked = t2_op.marked;
  assign l2p_t2_snp_out    = t2_hold ? OUT_HELD : t2_dec.out;
  assign l2p_t2_snp_entry  = t2_op.marked ? t2_op.entry : t2_dec.entry;
  assign l2p_t2_snp_dirty  = t2_dec.dirty;
  assign l2p_t2_snp_resp   = t2_dec.resp;
  assign l2p_t2_snp_adsrc  = t2_dec.src;
  assign l2p_t2_snp_adidx  = {2'b00, t2_op.ans_idx};
  assign l2p_t2_ans_claim  = l2p_t2_snp_valid && t2_dec.claim && l2c_ans_room && t2_dec.out != OUT_HELD;

  assign l2d_d2_valid      = d2_valid;
  assign l2d_d2_dest       = d2_dest;
  assign l2d_d2_tag        = d2_tag;
  assign l2d_d2_data       = d2_data;

  assign l2u_ansbuf_data   = up_data[l2c_ansbuf_idx];

  // --------------------------------------------------------------------------
  // Reset of the models
  // --------------------------------------------------------------------------

  task automatic reset_models();
    for (int k = 0; k < IDS; k++) begin
      id_open[k]     = 0;
      id_decided[k]  = 0;
      id_rsp_seen[k] = 0;
      id_beats[k]    = 0;
      id_released[k] = 0;
      id_parked[k]   = 0;
      id_fwd_at[k]   = -1;
    end
    for (int p = 0; p < POOL; p++) begin
      line_id[p]   = -1;
      pool_busy[p] = 0;
    end
    for (int t = 0; t < MISSES; t++) begin
      rd_open[t]    = 0;
      rd_compack[t] = 0;
    end
    for (int t = 0; t < WBTS; t++) wb_open[t] = 0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_stage[s] = 0;
      slot_id[s]    = -1;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      park_stage[e]    = 0;
      park_freed[e]    = 0;
      park_released[e] = 0;
    end
    for (int l = 0; l < UP_LINES; l++) begin
      up_busy[l]      = 0;
      up_coh_user[l]  = 0;
      up_pipe_user[l] = 0;
    end
    wback_due.delete();
    release_wait.delete();
    at_once_wait.delete();
    free_driven.delete();
    free_queue.delete();
    releases_left  = 0;
    release_gap    = 0;
    group_rest     = 0;
    parked_count   = 0;
    snp_credits    = SNP_CREDITS;
    rsp_held       = RSP_CREDITS;
    dat_held       = DAT_CREDITS;
    req_held       = REQ_CREDITS;
    rsp_owed       = 0;
    dat_owed       = 0;
    req_owed       = 0;
    snp_returned   = 0;
    rspin_credits  = RSPIN_CREDITS;
    datin_credits  = DATIN_CREDITS;
    datin_returned = 0;
    rsp_returned   = 0;
    rsp_returned_before = 0;
    park_at.delete();
    req_exp_valid  = 0;
    d1_valid       = 0;
    t1_op     <= '0;
    t2_op     <= '0;
    t2_dec    <= '0;
    snp_allow <= 0;
    d2_valid  <= 0;
  endtask

  task automatic drive_idle();
    home_req_credit     <= 0;
    home_rsp_credit     <= 0;
    home_dat_credit     <= 0;
    home_snp_valid      <= 0;
    home_snp_opcode     <= 0;
    home_snp_id         <= 0;
    home_snp_addr       <= 0;
    home_rspin_valid    <= 0;
    home_rspin_opcode   <= 0;
    home_rspin_txn      <= 0;
    home_dat_valid      <= 0;
    home_dat_txn        <= 0;
    home_dat_beat       <= 0;
    home_dat_grant      <= 0;
    home_dat_error      <= 0;
    home_dat_data       <= 0;
    l2u_ans_valid       <= 0;
    l2u_ans_kind        <= 0;
    l2u_ans_idx         <= 0;
    l2u_ans_resp        <= 0;
    l2u_ansdat_valid    <= 0;
    l2u_ansdat_kind     <= 0;
    l2u_ansdat_idx      <= 0;
    l2u_ansdat_line     <= 0;
    l2u_fwd_valid       <= 0;
    l2u_fwd_entry       <= 0;
    l2u_fwd_resp        <= 0;
    lsu_ent_free_valid  <= 0;
    lsu_ent_free_idx    <= 0;
    l2m_req_valid       <= 0;
    l2m_req_opcode      <= 0;
    l2m_req_txn         <= 0;
    l2m_req_line        <= 0;
    l2m_wbdat_valid     <= 0;
    l2m_wbdat_txn       <= 0;
    l2m_wbdat_beat      <= 0;
    l2m_wbdat_data      <= 0;
    l2m_compack_valid   <= 0;
    l2m_compack_txn     <= 0;
    l2m_fill_beat_ready <= 0;
  endtask

  // --------------------------------------------------------------------------
  // Busy reference
  // --------------------------------------------------------------------------

  function automatic int pool_of(logic [37:0] line);
    for (int p = 0; p < POOL; p++) if (pool_line(p) == line) return p;
    return -1;
  endfunction

  bit   busy_before;
  bit   fwd_due;
  int   fwd_id_due;
  logic [2:0] fwd_resp_due;
  bit   fwd_data_due;

  // --------------------------------------------------------------------------
  // Checks of the home-side outputs
  // --------------------------------------------------------------------------

  // A flit at the port in the cycle that ends was chosen the cycle before,
  // on the credits and parked snoops the unit had counted by then.
  function automatic int credits_then();
    return rsp_held + 1 - int'(rsp_returned) - int'(rsp_returned_before);
  endfunction

  function automatic int reserve_then();
    int p;
    p = parked_count;
    foreach (park_at[i]) if (park_at[i] >= cycle - 2) p--;
    return (p > GROUP) ? GROUP : p;
  endfunction

  // The reservation of the marked snoops other than the one answered
  function automatic int reserve_others_then();
    int p;
    p = parked_count - 1;
    foreach (park_at[i]) if (park_at[i] >= cycle - 2) p--;
    if (p < 0) p = 0;
    return (p > GROUP) ? GROUP : p;
  endfunction

  // A CompAck is owed from the cycle after it is taken until its flit is at
  // l2_rsp_*
  task automatic check_compack_owed();
    bit owed;
    for (int t = 0; t < MISSES; t++) begin
      owed = rd_compack[t] && !(l2_rsp_valid && l2_rsp_opcode == RSP_COMPACK && l2_rsp_id == 6'(t));
      checks++;
      if (l2c_compack_owed[t] !== owed)
        fail($sformatf("CompAck of txn %0d owed %b, expected %b", t, l2c_compack_owed[t], owed));
    end
  endtask

  task automatic home_receive();
    // answers and CompAcks
    if (l2_rsp_valid) begin
      rsp_held--;
      rsp_owed++;
      checks++;
      if (rsp_held < 0) fail("RSP flit sent without a credit");
      if (l2_rsp_opcode == RSP_COMPACK) begin
        int t;
        t = int'(l2_rsp_id);
        if (l2_rsp_id[5:3] != 0 || !rd_open[t] || rd_beats_took[t] != 2'b11 || !rd_compack[t])
          fail($sformatf("CompAck for txn %0d not due", l2_rsp_id));
        else begin
          rd_open[t]    = 0;
          rd_compack[t] = 0;
          n_compacks++;
          progress++;
        end
        if (credits_then() <= reserve_then()) fail("CompAck took a reserved credit");
      end else begin
        int k;
        k = int'(l2_rsp_id);
        if (!id_open[k] || !id_decided[k] || id_rsp_seen[k])
          fail($sformatf("answer for snoop %0d not due", k));
        else if (l2_rsp_resp !== id_resp[k])
          fail($sformatf("answer for snoop %0d is %0d, expected %0d", k, l2_rsp_resp, id_resp[k]));
        else begin
          id_rsp_seen[k] = 1;
          n_answered++;
          progress++;
        end
        if (!id_parked[k] && credits_then() <= reserve_then())
          fail("plain answer took a reserved credit");
        if (id_parked[k] && !id_released[k] && credits_then() <= reserve_others_then())
          fail($sformatf("answer of snoop %0d served at once took a credit reserved for other marked snoops", k));
        if (id_parked[k]) begin
          id_parked[k] = 0;
          parked_count--;
        end
      end
    end

    // the one-cycle forward of a released answer
    if (fwd_due) begin
      checks++;
      if (!l2_rsp_valid || l2_rsp_opcode != RSP_SNPRESP || l2_rsp_id != 6'(fwd_id_due) ||
          l2_rsp_resp != fwd_resp_due)
        fail($sformatf("released answer of snoop %0d not at the home port in the next cycle",
                       fwd_id_due));
      fwd_due = 0;
    end

    // data beats
    if (l2_dat_valid) begin
      dat_held--;
      dat_owed++;
      checks++;
      if (dat_held < 0) fail("DAT beat sent without a credit");
      if (l2_dat_kind == DAT_WB) begin
        int t;
        t = int'(l2_dat_id[2:0]);
        if (l2_dat_id[5:3] != 3'b001 || !wb_open[t] || wb_beats[t][l2_dat_beat])
          fail($sformatf("write-back beat of txn %0d not due", l2_dat_id));
        else if (l2_dat_data !== wb_data[t][l2_dat_beat*256+:256])
          fail($sformatf("write-back beat of txn %0d differs", t));
        else begin
          wb_beats[t][l2_dat_beat] = 1;
          if (wb_beats[t] == 2'b11) wback_due.push_back(t);
        end
      end else begin
        int k;
        k = int'(l2_dat_id);
        if (!id_open[k] || !id_decided[k] || !has_data(id_resp[k]) || !id_rsp_seen[k] ||
            id_beats[k][l2_dat_beat])
          fail($sformatf("answer beat of snoop %0d not due", k));
        else if (l2_dat_data !== id_data[k][l2_dat_beat*256+:256])
          fail($sformatf("answer beat %0d of snoop %0d differs", l2_dat_beat, k));
        else begin
          id_beats[k][l2_dat_beat] = 1;
          progress++;
        end
      end
    end

    // REQ, the cycle after the miss unit's offer was taken
    checks++;
    if (l2_req_valid !== req_exp_valid) fail("REQ flit not sent the cycle after it was taken");
    else if (l2_req_valid && {l2_req_opcode, l2_req_txn, l2_req_addr} !== req_exp)
      fail("REQ flit fields differ");
    if (l2_req_valid) begin
      req_held--;
      req_owed++;
      if (req_held < 0) fail("REQ flit sent without a credit");
    end

    // snoops close after their answer and data
    for (int k = 0; k < IDS; k++) begin
      if (id_open[k] && id_rsp_seen[k] && (!has_data(id_resp[k]) || id_beats[k] == 2'b11)) begin
        id_open[k]                = 0;
        line_id[id_pool[k]]       = -1;
      end
    end

    if (l2_snp_credit) begin
      snp_credits++;
      if (snp_credits > SNP_CREDITS) fail("the unit returned more SNP credits than it took");
    end
    if (l2_rspin_credit) rspin_credits++;
    if (l2_datin_credit) datin_credits++;
  endtask

  task automatic home_send();
    home_req_credit <= 0;
    home_rsp_credit <= 0;
    home_dat_credit <= 0;
    rsp_returned_before = rsp_returned;
    rsp_returned        = 0;
    while (park_at.size() > 0 && park_at[0] < cycle - 4) void'(park_at.pop_front());
    if (req_owed > 0 && chance(credit_rate)) begin
      home_req_credit <= 1;
      req_owed--;
      req_held++;
    end
    if (rsp_owed > 0 && chance(credit_rate) && !hold_rsp_credits) begin
      home_rsp_credit <= 1;
      rsp_owed--;
      rsp_held++;
      rsp_returned = 1;
    end
    if (dat_owed > 0 && chance(credit_rate)) begin
      home_dat_credit <= 1;
      dat_owed--;
      dat_held++;
    end

    // new snoop on a free line with a free id
    home_snp_valid <= 0;
    if (traffic && snp_credits > 0 && chance(snoop_rate)) begin
      int p;
      int k;
      p = $urandom % POOL;
      k = $urandom % IDS;
      if (line_id[p] < 0 && !id_open[k]) begin
        id_open[k]     = 1;
        id_pool[k]     = p;
        id_unique[k]   = chance(50);
        id_decided[k]  = 0;
        id_rsp_seen[k] = 0;
        id_beats[k]    = 0;
        id_released[k] = 0;
        line_id[p]     = k;
        snp_credits--;
        home_snp_valid  <= 1;
        home_snp_opcode <= id_unique[k];
        home_snp_id     <= 6'(k);
        home_snp_addr   <= pool_line(p);
        n_snoops++;
      end
    end

    // WbAck
    home_rspin_valid <= 0;
    if (wback_due.size() > 0 && rspin_credits > 0 && chance(50)) begin
      int t;
      t = wback_due.pop_front();
      home_rspin_valid  <= 1;
      home_rspin_opcode <= 1'b0;
      home_rspin_txn    <= {1'b1, 3'(t)};
      wb_acked[t] = 1;
      rspin_credits--;
    end

    // fill beats
    home_dat_valid <= 0;
    if (datin_credits > 0) begin
      for (int t = 0; t < MISSES; t++) begin
        if (rd_open[t] && rd_beats_sent[t] != 2'b11 && cycle >= rd_fill_at[t] && chance(60)) begin
          logic beat;
          beat = (rd_beats_sent[t] == 2'b00) ? 1'($urandom % 2) : !rd_beats_sent[t][1];
          home_dat_valid <= 1;
          home_dat_txn   <= 4'(t);
          home_dat_beat  <= beat;
          home_dat_grant <= rd_grant[t];
          home_dat_error <= rd_error[t];
          home_dat_data  <= rd_data[t][beat*256+:256];
          rd_beats_sent[t][beat] = 1;
          datin_credits--;
          break;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Miss unit model
  // --------------------------------------------------------------------------

  task automatic mshr_step();
    // taken this cycle
    if (l2m_req_valid && l2c_req_ready) begin
      if (l2m_req_txn[3]) begin
        int t;
        t = int'(l2m_req_txn[2:0]);
        wb_open[t]  = 1;
        wb_beats[t] = 0;
        wb_acked[t] = 0;
      end else begin
        int t;
        t = int'(l2m_req_txn[2:0]);
        rd_open[t]       = 1;
        rd_beats_sent[t] = 0;
        rd_beats_took[t] = 0;
        rd_fill_at[t]    = cycle + ($urandom % (home_delay + 1));
      end
    end
    req_exp_valid = l2m_req_valid && l2c_req_ready;
    if (req_exp_valid) req_exp = {l2m_req_opcode, l2m_req_txn, l2m_req_line};
    if (l2c_fill_valid && l2m_fill_beat_ready) begin
      int t;
      t = int'(l2c_fill_txn[2:0]);
      checks++;
      if (!rd_open[t] || !rd_beats_sent[t][l2c_fill_beat] || rd_beats_took[t][l2c_fill_beat])
        fail($sformatf("fill beat of txn %0d not due", l2c_fill_txn));
      else if (l2c_fill_data !== rd_data[t][l2c_fill_beat*256+:256] || l2c_fill_grant !== rd_grant[t] ||
               l2c_fill_error !== rd_error[t])
        fail($sformatf("fill beat of txn %0d differs", t));
      else rd_beats_took[t][l2c_fill_beat] = 1;
      datin_returned++;
    end
    if (l2m_compack_valid && l2c_compack_ready) rd_compack[l2m_compack_txn[2:0]] = 1;
    if (l2m_wbdat_valid && l2c_wbdat_ready) begin
      int t;
      t = int'(l2m_wbdat_txn[2:0]);
      wb_sent[t][l2m_wbdat_beat] = 1;
    end
    if (l2c_wback_valid) begin
      int t;
      t = int'(l2c_wback_txn[2:0]);
      checks++;
      if (!l2c_wback_txn[3] || !wb_open[t] || !wb_acked[t]) fail("WbAck passed on for no WriteBack");
      else begin
        wb_open[t] = 0;
        progress++;
      end
    end

    // next offers, held until taken
    if (!(l2m_req_valid && !l2c_req_ready)) begin
      l2m_req_valid <= 0;
      if (traffic && chance(req_rate)) begin
        int t;
        t = $urandom % 16;
        if (t < 8 && !rd_open[t] && !rd_pending[t]) begin
          rd_pending[t] = 1;
          rd_grant[t]   = chance(50) ? GRANT_S : GRANT_E;
          rd_error[t]   = chance(10);
          rd_data[t]    = random_line();
          l2m_req_valid  <= 1;
          l2m_req_opcode <= chance(50) ? RD_SHARED : RD_UNIQUE;
          l2m_req_txn    <= 4'(t);
          l2m_req_line   <= 38'h3_0000 + 38'(t);
          n_reads++;
        end else if (t >= 8 && !wb_open[t-8] && !wb_pending[t-8]) begin
          wb_pending[t-8] = 1;
          wb_data[t-8]    = random_line();
          wb_sent[t-8]    = 0;
          l2m_req_valid  <= 1;
          l2m_req_opcode <= WRITEBACK;
          l2m_req_txn    <= {1'b1, 3'(t - 8)};
          l2m_req_line   <= 38'h3_1000 + 38'(t);
          n_wbs++;
        end
      end
    end
    if (l2m_req_valid && l2c_req_ready) begin
      if (l2m_req_txn[3]) wb_pending[l2m_req_txn[2:0]] = 0;
      else rd_pending[l2m_req_txn[2:0]] = 0;
    end

    // WriteBack beats of opened WriteBacks, in order
    if (!(l2m_wbdat_valid && !l2c_wbdat_ready)) begin
      l2m_wbdat_valid <= 0;
      for (int t = 0; t < WBTS; t++) begin
        if (wb_open[t] && wb_sent[t] != 2'b11 && chance(wbdat_rate)) begin
          logic beat;
          beat = wb_sent[t][0];
          l2m_wbdat_valid <= 1;
          l2m_wbdat_txn   <= {1'b1, 3'(t)};
          l2m_wbdat_beat  <= beat;
          l2m_wbdat_data  <= wb_data[t][beat*256+:256];
          break;
        end
      end
    end

    // CompAck once both beats are taken
    if (!(l2m_compack_valid && !l2c_compack_ready)) begin
      l2m_compack_valid <= 0;
      for (int t = 0; t < MISSES; t++) begin
        if (rd_open[t] && rd_beats_took[t] == 2'b11 && !rd_compack[t] && !ck_offered[t]) begin
          l2m_compack_valid <= 1;
          l2m_compack_txn   <= 4'(t);
          ck_offered[t] = 1;
          break;
        end
      end
    end
    for (int t = 0; t < MISSES; t++) if (!rd_open[t]) ck_offered[t] = 0;

    l2m_fill_beat_ready <= chance(fill_take_rate);
  endtask

  bit         rd_pending[MISSES];
  bit         wb_pending[WBTS];
  logic [1:0] wb_sent   [WBTS];
  bit         ck_offered[MISSES];


  // --------------------------------------------------------------------------
  // Pipe model
  // --------------------------------------------------------------------------

  task automatic pipe_t2_results();
    // data of claims reaches the unit in d2
    d2_valid <= d1_valid;
    d2_dest  <= d1_dest;
    d2_tag   <= d1_tag;
    d2_data  <= d1_data;
    d1_valid = 0;

    if (!t2_op.valid || t2_op.look) return;
    if (l2p_t2_snp_out == OUT_HELD) return;

    if (!t2_op.done) begin
      int s;
      int k;
      int p;
      s = int'(t2_op.slot);
      k = slot_id[s];
      p = id_pool[k];
      case (t2_dec.out)
        OUT_ANSWER: begin
          id_decided[k] = 1;
          id_resp[k]    = t2_dec.resp;
          if (t2_dec.claim) begin
            id_data[k] = random_line();
            d1_valid   = 1;
            d1_dest    = DEST_ANS;
            d1_tag     = 4'(s);
            d1_data    = id_data[k];
          end
          slot_stage[s] = 0;
        end
        OUT_FORWARD: begin
          slot_stage[s]    = 1;
          slot_ans_at[s]   = cycle + 1 + ($urandom % (answer_delay + 1));
          slot_line[s]     = -1;
          slot_wb_holds[s] = 0;
          pool_busy[p]     = 1;
          n_forward++;
        end
        OUT_PARK: begin
          int e;
          e = int'(t2_dec.entry);
          if (park_stage[e] != 0 || l2c_park_used[e]) fail($sformatf("parked on entry %0d in use", e));
          park_stage[e]    = 1;
          park_id[e]       = k;
          park_pool[e]     = p;
          id_parked[k]     = 1;
          park_at.push_back(cycle);
          park_dirty[e]    = t2_dec.dirty;
          park_line[e]     = -1;
          park_wb_holds[e] = 0;
          pool_busy[p]     = 1;
          parked_count++;
          park_released[e] = 0;
          park_freed[e]    = free_at(cycle - 1, e) || free_at(cycle - 2, e);
          if (free_at(cycle - 2, e)) n_freed_in_t1++;
          if (park_freed[e]) begin
            serve_at_once(e);
            n_freed_at_park++;
          end else begin
            release_wait.push_back(e);
          end
          if (t2_dec.dirty) begin
            park_data[e] = random_line();
            d1_valid     = 1;
            d1_dest      = DEST_PARK;
            d1_tag       = 4'(e);
            d1_data      = park_data[e];
          end
          slot_stage[s] = 0;
          n_parked++;
        end
        default: ;
      endcase
    end else if (!t2_op.marked) begin
      int s;
      int k;
      s = int'(t2_op.slot);
      k = slot_id[s];
      id_decided[k] = 1;
      id_resp[k]    = t2_dec.resp;
      if (t2_dec.src == SRC_UPANS) id_data[k] = up_data[slot_line[s]];
      if (t2_dec.claim) begin
        id_data[k] = random_line();
        d1_valid   = 1;
        d1_dest    = DEST_ANS;
        d1_tag     = 4'(s);
        d1_data    = id_data[k];
      end
      if (slot_line[s] >= 0) up_pipe_user[slot_line[s]] = 0;
      pool_busy[id_pool[k]] = 0;
      slot_stage[s] = 0;
    end else begin
      int e;
      int k;
      e = int'(t2_op.entry);
      k = park_id[e];
      if (!park_released[e]) begin
        id_decided[k] = 1;
        id_resp[k]    = t2_dec.resp;
        if (t2_dec.claim) begin
          id_data[k] = random_line();
          d1_valid   = 1;
          d1_dest    = DEST_ANS;
          d1_tag     = 4'(e);
          d1_data    = id_data[k];
        end
        if (park_lsu[e] == R_I_WB) n_iwb++;
      end
      if (park_line[e] >= 0) up_pipe_user[park_line[e]] = 0;
      pool_busy[park_pool[e]] = 0;
      park_stage[e] = 3;
    end
  endtask

  // The decision of an op entering t2
  function automatic dec_t decide(op_t op);
    dec_t d;
    int   p;
    d = '0;
    d.out = OUT_HELD;
    if (!op.valid || op.look) return d;
    p = pool_of(op.line);
    if (!op.done) begin
      int r;
      // a first pass waits while an earlier snoop of the line is busy
      if (pool_busy[p] || chance(held_rate)) return d;
      r = $urandom % 100;
      if (r < forward_rate) begin
        d.out = OUT_FORWARD;
      end else if (r < forward_rate + park_rate) begin
        int e;
        // often the entry freed in the t1 cycle, whose mirror compare missed it
        e = (free_driven.exists(cycle - 1) && chance(30)) ? free_driven[cycle-1] : $urandom % ENTRIES;
        if (park_stage[e] != 0 || l2c_park_used[e] || park_pending_entry(e)) return d;
        d.out   = OUT_PARK;
        d.entry = 4'(e);
        d.dirty = chance(50);
      end else begin
        d.out = OUT_ANSWER;
        case ($urandom % 3)
          0: d.resp = op.unique_snp ? R_I : R_S;
          1: d.resp = op.unique_snp ? R_I_D : R_S_D;
          default: d.resp = op.unique_snp ? R_I_WB : R_I;
        endcase
        d.src   = has_data(d.resp) ? SRC_ANS : SRC_NONE;
        d.claim = has_data(d.resp);
      end
    end else if (!op.marked) begin
      int s;
      s = int'(op.slot);
      if (op.lsu_resp == R_I_WB && slot_wb_holds[s] < 2) begin
        slot_wb_holds[s]++;
        return d;
      end
      d.out = OUT_ANSWER;
      if (has_data(op.lsu_resp)) begin
        d.resp = op.lsu_resp;
        d.src  = SRC_UPANS;
      end else if (op.lsu_resp == R_I_WB || chance(40)) begin
        d.resp  = op.unique_snp || op.lsu_resp == R_I_WB ? R_I_D : R_S_D;
        d.src   = SRC_ANS;
        d.claim = 1;
      end else begin
        d.resp = op.unique_snp ? R_I : (op.lsu_resp == R_S ? R_S : R_I);
        d.src  = SRC_NONE;
      end
    end else begin
      int e;
      e = int'(op.entry);
      if (op.lsu_resp == R_I_WB && park_wb_holds[e] < 2) begin
        park_wb_holds[e]++;
        return d;
      end
      d.out = OUT_ANSWER;
      if (!op.released) begin
        if (has_data(op.lsu_resp)) begin
          d.resp = op.lsu_resp;
          d.src  = SRC_UPANS;
        end else if (op.lsu_resp == R_I_WB || chance(40)) begin
          d.resp  = op.unique_snp ? R_I_D : R_S_D;
          d.src   = SRC_ANS;
          d.claim = 1;
        end else begin
          d.resp = op.unique_snp ? R_I : R_S;
          d.src  = SRC_NONE;
        end
      end
    end
    return d;
  endfunction

  // An entry parked on by the op now in t2 is not free for the next one
  function automatic bit park_pending_entry(int e);
    return t2_op.valid && !t2_op.done && t2_dec.out == OUT_PARK && int'(t2_dec.entry) == e;
  endfunction

  task automatic pipe_step();
    op_t granted;
    op_t look;

    pipe_t2_results();

    // busy answer of the op leaving t1
    if (t2_op.valid) begin
      checks++;
      if (l2c_t2_busy !== t2_dec.busy_exp)
        fail($sformatf("busy %b, expected %b for %h", l2c_t2_busy, t2_dec.busy_exp, t2_op.line));
      if (t2_dec.busy_exp) n_busy++;
    end

    granted = '0;
    if (l2p_snp_ready) begin
      granted.valid      = 1;
      granted.done       = l2c_snp_done;
      granted.marked     = l2c_snp_marked;
      granted.slot       = l2c_snp_slot;
      granted.entry      = l2c_snp_entry;
      granted.line       = l2c_snp_line;
      granted.unique_snp = l2c_snp_unique;
      granted.lsu_resp   = l2c_snp_lsu_resp;
      granted.ans_valid  = l2c_snp_ans_valid;
      granted.ans_idx    = l2c_snp_ans_idx;
      granted.released   = l2c_snp_released;
      check_offer(granted);
    end else if (chance(look_rate)) begin
      granted.valid = 1;
      granted.look  = 1;
      granted.line  = pool_line($urandom % POOL);
    end

    // the op entering t2 is decided on the state after this cycle's events
    begin
      dec_t d;
      d = decide(t1_op);
      park_now = (d.out == OUT_PARK) ? int'(d.entry) : -1;
      d.busy_exp = busy_before;
      t2_dec <= d;
    end
    t2_op <= t1_op;
    t1_op <= granted;
    snp_allow <= chance(grant_rate);
  endtask

  // An offer carries the fields of its snoop
  task automatic check_offer(op_t op);
    checks++;
    if (!op.done) begin
      int p;
      int k;
      p = pool_of(op.line);
      k = (p >= 0) ? line_id[p] : -1;
      if (k < 0 || op.unique_snp != id_unique[k] || op.marked)
        fail($sformatf("first pass offered for line %h with no snoop", op.line));
      else begin
        slot_id[op.slot] = k;
        if (slot_stage[op.slot] != 0) fail("first pass of a busy slot");
      end
    end else if (!op.marked) begin
      int s;
      s = int'(op.slot);
      if (slot_stage[s] != 2 || op.lsu_resp != slot_lsu[s] ||
          op.ans_valid != (slot_line[s] >= 0) || (op.ans_valid && op.ans_idx != 2'(slot_line[s])) ||
          op.line != pool_line(id_pool[slot_id[s]]))
        fail($sformatf("completion pass of slot %0d differs", s));
    end else begin
      int e;
      e = int'(op.entry);
      if (park_stage[e] != 2 || op.lsu_resp != park_lsu[e] ||
          op.ans_valid != (park_line[e] >= 0) || (op.ans_valid && op.ans_idx != 2'(park_line[e])) ||
          op.line != pool_line(park_pool[e]) || op.released != park_released[e])
        fail($sformatf("completion pass of entry %0d differs: stage %0d lsu %0d/%0d ans %b/%0d idx %0d line %h/%h released %b/%b",
                       e, park_stage[e], op.lsu_resp, park_lsu[e], op.ans_valid, park_line[e],
                       op.ans_idx, op.line, pool_line(park_pool[e]), op.released, park_released[e]));
    end
  endtask

  // --------------------------------------------------------------------------
  // LSU answers through grf_l2_up
  // --------------------------------------------------------------------------

  function automatic int free_up_line();
    for (int l = 0; l < UP_LINES; l++) if (!up_busy[l]) return l;
    return -1;
  endfunction

  task automatic lsu_step();
    bit ansdat_driven;
    l2u_ans_valid    <= 0;
    l2u_ansdat_valid <= 0;
    l2u_fwd_valid    <= 0;
    ansdat_driven = 0;

    // releases by grf_l2_coh of lines it has read
    if (l2c_ans_release) begin
      int l;
      l = int'(l2c_ans_release_idx);
      checks++;
      if (!up_busy[l] || !up_coh_user[l]) fail($sformatf("release of up line %0d not held", l));
      up_coh_user[l] = 0;
    end
    for (int l = 0; l < UP_LINES; l++) if (up_busy[l] && !up_coh_user[l] && !up_pipe_user[l]) up_busy[l] = 0;

    // the registered answer of a marked snoop, a cycle after its forward
    if (fwd_ans_next) begin
      l2u_ans_valid <= 1;
      l2u_ans_kind  <= USNP_MARKED;
      l2u_ans_idx   <= fwd_ans_entry;
      l2u_ans_resp  <= fwd_ans_resp;
      fwd_ans_next = 0;
    end else begin
      // plain snoops out at the LSU
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_stage[s] == 1 && cycle >= slot_ans_at[s]) begin
          int         k;
          logic [2:0] resp;
          k = slot_id[s];
          case ($urandom % 4)
            0: resp = R_I;
            1: resp = id_unique[k] ? R_I_D : R_S;
            2: resp = id_unique[k] ? R_I_D : R_S_D;
            default: resp = R_I_WB;
          endcase
          if (has_data(resp)) begin
            int l;
            l = free_up_line();
            if (l < 0) continue;
            up_busy[l]      = 1;
            up_coh_user[l]  = 1;
            up_pipe_user[l] = 1;
            up_data[l]      = random_line();
            slot_line[s]    = l;
            l2u_ansdat_valid <= 1;
            l2u_ansdat_kind  <= USNP_HOME;
            l2u_ansdat_idx   <= 4'(s);
            l2u_ansdat_line  <= 2'(l);
            ansdat_driven = 1;
          end
          l2u_ans_valid <= 1;
          l2u_ans_kind  <= USNP_HOME;
          l2u_ans_idx   <= 4'(s);
          l2u_ans_resp  <= resp;
          slot_lsu[s]   = resp;
          slot_stage[s] = 2;
          break;
        end
      end
    end

    // released answers, only while the L2 holds its reservation, up to a
    // group at a time. The drain that releases a group is issued after every
    // answer of the group before has left, and sees l2_resv_ok a cycle later.
    free_with_answer = -1;
    if (release_gap > 0) release_gap--;
    if (group_rest > 0) group_rest--;
    if (releases_left == 0 && group_rest == 0 && release_wait.size() > 0 && l2_resv_ok &&
        chance(release_rate)) begin
      // only snoops parked when the reservation was seen belong to the group
      releases_left = (release_wait.size() < GROUP) ? release_wait.size() : GROUP;
      release_gap   = $urandom % 7;
    end
    if (releases_left > 0 && release_gap == 0 && release_wait.size() > 0) begin
      int         e;
      int         k;
      logic [2:0] resp;
      e = release_wait[0];
      k = park_id[e];
      resp = random_answer(id_unique[k], 30);
      if (!has_data(resp) || free_up_line() >= 0) begin
        void'(release_wait.pop_front());
        releases_left--;
        if (releases_left == 0) group_rest = 2;
        marked_answer(e, resp);
        if (resp != R_I_WB) begin
          fwd_pending      = 1;
          fwd_id_pending   = k;
          fwd_resp_pend    = released(resp, id_unique[k], park_dirty[e]);
          id_decided[k]    = 1;
          id_released[k]   = 1;
          id_resp[k]       = fwd_resp_pend;
          park_released[e] = 1;
          if (!has_data(resp) && park_dirty[e]) id_data[k] = park_data[e];
          n_released++;
        end
        // the LSU reports the free of the entry in the cycle of the answer
        // or later
        if (chance(40)) free_with_answer = e;
        else if (chance(50)) free_queue.push_back(e);
      end
    end else if (at_once_wait.size() > 0 && cycle >= at_once_at[at_once_wait[0]]) begin
      // served at once, as in release 1.0, on no reservation
      int         e;
      int         k;
      logic [2:0] resp;
      e = at_once_wait[0];
      k = park_id[e];
      resp = random_answer(id_unique[k], 100);
      if (!has_data(resp) || free_up_line() >= 0) begin
        void'(at_once_wait.pop_front());
        marked_answer(e, resp);
        n_at_once++;
      end
    end
    if (!ansdat_driven && ansdat_queue.size() > 0 && chance(50)) begin
      logic [5:0] a;
      a = ansdat_queue.pop_front();
      l2u_ansdat_valid <= 1;
      l2u_ansdat_kind  <= USNP_MARKED;
      l2u_ansdat_idx   <= a[5:2];
      l2u_ansdat_line  <= a[1:0];
    end
  endtask

  bit         fwd_ans_next;
  logic [3:0] fwd_ans_entry;
  logic [2:0] fwd_ans_resp;
  bit         fwd_pending;
  int         fwd_id_pending;
  logic [2:0] fwd_resp_pend;
  logic [5:0] ansdat_queue[$];

  // The answer of a marked snoop at the port, with its line a few cycles
  // later when it carries data
  task automatic marked_answer(int e, logic [2:0] resp);
    l2u_fwd_valid <= 1;
    l2u_fwd_entry <= 4'(e);
    l2u_fwd_resp  <= resp;
    fwd_ans_next  = 1;
    fwd_ans_entry = 4'(e);
    fwd_ans_resp  = resp;
    park_lsu[e]   = resp;
    park_stage[e] = 2;
    if (has_data(resp)) begin
      int l;
      l = free_up_line();
      up_busy[l]      = 1;
      up_coh_user[l]  = 1;
      up_pipe_user[l] = 1;
      up_data[l]      = random_line();
      id_data[park_id[e]] = up_data[l];
      park_line[e]    = l;
      ansdat_queue.push_back({4'(e), 2'(l)});
    end else begin
      park_line[e] = -1;
    end
  endtask

  // A parked snoop whose entry is freed before its release is served at once
  task automatic serve_at_once(int e);
    int i;
    i = -1;
    foreach (release_wait[j]) if (release_wait[j] == e) i = j;
    if (i >= 0) release_wait.delete(i);
    if (i >= 0 && i < releases_left) releases_left--;
    at_once_wait.push_back(e);
    at_once_at[e] = cycle + 1 + ($urandom % 4);
  endtask

  function automatic bit free_at(int c, int e);
    return free_driven.exists(c) && free_driven[c] == e;
  endfunction

  // --------------------------------------------------------------------------
  // Entry frees
  // --------------------------------------------------------------------------

  // One free a cycle: with a released answer, one owed after it, or any
  // entry at random. A free of a parked entry before its answer makes the
  // LSU serve the snoop at once, and one in the cycle of the answer does not.
  task automatic free_step();
    int e;
    lsu_ent_free_valid <= 0;
    foreach (free_driven[c]) if (c < cycle - 4) free_driven.delete(c);
    e = -1;
    if (free_with_answer >= 0) begin
      e = free_with_answer;
      n_free_with_answer++;
    end else if (free_queue.size() > 0 && chance(50)) begin
      e = free_queue.pop_front();
    end else if (park_now >= 0 && chance(10)) begin
      e = park_now;
    end else if (traffic && chance(free_rate)) begin
      e = $urandom % ENTRIES;
    end
    if (e < 0) return;
    lsu_ent_free_valid <= 1;
    lsu_ent_free_idx   <= 4'(e);
    free_driven[cycle] = e;
    if (park_stage[e] == 1 && !park_freed[e]) begin
      park_freed[e] = 1;
      serve_at_once(e);
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_models();
      drive_idle();
      fwd_due               = 0;
      fwd_pending           = 0;
      fwd_ans_next          = 0;
      free_with_answer      = -1;
      park_now              = -1;
      ansdat_queue.delete();
      for (int t = 0; t < MISSES; t++) begin
        rd_pending[t] = 0;
        ck_offered[t] = 0;
      end
      for (int t = 0; t < WBTS; t++) wb_pending[t] = 0;
      if (cycle > 2 && (l2_req_valid || l2_rsp_valid || l2_dat_valid || l2_snp_credit ||
                        l2_rspin_credit || l2_datin_credit || l2c_snp_valid))
        fail("valid or credit output during reset");
    end else begin
      busy_before = (t1_op.valid && pool_of(t1_op.line) >= 0) ? pool_busy[pool_of(t1_op.line)] : 0;
      check_compack_owed();
      home_receive();
      if (fwd_pending) begin
        fwd_due      = 1;
        fwd_id_due   = fwd_id_pending;
        fwd_resp_due = fwd_resp_pend;
        fwd_pending  = 0;
      end
      pipe_step();
      mshr_step();
      lsu_step();
      free_step();
      home_send();
      for (int e = 0; e < ENTRIES; e++) begin
        if (park_stage[e] == 3 && !l2c_park_used[e]) park_stage[e] = 0;
      end
      if (!l2_resv_ok && parked_count > 0) n_resv_low++;
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  int last_progress;
  int stalled;

  always @(posedge clk) begin
    if (!rst_n || progress != last_progress || hold_rsp_credits) stalled <= 0;
    else stalled <= stalled + 1;
    last_progress <= progress;
    if (stalled > WATCHDOG_CYCLES) begin
      for (int s = 0; s < SLOTS; s++)
        $display("slot %0d: model stage %0d id %0d, dut %0d", s, slot_stage[s], slot_id[s],
                 u_dut.u_slot.state_q[s]);
      for (int e = 0; e < ENTRIES; e++)
        if (park_stage[e] != 0 || l2c_park_used[e])
          $display("entry %0d: model stage %0d id %0d, dut %0d", e, park_stage[e], park_id[e],
                   u_dut.u_park.state_q[e]);
      $display("credits rsp %0d dat %0d req %0d snp %0d, parked %0d, releases waiting %0d", rsp_held,
               dat_held, req_held, snp_credits, parked_count, release_wait.size());
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  task automatic do_reset();
    rst_n = 0;
    tick(3);
    rst_n = 1;
  endtask

  function automatic bit idle();
    for (int k = 0; k < IDS; k++) if (id_open[k]) return 0;
    for (int t = 0; t < MISSES; t++) if (rd_open[t] || rd_pending[t]) return 0;
    for (int t = 0; t < WBTS; t++) if (wb_open[t] || wb_pending[t]) return 0;
    for (int e = 0; e < ENTRIES; e++) if (park_stage[e] != 0) return 0;
    return release_wait.size() == 0 && at_once_wait.size() == 0 && free_queue.size() == 0 &&
        ansdat_queue.size() == 0;
  endfunction

  task automatic drain();
    int waited;
    traffic = 0;
    waited  = 0;
    while (!idle() && waited < 20 * WATCHDOG_CYCLES) begin
      tick();
      waited++;
    end
    tick(40);
    if (!idle()) fail("traffic did not drain");
    if (rsp_held + rsp_owed != RSP_CREDITS || dat_held + dat_owed != DAT_CREDITS ||
        req_held + req_owed != REQ_CREDITS)
      fail("home credits not all back");
    if (snp_credits != SNP_CREDITS) fail($sformatf("%0d SNP credits not returned", SNP_CREDITS - snp_credits));
    if (rspin_credits != RSPIN_CREDITS || datin_credits != DATIN_CREDITS)
      fail("RSP-in or DAT-in credits not returned");
    if (l2c_park_used != 0) fail("park entries left in use");
    for (int l = 0; l < UP_LINES; l++) if (up_busy[l]) fail($sformatf("up line %0d never released", l));
  endtask

  task automatic default_knobs();
    snoop_rate       = 30;
    grant_rate       = 80;
    forward_rate     = 35;
    park_rate        = 30;
    held_rate        = 10;
    answer_delay     = 30;
    release_rate     = 20;
    free_rate        = 4;
    req_rate         = 20;
    home_delay       = 30;
    credit_rate      = 50;
    fill_take_rate   = 70;
    wbdat_rate       = 70;
    look_rate        = 30;
    hold_rsp_credits = 0;
  endtask

  // Released answers while the home holds back RSP credits
  task automatic test_credits_withheld();
    $display("[%0d] test: released answers with RSP credits withheld", cycle);
    default_knobs();
    park_rate    = 70;
    forward_rate = 10;
    release_rate = 0;
    traffic      = 1;
    tick(400);
    hold_rsp_credits = 1;
    release_rate     = 100;
    tick(600);
    hold_rsp_credits = 0;
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle    = 0;
    errors   = 0;
    checks   = 0;
    progress = 0;
    traffic  = 0;
    default_knobs();

    // a falling edge of the reset at time zero clears every flop at once
    rst_n = 1;
    #0.1;
    rst_n = 0;
    tick(4);
    rst_n = 1;

    test_credits_withheld();

    $display("[%0d] test: random traffic", cycle);
    default_knobs();
    traffic = 1;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % 4000 == 2000) begin
        grant_rate     = 20 + ($urandom % 81);
        credit_rate    = 10 + ($urandom % 91);
        fill_take_rate = 20 + ($urandom % 81);
        forward_rate   = 10 + ($urandom % 40);
        park_rate      = 10 + ($urandom % 40);
      end
      if (c == RANDOM_CYCLES / 2) begin
        $display("[%0d] reset in mid-traffic", cycle);
        do_reset();
      end
      tick();
    end
    drain();

    // traffic from the first cycle after reset
    default_knobs();
    do_reset();
    traffic = 1;
    tick(500);
    drain();

    $display("checks %0d, snoops %0d, answered %0d, forwarded %0d, parked %0d, released %0d", checks,
             n_snoops, n_answered, n_forward, n_parked, n_released);
    $display("served at once %0d, freed by the park %0d (%0d in t1), frees with a released answer %0d",
             n_at_once, n_freed_at_park, n_freed_in_t1, n_free_with_answer);
    $display("I_WB completions %0d, reads %0d, write-backs %0d, CompAcks %0d", n_iwb, n_reads,
             n_wbs, n_compacks);
    if (n_at_once == 0 || n_freed_in_t1 == 0 || n_freed_at_park == n_freed_in_t1 || n_free_with_answer == 0)
      fail("no answer served at once, no free in t1 or t2 of a park, or no free with a released answer");
    $display("busy found %0d, cycles with the reservation short and snoops parked %0d", n_busy,
             n_resv_low);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
