// ============================================================================
// grf_coh_formal.sv : proof harness for the coherence channels
// ============================================================================

module grf_coh_formal (
    clk,
    rst_n,
    home_req_credit,
    home_rsp_credit,
    home_dat_credit,
    home_snp_valid,
    home_snp_opcode,
    home_snp_id,
    home_snp_addr,
    home_rspin_valid,
    home_rspin_opcode,
    home_rspin_txn,
    home_dat_valid,
    home_dat_txn,
    home_dat_beat,
    home_dat_grant,
    home_dat_error,
    mshr_req_valid,
    mshr_req_opcode,
    mshr_req_txn,
    mshr_req_line,
    mshr_wbdat_valid,
    mshr_wbdat_txn,
    mshr_wbdat_beat,
    mshr_compack_valid,
    mshr_compack_txn,
    mshr_fill_ready,
    dp_snp_ready,
    atom_resv_valid,
    atom_resv_line,
    atom_resv_hold,
    dp_snp_res_valid_m3,
    dp_snp_res_id_m3,
    dp_snp_res_resp_m3,
    dp_snp_res_rel_m3,
    dp_snp_res_age_m3,
    dp_park_valid_m1,
    dp_rel_ready,
    track_pick
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer ID_W = GRF_SNP_ID_W;
  localparam integer IDS = 1 << GRF_SNP_ID_W;
  localparam integer AGE_W = 5;
  localparam integer LAT_W = 8;
  localparam integer CREDIT_W = GRF_CREDIT_W;
  localparam integer WAIT_W = 8;

  localparam [CREDIT_W-1:0] REQ_CREDITS = GRF_REQ_CREDITS[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] RSP_CREDITS = GRF_RSP_CREDITS[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] DAT_CREDITS = GRF_DAT_CREDITS[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] SNP_CREDITS = GRF_SNP_CREDITS[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] RSPIN_CREDITS = GRF_RSPIN_CREDITS[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] DATIN_CREDITS = GRF_DATIN_CREDITS[CREDIT_W-1:0];

  // A queued snoop is handed out within this many cycles of dp_snp_ready
  // with room for its answer, one for each snoop ahead of it and one for
  // each cycle it is held.
  localparam [WAIT_W-1:0] HAND_BOUND = GRF_SNPQ_ENTRIES + GRF_LR_SNOOP_HOLD;

  // An answer leaves within this many cycles with an RSP credit above the
  // reservation, for the three queued ahead of it and itself, a CompAck
  // before each of them, and the flit cycle.
  localparam [WAIT_W-1:0] RSP_BOUND = 9;
  localparam [2:0] REL_PIPE_MAX = 3'd4;

  localparam [2:0] TRACK_IDLE = 3'd0;
  localparam [2:0] TRACK_QUEUED = 3'd1;
  localparam [2:0] TRACK_PIPE = 3'd2;
  localparam [2:0] TRACK_ANSWERED = 3'd3;
  localparam [2:0] TRACK_BEAT0 = 3'd4;
  localparam [2:0] TRACK_BEAT1 = 3'd5;
  localparam [2:0] TRACK_FINISHED = 3'd6;

  input clk;
  input rst_n;
  input home_req_credit;
  input home_rsp_credit;
  input home_dat_credit;
  input home_snp_valid;
  input home_snp_opcode;
  input [ID_W-1:0] home_snp_id;
  input [LINE_W-1:0] home_snp_addr;
  input home_rspin_valid;
  input home_rspin_opcode;
  input [GRF_TXN_W-1:0] home_rspin_txn;
  input home_dat_valid;
  input [GRF_TXN_W-1:0] home_dat_txn;
  input home_dat_beat;
  input [1:0] home_dat_grant;
  input home_dat_error;
  input mshr_req_valid;
  input [1:0] mshr_req_opcode;
  input [GRF_TXN_W-1:0] mshr_req_txn;
  input [LINE_W-1:0] mshr_req_line;
  input mshr_wbdat_valid;
  input [GRF_TXN_W-1:0] mshr_wbdat_txn;
  input mshr_wbdat_beat;
  input mshr_compack_valid;
  input [GRF_TXN_W-1:0] mshr_compack_txn;
  input mshr_fill_ready;
  input dp_snp_ready;
  input atom_resv_valid;
  input [LINE_W-1:0] atom_resv_line;
  input atom_resv_hold;
  input dp_snp_res_valid_m3;
  input [ID_W-1:0] dp_snp_res_id_m3;
  input [2:0] dp_snp_res_resp_m3;
  input dp_snp_res_rel_m3;
  input [AGE_W-1:0] dp_snp_res_age_m3;
  input dp_park_valid_m1;
  input dp_rel_ready;
  input track_pick;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  wire lsu_req_valid;
  wire [1:0] lsu_req_opcode;
  wire [GRF_TXN_W-1:0] lsu_req_txn;
  wire [LINE_W-1:0] lsu_req_addr;
  wire lsu_rsp_valid;
  wire lsu_rsp_opcode;
  wire [2:0] lsu_rsp_resp;
  wire [ID_W-1:0] lsu_rsp_id;
  wire lsu_dat_valid;
  wire lsu_dat_kind;
  wire [ID_W-1:0] lsu_dat_id;
  wire lsu_dat_beat;
  wire [GRF_BEAT_W-1:0] lsu_dat_data;
  wire lsu_snp_credit;
  wire lsu_rspin_credit;
  wire lsu_datin_credit;
  wire coh_req_ready;
  wire coh_wbdat_ready;
  wire coh_compack_ready;
  wire coh_wback_valid;
  wire [GRF_TXN_W-1:0] coh_wback_txn;
  wire coh_fill_valid;
  wire [GRF_TXN_W-1:0] coh_fill_txn;
  wire coh_fill_beat;
  wire [1:0] coh_fill_grant;
  wire coh_fill_error;
  wire [GRF_BEAT_W-1:0] coh_fill_data;
  wire coh_snp_valid;
  wire coh_resv_ok;
  wire [ID_W-1:0] coh_snp_id;
  wire [LINE_W-1:0] coh_snp_line;
  wire coh_snp_unique;
  wire coh_snp_res_ready;
  wire [GRF_SET_W-1:0] coh_pin_q_set;
  wire [GRF_MSHR_IDX_W-1:0] coh_mshr_q_idx;
  wire coh_vic_valid_m2;
  wire [GRF_WAY_W-1:0] coh_vic_way_m2;
  wire coh_vic_park_m2;
  wire coh_vic_drop_m2;
  wire coh_repl_park_valid;
  wire [GRF_RRB_IDX_W-1:0] coh_repl_park_idx;
  wire [GRF_MSHR_IDX_W-1:0] coh_repl_park_mshr;
  wire [GRF_SSN_W-1:0] coh_repl_park_ptr;
  wire coh_park_lat_valid;
  wire [LAT_W-1:0] coh_park_lat;
  wire coh_ev_snoop;

  grf_coh dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lsu_req_valid        (lsu_req_valid),
      .lsu_req_opcode       (lsu_req_opcode),
      .lsu_req_txn          (lsu_req_txn),
      .lsu_req_addr         (lsu_req_addr),
      .home_req_credit      (home_req_credit),
      .lsu_rsp_valid        (lsu_rsp_valid),
      .lsu_rsp_opcode       (lsu_rsp_opcode),
      .lsu_rsp_resp         (lsu_rsp_resp),
      .lsu_rsp_id           (lsu_rsp_id),
      .home_rsp_credit      (home_rsp_credit),
      .lsu_dat_valid        (lsu_dat_valid),
      .lsu_dat_kind         (lsu_dat_kind),
      .lsu_dat_id           (lsu_dat_id),
      .lsu_dat_beat         (lsu_dat_beat),
      .lsu_dat_data         (lsu_dat_data),
      .home_dat_credit      (home_dat_credit),
      .home_snp_valid       (home_snp_valid),
      .home_snp_opcode      (home_snp_opcode),
      .home_snp_id          (home_snp_id),
      .home_snp_addr        (home_snp_addr),
      .lsu_snp_credit       (lsu_snp_credit),
      .home_rspin_valid     (home_rspin_valid),
      .home_rspin_opcode    (home_rspin_opcode),
      .home_rspin_txn       (home_rspin_txn),
      .lsu_rspin_credit     (lsu_rspin_credit),
      .home_dat_valid       (home_dat_valid),
      .home_dat_txn         (home_dat_txn),
      .home_dat_beat        (home_dat_beat),
      .home_dat_grant       (home_dat_grant),
      .home_dat_error       (home_dat_error),
      .home_dat_data        ({GRF_BEAT_W{1'b0}}),
      .lsu_datin_credit     (lsu_datin_credit),
      .mshr_req_valid       (mshr_req_valid),
      .mshr_req_opcode      (mshr_req_opcode),
      .mshr_req_txn         (mshr_req_txn),
      .mshr_req_line        (mshr_req_line),
      .coh_req_ready        (coh_req_ready),
      .mshr_wbdat_valid     (mshr_wbdat_valid),
      .mshr_wbdat_txn       (mshr_wbdat_txn),
      .mshr_wbdat_beat      (mshr_wbdat_beat),
      .mshr_wbdat_data      ({GRF_BEAT_W{1'b0}}),
      .coh_wbdat_ready      (coh_wbdat_ready),
      .mshr_compack_valid   (mshr_compack_valid),
      .mshr_compack_txn     (mshr_compack_txn),
      .coh_compack_ready    (coh_compack_ready),
      .coh_wback_valid      (coh_wback_valid),
      .coh_wback_txn        (coh_wback_txn),
      .coh_fill_valid       (coh_fill_valid),
      .coh_fill_txn         (coh_fill_txn),
      .coh_fill_beat        (coh_fill_beat),
      .coh_fill_grant       (coh_fill_grant),
      .coh_fill_error       (coh_fill_error),
      .coh_fill_data        (coh_fill_data),
      .mshr_fill_ready      (mshr_fill_ready),
      .coh_snp_valid        (coh_snp_valid),
      .coh_snp_id           (coh_snp_id),
      .coh_snp_line         (coh_snp_line),
      .coh_snp_unique       (coh_snp_unique),
      .dp_snp_ready         (dp_snp_ready),
      .atom_resv_valid      (atom_resv_valid),
      .atom_resv_line       (atom_resv_line),
      .atom_resv_hold       (atom_resv_hold),
      .dp_snp_res_valid_m3  (dp_snp_res_valid_m3),
      .dp_snp_res_id_m3     (dp_snp_res_id_m3),
      .dp_snp_res_resp_m3   (dp_snp_res_resp_m3),
      .dp_snp_res_data_m3   ({GRF_LINE_W{1'b0}}),
      .dp_snp_res_rel_m3    (dp_snp_res_rel_m3),
      .dp_snp_res_age_m3    (dp_snp_res_age_m3),
      .coh_snp_res_ready    (coh_snp_res_ready),
      .dp_park_valid_m1     (dp_park_valid_m1),
      .dp_rel_ready         (dp_rel_ready),
      .coh_resv_ok          (coh_resv_ok),
      .dp_vicq_valid_m1     (1'b0),
      .dp_vicq_set_m1       ({GRF_SET_W{1'b0}}),
      .dp_vicq_mshr_m1      ({GRF_MSHR_IDX_W{1'b0}}),
      .dp_vicq_valid_ways_m1({GRF_WAYS{1'b0}}),
      .dp_vicq_plru_m1      ({GRF_PLRU_W{1'b0}}),
      .dp_vicq_prefetch_m1  (1'b0),
      .dp_vicq_reserved_m1  ({GRF_WAYS{1'b0}}),
      .coh_pin_q_set        (coh_pin_q_set),
      .coh_mshr_q_idx       (coh_mshr_q_idx),
      .rrb_pin_mask         ({GRF_WAYS{1'b0}}),
      .rrb_pin_ptr          ({(GRF_WAYS * GRF_SSN_W) {1'b0}}),
      .rrb_pin_idx          ({(GRF_WAYS * GRF_RRB_IDX_W) {1'b0}}),
      .rrb_pin_slot_busy    ({GRF_WAYS{1'b0}}),
      .mshr_q_kept          (1'b0),
      .mshr_q_has_store     (1'b0),
      .mshr_q_store_ssn     ({GRF_SSN_W{1'b0}}),
      .mshr_q_park_spent    (1'b0),
      .coh_vic_valid_m2     (coh_vic_valid_m2),
      .coh_vic_way_m2       (coh_vic_way_m2),
      .coh_vic_park_m2      (coh_vic_park_m2),
      .coh_vic_drop_m2      (coh_vic_drop_m2),
      .coh_repl_park_valid  (coh_repl_park_valid),
      .coh_repl_park_idx    (coh_repl_park_idx),
      .coh_repl_park_mshr   (coh_repl_park_mshr),
      .coh_repl_park_ptr    (coh_repl_park_ptr),
      .coh_park_lat_valid   (coh_park_lat_valid),
      .coh_park_lat         (coh_park_lat),
      .coh_ev_snoop         (coh_ev_snoop)
  );

  // --------------------------------------------------------------------------
  // Channel events
  // --------------------------------------------------------------------------

  wire handed = coh_snp_valid && dp_snp_ready;
  wire answer_taken = dp_snp_res_valid_m3 && coh_snp_res_ready;
  wire rsp_snoop = lsu_rsp_valid && (lsu_rsp_opcode == GRF_RSP_SNPRESP);
  wire rsp_data = (lsu_rsp_resp == GRF_SNPRESP_I_D) || (lsu_rsp_resp == GRF_SNPRESP_S_D);
  wire dat_snoop = lsu_dat_valid && (lsu_dat_kind == GRF_DAT_SNP);

  // --------------------------------------------------------------------------
  // Credits the unit holds and flits it has not returned
  // --------------------------------------------------------------------------

  reg [CREDIT_W-1:0] req_held;
  reg [CREDIT_W-1:0] rsp_held;
  reg [CREDIT_W-1:0] dat_held;
  reg [CREDIT_W-1:0] snp_used;
  reg [CREDIT_W-1:0] rspin_used;
  reg [CREDIT_W-1:0] datin_used;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_held   <= REQ_CREDITS;
      rsp_held   <= RSP_CREDITS;
      dat_held   <= DAT_CREDITS;
      snp_used   <= {CREDIT_W{1'b0}};
      rspin_used <= {CREDIT_W{1'b0}};
      datin_used <= {CREDIT_W{1'b0}};
    end else begin
      req_held   <= req_held - lsu_req_valid + home_req_credit;
      rsp_held   <= rsp_held - lsu_rsp_valid + home_rsp_credit;
      dat_held   <= dat_held - lsu_dat_valid + home_dat_credit;
      snp_used   <= snp_used + home_snp_valid - lsu_snp_credit;
      rspin_used <= rspin_used + home_rspin_valid - lsu_rspin_credit;
      datin_used <= datin_used + home_dat_valid - lsu_datin_credit;
    end
  end

  // --------------------------------------------------------------------------
  // Snoop ids the home has out, and snoops the maintenance pipe holds
  // --------------------------------------------------------------------------

  wire [IDS-1:0] id_out;
  wire [IDS-1:0] id_closing;

  // Reset once, with every snoop id followed and no RRB
  grf_formal_env #(
      .RESET_ONCE(1),
      .ID_BITS   (ID_W),
      .ENTRIES   (1)
  ) env (
      .clk              (clk),
      .rst_n            (rst_n),
      .started          (),
      .home_snp_valid   (home_snp_valid),
      .home_snp_id      (home_snp_id),
      .rsp_close_valid  (rsp_snoop && !rsp_data),
      .rsp_close_id     (lsu_rsp_id),
      .dat_close_valid  (dat_snoop && lsu_dat_beat),
      .dat_close_id     (lsu_dat_id),
      .id_out           (id_out),
      .id_closing       (id_closing),
      .entry_ptr        ({GRF_SSN_W{1'b0}}),
      .sb_ssn_oldest    ({GRF_SSN_W{1'b0}}),
      .sb_ssn_any       (1'b0),
      .rrb_group_full   (1'b0),
      .rrb_max_ptr      ({GRF_SSN_W{1'b0}}),
      .rrb_max_ptr_valid(1'b0),
      .sq_flush_valid   (1'b0),
      .sq_flush_ssn     ({GRF_SSN_W{1'b0}}),
      .sb_boundary_valid(1'b0),
      .boundary_ssn     ({GRF_SSN_W{1'b0}}),
      .boundary_written (1'b0),
      .satisfied        (),
      .bound_valid      (),
      .bound_ssn        (),
      .bound_oldest_ssn ()
  );

  reg [IDS-1:0] id_in_pipe;

  wire [IDS-1:0] one = {{(IDS - 1) {1'b0}}, 1'b1};
  wire [IDS-1:0] id_handed = handed ? one << coh_snp_id : {IDS{1'b0}};
  wire [IDS-1:0] id_answered = answer_taken ? one << dp_snp_res_id_m3 : {IDS{1'b0}};

  // Released snoops the pipe has taken back and not yet answered
  reg [2:0] rel_in_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      id_in_pipe  <= {IDS{1'b0}};
      rel_in_pipe <= 3'd0;
    end else begin
      id_in_pipe  <= (id_in_pipe & ~id_answered) | id_handed;
      rel_in_pipe <= rel_in_pipe + dp_rel_ready - (answer_taken && dp_snp_res_rel_m3);
    end
  end

  // --------------------------------------------------------------------------
  // Tracked snoop
  // --------------------------------------------------------------------------

  reg [2:0] track_state;
  reg [ID_W-1:0] track_id;
  reg [LINE_W-1:0] track_line;
  reg track_unique;
  reg [2:0] track_resp;
  reg [WAIT_W-1:0] track_wait;

  wire capture = (track_state == TRACK_IDLE) && home_snp_valid && track_pick;
  wire track_out = (track_state != TRACK_IDLE) && (track_state != TRACK_FINISHED);
  wire track_handed = handed && (coh_snp_id == track_id);
  wire track_answer = answer_taken && (dp_snp_res_id_m3 == track_id);
  wire track_rsp = rsp_snoop && (lsu_rsp_id == track_id);
  wire track_dat = dat_snoop && (lsu_dat_id == track_id);
  wire track_closing = track_out && id_closing[track_id];

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  always @(*) begin
    // The home sends a flit only with a credit, and returns credits only for
    // flits it has received
    if (home_snp_valid) assume (snp_used < SNP_CREDITS + lsu_snp_credit);
    if (home_rspin_valid) assume (rspin_used < RSPIN_CREDITS + lsu_rspin_credit);
    if (home_dat_valid) assume (datin_used < DATIN_CREDITS + lsu_datin_credit);
    if (home_req_credit) assume (req_held < REQ_CREDITS + lsu_req_valid);
    if (home_rsp_credit) assume (rsp_held < RSP_CREDITS + lsu_rsp_valid);
    if (home_dat_credit) assume (dat_held < DAT_CREDITS + lsu_dat_valid);

    // The home reuses a snoop id only once that snoop is answered, and sends
    // no second snoop for a line until the first is answered. Both may
    // happen in the cycle of the answer's last flit.
    if (home_snp_valid) assume (!id_out[home_snp_id] || id_closing[home_snp_id]);
    if (home_snp_valid && track_out && !track_closing) assume (home_snp_addr != track_line);

    // The maintenance pipe answers each snoop it was handed once, a released
    // one only after taking it back, and keeps room for four snoops
    if (dp_snp_res_valid_m3) assume (id_in_pipe[dp_snp_res_id_m3]);
    if (dp_snp_res_valid_m3 && dp_snp_res_rel_m3) assume (rel_in_pipe != 3'd0);
    if (dp_rel_ready) assume (rel_in_pipe < REL_PIPE_MAX);

    // Without the RRB nothing parks, so no snoop is released
    assume (!dp_park_valid_m1);
    assume (!dp_rel_ready);
  end

  // --------------------------------------------------------------------------
  // Tracked snoop in the queue
  // --------------------------------------------------------------------------

  reg queued_found;
  integer slot;

  always @(*) begin
    queued_found = 1'b0;
    for (slot = 0; slot < GRF_SNPQ_ENTRIES; slot = slot + 1) begin
      if (dut.u_snpq.valid_q[slot] && dut.u_snpq.id_q[slot] == track_id &&
          dut.u_snpq.line_q[slot] == track_line && dut.u_snpq.unique_q[slot] == track_unique)
        queued_found = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Invariants that make the properties inductive
  // --------------------------------------------------------------------------

  localparam integer SNPQ_COUNT_W = GRF_SNPQ_IDX_W + 1;
  localparam [6:0] HOLD_CAP = GRF_LR_SNOOP_HOLD[6:0];

  wire [GRF_SNPQ_ENTRIES-1:0] snpq_valid = dut.u_snpq.valid_q;
  wire [SNPQ_COUNT_W-1:0] snpq_count = dut.u_snpq.count_q;
  wire [1:0] resp_head = dut.u_rsp.u_plain_resp.head_q;
  wire [1:0] resp_tail = dut.u_rsp.u_plain_resp.tail_q;
  wire [2:0] resp_count = dut.u_rsp.u_plain_resp.count_q;
  wire sdat_head = dut.u_rsp.u_plain_data.head_q;
  wire sdat_tail = dut.u_rsp.u_plain_data.tail_q;
  wire [1:0] sdat_count = dut.u_rsp.u_plain_data.count_q;
  wire [1:0] sdat_sendable = dut.u_rsp.sdat_sendable_q;
  wire sdat_beat = dut.u_rsp.sdat_beat_q;
  wire ck_turn = dut.u_rsp.ck_turn_q;
  wire [3:0] flight = dut.u_resv.flight_q;

  reg [3:0] snpq_track_count;
  reg [GRF_SNPQ_IDX_W-1:0] snpq_track_pos;
  reg [6:0] snpq_track_held;
  reg [3:0] resp_track_count;
  reg [1:0] resp_track_pos;
  reg [2:0] resp_track_code;
  reg [1:0] sdat_track_count;
  reg sdat_track_pos;
  reg [IDS-1:0] snpq_ids;
  reg [IDS-1:0] resp_ids;
  reg [IDS-1:0] resp_data_ids;
  reg [IDS-1:0] sdat_ids;
  reg distinct;
  reg [1:0] resp_data_count;
  reg [ID_W-1:0] resp_data_first;
  reg [ID_W-1:0] resp_data_second;
  reg [1:0] resp_offset;
  reg [1:0] resp_slot;
  reg sdat_offset;
  integer entry;
  integer position;

  always @(*) begin
    snpq_track_count = 4'd0;
    snpq_track_pos   = {GRF_SNPQ_IDX_W{1'b0}};
    snpq_track_held  = 7'd0;
    resp_track_count = 4'd0;
    resp_track_pos   = 2'd0;
    resp_track_code  = GRF_SNPRESP_I;
    sdat_track_count = 2'd0;
    sdat_track_pos   = 1'b0;
    snpq_ids         = {IDS{1'b0}};
    resp_ids         = {IDS{1'b0}};
    resp_data_ids    = {IDS{1'b0}};
    sdat_ids         = {IDS{1'b0}};
    distinct         = 1'b1;
    resp_data_count  = 2'd0;
    resp_data_first  = {ID_W{1'b0}};
    resp_data_second = {ID_W{1'b0}};
    for (entry = 0; entry < GRF_SNPQ_ENTRIES; entry = entry + 1) begin
      if (snpq_valid[entry]) begin
        if (snpq_ids[dut.u_snpq.id_q[entry]]) distinct = 1'b0;
        snpq_ids = snpq_ids | (one << dut.u_snpq.id_q[entry]);
        if (dut.u_snpq.id_q[entry] == track_id) begin
          snpq_track_count = snpq_track_count + 1'b1;
          snpq_track_pos   = entry[GRF_SNPQ_IDX_W-1:0];
          snpq_track_held  = dut.u_snpq.held_q[entry];
        end
      end
    end
    for (entry = 0; entry < 4; entry = entry + 1) begin
      resp_offset = entry[1:0];
      resp_slot   = resp_head + resp_offset;
      if ({1'b0, resp_offset} < resp_count) begin
        if (resp_ids[dut.u_rsp.u_plain_resp.slot_q[resp_slot][3+:ID_W]]) distinct = 1'b0;
        resp_ids = resp_ids | (one << dut.u_rsp.u_plain_resp.slot_q[resp_slot][3+:ID_W]);
        if (dut.u_rsp.u_plain_resp.slot_q[resp_slot][2:0] == GRF_SNPRESP_I_D ||
            dut.u_rsp.u_plain_resp.slot_q[resp_slot][2:0] == GRF_SNPRESP_S_D) begin
          resp_data_ids = resp_data_ids | (one << dut.u_rsp.u_plain_resp.slot_q[resp_slot][3+:ID_W]);
          if (resp_data_count == 2'd0) resp_data_first = dut.u_rsp.u_plain_resp.slot_q[resp_slot][3+:ID_W];
          if (resp_data_count == 2'd1) resp_data_second = dut.u_rsp.u_plain_resp.slot_q[resp_slot][3+:ID_W];
          resp_data_count = resp_data_count + 1'b1;
        end
        if (dut.u_rsp.u_plain_resp.slot_q[resp_slot][3+:ID_W] == track_id) begin
          resp_track_count = resp_track_count + 1'b1;
          resp_track_pos   = resp_offset;
          resp_track_code  = dut.u_rsp.u_plain_resp.slot_q[resp_slot][2:0];
        end
      end
    end
    for (entry = 0; entry < 2; entry = entry + 1) begin
      sdat_offset = entry[0] - sdat_head;
      if ({1'b0, sdat_offset} < sdat_count) begin
        if (sdat_ids[dut.u_rsp.u_plain_data.slot_q[entry][ID_W-1:0]]) distinct = 1'b0;
        sdat_ids = sdat_ids | (one << dut.u_rsp.u_plain_data.slot_q[entry][ID_W-1:0]);
        if (dut.u_rsp.u_plain_data.slot_q[entry][ID_W-1:0] == track_id) begin
          sdat_track_count = sdat_track_count + 1'b1;
          sdat_track_pos   = sdat_offset;
        end
      end
    end
  end

  wire [IDS-1:0] rsp_flit_id = rsp_snoop ? one << lsu_rsp_id : {IDS{1'b0}};
  wire [IDS-1:0] beat_id = dat_snoop ? one << lsu_dat_id : {IDS{1'b0}};

  // Free credit cycles still due to the tracked answer: each answer ahead
  // and the tracked one can be preceded by one CompAck
  wire [WAIT_W-1:0] rsp_cost = track_wait + {resp_track_pos, 1'b0} + 1'b1 + ck_turn;

  // Snoops in the pipe, all of them plain here
  reg [ID_W:0] pipe_count;
  integer id_scan;

  always @(*) begin
    pipe_count = {(ID_W + 1) {1'b0}};
    for (id_scan = 0; id_scan < IDS; id_scan = id_scan + 1) begin
      pipe_count = pipe_count + id_in_pipe[id_scan];
    end
  end
  wire [WAIT_W-1:0] hand_cost = track_wait + snpq_track_pos;

  always @(posedge clk) begin
    if (rst_n) begin
      // Queue shapes
      assert (snpq_count <= GRF_SNPQ_ENTRIES);
      assert (snpq_valid == ((1 << snpq_count) - 1));
      assert (resp_count <= 3'd4);
      assert (resp_tail == resp_head + resp_count[1:0]);
      assert (sdat_count <= 2'd2);
      assert (sdat_tail == sdat_head + sdat_count[0]);
      assert (sdat_sendable <= sdat_count);
      if (sdat_beat) assert (sdat_sendable != 2'd0);
      assert (rel_in_pipe == 3'd0);
      assert (dut.u_rsp.u_rel_resp.count_q == 2'd0 && dut.u_rsp.u_rel_data.count_q == 2'd0);
      assert (dut.u_rsp.rdat_sendable_q == 2'd0 && !dut.u_rsp.rdat_beat_q);

      // Every snoop in the pipe has room for its answer
      assert (dut.u_resv.home_q == 0 && dut.u_resv.handed_q == 4'd0);
      assert ({{(ID_W - 3) {1'b0}}, flight} == pipe_count);
      assert ({3'b000, resp_count} + {2'b00, flight} <= 6'd4);
      assert ({4'b0000, sdat_count} + {2'b00, flight} <= 6'd2);
      if (dut.u_resv.offer_q || dut.u_resv.fresh_ok_q) begin
        assert ({3'b000, resp_count} + {2'b00, flight} + 6'd1 <= 6'd4);
        assert ({4'b0000, sdat_count} + {2'b00, flight} + 6'd1 <= 6'd2);
      end
      for (position = 0; position < GRF_SNPQ_ENTRIES; position = position + 1) begin
        if (snpq_valid[position]) assert (dut.u_snpq.held_q[position] <= HOLD_CAP);
      end

      // A snoop id is out at the home exactly while the unit holds it, in the
      // snoop queue, the maintenance pipe, the response queue or a flit, and
      // its data line waits until the last beat
      assert (distinct);
      assert (id_out == (snpq_ids | id_in_pipe | resp_ids | sdat_ids | rsp_flit_id | beat_id));
      assert ((snpq_ids & (id_in_pipe | resp_ids | sdat_ids | rsp_flit_id | beat_id)) == {IDS{1'b0}});
      assert ((id_in_pipe & (resp_ids | sdat_ids | rsp_flit_id | beat_id)) == {IDS{1'b0}});
      assert ((resp_ids & (rsp_flit_id | beat_id)) == {IDS{1'b0}});
      assert ((resp_data_ids & ~sdat_ids) == {IDS{1'b0}});
      assert (((resp_ids & ~resp_data_ids) & sdat_ids) == {IDS{1'b0}});
      assert ({1'b0, resp_data_count} == sdat_count - sdat_sendable);
      if (resp_data_count != 2'd0)
        assert (resp_data_first == dut.u_rsp.u_plain_data.slot_q[sdat_head+sdat_sendable[0]][ID_W-1:0]);
      if (resp_data_count == 2'd2) assert (resp_data_second == dut.u_rsp.u_plain_data.slot_q[sdat_head+1'b1][ID_W-1:0]);
      if (rsp_snoop && rsp_data) assert (sdat_ids[lsu_rsp_id]);
      if (rsp_snoop && !rsp_data) assert (!sdat_ids[lsu_rsp_id]);
      if (dat_snoop) assert (sdat_ids[lsu_dat_id] == !lsu_dat_beat);

      // Where the tracked snoop is in each state
      assert (track_state <= TRACK_FINISHED);
      if (track_out) assert (id_out[track_id]);
      case (track_state)
        TRACK_QUEUED: begin
          assert (snpq_track_count == 4'd1);
          assert (!id_in_pipe[track_id]);
          assert (resp_track_count == 4'd0 && sdat_track_count == 2'd0);
          assert (hand_cost <= GRF_SNPQ_ENTRIES - 1 + snpq_track_held);
        end
        TRACK_PIPE: begin
          assert (snpq_track_count == 4'd0);
          assert (id_in_pipe[track_id]);
          assert (resp_track_count == 4'd0 && sdat_track_count == 2'd0);
        end
        TRACK_ANSWERED: begin
          assert (snpq_track_count == 4'd0);
          assert (!id_in_pipe[track_id]);
          if (track_rsp) begin
            assert (resp_track_count == 4'd0);
          end else begin
            assert (resp_track_count == 4'd1);
            assert (resp_track_code == track_resp);
            assert (rsp_cost < RSP_BOUND);
          end
          if (track_resp == GRF_SNPRESP_I_D || track_resp == GRF_SNPRESP_S_D) begin
            assert (sdat_track_count == 2'd1);
            assert (track_rsp == ({1'b0, sdat_track_pos} < sdat_sendable));
          end else begin
            assert (sdat_track_count == 2'd0);
          end
        end
        TRACK_BEAT0: begin
          assert (snpq_track_count == 4'd0 && resp_track_count == 4'd0);
          assert (!id_in_pipe[track_id]);
          assert (sdat_track_count == 2'd1);
          assert ({1'b0, sdat_track_pos} < sdat_sendable);
          if (sdat_track_pos == 1'b0) begin
            assert (sdat_beat == track_dat);
          end else begin
            assert (!track_dat);
          end
        end
        TRACK_BEAT1: begin
          assert (snpq_track_count == 4'd0 && resp_track_count == 4'd0);
          assert (!id_in_pipe[track_id]);
          if (track_dat) begin
            assert (sdat_track_count == 2'd0);
          end else begin
            assert (sdat_track_count == 2'd1);
            assert (sdat_track_pos == 1'b0 && sdat_beat);
            assert (sdat_sendable != 2'd0);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      track_state  <= TRACK_IDLE;
      track_id     <= {ID_W{1'b0}};
      track_line   <= {LINE_W{1'b0}};
      track_unique <= 1'b0;
      track_resp   <= GRF_SNPRESP_I;
      track_wait   <= {WAIT_W{1'b0}};
    end else begin
      // No flit without a credit, and no credit returned for no flit
      if (lsu_req_valid) assert (req_held != {CREDIT_W{1'b0}});
      if (lsu_rsp_valid) assert (rsp_held != {CREDIT_W{1'b0}});
      if (lsu_dat_valid) assert (dat_held != {CREDIT_W{1'b0}});
      if (lsu_snp_credit) assert (snp_used != {CREDIT_W{1'b0}});
      if (lsu_rspin_credit) assert (rspin_used != {CREDIT_W{1'b0}});
      if (lsu_datin_credit) assert (datin_used != {CREDIT_W{1'b0}});

      // Credits are conserved, each held, in flight or owed
      assert (dut.u_req_credit.count_q == req_held - lsu_req_valid);
      assert (dut.u_rsp.u_rsp_credit.count_q == rsp_held - lsu_rsp_valid);
      assert (dut.u_rsp.u_dat_credit.count_q == dat_held - lsu_dat_valid);
      assert (dut.u_snpq.count_q == snp_used - lsu_snp_credit);
      assert (dut.fill_count_q == datin_used - lsu_datin_credit);
      assert (rspin_used == lsu_rspin_credit);

      // Every answer is taken in the cycle it arrives
      if (dp_snp_res_valid_m3) assert (coh_snp_res_ready);

      // Every handed snoop was sent by the home and is handed only once
      if (handed) begin
        assert (id_out[coh_snp_id]);
        assert (!id_in_pipe[coh_snp_id]);
      end

      // The tracked snoop, from its SNP flit to the end of its answer
      case (track_state)
        TRACK_IDLE: begin
          if (capture) begin
            track_state  <= TRACK_QUEUED;
            track_id     <= home_snp_id;
            track_line   <= home_snp_addr;
            track_unique <= home_snp_opcode == GRF_SNP_UNIQUE;
            track_wait   <= {WAIT_W{1'b0}};
          end
        end

        TRACK_QUEUED: begin
          assert (queued_found);
          assert (!track_rsp);
          assert (!track_dat);
          if (track_handed) begin
            assert (coh_snp_line == track_line);
            assert (coh_snp_unique == track_unique);
            track_state <= TRACK_PIPE;
          end
          if (dp_snp_ready && dut.snp_admit) track_wait <= track_wait + 1'b1;
          assert (track_wait < HAND_BOUND);
        end

        TRACK_PIPE: begin
          assert (!track_handed);
          assert (!track_rsp);
          assert (!track_dat);
          if (track_answer) begin
            track_state <= TRACK_ANSWERED;
            track_resp  <= dp_snp_res_resp_m3;
            track_wait  <= {WAIT_W{1'b0}};
          end
        end

        TRACK_ANSWERED: begin
          assert (!track_handed);
          assert (!track_dat);
          if (track_rsp) begin
            assert (lsu_rsp_resp == track_resp);
            track_state <= rsp_data ? TRACK_BEAT0 : TRACK_FINISHED;
            track_wait  <= {WAIT_W{1'b0}};
          end else if (dut.u_rsp.rsp_free && !dut.u_rsp.rel_waiting) begin
            track_wait <= track_wait + 1'b1;
          end
          assert (track_wait < RSP_BOUND);
        end

        TRACK_BEAT0, TRACK_BEAT1: begin
          assert (!track_handed);
          assert (!track_rsp);
          if (track_dat) begin
            assert (lsu_dat_beat == (track_state == TRACK_BEAT1));
            track_state <= (track_state == TRACK_BEAT1) ? TRACK_FINISHED : TRACK_BEAT1;
          end
        end

        default: begin
        end
      endcase

      // Reachable cases, so that the proof is not empty
      cover (track_state == TRACK_FINISHED);
      cover (track_state == TRACK_BEAT1 && track_dat);
      cover (track_state == TRACK_QUEUED && track_handed && track_wait != {WAIT_W{1'b0}});
      cover (track_state == TRACK_QUEUED && track_handed && snpq_track_held != 7'd0);
      // A deep wait, three below the bound. Waits of RSP_BOUND - 2 and - 1
      // need steps 22 and beyond 23, which take the solver too long for CI.
      cover (track_state == TRACK_ANSWERED && track_rsp && track_wait == RSP_BOUND - 2'd3);
      cover (dut.u_snpq.count_q == GRF_SNPQ_ENTRIES && handed);
      cover (mshr_compack_valid && ck_turn && !dut.u_rsp.resp_empty);
      cover (mshr_compack_valid && !dut.u_rsp.rsp_free && dut.u_rsp.rsp_available);
    end
  end

endmodule
