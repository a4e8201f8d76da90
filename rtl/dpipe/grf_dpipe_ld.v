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
    rob_head,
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
    lost_valid,
    lost_line,
    lost_kind,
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

  input wire clk;
  input wire rst_n;
  input wire regs_en_waypred;

  // s0 from the LQ
  input wire ld_valid_s0;
  input wire [GRF_LQ_IDX_W-1:0] ld_idx_s0;
  input wire [GRF_ROB_TAG_W-1:0] ld_rob_s0;
  input wire flush_valid;
  input wire [GRF_ROB_TAG_W-1:0] flush_rob;
  input wire [GRF_ROB_TAG_W-1:0] rob_head;
  input wire [GRF_PA_W-1:0] ld_addr_s0;
  input wire [1:0] ld_size_s0;
  input wire ld_signed_s0;
  input wire [GRF_SSN_W-1:0] ld_ptr_s0;
  input wire ld_way_known_s0;
  input wire [GRF_WAY_W-1:0] ld_way_s0;
  input wire ld_oldest_s0;

  // Tag copy of this pipe
  input wire tag_block;
  output wire tag_rd_ce;
  output wire [GRF_SET_W-1:0] tag_rd_set;
  input wire [ROW_W-1:0] tag_row;

  input wire [ENTRIES*2-1:0] mesi_q;
  input wire [ENTRIES*GRF_WPRED_W-1:0] hash_q;

  // Data bank request in s1, data in s2
  output wire bank_req;
  output wire [GRF_BANK_W-1:0] bank_sel;
  output wire [GRF_DATA_ROW_W-1:0] bank_row;
  input wire bank_gnt;
  input wire [GRF_LINE_W-1:0] bank_rdata;

  // Forwarding
  output wire fwd_valid_s1;
  output wire [GRF_DW_ADDR_W-1:0] fwd_dw_addr_s1;
  output wire [GRF_DW_BYTES-1:0] fwd_mask_s1;
  output wire [GRF_SSN_W-1:0] fwd_ptr_s1;
  input wire [GRF_DW_BYTES-1:0] sq_fwd_mask_s2;
  input wire [GRF_DATA_W-1:0] sq_fwd_data_s2;
  input wire sq_fwd_partial_s2;
  input wire sq_fwd_nodata_s2;
  input wire [GRF_SQ_IDX_W-1:0] sq_fwd_wait_idx_s2;
  input wire [GRF_SSN_W-1:0] sq_fwd_ssn_s2;
  input wire [GRF_DW_BYTES-1:0] sb_fwd_mask_s2;
  input wire [GRF_DATA_W-1:0] sb_fwd_data_s2;

  // Broadcasts that overtake a load between its read and its result
  input wire lost_valid;
  input wire [GRF_LINE_ADDR_W-1:0] lost_line;
  input wire [1:0] lost_kind;
  input wire fill_valid;
  input wire [GRF_LINE_ADDR_W-1:0] fill_line;

  // MSHR port
  output wire mreq_valid;
  output wire [GRF_LINE_ADDR_W-1:0] mreq_line;
  output wire mreq_oldest;
  input wire mrsp_valid;
  input wire mrsp_ok;
  input wire [GRF_MSHR_IDX_W-1:0] mrsp_idx;
  input wire mrsp_hazard;

  // Cache hit in s2, for PLRU and fresh-line markers
  output wire use_valid;
  output wire [GRF_SET_W-1:0] use_set;
  output wire [GRF_WAY_W-1:0] use_way;
  input wire use_fresh;

  // Device load data for the result port
  input wire alt_valid;
  input wire [GRF_ROB_TAG_W-1:0] alt_rob;
  input wire [GRF_LQ_IDX_W-1:0] alt_idx;
  input wire [GRF_DATA_W-1:0] alt_data;
  output wire alt_ready;

  // s3 result
  output wire res_valid;
  output wire [GRF_LQ_IDX_W-1:0] res_idx;
  output wire [1:0] res_kind;
  output wire [2:0] res_cause;
  output wire [1:0] res_exc;
  output wire [GRF_WAY_W-1:0] res_way;
  output wire res_hit;
  output wire [GRF_MSHR_IDX_W-1:0] res_mshr;
  output wire [GRF_SQ_IDX_W-1:0] res_sq_idx;
  output wire res_fwd;
  output wire [GRF_SSN_W-1:0] res_fwd_ssn;
  output wire train_valid;
  output wire [GRF_PA_W-1:0] train_addr;
  output wire train_miss;
  output wire data_valid;
  output wire [GRF_ROB_TAG_W-1:0] data_rob;
  output wire [GRF_LQ_IDX_W-1:0] data_idx;
  output wire [GRF_DATA_W-1:0] data;
  output wire ev_mispred;
  output wire ev_hit;

  output wire wake_valid;
  output wire [GRF_BANK_W-1:0] wake_bank;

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

  always @(*) begin
    case (ld_size_s0)
      GRF_SIZE_B: size_mask_s0 = 8'h01;
      GRF_SIZE_H: size_mask_s0 = 8'h03;
      GRF_SIZE_W: size_mask_s0 = 8'h0F;
      default:    size_mask_s0 = 8'hFF;
    endcase
  end

  // Valid bits for the prediction are taken with the hashes, so a way filled
  // in s0 is never compared against its old hash
  wire    [GRF_WAYS*2-1:0] s0_mesi_row = mesi_q[set_s0*GRF_WAYS*2+:GRF_WAYS*2];
  reg     [  GRF_WAYS-1:0] s0_way_valid;
  integer                  s0_way;

  always @(*) begin
    for (s0_way = 0; s0_way < GRF_WAYS; s0_way = s0_way + 1) begin
      s0_way_valid[s0_way] = s0_mesi_row[s0_way*2+:2] != GRF_MESI_I;
    end
  end

  assign tag_rd_ce  = ld_valid_s0 && !misalign_s0;
  assign tag_rd_set = set_s0;
  assign wake_valid = ld_valid_s0 && !misalign_s0;
  assign wake_bank  = ld_addr_s0[OFF_W+:GRF_BANK_W];

  // --------------------------------------------------------------------------
  // Flush of loads in flight
  // --------------------------------------------------------------------------

  // A load removed by a flush must not return data from the next cycle on,
  // because its LQ index and ROB tag can be given to a new load at once.
  wire [GRF_ROB_TAG_W-1:0] flush_age = flush_rob - rob_head;

  function automatic removed;
    input [GRF_ROB_TAG_W-1:0] rob;
    begin
      removed = flush_valid && ((rob - rob_head) >= flush_age);
    end
  endfunction

  // --------------------------------------------------------------------------
  // s1
  // --------------------------------------------------------------------------

  reg                            s1_valid;
  reg [        GRF_LQ_IDX_W-1:0] s1_idx;
  reg [       GRF_ROB_TAG_W-1:0] s1_rob;
  reg [            GRF_PA_W-1:0] s1_addr;
  reg [                     1:0] s1_size;
  reg                            s1_signed;
  reg [           GRF_SSN_W-1:0] s1_ptr;
  reg                            s1_way_known;
  reg [           GRF_WAY_W-1:0] s1_way;
  reg                            s1_oldest;
  reg [        GRF_DW_BYTES-1:0] s1_mask;
  reg                            s1_misalign;
  reg                            s1_tag_block;
  reg [         GRF_WPRED_W-1:0] s1_hash;
  reg [GRF_WAYS*GRF_WPRED_W-1:0] s1_hash_row;
  reg [            GRF_WAYS-1:0] s1_hash_valid;

  reg                            s1_flushed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s1_flushed <= 1'b0;
    end else begin
      s1_valid   <= ld_valid_s0;
      s1_flushed <= ld_valid_s0 && removed(ld_rob_s0);
    end
  end

  always @(posedge clk) begin
    if (ld_valid_s0) begin
      s1_idx        <= ld_idx_s0;
      s1_rob        <= ld_rob_s0;
      s1_addr       <= ld_addr_s0;
      s1_size       <= ld_size_s0;
      s1_signed     <= ld_signed_s0;
      s1_ptr        <= ld_ptr_s0;
      s1_way_known  <= ld_way_known_s0;
      s1_way        <= ld_way_s0;
      s1_oldest     <= ld_oldest_s0;
      s1_mask       <= span_s0[GRF_DW_BYTES-1:0];
      s1_misalign   <= misalign_s0;
      s1_tag_block  <= tag_block;
      s1_hash       <= hash_fold(ld_addr_s0[GRF_TAG_LSB+:GRF_TAG_W]);
      s1_hash_row   <= hash_q[set_s0*GRF_WAYS*GRF_WPRED_W+:GRF_WAYS*GRF_WPRED_W];
      s1_hash_valid <= s0_way_valid;
    end
  end

  wire [GRF_SET_W-1:0] s1_set = s1_addr[GRF_LINE_OFF_W+:GRF_SET_W];
  wire [GRF_LINE_ADDR_W-1:0] s1_line = s1_addr[GRF_PA_W-1:GRF_LINE_OFF_W];
  wire [GRF_WAYS*2-1:0] s1_mesi_row = mesi_q[s1_set*GRF_WAYS*2+:GRF_WAYS*2];
  reg [GRF_WAYS-1:0] s1_way_valid;
  reg [GRF_WAYS-1:0] s1_tag_match;
  reg [GRF_WAYS-1:0] s1_hash_match;
  integer way_index;

  always @(*) begin
    for (way_index = 0; way_index < GRF_WAYS; way_index = way_index + 1) begin
      s1_way_valid[way_index] = s1_mesi_row[way_index*2+:2] != GRF_MESI_I;
      s1_tag_match[way_index] = tag_row[way_index*GRF_TAG_W+:GRF_TAG_W] ==
          s1_addr[GRF_TAG_LSB+:GRF_TAG_W];
      s1_hash_match[way_index] = s1_hash_valid[way_index] &&
          s1_hash_row[way_index*GRF_WPRED_W+:GRF_WPRED_W] == s1_hash;
    end
  end

  // Way prediction picks the row read at the end of s1; the tag compare only
  // checks it in s2, because the macro output is too late for the address.
  wire s1_hit_any_hash = |s1_hash_match;
  wire s1_pred_ok = s1_way_known || (regs_en_waypred && s1_hit_any_hash);
  wire [GRF_WAY_W-1:0] s1_pred_way = s1_way_known ? s1_way : first_way(s1_hash_match);
  wire [GRF_WAYS-1:0] s1_hit_ways = s1_tag_match & s1_way_valid;

  assign bank_req = s1_valid && !s1_misalign && !s1_tag_block && s1_pred_ok;
  assign bank_sel = s1_addr[OFF_W+:GRF_BANK_W];
  assign bank_row = {s1_pred_way, s1_set};

  assign fwd_valid_s1 = s1_valid && !s1_misalign;
  assign fwd_dw_addr_s1 = s1_addr[GRF_PA_W-1:OFF_W];
  assign fwd_mask_s1 = s1_mask;
  assign fwd_ptr_s1 = s1_ptr;

  wire s1_overtaken = (lost_valid && lost_kind != 2'd2 && lost_line == s1_line) ||
      (fill_valid && fill_line == s1_line);

  // --------------------------------------------------------------------------
  // s2
  // --------------------------------------------------------------------------

  reg s2_valid;
  reg [GRF_LQ_IDX_W-1:0] s2_idx;
  reg [GRF_ROB_TAG_W-1:0] s2_rob;
  reg [GRF_PA_W-1:0] s2_addr;
  reg [1:0] s2_size;
  reg s2_signed;
  reg s2_oldest;
  reg [GRF_DW_BYTES-1:0] s2_mask;
  reg s2_misalign;
  reg s2_tag_block;
  reg [GRF_WAYS-1:0] s2_hit_ways;
  reg s2_pred_ok;
  reg [GRF_WAY_W-1:0] s2_pred_way;
  reg s2_granted;
  reg s2_overtaken;
  reg s2_predicting;

  reg s2_flushed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid   <= 1'b0;
      s2_flushed <= 1'b0;
    end else begin
      s2_valid   <= s1_valid;
      s2_flushed <= s1_valid && (s1_flushed || removed(s1_rob));
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_idx        <= s1_idx;
      s2_rob        <= s1_rob;
      s2_addr       <= s1_addr;
      s2_size       <= s1_size;
      s2_signed     <= s1_signed;
      s2_oldest     <= s1_oldest;
      s2_mask       <= s1_mask;
      s2_misalign   <= s1_misalign;
      s2_tag_block  <= s1_tag_block;
      s2_hit_ways   <= s1_hit_ways;
      s2_pred_ok    <= s1_pred_ok;
      s2_pred_way   <= s1_pred_way;
      s2_granted    <= bank_req && bank_gnt;
      s2_overtaken  <= s1_overtaken;
      s2_predicting <= regs_en_waypred && !s1_way_known;
    end
  end

  wire [GRF_LINE_ADDR_W-1:0] s2_line = s2_addr[GRF_PA_W-1:GRF_LINE_OFF_W];
  wire [OFF_W-1:0] s2_offset = s2_addr[OFF_W-1:0];
  wire s2_hit = |s2_hit_ways;
  wire [GRF_WAY_W-1:0] s2_hit_way = first_way(s2_hit_ways);
  wire [GRF_DATA_W-1:0] s2_cache = bank_rdata[s2_addr[OFF_W+:GRF_BANK_W]*GRF_DATA_W+:GRF_DATA_W];
  wire [GRF_DW_BYTES-1:0] s2_sq_bytes = sq_fwd_mask_s2 & s2_mask;
  wire [GRF_DW_BYTES-1:0] s2_fwd_bytes = (sq_fwd_mask_s2 | sb_fwd_mask_s2) & s2_mask;
  wire s2_all_fwd = s2_fwd_bytes == s2_mask;
  wire s2_overtaken_now = s2_overtaken ||
      (lost_valid && lost_kind != 2'd2 && lost_line == s2_line) ||
      (fill_valid && fill_line == s2_line);
  wire s2_way_right = s2_pred_ok && s2_pred_way == s2_hit_way;

  // Merge per byte, SQ over SB over cache, then align and extend
  reg [GRF_DATA_W-1:0] s2_merged;
  reg [GRF_DATA_W-1:0] s2_shifted;
  reg [GRF_DATA_W-1:0] s2_result;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < GRF_DW_BYTES; byte_index = byte_index + 1) begin
      if (sq_fwd_mask_s2[byte_index]) begin
        s2_merged[byte_index*8+:8] = sq_fwd_data_s2[byte_index*8+:8];
      end else if (sb_fwd_mask_s2[byte_index]) begin
        s2_merged[byte_index*8+:8] = sb_fwd_data_s2[byte_index*8+:8];
      end else begin
        s2_merged[byte_index*8+:8] = s2_cache[byte_index*8+:8];
      end
    end
    s2_shifted = s2_merged >> {s2_offset, 3'b000};
    case (s2_size)
      GRF_SIZE_B: s2_result = {{56{s2_signed & s2_shifted[7]}}, s2_shifted[7:0]};
      GRF_SIZE_H: s2_result = {{48{s2_signed & s2_shifted[15]}}, s2_shifted[15:0]};
      GRF_SIZE_W: s2_result = {{32{s2_signed & s2_shifted[31]}}, s2_shifted[31:0]};
      default:    s2_result = s2_shifted;
    endcase
  end

  // Outcome
  localparam [2:0] OUT_FAULT = 3'd0;
  localparam [2:0] OUT_REPLAY = 3'd1;
  localparam [2:0] OUT_FWD = 3'd2;
  localparam [2:0] OUT_HIT = 3'd3;
  localparam [2:0] OUT_MISS = 3'd4;

  reg [2:0] s2_outcome;
  reg [2:0] s2_cause;

  always @(*) begin
    s2_cause = GRF_RPL_BANK;
    if (s2_misalign) begin
      s2_outcome = OUT_FAULT;
    end else if (sq_fwd_partial_s2) begin
      s2_outcome = OUT_REPLAY;
      s2_cause   = GRF_RPL_PARTIAL;
    end else if (sq_fwd_nodata_s2) begin
      s2_outcome = OUT_REPLAY;
      s2_cause   = GRF_RPL_STDATA;
    end else if (s2_all_fwd) begin
      s2_outcome = OUT_FWD;
    end else if (s2_tag_block || s2_overtaken_now) begin
      s2_outcome = OUT_REPLAY;
    end else if (s2_hit) begin
      if (s2_way_right && s2_granted) begin
        s2_outcome = OUT_HIT;
      end else if (s2_way_right) begin
        s2_outcome = OUT_REPLAY;
      end else begin
        s2_outcome = OUT_REPLAY;
        s2_cause   = GRF_RPL_WAY;
      end
    end else begin
      s2_outcome = OUT_MISS;
    end
  end

  assign mreq_valid = s2_valid && s2_outcome == OUT_MISS;
  assign mreq_line = s2_line;
  assign mreq_oldest = s2_oldest;

  assign use_valid = s2_valid && s2_outcome == OUT_HIT;
  assign use_set = s2_addr[GRF_LINE_OFF_W+:GRF_SET_W];
  assign use_way = s2_hit_way;

  assign alt_ready = !s2_valid;

  // --------------------------------------------------------------------------
  // s3
  // --------------------------------------------------------------------------

  reg                      s3_valid;
  reg                      s3_data_valid;
  reg                      s3_miss;
  reg                      s3_train_hit;
  reg                      s3_mispred;
  reg                      s3_hit;
  reg                      s3_line_hit;
  reg  [ GRF_LQ_IDX_W-1:0] s3_idx;
  reg  [GRF_ROB_TAG_W-1:0] s3_rob;
  reg  [              1:0] s3_kind;
  reg  [              2:0] s3_cause;
  reg  [              1:0] s3_exc;
  reg  [    GRF_WAY_W-1:0] s3_way;
  reg  [ GRF_SQ_IDX_W-1:0] s3_sq_idx;
  reg                      s3_fwd;
  reg  [    GRF_SSN_W-1:0] s3_fwd_ssn;
  reg  [   GRF_DATA_W-1:0] s3_data;
  reg  [     GRF_PA_W-1:0] s3_addr;

  wire                     s2_done = s2_outcome == OUT_HIT || s2_outcome == OUT_FWD;
  wire                     take_alt = alt_valid && alt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid      <= 1'b0;
      s3_data_valid <= 1'b0;
      s3_miss       <= 1'b0;
      s3_train_hit  <= 1'b0;
      s3_mispred    <= 1'b0;
      s3_hit        <= 1'b0;
      s3_line_hit   <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_data_valid <= (s2_valid && s2_done && !s2_flushed && !removed(s2_rob)) || take_alt;
      s3_miss <= s2_valid && s2_outcome == OUT_MISS;
      s3_train_hit <= use_valid && !use_fresh;
      s3_mispred    <= s2_valid && s2_outcome == OUT_REPLAY && s2_cause == GRF_RPL_WAY &&
          s2_predicting;
      s3_hit <= use_valid;
      s3_line_hit <= s2_valid && s2_done && s2_hit && !s2_tag_block && !s2_overtaken_now;
    end
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      s3_idx <= s2_idx;
      s3_rob <= s2_rob;
      s3_kind    <= s2_outcome == OUT_FAULT ? GRF_LDRES_FAULT :
          s2_done ? GRF_LDRES_DONE : GRF_LDRES_REPLAY;
      s3_cause <= s2_cause;
      s3_exc <= s2_outcome == OUT_FAULT ? GRF_EXC_MISALIGN : GRF_EXC_NONE;
      s3_way <= s2_hit_way;
      s3_sq_idx <= sq_fwd_wait_idx_s2;
      s3_fwd <= s2_done && |s2_sq_bytes;
      s3_fwd_ssn <= sq_fwd_ssn_s2;
      s3_data <= s2_result;
      s3_addr <= s2_addr;
    end else if (take_alt) begin
      s3_idx  <= alt_idx;
      s3_rob  <= alt_rob;
      s3_data <= alt_data;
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

  assign res_valid = s3_valid;
  assign res_idx = s3_idx;
  assign res_kind = s3_miss ? GRF_LDRES_REPLAY : s3_kind;
  assign res_cause = s3_miss ? miss_cause : s3_cause;
  assign res_exc = s3_exc;
  assign res_way = s3_way;
  assign res_hit = s3_line_hit;
  assign res_mshr = mrsp_idx;
  assign res_sq_idx = s3_sq_idx;
  assign res_fwd = s3_fwd;
  assign res_fwd_ssn = s3_fwd_ssn;

  assign train_valid = s3_train_hit || (s3_miss && mrsp_valid && mrsp_ok);
  assign train_addr = s3_addr;
  assign train_miss = s3_miss;

  assign data_valid = s3_data_valid;
  assign data_rob = s3_rob;
  assign data_idx = s3_idx;
  assign data = s3_data;

  assign ev_mispred = s3_mispred;
  assign ev_hit = s3_hit;

endmodule
