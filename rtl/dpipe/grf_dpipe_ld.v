// ============================================================================
// grf_dpipe_ld.v : one load pipe, stages s0 to s3
// ============================================================================

module grf_dpipe_ld (
    clk,
    rst_n,
    regs_en_waypred,
    ld_valid_s0,
    ld_idx_s0,
    ld_rob_s0,
    flush_valid,
    flush_rob,
    ld_addr_s0,
    ld_size_s0,
    ld_signed_s0,
    ld_ptr_s0,
    ld_way_known_s0,
    ld_way_s0,
    ld_oldest_s0,
    tag_block,
    tag_rd_ce,
    tag_rd_set,
    tag_row,
    mesi_q,
    hash_q,
    bank_req,
    bank_sel,
    bank_row,
    bank_gnt,
    bank_rdata,
    fwd_valid_s1,
    fwd_dw_addr_s1,
    fwd_mask_s1,
    fwd_ptr_s1,
    sq_fwd_mask_s2,
    sq_fwd_data_s2,
    sq_fwd_partial_s2,
    sq_fwd_nodata_s2,
    sq_fwd_wait_idx_s2,
    sq_fwd_ssn_s2,
    sb_fwd_mask_s2,
    sb_fwd_data_s2,
    snoop_lost_valid,
    snoop_lost_line,
    evict_valid,
    evict_set,
    evict_way,
    fill_valid,
    fill_line,
    mreq_valid,
    mreq_line,
    mreq_oldest,
    mrsp_valid,
    mrsp_ok,
    mrsp_idx,
    mrsp_hazard,
    use_valid,
    use_set,
    use_way,
    use_fresh,
    alt_valid,
    alt_rob,
    alt_idx,
    alt_data,
    alt_ready,
    res_valid,
    res_idx,
    res_kind,
    res_cause,
    res_exc,
    res_way,
    res_hit,
    res_mshr,
    res_sq_idx,
    res_fwd,
    res_fwd_ssn,
    train_valid,
    train_addr,
    train_miss,
    data_valid,
    data_rob,
    data_idx,
    data,
    ev_mispred,
    ev_hit,
    wake_valid,
    wake_bank
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ROW_W = GRF_WAYS * GRF_TAG_W;
  localparam integer ENTRIES = GRF_SETS * GRF_WAYS;
  localparam integer OFF_W = 3;

  input clk;
  input rst_n;
  input regs_en_waypred;

  // s0 from the LQ
  input ld_valid_s0;
  input [GRF_LQ_IDX_W-1:0] ld_idx_s0;
  input [GRF_ROB_TAG_W-1:0] ld_rob_s0;
  input flush_valid;
  input [GRF_ROB_TAG_W-1:0] flush_rob;
  input [GRF_PA_W-1:0] ld_addr_s0;
  input [1:0] ld_size_s0;
  input ld_signed_s0;
  input [GRF_SSN_W-1:0] ld_ptr_s0;
  input ld_way_known_s0;
  input [GRF_WAY_W-1:0] ld_way_s0;
  input ld_oldest_s0;

  // Tag copy of this pipe
  input tag_block;
  output tag_rd_ce;
  output [GRF_SET_W-1:0] tag_rd_set;
  input [ROW_W-1:0] tag_row;

  input [ENTRIES*2-1:0] mesi_q;
  input [ENTRIES*GRF_WPRED_W-1:0] hash_q;

  // Data bank request in s1, data in s2
  output bank_req;
  output [GRF_BANK_W-1:0] bank_sel;
  output [GRF_DATA_ROW_W-1:0] bank_row;
  input bank_gnt;
  input [GRF_LINE_W-1:0] bank_rdata;

  // Forwarding
  output fwd_valid_s1;
  output [GRF_DW_ADDR_W-1:0] fwd_dw_addr_s1;
  output [GRF_DW_BYTES-1:0] fwd_mask_s1;
  output [GRF_SSN_W-1:0] fwd_ptr_s1;
  input [GRF_DW_BYTES-1:0] sq_fwd_mask_s2;
  input [GRF_DATA_W-1:0] sq_fwd_data_s2;
  input sq_fwd_partial_s2;
  input sq_fwd_nodata_s2;
  input [GRF_SQ_IDX_W-1:0] sq_fwd_wait_idx_s2;
  input [GRF_SSN_W-1:0] sq_fwd_ssn_s2;
  input [GRF_DW_BYTES-1:0] sb_fwd_mask_s2;
  input [GRF_DATA_W-1:0] sb_fwd_data_s2;

  // Broadcasts that overtake a load between its read and its result
  input snoop_lost_valid;
  input [GRF_LINE_ADDR_W-1:0] snoop_lost_line;
  input evict_valid;
  input [GRF_SET_W-1:0] evict_set;
  input [GRF_WAY_W-1:0] evict_way;
  input fill_valid;
  input [GRF_LINE_ADDR_W-1:0] fill_line;

  // MSHR port
  output mreq_valid;
  output [GRF_LINE_ADDR_W-1:0] mreq_line;
  output mreq_oldest;
  input mrsp_valid;
  input mrsp_ok;
  input [GRF_MSHR_IDX_W-1:0] mrsp_idx;
  input mrsp_hazard;

  // Cache hit in s2, for PLRU and fresh-line markers
  output use_valid;
  output [GRF_SET_W-1:0] use_set;
  output [GRF_WAY_W-1:0] use_way;
  input use_fresh;

  // Device load data for the result port
  input alt_valid;
  input [GRF_ROB_TAG_W-1:0] alt_rob;
  input [GRF_LQ_IDX_W-1:0] alt_idx;
  input [GRF_DATA_W-1:0] alt_data;
  output alt_ready;

  // s3 result
  output res_valid;
  output [GRF_LQ_IDX_W-1:0] res_idx;
  output [1:0] res_kind;
  output [2:0] res_cause;
  output [1:0] res_exc;
  output [GRF_WAY_W-1:0] res_way;
  output res_hit;
  output [GRF_MSHR_IDX_W-1:0] res_mshr;
  output [GRF_SQ_IDX_W-1:0] res_sq_idx;
  output res_fwd;
  output [GRF_SSN_W-1:0] res_fwd_ssn;
  output train_valid;
  output [GRF_PA_W-1:0] train_addr;
  output train_miss;
  output data_valid;
  output [GRF_ROB_TAG_W-1:0] data_rob;
  output [GRF_LQ_IDX_W-1:0] data_idx;
  output [GRF_DATA_W-1:0] data;
  output ev_mispred;
  output ev_hit;

  output wake_valid;
  output [GRF_BANK_W-1:0] wake_bank;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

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

  function [GRF_WAY_W-1:0] first_way;
    input [GRF_WAYS-1:0] ways;
    integer candidate;
    begin
      first_way = {GRF_WAY_W{1'b0}};
      for (candidate = GRF_WAYS - 1; candidate >= 0; candidate = candidate - 1) begin
        if (ways[candidate]) begin
          first_way = candidate[GRF_WAY_W-1:0];
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // s0
  // --------------------------------------------------------------------------

  reg  [GRF_DW_BYTES-1:0] size_mask_s0;
  wire [   OFF_W-1:0] offset_s0 = ld_addr_s0[OFF_W-1:0];
  wire [2*GRF_DW_BYTES-1:0] span_s0 = {{GRF_DW_BYTES{1'b0}}, size_mask_s0} << offset_s0;
  wire misalign_s0 = |span_s0[2*GRF_DW_BYTES-1:GRF_DW_BYTES];
  wire [GRF_SET_W-1:0] set_s0 = ld_addr_s0[GRF_LINE_OFF_W+:GRF_SET_W];
  wire [GRF_SETS-1:0] set_sel_s0 = {{(GRF_SETS - 1) {1'b0}}, 1'b1} << set_s0;

  always @(*) begin
    case (ld_size_s0)
      GRF_SIZE_B: size_mask_s0 = 8'h01;
      GRF_SIZE_H: size_mask_s0 = 8'h03;
      GRF_SIZE_W: size_mask_s0 = 8'h0F;
      default:    size_mask_s0 = 8'hFF;
    endcase
  end

  // A misaligned load still reads its tags and wakes its bank, which keeps
  // the size decode off the macro enable and the clock gates.
  assign tag_rd_ce  = ld_valid_s0;
  assign tag_rd_set = set_s0;
  assign wake_valid = ld_valid_s0;
  assign wake_bank  = ld_addr_s0[OFF_W+:GRF_BANK_W];

  // --------------------------------------------------------------------------
  // Flush of loads in flight
  // --------------------------------------------------------------------------

  // A load removed by a flush must not return data from the cycle after the
  // flush is applied, because its LQ index and ROB tag can be given to a new
  // load from then on. Live ROB tags lie within half the tag space, so a load
  // is at or after the flush tag exactly when their difference has a clear top
  // bit.
  function automatic removed;
    input [GRF_ROB_TAG_W-1:0] rob;
    reg [GRF_ROB_TAG_W-1:0] distance;
    begin
      distance = rob - flush_rob;
      removed  = flush_valid && !distance[GRF_ROB_TAG_W-1];
    end
  endfunction

  // A flush applied in the load's s0 cycle is checked in s1 from registered
  // copies, which keeps the ROB tag of the issue port off the flush compare.
  reg                     flush_valid_q;
  reg [GRF_ROB_TAG_W-1:0] flush_rob_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
    end else begin
      flush_valid_q <= flush_valid;
    end
  end

  always @(posedge clk) begin
    flush_rob_q <= flush_rob;
  end

  // --------------------------------------------------------------------------
  // s1
  // --------------------------------------------------------------------------

  reg                     ld_valid_s1;
  reg [ GRF_LQ_IDX_W-1:0] ld_idx_s1;
  reg [GRF_ROB_TAG_W-1:0] ld_rob_s1;
  reg [     GRF_PA_W-1:0] ld_addr_s1;
  reg [              1:0] ld_size_s1;
  reg                     ld_signed_s1;
  reg [    GRF_SSN_W-1:0] ld_ptr_s1;
  reg                     ld_way_known_s1;
  reg [    GRF_WAY_W-1:0] ld_way_s1;
  reg                     ld_oldest_s1;
  reg [ GRF_DW_BYTES-1:0] ld_mask_s1;
  reg                     ld_misalign_s1;
  reg                     ld_tag_block_s1;
  reg [  GRF_WPRED_W-1:0] ld_hash_s1;
  reg [     GRF_SETS-1:0] ld_set_sel_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_s1 <= 1'b0;
    end else begin
      ld_valid_s1 <= ld_valid_s0;
    end
  end

  // The payload is taken in every cycle, because nothing reads it while
  // ld_valid_s1 is low, and the issue valid arrives late.
  always @(posedge clk) begin
    ld_idx_s1       <= ld_idx_s0;
    ld_rob_s1       <= ld_rob_s0;
    ld_addr_s1      <= ld_addr_s0;
    ld_size_s1      <= ld_size_s0;
    ld_signed_s1    <= ld_signed_s0;
    ld_ptr_s1       <= ld_ptr_s0;
    ld_way_known_s1 <= ld_way_known_s0;
    ld_way_s1       <= ld_way_s0;
    ld_oldest_s1    <= ld_oldest_s0;
    ld_mask_s1      <= span_s0[GRF_DW_BYTES-1:0];
    ld_misalign_s1  <= misalign_s0;
    ld_tag_block_s1 <= tag_block;
    ld_hash_s1      <= hash_fold(ld_addr_s0[GRF_TAG_LSB+:GRF_TAG_W]);
    ld_set_sel_s1   <= set_sel_s0;
  end

  wire [GRF_ROB_TAG_W-1:0] ld_flush_distance_s1 = ld_rob_s1 - flush_rob_q;
  wire ld_flushed_s1 = flush_valid_q && !ld_flush_distance_s1[GRF_ROB_TAG_W-1];
  wire [GRF_SET_W-1:0] ld_set_s1 = ld_addr_s1[GRF_LINE_OFF_W+:GRF_SET_W];
  wire [GRF_LINE_ADDR_W-1:0] ld_line_s1 = ld_addr_s1[GRF_PA_W-1:GRF_LINE_OFF_W];
  wire [OFF_W-1:0] ld_offset_s1 = ld_addr_s1[OFF_W-1:0];

  // State and hashes of the set, read together with a one-hot set select
  reg [GRF_WAYS*2-1:0] ld_mesi_row_s1;
  reg [GRF_WAYS*GRF_WPRED_W-1:0] ld_hash_row_s1;
  integer set_index;

  always @(*) begin
    ld_mesi_row_s1 = {(GRF_WAYS * 2) {1'b0}};
    ld_hash_row_s1 = {(GRF_WAYS * GRF_WPRED_W) {1'b0}};
    for (set_index = 0; set_index < GRF_SETS; set_index = set_index + 1) begin
      ld_mesi_row_s1 = ld_mesi_row_s1 | ({(GRF_WAYS * 2) {ld_set_sel_s1[set_index]}} &
          mesi_q[set_index*GRF_WAYS*2+:GRF_WAYS*2]);
      ld_hash_row_s1 = ld_hash_row_s1 | ({(GRF_WAYS * GRF_WPRED_W) {ld_set_sel_s1[set_index]}} &
          hash_q[set_index*GRF_WAYS*GRF_WPRED_W+:GRF_WAYS*GRF_WPRED_W]);
    end
  end

  reg [GRF_WAYS-1:0] ld_way_valid_s1;
  reg [GRF_WAYS-1:0] ld_tag_match_s1;
  reg [GRF_WAYS-1:0] ld_hash_match_s1;
  integer way_index;

  always @(*) begin
    for (way_index = 0; way_index < GRF_WAYS; way_index = way_index + 1) begin
      ld_way_valid_s1[way_index] = ld_mesi_row_s1[way_index*2+:2] != GRF_MESI_I;
      ld_tag_match_s1[way_index] = tag_row[way_index*GRF_TAG_W+:GRF_TAG_W] ==
          ld_addr_s1[GRF_TAG_LSB+:GRF_TAG_W];
      ld_hash_match_s1[way_index] = ld_way_valid_s1[way_index] &&
          ld_hash_row_s1[way_index*GRF_WPRED_W+:GRF_WPRED_W] == ld_hash_s1;
    end
  end

  // Way prediction picks the row read at the end of s1. The tag compare runs
  // beside it and is checked against the prediction in s2, because the tag
  // macro output is too late for the data macro address.
  wire ld_hit_any_hash_s1 = |ld_hash_match_s1;
  wire ld_pred_ok_s1 = ld_way_known_s1 || (regs_en_waypred && ld_hit_any_hash_s1);
  wire [GRF_WAY_W-1:0] ld_pred_way_s1 = ld_way_known_s1 ? ld_way_s1 : first_way(ld_hash_match_s1);
  wire [GRF_WAYS-1:0] ld_hit_ways_s1 = ld_tag_match_s1 & ld_way_valid_s1;
  wire [GRF_WAY_W-1:0] ld_hit_way_s1 = first_way(ld_hit_ways_s1);
  wire ld_way_right_s1 = ld_pred_ok_s1 && ld_pred_way_s1 == ld_hit_way_s1;

  assign bank_req = ld_valid_s1 && !ld_misalign_s1 && !ld_tag_block_s1 && ld_pred_ok_s1;
  assign bank_sel = ld_addr_s1[OFF_W+:GRF_BANK_W];
  assign bank_row = {ld_pred_way_s1, ld_set_s1};

  assign fwd_valid_s1 = ld_valid_s1 && !ld_misalign_s1;
  assign fwd_dw_addr_s1 = ld_addr_s1[GRF_PA_W-1:OFF_W];
  assign fwd_mask_s1 = ld_mask_s1;
  assign fwd_ptr_s1 = ld_ptr_s1;

  // An eviction of the set is matched by way against the load's own tag hit
  wire ld_evicted_s1 = evict_valid && evict_set == ld_set_s1 && ld_hit_ways_s1[evict_way];
  wire ld_overtaken_s1 = (snoop_lost_valid && snoop_lost_line == ld_line_s1) || ld_evicted_s1 ||
      (fill_valid && fill_line == ld_line_s1);

  // Byte selects of the alignment, one-hot so that s2 needs no shifter
  reg [GRF_DW_BYTES*GRF_DW_BYTES-1:0] ld_byte_sel_s1;
  reg [GRF_DW_BYTES-1:0] ld_sign_sel_s1;
  reg [GRF_DW_BYTES-1:0] ld_sign_fill_s1;
  reg [OFF_W:0] ld_bytes_s1;
  integer out_byte;
  integer in_byte;

  always @(*) begin
    case (ld_size_s1)
      GRF_SIZE_B: ld_bytes_s1 = 4'd1;
      GRF_SIZE_H: ld_bytes_s1 = 4'd2;
      GRF_SIZE_W: ld_bytes_s1 = 4'd4;
      default:    ld_bytes_s1 = 4'd8;
    endcase
    for (out_byte = 0; out_byte < GRF_DW_BYTES; out_byte = out_byte + 1) begin
      ld_sign_fill_s1[out_byte] = ld_signed_s1 && out_byte[OFF_W:0] >= ld_bytes_s1;
      for (in_byte = 0; in_byte < GRF_DW_BYTES; in_byte = in_byte + 1) begin
        ld_byte_sel_s1[out_byte*GRF_DW_BYTES+in_byte] = out_byte[OFF_W:0] < ld_bytes_s1 &&
            in_byte[OFF_W:0] == {1'b0, ld_offset_s1} + out_byte[OFF_W:0];
      end
    end
    for (in_byte = 0; in_byte < GRF_DW_BYTES; in_byte = in_byte + 1) begin
      ld_sign_sel_s1[in_byte] = ld_signed_s1 &&
          in_byte[OFF_W:0] == {1'b0, ld_offset_s1} + ld_bytes_s1 - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // s2
  // --------------------------------------------------------------------------

  reg                                 ld_valid_s2;
  reg [             GRF_LQ_IDX_W-1:0] ld_idx_s2;
  reg [            GRF_ROB_TAG_W-1:0] ld_rob_s2;
  reg [                 GRF_PA_W-1:0] ld_addr_s2;
  reg                                 ld_oldest_s2;
  reg [             GRF_DW_BYTES-1:0] ld_mask_s2;
  reg                                 ld_misalign_s2;
  reg                                 ld_tag_block_s2;
  reg [                 GRF_WAYS-1:0] ld_hit_ways_s2;
  reg                                 ld_hit_s2;
  reg [                GRF_WAY_W-1:0] ld_hit_way_s2;
  reg                                 ld_way_right_s2;
  reg                                 ld_granted_s2;
  reg                                 ld_overtaken_s2;
  reg                                 ld_predicting_s2;
  reg [                GRF_BANKS-1:0] ld_bank_sel_s2;
  reg [GRF_DW_BYTES*GRF_DW_BYTES-1:0] ld_byte_sel_s2;
  reg [             GRF_DW_BYTES-1:0] ld_sign_sel_s2;
  reg [             GRF_DW_BYTES-1:0] ld_sign_fill_s2;

  reg                                 ld_flushed_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_s2   <= 1'b0;
      ld_flushed_s2 <= 1'b0;
    end else begin
      ld_valid_s2   <= ld_valid_s1;
      ld_flushed_s2 <= ld_valid_s1 && (ld_flushed_s1 || removed(ld_rob_s1));
    end
  end

  always @(posedge clk) begin
    if (ld_valid_s1) begin
      ld_idx_s2        <= ld_idx_s1;
      ld_rob_s2        <= ld_rob_s1;
      ld_addr_s2       <= ld_addr_s1;
      ld_oldest_s2     <= ld_oldest_s1;
      ld_mask_s2       <= ld_mask_s1;
      ld_misalign_s2   <= ld_misalign_s1;
      ld_tag_block_s2  <= ld_tag_block_s1;
      ld_hit_ways_s2   <= ld_hit_ways_s1;
      ld_hit_s2        <= |ld_hit_ways_s1;
      ld_hit_way_s2    <= ld_hit_way_s1;
      ld_way_right_s2  <= ld_way_right_s1;
      ld_granted_s2    <= bank_req && bank_gnt;
      ld_overtaken_s2  <= ld_overtaken_s1;
      ld_predicting_s2 <= regs_en_waypred && !ld_way_known_s1;
      ld_bank_sel_s2   <= {{(GRF_BANKS - 1) {1'b0}}, 1'b1} << ld_addr_s1[OFF_W+:GRF_BANK_W];
      ld_byte_sel_s2   <= ld_byte_sel_s1;
      ld_sign_sel_s2   <= ld_sign_sel_s1;
      ld_sign_fill_s2  <= ld_sign_fill_s1;
    end
  end

  wire [GRF_LINE_ADDR_W-1:0] ld_line_s2 = ld_addr_s2[GRF_PA_W-1:GRF_LINE_OFF_W];
  wire [GRF_SET_W-1:0] ld_set_s2 = ld_addr_s2[GRF_LINE_OFF_W+:GRF_SET_W];
  wire [GRF_DW_BYTES-1:0] ld_sq_bytes_s2 = sq_fwd_mask_s2 & ld_mask_s2;
  wire [GRF_DW_BYTES-1:0] ld_fwd_bytes_s2 = (sq_fwd_mask_s2 | sb_fwd_mask_s2) & ld_mask_s2;
  wire ld_all_fwd_s2 = ld_fwd_bytes_s2 == ld_mask_s2;
  wire ld_evicted_s2 = evict_valid && evict_set == ld_set_s2 && ld_hit_ways_s2[evict_way];
  wire ld_overtaken_now_s2 = ld_overtaken_s2 || ld_evicted_s2 ||
      (snoop_lost_valid && snoop_lost_line == ld_line_s2) ||
      (fill_valid && fill_line == ld_line_s2);

  // Merge per byte, SQ over SB over cache, then align and extend
  reg [GRF_DATA_W-1:0] ld_cache_s2;
  reg [GRF_DATA_W-1:0] ld_merged_s2;
  reg [GRF_DATA_W-1:0] ld_result_s2;
  reg ld_sign_s2;
  integer bank_index;
  integer byte_index;

  always @(*) begin
    ld_cache_s2 = {GRF_DATA_W{1'b0}};
    for (bank_index = 0; bank_index < GRF_BANKS; bank_index = bank_index + 1) begin
      ld_cache_s2 = ld_cache_s2 | ({GRF_DATA_W{ld_bank_sel_s2[bank_index]}} &
          bank_rdata[bank_index*GRF_DATA_W+:GRF_DATA_W]);
    end
    for (byte_index = 0; byte_index < GRF_DW_BYTES; byte_index = byte_index + 1) begin
      if (sq_fwd_mask_s2[byte_index]) begin
        ld_merged_s2[byte_index*8+:8] = sq_fwd_data_s2[byte_index*8+:8];
      end else if (sb_fwd_mask_s2[byte_index]) begin
        ld_merged_s2[byte_index*8+:8] = sb_fwd_data_s2[byte_index*8+:8];
      end else begin
        ld_merged_s2[byte_index*8+:8] = ld_cache_s2[byte_index*8+:8];
      end
    end
    ld_sign_s2 = 1'b0;
    for (in_byte = 0; in_byte < GRF_DW_BYTES; in_byte = in_byte + 1) begin
      ld_sign_s2 = ld_sign_s2 | (ld_sign_sel_s2[in_byte] & ld_merged_s2[in_byte*8+7]);
    end
    for (out_byte = 0; out_byte < GRF_DW_BYTES; out_byte = out_byte + 1) begin
      ld_result_s2[out_byte*8+:8] = {8{ld_sign_fill_s2[out_byte] & ld_sign_s2}};
      for (in_byte = 0; in_byte < GRF_DW_BYTES; in_byte = in_byte + 1) begin
        ld_result_s2[out_byte*8+:8] = ld_result_s2[out_byte*8+:8] |
            ({8{ld_byte_sel_s2[out_byte*GRF_DW_BYTES+in_byte]}} & ld_merged_s2[in_byte*8+:8]);
      end
    end
  end

  // Outcome
  localparam [2:0] OUT_FAULT = 3'd0;
  localparam [2:0] OUT_REPLAY = 3'd1;
  localparam [2:0] OUT_FWD = 3'd2;
  localparam [2:0] OUT_HIT = 3'd3;
  localparam [2:0] OUT_MISS = 3'd4;

  reg [2:0] ld_outcome_s2;
  reg [2:0] ld_cause_s2;

  always @(*) begin
    ld_cause_s2 = GRF_RPL_BANK;
    if (ld_misalign_s2) begin
      ld_outcome_s2 = OUT_FAULT;
    end else if (sq_fwd_partial_s2) begin
      ld_outcome_s2 = OUT_REPLAY;
      ld_cause_s2   = GRF_RPL_PARTIAL;
    end else if (sq_fwd_nodata_s2) begin
      ld_outcome_s2 = OUT_REPLAY;
      ld_cause_s2   = GRF_RPL_STDATA;
    end else if (ld_all_fwd_s2) begin
      ld_outcome_s2 = OUT_FWD;
    end else if (ld_tag_block_s2 || ld_overtaken_now_s2) begin
      ld_outcome_s2 = OUT_REPLAY;
    end else if (ld_hit_s2) begin
      if (ld_way_right_s2 && ld_granted_s2) begin
        ld_outcome_s2 = OUT_HIT;
      end else if (ld_way_right_s2) begin
        ld_outcome_s2 = OUT_REPLAY;
      end else begin
        ld_outcome_s2 = OUT_REPLAY;
        ld_cause_s2   = GRF_RPL_WAY;
      end
    end else begin
      ld_outcome_s2 = OUT_MISS;
    end
  end

  assign mreq_valid = ld_valid_s2 && ld_outcome_s2 == OUT_MISS;
  assign mreq_line = ld_line_s2;
  assign mreq_oldest = ld_oldest_s2;

  assign use_valid = ld_valid_s2 && ld_outcome_s2 == OUT_HIT;
  assign use_set = ld_set_s2;
  assign use_way = ld_hit_way_s2;

  assign alt_ready = !ld_valid_s2;

  // --------------------------------------------------------------------------
  // s3
  // --------------------------------------------------------------------------

  reg                      ld_valid_s3;
  reg                      ld_data_valid_s3;
  reg                      ld_miss_s3;
  reg                      ld_train_hit_s3;
  reg                      ld_mispred_s3;
  reg                      ld_hit_s3;
  reg                      ld_line_hit_s3;
  reg  [ GRF_LQ_IDX_W-1:0] ld_idx_s3;
  reg  [GRF_ROB_TAG_W-1:0] ld_rob_s3;
  reg  [              1:0] ld_kind_s3;
  reg  [              2:0] ld_cause_s3;
  reg  [              1:0] ld_exc_s3;
  reg  [    GRF_WAY_W-1:0] ld_way_s3;
  reg  [ GRF_SQ_IDX_W-1:0] ld_sq_idx_s3;
  reg                      ld_fwd_s3;
  reg  [    GRF_SSN_W-1:0] ld_fwd_ssn_s3;
  reg  [   GRF_DATA_W-1:0] ld_data_s3;
  reg  [     GRF_PA_W-1:0] ld_addr_s3;

  wire                     ld_done_s2 = ld_outcome_s2 == OUT_HIT || ld_outcome_s2 == OUT_FWD;
  wire                     take_alt = alt_valid && alt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_s3      <= 1'b0;
      ld_data_valid_s3 <= 1'b0;
      ld_miss_s3       <= 1'b0;
      ld_train_hit_s3  <= 1'b0;
      ld_mispred_s3    <= 1'b0;
      ld_hit_s3        <= 1'b0;
      ld_line_hit_s3   <= 1'b0;
    end else begin
      ld_valid_s3 <= ld_valid_s2;
      ld_data_valid_s3 <= (ld_valid_s2 && ld_done_s2 && !ld_flushed_s2 && !removed(
          ld_rob_s2
      )) || take_alt;
      ld_miss_s3 <= ld_valid_s2 && ld_outcome_s2 == OUT_MISS;
      ld_train_hit_s3 <= use_valid && !use_fresh;
      ld_mispred_s3    <= ld_valid_s2 && ld_outcome_s2 == OUT_REPLAY && ld_cause_s2 == GRF_RPL_WAY &&
          ld_predicting_s2;
      ld_hit_s3 <= use_valid;
      ld_line_hit_s3 <= ld_valid_s2 && ld_done_s2 && ld_hit_s2 && !ld_tag_block_s2 && !ld_overtaken_now_s2;
    end
  end

  always @(posedge clk) begin
    if (ld_valid_s2) begin
      ld_idx_s3 <= ld_idx_s2;
      ld_rob_s3 <= ld_rob_s2;
      ld_kind_s3    <= ld_outcome_s2 == OUT_FAULT ? GRF_LDRES_FAULT :
          ld_done_s2 ? GRF_LDRES_DONE : GRF_LDRES_REPLAY;
      ld_cause_s3 <= ld_cause_s2;
      ld_exc_s3 <= ld_outcome_s2 == OUT_FAULT ? GRF_EXC_MISALIGN : GRF_EXC_NONE;
      ld_way_s3 <= ld_hit_way_s2;
      ld_sq_idx_s3 <= sq_fwd_wait_idx_s2;
      ld_fwd_s3 <= ld_done_s2 && |ld_sq_bytes_s2;
      ld_fwd_ssn_s3 <= sq_fwd_ssn_s2;
      ld_data_s3 <= ld_result_s2;
      ld_addr_s3 <= ld_addr_s2;
    end else if (take_alt) begin
      ld_idx_s3  <= alt_idx;
      ld_rob_s3  <= alt_rob;
      ld_data_s3 <= alt_data;
    end
  end

  reg [2:0] miss_cause;

  always @(*) begin
    if (mrsp_valid && mrsp_ok) begin
      miss_cause = GRF_RPL_FILL;
    end else if (mrsp_valid && mrsp_hazard) begin
      miss_cause = GRF_RPL_HAZARD;
    end else begin
      miss_cause = GRF_RPL_MSHR_FULL;
    end
  end

  assign res_valid = ld_valid_s3;
  assign res_idx = ld_idx_s3;
  assign res_kind = ld_miss_s3 ? GRF_LDRES_REPLAY : ld_kind_s3;
  assign res_cause = ld_miss_s3 ? miss_cause : ld_cause_s3;
  assign res_exc = ld_exc_s3;
  assign res_way = ld_way_s3;
  assign res_hit = ld_line_hit_s3;
  assign res_mshr = mrsp_idx;
  assign res_sq_idx = ld_sq_idx_s3;
  assign res_fwd = ld_fwd_s3;
  assign res_fwd_ssn = ld_fwd_ssn_s3;

  assign train_valid = ld_train_hit_s3 || (ld_miss_s3 && mrsp_valid && mrsp_ok);
  assign train_addr = ld_addr_s3;
  assign train_miss = ld_miss_s3;

  assign data_valid = ld_data_valid_s3;
  assign data_rob = ld_rob_s3;
  assign data_idx = ld_idx_s3;
  assign data = ld_data_s3;

  assign ev_mispred = ld_mispred_s3;
  assign ev_hit = ld_hit_s3;

endmodule
