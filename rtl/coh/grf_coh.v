// ============================================================================
// grf_coh.v : MESI agent channels, snoop queue and victim choice
// ============================================================================

module grf_coh (
    clk,
    rst_n,
    lsu_req_valid,
    lsu_req_opcode,
    lsu_req_txn,
    lsu_req_addr,
    home_req_credit,
    lsu_rsp_valid,
    lsu_rsp_opcode,
    lsu_rsp_resp,
    lsu_rsp_id,
    home_rsp_credit,
    lsu_dat_valid,
    lsu_dat_kind,
    lsu_dat_id,
    lsu_dat_beat,
    lsu_dat_data,
    home_dat_credit,
    home_snp_valid,
    home_snp_opcode,
    home_snp_id,
    home_snp_addr,
    lsu_snp_credit,
    home_rspin_valid,
    home_rspin_opcode,
    home_rspin_txn,
    lsu_rspin_credit,
    home_dat_valid,
    home_dat_txn,
    home_dat_beat,
    home_dat_grant,
    home_dat_error,
    home_dat_data,
    lsu_datin_credit,
    mshr_req_valid,
    mshr_req_opcode,
    mshr_req_txn,
    mshr_req_line,
    coh_req_ready,
    mshr_wbdat_valid,
    mshr_wbdat_txn,
    mshr_wbdat_beat,
    mshr_wbdat_data,
    coh_wbdat_ready,
    mshr_compack_valid,
    mshr_compack_txn,
    coh_compack_ready,
    coh_wback_valid,
    coh_wback_txn,
    coh_fill_valid,
    coh_fill_txn,
    coh_fill_beat,
    coh_fill_grant,
    coh_fill_error,
    coh_fill_data,
    mshr_fill_ready,
    coh_snp_valid,
    coh_snp_id,
    coh_snp_line,
    coh_snp_unique,
    dp_snp_ready,
    atom_resv_valid,
    atom_resv_line,
    atom_resv_hold,
    dp_snp_res_valid_m3,
    dp_snp_res_id_m3,
    dp_snp_res_resp_m3,
    dp_snp_res_data_m3,
    dp_snp_res_rel_m3,
    dp_snp_res_age_m3,
    coh_snp_res_ready,
    dp_park_valid_m1,
    dp_rel_ready,
    coh_resv_ok,
    dp_vicq_valid_m1,
    dp_vicq_set_m1,
    dp_vicq_mshr_m1,
    dp_vicq_valid_ways_m1,
    dp_vicq_plru_m1,
    dp_vicq_prefetch_m1,
    dp_vicq_reserved_m1,
    coh_pin_q_set,
    coh_mshr_q_idx,
    rrb_pin_mask,
    rrb_pin_ptr,
    rrb_pin_idx,
    rrb_pin_slot_busy,
    mshr_q_kept,
    mshr_q_has_store,
    mshr_q_store_ssn,
    mshr_q_park_spent,
    coh_vic_valid_m2,
    coh_vic_way_m2,
    coh_vic_park_m2,
    coh_vic_drop_m2,
    coh_repl_park_valid,
    coh_repl_park_idx,
    coh_repl_park_mshr,
    coh_repl_park_ptr,
    coh_park_lat_valid,
    coh_park_lat,
    coh_ev_snoop
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer AGE_W = 5;
  localparam integer LAT_W = 8;
  localparam integer DATIN_IDX_W = 2;
  localparam integer FILL_W = GRF_TXN_W + 1 + 2 + 1 + GRF_BEAT_W;

  input clk;
  input rst_n;

  // channels
  output reg lsu_req_valid;
  output reg [1:0] lsu_req_opcode;
  output reg [GRF_TXN_W-1:0] lsu_req_txn;
  output reg [GRF_LINE_ADDR_W-1:0] lsu_req_addr;
  input home_req_credit;
  output lsu_rsp_valid;
  output lsu_rsp_opcode;
  output [2:0] lsu_rsp_resp;
  output [GRF_SNP_ID_W-1:0] lsu_rsp_id;
  input home_rsp_credit;
  output lsu_dat_valid;
  output lsu_dat_kind;
  output [GRF_SNP_ID_W-1:0] lsu_dat_id;
  output lsu_dat_beat;
  output [GRF_BEAT_W-1:0] lsu_dat_data;
  input home_dat_credit;
  input home_snp_valid;
  input home_snp_opcode;
  input [GRF_SNP_ID_W-1:0] home_snp_id;
  input [GRF_LINE_ADDR_W-1:0] home_snp_addr;
  output lsu_snp_credit;
  input home_rspin_valid;
  input home_rspin_opcode;
  input [GRF_TXN_W-1:0] home_rspin_txn;
  output reg lsu_rspin_credit;
  input home_dat_valid;
  input [GRF_TXN_W-1:0] home_dat_txn;
  input home_dat_beat;
  input [1:0] home_dat_grant;
  input home_dat_error;
  input [GRF_BEAT_W-1:0] home_dat_data;
  output reg lsu_datin_credit;

  // grf_mshr
  input mshr_req_valid;
  input [1:0] mshr_req_opcode;
  input [GRF_TXN_W-1:0] mshr_req_txn;
  input [GRF_LINE_ADDR_W-1:0] mshr_req_line;
  output coh_req_ready;
  input mshr_wbdat_valid;
  input [GRF_TXN_W-1:0] mshr_wbdat_txn;
  input mshr_wbdat_beat;
  input [GRF_BEAT_W-1:0] mshr_wbdat_data;
  output coh_wbdat_ready;
  input mshr_compack_valid;
  input [GRF_TXN_W-1:0] mshr_compack_txn;
  output coh_compack_ready;
  output reg coh_wback_valid;
  output reg [GRF_TXN_W-1:0] coh_wback_txn;
  output coh_fill_valid;
  output [GRF_TXN_W-1:0] coh_fill_txn;
  output coh_fill_beat;
  output [1:0] coh_fill_grant;
  output coh_fill_error;
  output [GRF_BEAT_W-1:0] coh_fill_data;
  input mshr_fill_ready;

  // snoops
  output coh_snp_valid;
  output [GRF_SNP_ID_W-1:0] coh_snp_id;
  output [GRF_LINE_ADDR_W-1:0] coh_snp_line;
  output coh_snp_unique;
  input dp_snp_ready;
  input atom_resv_valid;
  input [GRF_LINE_ADDR_W-1:0] atom_resv_line;
  input atom_resv_hold;
  input dp_snp_res_valid_m3;
  input [GRF_SNP_ID_W-1:0] dp_snp_res_id_m3;
  input [2:0] dp_snp_res_resp_m3;
  input [GRF_LINE_W-1:0] dp_snp_res_data_m3;
  input dp_snp_res_rel_m3;
  input [AGE_W-1:0] dp_snp_res_age_m3;
  output coh_snp_res_ready;
  input dp_park_valid_m1;
  input dp_rel_ready;
  output coh_resv_ok;

  // victim choice
  input dp_vicq_valid_m1;
  input [GRF_SET_W-1:0] dp_vicq_set_m1;
  input [GRF_MSHR_IDX_W-1:0] dp_vicq_mshr_m1;
  input [GRF_WAYS-1:0] dp_vicq_valid_ways_m1;
  input [GRF_PLRU_W-1:0] dp_vicq_plru_m1;
  input dp_vicq_prefetch_m1;
  input [GRF_WAYS-1:0] dp_vicq_reserved_m1;
  output [GRF_SET_W-1:0] coh_pin_q_set;
  output [GRF_MSHR_IDX_W-1:0] coh_mshr_q_idx;
  input [GRF_WAYS-1:0] rrb_pin_mask;
  input [GRF_WAYS*GRF_SSN_W-1:0] rrb_pin_ptr;
  input [GRF_WAYS*GRF_RRB_IDX_W-1:0] rrb_pin_idx;
  input [GRF_WAYS-1:0] rrb_pin_slot_busy;
  input mshr_q_kept;
  input mshr_q_has_store;
  input [GRF_SSN_W-1:0] mshr_q_store_ssn;
  input mshr_q_park_spent;
  output coh_vic_valid_m2;
  output [GRF_WAY_W-1:0] coh_vic_way_m2;
  output coh_vic_park_m2;
  output coh_vic_drop_m2;
  output coh_repl_park_valid;
  output [GRF_RRB_IDX_W-1:0] coh_repl_park_idx;
  output [GRF_MSHR_IDX_W-1:0] coh_repl_park_mshr;
  output [GRF_SSN_W-1:0] coh_repl_park_ptr;

  // events
  output coh_park_lat_valid;
  output [LAT_W-1:0] coh_park_lat;
  output reg coh_ev_snoop;

  // --------------------------------------------------------------------------
  // REQ
  // --------------------------------------------------------------------------

  wire req_send = mshr_req_valid && coh_req_ready;

  wire [GRF_CREDIT_W-1:0] req_count_unused;

  grf_coh_credit #(
      .CREDITS(GRF_REQ_CREDITS),
      .WIDTH  (GRF_CREDIT_W)
  ) u_req_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (req_send),
      .give     (home_req_credit),
      .available(coh_req_ready),
      .count    (req_count_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsu_req_valid  <= 1'b0;
      lsu_req_opcode <= GRF_REQ_RD_SHARED;
      lsu_req_txn    <= {GRF_TXN_W{1'b0}};
      lsu_req_addr   <= {GRF_LINE_ADDR_W{1'b0}};
    end else begin
      lsu_req_valid <= req_send;
      if (req_send) begin
        lsu_req_opcode <= mshr_req_opcode;
        lsu_req_txn    <= mshr_req_txn;
        lsu_req_addr   <= mshr_req_line;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RSP in
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_wback_valid  <= 1'b0;
      coh_wback_txn    <= {GRF_TXN_W{1'b0}};
      lsu_rspin_credit <= 1'b0;
    end else begin
      coh_wback_valid  <= home_rspin_valid && (home_rspin_opcode == GRF_RSPIN_WBACK);
      lsu_rspin_credit <= home_rspin_valid;
      if (home_rspin_valid) begin
        coh_wback_txn <= home_rspin_txn;
      end
    end
  end

  // --------------------------------------------------------------------------
  // DAT in
  // --------------------------------------------------------------------------

  reg  [     FILL_W-1:0] fill_q                                       [0:GRF_DATIN_CREDITS-1];
  reg  [DATIN_IDX_W-1:0] fill_head_q;
  reg  [DATIN_IDX_W-1:0] fill_tail_q;
  reg  [  DATIN_IDX_W:0] fill_count_q;

  wire [     FILL_W-1:0] fill_head = fill_q[fill_head_q];
  wire                   fill_pop = coh_fill_valid && mshr_fill_ready;

  assign coh_fill_valid = (fill_count_q != {(DATIN_IDX_W + 1) {1'b0}});
  assign {coh_fill_txn, coh_fill_beat, coh_fill_grant, coh_fill_error, coh_fill_data} = fill_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_head_q      <= {DATIN_IDX_W{1'b0}};
      fill_tail_q      <= {DATIN_IDX_W{1'b0}};
      fill_count_q     <= {(DATIN_IDX_W + 1) {1'b0}};
      lsu_datin_credit <= 1'b0;
    end else begin
      lsu_datin_credit <= fill_pop;
      if (home_dat_valid) begin
        fill_tail_q <= fill_tail_q + 1'b1;
      end
      if (fill_pop) begin
        fill_head_q <= fill_head_q + 1'b1;
      end
      fill_count_q <= fill_count_q + {{DATIN_IDX_W{1'b0}}, home_dat_valid} -
          {{DATIN_IDX_W{1'b0}}, fill_pop};
    end
  end

  always @(posedge clk) begin
    if (home_dat_valid) begin
      fill_q[fill_tail_q] <= {
        home_dat_txn, home_dat_beat, home_dat_grant, home_dat_error, home_dat_data
      };
    end
  end

  // --------------------------------------------------------------------------
  // Reads holding fill data
  // --------------------------------------------------------------------------

  // A read holds fill data from its first beat on DAT in until its CompAck
  // is taken. A fill may park its replacement only while no other read holds
  // data, so that at most one fill is parked and the others are not held
  // behind a second pass of theirs.
  reg  [GRF_MSHR_ENTRIES-1:0] fill_open_q;
  reg  [GRF_MSHR_ENTRIES-1:0] fill_open_set;
  reg  [GRF_MSHR_ENTRIES-1:0] fill_open_clear;
  reg  [GRF_MSHR_ENTRIES-1:0] vic_self;
  wire                        compack_taken = mshr_compack_valid && coh_compack_ready;

  always @(*) begin
    fill_open_set   = {GRF_MSHR_ENTRIES{1'b0}};
    fill_open_clear = {GRF_MSHR_ENTRIES{1'b0}};
    vic_self        = {GRF_MSHR_ENTRIES{1'b0}};
    if (home_dat_valid && !home_dat_txn[GRF_TXN_W-1]) begin
      fill_open_set[home_dat_txn[GRF_MSHR_IDX_W-1:0]] = 1'b1;
    end
    if (compack_taken) begin
      fill_open_clear[mshr_compack_txn[GRF_MSHR_IDX_W-1:0]] = 1'b1;
    end
    vic_self[dp_vicq_mshr_m1] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open_q <= {GRF_MSHR_ENTRIES{1'b0}};
    end else begin
      fill_open_q <= (fill_open_q & ~fill_open_clear) | fill_open_set;
    end
  end

  wire vic_other_fill = |(fill_open_q & ~vic_self);

  // --------------------------------------------------------------------------
  // Snoop queue
  // --------------------------------------------------------------------------

  wire snp_queued;
  wire snp_admit;
  wire snp_taken = coh_snp_valid && dp_snp_ready;

  assign coh_snp_valid = snp_queued && snp_admit;

  grf_coh_snpq u_snpq (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (home_snp_valid),
      .push_id      (home_snp_id),
      .push_line    (home_snp_addr),
      .push_unique  (home_snp_opcode == GRF_SNP_UNIQUE),
      .resv_valid   (atom_resv_valid),
      .resv_line    (atom_resv_line),
      .resv_hold    (atom_resv_hold),
      .out_valid    (snp_queued),
      .out_id       (coh_snp_id),
      .out_line     (coh_snp_line),
      .out_unique   (coh_snp_unique),
      .out_ready    (dp_snp_ready && snp_admit),
      .credit_return(lsu_snp_credit)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_ev_snoop <= 1'b0;
    end else begin
      coh_ev_snoop <= home_snp_valid;
    end
  end

  // --------------------------------------------------------------------------
  // RSP out and DAT out
  // --------------------------------------------------------------------------

  localparam integer RESP_ENTRIES = 4;
  localparam integer DATA_ENTRIES = 2;
  localparam integer COUNT_W = 4;
  localparam integer NEED_W = 6;

  wire [NEED_W-1:0] rsp_keep;
  wire [GRF_CREDIT_W-1:0] rsp_count;
  wire lsu_rsp_send;
  wire [COUNT_W-1:0] plain_resp_count;
  wire [COUNT_W-1:0] plain_data_count;
  wire [COUNT_W-1:0] rel_resp_count;
  wire [COUNT_W-1:0] rel_data_count;

  wire res_taken = dp_snp_res_valid_m3 && coh_snp_res_ready;

  grf_coh_resv #(
      .RESP_ENTRIES(RESP_ENTRIES),
      .DATA_ENTRIES(DATA_ENTRIES),
      .COUNT_W     (COUNT_W),
      .NEED_W      (NEED_W)
  ) u_resv (
      .clk             (clk),
      .rst_n           (rst_n),
      .snp_queued      (snp_queued),
      .snp_taken       (snp_taken),
      .park_valid      (dp_park_valid_m1),
      .rel_taken       (dp_rel_ready),
      .plain_accepted  (res_taken && !dp_snp_res_rel_m3),
      .rel_accepted    (res_taken && dp_snp_res_rel_m3),
      .rsp_count       (rsp_count),
      .rsp_send        (lsu_rsp_send),
      .plain_resp_count(plain_resp_count),
      .plain_data_count(plain_data_count),
      .rel_resp_count  (rel_resp_count),
      .rel_data_count  (rel_data_count),
      .snp_admit       (snp_admit),
      .rsp_keep        (rsp_keep),
      .resv_ok         (coh_resv_ok)
  );

  grf_coh_rsp u_rsp (
      .clk             (clk),
      .rst_n           (rst_n),
      .snp_res_valid   (dp_snp_res_valid_m3),
      .snp_res_id      (dp_snp_res_id_m3),
      .snp_res_resp    (dp_snp_res_resp_m3),
      .snp_res_data    (dp_snp_res_data_m3),
      .snp_res_rel     (dp_snp_res_rel_m3),
      .snp_res_age     (dp_snp_res_age_m3),
      .snp_res_ready   (coh_snp_res_ready),
      .compack_valid   (mshr_compack_valid),
      .compack_txn     (mshr_compack_txn),
      .compack_ready   (coh_compack_ready),
      .wbdat_valid     (mshr_wbdat_valid),
      .wbdat_txn       (mshr_wbdat_txn),
      .wbdat_beat      (mshr_wbdat_beat),
      .wbdat_data      (mshr_wbdat_data),
      .wbdat_ready     (coh_wbdat_ready),
      .rsp_credit      (home_rsp_credit),
      .dat_credit      (home_dat_credit),
      .rsp_keep        (rsp_keep),
      .rsp_count       (rsp_count),
      .rsp_send        (lsu_rsp_send),
      .plain_resp_count(plain_resp_count),
      .plain_data_count(plain_data_count),
      .rel_resp_count  (rel_resp_count),
      .rel_data_count  (rel_data_count),
      .rsp_valid       (lsu_rsp_valid),
      .rsp_opcode      (lsu_rsp_opcode),
      .rsp_resp        (lsu_rsp_resp),
      .rsp_id          (lsu_rsp_id),
      .dat_valid       (lsu_dat_valid),
      .dat_kind        (lsu_dat_kind),
      .dat_id          (lsu_dat_id),
      .dat_beat        (lsu_dat_beat),
      .dat_data        (lsu_dat_data),
      .park_lat_valid  (coh_park_lat_valid),
      .park_lat        (coh_park_lat)
  );

  // --------------------------------------------------------------------------
  // Victim choice
  // --------------------------------------------------------------------------

  grf_coh_vic u_vic (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dp_vicq_valid_m1     (dp_vicq_valid_m1),
      .dp_vicq_set_m1       (dp_vicq_set_m1),
      .dp_vicq_mshr_m1      (dp_vicq_mshr_m1),
      .dp_vicq_valid_ways_m1(dp_vicq_valid_ways_m1),
      .dp_vicq_plru_m1      (dp_vicq_plru_m1),
      .dp_vicq_prefetch_m1  (dp_vicq_prefetch_m1),
      .dp_vicq_reserved_m1  (dp_vicq_reserved_m1),
      .coh_pin_q_set        (coh_pin_q_set),
      .coh_mshr_q_idx       (coh_mshr_q_idx),
      .rrb_pin_mask         (rrb_pin_mask),
      .rrb_pin_ptr          (rrb_pin_ptr),
      .rrb_pin_idx          (rrb_pin_idx),
      .rrb_pin_slot_busy    (rrb_pin_slot_busy),
      .mshr_q_kept          (mshr_q_kept),
      .mshr_q_has_store     (mshr_q_has_store),
      .mshr_q_store_ssn     (mshr_q_store_ssn),
      .mshr_q_park_spent    (mshr_q_park_spent),
      .other_fill           (vic_other_fill),
      .coh_vic_valid_m2     (coh_vic_valid_m2),
      .coh_vic_way_m2       (coh_vic_way_m2),
      .coh_vic_park_m2      (coh_vic_park_m2),
      .coh_vic_drop_m2      (coh_vic_drop_m2),
      .coh_repl_park_valid  (coh_repl_park_valid),
      .coh_repl_park_idx    (coh_repl_park_idx),
      .coh_repl_park_mshr   (coh_repl_park_mshr),
      .coh_repl_park_ptr    (coh_repl_park_ptr)
  );

endmodule
