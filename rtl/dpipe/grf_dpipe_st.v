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
    fill_line,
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
    m2_upd_valid,
    m2_upd_set,
    m2_upd_way,
    m2_upd_state,
    hold_valid,
    hold_line,
    d1_valid,
    d1_line,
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

  input wire clk;
  input wire rst_n;

  // Lookup of an issued store
  input wire sq_lkp_valid_t0;
  input wire [GRF_SQ_IDX_W-1:0] sq_lkp_idx_t0;
  input wire [GRF_LINE_ADDR_W-1:0] sq_lkp_line_t0;
  input wire [GRF_SSN_W-1:0] sq_lkp_ssn_t0;
  output wire dp_lkp_ready_t0;

  // Tag copy and the fill's tag write
  input wire tag_block;
  input wire [GRF_SET_W-1:0] tag_wr_set;
  input wire [GRF_WAY_W-1:0] tag_wr_way;
  input wire [GRF_TAG_W-1:0] tag_wr_tag;
  output wire tag_rd_ce;
  output wire [GRF_SET_W-1:0] tag_rd_set;
  input wire [ROW_W-1:0] tag_row;

  input wire [ENTRIES*2-1:0] mesi_q;
  input wire [ENTRIES*GRF_WPRED_W-1:0] hash_q;

  input wire fill_valid;
  input wire [GRF_LINE_ADDR_W-1:0] fill_line;
  input wire [GRF_WAY_W-1:0] fill_way;
  input wire [1:0] fill_state;

  // Hint in t2
  output wire hint_valid;
  output wire [GRF_SQ_IDX_W-1:0] hint_idx;
  output reg hint_hit;
  output reg [GRF_WAY_W-1:0] hint_way;
  output reg hint_owned;

  // Ownership request on MSHR port 2 (t1)
  input wire sb_prb_valid;
  output wire mreq_valid;
  output wire [GRF_LINE_ADDR_W-1:0] mreq_line;
  output wire [GRF_SSN_W-1:0] mreq_ssn;

  // Drain
  input wire sb_drn_valid_d0;
  input wire [GRF_SB_IDX_W-1:0] sb_drn_idx_d0;
  input wire [GRF_LINE_ADDR_W-1:0] sb_drn_line_d0;
  input wire [GRF_WAY_W-1:0] sb_drn_way_d0;
  input wire [GRF_LINE_W-1:0] sb_drn_data_d0;
  input wire [GRF_LINE_BYTES-1:0] sb_drn_mask_d0;
  input wire sb_drn_chain_d0;
  input wire sb_rrb_valid_d0;
  input wire rrb_sb_grant_d0;
  output wire dp_drn_ready_d0;

  // Maintenance pipe banks of the next cycle and its pending state update
  input wire [GRF_BANKS-1:0] mp_bank_next;
  input wire m2_upd_valid;
  input wire [GRF_SET_W-1:0] m2_upd_set;
  input wire [GRF_WAY_W-1:0] m2_upd_way;
  input wire [1:0] m2_upd_state;

  // Snoop waiting to re-enter m0
  input wire hold_valid;
  input wire [GRF_LINE_ADDR_W-1:0] hold_line;

  // d1 for the snoop interlock
  output wire d1_valid;
  output wire [GRF_LINE_ADDR_W-1:0] d1_line;

  // d1 bank write
  output wire [GRF_BANKS-1:0] dr_bank;
  output wire [GRF_LINE_BYTES-1:0] dr_we_lane;
  output wire [GRF_DATA_ROW_W-1:0] dr_row;
  output wire [GRF_LINE_W-1:0] dr_wdata;

  // d1 state write, PLRU touch and first use
  output wire wr_valid;
  output wire [GRF_SET_W-1:0] wr_set;
  output wire [GRF_WAY_W-1:0] wr_way;

  // d2
  output wire done_valid;
  output wire [GRF_SB_IDX_W-1:0] done_idx;
  output wire done_ok;
  output wire done_lost;

  output wire [GRF_BANKS-1:0] wake;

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

  wire lkp_take = sq_lkp_valid_t0 && !tag_block;

  assign dp_lkp_ready_t0 = !tag_block;
  assign tag_rd_ce = lkp_take;
  assign tag_rd_set = sq_lkp_line_t0[GRF_SET_W-1:0];

  // --------------------------------------------------------------------------
  // Lookup t1
  // --------------------------------------------------------------------------

  reg                       t1_valid;
  reg [   GRF_SQ_IDX_W-1:0] t1_idx;
  reg [GRF_LINE_ADDR_W-1:0] t1_line;
  reg [      GRF_SSN_W-1:0] t1_ssn;
  reg                       t1_ask;

  // Committed stores waiting for ownership are older than every lookup, so a
  // lookup asks for an MSHR only while the SB offers no probe. Otherwise it
  // would take the MSHR that frees next, and the SB head would wait longer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t1_ask   <= 1'b0;
    end else begin
      t1_valid <= lkp_take;
      t1_ask   <= lkp_take && !sb_prb_valid;
    end
  end

  always @(posedge clk) begin
    if (lkp_take) begin
      t1_idx  <= sq_lkp_idx_t0;
      t1_line <= sq_lkp_line_t0;
      t1_ssn  <= sq_lkp_ssn_t0;
    end
  end

  wire [GRF_SET_W-1:0] t1_set = t1_line[GRF_SET_W-1:0];
  wire [GRF_TAG_W-1:0] t1_tag = t1_line[GRF_LINE_ADDR_W-1:GRF_SET_W];
  wire [GRF_WAYS*2-1:0] t1_mesi_row = mesi_q[t1_set*GRF_WAYS*2+:GRF_WAYS*2];
  reg [GRF_WAYS-1:0] t1_match;
  reg [GRF_WAYS-1:0] t1_match_next;
  reg t1_owned;

  // A tag written in t1 is folded into the match vector for t2
  always @(*) begin
    t1_owned = 1'b0;
    for (way_index = 0; way_index < GRF_WAYS; way_index = way_index + 1) begin
      t1_match[way_index] = tag_row[way_index*GRF_TAG_W+:GRF_TAG_W] == t1_tag;
      t1_match_next[way_index] = t1_match[way_index];
      if (tag_block && tag_wr_set == t1_set && tag_wr_way == way_index[GRF_WAY_W-1:0]) begin
        t1_match_next[way_index] = tag_wr_tag == t1_tag;
      end
      if (t1_match[way_index] && t1_mesi_row[way_index*2+:2] != GRF_MESI_I) begin
        t1_owned   = t1_mesi_row[way_index*2+:2] == GRF_MESI_E ||
            t1_mesi_row[way_index*2+:2] == GRF_MESI_M;
      end
    end
  end

  assign mreq_valid = t1_ask && !t1_owned;
  assign mreq_line  = t1_line;
  assign mreq_ssn   = t1_ssn;

  // --------------------------------------------------------------------------
  // Lookup t2
  // --------------------------------------------------------------------------

  reg                       t2_valid;
  reg [   GRF_SQ_IDX_W-1:0] t2_idx;
  reg [GRF_LINE_ADDR_W-1:0] t2_line;
  reg [       GRF_WAYS-1:0] t2_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid <= 1'b0;
    end else begin
      t2_valid <= t1_valid;
    end
  end

  always @(posedge clk) begin
    if (t1_valid) begin
      t2_idx   <= t1_idx;
      t2_line  <= t1_line;
      t2_match <= t1_match_next;
    end
  end

  wire [ GRF_SET_W-1:0] t2_set = t2_line[GRF_SET_W-1:0];
  wire [GRF_WAYS*2-1:0] t2_mesi_row = mesi_q[t2_set*GRF_WAYS*2+:GRF_WAYS*2];

  // State is read again in t2 so that the hint is never older than the cycle
  // it is delivered in; a fill of the line in this cycle is folded in.
  always @(*) begin
    hint_hit   = 1'b0;
    hint_way   = {GRF_WAY_W{1'b0}};
    hint_owned = 1'b0;
    for (way_index = GRF_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
      if (t2_match[way_index] && t2_mesi_row[way_index*2+:2] != GRF_MESI_I) begin
        hint_hit = 1'b1;
        hint_way = way_index[GRF_WAY_W-1:0];
        hint_owned = t2_mesi_row[way_index*2+:2] == GRF_MESI_E ||
            t2_mesi_row[way_index*2+:2] == GRF_MESI_M;
      end
    end
    if (fill_valid && fill_line == t2_line) begin
      hint_hit   = 1'b1;
      hint_way   = fill_way;
      hint_owned = fill_state == GRF_MESI_E || fill_state == GRF_MESI_M;
    end
  end

  assign hint_valid = t2_valid;
  assign hint_idx   = t2_idx;

  // --------------------------------------------------------------------------
  // Drain d0
  // --------------------------------------------------------------------------

  reg [GRF_BANKS-1:0] d0_banks;
  integer bank_index;

  always @(*) begin
    for (bank_index = 0; bank_index < GRF_BANKS; bank_index = bank_index + 1) begin
      d0_banks[bank_index] = |sb_drn_mask_d0[bank_index*GRF_LANES+:GRF_LANES];
    end
  end

  // The maintenance pipe's banks of the next cycle are known now, so a drain
  // is taken only when its d1 write cannot meet them.
  assign dp_drn_ready_d0 = !(|(d0_banks & mp_bank_next)) &&
      !(hold_valid && hold_line == sb_drn_line_d0);

  wire d0_take = sb_drn_valid_d0 && dp_drn_ready_d0 && (!sb_rrb_valid_d0 || rrb_sb_grant_d0);

  assign wake = d0_take ? d0_banks : {GRF_BANKS{1'b0}};

  // --------------------------------------------------------------------------
  // Drain d1
  // --------------------------------------------------------------------------

  reg                       d1_valid_q;
  reg                       d1_chain;
  reg [   GRF_SB_IDX_W-1:0] d1_idx;
  reg [GRF_LINE_ADDR_W-1:0] d1_line_q;
  reg [      GRF_WAY_W-1:0] d1_way;
  reg [     GRF_LINE_W-1:0] d1_data;
  reg [ GRF_LINE_BYTES-1:0] d1_mask;
  reg [      GRF_BANKS-1:0] d1_banks;
  reg [    GRF_WPRED_W-1:0] d1_hash;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d1_chain   <= 1'b0;
    end else begin
      d1_valid_q <= d0_take;
      d1_chain   <= d0_take && sb_drn_chain_d0;
    end
  end

  always @(posedge clk) begin
    if (d0_take) begin
      d1_idx    <= sb_drn_idx_d0;
      d1_line_q <= sb_drn_line_d0;
      d1_way    <= sb_drn_way_d0;
      d1_data   <= sb_drn_data_d0;
      d1_mask   <= sb_drn_mask_d0;
      d1_banks  <= d0_banks;
      d1_hash   <= hash_fold(sb_drn_line_d0[GRF_LINE_ADDR_W-1:GRF_SET_W]);
    end
  end

  wire [GRF_SET_W-1:0] d1_set = d1_line_q[GRF_SET_W-1:0];
  wire [1:0] d1_flop_state = mesi_q[{d1_set, d1_way}*2+:2];
  wire d1_bypass = m2_upd_valid && m2_upd_set == d1_set && m2_upd_way == d1_way;
  wire [1:0] d1_state = d1_bypass ? m2_upd_state : d1_flop_state;

  // The hash check catches a hint whose way now holds another line
  wire d1_same_line = hash_q[{d1_set, d1_way}*GRF_WPRED_W+:GRF_WPRED_W] == d1_hash;
  wire d1_owned = (d1_state == GRF_MESI_E || d1_state == GRF_MESI_M) && d1_same_line;

  // A chained drain follows the drain now in d2 and is cancelled with it, so
  // that no younger in-order store is written ahead of an older one.
  wire d2_cancelled;
  wire d1_chain_cancel = d1_chain && d2_cancelled;
  wire d1_write = d1_valid_q && d1_owned && !d1_chain_cancel;

  assign d1_valid = d1_valid_q;
  assign d1_line = d1_line_q;

  assign dr_bank = d1_valid_q ? d1_banks : {GRF_BANKS{1'b0}};
  assign dr_we_lane = d1_write ? d1_mask : {GRF_LINE_BYTES{1'b0}};
  assign dr_row = {d1_way, d1_set};
  assign dr_wdata = d1_data;

  assign wr_valid = d1_write;
  assign wr_set = d1_set;
  assign wr_way = d1_way;

  // --------------------------------------------------------------------------
  // Drain d2
  // --------------------------------------------------------------------------

  reg                    d2_valid;
  reg                    d2_ok;
  reg                    d2_lost;
  reg [GRF_SB_IDX_W-1:0] d2_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
      d2_ok    <= 1'b0;
      d2_lost  <= 1'b0;
    end else begin
      d2_valid <= d1_valid_q;
      d2_ok    <= d1_write;
      d2_lost  <= d1_valid_q && !d1_owned;
    end
  end

  assign d2_cancelled = d2_valid && !d2_ok;

  always @(posedge clk) begin
    if (d1_valid_q) begin
      d2_idx <= d1_idx;
    end
  end

  assign done_valid = d2_valid;
  assign done_idx = d2_idx;
  assign done_ok = d2_ok;
  assign done_lost = d2_lost;

endmodule
