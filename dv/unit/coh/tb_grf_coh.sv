// ============================================================================
// tb_grf_coh.sv : unit testbench for grf_coh
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_coh;

  localparam int REQ_CREDITS = 4;
  localparam int RSP_CREDITS = 4;
  localparam int DAT_CREDITS = 4;
  localparam int SNP_CREDITS = 8;
  localparam int RSPIN_CREDITS = 4;
  localparam int DATIN_CREDITS = 4;
  localparam int LR_HOLD = 64;
  localparam int WAYS = 8;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int RANDOM_CYCLES = 15000;
  localparam int READ_TXNS = 8;
  localparam int COMPACK_BOUND = 128;
  localparam int USE_WINDOW = 16;
  localparam int REL_GROUP = 2;

  localparam logic [2:0] R_I = 3'd0;
  localparam logic [2:0] R_S = 3'd1;
  localparam logic [2:0] R_I_D = 3'd2;
  localparam logic [2:0] R_S_D = 3'd3;
  localparam logic [2:0] R_I_WB = 3'd4;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic         clk;
  logic         rst_n;
  int           seed;
  int           cycle;
  int           errors;
  int           checks;

  logic         lsu_req_valid;
  logic [  1:0] lsu_req_opcode;
  logic [  3:0] lsu_req_txn;
  logic [ 37:0] lsu_req_addr;
  logic         home_req_credit;
  logic         lsu_rsp_valid;
  logic         lsu_rsp_opcode;
  logic [  2:0] lsu_rsp_resp;
  logic [  5:0] lsu_rsp_id;
  logic         home_rsp_credit;
  logic         lsu_dat_valid;
  logic         lsu_dat_kind;
  logic [  5:0] lsu_dat_id;
  logic         lsu_dat_beat;
  logic [255:0] lsu_dat_data;
  logic         home_dat_credit;
  logic         home_snp_valid;
  logic         home_snp_opcode;
  logic [  5:0] home_snp_id;
  logic [ 37:0] home_snp_addr;
  logic         lsu_snp_credit;
  logic         home_rspin_valid;
  logic         home_rspin_opcode;
  logic [  3:0] home_rspin_txn;
  logic         lsu_rspin_credit;
  logic         home_dat_valid;
  logic [  3:0] home_dat_txn;
  logic         home_dat_beat;
  logic [  1:0] home_dat_grant;
  logic         home_dat_error;
  logic [255:0] home_dat_data;
  logic         lsu_datin_credit;
  logic         mshr_req_valid;
  logic [  1:0] mshr_req_opcode;
  logic [  3:0] mshr_req_txn;
  logic [ 37:0] mshr_req_line;
  logic         coh_req_ready;
  logic         mshr_wbdat_valid;
  logic [  3:0] mshr_wbdat_txn;
  logic         mshr_wbdat_beat;
  logic [255:0] mshr_wbdat_data;
  logic         coh_wbdat_ready;
  logic         mshr_compack_valid;
  logic [  3:0] mshr_compack_txn;
  logic         coh_compack_ready;
  logic         coh_wback_valid;
  logic [  3:0] coh_wback_txn;
  logic         coh_fill_valid;
  logic [  3:0] coh_fill_txn;
  logic         coh_fill_beat;
  logic [  1:0] coh_fill_grant;
  logic         coh_fill_error;
  logic [255:0] coh_fill_data;
  logic         mshr_fill_ready;
  logic         coh_snp_valid;
  logic [  5:0] coh_snp_id;
  logic [ 37:0] coh_snp_line;
  logic         coh_snp_unique;
  logic         dp_snp_ready;
  logic         atom_resv_valid;
  logic [ 37:0] atom_resv_line;
  logic         atom_resv_hold;
  logic         dp_snp_res_valid_m3;
  logic [  5:0] dp_snp_res_id_m3;
  logic [  2:0] dp_snp_res_resp_m3;
  logic [511:0] dp_snp_res_data_m3;
  logic         dp_snp_res_rel_m3;
  logic [  4:0] dp_snp_res_age_m3;
  logic         coh_snp_res_ready;
  logic         dp_park_valid_m1;
  logic         dp_rel_ready;
  logic         coh_resv_ok;
  logic         dp_vicq_valid_m1;
  logic [  5:0] dp_vicq_set_m1;
  logic [  2:0] dp_vicq_mshr_m1;
  logic [  7:0] dp_vicq_valid_ways_m1;
  logic [  6:0] dp_vicq_plru_m1;
  logic         dp_vicq_prefetch_m1;
  logic [  7:0] dp_vicq_reserved_m1;
  logic [  5:0] coh_pin_q_set;
  logic [  2:0] coh_mshr_q_idx;
  logic [  7:0] rrb_pin_mask;
  logic [ 63:0] rrb_pin_ptr;
  logic [ 31:0] rrb_pin_idx;
  logic [  7:0] rrb_pin_slot_busy;
  logic         mshr_q_kept;
  logic         mshr_q_has_store;
  logic [  7:0] mshr_q_store_ssn;
  logic         mshr_q_park_spent;
  logic         coh_vic_valid_m2;
  logic [  2:0] coh_vic_way_m2;
  logic         coh_vic_park_m2;
  logic         coh_vic_drop_m2;
  logic         coh_repl_park_valid;
  logic [  3:0] coh_repl_park_idx;
  logic [  2:0] coh_repl_park_mshr;
  logic [  7:0] coh_repl_park_ptr;
  logic         coh_park_lat_valid;
  logic [  7:0] coh_park_lat;
  logic         coh_ev_snoop;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_coh u_dut (.*);

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] v;
    for (int w = 0; w < 8; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  function automatic logic [37:0] pool_line(int k);
    return 38'h2_0000 + 38'(k) * 38'h83;
  endfunction

  function automatic bit ssn_le(logic [7:0] a, logic [7:0] b);
    logic [7:0] d;
    d = b - a;
    return !d[7];
  endfunction

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------

  int snoop_rate;
  int pool_size;
  int ready_rate;
  int credit_rate;
  int park_rate;
  int req_rate;
  int fill_rate;
  int vic_rate;
  bit traffic;
  int hold_max;
  int res_rate;
  bit res_nodata;

  // --------------------------------------------------------------------------
  // Home model
  // --------------------------------------------------------------------------

  typedef struct {
    logic [5:0]  id;
    logic [37:0] line;
    bit          unique_snp;
  } snp_t;

  typedef struct {
    logic [5:0]   id;
    logic [2:0]   resp;
    logic [511:0] data;
    bit           rel;
    int           accept;
    int           age;
    logic [37:0]  line;
  } res_t;

  typedef struct {
    bit           kind;
    logic [5:0]   id;
    bit           beat;
    logic [255:0] data;
  } dbeat_t;

  typedef struct {
    logic [3:0]   txn;
    bit           beat;
    logic [1:0]   grant;
    bit           error;
    logic [255:0] data;
  } fill_t;

  // credits of channels the unit holds: flits received and not yet returned
  int req_unreturned, rsp_unreturned, dat_unreturned;
  // credits of channels the home holds
  int snp_credits, rspin_credits, datin_credits;
  int snp_expect_credit, rspin_expect_credit, datin_expect_credit;
  int snp_sent, rspin_sent, datin_sent, snp_returned, rspin_returned, datin_returned;

  logic   [37:0] snp_line_busy[$];  // lines with a snoop not yet answered
  logic   [ 5:0] snp_id_next;

  // snoop queue model
  snp_t          q            [$];
  int            held_cycles  [$];

  // responses
  res_t          res_expect   [$];  // accepted snoop responses, each class in order
  logic   [ 3:0] ck_expect    [$];  // accepted CompAcks
  res_t          rsp_seen     [$];  // responses sent with data still owed
  dbeat_t        snp_beats    [$];  // plain snoop data beats owed, in order
  dbeat_t        rel_beats    [$];  // released snoop data beats owed, in order
  dbeat_t        wb_beats     [$];  // write-back beats owed, in order
  int n_rsp, n_ck, n_snp_beats, n_wb_beats, n_park_lat, n_held, n_cap;

  // REQ, RSP in and DAT in
  logic  [43:0] req_expect   [$];
  logic  [ 3:0] wback_expect;
  bit           wback_due;
  fill_t        fill_expect  [$];
  int n_req, n_wback, n_fill;

  // reads: beats the home has sent, and the stand-in MSHR's CompAcks
  typedef struct {
    logic [2:0] txn;
    int         due;
  } ck_t;

  int         rd_sent      [READ_TXNS];
  bit         rd_first     [READ_TXNS];
  logic [1:0] rd_grant     [READ_TXNS];
  bit         rd_error     [READ_TXNS];
  int         rd_done_at   [READ_TXNS];
  int         ck_beats     [READ_TXNS];
  ck_t        ck_pending   [$];
  bit         ck_hold;
  int         ck_worst;

  // stand-in handshakes and progress
  int         progress;
  bit         snp_sent_last;
  bit         req_taken;
  bit         ck_taken;
  bit         wbd_taken;

  // victims
  bit         vic_due;
  bit         vic_found;
  logic [2:0] vic_way;
  bit vic_park, vic_drop;
  logic [2:0] vic_mshr;
  logic [3:0] vic_idx;
  logic [7:0] vic_ptr;
  logic [7:0] vic_reserved_m2;
  int n_vic, n_vic_park, n_vic_drop, n_vic_invalid, n_vic_next;
  int n_vic_none, n_vic_reserved, n_vic_spent, n_vic_other;

  // Reads holding fill data, from the first beat on DAT in to the CompAck
  // taken, as the agent sees them at the start of the cycle
  logic [7:0] fill_open;
  logic [7:0] fill_open_seen;
  int         n_ck_taken;

  // --------------------------------------------------------------------------
  // Victim reference: rank ways by PLRU order
  // --------------------------------------------------------------------------

  // A way's key holds, from the root down, whether its path leaves each node
  // against the node's bit; the PLRU way has key 0, and the next way in PLRU
  // order is the smallest key among those allowed.
  function automatic int plru_key(logic [6:0] plru, int way);
    int key;
    int node;
    key  = 0;
    node = 0;
    for (int level = 2; level >= 0; level--) begin
      int upper;
      upper = (way >> level) & 1;
      key   = (key << 1) | ((upper != plru[node]) ? 1 : 0);
      node  = upper ? 2 * node + 2 : 2 * node + 1;
    end
    return key;
  endfunction

  function automatic int first_in_order(logic [6:0] plru, logic [7:0] allowed);
    int best;
    int best_key;
    best     = -1;
    best_key = 99;
    for (int w = 0; w < WAYS; w++) begin
      if (allowed[w] && plru_key(plru, w) < best_key) begin
        best     = w;
        best_key = plru_key(plru, w);
      end
    end
    return best;
  endfunction

  task automatic victim_reference();
    logic [7:0] candidate;
    logic [7:0] invalid;
    logic [7:0] unpinned;
    int         plru_way;
    candidate = ~dp_vicq_reserved_m1;
    invalid   = ~dp_vicq_valid_ways_m1 & ~rrb_pin_mask & candidate;
    unpinned  = ~rrb_pin_mask & candidate;
    plru_way  = first_in_order(dp_vicq_plru_m1, (candidate != 0) ? candidate : 8'hFF);
    vic_found = 1;
    vic_park  = 0;
    vic_drop  = 0;
    vic_mshr  = dp_vicq_mshr_m1;
    vic_idx   = rrb_pin_idx[plru_way*4+:4];
    vic_ptr   = rrb_pin_ptr[plru_way*8+:8];
    if (invalid != 0) begin
      vic_way = 3'(first_in_order(dp_vicq_plru_m1, invalid));
      n_vic_invalid++;
    end else if (candidate == 0) begin
      vic_found = 0;
      n_vic_none++;
    end else if (!rrb_pin_mask[plru_way]) begin
      vic_way = 3'(plru_way);
    end else if (dp_vicq_prefetch_m1) begin
      vic_way  = 3'(plru_way);
      vic_drop = 1;
      n_vic_drop++;
    end else if (!mshr_q_kept && !mshr_q_park_spent && !(mshr_q_has_store && ssn_le(
            mshr_q_store_ssn, vic_ptr
        )) && !rrb_pin_slot_busy[plru_way] && (fill_open_seen & ~(8'h1 << vic_mshr)) == 0) begin
      vic_way  = 3'(plru_way);
      vic_park = 1;
      n_vic_park++;
    end else if (unpinned != 0) begin
      vic_way = 3'(first_in_order(dp_vicq_plru_m1, unpinned));
      n_vic_next++;
      if (mshr_q_park_spent) n_vic_spent++;
      if ((fill_open_seen & ~(8'h1 << vic_mshr)) != 0) n_vic_other++;
    end else begin
      vic_found = 0;
      n_vic_none++;
    end
    if (vic_found && dp_vicq_reserved_m1 != 0) n_vic_reserved++;
  endtask

  // --------------------------------------------------------------------------
  // Snoop queue reference
  // --------------------------------------------------------------------------

  function automatic bit resv_matches(logic [37:0] line);
    return atom_resv_valid && atom_resv_hold && line == atom_resv_line;
  endfunction

  function automatic int expected_snoop();
    for (int k = 0; k < q.size(); k++) begin
      if (!(resv_matches(q[k].line) && held_cycles[k] < LR_HOLD)) return k;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // dpipe, grf_mshr and grf_atom stand-ins
  // --------------------------------------------------------------------------

  // A parked snoop is reported to grf_coh, then released with at most one
  // group, only while grf_coh holds the reservation and every earlier
  // release has been answered, as the SB and the RRB do.
  typedef struct {
    snp_t snp;
    int   due;
    bit   parked;
    bit   park_told;
    bit   released;
    bit   granted;
  } pipe_t;

  pipe_t         pipe        [$];
  bit            res_hold;
  int            rel_granted;
  int            rel_open;
  res_t          res_cur;
  int            wb_txn_beat;
  logic  [  3:0] wb_txn;
  logic  [511:0] wb_line;
  int            resv_left;

  // Both beats of a read carry the same grant and error flag
  task automatic send_fill_beat(int t);
    if (rd_sent[t] == 0) begin
      rd_first[t] = $urandom % 2;
      rd_grant[t] = 2'(1 + $urandom % 3);
      rd_error[t] = chance(5);
    end
    home_dat_valid = 1;
    home_dat_txn   = 4'(t);
    home_dat_beat  = (rd_sent[t] == 0) ? rd_first[t] : !rd_first[t];
    home_dat_grant = rd_grant[t];
    home_dat_error = rd_error[t];
    home_dat_data  = random_beat();
  endtask

  task automatic reset_home();
    req_unreturned      = 0;
    rsp_unreturned      = 0;
    dat_unreturned      = 0;
    snp_credits         = SNP_CREDITS;
    rspin_credits       = RSPIN_CREDITS;
    datin_credits       = DATIN_CREDITS;
    snp_expect_credit   = 0;
    rspin_expect_credit = 0;
    datin_expect_credit = 0;
    snp_line_busy.delete();
    q.delete();
    held_cycles.delete();
    res_expect.delete();
    ck_expect.delete();
    rsp_seen.delete();
    snp_beats.delete();
    rel_beats.delete();
    wb_beats.delete();
    req_expect.delete();
    wback_due = 0;
    fill_expect.delete();
    ck_pending.delete();
    for (int t = 0; t < READ_TXNS; t++) begin
      rd_sent[t]  = 0;
      ck_beats[t] = 0;
    end
    fill_open      = '0;
    fill_open_seen = '0;
    vic_due = 0;
    pipe.delete();
    res_hold = 0;
    rel_granted = 0;
    rel_open = 0;
    wb_txn_beat = 0;
    resv_left = 0;
    snp_sent_last = 0;
  endtask

  // --------------------------------------------------------------------------
  // Check and update at the clock edge
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (lsu_req_valid || lsu_rsp_valid || lsu_dat_valid || lsu_snp_credit || lsu_rspin_credit ||
          lsu_datin_credit) begin
        fail("valid or credit output during reset");
      end
    end else begin
      step();
    end
  end

  task automatic step();
    int k;

    fill_open_seen = fill_open;

    // credits the unit holds: a flit needs one
    if (lsu_req_valid) begin
      if (req_unreturned >= REQ_CREDITS) fail("REQ flit without a credit");
      req_unreturned++;
      progress++;
      if (req_expect.size() == 0 || req_expect[0] != {lsu_req_opcode, lsu_req_txn, lsu_req_addr})
        fail("REQ flit not the one offered");
      else void'(req_expect.pop_front());
      n_req++;
    end
    if (lsu_rsp_valid) begin
      if (rsp_unreturned >= RSP_CREDITS) fail("RSP flit without a credit");
      rsp_unreturned++;
      progress++;
      checks++;
      if (lsu_rsp_opcode) begin
        if (ck_expect.size() == 0 || ck_expect[0] != lsu_rsp_id[3:0] || lsu_rsp_id[5:4] != 0)
          fail($sformatf("CompAck %h out of order", lsu_rsp_id));
        else void'(ck_expect.pop_front());
        if (rd_sent[lsu_rsp_id[2:0]] != 2) fail($sformatf("CompAck %h before its fill", lsu_rsp_id));
        if (cycle - rd_done_at[lsu_rsp_id[2:0]] > ck_worst)
          ck_worst = cycle - rd_done_at[lsu_rsp_id[2:0]];
        rd_sent[lsu_rsp_id[2:0]] = 0;
        if (coh_park_lat_valid) fail("parked latency on a CompAck");
        n_ck++;
      end else begin
        res_t r;
        int   park_latency;
        int pick;
        pick = -1;
        // released answers may pass plain ones; each class keeps its order
        foreach (res_expect[e]) begin
          if (pick < 0 && res_expect[e].rel == coh_park_lat_valid) pick = e;
        end
        if (pick < 0) begin
          fail("snoop response with none accepted");
        end else begin
          r = res_expect[pick];
          res_expect.delete(pick);
          if (lsu_rsp_id != r.id || lsu_rsp_resp != r.resp) begin
            fail($sformatf(
                 "snoop response id %h resp %0d, expected id %h resp %0d",
                 lsu_rsp_id,
                 lsu_rsp_resp,
                 r.id,
                 r.resp
                 ));
          end
          // The latency field saturates at 255 cycles
          park_latency = r.age + cycle - r.accept;
          if (park_latency > 255) park_latency = 255;
          if (coh_park_lat_valid != r.rel) fail("parked latency flag wrong");
          else if (r.rel && int'(coh_park_lat) != park_latency) begin
            fail($sformatf("parked latency %0d, expected %0d (true latency %0d)", coh_park_lat,
                           park_latency, r.age + cycle - r.accept));
          end
          if (r.rel) n_park_lat++;
          if (r.resp == R_I_D || r.resp == R_S_D) begin
            dbeat_t b;
            for (int beat = 0; beat < 2; beat++) begin
              b.kind = 1'b1;
              b.id   = r.id;
              b.beat = beat[0];
              b.data = r.data[beat*256+:256];
              if (r.rel) rel_beats.push_back(b);
              else snp_beats.push_back(b);
            end
          end
          foreach (snp_line_busy[e]) begin
            if (snp_line_busy[e] == r.line) begin
              snp_line_busy.delete(e);
              break;
            end
          end
        end
        n_rsp++;
      end
    end else if (coh_park_lat_valid) begin
      fail("parked latency without a response");
    end
    if (lsu_dat_valid) begin
      dbeat_t b;
      if (dat_unreturned >= DAT_CREDITS) fail("DAT beat without a credit");
      dat_unreturned++;
      progress++;
      checks++;
      if (lsu_dat_kind) begin
        if (rel_beats.size() != 0 && rel_beats[0].id == lsu_dat_id) b = rel_beats.pop_front();
        else if (snp_beats.size() == 0) fail("snoop data beat before its response");
        else begin
          b = snp_beats.pop_front();
          if (lsu_dat_id != b.id || lsu_dat_beat != b.beat || lsu_dat_data != b.data)
            fail($sformatf("snoop data beat id %h beat %0d wrong", lsu_dat_id, lsu_dat_beat));
        end
        n_snp_beats++;
      end else begin
        if (wb_beats.size() == 0) fail("write-back beat not offered");
        else begin
          b = wb_beats.pop_front();
          if (lsu_dat_id != {2'b00, b.id[3:0]} || lsu_dat_beat != b.beat || lsu_dat_data != b.data)
            fail("write-back beat wrong");
        end
        n_wb_beats++;
      end
    end

    // credits the home holds come back one a freed slot
    if (lsu_snp_credit) snp_returned++;
    if (lsu_rspin_credit) rspin_returned++;
    if (lsu_datin_credit) datin_returned++;
    if (lsu_snp_credit != (snp_expect_credit > 0)) fail("snoop credit return wrong");
    if (lsu_rspin_credit != (rspin_expect_credit > 0)) fail("RSP-in credit return wrong");
    if (lsu_datin_credit != (datin_expect_credit > 0)) fail("DAT-in credit return wrong");
    snp_credits += lsu_snp_credit;
    rspin_credits += lsu_rspin_credit;
    datin_credits += lsu_datin_credit;
    if (snp_credits > SNP_CREDITS || rspin_credits > RSPIN_CREDITS || datin_credits > DATIN_CREDITS)
      fail("unit returned an extra credit");
    snp_expect_credit   = 0;
    rspin_expect_credit = 0;
    datin_expect_credit = 0;

    // WbAck
    if (coh_wback_valid != wback_due || (wback_due && coh_wback_txn != wback_expect))
      fail("WbAck not passed on");
    wback_due = 0;
    if (home_rspin_valid) begin
      wback_due    = 1;
      wback_expect = home_rspin_txn;
      rspin_expect_credit = 1;
      rspin_credits--;
      n_wback++;
    end

    // fill beats, in arrival order
    if (coh_fill_valid) begin
      checks++;
      if (fill_expect.size() == 0) fail("fill beat from an empty queue");
      else if ({coh_fill_txn, coh_fill_beat, coh_fill_grant, coh_fill_error, coh_fill_data} !=
               {fill_expect[0].txn, fill_expect[0].beat, fill_expect[0].grant, fill_expect[0].error,
                fill_expect[0].data})
        fail("fill beat out of order");
      if (mshr_fill_ready) begin
        ck_beats[coh_fill_txn[2:0]]++;
        if (ck_beats[coh_fill_txn[2:0]] == 2) begin
          ck_t c;
          c.txn = coh_fill_txn[2:0];
          c.due = cycle + ($urandom % (USE_WINDOW + 1));
          ck_pending.push_back(c);
        end
        void'(fill_expect.pop_front());
        datin_expect_credit = 1;
        n_fill++;
        progress++;
      end
    end
    if (home_dat_valid) begin
      fill_t f;
      f.txn   = home_dat_txn;
      f.beat  = home_dat_beat;
      f.grant = home_dat_grant;
      f.error = home_dat_error;
      f.data  = home_dat_data;
      fill_expect.push_back(f);
      datin_credits--;
      rd_sent[home_dat_txn[2:0]]++;
      if (rd_sent[home_dat_txn[2:0]] == 2) rd_done_at[home_dat_txn[2:0]] = cycle;
      fill_open[home_dat_txn[2:0]] = 1'b1;
    end

    // snoop queue order and the reservation hold
    k = expected_snoop();
    checks++;
    if (coh_snp_valid != (k >= 0 && u_dut.snp_admit))
      fail($sformatf("snoop offer valid %b, expected %b", coh_snp_valid, k >= 0 && u_dut.snp_admit));
    else if (k >= 0 && (coh_snp_id != q[k].id || coh_snp_line != q[k].line || coh_snp_unique != q[k].unique_snp))
      fail($sformatf("snoop offer id %h, expected %h", coh_snp_id, q[k].id));
    for (int e = 0; e < q.size(); e++) begin
      if (resv_matches(q[e].line)) begin
        if (held_cycles[e] < LR_HOLD) begin
          held_cycles[e]++;
          n_held++;
        end else begin
          n_cap++;
        end
      end
    end
    if (coh_snp_valid && dp_snp_ready && k >= 0) begin
      pipe_t p;
      p.snp    = q[k];
      p.parked = chance(park_rate);
      p.park_told = 0;
      p.released = 0;
      p.granted = 0;
      p.due    = cycle + 2 + (p.parked ? ($urandom % 30) : 0);
      pipe.push_back(p);
      q.delete(k);
      held_cycles.delete(k);
      snp_expect_credit = 1;
      progress++;
    end
    if (coh_ev_snoop != (snp_sent_last)) fail("snoop event pulse wrong");
    snp_sent_last = home_snp_valid;
    if (home_snp_valid) begin
      snp_t s;
      s.id         = home_snp_id;
      s.line       = home_snp_addr;
      s.unique_snp = home_snp_opcode;
      q.push_back(s);
      held_cycles.push_back(0);
      snp_credits--;
      snp_sent++;
      snp_line_busy.push_back(home_snp_addr);
    end

    // snoop responses accepted
    if (dp_snp_res_valid_m3 && coh_snp_res_ready) begin
      res_t r;
      r        = res_cur;
      r.accept = cycle;
      res_expect.push_back(r);
      res_hold = 0;
      if (r.rel) begin
        rel_granted--;
        rel_open--;
      end
      progress++;
    end

    // CompAcks and write-back beats taken
    ck_taken  = coh_compack_ready;
    wbd_taken = coh_wbdat_ready;
    req_taken = coh_req_ready;
    if (mshr_compack_valid && coh_compack_ready) begin
      ck_expect.push_back(mshr_compack_txn);
      n_ck_taken++;
      fill_open[mshr_compack_txn[2:0]] = 1'b0;
    end
    if (mshr_wbdat_valid && coh_wbdat_ready) begin
      dbeat_t b;
      b.kind = 1'b0;
      b.id   = {2'b00, mshr_wbdat_txn};
      b.beat = mshr_wbdat_beat;
      b.data = mshr_wbdat_data;
      wb_beats.push_back(b);
      wb_txn_beat++;
    end
    if (mshr_req_valid && coh_req_ready) begin
      req_expect.push_back({mshr_req_opcode, mshr_req_txn, mshr_req_line});
    end

    // victim answer, then the next query
    checks++;
    if (coh_vic_valid_m2 != (vic_due && vic_found)) fail("victim answer valid wrong");
    else if (vic_due && vic_found) begin
      if (coh_vic_way_m2 != vic_way || coh_vic_park_m2 != vic_park || coh_vic_drop_m2 != vic_drop) begin
        fail($sformatf(
             "victim way %0d park %b drop %b, expected way %0d park %b drop %b",
             coh_vic_way_m2,
             coh_vic_park_m2,
             coh_vic_drop_m2,
             vic_way,
             vic_park,
             vic_drop
             ));
      end
      if (vic_reserved_m2[coh_vic_way_m2]) fail("victim on a reserved way");
      if (coh_repl_park_valid != vic_park ||
          (vic_park && (coh_repl_park_idx != vic_idx || coh_repl_park_mshr != vic_mshr ||
                        coh_repl_park_ptr != vic_ptr)))
        fail("replacement park wrong");
      n_vic++;
    end else if (coh_repl_park_valid) begin
      fail("replacement park without a query");
    end
    if (coh_pin_q_set != dp_vicq_set_m1 || coh_mshr_q_idx != dp_vicq_mshr_m1)
      fail("victim query not passed on");
    vic_due = dp_vicq_valid_m1;
    vic_reserved_m2 = dp_vicq_reserved_m1;
    if (dp_vicq_valid_m1) victim_reference();
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  task automatic drive_idle();
    home_req_credit     = 0;
    home_rsp_credit     = 0;
    home_dat_credit     = 0;
    home_snp_valid      = 0;
    home_snp_opcode     = 0;
    home_snp_id         = 0;
    home_snp_addr       = 0;
    home_rspin_valid    = 0;
    home_rspin_opcode   = 0;
    home_rspin_txn      = 0;
    home_dat_valid      = 0;
    home_dat_txn        = 0;
    home_dat_beat       = 0;
    home_dat_grant      = 0;
    home_dat_error      = 0;
    home_dat_data       = 0;
    mshr_fill_ready     = 0;
    dp_snp_ready        = 0;
    dp_snp_res_valid_m3 = 0;
    dp_park_valid_m1    = 0;
    dp_rel_ready        = 0;
    dp_vicq_valid_m1    = 0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      drive_idle();
      mshr_req_valid     = 0;
      mshr_compack_valid = 0;
      mshr_wbdat_valid   = 0;
      atom_resv_valid    = 0;
      atom_resv_hold     = 0;
    end else begin
      drive_idle();

      // home returns credits for flits it has taken
      if (req_unreturned > 0 && chance(credit_rate)) begin
        home_req_credit = 1;
        req_unreturned--;
      end
      if (rsp_unreturned > 0 && chance(credit_rate)) begin
        home_rsp_credit = 1;
        rsp_unreturned--;
      end
      if (dat_unreturned > 0 && chance(credit_rate)) begin
        home_dat_credit = 1;
        dat_unreturned--;
      end

      // home sends snoops, one a line at a time
      if (traffic && snp_credits > 0 && chance(snoop_rate)) begin
        logic [37:0] line;
        bit busy;
        line = pool_line($urandom % pool_size);
        busy = 0;
        foreach (snp_line_busy[e]) if (snp_line_busy[e] == line) busy = 1;
        if (!busy) begin
          home_snp_valid  = 1;
          home_snp_opcode = chance(50);
          home_snp_id     = snp_id_next;
          home_snp_addr   = line;
          snp_id_next     = snp_id_next + 1;
        end
      end
      if (traffic && rspin_credits > 0 && chance(req_rate)) begin
        home_rspin_valid  = 1;
        home_rspin_opcode = 1'b0;
        home_rspin_txn    = {1'b1, 3'($urandom % 8)};
      end
      if (traffic && datin_credits > 0 && chance(fill_rate)) begin
        int t;
        t = $urandom % READ_TXNS;
        if (rd_sent[t] < 2) send_fill_beat(t);
      end

      // grf_mshr stand-in
      mshr_fill_ready = chance(ready_rate);
      if (!mshr_req_valid || req_taken) begin
        mshr_req_valid = traffic && chance(req_rate);
        mshr_req_opcode = 2'($urandom % 3);
        mshr_req_txn = {mshr_req_opcode == 2'd2, 3'($urandom % 8)};
        mshr_req_line = {$urandom, 6'($urandom)};
      end
      if (!mshr_compack_valid || ck_taken) begin
        mshr_compack_valid = 0;
        if (!ck_hold) begin
          foreach (ck_pending[e]) begin
            if (ck_pending[e].due <= cycle) begin
              mshr_compack_valid = 1;
              mshr_compack_txn   = {1'b0, ck_pending[e].txn};
              ck_beats[ck_pending[e].txn] = 0;
              ck_pending.delete(e);
              break;
            end
          end
        end
      end
      if (!mshr_wbdat_valid || wbd_taken) begin
        if (wb_txn_beat == 1) begin
          mshr_wbdat_valid = 1;
          mshr_wbdat_beat  = 1;
          mshr_wbdat_data  = wb_line[511:256];
        end else begin
          wb_txn_beat      = 0;
          wb_line          = {random_beat(), random_beat()};
          wb_txn           = {1'b1, 3'($urandom % 8)};
          mshr_wbdat_valid = traffic && chance(req_rate);
          mshr_wbdat_txn   = wb_txn;
          mshr_wbdat_beat  = 0;
          mshr_wbdat_data  = wb_line[255:0];
        end
      end

      // maintenance pipe takes snoops and answers them later
      dp_snp_ready = chance(ready_rate);

      // parked snoops are reported one a cycle, released a group at a time
      // once due, and granted back into the pipe one a cycle
      foreach (pipe[e]) begin
        if (pipe[e].parked && !pipe[e].park_told) begin
          pipe[e].park_told = 1;
          dp_park_valid_m1  = 1;
          break;
        end
      end
      if (rel_open == 0 && coh_resv_ok) begin
        int group;
        group = 0;
        foreach (pipe[e]) begin
          if (group < REL_GROUP && pipe[e].parked && pipe[e].park_told && !dp_park_valid_m1 &&
              !pipe[e].released && pipe[e].due <= cycle) begin
            pipe[e].released = 1;
            group++;
          end
        end
        rel_open = group;
      end
      foreach (pipe[e]) begin
        if (pipe[e].released && !pipe[e].granted) begin
          pipe[e].granted = 1;
          pipe[e].due     = cycle + 3;
          dp_rel_ready    = 1;
          rel_granted++;
          break;
        end
      end

      if (!res_hold) begin
        foreach (pipe[e]) begin
          if (pipe[e].due <= cycle && (!pipe[e].parked || pipe[e].granted)) begin
            res_cur.id   = pipe[e].snp.id;
            res_cur.resp = res_nodata ? ((chance(50)) ? R_I : R_S) : 3'($urandom % 5);
            res_cur.data = {random_beat(), random_beat()};
            res_cur.rel  = pipe[e].parked;
            res_cur.age  = pipe[e].parked ? ($urandom % 9) : 0;
            res_cur.line = pipe[e].snp.line;
            res_hold     = 1;
            pipe.delete(e);
            break;
          end
        end
      end
      if (res_hold && chance(res_rate)) begin
        dp_snp_res_valid_m3 = 1;
        dp_snp_res_id_m3    = res_cur.id;
        dp_snp_res_resp_m3  = res_cur.resp;
        dp_snp_res_data_m3  = res_cur.data;
        dp_snp_res_rel_m3   = res_cur.rel;
        dp_snp_res_age_m3   = 5'(res_cur.age);
      end

      // reservation episodes
      if (resv_left > 0) begin
        resv_left--;
        if (resv_left == 0) atom_resv_hold = 0;
        if (resv_left == 0 && chance(50)) atom_resv_valid = 0;
      end else if (traffic && chance(3)) begin
        atom_resv_valid = 1;
        atom_resv_hold  = 1;
        atom_resv_line  = pool_line($urandom % pool_size);
        resv_left       = 1 + ($urandom % hold_max);
      end

      // victim queries with random pins, as the RRB and grf_mshr answer them
      if (chance(vic_rate)) begin
        logic [7:0] pins;
        dp_vicq_valid_m1      = 1;
        dp_vicq_set_m1        = 6'($urandom);
        dp_vicq_mshr_m1       = 3'($urandom);
        dp_vicq_valid_ways_m1 = chance(70) ? 8'hFF : 8'($urandom);
        dp_vicq_plru_m1       = 7'($urandom);
        dp_vicq_prefetch_m1   = chance(20);
        pins                  = chance(30) ? 8'h00 : 8'($urandom);
        if (pins == 8'hFF) pins = 8'h7F;
        rrb_pin_mask      = pins;
        rrb_pin_slot_busy = chance(70) ? 8'h00 : 8'($urandom);
        for (int w = 0; w < WAYS; w++) begin
          rrb_pin_ptr[w*8+:8] = 8'h40 + 8'($urandom % 32) - 8'd16;
          rrb_pin_idx[w*4+:4] = 4'($urandom);
        end
        dp_vicq_reserved_m1 = chance(60) ? 8'h00 : chance(10) ? 8'hFF : 8'($urandom & $urandom);
        mshr_q_park_spent   = chance(20);
        mshr_q_kept      = chance(20);
        mshr_q_has_store = chance(50);
        mshr_q_store_ssn = 8'h40 + 8'($urandom % 32) - 8'd16;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(int limit = 3000);
    int waited;
    bit saved;
    saved = traffic;
    traffic = 0;
    waited = 0;
    ready_rate = 100;
    credit_rate = 100;
    while ((q.size() != 0 || pipe.size() != 0 || res_hold || res_expect.size() != 0 ||
            ck_expect.size() != 0 || snp_beats.size() != 0 || rel_beats.size() != 0 ||
            wb_beats.size() != 0 ||
            req_expect.size() != 0 || fill_expect.size() != 0 || ck_pending.size() != 0 ||
            mshr_req_valid ||
            mshr_compack_valid || mshr_wbdat_valid || req_unreturned != 0 || rsp_unreturned != 0 ||
            dat_unreturned != 0) && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) fail("unit did not drain");
    tick(4);
    if (snp_credits != SNP_CREDITS || rspin_credits != RSPIN_CREDITS || datin_credits != DATIN_CREDITS)
      fail($sformatf(
           "home credits %0d %0d %0d after drain", snp_credits, rspin_credits, datin_credits));
    traffic = saved;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    reset_home();
    tick(3);
    #0.2;
    rst_n = 1;
  endtask

  // A snoop to the reserved line waits while two younger ones pass it, and
  // goes once the cap runs out.
  task automatic test_lr_hold();
    $display("[%0d] test: reservation hold and its cap", cycle);
    traffic    = 0;
    ready_rate = 0;
    @(negedge clk);
    atom_resv_valid = 1;
    atom_resv_hold  = 1;
    atom_resv_line  = pool_line(1);
    resv_left       = 1000;
    force_snoop(pool_line(1));
    force_snoop(pool_line(2));
    force_snoop(pool_line(3));
    tick(3);
    ready_rate = 100;
    tick(80);
    if (n_cap == 0) fail("hold cap never reached");
    resv_left = 1;
    drain();
  endtask

  // The home sends a snoop only with a credit. It waits a while for the
  // unit's queue to make room, and otherwise leaves the snoop out.
  task automatic force_snoop(logic [37:0] line);
    int waited;
    @(negedge clk);
    waited = 0;
    while (snp_credits == 0 && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    if (snp_credits == 0) return;
    #0.1;
    home_snp_valid  = 1;
    home_snp_opcode = 1;
    home_snp_id     = snp_id_next;
    home_snp_addr   = line;
    snp_id_next     = snp_id_next + 1;
  endtask

  task automatic force_fill(int t);
    repeat (2) begin
      @(negedge clk);
      #0.1;
      send_fill_beat(t);
    end
  endtask

  // Holds a CompAck until every snoop is answered into the response queue,
  // then returns RSP credits one a cycle while answers keep arriving, and
  // counts the credit cycles until the CompAck leaves.
  task automatic compack_behind_stream(int rel_percent, int limit, string what);
    int start;
    int waited;
    traffic     = 0;
    ready_rate  = 100;
    credit_rate = 0;
    park_rate   = rel_percent;
    res_rate    = 100;
    res_nodata  = 1;
    ck_hold     = 1;
    force_fill(5);
    for (int k = 0; k < 16; k++) force_snoop(pool_line(100 + k));
    tick(20);
    @(negedge clk);
    ck_hold     = 0;
    credit_rate = 100;
    start       = cycle;
    tick(2);
    while (ck_expect.size() == 0 && cycle < start + 200) tick();
    waited = cycle - start;
    if (waited > limit) fail($sformatf("CompAck waited %0d cycles behind %s", waited, what));
    $display("[%0d] CompAck left after %0d cycles behind %s", cycle, waited, what);
    drain();
    park_rate  = 20;
    res_rate   = 80;
    res_nodata = 0;
  endtask

  // A CompAck behind a snoop response in every cycle still goes out
  task automatic test_compack_starve();
    $display("[%0d] test: CompAck among back-to-back snoop responses", cycle);
    compack_behind_stream(0, 8, "plain snoop responses");
  endtask

  // Released parked snoops go ahead of a CompAck, one release group at a
  // time.
  task automatic test_compack_released();
    $display("[%0d] test: CompAck among back-to-back released snoop responses", cycle);
    compack_behind_stream(100, 10, "released snoop responses");
  endtask

  // Eight CompAcks queued in the MSHR behind a stream of plain snoop
  // responses take turns with them.
  task automatic test_compack_queue();
    int start;
    int taken_before;
    int waited;
    $display("[%0d] test: eight CompAcks among back-to-back snoop responses", cycle);
    traffic     = 0;
    ready_rate  = 100;
    credit_rate = 0;
    park_rate   = 0;
    res_rate    = 100;
    res_nodata  = 1;
    ck_hold     = 1;
    for (int t = 0; t < READ_TXNS; t++) force_fill(t);
    for (int k = 0; k < 16; k++) force_snoop(pool_line(100 + k));
    tick(30);
    @(negedge clk);
    ck_hold      = 0;
    credit_rate  = 100;
    start        = cycle;
    taken_before = n_ck_taken;
    tick(2);
    while (n_ck_taken < taken_before + READ_TXNS && cycle < start + 300) tick();
    waited = cycle - start;
    // Credits come back one a cycle from none. The first CompAck waits for
    // one above the credits kept for snoops that may park (REL_GROUP + 1),
    // then CompAcks and plain answers take turns, one flit a cycle, and the
    // count starts two cycles early and ends on the flit register.
    if (waited > 2 * READ_TXNS + REL_GROUP + 4)
      fail($sformatf("eight CompAcks took %0d cycles behind snoop responses", waited));
    $display("[%0d] eight CompAcks left after %0d cycles behind snoop responses", cycle, waited);
    drain();
    park_rate  = 20;
    res_rate   = 80;
    res_nodata = 0;
  endtask

  // A fill does not park while another read holds fill data, and parks
  // again once that read's CompAck is taken.
  task automatic test_vic_other_fill();
    int parks_before;
    int others_before;
    $display("[%0d] test: no park while another read holds fill data", cycle);
    traffic  = 0;
    vic_rate = 0;
    ck_hold  = 1;
    force_fill(3);
    tick(4);
    parks_before  = n_vic_park;
    others_before = n_vic_other;
    for (int k = 0; k < 2; k++) begin
      for (int q = 0; q < 40; q++) begin
        @(negedge clk);
        #0.1;
        dp_vicq_valid_m1      = 1;
        dp_vicq_set_m1        = 6'(q);
        dp_vicq_mshr_m1       = (k == 0) ? 3'(4 + q % 4) : 3'(q);
        dp_vicq_plru_m1       = 7'($urandom);
        dp_vicq_valid_ways_m1 = 8'hFF;
        dp_vicq_reserved_m1   = 8'h00;
        dp_vicq_prefetch_m1   = 0;
        rrb_pin_mask          = 8'h7F;
        rrb_pin_slot_busy     = 8'h00;
        mshr_q_kept           = 0;
        mshr_q_park_spent     = 0;
        mshr_q_has_store      = 0;
      end
      @(negedge clk);
      tick(2);
      if (k == 0) begin
        if (n_vic_park != parks_before) fail("a fill parked while another read held fill data");
        if (n_vic_other == others_before) fail("no fill took the next way beside another fill");
        ck_hold = 0;
        drain();
      end else if (n_vic_park == parks_before) begin
        fail("no fill parked once the other read's CompAck was taken");
      end
    end
    rrb_pin_mask = 8'h00;
    vic_rate     = 40;
  endtask

  // With every candidate way reserved or pinned the query gets no answer;
  // otherwise a reserved way is never the victim, even when it is the PLRU
  // way or the only invalid way.
  task automatic test_vic_reserved();
    $display("[%0d] test: victim choice skips reserved ways", cycle);
    traffic  = 0;
    vic_rate = 0;
    for (int k = 0; k < 200; k++) begin
      @(negedge clk);
      #0.1;
      dp_vicq_valid_m1      = 1;
      dp_vicq_set_m1        = 6'(k);
      dp_vicq_mshr_m1       = 3'(k);
      dp_vicq_plru_m1       = 7'($urandom);
      dp_vicq_valid_ways_m1 = (k % 2) ? 8'hFF : ~(8'h1 << (k % 8));
      dp_vicq_reserved_m1   = (k % 5 == 0) ? 8'hFF : (8'h1 << (k % 8)) | 8'($urandom & $urandom);
      dp_vicq_prefetch_m1   = 0;
      rrb_pin_mask          = (k % 3 == 0) ? ~dp_vicq_reserved_m1 & 8'h7F : 8'h00;
      rrb_pin_slot_busy     = 8'h00;
      mshr_q_kept           = 1;
      mshr_q_park_spent     = 0;
      mshr_q_has_store      = 0;
    end
    @(negedge clk);
    tick(2);
    if (n_vic_none == 0 || n_vic_reserved == 0) fail("reserved-way cases not reached");
    vic_rate = 40;
  endtask

  // After a park ran out the fill takes the next unpinned way and parks no more
  task automatic test_vic_park_spent();
    int parks_before;
    $display("[%0d] test: no second park after a park ran out", cycle);
    traffic      = 0;
    vic_rate     = 0;
    parks_before = n_vic_park;
    for (int k = 0; k < 100; k++) begin
      @(negedge clk);
      #0.1;
      dp_vicq_valid_m1      = 1;
      dp_vicq_set_m1        = 6'(k);
      dp_vicq_mshr_m1       = 3'(k);
      dp_vicq_plru_m1       = 7'($urandom);
      dp_vicq_valid_ways_m1 = 8'hFF;
      dp_vicq_reserved_m1   = 8'h00;
      dp_vicq_prefetch_m1   = 0;
      rrb_pin_mask          = 8'($urandom) & 8'h7F;
      rrb_pin_slot_busy     = 8'h00;
      mshr_q_kept           = 0;
      mshr_q_park_spent     = 1;
      mshr_q_has_store      = 0;
    end
    @(negedge clk);
    tick(2);
    if (n_vic_park != parks_before) fail("a fill whose park ran out parked again");
    if (n_vic_spent == 0) fail("no spent park reached the next unpinned way");
    mshr_q_park_spent = 0;
    vic_rate          = 40;
  endtask

  // Credits held back by the home stop every channel; all flits wait.
  task automatic test_credit_stall();
    $display("[%0d] test: channels stall without credits", cycle);
    traffic     = 1;
    credit_rate = 0;
    tick(300);
    credit_rate = 50;
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  int last_progress;
  int stalled;

  always @(posedge clk) begin
    if (!rst_n || progress != last_progress || !traffic) stalled <= 0;
    else stalled <= stalled + 1;
    last_progress <= progress;
    if (stalled > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
  end

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle                 = 0;
    errors                = 0;
    checks                = 0;
    progress              = 0;
    snp_id_next           = 0;
    traffic               = 0;
    snoop_rate            = 20;
    pool_size             = 12;
    ready_rate            = 70;
    credit_rate           = 40;
    park_rate             = 20;
    req_rate              = 25;
    fill_rate             = 25;
    vic_rate              = 40;
    hold_max              = 100;
    res_rate              = 80;
    snp_sent_last         = 0;
    mshr_req_valid        = 0;
    mshr_compack_valid    = 0;
    mshr_wbdat_valid      = 0;
    atom_resv_valid       = 0;
    atom_resv_hold        = 0;
    atom_resv_line        = 0;
    rrb_pin_mask          = 0;
    rrb_pin_ptr           = 0;
    rrb_pin_idx           = 0;
    rrb_pin_slot_busy     = 0;
    mshr_q_kept           = 0;
    mshr_q_has_store      = 0;
    mshr_q_store_ssn      = 0;
    mshr_q_park_spent     = 0;
    dp_vicq_reserved_m1   = 0;
    ck_hold               = 0;
    ck_worst              = 0;
    n_ck_taken            = 0;
    dp_vicq_set_m1        = 0;
    dp_vicq_mshr_m1       = 0;
    dp_vicq_valid_ways_m1 = 0;
    dp_vicq_plru_m1       = 0;
    dp_vicq_prefetch_m1   = 0;
    reset_home();
    drive_idle();
    // a falling edge of the reset at time zero clears every flop at once
    rst_n = 1;
    #0.1;
    rst_n = 0;
    tick(4);
    #0.2;
    rst_n = 1;

    test_lr_hold();
    test_credit_stall();
    test_compack_starve();
    test_compack_released();
    test_compack_queue();
    test_vic_reserved();
    test_vic_park_spent();
    test_vic_other_fill();

    $display("[%0d] test: random traffic", cycle);
    traffic = 1;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % 3000 == 1500) begin
        ready_rate  = 20 + ($urandom % 81);
        credit_rate = 10 + ($urandom % 91);
        snoop_rate  = 5 + ($urandom % 40);
        park_rate   = $urandom % 50;
      end
      if (c == RANDOM_CYCLES / 2) begin
        $display("[%0d] reset in mid-traffic", cycle);
        do_reset();
      end
      tick();
    end
    drain();

    // traffic from the first cycle after reset
    do_reset();
    force_snoop(pool_line(4));
    drain();

    $display(
        "checks %0d, REQ %0d, snoop responses %0d, CompAcks %0d, snoop beats %0d, wb beats %0d",
        checks, n_req, n_rsp, n_ck, n_snp_beats, n_wb_beats);
    $display("WbAcks %0d, fills %0d, parked latencies %0d, held %0d, capped %0d", n_wback, n_fill,
             n_park_lat, n_held, n_cap);
    $display("victims %0d: invalid %0d, park %0d, drop %0d, next unpinned %0d, none %0d", n_vic,
             n_vic_invalid, n_vic_park, n_vic_drop, n_vic_next, n_vic_none);
    $display("victims beside reserved ways %0d, after a spent park %0d, beside another fill %0d",
             n_vic_reserved, n_vic_spent, n_vic_other);
    $display("CompAck worst %0d cycles", ck_worst);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
