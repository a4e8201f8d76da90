// ============================================================================
// tb_grf_l2_up.sv : unit testbench for grf_l2_up
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_l2_up;

  localparam int READS = 8;
  localparam int WBS = 8;
  localparam int HOME_IDS = 8;
  localparam int MARK_IDS = 16;
  localparam int RECALL_IDS = 8;
  localparam int ANS_LINES = 4;
  localparam int REQ_CREDITS = 4;
  localparam int RSP_CREDITS = 4;
  localparam int DAT_CREDITS = 4;
  localparam int SNP_CREDITS = 8;
  localparam int RSPIN_CREDITS = 4;
  localparam int DATIN_CREDITS = 4;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int HIT_FIRST_BEAT = 6;

  // channel encodings of grf_defs.vh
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

  // L2 encodings of grf_l2_defs.vh
  localparam logic [1:0] USNP_HOME = 2'd0;
  localparam logic [1:0] USNP_MARKED = 2'd1;
  localparam logic [1:0] USNP_RECALL = 2'd2;
  localparam logic [1:0] DEST_UP = 2'd0;

  // ops of the pipe model
  localparam logic [2:0] OP_NONE = 3'd0;
  localparam logic [2:0] OP_READ = 3'd1;
  localparam logic [2:0] OP_WB = 3'd2;
  localparam logic [2:0] OP_FILL = 3'd3;
  localparam logic [2:0] OP_SNP = 3'd4;
  localparam logic [2:0] OP_ANS = 3'd5;
  localparam logic [2:0] OP_LOOK = 3'd6;
  localparam logic [1:0] DEC_HIT = 2'd0;
  localparam logic [1:0] DEC_MISS = 2'd1;
  localparam logic [1:0] DEC_HELD = 2'd2;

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

  logic         lsu_req_valid;
  logic [  1:0] lsu_req_opcode;
  logic [  3:0] lsu_req_txn;
  logic [ 37:0] lsu_req_addr;
  logic         up_req_credit;
  logic         lsu_rsp_valid;
  logic         lsu_rsp_opcode;
  logic [  2:0] lsu_rsp_resp;
  logic [  5:0] lsu_rsp_id;
  logic         up_rsp_credit;
  logic         lsu_dat_valid;
  logic         lsu_dat_kind;
  logic [  5:0] lsu_dat_id;
  logic         lsu_dat_beat;
  logic [255:0] lsu_dat_data;
  logic         up_dat_credit;
  logic         up_snp_valid;
  logic         up_snp_opcode;
  logic [  5:0] up_snp_id;
  logic [ 37:0] up_snp_addr;
  logic         up_snp_mark;
  logic [  3:0] up_snp_entry;
  logic         lsu_snp_credit;
  logic         up_rspin_valid;
  logic         up_rspin_opcode;
  logic [  3:0] up_rspin_txn;
  logic         lsu_rspin_credit;
  logic         up_dat_valid;
  logic [  3:0] up_dat_txn;
  logic         up_dat_beat;
  logic [  1:0] up_dat_grant;
  logic         up_dat_error;
  logic [255:0] up_dat_data;
  logic         lsu_datin_credit;
  logic         l2u_rd_valid;
  logic [  3:0] l2u_rd_txn;
  logic [ 37:0] l2u_rd_line;
  logic         l2u_rd_unique;
  logic         l2u_wb_valid;
  logic [  3:0] l2u_wb_txn;
  logic [ 37:0] l2u_wb_line;
  logic [511:0] l2u_t2_wb_data;
  logic [511:0] l2u_t2_ans_data;
  logic         l2u_t2_unacked;
  logic         l2u_t2_wbpend;
  logic         l2u_rsp_room;
  logic         l2u_snpq_room;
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
  logic         l2u_compack_valid;
  logic         l2u_proto_valid;
  logic [ 37:0] l2u_proto_line;
  logic         l2p_rd_ready;
  logic         l2p_wb_ready;
  logic         l2p_t1_valid;
  logic [ 37:0] l2p_t1_line;
  logic [  1:0] l2p_t1_ans_idx;
  logic         l2p_t2_rsp_valid;
  logic [  3:0] l2p_t2_rsp_txn;
  logic [  1:0] l2p_t2_rsp_grant;
  logic         l2p_t2_rd_done;
  logic         l2p_t2_rd_held;
  logic [  3:0] l2p_t2_rd_txn;
  logic         l2p_t2_wb_done;
  logic [  3:0] l2p_t2_wb_txn;
  logic         l2p_t2_usnp_valid;
  logic         l2p_t2_usnp_unique;
  logic [ 37:0] l2p_t2_usnp_line;
  logic [  1:0] l2p_t2_usnp_kind;
  logic [  3:0] l2p_t2_usnp_idx;
  logic         l2p_t2_ans_release;
  logic         l2d_d2_valid;
  logic [  1:0] l2d_d2_dest;
  logic [  3:0] l2d_d2_tag;
  logic [511:0] l2d_d2_data;
  logic         l2m_err_valid;
  logic [  3:0] l2m_err_txn;
  logic [  1:0] l2c_ansbuf_idx;
  logic         l2c_ans_release;
  logic [  1:0] l2c_ans_release_idx;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_l2_up u_dut (.*);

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

  // A small pool makes lines meet in the busy checks
  function automatic logic [37:0] pool_line(int k);
    return 38'h1_0000 + 38'(k) * 38'h41;
  endfunction

  function automatic bit has_data(logic [2:0] resp);
    return resp == R_I_D || resp == R_S_D;
  endfunction

  // Flat index of a snoop id over the three kinds
  function automatic int id_flat(logic [1:0] kind, logic [3:0] idx);
    case (kind)
      USNP_HOME: return int'(idx);
      USNP_MARKED: return HOME_IDS + int'(idx);
      default: return HOME_IDS + MARK_IDS + int'(idx);
    endcase
  endfunction

  localparam int IDS = HOME_IDS + MARK_IDS + RECALL_IDS;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------

  bit traffic;
  int read_rate;
  int wb_rate;
  int snoop_rate;
  int pool_size;
  int rsp_rate;
  int dat_rate;
  int return_rate;
  int grant_rate;
  int hit_rate;
  int held_rate;
  int error_rate;
  int home_delay;
  int ack_delay;
  int answer_delay;
  int coh_rate;
  bit grant_reads_only;

  // --------------------------------------------------------------------------
  // LSU model
  // --------------------------------------------------------------------------

  // Read txns at the LSU
  bit           rd_out       [READS];
  logic [ 37:0] rd_line      [READS];
  bit           rd_unique    [READS];
  logic [  1:0] rd_got       [READS];
  int           rd_ack_at    [READS];
  int           rd_sent_at   [READS];

  // Fill the unit was told to send, by txn
  bit           fill_exp     [READS];
  bit           fill_err     [READS];
  logic [  1:0] fill_grant   [READS];
  logic [511:0] fill_data    [READS];
  int           fill_claim_at[READS];

  // Pipe-side view of a read: 0 none, 1 at the unit, 2 in the pipe, 3 miss at
  // the home, 4 fill claimed and not acknowledged
  int           rd_pipe      [READS];
  int           miss_ready_at[READS];
  bit           miss_error   [READS];

  // WriteBacks at the LSU and in the unit
  bit           wb_out       [WBS];
  logic [ 37:0] wb_line      [WBS];
  logic [511:0] wb_data      [WBS];
  bit           wb_pend      [WBS];
  bit           wb_acked     [WBS];

  // Outgoing LSU flits
  typedef struct packed {
    logic       opcode;
    logic [2:0] resp;
    logic [5:0] id;
  } rsp_t;

  typedef struct packed {
    logic         kind;
    logic [5:0]   id;
    logic         beat;
    logic [255:0] data;
  } beat_t;

  rsp_t  rsp_queue[$];
  beat_t dat_queue[$];

  int    req_credits;
  int    rsp_credits;
  int    dat_credits;
  int    snp_owed;
  int    rspin_owed;
  int    datin_owed;
  int    snp_held;
  int    rspin_held;
  int    datin_held;
  int    beats_sent;
  int    dat_returns;

  // Snoops: pushed by the pipe, seen by the LSU, answered
  typedef struct packed {
    logic        unique_snp;
    logic [37:0] line;
    logic [1:0]  kind;
    logic [3:0]  idx;
  } snp_t;

  snp_t         snp_expect     [$];
  bit           id_busy        [IDS];
  bit           id_answered    [IDS];
  bit           id_data        [IDS];
  logic [511:0] id_line_data   [IDS];
  int           id_answer_at   [IDS];
  logic [  2:0] id_resp        [IDS];
  bit           id_beats_out   [IDS];
  bit           id_ansdat_seen [IDS];
  snp_t         id_snoop       [IDS];

  // Answer lines as the unit reports them
  bit           line_busy      [ANS_LINES];
  int           line_id        [ANS_LINES];
  bit           line_pipe_user [ANS_LINES];
  bit           line_coh_user  [ANS_LINES];
  int           pipe_reads     [$];
  int           coh_reads      [$];

  // Expected registered answers
  typedef struct packed {
    logic [1:0] kind;
    logic [3:0] idx;
    logic [2:0] resp;
  } ans_t;

  bit   ans_due;
  ans_t ans_expect;
  bit   ans_due_next;
  ans_t ans_expect_next;
  int   id_rsp_at      [IDS];
  int   beats_left     [IDS];

  // Counts
  int   n_reads;
  int   n_hits;
  int   n_fills;
  int   n_errors;
  int   n_held;
  int   n_wbs;
  int   n_snoops;
  int   n_answers;
  int   unanswered;
  int   n_data_answers;
  int   n_looks;
  int   n_unacked_hits;
  int   n_wbpend_hits;

  // --------------------------------------------------------------------------
  // Pipe model
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [2:0]  op;
    logic [3:0]  txn;
    logic [37:0] line;
    logic        unique_op;
    logic [1:0]  dec;
    logic [1:0]  grant;
    logic [1:0]  skind;
    logic [3:0]  sidx;
    logic [1:0]  aline;
    logic        exp_unacked;
    logic        exp_wbpend;
  } op_t;

  op_t          t1_op;
  op_t          t2_op;
  logic         t2_block;  // line busy for the op in t2, as the pipe sees it
  bit           snoop_live     [IDS];
  op_t          model_op;
  logic [  1:0] pick;  // 0 none, 1 read offer, 2 write-back offer, 3 model op

  // Data delivered in d2, two cycles after a claim
  logic         d1_valid;
  logic [511:0] d1_data;
  logic [  3:0] d1_tag;
  logic         d2_valid;
  logic [  3:0] d2_tag;
  logic [511:0] d2_data;
  int           d2_noise;

  assign l2p_rd_ready       = (pick == 2'd1) && l2u_rd_valid;
  assign l2p_wb_ready       = (pick == 2'd2) && l2u_wb_valid;
  assign l2p_t1_valid       = (t1_op.op != OP_NONE);
  assign l2p_t1_line        = t1_op.line;
  assign l2p_t1_ans_idx     = t1_op.aline;
  assign l2p_t2_rd_done     = (t2_op.op == OP_READ) && !t2_block &&
                              ((t2_op.dec == DEC_HIT && l2u_rsp_room) || t2_op.dec == DEC_MISS);
  assign l2p_t2_rd_held     = (t2_op.op == OP_READ) &&
                              (t2_op.dec == DEC_HELD || t2_block ||
                               (t2_op.dec == DEC_HIT && !l2u_rsp_room));
  assign l2p_t2_rd_txn      = t2_op.txn;
  assign l2p_t2_rsp_valid   = ((t2_op.op == OP_READ && t2_op.dec == DEC_HIT) || t2_op.op == OP_FILL) &&
                              l2u_rsp_room && !t2_block;
  assign l2p_t2_rsp_txn     = t2_op.txn;
  assign l2p_t2_rsp_grant   = t2_op.grant;
  assign l2p_t2_wb_done     = (t2_op.op == OP_WB);
  assign l2p_t2_wb_txn      = t2_op.txn;
  assign l2p_t2_usnp_valid  = (t2_op.op == OP_SNP) && l2u_snpq_room && !t2_block;
  assign l2p_t2_usnp_unique = t2_op.unique_op;
  assign l2p_t2_usnp_line   = t2_op.line;
  assign l2p_t2_usnp_kind   = t2_op.skind;
  assign l2p_t2_usnp_idx    = t2_op.sidx;
  assign l2p_t2_ans_release = (t2_op.op == OP_ANS);

  // The data unit delivers other lines when it has no fill for the unit
  assign l2d_d2_valid       = d2_valid || (d2_noise != 0);
  assign l2d_d2_dest        = d2_valid ? DEST_UP : 2'(1 + (d2_noise % 3));
  assign l2d_d2_tag         = d2_valid ? d2_tag : 4'(d2_noise);
  assign l2d_d2_data        = d2_valid ? d2_data : {16{32'hdead_beef}};

  // --------------------------------------------------------------------------
  // Reference of the busy checks
  // --------------------------------------------------------------------------

  function automatic bit model_unacked(logic [37:0] line);
    for (int t = 0; t < READS; t++) begin
      if (rd_pipe[t] == 4 && rd_line[t] == line) return 1;
    end
    return 0;
  endfunction

  function automatic bit model_snooped(logic [37:0] line);
    for (int k = 0; k < IDS; k++) begin
      if (snoop_live[k] && id_snoop[k].line == line) return 1;
    end
    return 0;
  endfunction

  function automatic bit model_wbpend(logic [37:0] line);
    for (int t = 0; t < WBS; t++) begin
      if (wb_pend[t] && wb_line[t] == line) return 1;
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Reset of the models
  // --------------------------------------------------------------------------

  task automatic reset_models();
    for (int t = 0; t < READS; t++) begin
      rd_out[t]   = 0;
      rd_got[t]   = 0;
      rd_pipe[t]  = 0;
      fill_exp[t] = 0;
    end
    for (int t = 0; t < WBS; t++) begin
      wb_out[t]   = 0;
      wb_pend[t]  = 0;
      wb_acked[t] = 0;
    end
    for (int k = 0; k < IDS; k++) begin
      id_busy[k]        = 0;
      id_answered[k]    = 0;
      id_beats_out[k]   = 0;
      id_ansdat_seen[k] = 0;
      id_answer_at[k]   = -1;
      id_rsp_at[k]      = -1;
      beats_left[k]     = 0;
      snoop_live[k]     = 0;
    end
    for (int k = 0; k < ANS_LINES; k++) begin
      line_busy[k]      = 0;
      line_pipe_user[k] = 0;
      line_coh_user[k]  = 0;
    end
    rsp_queue.delete();
    dat_queue.delete();
    snp_expect.delete();
    pipe_reads.delete();
    coh_reads.delete();
    ans_due     = 0;
    unanswered  = 0;
    req_credits = REQ_CREDITS;
    rsp_credits = RSP_CREDITS;
    dat_credits = DAT_CREDITS;
    snp_owed    = 0;
    rspin_owed  = 0;
    datin_owed  = 0;
    snp_held    = 0;
    rspin_held  = 0;
    datin_held  = 0;
    beats_sent  = 0;
    dat_returns = 0;
    t1_op       <= '0;
    t2_op       <= '0;
    t2_block    <= 0;
    model_op    <= '0;
    pick        <= 2'd0;
    d1_valid    = 0;
    d2_valid    <= 0;
    d2_noise    <= 0;
  endtask

  task automatic drive_idle();
    lsu_req_valid       <= 0;
    lsu_req_opcode      <= RD_SHARED;
    lsu_req_txn         <= 0;
    lsu_req_addr        <= 0;
    lsu_rsp_valid       <= 0;
    lsu_rsp_opcode      <= RSP_SNPRESP;
    lsu_rsp_resp        <= R_I;
    lsu_rsp_id          <= 0;
    lsu_dat_valid       <= 0;
    lsu_dat_kind        <= DAT_WB;
    lsu_dat_id          <= 0;
    lsu_dat_beat        <= 0;
    lsu_dat_data        <= 0;
    lsu_snp_credit      <= 0;
    lsu_rspin_credit    <= 0;
    lsu_datin_credit    <= 0;
    l2m_err_valid       <= 0;
    l2m_err_txn         <= 0;
    l2c_ansbuf_idx      <= 0;
    l2c_ans_release     <= 0;
    l2c_ans_release_idx <= 0;
  endtask

  // --------------------------------------------------------------------------
  // Checks of the outputs of the cycle that ends
  // --------------------------------------------------------------------------

  // Sampled in the clock edge's active region, so every value is that of
  // the cycle that ends, flops of the unit included.
  bit   unacked_before;
  bit   wbpend_before;
  bit   req_flit_cur;
  bit   rsp_flit_cur;
  bit   req_flit_last;
  bit   rsp_flit_last;
  bit   proto_allowed;
  bit   inject_rsp_valid;
  rsp_t inject_rsp;
  bit   inject_beat_valid;
  bit   inject_req_valid;
  bit   inject_dup_valid;
  int   last_wb_txn;
  bit   req_stray_cur;
  bit   req_stray_last;
  beat_t inject_beat;
  bit   proto_seen;
  logic [37:0] proto_seen_line;
  bit   coh_read_active;
  int   coh_read_line;
  bit   coh_release_due;
  int   coh_release_line;
  logic exp_look_unacked;
  logic exp_look_wbpend;
  bit   look_due;

  task automatic check_cycle();
    // credit returns one cycle after REQ and RSP flits
    if (up_req_credit !== req_flit_last) fail("REQ credit not returned the cycle after its flit");
    if (up_rsp_credit !== rsp_flit_last) fail("RSP credit not returned the cycle after its flit");
    if (up_req_credit) req_credits++;
    if (up_rsp_credit) rsp_credits++;
    if (up_dat_credit) begin
      dat_credits++;
      dat_returns++;
    end
    if (req_credits > REQ_CREDITS || rsp_credits > RSP_CREDITS || dat_credits > DAT_CREDITS)
      fail("the unit returned more credits than it was given");
    if (l2u_proto_valid && !proto_allowed)
      fail($sformatf("protocol error reported for %h", l2u_proto_line));
    if (l2u_proto_valid && proto_allowed) begin
      proto_seen      = 1;
      proto_seen_line = l2u_proto_line;
    end

    // the forward is a decode of the port in the same cycle
    if (l2u_fwd_valid !== (lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP &&
                           lsu_rsp_id[5:4] == USNP_MARKED))
      fail("forward valid does not follow the answer at the port");
    else if (l2u_fwd_valid && (l2u_fwd_entry !== lsu_rsp_id[3:0] || l2u_fwd_resp !== lsu_rsp_resp))
      fail("forward fields differ from the port");

    // registered answers, one cycle after the flit
    if (l2u_ans_valid !== ans_due) fail("answer not reported the cycle after its flit");
    else if (ans_due && {l2u_ans_kind, l2u_ans_idx, l2u_ans_resp} !== ans_expect)
      fail("answer fields differ");
    ans_due = 0;

    // busy checks of the op now in t2
    if (look_due) begin
      checks++;
      if (l2u_t2_unacked !== exp_look_unacked)
        fail($sformatf("unacked %b, expected %b for %h", l2u_t2_unacked, exp_look_unacked,
                       t2_op.line));
      if (l2u_t2_wbpend !== exp_look_wbpend)
        fail($sformatf("wbpend %b, expected %b for %h", l2u_t2_wbpend, exp_look_wbpend,
                       t2_op.line));
      if (exp_look_unacked) n_unacked_hits++;
      if (exp_look_wbpend) n_wbpend_hits++;
    end

    // offers carry the fields of their txn
    if (l2u_rd_valid) begin
      if (l2u_rd_txn[3] || !rd_out[l2u_rd_txn[2:0]] || rd_pipe[l2u_rd_txn[2:0]] != 1)
        fail($sformatf("read offer for txn %0d not waiting", l2u_rd_txn));
      else if (l2u_rd_line !== rd_line[l2u_rd_txn[2:0]] ||
               l2u_rd_unique !== rd_unique[l2u_rd_txn[2:0]])
        fail("read offer fields differ");
    end
    if (l2u_wb_valid) begin
      if (!l2u_wb_txn[3] || !wb_pend[l2u_wb_txn[2:0]])
        fail($sformatf("write-back offer for txn %0d not waiting", l2u_wb_txn));
      else if (l2u_wb_line !== wb_line[l2u_wb_txn[2:0]]) fail("write-back offer line differs");
    end

    // write-back data in t2
    if (t2_op.op == OP_WB) begin
      checks++;
      if (l2u_t2_wb_data !== wb_data[t2_op.txn[2:0]])
        fail($sformatf("write-back data of txn %0d differs in t2", t2_op.txn));
    end

    // answer line data in t2
    if (t2_op.op == OP_ANS) begin
      checks++;
      if (!line_busy[t2_op.aline] || !line_pipe_user[t2_op.aline])
        fail("pipe read of a line it does not hold");
      else if (l2u_t2_ans_data !== id_line_data[line_id[t2_op.aline]])
        fail($sformatf("answer line %0d data differs in t2", t2_op.aline));
    end

    // answer line data read by grf_l2_coh
    if (coh_read_active) begin
      checks++;
      if (l2u_ansbuf_data !== id_line_data[line_id[coh_read_line]])
        fail($sformatf("answer line %0d data differs at the coh port", coh_read_line));
    end
  endtask

  // --------------------------------------------------------------------------
  // LSU side
  // --------------------------------------------------------------------------

  // A free txn, searched from a random start
  function automatic int free_slot(bit used[8]);
    int start;
    start = $urandom % 8;
    for (int k = 0; k < 8; k++) if (!used[(start+k)%8]) return (start + k) % 8;
    return -1;
  endfunction

  task automatic lsu_receive();
    // fills
    if (up_dat_valid) begin
      int t;
      datin_held++;
      datin_owed++;
      t = int'(up_dat_txn[2:0]);
      checks++;
      if (up_dat_txn[3] || !fill_exp[t]) begin
        fail($sformatf("fill beat for txn %0d with no fill", up_dat_txn));
      end else if (rd_got[t][up_dat_beat]) begin
        fail($sformatf("fill beat %0d of txn %0d twice", up_dat_beat, t));
      end else begin
        if (up_dat_error !== fill_err[t] || up_dat_grant !== fill_grant[t])
          fail($sformatf("fill of txn %0d: error %b grant %0d", t, up_dat_error, up_dat_grant));
        if (fill_err[t] ? up_dat_data !== '0 :
            up_dat_data !== fill_data[t][up_dat_beat*256+:256])
          fail($sformatf("fill beat %0d of txn %0d data differs", up_dat_beat, t));
        if (!up_dat_beat && fill_claim_at[t] >= 0 && cycle - fill_claim_at[t] < 3)
          fail("fill beat before its line could arrive");
        rd_got[t][up_dat_beat] = 1;
        if (rd_got[t] == 2'b11) begin
          rd_ack_at[t] = cycle + ($urandom % (ack_delay + 1));
          progress++;
        end
      end
    end
    if (datin_held > DATIN_CREDITS) fail("fill beat sent without a DAT-in credit");

    // WbAck
    if (up_rspin_valid) begin
      int t;
      rspin_held++;
      rspin_owed++;
      t = int'(up_rspin_txn[2:0]);
      checks++;
      if (!up_rspin_txn[3] || !wb_out[t] || wb_pend[t] || wb_acked[t])
        fail($sformatf("WbAck for txn %0d not due", up_rspin_txn));
      else begin
        wb_acked[t] = 1;
        wb_out[t]   = 0;
        progress++;
      end
    end
    if (rspin_held > RSPIN_CREDITS) fail("WbAck sent without an RSP-in credit");

    // snoops
    if (up_snp_valid) begin
      snp_t s;
      int   k;
      snp_held++;
      snp_owed++;
      checks++;
      if (snp_expect.size() == 0) begin
        fail("snoop with none queued");
      end else begin
        s = snp_expect.pop_front();
        if (up_snp_id !== {s.kind, s.idx} || up_snp_addr !== s.line ||
            up_snp_opcode !== s.unique_snp || up_snp_mark !== (s.kind == USNP_MARKED) ||
            (s.kind == USNP_MARKED && up_snp_entry !== s.idx))
          fail($sformatf("snoop %h differs from the one queued", up_snp_id));
        k = id_flat(s.kind, s.idx);
        id_answer_at[k] = cycle + 1 + ($urandom % (answer_delay + 1));
        n_snoops++;
        unanswered++;
        progress++;
      end
    end
    if (snp_held > SNP_CREDITS) fail("snoop sent without an SNP credit");
  endtask

  task automatic lsu_send();
    bit req_sent;
    bit rsp_sent;

    // credits back to the unit
    lsu_snp_credit   <= 0;
    lsu_rspin_credit <= 0;
    lsu_datin_credit <= 0;
    if (snp_owed > 0 && chance(return_rate)) begin
      lsu_snp_credit <= 1;
      snp_owed--;
      snp_held--;
    end
    if (rspin_owed > 0 && chance(return_rate)) begin
      lsu_rspin_credit <= 1;
      rspin_owed--;
      rspin_held--;
    end
    if (datin_owed > 0 && chance(return_rate)) begin
      lsu_datin_credit <= 1;
      datin_owed--;
      datin_held--;
    end

    // CompAcks and answers due
    for (int t = 0; t < READS; t++) begin
      if (rd_out[t] && rd_got[t] == 2'b11 && rd_ack_at[t] >= 0 && cycle >= rd_ack_at[t]) begin
        rsp_queue.push_back('{opcode: RSP_COMPACK, resp: R_I, id: 6'(t)});
        rd_ack_at[t] = -1;
      end
    end
    for (int k = 0; k < IDS; k++) begin
      if (id_busy[k] && !id_answered[k] && id_answer_at[k] >= 0 && cycle >= id_answer_at[k]) begin
        snp_t       s;
        logic [2:0] resp;
        int         pick_resp;
        s = id_snoop[k];
        pick_resp = $urandom % 4;
        case (pick_resp)
          0: resp = R_I;
          1: resp = s.unique_snp ? R_I_D : R_S;
          2: resp = s.unique_snp ? R_I_D : R_S_D;
          default: resp = chance(50) ? R_I_WB : R_I;
        endcase
        id_answered[k]  = 1;
        unanswered--;
        id_answer_at[k] = -1;
        id_resp[k]      = resp;
        id_data[k]      = has_data(resp);
        if (has_data(resp)) begin
          logic [511:0] d;
          d = random_line();
          id_line_data[k] = d;
          // beats may come ahead of the RSP flit
          if (chance(30)) begin
            dat_queue.push_back('{kind: DAT_SNP, id: {s.kind, s.idx}, beat: 1'b1, data: d[511:256]});
            dat_queue.push_back('{kind: DAT_SNP, id: {s.kind, s.idx}, beat: 1'b0, data: d[255:0]});
          end else begin
            dat_queue.push_back('{kind: DAT_SNP, id: {s.kind, s.idx}, beat: 1'b0, data: d[255:0]});
            dat_queue.push_back('{kind: DAT_SNP, id: {s.kind, s.idx}, beat: 1'b1, data: d[511:256]});
          end
          n_data_answers++;
        end
        rsp_queue.push_back('{opcode: RSP_SNPRESP, resp: resp, id: {s.kind, s.idx}});
      end
    end

    // REQ: a new read or WriteBack, or a malformed one of a directed test
    lsu_req_valid <= 0;
    req_sent = 0;
    req_stray_cur = 0;
    if (inject_req_valid && req_credits > 0) begin
      lsu_req_valid  <= 1;
      lsu_req_opcode <= WRITEBACK;
      lsu_req_txn    <= 4'd5;
      lsu_req_addr   <= 38'h2_5555;
      req_sent         = 1;
      req_stray_cur    = 1;
      inject_req_valid = 0;
    end
    if (inject_dup_valid && req_credits > 0) begin
      lsu_req_valid  <= 1;
      lsu_req_opcode <= WRITEBACK;
      lsu_req_txn    <= {1'b1, 3'(last_wb_txn)};
      lsu_req_addr   <= 38'h2_6666;
      req_sent         = 1;
      req_stray_cur    = 1;
      inject_dup_valid = 0;
    end
    if (!req_sent && traffic && req_credits > 0) begin
      if (chance(read_rate)) begin
        int t;
        t = free_slot(rd_out);
        if (t >= 0) begin
          rd_out[t]     = 1;
          rd_line[t]    = pool_line($urandom % pool_size);
          rd_unique[t]  = chance(40);
          rd_got[t]     = 0;
          rd_ack_at[t]  = -1;
          rd_sent_at[t] = cycle + 1;
          lsu_req_valid  <= 1;
          lsu_req_opcode <= rd_unique[t] ? RD_UNIQUE : RD_SHARED;
          lsu_req_txn    <= 4'(t);
          lsu_req_addr   <= rd_line[t];
          req_sent = 1;
          n_reads++;
        end
      end
      if (!req_sent && chance(wb_rate)) begin
        int t;
        t = free_slot(wb_out);
        if (t >= 0) begin
          logic [511:0] d;
          d = random_line();
          wb_out[t]   = 1;
          wb_acked[t] = 0;
          wb_line[t]  = pool_line($urandom % pool_size);
          wb_data[t]  = d;
          lsu_req_valid  <= 1;
          lsu_req_opcode <= WRITEBACK;
          lsu_req_txn    <= {1'b1, 3'(t)};
          lsu_req_addr   <= wb_line[t];
          last_wb_txn = t;
          dat_queue.push_back('{kind: DAT_WB, id: {3'b001, 3'(t)}, beat: 1'b0, data: d[255:0]});
          dat_queue.push_back('{kind: DAT_WB, id: {3'b001, 3'(t)}, beat: 1'b1, data: d[511:256]});
          req_sent = 1;
          n_wbs++;
        end
      end
    end
    req_flit_cur = req_sent;
    if (req_sent) req_credits--;

    // RSP, with a flit of a directed test ahead of the queue
    lsu_rsp_valid <= 0;
    rsp_sent = 0;
    if (inject_rsp_valid) begin
      rsp_queue.push_front(inject_rsp);
      inject_rsp_valid = 0;
    end
    if (inject_beat_valid) begin
      dat_queue.push_front(inject_beat);
      inject_beat_valid = 0;
    end
    if (rsp_credits > 0 && rsp_queue.size() > 0 && (chance(rsp_rate) || proto_allowed)) begin
      rsp_t r;
      r = rsp_queue.pop_front();
      lsu_rsp_valid  <= 1;
      lsu_rsp_opcode <= r.opcode;
      lsu_rsp_resp   <= r.resp;
      lsu_rsp_id     <= r.id;
      rsp_sent = 1;
      rsp_credits--;
      if (proto_allowed) begin
        // a stray flit of a directed test
      end else if (r.opcode == RSP_COMPACK) begin
        rd_out[r.id[2:0]] = 0;
        if (rd_pipe[r.id[2:0]] != 4) fail("CompAck for a read with no fill");
      end else begin
        int k;
        k = id_flat(r.id[5:4], r.id[3:0]);
        ans_expect_next = '{kind: r.id[5:4], idx: r.id[3:0], resp: r.resp};
        ans_due_next = 1;
        id_rsp_at[k] = cycle + 1;
        n_answers++;
      end
    end
    rsp_flit_cur = rsp_sent;

    // DAT
    lsu_dat_valid <= 0;
    if (dat_credits > 0 && dat_queue.size() > 0 && (chance(dat_rate) || proto_allowed)) begin
      beat_t b;
      b = dat_queue.pop_front();
      lsu_dat_valid <= 1;
      lsu_dat_kind  <= b.kind;
      lsu_dat_id    <= b.id;
      lsu_dat_beat  <= b.beat;
      lsu_dat_data  <= b.data;
      dat_credits--;
      beats_sent++;
      if (b.kind == DAT_SNP && !proto_allowed) begin
        int k;
        k = id_flat(b.id[5:4], b.id[3:0]);
        beats_left[k]--;
        if (beats_left[k] == 0) id_beats_out[k] = 1;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Pipe, data and coh models
  // --------------------------------------------------------------------------

  task automatic pipe_step();
    op_t          granted;
    op_t          next_model;
    logic   [1:0] next_pick;

    // data of a claim goes out two cycles after its t2
    d2_valid <= d1_valid;
    d2_data  <= d1_data;
    d2_tag   <= d1_tag;
    d1_valid = 0;
    d2_noise <= chance(20) ? 1 + ($urandom % 9) : 0;

    // events of the op in t2
    case (t2_op.op)
      OP_READ, OP_FILL: begin
        int t;
        t = int'(t2_op.txn[2:0]);
        if (l2p_t2_rsp_valid) begin
          rd_pipe[t]       = 4;
          fill_exp[t]      = 1;
          fill_err[t]      = 0;
          fill_grant[t]    = t2_op.grant;
          fill_data[t]     = random_line();
          fill_claim_at[t] = cycle;
          d1_valid         = 1;
          d1_data          = fill_data[t];
          d1_tag           = t2_op.txn;
          if (t2_op.op == OP_READ) n_hits++;
          else n_fills++;
        end else if (t2_op.op == OP_FILL) begin
          rd_pipe[t]       = 3;
          miss_ready_at[t] = cycle;
        end else if (l2p_t2_rd_done) begin
          rd_pipe[t]       = 3;
          miss_ready_at[t] = cycle + 1 + ($urandom % (home_delay + 1));
          miss_error[t]    = chance(error_rate);
        end else begin
          rd_pipe[t] = 1;
          n_held++;
        end
      end
      OP_WB: begin
        wb_pend[t2_op.txn[2:0]] = 0;
      end
      OP_SNP: begin
        int k;
        k = id_flat(t2_op.skind, t2_op.sidx);
        if (l2p_t2_usnp_valid) begin
          snp_expect.push_back('{unique_snp: t2_op.unique_op, line: t2_op.line, kind: t2_op.skind,
                                 idx: t2_op.sidx});
          id_snoop[k]       = '{unique_snp: t2_op.unique_op, line: t2_op.line, kind: t2_op.skind,
                                idx: t2_op.sidx};
          id_answered[k]    = 0;
          id_answer_at[k]   = -1;
          id_rsp_at[k]      = -1;
          id_beats_out[k]   = 0;
          id_ansdat_seen[k] = 0;
          id_data[k]        = 0;
          beats_left[k]     = 2;
          snoop_live[k]     = 1;
        end else begin
          id_busy[k] = 0;
        end
      end
      OP_ANS: begin
        line_pipe_user[t2_op.aline] = 0;
      end
      default: ;
    endcase

    // the op granted in the cycle that ends moves to t1
    granted = '0;
    if (l2p_rd_ready) begin
      int t;
      t = int'(l2u_rd_txn[2:0]);
      granted.op        = OP_READ;
      granted.txn       = l2u_rd_txn;
      granted.line      = l2u_rd_line;
      granted.unique_op = l2u_rd_unique;
      if (chance(held_rate)) granted.dec = DEC_HELD;
      else if (chance(hit_rate)) granted.dec = DEC_HIT;
      else granted.dec = DEC_MISS;
      granted.grant = (l2u_rd_unique || chance(50)) ? GRANT_E : GRANT_S;
      rd_pipe[t]    = 2;
    end else if (l2p_wb_ready) begin
      granted.op   = OP_WB;
      granted.txn  = l2u_wb_txn;
      granted.line = l2u_wb_line;
    end else if (pick == 2'd3) begin
      granted = model_op;
      if (model_op.op == OP_FILL) rd_pipe[model_op.txn[2:0]] = 5;
      if (model_op.op == OP_ANS) void'(pipe_reads.pop_front());
    end

    // busy checks of the op leaving t1, on the state before this cycle's events
    look_due = 0;
    if (t1_op.op != OP_NONE) begin
      look_due         = 1;
      exp_look_unacked = unacked_before;
      exp_look_wbpend  = wbpend_before;
      n_looks++;
    end
    t2_op <= t1_op;
    t1_op <= granted;

    // the pipe holds a snoop of a line with a live snoop or an unacknowledged
    // fill, and a hit or fill of a line with a live snoop
    case (t1_op.op)
      OP_SNP: t2_block <= model_snooped(t1_op.line) || model_unacked(t1_op.line);
      OP_READ, OP_FILL: t2_block <= model_snooped(t1_op.line);
      default: t2_block <= 0;
    endcase

    // the model op and the source of the next grant
    next_model = '0;
    for (int t = 0; t < READS && next_model.op == OP_NONE; t++) begin
      if (rd_pipe[t] == 3 && !miss_error[t] && cycle >= miss_ready_at[t]) begin
        next_model.op    = OP_FILL;
        next_model.txn   = 4'(t);
        next_model.line  = rd_line[t];
        next_model.grant = rd_unique[t] ? GRANT_E : (chance(50) ? GRANT_E : GRANT_S);
      end
    end
    if (next_model.op == OP_NONE && pipe_reads.size() > 0) begin
      next_model.op    = OP_ANS;
      next_model.aline = 2'(pipe_reads[0]);
      next_model.line  = id_snoop[line_id[pipe_reads[0]]].line;
    end
    if (next_model.op == OP_NONE && traffic && chance(snoop_rate)) begin
      int         k;
      logic [1:0] kind;
      logic [3:0] idx;
      case ($urandom % 3)
        0: begin
          kind = USNP_HOME;
          idx  = 4'($urandom % HOME_IDS);
        end
        1: begin
          kind = USNP_MARKED;
          idx  = 4'($urandom % MARK_IDS);
        end
        default: begin
          kind = USNP_RECALL;
          idx  = 4'($urandom % RECALL_IDS);
        end
      endcase
      k = id_flat(kind, idx);
      if (!id_busy[k]) begin
        next_model.op        = OP_SNP;
        next_model.skind     = kind;
        next_model.sidx      = idx;
        next_model.line      = pool_line($urandom % pool_size);
        next_model.unique_op = chance(50);
      end
    end
    if (next_model.op == OP_NONE) begin
      next_model.op   = OP_LOOK;
      next_model.line = pool_line($urandom % pool_size);
    end

    if (grant_reads_only) begin
      next_pick = 2'd1;
    end else if (!chance(grant_rate)) begin
      next_pick = 2'd0;
    end else begin
      int r;
      r = $urandom % 10;
      if (r < 4) next_pick = 2'd1;
      else if (r < 7) next_pick = 2'd2;
      else next_pick = 2'd3;
      if ((next_model.op == OP_FILL || next_model.op == OP_ANS) && chance(60)) next_pick = 2'd3;
    end
    if (next_pick == 2'd3 && next_model.op == OP_SNP) begin
      int k;
      k = id_flat(next_model.skind, next_model.sidx);
      id_busy[k]      = 1;
      id_answered[k]  = 0;
      id_answer_at[k] = -1;
      id_rsp_at[k]    = -1;
    end
    model_op <= next_model;
    pick     <= next_pick;
  endtask




  // Fill errors from the miss unit
  task automatic mshr_step();
    if (l2m_err_valid) begin
      int t;
      t = int'(l2m_err_txn[2:0]);
      rd_pipe[t]       = 4;
      fill_exp[t]      = 1;
      fill_err[t]      = 1;
      fill_grant[t]    = GRANT_S;
      fill_claim_at[t] = -1;
      n_errors++;
    end
    l2m_err_valid <= 0;
    for (int t = 0; t < READS; t++) begin
      if (rd_pipe[t] == 3 && miss_error[t] && cycle >= miss_ready_at[t] &&
          !(l2m_err_valid && l2m_err_txn[2:0] == 3'(t))) begin
        l2m_err_valid <= 1;
        l2m_err_txn   <= 4'(t);
        rd_pipe[t] = 6;
        break;
      end
    end
  endtask

  // Readers of complete answer lines
  task automatic answer_lines();
    if (l2u_ansdat_valid) begin
      int k;
      int l;
      k = id_flat(l2u_ansdat_kind, l2u_ansdat_idx);
      l = int'(l2u_ansdat_line);
      checks++;
      if (!id_busy[k] || !id_data[k] || id_ansdat_seen[k] || !id_beats_out[k])
        fail($sformatf("answer line reported for id %0d not due", k));
      else if (line_busy[l]) fail($sformatf("answer line %0d given again before release", l));
      else begin
        id_ansdat_seen[k] = 1;
        line_busy[l]      = 1;
        line_id[l]        = k;
        line_pipe_user[l] = 1;
        line_coh_user[l]  = (l2u_ansdat_kind != USNP_RECALL);
        pipe_reads.push_back(l);
        if (line_coh_user[l]) coh_reads.push_back(l);
        progress++;
      end
    end

    // grf_l2_coh reads a line for a cycle, then releases it
    l2c_ans_release <= 0;
    if (coh_release_due) begin
      l2c_ans_release     <= 1;
      l2c_ans_release_idx <= 2'(coh_release_line);
      line_coh_user[coh_release_line] = 0;
      coh_release_due = 0;
    end
    if (coh_read_active) begin
      coh_read_active  = 0;
      coh_release_due  = 1;
      coh_release_line = coh_read_line;
    end else if (coh_reads.size() > 0 && chance(coh_rate)) begin
      coh_read_line   = coh_reads.pop_front();
      coh_read_active = 1;
      l2c_ansbuf_idx <= 2'(coh_read_line);
    end

    // a line is free once both users and the RSP are done
    for (int l = 0; l < ANS_LINES; l++) begin
      if (line_busy[l] && !line_pipe_user[l] && !line_coh_user[l] &&
          !(coh_release_due && coh_release_line == l)) begin
        line_busy[l] = 0;
      end
    end
  endtask

  // Ids come free once answered, with data seen and released
  task automatic free_ids();
    for (int k = 0; k < IDS; k++) begin
      if (id_busy[k] && id_answered[k] && id_rsp_at[k] >= 0 && cycle > id_rsp_at[k]) begin
        bit line_held;
        line_held = 0;
        for (int l = 0; l < ANS_LINES; l++) if (line_busy[l] && line_id[l] == k) line_held = 1;
        if (!id_data[k] || (id_ansdat_seen[k] && !line_held)) begin
          id_busy[k] = 0;
          progress++;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_models();
      drive_idle();
      req_flit_cur    = 0;
      rsp_flit_cur    = 0;
      req_flit_last   = 0;
      rsp_flit_last   = 0;
      ans_due_next    = 0;
      coh_read_active = 0;
      coh_release_due = 0;
      look_due        = 0;
      if (cycle > 2 && (up_req_credit || up_rsp_credit || up_dat_credit || up_snp_valid ||
                        up_rspin_valid || up_dat_valid || l2u_rd_valid || l2u_wb_valid))
        fail("valid or credit output during reset");
    end else begin
      unacked_before = model_unacked(t1_op.line);
      wbpend_before  = model_wbpend(t1_op.line);
      check_cycle();
      req_flit_last  = req_flit_cur;
      rsp_flit_last  = rsp_flit_cur;
      req_stray_last = req_stray_cur;
      req_flit_cur  = 0;
      rsp_flit_cur  = 0;

      // flits of the ending cycle reach the unit's state at this edge
      if (lsu_req_valid && !req_stray_last) begin
        if (lsu_req_opcode == WRITEBACK) wb_pend[lsu_req_txn[2:0]] = 1;
        else rd_pipe[lsu_req_txn[2:0]] = 1;
      end
      if (lsu_rsp_valid && lsu_rsp_opcode == RSP_SNPRESP && !proto_allowed)
        snoop_live[id_flat(lsu_rsp_id[5:4], lsu_rsp_id[3:0])] = 0;
      if (lsu_rsp_valid && lsu_rsp_opcode == RSP_COMPACK && !proto_allowed) begin
        rd_pipe[lsu_rsp_id[2:0]]  = 0;
        fill_exp[lsu_rsp_id[2:0]] = 0;
      end
      lsu_receive();
      ans_due         = ans_due_next;
      ans_expect      = ans_expect_next;
      ans_due_next    = 0;
      pipe_step();
      mshr_step();
      answer_lines();
      free_ids();
      lsu_send();
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  int last_progress;
  int stalled;

  always @(posedge clk) begin
    if (!rst_n || progress != last_progress) stalled <= 0;
    else stalled <= stalled + 1;
    last_progress <= progress;
    if (stalled > WATCHDOG_CYCLES) begin
      for (int t = 0; t < READS; t++)
        $display("read %0d: lsu out %b got %b pipe %0d dut %0d", t, rd_out[t], rd_got[t], rd_pipe[t],
                 u_dut.u_rd.state_q[t]);
      for (int t = 0; t < WBS; t++)
        $display("wb %0d: lsu out %b pend %b dut %0d", t, wb_out[t], wb_pend[t], u_dut.u_wb.state_q[t]);
      for (int k = 0; k < IDS; k++)
        if (id_busy[k]) $display("id %0d: answered %b data %b seen %b beats out %b rsp at %0d", k,
                                 id_answered[k], id_data[k], id_ansdat_seen[k], id_beats_out[k], id_rsp_at[k]);
      $display("queues: rsp %0d dat %0d snp %0d pipe reads %0d coh reads %0d", rsp_queue.size(),
               dat_queue.size(), snp_expect.size(), pipe_reads.size(), coh_reads.size());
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
    for (int t = 0; t < READS; t++) if (rd_out[t]) return 0;
    for (int t = 0; t < WBS; t++) if (wb_out[t]) return 0;
    for (int k = 0; k < IDS; k++) if (id_busy[k]) return 0;
    return rsp_queue.size() == 0 && dat_queue.size() == 0 && snp_expect.size() == 0;
  endfunction

  task automatic drain();
    int waited;
    traffic = 0;
    waited  = 0;
    // The LSU model returns its credits at return_rate, which can be as low
    // as 5 %, so the credits it still owes are waited for as well
    while (!(idle() && snp_owed == 0 && rspin_owed == 0 && datin_owed == 0) &&
           waited < 20 * WATCHDOG_CYCLES) begin
      tick();
      waited++;
    end
    tick(40);
    if (!idle()) fail("traffic did not drain");
    if (req_credits != REQ_CREDITS || rsp_credits != RSP_CREDITS || dat_credits != DAT_CREDITS)
      fail($sformatf("credits at the LSU %0d %0d %0d after drain", req_credits, rsp_credits,
                     dat_credits));
    if (snp_held != 0 || rspin_held != 0 || datin_held != 0)
      fail($sformatf("credits toward the LSU not all back: SNP %0d, RSP-in %0d, DAT-in %0d held",
                     snp_held, rspin_held, datin_held));
    if (dat_returns != beats_sent) fail("DAT credits returned differ from beats sent");
    if (unanswered != 0) fail($sformatf("%0d snoops left unanswered", unanswered));
    for (int l = 0; l < ANS_LINES; l++) if (line_busy[l]) fail($sformatf("answer line %0d held", l));
  endtask

  task automatic default_knobs();
    read_rate        = 30;
    wb_rate          = 25;
    snoop_rate       = 25;
    pool_size        = 10;
    rsp_rate         = 70;
    dat_rate         = 70;
    return_rate      = 50;
    grant_rate       = 80;
    hit_rate         = 50;
    held_rate        = 15;
    error_rate       = 10;
    home_delay       = 30;
    ack_delay        = 20;
    answer_delay     = 30;
    coh_rate         = 50;
    grant_reads_only = 0;
  endtask

  // First beat of a hit at an idle unit, and hits streaming
  task automatic test_hit_latency();
    int sent;
    int first_beat;
    int beats[$];
    $display("[%0d] test: hit latency and streaming", cycle);
    read_rate        = 0;
    wb_rate          = 0;
    snoop_rate       = 0;
    hit_rate         = 100;
    held_rate        = 0;
    return_rate      = 100;
    rsp_rate         = 100;
    grant_reads_only = 1;
    traffic          = 1;
    tick(5);

    // one read into an idle unit
    read_rate = 100;
    tick();
    read_rate = 0;
    sent      = cycle;
    first_beat = -1;
    for (int c = 0; c < 20 && first_beat < 0; c++) begin
      tick();
      if (up_dat_valid && !up_dat_beat) first_beat = cycle;
    end
    checks++;
    if (first_beat - sent != HIT_FIRST_BEAT)
      fail($sformatf("first beat %0d cycles after the request, expected %0d", first_beat - sent,
                     HIT_FIRST_BEAT));
    tick(20);

    // eight reads in a burst
    read_rate = 100;
    beats.delete();
    for (int c = 0; c < 60; c++) begin
      tick();
      if (up_dat_valid && !up_dat_beat) beats.push_back(cycle);
      if (n_reads >= 9) read_rate = 0;
    end
    checks++;
    for (int b = 1; b < beats.size(); b++) begin
      if (beats[b] - beats[b-1] != 2)
        fail($sformatf("hits %0d and %0d leave %0d cycles apart", b - 1, b, beats[b] - beats[b-1]));
    end
    if (beats.size() < 6) fail($sformatf("only %0d hits streamed", beats.size()));
    grant_reads_only = 0;
    drain();
  endtask

  // Flits that match no transaction
  task automatic test_proto();
    $display("[%0d] test: flits that match no transaction", cycle);
    traffic       = 0;
    proto_allowed = 1;
    tick(5);

    // CompAck of a read that has no fill
    inject_rsp = '{opcode: RSP_COMPACK, resp: R_I, id: 6'd3};
    inject_rsp_valid = 1;
    expect_proto(38'd3);

    // answer for an id with no snoop out
    inject_rsp = '{opcode: RSP_SNPRESP, resp: R_I, id: 6'h25};
    inject_rsp_valid = 1;
    expect_proto(38'h25);

    // write-back beat with no REQ
    inject_beat = '{kind: DAT_WB, id: 6'h0a, beat: 1'b0, data: 256'd0};
    inject_beat_valid = 1;
    expect_proto(38'h0a, 5);

    // write-back beat with an id that is no WriteBack txn
    inject_beat = '{kind: DAT_WB, id: 6'h31, beat: 1'b1, data: 256'd0};
    inject_beat_valid = 1;
    expect_proto(38'h31, 5);

    // CompAck with bits above the read txn
    inject_rsp = '{opcode: RSP_COMPACK, resp: R_I, id: 6'h22};
    inject_rsp_valid = 1;
    expect_proto(38'h22);

    // REQ with the WriteBack opcode and a read txn
    inject_req_valid = 1;
    expect_proto(38'h2_5555);

    // a WriteBack, and its REQ again while its tracker is in use
    wb_rate = 100;
    traffic = 1;
    tick();
    wb_rate = 0;
    traffic = 0;
    inject_dup_valid = 1;
    expect_proto(38'h2_6666);

    tick(5);
    proto_allowed = 0;
    drain();
  endtask

  // Answer beat for an id with no snoop out, after the random traffic so that
  // the traffic keeps its schedule
  task automatic test_stray_answer_beat();
    $display("[%0d] test: answer beat that matches no snoop", cycle);
    traffic       = 0;
    proto_allowed = 1;
    tick(5);
    inject_beat = '{kind: DAT_SNP, id: 6'h25, beat: 1'b0, data: 256'd0};
    inject_beat_valid = 1;
    expect_proto(38'h25, 5);
    tick(5);
    proto_allowed = 0;
    drain();
  endtask

  // The flit was driven for the cycle now running
  task automatic expect_proto(logic [37:0] line, int cycles = 4);
    proto_seen = 0;
    for (int c = 0; c < cycles && !proto_seen; c++) tick();
    checks++;
    if (!proto_seen) fail($sformatf("no protocol error for %h", line));
    else if (proto_seen_line !== line)
      fail($sformatf("protocol error for %h, expected %h", proto_seen_line, line));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle            = 0;
    errors           = 0;
    checks           = 0;
    progress         = 0;
    traffic          = 0;
    default_knobs();
    n_reads          = 0;
    inject_rsp_valid  = 0;
    inject_beat_valid = 0;
    inject_req_valid  = 0;
    inject_dup_valid  = 0;
    req_stray_cur     = 0;
    req_stray_last    = 0;
    proto_allowed     = 0;

    // a falling edge of the reset at time zero clears every flop at once
    rst_n = 1;
    #0.1;
    rst_n = 0;
    tick(4);
    rst_n = 1;

    test_hit_latency();
    test_proto();

    $display("[%0d] test: random traffic", cycle);
    default_knobs();
    traffic = 1;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % 4000 == 2000) begin
        grant_rate  = 20 + ($urandom % 81);
        return_rate = 5 + ($urandom % 96);
        rsp_rate    = 20 + ($urandom % 81);
        dat_rate    = 20 + ($urandom % 81);
        coh_rate    = 10 + ($urandom % 91);
        hit_rate    = $urandom % 101;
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
    test_stray_answer_beat();

    $display("checks %0d, reads %0d, hits %0d, fills %0d, error fills %0d, held %0d", checks,
             n_reads, n_hits, n_fills, n_errors, n_held);
    $display("write-backs %0d, snoops %0d, answers %0d with data %0d", n_wbs, n_snoops, n_answers,
             n_data_answers);
    $display("busy lookups %0d, unacked found %0d, wbpend found %0d", n_looks, n_unacked_hits,
             n_wbpend_hits);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
