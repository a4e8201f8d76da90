// ============================================================================
// grf_dpipe_st.v : store pipe, lookups and drains
// ============================================================================

module grf_dpipe_st (
    clk,
    rst_n,
    sq_lkp_valid_t0,
    sq_lkp_idx_t0,
    sq_lkp_line_t0,
    sq_lkp_ssn_t0,
    dp_lkp_ready_t0,
    tag_busy,
    tag_block,
    tag_wr_set,
    tag_wr_way,
    tag_wr_tag,
    tag_rd_ce,
    tag_rd_set,
    tag_row,
    mesi_q,
    hash_q,
    fill_valid,
    fill_line_next,
    fill_way,
    fill_state,
    hint_valid,
    hint_idx,
    hint_hit,
    hint_way,
    hint_owned,
    sb_prb_valid,
    mreq_valid,
    mreq_line,
    mreq_ssn,
    sb_drn_valid_d0,
    sb_drn_idx_d0,
    sb_drn_line_d0,
    sb_drn_way_d0,
    sb_drn_data_d0,
    sb_drn_mask_d0,
    sb_drn_chain_d0,
    sb_rrb_valid_d0,
    rrb_sb_grant_d0,
    dp_drn_ready_d0,
    mp_bank_next,
    mp_upd_valid_m2,
    mp_upd_set_m2,
    mp_upd_way_m2,
    mp_upd_state_m2,
    hold_valid,
    hold_line,
    rrb_rel_drn_hit,
    drn_valid_d1,
    drn_line_d1,
    dr_bank,
    dr_we_lane,
    dr_row,
    dr_wdata,
    wr_valid,
    wr_set,
    wr_way,
    done_valid,
    done_idx,
    done_ok,
    done_lost,
    wake
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ROW_W = GRF_WAYS * GRF_TAG_W;
  localparam integer ENTRIES = GRF_SETS * GRF_WAYS;

  input clk;
  input rst_n;

  // Lookup of an issued store
  input sq_lkp_valid_t0;
  input [GRF_SQ_IDX_W-1:0] sq_lkp_idx_t0;
  input [GRF_LINE_ADDR_W-1:0] sq_lkp_line_t0;
  input [GRF_SSN_W-1:0] sq_lkp_ssn_t0;
  output dp_lkp_ready_t0;

  // Tag copy and the fill's tag write. A lookup waits while a write is
  // possible, which is known from registers, and only the write itself is
  // folded into the match.
  input tag_busy;
  input tag_block;
  input [GRF_SET_W-1:0] tag_wr_set;
  input [GRF_WAY_W-1:0] tag_wr_way;
  input [GRF_TAG_W-1:0] tag_wr_tag;
  output tag_rd_ce;
  output [GRF_SET_W-1:0] tag_rd_set;
  input [ROW_W-1:0] tag_row;

  input [ENTRIES*2-1:0] mesi_q;
  input [ENTRIES*GRF_WPRED_W-1:0] hash_q;

  input fill_valid;
  input [GRF_LINE_ADDR_W-1:0] fill_line_next;
  input [GRF_WAY_W-1:0] fill_way;
  input [1:0] fill_state;

  // Hint in t2
  output hint_valid;
  output [GRF_SQ_IDX_W-1:0] hint_idx;
  output reg hint_hit;
  output reg [GRF_WAY_W-1:0] hint_way;
  output reg hint_owned;

  // Ownership request on MSHR port 2 (t1)
  input sb_prb_valid;
  output mreq_valid;
  output [GRF_LINE_ADDR_W-1:0] mreq_line;
  output [GRF_SSN_W-1:0] mreq_ssn;

  // Drain
  input sb_drn_valid_d0;
  input [GRF_SB_IDX_W-1:0] sb_drn_idx_d0;
  input [GRF_LINE_ADDR_W-1:0] sb_drn_line_d0;
  input [GRF_WAY_W-1:0] sb_drn_way_d0;
  input [GRF_LINE_W-1:0] sb_drn_data_d0;
  input [GRF_LINE_BYTES-1:0] sb_drn_mask_d0;
  input sb_drn_chain_d0;
  input sb_rrb_valid_d0;
  input rrb_sb_grant_d0;
  output dp_drn_ready_d0;

  // Maintenance pipe banks of the next cycle and its pending state update
  input [GRF_BANKS-1:0] mp_bank_next;
  input mp_upd_valid_m2;
  input [GRF_SET_W-1:0] mp_upd_set_m2;
  input [GRF_WAY_W-1:0] mp_upd_way_m2;
  input [1:0] mp_upd_state_m2;

  // Snoop waiting to re-enter m0
  input hold_valid;
  input [GRF_LINE_ADDR_W-1:0] hold_line;

  // Released snoop of the drain's line not yet handed out
  input rrb_rel_drn_hit;

  // d1 for the snoop interlock
  output reg drn_valid_d1;
  output reg [GRF_LINE_ADDR_W-1:0] drn_line_d1;

  // d1 bank write
  output [GRF_BANKS-1:0] dr_bank;
  output [GRF_LINE_BYTES-1:0] dr_we_lane;
  output [GRF_DATA_ROW_W-1:0] dr_row;
  output [GRF_LINE_W-1:0] dr_wdata;

  // d1 state write, PLRU touch and first use
  output wr_valid;
  output [GRF_SET_W-1:0] wr_set;
  output [GRF_WAY_W-1:0] wr_way;

  // d2
  output done_valid;
  output [GRF_SB_IDX_W-1:0] done_idx;
  output done_ok;
  output done_lost;

  output [GRF_BANKS-1:0] wake;

  function [GRF_WPRED_W-1:0] hash_fold;
    input [GRF_TAG_W-1:0] tag;
    integer bit_index;
    begin
      hash_fold = {GRF_WPRED_W{1'b0}};
      for (bit_index = 0; bit_index < GRF_TAG_W; bit_index = bit_index + 1) begin
        hash_fold[bit_index%GRF_WPRED_W] = hash_fold[bit_index%GRF_WPRED_W] ^ tag[bit_index];
      end
    end
  endfunction

  integer way_index;

  // --------------------------------------------------------------------------
  // Lookup t0
  // --------------------------------------------------------------------------

  wire lkp_take = sq_lkp_valid_t0 && !tag_busy;

  assign dp_lkp_ready_t0 = !tag_busy;
  assign tag_rd_ce = lkp_take;
  assign tag_rd_set = sq_lkp_line_t0[GRF_SET_W-1:0];

  // --------------------------------------------------------------------------
  // Lookup t1
  // --------------------------------------------------------------------------

  reg                       lkp_valid_t1;
  reg [   GRF_SQ_IDX_W-1:0] lkp_idx_t1;
  reg [GRF_LINE_ADDR_W-1:0] lkp_line_t1;
  reg [       GRF_SETS-1:0] lkp_set_sel_t1;
  reg [      GRF_SSN_W-1:0] lkp_ssn_t1;
  reg                       lkp_ask_t1;

  // Committed stores waiting for ownership are older than every lookup, so a
  // lookup asks for an MSHR only while the SB offers no probe. Otherwise it
  // would take the MSHR that frees next, and the SB head would wait longer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_valid_t1 <= 1'b0;
      lkp_ask_t1   <= 1'b0;
    end else begin
      lkp_valid_t1 <= lkp_take;
      lkp_ask_t1   <= lkp_take && !sb_prb_valid;
    end
  end

  always @(posedge clk) begin
    if (lkp_take) begin
      lkp_idx_t1 <= sq_lkp_idx_t0;
      lkp_line_t1 <= sq_lkp_line_t0;
      lkp_set_sel_t1 <= {{(GRF_SETS - 1) {1'b0}}, 1'b1} << sq_lkp_line_t0[GRF_SET_W-1:0];
      lkp_ssn_t1 <= sq_lkp_ssn_t0;
    end
  end

  wire [GRF_SET_W-1:0] lkp_set_t1 = lkp_line_t1[GRF_SET_W-1:0];
  wire [GRF_TAG_W-1:0] lkp_tag_t1 = lkp_line_t1[GRF_LINE_ADDR_W-1:GRF_SET_W];
  reg [GRF_WAYS*2-1:0] lkp_mesi_row_t1;
  integer set_index;

  always @(*) begin
    lkp_mesi_row_t1 = {(GRF_WAYS * 2) {1'b0}};
    for (set_index = 0; set_index < GRF_SETS; set_index = set_index + 1) begin
      lkp_mesi_row_t1 = lkp_mesi_row_t1 | ({(GRF_WAYS * 2) {lkp_set_sel_t1[set_index]}} &
          mesi_q[set_index*GRF_WAYS*2+:GRF_WAYS*2]);
    end
  end
  reg [GRF_WAYS-1:0] lkp_match_t1;
  reg [GRF_WAYS-1:0] lkp_match_next_t1;
  reg lkp_owned_t1;

  // A tag written in t1 is folded into the match vector for t2
  always @(*) begin
    lkp_owned_t1 = 1'b0;
    for (way_index = 0; way_index < GRF_WAYS; way_index = way_index + 1) begin
      lkp_match_t1[way_index] = tag_row[way_index*GRF_TAG_W+:GRF_TAG_W] == lkp_tag_t1;
      lkp_match_next_t1[way_index] = lkp_match_t1[way_index];
      if (tag_block && tag_wr_set == lkp_set_t1 && tag_wr_way == way_index[GRF_WAY_W-1:0]) begin
        lkp_match_next_t1[way_index] = tag_wr_tag == lkp_tag_t1;
      end
      if (lkp_match_t1[way_index] && lkp_mesi_row_t1[way_index*2+:2] != GRF_MESI_I) begin
        lkp_owned_t1   = lkp_mesi_row_t1[way_index*2+:2] == GRF_MESI_E ||
            lkp_mesi_row_t1[way_index*2+:2] == GRF_MESI_M;
      end
    end
  end

  assign mreq_valid = lkp_ask_t1 && !lkp_owned_t1;
  assign mreq_line  = lkp_line_t1;
  assign mreq_ssn   = lkp_ssn_t1;

  // --------------------------------------------------------------------------
  // Lookup t2
  // --------------------------------------------------------------------------

  reg                    lkp_valid_t2;
  reg [GRF_SQ_IDX_W-1:0] lkp_idx_t2;
  reg [    GRF_SETS-1:0] lkp_set_sel_t2;
  reg                    lkp_fill_match_t2;
  reg [    GRF_WAYS-1:0] lkp_match_t2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_valid_t2 <= 1'b0;
    end else begin
      lkp_valid_t2 <= lkp_valid_t1;
    end
  end

  always @(posedge clk) begin
    if (lkp_valid_t1) begin
      lkp_idx_t2 <= lkp_idx_t1;
      lkp_set_sel_t2 <= lkp_set_sel_t1;
      lkp_fill_match_t2 <= fill_line_next == lkp_line_t1;
      lkp_match_t2 <= lkp_match_next_t1;
    end
  end

  reg [GRF_WAYS*2-1:0] lkp_mesi_row_t2;

  always @(*) begin
    lkp_mesi_row_t2 = {(GRF_WAYS * 2) {1'b0}};
    for (set_index = 0; set_index < GRF_SETS; set_index = set_index + 1) begin
      lkp_mesi_row_t2 = lkp_mesi_row_t2 | ({(GRF_WAYS * 2) {lkp_set_sel_t2[set_index]}} &
          mesi_q[set_index*GRF_WAYS*2+:GRF_WAYS*2]);
    end
  end

  // State is read again in t2 so that the hint is never older than the cycle
  // it is delivered in; a fill of the line in this cycle is folded in. The
  // fill's line is compared in t1, while it is still the line of m2.
  always @(*) begin
    hint_hit   = 1'b0;
    hint_way   = {GRF_WAY_W{1'b0}};
    hint_owned = 1'b0;
    for (way_index = GRF_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
      if (lkp_match_t2[way_index] && lkp_mesi_row_t2[way_index*2+:2] != GRF_MESI_I) begin
        hint_hit = 1'b1;
        hint_way = way_index[GRF_WAY_W-1:0];
        hint_owned = lkp_mesi_row_t2[way_index*2+:2] == GRF_MESI_E ||
            lkp_mesi_row_t2[way_index*2+:2] == GRF_MESI_M;
      end
    end
    if (fill_valid && lkp_fill_match_t2) begin
      hint_hit   = 1'b1;
      hint_way   = fill_way;
      hint_owned = fill_state == GRF_MESI_E || fill_state == GRF_MESI_M;
    end
  end

  assign hint_valid = lkp_valid_t2;
  assign hint_idx   = lkp_idx_t2;

  // --------------------------------------------------------------------------
  // Drain d0
  // --------------------------------------------------------------------------

  reg [GRF_BANKS-1:0] drn_banks_d0;
  integer bank_index;

  always @(*) begin
    for (bank_index = 0; bank_index < GRF_BANKS; bank_index = bank_index + 1) begin
      drn_banks_d0[bank_index] = |sb_drn_mask_d0[bank_index*GRF_LANES+:GRF_LANES];
    end
  end

  // The maintenance pipe's banks of the next cycle are known now, so a drain
  // is taken only when its d1 write cannot meet them.
  wire drn_bank_free_d0 = !(|(drn_banks_d0 & mp_bank_next));
  wire drn_meets_hold_d0 = hold_valid && hold_line == sb_drn_line_d0;

  // A drain to the line of a released snoop waits until the snoop is handed
  // to m0. Taken into d1, it would meet the snoop in m1 and send it round
  // again past its answer bound. The RRB finds the match in its registered
  // SB-entry line matches, so no line compare sits on this path.
  wire drn_meets_rel_d0 = rrb_rel_drn_hit;

  assign dp_drn_ready_d0 = drn_bank_free_d0 && !drn_meets_hold_d0 && !drn_meets_rel_d0;

  wire drn_take_d0 = sb_drn_valid_d0 && dp_drn_ready_d0 && (!sb_rrb_valid_d0 || rrb_sb_grant_d0);

  assign wake = drn_take_d0 ? drn_banks_d0 : {GRF_BANKS{1'b0}};

  // --------------------------------------------------------------------------
  // Drain d1
  // --------------------------------------------------------------------------

  reg                      drn_chain_d1;
  reg [  GRF_SB_IDX_W-1:0] drn_idx_d1;
  reg [     GRF_WAY_W-1:0] drn_way_d1;
  reg [    GRF_LINE_W-1:0] drn_data_d1;
  reg [GRF_LINE_BYTES-1:0] drn_mask_d1;
  reg [     GRF_BANKS-1:0] drn_banks_d1;
  reg [   GRF_WPRED_W-1:0] drn_hash_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_valid_d1 <= 1'b0;
      drn_chain_d1 <= 1'b0;
    end else begin
      drn_valid_d1 <= drn_take_d0;
      drn_chain_d1 <= drn_take_d0 && sb_drn_chain_d0;
    end
  end

  // The payload follows the SB's offer, so the late take decision does not
  // enable the line-wide data register.
  always @(posedge clk) begin
    if (sb_drn_valid_d0) begin
      drn_idx_d1   <= sb_drn_idx_d0;
      drn_line_d1  <= sb_drn_line_d0;
      drn_way_d1   <= sb_drn_way_d0;
      drn_data_d1  <= sb_drn_data_d0;
      drn_mask_d1  <= sb_drn_mask_d0;
      drn_banks_d1 <= drn_banks_d0;
      drn_hash_d1  <= hash_fold(sb_drn_line_d0[GRF_LINE_ADDR_W-1:GRF_SET_W]);
    end
  end

  wire [GRF_SET_W-1:0] drn_set_d1 = drn_line_d1[GRF_SET_W-1:0];
  wire [1:0] drn_flop_state_d1 = mesi_q[{drn_set_d1, drn_way_d1}*2+:2];
  wire drn_bypass_d1 = mp_upd_valid_m2 && mp_upd_set_m2 == drn_set_d1 && mp_upd_way_m2 == drn_way_d1;
  wire [1:0] drn_state_d1 = drn_bypass_d1 ? mp_upd_state_m2 : drn_flop_state_d1;

  // The hash check catches a hint whose way now holds another line
  wire drn_same_line_d1 = hash_q[{drn_set_d1, drn_way_d1}*GRF_WPRED_W+:GRF_WPRED_W] == drn_hash_d1;
  wire drn_owned_d1 = (drn_state_d1 == GRF_MESI_E || drn_state_d1 == GRF_MESI_M) && drn_same_line_d1;

  // A chained drain follows the drain now in d2 and is cancelled with it, so
  // that no younger in-order store is written ahead of an older one.
  wire drn_cancelled_d2;
  wire drn_chain_cancel_d1 = drn_chain_d1 && drn_cancelled_d2;
  wire drn_write_d1 = drn_valid_d1 && drn_owned_d1 && !drn_chain_cancel_d1;


  assign dr_bank = drn_valid_d1 ? drn_banks_d1 : {GRF_BANKS{1'b0}};
  assign dr_we_lane = drn_write_d1 ? drn_mask_d1 : {GRF_LINE_BYTES{1'b0}};
  assign dr_row = {drn_way_d1, drn_set_d1};
  assign dr_wdata = drn_data_d1;

  assign wr_valid = drn_write_d1;
  assign wr_set = drn_set_d1;
  assign wr_way = drn_way_d1;

  // --------------------------------------------------------------------------
  // Drain d2
  // --------------------------------------------------------------------------

  reg                    drn_valid_d2;
  reg                    drn_ok_d2;
  reg                    drn_lost_d2;
  reg [GRF_SB_IDX_W-1:0] drn_idx_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_valid_d2 <= 1'b0;
      drn_ok_d2    <= 1'b0;
      drn_lost_d2  <= 1'b0;
    end else begin
      drn_valid_d2 <= drn_valid_d1;
      drn_ok_d2    <= drn_write_d1;
      drn_lost_d2  <= drn_valid_d1 && !drn_owned_d1;
    end
  end

  assign drn_cancelled_d2 = drn_valid_d2 && !drn_ok_d2;

  always @(posedge clk) begin
    if (drn_valid_d1) begin
      drn_idx_d2 <= drn_idx_d1;
    end
  end

  assign done_valid = drn_valid_d2;
  assign done_idx = drn_idx_d2;
  assign done_ok = drn_ok_d2;
  assign done_lost = drn_lost_d2;

endmodule
