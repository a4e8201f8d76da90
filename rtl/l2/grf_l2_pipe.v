// ============================================================================
// grf_l2_pipe.v : L2 tag pipeline, state record and decisions
// ============================================================================

module grf_l2_pipe (
    clk,
    rst_n,
    l2u_rd_valid,
    l2u_rd_txn,
    l2u_rd_line,
    l2u_rd_unique,
    l2u_wb_valid,
    l2u_wb_txn,
    l2u_wb_line,
    l2u_t2_unacked,
    l2u_t2_wbpend,
    l2u_rsp_room,
    l2u_snpq_room,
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
    l2m_fill_valid,
    l2m_fill_idx,
    l2m_fill_line,
    l2m_fill_way,
    l2m_fill_grant,
    l2m_vic_valid,
    l2m_vic_idx,
    l2m_vic_line,
    l2m_vic_way,
    l2m_vic_evict,
    l2m_vic_ans_valid,
    l2m_vic_ans_idx,
    l2m_t2_victim,
    l2m_t2_recall_out,
    l2m_t2_reserved,
    l2m_t2_wbq_hit,
    l2m_t2_wbq_queued,
    l2m_wbb_room,
    l2k_ent_valid,
    l2k_ent_idx,
    l2k_ent_line,
    l2k_ent_store,
    l2k_t2_match,
    l2k_t2_match_idx,
    l2k_t2_match_store,
    l2k_t2_pin_mask,
    l2k_t2_pins_full,
    l2r_en_grant,
    l2p_fill_ready,
    l2p_wb_ready,
    l2p_rd_ready,
    l2p_ent_ready,
    l2p_snp_ready,
    l2p_vic_ready,
    l2p_t1_valid,
    l2p_t1_line,
    l2p_t1_set,
    l2p_t1_group_use,
    l2p_t1_ans_idx,
    l2p_t2_valid,
    l2p_t2_line,
    l2p_t2_set,
    l2p_t2_acc,
    l2p_t2_acc_set,
    l2p_t2_acc_way,
    l2p_t2_wr,
    l2p_t2_wsrc,
    l2p_t2_out,
    l2p_t2_out_src,
    l2p_t2_out_dest,
    l2p_t2_out_tag,
    l2p_t2_rsp_valid,
    l2p_t2_rsp_txn,
    l2p_t2_rsp_grant,
    l2p_t2_rd_done,
    l2p_t2_rd_held,
    l2p_t2_rd_txn,
    l2p_t2_wb_done,
    l2p_t2_wb_txn,
    l2p_t2_usnp_valid,
    l2p_t2_usnp_unique,
    l2p_t2_usnp_line,
    l2p_t2_usnp_kind,
    l2p_t2_usnp_idx,
    l2p_t2_ans_release,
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
    l2p_t2_miss_valid,
    l2p_t2_miss_idx,
    l2p_t2_miss_line,
    l2p_t2_miss_unique,
    l2p_t2_miss_way,
    l2p_t2_miss_vic,
    l2p_t2_miss_vic_line,
    l2p_t2_vic_valid,
    l2p_t2_vic_idx,
    l2p_t2_vic_out,
    l2p_t2_wbb_claim,
    l2p_t2_wbb_dirty,
    l2p_t2_wbq_cancel,
    l2p_t2_fill_done,
    l2p_t2_fill_idx,
    l2p_t2_grant_valid,
    l2p_t2_grant,
    l2p_t2_grant_idx,
    l2p_t2_grant_way,
    l2p_t2_grant_store,
    l2p_t2_refuse_cause,
    l2p_t2_park_valid,
    l2p_t2_park_idx,
    l2p_t2_parkdone_valid,
    l2p_t2_parkdone_idx,
    l2p_ev_hit,
    l2p_ev_snp_filter,
    l2p_ev_snp_to_lsu,
    l2p_ev_parked,
    l2p_ev_recall,
    l2p_ev_wb_in,
    l2p_ev_ent_grant,
    l2p_ev_ent_refuse,
    l2p_proto_valid,
    l2p_proto_line
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SET_W = GRF_L2_SET_W;
  localparam integer WAYS = GRF_L2_WAYS;
  localparam integer WAY_W = GRF_L2_WAY_W;
  localparam integer TAG_W = GRF_L2_TAG_W;
  // Small proof sets leave tags wider than the 32-bit slot of the macro row
  localparam integer SLOT_W = (GRF_L2_TAG_W > GRF_L2_TAG_SLOT_W) ? GRF_L2_TAG_W : GRF_L2_TAG_SLOT_W;
  localparam integer TAG_LINE_W = GRF_L2_WAYS * SLOT_W;
  localparam integer TAG_BANK_W = GRF_L2_TAG_BANK_W;
  localparam integer REC_W = GRF_L2_REC_W;
  localparam integer GROUPS = GRF_L2_DATA_GROUPS;
  localparam integer GROUP_W = GRF_L2_DATA_GROUP_W;
  localparam integer CLASSES = GRF_L2_CLASSES;
  localparam integer OP_W = GRF_L2_OP_W;
  localparam integer ID_W = GRF_TXN_W;
  localparam integer IDX_W = GRF_L2_MIRROR_IDX_W;
  localparam integer ENTRIES = GRF_L2_MIRROR;
  localparam integer MISS_W = GRF_L2_MSHR_IDX_W;
  localparam integer SLOTS = GRF_L2_SNPQ_ENTRIES;
  localparam integer SLOT_IDX_W = GRF_L2_SNPQ_IDX_W;
  localparam integer ANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer TAG_IDX_W = GRF_L2_TAG_IDX_W;
  localparam integer USNP_IDX_W = GRF_L2_UP_SNP_IDX_W;
  localparam integer HIST_W = 5;
  localparam integer HIST_SNOOP = 0;
  localparam integer HIST_VICTIM = 1;
  localparam integer HIST_RECALL = 2;
  localparam integer HIST_WBQ = 3;
  localparam integer HIST_UNACKED = 4;

  input clk;
  input rst_n;

  // Up unit
  input l2u_rd_valid;
  input [ID_W-1:0] l2u_rd_txn;
  input [LINE_W-1:0] l2u_rd_line;
  input l2u_rd_unique;
  input l2u_wb_valid;
  input [ID_W-1:0] l2u_wb_txn;
  input [LINE_W-1:0] l2u_wb_line;
  input l2u_t2_unacked;
  input l2u_t2_wbpend;
  input l2u_rsp_room;
  input l2u_snpq_room;

  // Home-side agent
  input l2c_snp_valid;
  input [SLOT_IDX_W-1:0] l2c_snp_slot;
  input [IDX_W-1:0] l2c_snp_entry;
  input [LINE_W-1:0] l2c_snp_line;
  input l2c_snp_unique;
  input l2c_snp_done;
  input l2c_snp_marked;
  input [GRF_SNPRESP_W-1:0] l2c_snp_lsu_resp;
  input l2c_snp_ans_valid;
  input [ANS_W-1:0] l2c_snp_ans_idx;
  input l2c_snp_released;
  input l2c_t2_busy;
  input [ENTRIES-1:0] l2c_park_used;
  input l2c_ans_room;

  // Misses
  input l2m_fill_valid;
  input [MISS_W-1:0] l2m_fill_idx;
  input [LINE_W-1:0] l2m_fill_line;
  input [WAY_W-1:0] l2m_fill_way;
  input [GRF_GRANT_W-1:0] l2m_fill_grant;
  input l2m_vic_valid;
  input [MISS_W-1:0] l2m_vic_idx;
  input [LINE_W-1:0] l2m_vic_line;
  input [WAY_W-1:0] l2m_vic_way;
  input l2m_vic_evict;
  input l2m_vic_ans_valid;
  input [ANS_W-1:0] l2m_vic_ans_idx;
  input l2m_t2_victim;
  input l2m_t2_recall_out;
  input [WAYS-1:0] l2m_t2_reserved;
  input l2m_t2_wbq_hit;
  input l2m_t2_wbq_queued;
  input l2m_wbb_room;

  // Mirror
  input l2k_ent_valid;
  input [IDX_W-1:0] l2k_ent_idx;
  input [LINE_W-1:0] l2k_ent_line;
  input l2k_ent_store;
  input l2k_t2_match;
  input [IDX_W-1:0] l2k_t2_match_idx;
  input l2k_t2_match_store;
  input [WAYS-1:0] l2k_t2_pin_mask;
  input l2k_t2_pins_full;

  // Registers
  input l2r_en_grant;

  // t0 grants
  output l2p_fill_ready;
  output l2p_wb_ready;
  output l2p_rd_ready;
  output l2p_ent_ready;
  output l2p_snp_ready;
  output l2p_vic_ready;

  // t1 busy checks
  output l2p_t1_valid;
  output [LINE_W-1:0] l2p_t1_line;
  output [SET_W-1:0] l2p_t1_set;
  output [GROUPS-1:0] l2p_t1_group_use;
  output [ANS_W-1:0] l2p_t1_ans_idx;

  // t2 operation and data array
  output l2p_t2_valid;
  output [LINE_W-1:0] l2p_t2_line;
  output [SET_W-1:0] l2p_t2_set;
  output l2p_t2_acc;
  output [SET_W-1:0] l2p_t2_acc_set;
  output [WAY_W-1:0] l2p_t2_acc_way;
  output l2p_t2_wr;
  output [GRF_L2_WSRC_W-1:0] l2p_t2_wsrc;
  output l2p_t2_out;
  output l2p_t2_out_src;
  output [GRF_L2_DEST_W-1:0] l2p_t2_out_dest;
  output [TAG_IDX_W-1:0] l2p_t2_out_tag;

  // t2 to the up unit
  output l2p_t2_rsp_valid;
  output [ID_W-1:0] l2p_t2_rsp_txn;
  output [GRF_GRANT_W-1:0] l2p_t2_rsp_grant;
  output l2p_t2_rd_done;
  output l2p_t2_rd_held;
  output [ID_W-1:0] l2p_t2_rd_txn;
  output l2p_t2_wb_done;
  output [ID_W-1:0] l2p_t2_wb_txn;
  output l2p_t2_usnp_valid;
  output l2p_t2_usnp_unique;
  output [LINE_W-1:0] l2p_t2_usnp_line;
  output [GRF_L2_UP_SNP_KIND_W-1:0] l2p_t2_usnp_kind;
  output [USNP_IDX_W-1:0] l2p_t2_usnp_idx;
  output l2p_t2_ans_release;

  // t2 to the home-side agent
  output l2p_t2_snp_valid;
  output [SLOT_IDX_W-1:0] l2p_t2_snp_slot;
  output l2p_t2_snp_done;
  output l2p_t2_snp_marked;
  output [GRF_L2_SNPOUT_W-1:0] l2p_t2_snp_out;
  output [IDX_W-1:0] l2p_t2_snp_entry;
  output l2p_t2_snp_dirty;
  output [GRF_SNPRESP_W-1:0] l2p_t2_snp_resp;
  output [GRF_L2_ADSRC_W-1:0] l2p_t2_snp_adsrc;
  output [TAG_IDX_W-1:0] l2p_t2_snp_adidx;
  output l2p_t2_ans_claim;

  // t2 to the misses
  output l2p_t2_miss_valid;
  output [MISS_W-1:0] l2p_t2_miss_idx;
  output [LINE_W-1:0] l2p_t2_miss_line;
  output l2p_t2_miss_unique;
  output [WAY_W-1:0] l2p_t2_miss_way;
  output [GRF_L2_VIC_W-1:0] l2p_t2_miss_vic;
  output [LINE_W-1:0] l2p_t2_miss_vic_line;
  output l2p_t2_vic_valid;
  output [MISS_W-1:0] l2p_t2_vic_idx;
  output [GRF_L2_VIC_W-1:0] l2p_t2_vic_out;
  output l2p_t2_wbb_claim;
  output l2p_t2_wbb_dirty;
  output l2p_t2_wbq_cancel;
  output l2p_t2_fill_done;
  output [MISS_W-1:0] l2p_t2_fill_idx;

  // t2 to the mirror
  output l2p_t2_grant_valid;
  output l2p_t2_grant;
  output [IDX_W-1:0] l2p_t2_grant_idx;
  output [WAY_W-1:0] l2p_t2_grant_way;
  output l2p_t2_grant_store;
  output [GRF_L2_REFUSE_W-1:0] l2p_t2_refuse_cause;
  output l2p_t2_park_valid;
  output [IDX_W-1:0] l2p_t2_park_idx;
  output l2p_t2_parkdone_valid;
  output [IDX_W-1:0] l2p_t2_parkdone_idx;

  // Events and errors
  output reg l2p_ev_hit;
  output reg l2p_ev_snp_filter;
  output reg l2p_ev_snp_to_lsu;
  output reg l2p_ev_parked;
  output reg l2p_ev_recall;
  output reg l2p_ev_wb_in;
  output reg l2p_ev_ent_grant;
  output reg l2p_ev_ent_refuse;
  output reg l2p_proto_valid;
  output reg [LINE_W-1:0] l2p_proto_line;

  // --------------------------------------------------------------------------
  // t0 arbitration
  // --------------------------------------------------------------------------

  wire [CLASSES-1:0] src_valid;
  wire [CLASSES*TAG_BANK_W-1:0] src_bank;
  wire [CLASSES-1:0] grant_vec;
  wire t0_valid;

  assign src_valid[GRF_L2_CLASS_FILL]                         = l2m_fill_valid;
  assign src_valid[GRF_L2_CLASS_WB]                           = l2u_wb_valid;
  assign src_valid[GRF_L2_CLASS_READ]                         = l2u_rd_valid;
  assign src_valid[GRF_L2_CLASS_ENTRY]                        = l2k_ent_valid;
  assign src_valid[GRF_L2_CLASS_SNOOP]                        = l2c_snp_valid;
  assign src_valid[GRF_L2_CLASS_VICTIM]                       = l2m_vic_valid;

  assign src_bank[GRF_L2_CLASS_FILL*TAG_BANK_W+:TAG_BANK_W]   = l2m_fill_line[SET_W-1-:TAG_BANK_W];
  assign src_bank[GRF_L2_CLASS_WB*TAG_BANK_W+:TAG_BANK_W]     = l2u_wb_line[SET_W-1-:TAG_BANK_W];
  assign src_bank[GRF_L2_CLASS_READ*TAG_BANK_W+:TAG_BANK_W]   = l2u_rd_line[SET_W-1-:TAG_BANK_W];
  assign src_bank[GRF_L2_CLASS_ENTRY*TAG_BANK_W+:TAG_BANK_W]  = l2k_ent_line[SET_W-1-:TAG_BANK_W];
  assign src_bank[GRF_L2_CLASS_SNOOP*TAG_BANK_W+:TAG_BANK_W]  = l2c_snp_line[SET_W-1-:TAG_BANK_W];
  assign src_bank[GRF_L2_CLASS_VICTIM*TAG_BANK_W+:TAG_BANK_W] = l2m_vic_line[SET_W-1-:TAG_BANK_W];

  grf_l2_pipe_arb u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(src_valid),
      .src_bank (src_bank),
      .grant_vec(grant_vec),
      .grant_any(t0_valid)
  );

  assign l2p_fill_ready = grant_vec[GRF_L2_CLASS_FILL];
  assign l2p_wb_ready   = grant_vec[GRF_L2_CLASS_WB];
  assign l2p_rd_ready   = grant_vec[GRF_L2_CLASS_READ];
  assign l2p_ent_ready  = grant_vec[GRF_L2_CLASS_ENTRY];
  assign l2p_snp_ready  = grant_vec[GRF_L2_CLASS_SNOOP];
  assign l2p_vic_ready  = grant_vec[GRF_L2_CLASS_VICTIM];

  // --------------------------------------------------------------------------
  // t0 operation of the granted source
  // --------------------------------------------------------------------------

  reg [OP_W-1:0] t0_op;
  reg [LINE_W-1:0] t0_line;
  reg [ID_W-1:0] t0_id;
  reg [WAY_W-1:0] t0_way;
  reg [GRF_GRANT_W-1:0] t0_grant;
  reg t0_unique;
  reg t0_store;
  reg t0_marked;
  reg t0_released;
  reg [IDX_W-1:0] t0_entry;
  reg [GRF_SNPRESP_W-1:0] t0_resp;
  reg t0_ans_valid;
  reg [ANS_W-1:0] t0_ans_idx;

  always @(*) begin
    t0_op        = GRF_L2_OP_FILL;
    t0_line      = l2m_fill_line;
    t0_id        = {{(ID_W - MISS_W) {1'b0}}, l2m_fill_idx};
    t0_way       = l2m_fill_way;
    t0_grant     = l2m_fill_grant;
    t0_unique    = 1'b0;
    t0_store     = 1'b0;
    t0_marked    = 1'b0;
    t0_released  = 1'b0;
    t0_entry     = l2c_snp_entry;
    t0_resp      = l2c_snp_lsu_resp;
    t0_ans_valid = 1'b0;
    t0_ans_idx   = l2c_snp_ans_idx;
    if (grant_vec[GRF_L2_CLASS_WB]) begin
      t0_op   = GRF_L2_OP_WB;
      t0_line = l2u_wb_line;
      t0_id   = l2u_wb_txn;
    end else if (grant_vec[GRF_L2_CLASS_READ]) begin
      t0_op     = GRF_L2_OP_READ;
      t0_line   = l2u_rd_line;
      t0_id     = l2u_rd_txn;
      t0_unique = l2u_rd_unique;
    end else if (grant_vec[GRF_L2_CLASS_ENTRY]) begin
      t0_op    = GRF_L2_OP_ENTRY;
      t0_line  = l2k_ent_line;
      t0_id    = l2k_ent_idx;
      t0_store = l2k_ent_store;
    end else if (grant_vec[GRF_L2_CLASS_SNOOP]) begin
      t0_op        = l2c_snp_done ? GRF_L2_OP_SNPDONE : GRF_L2_OP_SNOOP;
      t0_line      = l2c_snp_line;
      t0_id        = {{(ID_W - SLOT_IDX_W) {1'b0}}, l2c_snp_slot};
      t0_unique    = l2c_snp_unique;
      t0_marked    = l2c_snp_done && l2c_snp_marked;
      t0_released  = l2c_snp_done && l2c_snp_marked && l2c_snp_released;
      t0_ans_valid = l2c_snp_ans_valid;
    end else if (grant_vec[GRF_L2_CLASS_VICTIM]) begin
      t0_op        = l2m_vic_evict ? GRF_L2_OP_EVICT : GRF_L2_OP_RECALL;
      t0_line      = l2m_vic_line;
      t0_id        = {{(ID_W - MISS_W) {1'b0}}, l2m_vic_idx};
      t0_way       = l2m_vic_way;
      t0_ans_valid = l2m_vic_ans_valid;
      t0_ans_idx   = l2m_vic_ans_idx;
    end
  end

  // --------------------------------------------------------------------------
  // t1 registers
  // --------------------------------------------------------------------------

  reg t1_valid;
  reg [OP_W-1:0] t1_op;
  reg [LINE_W-1:0] t1_line;
  reg [ID_W-1:0] t1_id;
  reg [WAY_W-1:0] t1_way;
  reg [GRF_GRANT_W-1:0] t1_grant;
  reg t1_unique;
  reg t1_store;
  reg t1_marked;
  reg t1_released;
  reg [IDX_W-1:0] t1_entry;
  reg [GRF_SNPRESP_W-1:0] t1_resp;
  reg t1_ans_valid;
  reg [ANS_W-1:0] t1_ans_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
    end else begin
      t1_valid <= t0_valid;
    end
  end

  always @(posedge clk) begin
    if (t0_valid) begin
      t1_op        <= t0_op;
      t1_line      <= t0_line;
      t1_id        <= t0_id;
      t1_way       <= t0_way;
      t1_grant     <= t0_grant;
      t1_unique    <= t0_unique;
      t1_store     <= t0_store;
      t1_marked    <= t0_marked;
      t1_released  <= t0_released;
      t1_entry     <= t0_entry;
      t1_resp      <= t0_resp;
      t1_ans_valid <= t0_ans_valid;
      t1_ans_idx   <= t0_ans_idx;
    end
  end

  // Write flag and source of the t2 access, by op kind alone. They select
  // the 512-bit source line ahead of t2, which only enables the macros.
  reg t1_write;
  reg [GRF_L2_WSRC_W-1:0] t1_wsrc;

  always @(*) begin
    t1_write = 1'b0;
    t1_wsrc  = GRF_L2_WSRC_FILL;
    case (t1_op)
      GRF_L2_OP_FILL: begin
        t1_write = 1'b1;
      end
      GRF_L2_OP_WB: begin
        t1_write = 1'b1;
        t1_wsrc  = GRF_L2_WSRC_WB;
      end
      GRF_L2_OP_SNOOP: begin
        t1_wsrc = GRF_L2_WSRC_WBB;
      end
      GRF_L2_OP_SNPDONE: begin
        t1_write = !t1_unique && t1_resp == GRF_SNPRESP_S_D;
        t1_wsrc  = GRF_L2_WSRC_ANS;
      end
      GRF_L2_OP_EVICT: begin
        t1_wsrc = GRF_L2_WSRC_ANS;
      end
      default: begin
      end
    endcase
  end

  wire [  SET_W-1:0] t1_set = t1_line[SET_W-1:0];
  wire [GROUP_W-1:0] t1_group = t1_set[SET_W-1-:GROUP_W];

  assign l2p_t1_valid = t1_valid;
  assign l2p_t1_line = t1_line;
  assign l2p_t1_set = t1_set;
  assign l2p_t1_group_use = (t1_valid && t1_op != GRF_L2_OP_ENTRY) ? ({{(GROUPS - 1) {1'b0}}, 1'b1} << t1_group) :
                            {GROUPS{1'b0}};
  assign l2p_t1_ans_idx = t1_ans_idx;

  // --------------------------------------------------------------------------
  // Tag banks and state record
  // --------------------------------------------------------------------------

  wire [TAG_LINE_W-1:0] t1_tag_row;
  wire [REC_W-1:0] t1_rec_row;
  wire t1_set_valid;
  wire t2_tag_write;
  wire t2_rec_write;
  wire [TAG_LINE_W-1:0] t2_tag_row_new;
  wire [REC_W-1:0] t2_rec_row_new;
  reg [LINE_W-1:0] t2_line;
  wire [SET_W-1:0] t2_set = t2_line[SET_W-1:0];

  grf_l2_pipe_array u_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .t0_read     (t0_valid),
      .t0_set      (t0_line[SET_W-1:0]),
      .t1_set      (t1_set),
      .t1_tag_row  (t1_tag_row),
      .t1_rec_row  (t1_rec_row),
      .t1_set_valid(t1_set_valid),
      .t2_tag_write(t2_tag_write),
      .t2_rec_write(t2_rec_write),
      .t2_set      (t2_set),
      .t2_tag_row  (t2_tag_row_new),
      .t2_rec_row  (t2_rec_row_new)
  );

  // Tag compare in t1
  reg [WAYS-1:0] t1_tag_match;
  integer way;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      t1_tag_match[way] = t1_tag_row[way*SLOT_W+:TAG_W] == t1_line[LINE_W-1:SET_W];
    end
  end

  // --------------------------------------------------------------------------
  // Snoops out at the LSU, by slot
  // --------------------------------------------------------------------------

  // The way of a line whose plain snoop is out at the LSU is never a victim.
  // The table is matched in t1, so t2 adds the snoop of the op one ahead.
  reg [SLOTS-1:0] fwd_valid;
  reg [SET_W-1:0] fwd_set[0:SLOTS-1];
  reg [WAY_W-1:0] fwd_way[0:SLOTS-1];
  reg [WAYS-1:0] t1_fwd_ways;
  integer slot;

  always @(*) begin
    t1_fwd_ways = {WAYS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (fwd_valid[slot] && fwd_set[slot] == t1_set) begin
        t1_fwd_ways[fwd_way[slot]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Record bypass
  // --------------------------------------------------------------------------

  // The record is read at the end of t0 and written at the end of t2, so the
  // op in t1 misses the writes of the two ops ahead of it. The op one ahead
  // is in t2 and writes at the end of this cycle, and the write of the op two
  // ahead is kept in a register. The younger matching row is taken at the
  // end of t1, so that t2 starts its decision from a register.
  reg wr_valid_q;
  reg [SET_W-1:0] wr_set_q;
  reg [REC_W-1:0] wr_row_q;
  reg [REC_W-1:0] t1_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= t2_rec_write;
    end
  end

  always @(posedge clk) begin
    wr_set_q <= t2_set;
    wr_row_q <= t2_rec_row_new;
  end

  always @(*) begin
    if (t2_rec_write && t2_set == t1_set) begin
      t1_row = t2_rec_row_new;
    end else if (wr_valid_q && wr_set_q == t1_set) begin
      t1_row = wr_row_q;
    end else if (t1_set_valid) begin
      t1_row = t1_rec_row;
    end else begin
      t1_row = {REC_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // t2 registers
  // --------------------------------------------------------------------------

  reg t2_valid;
  reg [OP_W-1:0] t2_op;
  reg [ID_W-1:0] t2_id;
  reg [WAY_W-1:0] t2_way;
  reg [GRF_GRANT_W-1:0] t2_grant;
  reg t2_unique;
  reg t2_store;
  reg t2_marked;
  reg t2_released;
  reg [IDX_W-1:0] t2_entry;
  reg [GRF_SNPRESP_W-1:0] t2_resp;
  reg t2_ans_valid;
  reg [ANS_W-1:0] t2_ans_idx;
  reg t2_write;
  reg [GRF_L2_WSRC_W-1:0] t2_wsrc;
  reg [TAG_LINE_W-1:0] t2_tag_row;
  reg [WAYS-1:0] t2_tag_match;
  reg [REC_W-1:0] t2_row;
  reg [WAYS-1:0] t2_fwd_ways;
  reg [HIST_W-1:0] t2_hist;
  wire [HIST_W-1:0] t1_hist;
  wire [WAYS-1:0] t1_ahead_ways;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid <= 1'b0;
    end else begin
      t2_valid <= t1_valid;
    end
  end

  always @(posedge clk) begin
    if (t1_valid) begin
      t2_op        <= t1_op;
      t2_line      <= t1_line;
      t2_id        <= t1_id;
      t2_way       <= t1_way;
      t2_grant     <= t1_grant;
      t2_unique    <= t1_unique;
      t2_store     <= t1_store;
      t2_marked    <= t1_marked;
      t2_released  <= t1_released;
      t2_entry     <= t1_entry;
      t2_resp      <= t1_resp;
      t2_ans_valid <= t1_ans_valid;
      t2_ans_idx   <= t1_ans_idx;
      t2_write     <= t1_write;
      t2_wsrc      <= t1_wsrc;
      t2_tag_row   <= t1_tag_row;
      t2_tag_match <= t1_tag_match;
      t2_row       <= t1_row;
      t2_fwd_ways  <= t1_fwd_ways | t1_ahead_ways;
      t2_hist      <= t1_hist;
    end
  end

  // --------------------------------------------------------------------------
  // Lines made busy by the two ops ahead
  // --------------------------------------------------------------------------

  // The busy answers of the other units are registered in t1 and miss the op
  // one ahead. A line sent to the write-back buffer is also held for the op
  // two ahead, whose data reaches the buffer only at the end of its d2. Both
  // are compared with the line in t1. The op one ahead is still in t2 then,
  // and a victim line is matched by its tag slot to keep the late victim way
  // to a select.
  reg hist_valid_q;
  reg [LINE_W-1:0] hist_line_q;
  reg [HIST_W-1:0] hist_flags_q;
  reg [WAYS-1:0] t1_slot_eq;
  wire held;
  wire [WAY_W-1:0] hit_way;
  wire hist_made;
  wire hist_on_victim;
  wire [HIST_W-1:0] hist_flags;
  wire [LINE_W-1:0] hist_line;
  wire t1_same_set = t2_set == t1_set;
  wire t1_same_line = t1_same_set && t2_line[LINE_W-1:SET_W] == t1_line[LINE_W-1:SET_W];

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      t1_slot_eq[way] = t2_tag_row[way*SLOT_W+:TAG_W] == t1_line[LINE_W-1:SET_W];
    end
  end

  wire one_ahead_hit = hist_made && (hist_on_victim ? (t1_same_set && t1_slot_eq[l2p_t2_miss_way]) : t1_same_line);
  wire two_ahead_hit = hist_valid_q && hist_line_q == t1_line;

  assign t1_hist = (one_ahead_hit ? hist_flags : {HIST_W{1'b0}}) | (two_ahead_hit ? hist_flags_q : {HIST_W{1'b0}});

  // Reserved victim and snoop way of the op one ahead
  reg [WAYS-1:0] ahead_ways;
  wire fwd_new;

  always @(*) begin
    ahead_ways = {WAYS{1'b0}};
    if (t1_same_set && l2p_t2_miss_valid) begin
      ahead_ways[l2p_t2_miss_way] = 1'b1;
    end
    if (t1_same_set && fwd_new) begin
      ahead_ways[hit_way] = 1'b1;
    end
  end

  assign t1_ahead_ways = ahead_ways;

  // --------------------------------------------------------------------------
  // t2 decision
  // --------------------------------------------------------------------------

  wire ev_hit;
  wire ev_snp_filter;
  wire ev_snp_to_lsu;
  wire ev_parked;
  wire ev_recall;
  wire ev_wb_in;
  wire proto;

  grf_l2_pipe_dec u_dec (
      .t2_valid          (t2_valid),
      .t2_op             (t2_op),
      .t2_line           (t2_line),
      .t2_id             (t2_id),
      .t2_way            (t2_way),
      .t2_grant          (t2_grant),
      .t2_unique         (t2_unique),
      .t2_store          (t2_store),
      .t2_marked         (t2_marked),
      .t2_released       (t2_released),
      .t2_entry          (t2_entry),
      .t2_resp           (t2_resp),
      .t2_ans_valid      (t2_ans_valid),
      .t2_ans_idx        (t2_ans_idx),
      .t2_row            (t2_row),
      .t2_tag_match      (t2_tag_match),
      .t2_tag_row        (t2_tag_row),
      .t2_busy_ways      (t2_fwd_ways),
      .hist_snoop        (t2_hist[HIST_SNOOP]),
      .hist_victim       (t2_hist[HIST_VICTIM]),
      .hist_recall       (t2_hist[HIST_RECALL]),
      .hist_wbq          (t2_hist[HIST_WBQ]),
      .hist_unacked      (t2_hist[HIST_UNACKED]),
      .l2c_park_used     (l2c_park_used),
      .l2u_t2_unacked    (l2u_t2_unacked),
      .l2u_t2_wbpend     (l2u_t2_wbpend),
      .l2u_rsp_room      (l2u_rsp_room),
      .l2u_snpq_room     (l2u_snpq_room),
      .l2c_t2_busy       (l2c_t2_busy),
      .l2c_ans_room      (l2c_ans_room),
      .l2m_t2_victim     (l2m_t2_victim),
      .l2m_t2_recall_out (l2m_t2_recall_out),
      .l2m_t2_reserved   (l2m_t2_reserved),
      .l2m_t2_wbq_hit    (l2m_t2_wbq_hit),
      .l2m_t2_wbq_queued (l2m_t2_wbq_queued),
      .l2m_wbb_room      (l2m_wbb_room),
      .l2k_t2_match      (l2k_t2_match),
      .l2k_t2_match_idx  (l2k_t2_match_idx),
      .l2k_t2_match_store(l2k_t2_match_store),
      .l2k_t2_pin_mask   (l2k_t2_pin_mask),
      .l2k_t2_pins_full  (l2k_t2_pins_full),
      .l2r_en_grant      (l2r_en_grant),
      .held              (held),
      .hit_way           (hit_way),
      .hist_made         (hist_made),
      .hist_on_victim    (hist_on_victim),
      .hist_line         (hist_line),
      .hist_flags        (hist_flags),
      .rec_write         (t2_rec_write),
      .rec_row           (t2_rec_row_new),
      .tag_write         (t2_tag_write),
      .tag_row           (t2_tag_row_new),
      .acc               (l2p_t2_acc),
      .acc_way           (l2p_t2_acc_way),
      .out               (l2p_t2_out),
      .out_src           (l2p_t2_out_src),
      .out_dest          (l2p_t2_out_dest),
      .out_tag           (l2p_t2_out_tag),
      .rsp_valid         (l2p_t2_rsp_valid),
      .rsp_txn           (l2p_t2_rsp_txn),
      .rsp_grant         (l2p_t2_rsp_grant),
      .rd_done           (l2p_t2_rd_done),
      .rd_held           (l2p_t2_rd_held),
      .wb_done           (l2p_t2_wb_done),
      .usnp_valid        (l2p_t2_usnp_valid),
      .usnp_unique       (l2p_t2_usnp_unique),
      .usnp_line         (l2p_t2_usnp_line),
      .usnp_kind         (l2p_t2_usnp_kind),
      .usnp_idx          (l2p_t2_usnp_idx),
      .ans_release       (l2p_t2_ans_release),
      .snp_valid         (l2p_t2_snp_valid),
      .snp_out           (l2p_t2_snp_out),
      .snp_entry         (l2p_t2_snp_entry),
      .snp_dirty         (l2p_t2_snp_dirty),
      .snp_resp          (l2p_t2_snp_resp),
      .snp_adsrc         (l2p_t2_snp_adsrc),
      .snp_adidx         (l2p_t2_snp_adidx),
      .ans_claim         (l2p_t2_ans_claim),
      .miss_valid        (l2p_t2_miss_valid),
      .miss_way          (l2p_t2_miss_way),
      .miss_vic          (l2p_t2_miss_vic),
      .miss_vic_line     (l2p_t2_miss_vic_line),
      .vic_valid         (l2p_t2_vic_valid),
      .vic_out           (l2p_t2_vic_out),
      .wbb_claim         (l2p_t2_wbb_claim),
      .wbb_dirty         (l2p_t2_wbb_dirty),
      .wbq_cancel        (l2p_t2_wbq_cancel),
      .fill_done         (l2p_t2_fill_done),
      .grant_valid       (l2p_t2_grant_valid),
      .grant             (l2p_t2_grant),
      .grant_way         (l2p_t2_grant_way),
      .refuse_cause      (l2p_t2_refuse_cause),
      .park_valid        (l2p_t2_park_valid),
      .parkdone_valid    (l2p_t2_parkdone_valid),
      .ev_hit            (ev_hit),
      .ev_snp_filter     (ev_snp_filter),
      .ev_snp_to_lsu     (ev_snp_to_lsu),
      .ev_parked         (ev_parked),
      .ev_recall         (ev_recall),
      .ev_wb_in          (ev_wb_in),
      .proto             (proto)
  );

  // --------------------------------------------------------------------------
  // t2 outputs
  // --------------------------------------------------------------------------

  wire [SLOT_IDX_W-1:0] t2_slot = t2_id[SLOT_IDX_W-1:0];
  wire [MISS_W-1:0] t2_miss_idx = t2_id[MISS_W-1:0];
  wire t2_done = t2_op == GRF_L2_OP_SNPDONE;

  assign l2p_t2_valid = t2_valid;
  assign l2p_t2_line = t2_line;
  assign l2p_t2_set = t2_set;
  assign l2p_t2_acc_set = t2_set;
  assign l2p_t2_wr = t2_write;
  assign l2p_t2_wsrc = t2_wsrc;
  assign l2p_t2_rd_txn = t2_id;
  assign l2p_t2_wb_txn = t2_id;
  assign l2p_t2_snp_slot = t2_slot;
  assign l2p_t2_snp_done = t2_done;
  assign l2p_t2_snp_marked = t2_done && t2_marked;
  assign l2p_t2_miss_idx = t2_miss_idx;
  assign l2p_t2_miss_line = t2_line;
  assign l2p_t2_miss_unique = t2_unique;
  assign l2p_t2_vic_idx = t2_miss_idx;
  assign l2p_t2_fill_idx = t2_miss_idx;
  assign l2p_t2_grant_idx = t2_id[IDX_W-1:0];
  assign l2p_t2_grant_store = t2_store;
  assign l2p_t2_park_idx = l2k_t2_match_idx;
  assign l2p_t2_parkdone_idx = t2_entry;

  // --------------------------------------------------------------------------
  // State kept past t2
  // --------------------------------------------------------------------------

  assign fwd_new = l2p_t2_snp_valid && !t2_done && l2p_t2_snp_out == GRF_L2_SNPOUT_FORWARD;
  wire fwd_end = l2p_t2_snp_valid && t2_done && !t2_marked && !held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (fwd_new && t2_slot == slot[SLOT_IDX_W-1:0]) begin
          fwd_valid[slot] <= 1'b1;
        end else if (fwd_end && t2_slot == slot[SLOT_IDX_W-1:0]) begin
          fwd_valid[slot] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fwd_new) begin
      fwd_set[t2_slot] <= t2_set;
      fwd_way[t2_slot] <= hit_way;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= 1'b0;
    end else begin
      hist_valid_q <= hist_made;
    end
  end

  always @(posedge clk) begin
    hist_line_q  <= hist_line;
    hist_flags_q <= hist_flags;
  end

  // --------------------------------------------------------------------------
  // Events and protocol errors
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2p_ev_hit        <= 1'b0;
      l2p_ev_snp_filter <= 1'b0;
      l2p_ev_snp_to_lsu <= 1'b0;
      l2p_ev_parked     <= 1'b0;
      l2p_ev_recall     <= 1'b0;
      l2p_ev_wb_in      <= 1'b0;
      l2p_ev_ent_grant  <= 1'b0;
      l2p_ev_ent_refuse <= 1'b0;
      l2p_proto_valid   <= 1'b0;
      l2p_proto_line    <= {LINE_W{1'b0}};
    end else begin
      l2p_ev_hit        <= ev_hit;
      l2p_ev_snp_filter <= ev_snp_filter;
      l2p_ev_snp_to_lsu <= ev_snp_to_lsu;
      l2p_ev_parked     <= ev_parked;
      l2p_ev_recall     <= ev_recall;
      l2p_ev_wb_in      <= ev_wb_in;
      l2p_ev_ent_grant  <= l2p_t2_grant_valid && l2p_t2_grant;
      l2p_ev_ent_refuse <= l2p_t2_grant_valid && !l2p_t2_grant;
      l2p_proto_valid   <= proto;
      if (proto) begin
        l2p_proto_line <= t2_line;
      end
    end
  end

endmodule
