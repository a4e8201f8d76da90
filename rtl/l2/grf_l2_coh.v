// ============================================================================
// grf_l2_coh.v : home-facing agent of the L2
// ============================================================================

module grf_l2_coh (
    clk,
    rst_n,
    l2_req_valid,
    l2_req_opcode,
    l2_req_txn,
    l2_req_addr,
    home_req_credit,
    l2_rsp_valid,
    l2_rsp_opcode,
    l2_rsp_resp,
    l2_rsp_id,
    home_rsp_credit,
    l2_dat_valid,
    l2_dat_kind,
    l2_dat_id,
    l2_dat_beat,
    l2_dat_data,
    home_dat_credit,
    home_snp_valid,
    home_snp_opcode,
    home_snp_id,
    home_snp_addr,
    l2_snp_credit,
    home_rspin_valid,
    home_rspin_opcode,
    home_rspin_txn,
    l2_rspin_credit,
    home_dat_valid,
    home_dat_txn,
    home_dat_beat,
    home_dat_grant,
    home_dat_error,
    home_dat_data,
    l2_datin_credit,
    l2_resv_ok,
    lsu_ent_free_valid,
    lsu_ent_free_idx,
    l2c_snp_valid,
    l2c_snp_slot,
    l2c_snp_entry,
    l2c_snp_line,
    l2c_snp_unique,
    l2c_snp_done,
    l2c_snp_marked,
    l2c_snp_lsu_resp,
    l2c_snp_ans_valid,
    l2c_snp_ans_idx,
    l2c_snp_released,
    l2c_t2_busy,
    l2c_park_used,
    l2c_ans_room,
    l2c_ansbuf_idx,
    l2c_ans_release,
    l2c_ans_release_idx,
    l2c_req_ready,
    l2c_wbdat_ready,
    l2c_compack_ready,
    l2c_compack_owed,
    l2c_fill_valid,
    l2c_fill_txn,
    l2c_fill_beat,
    l2c_fill_grant,
    l2c_fill_error,
    l2c_fill_data,
    l2c_wback_valid,
    l2c_wback_txn,
    l2c_ev_snoop,
    l2p_snp_ready,
    l2p_t1_valid,
    l2p_t1_line,
    l2p_t2_snp_valid,
    l2p_t2_snp_slot,
    l2p_t2_snp_done,
    l2p_t2_snp_marked,
    l2p_t2_snp_out,
    l2p_t2_snp_entry,
    l2p_t2_snp_dirty,
    l2p_t2_snp_resp,
    l2p_t2_snp_adsrc,
    l2p_t2_snp_adidx,
    l2p_t2_ans_claim,
    l2d_d2_valid,
    l2d_d2_dest,
    l2d_d2_tag,
    l2d_d2_data,
    l2u_ans_valid,
    l2u_ans_kind,
    l2u_ans_idx,
    l2u_ans_resp,
    l2u_ansdat_valid,
    l2u_ansdat_kind,
    l2u_ansdat_idx,
    l2u_ansdat_line,
    l2u_fwd_valid,
    l2u_fwd_entry,
    l2u_fwd_resp,
    l2u_ansbuf_data,
    l2m_req_valid,
    l2m_req_opcode,
    l2m_req_txn,
    l2m_req_line,
    l2m_wbdat_valid,
    l2m_wbdat_txn,
    l2m_wbdat_beat,
    l2m_wbdat_data,
    l2m_compack_valid,
    l2m_compack_txn,
    l2m_fill_beat_ready
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer KIND_W = GRF_L2_UP_SNP_KIND_W;
  localparam integer SIDX_W = GRF_L2_UP_SNP_IDX_W;
  localparam integer SLOT_W = GRF_L2_SNPQ_IDX_W;
  localparam integer ENTRY_W = GRF_L2_MIRROR_IDX_W;
  localparam integer UANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer CANS_W = GRF_L2_COH_ANS_LINE_W;
  localparam integer SRC_IDX_W = (UANS_W > CANS_W) ? UANS_W : CANS_W;
  localparam integer PARKED_W = ENTRY_W + 1;
  localparam integer FILLQ = GRF_L2_DATIN_CREDITS;
  localparam integer FILLQ_PTR_W = (FILLQ > 4) ? 3 : (FILLQ > 2) ? 2 : 1;
  localparam integer FILLQ_CNT_W = FILLQ_PTR_W + 1;
  localparam integer FILLQ_LAST_INT = FILLQ - 1;
  localparam integer FILL_W = GRF_TXN_W + 1 + GRF_GRANT_W + 1 + GRF_BEAT_W;

  localparam [FILLQ_PTR_W-1:0] FILLQ_LAST = FILLQ_LAST_INT[FILLQ_PTR_W-1:0];
  localparam [GRF_CREDIT_W-1:0] REQ_CREDITS = GRF_L2_REQ_CREDITS[GRF_CREDIT_W-1:0];

  input clk;
  input rst_n;

  // home side
  output reg l2_req_valid;
  output reg [GRF_REQ_OPCODE_W-1:0] l2_req_opcode;
  output reg [GRF_TXN_W-1:0] l2_req_txn;
  output reg [GRF_LINE_ADDR_W-1:0] l2_req_addr;
  input home_req_credit;
  output l2_rsp_valid;
  output l2_rsp_opcode;
  output [GRF_SNPRESP_W-1:0] l2_rsp_resp;
  output [GRF_SNP_ID_W-1:0] l2_rsp_id;
  input home_rsp_credit;
  output l2_dat_valid;
  output l2_dat_kind;
  output [GRF_SNP_ID_W-1:0] l2_dat_id;
  output l2_dat_beat;
  output [GRF_BEAT_W-1:0] l2_dat_data;
  input home_dat_credit;
  input home_snp_valid;
  input home_snp_opcode;
  input [GRF_SNP_ID_W-1:0] home_snp_id;
  input [GRF_LINE_ADDR_W-1:0] home_snp_addr;
  output l2_snp_credit;
  input home_rspin_valid;
  input home_rspin_opcode;
  input [GRF_TXN_W-1:0] home_rspin_txn;
  output reg l2_rspin_credit;
  input home_dat_valid;
  input [GRF_TXN_W-1:0] home_dat_txn;
  input home_dat_beat;
  input [GRF_GRANT_W-1:0] home_dat_grant;
  input home_dat_error;
  input [GRF_BEAT_W-1:0] home_dat_data;
  output reg l2_datin_credit;
  output l2_resv_ok;

  // LSU side
  input lsu_ent_free_valid;
  input [ENTRY_W-1:0] lsu_ent_free_idx;

  // to the other units
  output reg l2c_snp_valid;
  output reg [SLOT_W-1:0] l2c_snp_slot;
  output reg [ENTRY_W-1:0] l2c_snp_entry;
  output reg [GRF_LINE_ADDR_W-1:0] l2c_snp_line;
  output reg l2c_snp_unique;
  output reg l2c_snp_done;
  output reg l2c_snp_marked;
  output reg [GRF_SNPRESP_W-1:0] l2c_snp_lsu_resp;
  output reg l2c_snp_ans_valid;
  output reg [UANS_W-1:0] l2c_snp_ans_idx;
  output reg l2c_snp_released;
  output l2c_t2_busy;
  output [GRF_L2_MIRROR-1:0] l2c_park_used;
  output l2c_ans_room;
  output [UANS_W-1:0] l2c_ansbuf_idx;
  output l2c_ans_release;
  output [UANS_W-1:0] l2c_ans_release_idx;
  output reg l2c_req_ready;
  output l2c_wbdat_ready;
  output l2c_compack_ready;
  output [GRF_L2_MSHR_ENTRIES-1:0] l2c_compack_owed;
  output l2c_fill_valid;
  output [GRF_TXN_W-1:0] l2c_fill_txn;
  output l2c_fill_beat;
  output [GRF_GRANT_W-1:0] l2c_fill_grant;
  output l2c_fill_error;
  output [GRF_BEAT_W-1:0] l2c_fill_data;
  output reg l2c_wback_valid;
  output reg [GRF_TXN_W-1:0] l2c_wback_txn;
  output reg l2c_ev_snoop;

  // from the other units
  input l2p_snp_ready;
  input l2p_t1_valid;
  input [GRF_LINE_ADDR_W-1:0] l2p_t1_line;
  input l2p_t2_snp_valid;
  input [SLOT_W-1:0] l2p_t2_snp_slot;
  input l2p_t2_snp_done;
  input l2p_t2_snp_marked;
  input [GRF_L2_SNPOUT_W-1:0] l2p_t2_snp_out;
  input [ENTRY_W-1:0] l2p_t2_snp_entry;
  input l2p_t2_snp_dirty;
  input [GRF_SNPRESP_W-1:0] l2p_t2_snp_resp;
  input [GRF_L2_ADSRC_W-1:0] l2p_t2_snp_adsrc;
  input [GRF_L2_TAG_IDX_W-1:0] l2p_t2_snp_adidx;
  input l2p_t2_ans_claim;
  input l2d_d2_valid;
  input [GRF_L2_DEST_W-1:0] l2d_d2_dest;
  input [GRF_L2_TAG_IDX_W-1:0] l2d_d2_tag;
  input [GRF_LINE_W-1:0] l2d_d2_data;
  input l2u_ans_valid;
  input [KIND_W-1:0] l2u_ans_kind;
  input [SIDX_W-1:0] l2u_ans_idx;
  input [GRF_SNPRESP_W-1:0] l2u_ans_resp;
  input l2u_ansdat_valid;
  input [KIND_W-1:0] l2u_ansdat_kind;
  input [SIDX_W-1:0] l2u_ansdat_idx;
  input [UANS_W-1:0] l2u_ansdat_line;
  input l2u_fwd_valid;
  input [ENTRY_W-1:0] l2u_fwd_entry;
  input [GRF_SNPRESP_W-1:0] l2u_fwd_resp;
  input [GRF_LINE_W-1:0] l2u_ansbuf_data;
  input l2m_req_valid;
  input [GRF_REQ_OPCODE_W-1:0] l2m_req_opcode;
  input [GRF_TXN_W-1:0] l2m_req_txn;
  input [GRF_LINE_ADDR_W-1:0] l2m_req_line;
  input l2m_wbdat_valid;
  input [GRF_TXN_W-1:0] l2m_wbdat_txn;
  input l2m_wbdat_beat;
  input [GRF_BEAT_W-1:0] l2m_wbdat_data;
  input l2m_compack_valid;
  input [GRF_TXN_W-1:0] l2m_compack_txn;
  input l2m_fill_beat_ready;

  // --------------------------------------------------------------------------
  // REQ
  // --------------------------------------------------------------------------

  reg [GRF_CREDIT_W-1:0] req_credit_q;

  wire req_send = l2m_req_valid && l2c_req_ready;
  wire [GRF_CREDIT_W-1:0] req_credit_next = req_credit_q - {{(GRF_CREDIT_W - 1) {1'b0}}, req_send} +
      {{(GRF_CREDIT_W - 1) {1'b0}}, home_req_credit};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credit_q  <= REQ_CREDITS;
      l2c_req_ready <= 1'b0;
      l2_req_valid  <= 1'b0;
      l2_req_opcode <= GRF_REQ_RD_SHARED;
      l2_req_txn    <= {GRF_TXN_W{1'b0}};
      l2_req_addr   <= {GRF_LINE_ADDR_W{1'b0}};
    end else begin
      req_credit_q  <= req_credit_next;
      l2c_req_ready <= (req_credit_next != {GRF_CREDIT_W{1'b0}});
      l2_req_valid  <= req_send;
      if (req_send) begin
        l2_req_opcode <= l2m_req_opcode;
        l2_req_txn    <= l2m_req_txn;
        l2_req_addr   <= l2m_req_line;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RSP in
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2c_wback_valid <= 1'b0;
      l2c_wback_txn   <= {GRF_TXN_W{1'b0}};
      l2_rspin_credit <= 1'b0;
      l2c_ev_snoop    <= 1'b0;
    end else begin
      l2c_wback_valid <= home_rspin_valid && (home_rspin_opcode == GRF_RSPIN_WBACK);
      l2_rspin_credit <= home_rspin_valid;
      l2c_ev_snoop    <= home_snp_valid;
      if (home_rspin_valid) begin
        l2c_wback_txn <= home_rspin_txn;
      end
    end
  end

  // --------------------------------------------------------------------------
  // DAT in
  // --------------------------------------------------------------------------

  reg  [     FILL_W-1:0] fill_q                                           [0:FILLQ-1];
  reg  [FILLQ_PTR_W-1:0] fill_head_q;
  reg  [FILLQ_PTR_W-1:0] fill_tail_q;
  reg  [FILLQ_CNT_W-1:0] fill_count_q;

  wire                   fill_pop = l2c_fill_valid && l2m_fill_beat_ready;

  assign l2c_fill_valid = (fill_count_q != {FILLQ_CNT_W{1'b0}});
  assign {l2c_fill_txn, l2c_fill_beat, l2c_fill_grant, l2c_fill_error, l2c_fill_data} =
      fill_q[fill_head_q];

  function [FILLQ_PTR_W-1:0] fill_next;
    input [FILLQ_PTR_W-1:0] pointer;
    begin
      fill_next = (pointer == FILLQ_LAST) ? {FILLQ_PTR_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_head_q     <= {FILLQ_PTR_W{1'b0}};
      fill_tail_q     <= {FILLQ_PTR_W{1'b0}};
      fill_count_q    <= {FILLQ_CNT_W{1'b0}};
      l2_datin_credit <= 1'b0;
    end else begin
      l2_datin_credit <= fill_pop;
      fill_count_q <= fill_count_q + {{FILLQ_PTR_W{1'b0}}, home_dat_valid} -
          {{FILLQ_PTR_W{1'b0}}, fill_pop};
      if (home_dat_valid) begin
        fill_tail_q <= fill_next(fill_tail_q);
      end
      if (fill_pop) begin
        fill_head_q <= fill_next(fill_head_q);
      end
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
  // Parts
  // --------------------------------------------------------------------------

  wire slot_pass_found;
  wire [SLOT_W-1:0] slot_pass_slot;
  wire slot_pass_done;
  wire [GRF_LINE_ADDR_W-1:0] slot_pass_line;
  wire slot_pass_unique;
  wire [GRF_SNPRESP_W-1:0] slot_pass_lsu_resp;
  wire slot_pass_ans_valid;
  wire [UANS_W-1:0] slot_pass_ans_idx;
  wire park_pass_found;
  wire [ENTRY_W-1:0] park_pass_entry;
  wire [GRF_LINE_ADDR_W-1:0] park_pass_line;
  wire park_pass_unique;
  wire [GRF_SNPRESP_W-1:0] park_pass_lsu_resp;
  wire park_pass_ans_valid;
  wire [UANS_W-1:0] park_pass_ans_idx;
  wire park_pass_released;

  wire [GRF_SNP_ID_W-1:0] t2_slot_id;
  wire [GRF_LINE_ADDR_W-1:0] t2_slot_line;
  wire t2_slot_unique;
  wire [CANS_W-1:0] claim_idx;
  wire [GRF_L2_COH_ANS_LINES-1:0] ans_full;

  wire slot_rsp_found;
  wire [GRF_SNPRESP_W-1:0] slot_rsp_resp;
  wire [GRF_SNP_ID_W-1:0] slot_rsp_id;
  wire slot_rsp_sent;
  wire park_rsp_found;
  wire park_rsp_released;
  wire [GRF_SNPRESP_W-1:0] park_rsp_resp;
  wire [GRF_SNP_ID_W-1:0] park_rsp_id;
  wire park_rsp_sent;
  wire fwd_go;
  wire [GRF_SNPRESP_W-1:0] fwd_resp;
  wire [GRF_SNP_ID_W-1:0] fwd_id;
  wire fwd_sent;
  wire [PARKED_W-1:0] parked;

  wire slot_dat_found;
  wire [SLOT_W-1:0] slot_dat_slot;
  wire [GRF_L2_ADSRC_W-1:0] slot_dat_src;
  wire [SRC_IDX_W-1:0] slot_dat_idx;
  wire [GRF_SNP_ID_W-1:0] slot_dat_id;
  wire slot_dat_take;
  wire slot_dat_done;
  wire [SLOT_W-1:0] slot_dat_done_slot;
  wire park_dat_found;
  wire [ENTRY_W-1:0] park_dat_entry;
  wire [GRF_L2_ADSRC_W-1:0] park_dat_src;
  wire [SRC_IDX_W-1:0] park_dat_idx;
  wire [GRF_SNP_ID_W-1:0] park_dat_id;
  wire park_dat_take;
  wire park_dat_done;
  wire [ENTRY_W-1:0] park_dat_done_entry;
  wire [ENTRY_W-1:0] park_read_entry;
  wire park_read_beat;
  wire [GRF_BEAT_W-1:0] park_read_data;
  wire slot_busy_t2;
  wire park_busy_t2;
  wire [SLOT_W:0] first_count;
  wire first_admit;

  // --------------------------------------------------------------------------
  // Snoop pass offer
  // --------------------------------------------------------------------------

  // Completion passes of plain snoops first, then those of parked snoops,
  // then first passes. The offer holds until the pipe takes it.
  wire offer_free = !l2c_snp_valid || l2p_snp_ready;
  wire slot_first_only = slot_pass_found && !slot_pass_done;
  wire slot_offer = slot_pass_found && (slot_pass_done || first_admit);
  wire load_slot = offer_free && slot_offer && (slot_pass_done || !park_pass_found);
  wire load_park = offer_free && park_pass_found && !(slot_pass_found && slot_pass_done);
  wire first_load = load_slot && !slot_pass_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2c_snp_valid     <= 1'b0;
      l2c_snp_slot      <= {SLOT_W{1'b0}};
      l2c_snp_entry     <= {ENTRY_W{1'b0}};
      l2c_snp_line      <= {GRF_LINE_ADDR_W{1'b0}};
      l2c_snp_unique    <= 1'b0;
      l2c_snp_done      <= 1'b0;
      l2c_snp_marked    <= 1'b0;
      l2c_snp_lsu_resp  <= GRF_SNPRESP_I;
      l2c_snp_ans_valid <= 1'b0;
      l2c_snp_ans_idx   <= {UANS_W{1'b0}};
      l2c_snp_released  <= 1'b0;
    end else if (offer_free) begin
      l2c_snp_valid <= load_slot || load_park;
      if (load_park) begin
        l2c_snp_slot      <= {SLOT_W{1'b0}};
        l2c_snp_entry     <= park_pass_entry;
        l2c_snp_line      <= park_pass_line;
        l2c_snp_unique    <= park_pass_unique;
        l2c_snp_done      <= 1'b1;
        l2c_snp_marked    <= 1'b1;
        l2c_snp_lsu_resp  <= park_pass_lsu_resp;
        l2c_snp_ans_valid <= park_pass_ans_valid;
        l2c_snp_ans_idx   <= park_pass_ans_idx;
        l2c_snp_released  <= park_pass_released;
      end else if (load_slot) begin
        l2c_snp_slot      <= slot_pass_slot;
        l2c_snp_entry     <= {ENTRY_W{1'b0}};
        l2c_snp_line      <= slot_pass_line;
        l2c_snp_unique    <= slot_pass_unique;
        l2c_snp_done      <= slot_pass_done;
        l2c_snp_marked    <= 1'b0;
        l2c_snp_lsu_resp  <= slot_first_only ? GRF_SNPRESP_I : slot_pass_lsu_resp;
        l2c_snp_ans_valid <= slot_pass_done && slot_pass_ans_valid;
        l2c_snp_ans_idx   <= slot_pass_ans_idx;
        l2c_snp_released  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pass results and data routing
  // --------------------------------------------------------------------------

  wire t2_slot_pass = l2p_t2_snp_valid && !l2p_t2_snp_marked;
  wire t2_park_pass = l2p_t2_snp_valid && l2p_t2_snp_marked;
  wire t2_parks = t2_slot_pass && !l2p_t2_snp_done && (l2p_t2_snp_out == GRF_L2_SNPOUT_PARK);
  wire home_ans = l2u_ans_valid && (l2u_ans_kind == GRF_L2_USNP_HOME);
  wire home_ansdat = l2u_ansdat_valid && (l2u_ansdat_kind == GRF_L2_USNP_HOME);
  wire marked_ansdat = l2u_ansdat_valid && (l2u_ansdat_kind == GRF_L2_USNP_MARKED);

  assign l2c_t2_busy = slot_busy_t2 || park_busy_t2;

  grf_l2_coh_slot u_slot (
      .clk            (clk),
      .rst_n          (rst_n),
      .home_snp_valid (home_snp_valid),
      .home_snp_opcode(home_snp_opcode),
      .home_snp_id    (home_snp_id),
      .home_snp_addr  (home_snp_addr),
      .l2_snp_credit  (l2_snp_credit),
      .ans_valid      (home_ans),
      .ans_slot       (l2u_ans_idx[SLOT_W-1:0]),
      .ans_resp       (l2u_ans_resp),
      .ansdat_valid   (home_ansdat),
      .ansdat_slot    (l2u_ansdat_idx[SLOT_W-1:0]),
      .ansdat_line    (l2u_ansdat_line),
      .pass_found     (slot_pass_found),
      .pass_slot      (slot_pass_slot),
      .pass_done      (slot_pass_done),
      .pass_line      (slot_pass_line),
      .pass_unique    (slot_pass_unique),
      .pass_lsu_resp  (slot_pass_lsu_resp),
      .pass_ans_valid (slot_pass_ans_valid),
      .pass_ans_idx   (slot_pass_ans_idx),
      .pass_take      (load_slot),
      .t2_valid       (t2_slot_pass),
      .t2_slot        (l2p_t2_snp_slot),
      .t2_done        (l2p_t2_snp_done),
      .t2_out         (l2p_t2_snp_out),
      .t2_resp        (l2p_t2_snp_resp),
      .t2_adsrc       (l2p_t2_snp_adsrc),
      .t2_claim_idx   (claim_idx),
      .t2_id          (t2_slot_id),
      .t2_line        (t2_slot_line),
      .t2_unique      (t2_slot_unique),
      .rsp_found      (slot_rsp_found),
      .rsp_resp       (slot_rsp_resp),
      .rsp_id         (slot_rsp_id),
      .rsp_sent       (slot_rsp_sent),
      .dat_found      (slot_dat_found),
      .dat_slot       (slot_dat_slot),
      .dat_src        (slot_dat_src),
      .dat_idx        (slot_dat_idx),
      .dat_id         (slot_dat_id),
      .dat_take       (slot_dat_take),
      .dat_done       (slot_dat_done),
      .dat_done_slot  (slot_dat_done_slot),
      .ans_full       (ans_full),
      .l2p_t1_valid   (l2p_t1_valid),
      .l2p_t1_line    (l2p_t1_line),
      .busy_t2        (slot_busy_t2),
      .first_count    (first_count)
  );

  grf_l2_coh_park u_park (
      .clk           (clk),
      .rst_n         (rst_n),
      .park_valid    (t2_parks),
      .park_entry    (l2p_t2_snp_entry),
      .park_id       (t2_slot_id),
      .park_line     (t2_slot_line),
      .park_unique   (t2_slot_unique),
      .park_dirty    (l2p_t2_snp_dirty),
      .free_valid    (lsu_ent_free_valid),
      .free_entry    (lsu_ent_free_idx),
      .line_valid_d2 (l2d_d2_valid && (l2d_d2_dest == GRF_L2_DEST_PARK)),
      .line_entry_d2 (l2d_d2_tag[ENTRY_W-1:0]),
      .line_data_d2  (l2d_d2_data),
      .l2u_fwd_valid (l2u_fwd_valid),
      .l2u_fwd_entry (l2u_fwd_entry),
      .l2u_fwd_resp  (l2u_fwd_resp),
      .fwd_go        (fwd_go),
      .fwd_resp      (fwd_resp),
      .fwd_id        (fwd_id),
      .fwd_sent      (fwd_sent),
      .ansdat_valid  (marked_ansdat),
      .ansdat_entry  (l2u_ansdat_idx[ENTRY_W-1:0]),
      .ansdat_line   (l2u_ansdat_line),
      .pass_found    (park_pass_found),
      .pass_entry    (park_pass_entry),
      .pass_line     (park_pass_line),
      .pass_unique   (park_pass_unique),
      .pass_lsu_resp (park_pass_lsu_resp),
      .pass_ans_valid(park_pass_ans_valid),
      .pass_ans_idx  (park_pass_ans_idx),
      .pass_released (park_pass_released),
      .pass_take     (load_park),
      .t2_valid      (t2_park_pass),
      .t2_entry      (l2p_t2_snp_entry),
      .t2_out        (l2p_t2_snp_out),
      .t2_resp       (l2p_t2_snp_resp),
      .t2_adsrc      (l2p_t2_snp_adsrc),
      .t2_claim_idx  (claim_idx),
      .rsp_found     (park_rsp_found),
      .rsp_released  (park_rsp_released),
      .rsp_resp      (park_rsp_resp),
      .rsp_id        (park_rsp_id),
      .rsp_sent      (park_rsp_sent),
      .dat_found     (park_dat_found),
      .dat_entry     (park_dat_entry),
      .dat_src       (park_dat_src),
      .dat_idx       (park_dat_idx),
      .dat_id        (park_dat_id),
      .dat_take      (park_dat_take),
      .dat_done      (park_dat_done),
      .dat_done_entry(park_dat_done_entry),
      .read_entry    (park_read_entry),
      .read_beat     (park_read_beat),
      .read_data     (park_read_data),
      .ans_full      (ans_full),
      .parked        (parked),
      .park_used     (l2c_park_used),
      .l2p_t1_valid  (l2p_t1_valid),
      .l2p_t1_line   (l2p_t1_line),
      .busy_t2       (park_busy_t2)
  );

  grf_l2_coh_rsp u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .fwd_arrival      (l2u_fwd_valid),
      .fwd_go           (fwd_go),
      .fwd_resp         (fwd_resp),
      .fwd_id           (fwd_id),
      .fwd_sent         (fwd_sent),
      .park_found       (park_rsp_found),
      .park_released    (park_rsp_released),
      .park_resp        (park_rsp_resp),
      .park_id          (park_rsp_id),
      .park_sent        (park_rsp_sent),
      .slot_found       (slot_rsp_found),
      .slot_resp        (slot_rsp_resp),
      .slot_id          (slot_rsp_id),
      .slot_sent        (slot_rsp_sent),
      .l2m_compack_valid(l2m_compack_valid),
      .l2m_compack_txn  (l2m_compack_txn),
      .l2c_compack_ready(l2c_compack_ready),
      .l2c_compack_owed (l2c_compack_owed),
      .parked           (parked),
      .park_new         (t2_parks),
      .first_count      (first_count),
      .first_load       (first_load),
      .first_admit      (first_admit),
      .home_rsp_credit  (home_rsp_credit),
      .l2_rsp_valid     (l2_rsp_valid),
      .l2_rsp_opcode    (l2_rsp_opcode),
      .l2_rsp_resp      (l2_rsp_resp),
      .l2_rsp_id        (l2_rsp_id),
      .l2_resv_ok       (l2_resv_ok)
  );

  grf_l2_coh_dat u_dat (
      .clk                (clk),
      .rst_n              (rst_n),
      .l2p_t2_ans_claim   (l2p_t2_ans_claim),
      .claim_idx          (claim_idx),
      .l2c_ans_room       (l2c_ans_room),
      .line_valid_d2      (l2d_d2_valid && (l2d_d2_dest == GRF_L2_DEST_ANS)),
      .line_data_d2       (l2d_d2_data),
      .ans_full           (ans_full),
      .park_found         (park_dat_found),
      .park_entry         (park_dat_entry),
      .park_src           (park_dat_src),
      .park_idx           (park_dat_idx),
      .park_id            (park_dat_id),
      .park_take          (park_dat_take),
      .park_done          (park_dat_done),
      .park_done_entry    (park_dat_done_entry),
      .slot_found         (slot_dat_found),
      .slot_slot          (slot_dat_slot),
      .slot_src           (slot_dat_src),
      .slot_idx           (slot_dat_idx),
      .slot_id            (slot_dat_id),
      .slot_take          (slot_dat_take),
      .slot_done          (slot_dat_done),
      .slot_done_slot     (slot_dat_done_slot),
      .park_read_entry    (park_read_entry),
      .park_read_beat     (park_read_beat),
      .park_read_data     (park_read_data),
      .l2c_ansbuf_idx     (l2c_ansbuf_idx),
      .l2u_ansbuf_data    (l2u_ansbuf_data),
      .l2c_ans_release    (l2c_ans_release),
      .l2c_ans_release_idx(l2c_ans_release_idx),
      .l2m_wbdat_valid    (l2m_wbdat_valid),
      .l2m_wbdat_txn      (l2m_wbdat_txn),
      .l2m_wbdat_beat     (l2m_wbdat_beat),
      .l2m_wbdat_data     (l2m_wbdat_data),
      .l2c_wbdat_ready    (l2c_wbdat_ready),
      .home_dat_credit    (home_dat_credit),
      .l2_dat_valid       (l2_dat_valid),
      .l2_dat_kind        (l2_dat_kind),
      .l2_dat_id          (l2_dat_id),
      .l2_dat_beat        (l2_dat_beat),
      .l2_dat_data        (l2_dat_data)
  );

endmodule
