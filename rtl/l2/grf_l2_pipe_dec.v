// ============================================================================
// grf_l2_pipe_dec.v : t2 decision of every L2 pipeline operation
// ============================================================================

module grf_l2_pipe_dec (
    t2_valid,
    t2_op,
    t2_line,
    t2_id,
    t2_way,
    t2_grant,
    t2_unique,
    t2_store,
    t2_marked,
    t2_released,
    t2_entry,
    t2_resp,
    t2_ans_valid,
    t2_ans_idx,
    t2_row,
    t2_tag_match,
    t2_tag_row,
    t2_busy_ways,
    hist_snoop,
    hist_victim,
    hist_recall,
    hist_wbq,
    hist_unacked,
    l2c_park_used,
    l2u_t2_unacked,
    l2u_t2_wbpend,
    l2u_rsp_room,
    l2u_snpq_room,
    l2c_t2_busy,
    l2c_ans_room,
    l2m_t2_victim,
    l2m_t2_recall_out,
    l2m_t2_reserved,
    l2m_t2_wbq_hit,
    l2m_t2_wbq_queued,
    l2m_wbb_room,
    l2k_t2_match,
    l2k_t2_match_idx,
    l2k_t2_match_store,
    l2k_t2_pin_mask,
    l2k_t2_pins_full,
    l2r_en_grant,
    held,
    hit_way,
    hist_made,
    hist_on_victim,
    hist_line,
    hist_flags,
    rec_write,
    rec_row,
    tag_write,
    tag_row,
    acc,
    acc_way,
    out,
    out_src,
    out_dest,
    out_tag,
    rsp_valid,
    rsp_txn,
    rsp_grant,
    rd_done,
    rd_held,
    wb_done,
    usnp_valid,
    usnp_unique,
    usnp_line,
    usnp_kind,
    usnp_idx,
    ans_release,
    snp_valid,
    snp_out,
    snp_entry,
    snp_dirty,
    snp_resp,
    snp_adsrc,
    snp_adidx,
    ans_claim,
    miss_valid,
    miss_way,
    miss_vic,
    miss_vic_line,
    vic_valid,
    vic_out,
    wbb_claim,
    wbb_dirty,
    wbq_cancel,
    fill_done,
    grant_valid,
    grant,
    grant_way,
    refuse_cause,
    park_valid,
    parkdone_valid,
    ev_hit,
    ev_snp_filter,
    ev_snp_to_lsu,
    ev_parked,
    ev_recall,
    ev_wb_in,
    proto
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
  localparam integer REC_W = GRF_L2_REC_W;
  localparam integer REC_WAY_W = GRF_L2_REC_WAY_W;
  localparam integer PLRU_LSB = GRF_L2_REC_PLRU_LSB;
  localparam integer PLRU_W = GRF_L2_PLRU_W;
  localparam integer ID_W = GRF_TXN_W;
  localparam integer IDX_W = GRF_L2_MIRROR_IDX_W;
  localparam integer MISS_W = GRF_L2_MSHR_IDX_W;
  localparam integer SLOT_IDX_W = GRF_L2_SNPQ_IDX_W;
  localparam integer ANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer ENTRIES = GRF_L2_MIRROR;
  localparam integer TAG_IDX_W = GRF_L2_TAG_IDX_W;
  localparam integer USNP_IDX_W = GRF_L2_UP_SNP_IDX_W;
  localparam integer STATE_LSB = GRF_L2_REC_STATE_LSB;
  localparam integer INC_LSB = GRF_L2_REC_INC_LSB;

  // History flags: line made busy by one of the two ops ahead
  localparam integer HIST_SNOOP = 0;
  localparam integer HIST_VICTIM = 1;
  localparam integer HIST_RECALL = 2;
  localparam integer HIST_WBQ = 3;
  localparam integer HIST_UNACKED = 4;
  localparam integer HIST_W = 5;

  input t2_valid;
  input [GRF_L2_OP_W-1:0] t2_op;
  input [LINE_W-1:0] t2_line;
  input [ID_W-1:0] t2_id;
  input [WAY_W-1:0] t2_way;
  input [GRF_GRANT_W-1:0] t2_grant;
  input t2_unique;
  input t2_store;
  input t2_marked;
  input t2_released;
  input [IDX_W-1:0] t2_entry;
  input [GRF_SNPRESP_W-1:0] t2_resp;
  input t2_ans_valid;
  input [ANS_W-1:0] t2_ans_idx;
  input [REC_W-1:0] t2_row;
  input [WAYS-1:0] t2_tag_match;
  input [TAG_LINE_W-1:0] t2_tag_row;
  input [WAYS-1:0] t2_busy_ways;
  input hist_snoop;
  input hist_victim;
  input hist_recall;
  input hist_wbq;
  input hist_unacked;
  input [ENTRIES-1:0] l2c_park_used;
  input l2u_t2_unacked;
  input l2u_t2_wbpend;
  input l2u_rsp_room;
  input l2u_snpq_room;
  input l2c_t2_busy;
  input l2c_ans_room;
  input l2m_t2_victim;
  input l2m_t2_recall_out;
  input [WAYS-1:0] l2m_t2_reserved;
  input l2m_t2_wbq_hit;
  input l2m_t2_wbq_queued;
  input l2m_wbb_room;
  input l2k_t2_match;
  input [IDX_W-1:0] l2k_t2_match_idx;
  input l2k_t2_match_store;
  input [WAYS-1:0] l2k_t2_pin_mask;
  input l2k_t2_pins_full;
  input l2r_en_grant;
  output reg held;
  output [WAY_W-1:0] hit_way;
  output reg hist_made;
  output reg hist_on_victim;
  output reg [LINE_W-1:0] hist_line;
  output reg [HIST_W-1:0] hist_flags;
  output reg rec_write;
  output reg [REC_W-1:0] rec_row;
  output reg tag_write;
  output reg [TAG_LINE_W-1:0] tag_row;
  output reg acc;
  output reg [WAY_W-1:0] acc_way;
  output reg out;
  output reg out_src;
  output reg [GRF_L2_DEST_W-1:0] out_dest;
  output [TAG_IDX_W-1:0] out_tag;
  output reg rsp_valid;
  output reg [ID_W-1:0] rsp_txn;
  output reg [GRF_GRANT_W-1:0] rsp_grant;
  output reg rd_done;
  output reg rd_held;
  output reg wb_done;
  output reg usnp_valid;
  output reg usnp_unique;
  output reg [LINE_W-1:0] usnp_line;
  output reg [GRF_L2_UP_SNP_KIND_W-1:0] usnp_kind;
  output reg [USNP_IDX_W-1:0] usnp_idx;
  output reg ans_release;
  output reg snp_valid;
  output reg [GRF_L2_SNPOUT_W-1:0] snp_out;
  output [IDX_W-1:0] snp_entry;
  output reg snp_dirty;
  output reg [GRF_SNPRESP_W-1:0] snp_resp;
  output reg [GRF_L2_ADSRC_W-1:0] snp_adsrc;
  output reg [TAG_IDX_W-1:0] snp_adidx;
  output reg ans_claim;
  output reg miss_valid;
  output reg [WAY_W-1:0] miss_way;
  output reg [GRF_L2_VIC_W-1:0] miss_vic;
  output reg [LINE_W-1:0] miss_vic_line;
  output reg vic_valid;
  output reg [GRF_L2_VIC_W-1:0] vic_out;
  output reg wbb_claim;
  output reg wbb_dirty;
  output reg wbq_cancel;
  output reg fill_done;
  output reg grant_valid;
  output reg grant;
  output reg [WAY_W-1:0] grant_way;
  output reg [GRF_L2_REFUSE_W-1:0] refuse_cause;
  output reg park_valid;
  output reg parkdone_valid;
  output reg ev_hit;
  output reg ev_snp_filter;
  output reg ev_snp_to_lsu;
  output reg ev_parked;
  output reg ev_recall;
  output reg ev_wb_in;
  output reg proto;

  // --------------------------------------------------------------------------
  // Record fields
  // --------------------------------------------------------------------------

  // Node n of the tree has children 2n+1 and 2n+2. A touch points every node
  // on the way's path away from it.
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] bits;
    input [WAY_W-1:0] used;
    integer level;
    integer node;
    begin
      plru_touch = bits;
      node = 0;
      for (level = 0; level < WAY_W; level = level + 1) begin
        plru_touch[node] = ~used[WAY_W-1-level];
        node = 2 * node + 1 + used[WAY_W-1-level];
      end
    end
  endfunction

  reg [WAYS*2-1:0] state_vec;
  reg [WAYS*2-1:0] inc_vec;
  reg [WAYS-1:0] valid_ways;
  integer way;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      state_vec[way*2+:2] = t2_row[way*REC_WAY_W+STATE_LSB+:2];
      inc_vec[way*2+:2]   = t2_row[way*REC_WAY_W+INC_LSB+:2];
      valid_ways[way]     = t2_row[way*REC_WAY_W+STATE_LSB+:2] != GRF_MESI_I;
    end
  end

  wire [PLRU_W-1:0] plru = t2_row[PLRU_LSB+:PLRU_W];

  // --------------------------------------------------------------------------
  // Hit way
  // --------------------------------------------------------------------------

  wire [WAYS-1:0] hit_vec = t2_tag_match & valid_ways;
  wire hit = |hit_vec;
  reg [WAY_W-1:0] hit_way_enc;

  always @(*) begin
    hit_way_enc = {WAY_W{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      if (hit_vec[way]) begin
        hit_way_enc = way[WAY_W-1:0];
      end
    end
  end

  assign hit_way = hit_way_enc;

  wire [1:0] hit_state = state_vec[hit_way*2+:2];
  wire [1:0] hit_inc = inc_vec[hit_way*2+:2];
  wire hit_dirty = hit && hit_state == GRF_MESI_M;
  wire [SET_W-1:0] t2_set = t2_line[SET_W-1:0];

  // --------------------------------------------------------------------------
  // Victim of a miss
  // --------------------------------------------------------------------------

  wire [WAYS-1:0] candidates = ~l2k_t2_pin_mask & ~l2m_t2_reserved & ~t2_busy_ways;
  wire victim_found;
  wire [WAY_W-1:0] victim_way;

  grf_l2_pipe_vic u_vic (
      .plru        (plru),
      .valid_ways  (valid_ways),
      .candidates  (candidates),
      .victim_found(victim_found),
      .victim_way  (victim_way)
  );

  wire [1:0] victim_state = state_vec[victim_way*2+:2];
  wire [1:0] victim_inc = inc_vec[victim_way*2+:2];
  wire victim_valid = valid_ways[victim_way];
  wire [LINE_W-1:0] victim_line = {t2_tag_row[victim_way*SLOT_W+:TAG_W], t2_set};

  // --------------------------------------------------------------------------
  // Shared terms
  // --------------------------------------------------------------------------

  wire hist_line_busy = hist_snoop || hist_victim || hist_recall || hist_wbq;
  wire lsu_unacked = l2u_t2_unacked || hist_unacked;
  wire [MISS_W-1:0] miss_idx = t2_id[MISS_W-1:0];
  wire [SLOT_IDX_W-1:0] slot = t2_id[SLOT_IDX_W-1:0];
  wire [TAG_IDX_W-1:0] miss_tag = {{(TAG_IDX_W - MISS_W) {1'b0}}, miss_idx};
  wire [TAG_IDX_W-1:0] slot_tag = {{(TAG_IDX_W - SLOT_IDX_W) {1'b0}}, slot};
  wire [ID_W-1:0] miss_txn = {{(ID_W - MISS_W) {1'b0}}, miss_idx};
  wire lsu_data = t2_resp == GRF_SNPRESP_I_D || t2_resp == GRF_SNPRESP_S_D;
  wire victim_here = hit && hit_way == t2_way;
  wire [1:0] fill_inc = (t2_grant == GRF_GRANT_S) ? GRF_L2_INC_S : GRF_L2_INC_EM;
  wire [GRF_GRANT_W-1:0] fill_lsu_grant = (t2_grant == GRF_GRANT_S) ? GRF_GRANT_S : GRF_GRANT_E;

  // Record and tag rows with one way changed
  reg set_way;
  reg [WAY_W-1:0] new_way;
  reg [1:0] new_state;
  reg [1:0] new_inc;
  reg touch;

  always @(*) begin
    rec_row = t2_row;
    if (set_way) begin
      rec_row[new_way*REC_WAY_W+STATE_LSB+:2] = new_state;
      rec_row[new_way*REC_WAY_W+INC_LSB+:2]   = new_inc;
    end
    if (touch) begin
      rec_row[PLRU_LSB+:PLRU_W] = plru_touch(plru, new_way);
    end
    rec_row[REC_W-1:PLRU_LSB+PLRU_W] = {(REC_W - PLRU_LSB - PLRU_W) {1'b0}};
  end

  // Slots of invalid ways are written as zero, so that a set whose rows were
  // never written holds no stale pattern after its first fill.
  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      tag_row[way*SLOT_W+:SLOT_W] = valid_ways[way] ? t2_tag_row[way*SLOT_W+:SLOT_W] : {SLOT_W{1'b0}};
    end
    tag_row[t2_way*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
    tag_row[t2_way*SLOT_W+:TAG_W]  = t2_line[LINE_W-1:SET_W];
  end

  // --------------------------------------------------------------------------
  // Index at the destination
  // --------------------------------------------------------------------------

  // The index of a delivered line depends on the op alone, never on whether
  // it is held, which keeps the late mirror match to a select. The data unit
  // reads it only with l2p_t2_out.
  wire marks = hit && l2k_t2_match && (t2_unique || l2k_t2_match_store);
  wire read_serves = hit && (!t2_unique || hit_state == GRF_MESI_E || hit_state == GRF_MESI_M);
  reg [TAG_IDX_W-1:0] tag_of_op;

  always @(*) begin
    case (t2_op)
      GRF_L2_OP_READ:    tag_of_op = read_serves ? t2_id : miss_tag;
      GRF_L2_OP_SNOOP:   tag_of_op = marks ? l2k_t2_match_idx : slot_tag;
      GRF_L2_OP_SNPDONE: tag_of_op = t2_marked ? t2_entry : slot_tag;
      default:           tag_of_op = miss_tag;
    endcase
  end

  assign out_tag   = tag_of_op;
  assign snp_entry = (t2_op == GRF_L2_OP_SNOOP && marks) ? l2k_t2_match_idx : t2_entry;

  // --------------------------------------------------------------------------
  // Decisions
  // --------------------------------------------------------------------------

  reg serve;
  reg upgrade;
  reg [GRF_GRANT_W-1:0] read_grant;
  reg busy;
  reg lsu_hold;
  reg mark;
  reg use_l2_data;

  always @(*) begin
    held           = 1'b0;
    hist_made      = 1'b0;
    hist_on_victim = 1'b0;
    hist_line      = t2_line;
    hist_flags     = {HIST_W{1'b0}};
    rec_write      = 1'b0;
    set_way        = 1'b0;
    new_way        = hit_way;
    new_state      = GRF_MESI_I;
    new_inc        = GRF_L2_INC_I;
    touch          = 1'b0;
    tag_write      = 1'b0;
    acc            = 1'b0;
    acc_way        = hit_way;
    out            = 1'b0;
    out_src        = 1'b0;
    out_dest       = GRF_L2_DEST_UP;
    rsp_valid      = 1'b0;
    rsp_txn        = t2_id;
    rsp_grant      = GRF_GRANT_S;
    rd_done        = 1'b0;
    rd_held        = 1'b0;
    wb_done        = 1'b0;
    usnp_valid     = 1'b0;
    usnp_unique    = 1'b1;
    usnp_line      = t2_line;
    usnp_kind      = GRF_L2_USNP_HOME;
    usnp_idx       = {{(USNP_IDX_W - SLOT_IDX_W) {1'b0}}, slot};
    ans_release    = 1'b0;
    snp_valid      = 1'b0;
    snp_out        = GRF_L2_SNPOUT_HELD;
    snp_dirty      = 1'b0;
    snp_resp       = GRF_SNPRESP_I;
    snp_adsrc      = GRF_L2_ADSRC_NONE;
    snp_adidx      = {TAG_IDX_W{1'b0}};
    ans_claim      = 1'b0;
    miss_valid     = 1'b0;
    miss_way       = victim_way;
    miss_vic       = GRF_L2_VIC_NONE;
    miss_vic_line  = victim_line;
    vic_valid      = 1'b0;
    vic_out        = GRF_L2_VIC_RECALL;
    wbb_claim      = 1'b0;
    wbb_dirty      = 1'b0;
    wbq_cancel     = 1'b0;
    fill_done      = 1'b0;
    grant_valid    = 1'b0;
    grant          = 1'b0;
    grant_way      = hit_way;
    refuse_cause   = GRF_L2_REFUSE_NONE;
    park_valid     = 1'b0;
    parkdone_valid = 1'b0;
    ev_hit         = 1'b0;
    ev_snp_filter  = 1'b0;
    ev_snp_to_lsu  = 1'b0;
    ev_parked      = 1'b0;
    ev_recall      = 1'b0;
    ev_wb_in       = 1'b0;
    proto          = 1'b0;
    serve          = 1'b0;
    upgrade        = 1'b0;
    read_grant     = GRF_GRANT_S;
    busy           = 1'b0;
    lsu_hold       = 1'b0;
    mark           = 1'b0;
    use_l2_data    = 1'b0;

    if (t2_valid) begin
      case (t2_op)

        // --------------------------------------------------------------------
        // Fill from the home
        // --------------------------------------------------------------------
        GRF_L2_OP_FILL: begin
          held = l2c_t2_busy || hist_snoop || !l2u_rsp_room;
          if (!held) begin
            rec_write                = 1'b1;
            set_way                  = 1'b1;
            new_way                  = t2_way;
            new_state                = t2_grant;
            new_inc                  = fill_inc;
            touch                    = 1'b1;
            tag_write                = 1'b1;
            acc                      = 1'b1;
            acc_way                  = t2_way;
            out                      = 1'b1;
            out_src                  = 1'b1;
            out_dest                 = GRF_L2_DEST_UP;
            rsp_valid                = 1'b1;
            rsp_txn                  = miss_txn;
            rsp_grant                = fill_lsu_grant;
            fill_done                = 1'b1;
            hist_made                = 1'b1;
            hist_flags[HIST_UNACKED] = 1'b1;
          end
        end

        // --------------------------------------------------------------------
        // Write-back from the LSU
        // --------------------------------------------------------------------
        GRF_L2_OP_WB: begin
          wb_done = 1'b1;
          if (hit) begin
            rec_write = 1'b1;
            set_way   = 1'b1;
            new_state = GRF_MESI_M;
            new_inc   = GRF_L2_INC_I;
            acc       = 1'b1;
            ev_wb_in  = 1'b1;
          end else begin
            proto = 1'b1;
          end
        end

        // --------------------------------------------------------------------
        // Read from the LSU
        // --------------------------------------------------------------------
        GRF_L2_OP_READ: begin
          busy       = l2c_t2_busy || l2m_t2_victim || l2m_t2_wbq_hit || hist_line_busy;
          serve      = hit && (!t2_unique || hit_state == GRF_MESI_E || hit_state == GRF_MESI_M);
          upgrade    = hit && t2_unique && hit_state == GRF_MESI_S;
          read_grant = (!t2_unique && hit_state == GRF_MESI_S) ? GRF_GRANT_S : GRF_GRANT_E;
          if (busy) begin
            held = 1'b1;
          end else if (serve) begin
            held = !l2u_rsp_room;
            if (!held) begin
              rec_write                = 1'b1;
              set_way                  = 1'b1;
              new_state                = hit_state;
              new_inc                  = (read_grant == GRF_GRANT_S) ? GRF_L2_INC_S : GRF_L2_INC_EM;
              touch                    = 1'b1;
              acc                      = 1'b1;
              out                      = 1'b1;
              out_dest                 = GRF_L2_DEST_UP;
              rsp_valid                = 1'b1;
              rsp_grant                = read_grant;
              ev_hit                   = 1'b1;
              hist_made                = 1'b1;
              hist_flags[HIST_UNACKED] = 1'b1;
            end
          end else if (upgrade) begin
            miss_valid = 1'b1;
            miss_way   = hit_way;
          end else if (!victim_found) begin
            held = 1'b1;
          end else if (!victim_valid) begin
            miss_valid = 1'b1;
          end else if (victim_inc == GRF_L2_INC_I) begin
            held = victim_state == GRF_MESI_M && !l2m_wbb_room;
            if (!held) begin
              miss_valid = 1'b1;
              miss_vic   = GRF_L2_VIC_GONE;
              rec_write  = 1'b1;
              set_way    = 1'b1;
              new_way    = victim_way;
              if (victim_state == GRF_MESI_M) begin
                wbb_claim            = 1'b1;
                wbb_dirty            = 1'b1;
                acc                  = 1'b1;
                acc_way              = victim_way;
                out                  = 1'b1;
                out_dest             = GRF_L2_DEST_WBB;
                hist_made            = 1'b1;
                hist_on_victim       = 1'b1;
                hist_line            = victim_line;
                hist_flags[HIST_WBQ] = 1'b1;
              end
            end
          end else begin
            miss_valid              = 1'b1;
            miss_vic                = GRF_L2_VIC_RECALL;
            hist_made               = 1'b1;
            hist_on_victim          = 1'b1;
            hist_line               = victim_line;
            hist_flags[HIST_VICTIM] = 1'b1;
          end
          rd_done = !held;
          rd_held = held;
        end

        // --------------------------------------------------------------------
        // Entry request
        // --------------------------------------------------------------------
        GRF_L2_OP_ENTRY: begin
          busy        = l2c_t2_busy || l2m_t2_victim || l2m_t2_recall_out || hist_line_busy;
          grant_valid = 1'b1;
          if (!l2r_en_grant) begin
            refuse_cause = GRF_L2_REFUSE_DISABLED;
          end else if (!hit || hit_inc == GRF_L2_INC_I || (t2_store && hit_inc != GRF_L2_INC_EM)) begin
            refuse_cause = GRF_L2_REFUSE_RECORD;
          end else if (busy) begin
            refuse_cause = GRF_L2_REFUSE_BUSY;
          end else if (lsu_unacked) begin
            refuse_cause = GRF_L2_REFUSE_COMPACK;
          end else if (l2k_t2_pins_full && !l2k_t2_pin_mask[hit_way]) begin
            refuse_cause = GRF_L2_REFUSE_PINS;
          end
          grant = refuse_cause == GRF_L2_REFUSE_NONE;
        end

        // --------------------------------------------------------------------
        // Home snoop, first pass
        // --------------------------------------------------------------------
        GRF_L2_OP_SNOOP: begin
          snp_valid = 1'b1;
          busy = l2c_t2_busy || l2m_t2_recall_out || (l2m_t2_victim && hit && hit_inc != GRF_L2_INC_I) ||
                 hist_line_busy;
          lsu_hold = lsu_unacked || !l2u_snpq_room;
          mark = hit && l2k_t2_match && (t2_unique || l2k_t2_match_store);
          if (busy) begin
            held = 1'b1;
          end else if (!hit) begin
            if (l2m_t2_wbq_hit && l2m_t2_wbq_queued) begin
              held = !l2c_ans_room;
              if (!held) begin
                snp_resp   = GRF_SNPRESP_I_D;
                snp_adsrc  = GRF_L2_ADSRC_ANS;
                snp_adidx  = slot_tag;
                ans_claim  = 1'b1;
                wbq_cancel = 1'b1;
                out        = 1'b1;
                out_src    = 1'b1;
                out_dest   = GRF_L2_DEST_ANS;
              end
            end else if (l2m_t2_wbq_hit) begin
              snp_resp = GRF_SNPRESP_I_WB;
            end else begin
              snp_resp = GRF_SNPRESP_I;
            end
            if (!held) begin
              snp_out       = GRF_L2_SNPOUT_ANSWER;
              ev_snp_filter = 1'b1;
            end
          end else if (mark) begin
            held = lsu_hold || l2c_park_used[l2k_t2_match_idx];
            if (!held) begin
              snp_out                = GRF_L2_SNPOUT_PARK;
              snp_dirty              = hit_dirty;
              usnp_valid             = 1'b1;
              usnp_unique            = t2_unique;
              usnp_kind              = GRF_L2_USNP_MARKED;
              usnp_idx               = l2k_t2_match_idx;
              park_valid             = 1'b1;
              ev_snp_to_lsu          = 1'b1;
              ev_parked              = 1'b1;
              hist_made              = 1'b1;
              hist_flags[HIST_SNOOP] = 1'b1;
              if (hit_dirty) begin
                acc      = 1'b1;
                out      = 1'b1;
                out_dest = GRF_L2_DEST_PARK;
              end
            end
          end else if (hit_inc == GRF_L2_INC_I) begin
            held = hit_dirty && !l2c_ans_room;
            if (!held) begin
              snp_out       = GRF_L2_SNPOUT_ANSWER;
              ev_snp_filter = 1'b1;
              rec_write     = 1'b1;
              set_way       = 1'b1;
              new_state     = t2_unique ? GRF_MESI_I : GRF_MESI_S;
              new_inc       = GRF_L2_INC_I;
              if (t2_unique) begin
                snp_resp = hit_dirty ? GRF_SNPRESP_I_D : GRF_SNPRESP_I;
              end else begin
                snp_resp = hit_dirty ? GRF_SNPRESP_S_D : GRF_SNPRESP_S;
              end
              if (hit_dirty) begin
                snp_adsrc = GRF_L2_ADSRC_ANS;
                snp_adidx = slot_tag;
                ans_claim = 1'b1;
                acc       = 1'b1;
                out       = 1'b1;
                out_dest  = GRF_L2_DEST_ANS;
              end
            end
          end else begin
            held = lsu_hold;
            if (!held) begin
              snp_out                = GRF_L2_SNPOUT_FORWARD;
              usnp_valid             = 1'b1;
              usnp_unique            = t2_unique;
              usnp_kind              = GRF_L2_USNP_HOME;
              ev_snp_to_lsu          = 1'b1;
              hist_made              = 1'b1;
              hist_flags[HIST_SNOOP] = 1'b1;
            end
          end
        end

        // --------------------------------------------------------------------
        // Home snoop, completion pass
        // --------------------------------------------------------------------
        // A released answer was forwarded by grf_l2_coh before this pass.
        // Every other answer goes to the home from here, taken from the LSU's
        // answer and the line as it is now, after any write-back pass.
        GRF_L2_OP_SNPDONE: begin
          snp_valid   = 1'b1;
          set_way     = hit;
          new_state   = GRF_MESI_I;
          new_inc     = GRF_L2_INC_I;
          use_l2_data = !lsu_data && hit_dirty && !t2_released;
          held        = l2u_t2_wbpend || (use_l2_data && !l2c_ans_room);
          if (t2_unique) begin
            snp_resp = (lsu_data || hit_dirty) ? GRF_SNPRESP_I_D : GRF_SNPRESP_I;
          end else if (t2_resp == GRF_SNPRESP_I_D) begin
            snp_resp = GRF_SNPRESP_I_D;
          end else if (t2_resp == GRF_SNPRESP_S_D) begin
            snp_resp = GRF_SNPRESP_S_D;
            if (t2_ans_valid) begin
              new_state = GRF_MESI_S;
              new_inc   = GRF_L2_INC_S;
            end
          end else begin
            new_state = GRF_MESI_S;
            new_inc   = (t2_resp == GRF_SNPRESP_S) ? GRF_L2_INC_S : GRF_L2_INC_I;
            snp_resp  = hit_dirty ? GRF_SNPRESP_S_D : GRF_SNPRESP_S;
          end
          if (lsu_data) begin
            snp_adsrc = GRF_L2_ADSRC_UPANS;
            snp_adidx = {{(TAG_IDX_W - ANS_W) {1'b0}}, t2_ans_idx};
          end else if (use_l2_data) begin
            snp_adsrc = GRF_L2_ADSRC_ANS;
            snp_adidx = t2_marked ? t2_entry : slot_tag;
          end
          if (!held) begin
            snp_out        = GRF_L2_SNPOUT_ANSWER;
            rec_write      = hit;
            parkdone_valid = t2_marked;
            ans_release    = t2_ans_valid;
            if (use_l2_data) begin
              ans_claim = 1'b1;
              acc       = 1'b1;
              out       = 1'b1;
              out_dest  = GRF_L2_DEST_ANS;
            end
            if (!t2_unique && t2_resp == GRF_SNPRESP_S_D && t2_ans_valid && hit) begin
              acc = 1'b1;
            end
          end
        end

        // --------------------------------------------------------------------
        // Recall pass of a victim
        // --------------------------------------------------------------------
        GRF_L2_OP_RECALL: begin
          vic_valid = 1'b1;
          if (l2c_t2_busy || hist_snoop || lsu_unacked) begin
            held = 1'b1;
          end else if (victim_here && hit_inc != GRF_L2_INC_I) begin
            held = !l2u_snpq_room;
            if (!held) begin
              vic_out                 = GRF_L2_VIC_SENT;
              usnp_valid              = 1'b1;
              usnp_unique             = 1'b1;
              usnp_kind               = GRF_L2_USNP_RECALL;
              usnp_idx                = {{(USNP_IDX_W - MISS_W) {1'b0}}, miss_idx};
              ev_recall               = 1'b1;
              hist_made               = 1'b1;
              hist_flags[HIST_RECALL] = 1'b1;
            end
          end else begin
            held = l2u_t2_wbpend || (victim_here && hit_dirty && !l2m_wbb_room);
            if (!held) begin
              vic_out   = GRF_L2_VIC_GONE;
              rec_write = victim_here;
              set_way   = victim_here;
              if (victim_here && hit_dirty) begin
                wbb_claim            = 1'b1;
                wbb_dirty            = 1'b1;
                acc                  = 1'b1;
                out                  = 1'b1;
                out_dest             = GRF_L2_DEST_WBB;
                hist_made            = 1'b1;
                hist_flags[HIST_WBQ] = 1'b1;
              end
            end
          end
        end

        // --------------------------------------------------------------------
        // Eviction pass of a recalled victim
        // --------------------------------------------------------------------
        GRF_L2_OP_EVICT: begin
          vic_valid = 1'b1;
          held = l2u_t2_wbpend || ((t2_ans_valid || (victim_here && hit_dirty)) && !l2m_wbb_room);
          if (!held) begin
            vic_out   = GRF_L2_VIC_GONE;
            rec_write = victim_here;
            set_way   = victim_here;
            if (t2_ans_valid) begin
              wbb_claim   = 1'b1;
              wbb_dirty   = 1'b1;
              out         = 1'b1;
              out_src     = 1'b1;
              out_dest    = GRF_L2_DEST_WBB;
              ans_release = 1'b1;
            end else if (victim_here && hit_dirty) begin
              wbb_claim = 1'b1;
              wbb_dirty = 1'b1;
              acc       = 1'b1;
              out       = 1'b1;
              out_dest  = GRF_L2_DEST_WBB;
            end
            if (wbb_claim) begin
              hist_made = 1'b1;
              hist_flags[HIST_WBQ] = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

endmodule
