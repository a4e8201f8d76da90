// ============================================================================
// grf_dpipe_mp_m2.v : maintenance pipe stage m2
// ============================================================================

module grf_dpipe_mp_m2 (
    clk,
    rst_n,
    mp_valid_m1,
    mp_go_m1,
    mp_op_m1,
    mp_snoop_m1,
    mp_line_m1,
    mp_set_sel_m1,
    mp_use_way_m1,
    mp_id_m1,
    mp_unique_m1,
    mp_age_m1,
    mp_mshr_m1,
    mp_beats_m1,
    mp_first_m1,
    mp_final_m1,
    mp_grant_m1,
    mp_prefetch_m1,
    mp_off_m1,
    mp_size_m1,
    mp_sc_m1,
    mp_oldest_m1,
    mp_ssn_m1,
    mp_sbidx_m1,
    mp_hit_m1,
    mp_state_m1,
    mp_victim_m1,
    mp_reserved_m1,
    mp_banks_next_m1,
    tag_row,
    mshr_wbq_hit,
    mshr_wbq_queued,
    mshr_wbq_data,
    coh_vic_valid_m2,
    coh_vic_way_m2,
    coh_vic_park_m2,
    coh_vic_drop_m2,
    mshr_wbb_free,
    mesi_q,
    mp_valid_m2,
    mp_op_m2,
    mp_is_snoop_m2,
    mp_is_fill_m2,
    mp_line_m2,
    mp_set_m2,
    mp_way_m2,
    mp_id_m2,
    mp_age_m2,
    mp_mshr_m2,
    mp_beats_m2,
    mp_first_m2,
    mp_final_m2,
    mp_grant_m2,
    mp_prefetch_m2,
    mp_off_m2,
    mp_size_m2,
    mp_sbidx_m2,
    mp_victim_m2,
    mp_fill_go_m2,
    mp_evict_m2,
    mp_fill_way_m2,
    mp_vic_dirty_m2,
    mp_vic_tag_m2,
    mp_resp_m2,
    mp_snp_dirty_m2,
    mp_snp_from_wbq_m2,
    mp_wbq_data_m2,
    mp_amo_aligned_m2,
    mp_amo_read_m2,
    mp_owned_m2,
    mp_present_m2,
    mp_banks_m2,
    tag_wr_valid,
    tag_busy,
    tag_wr_set,
    tag_wr_row,
    tag_wr_way,
    tag_wr_tag,
    mp_wr_valid_m2,
    mp_wr_set_m2,
    mp_wr_way_m2,
    mp_wr_state_m2,
    dp_lost_valid,
    dp_lost_line,
    dp_lost_kind,
    snoop_lost_valid,
    snoop_lost_line,
    evict_valid,
    evict_set,
    evict_way,
    dp_snp_line_valid_m2,
    dp_snp_line_m2,
    dp_wbq_cancel_m2,
    dp_mpf_drop,
    dp_mpf_drop_idx,
    mreq_valid,
    mreq_line,
    mreq_kind,
    mreq_oldest,
    mreq_ssn
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ROW_W = GRF_WAYS * GRF_TAG_W;
  localparam integer ENTRIES = GRF_SETS * GRF_WAYS;
  localparam integer AGE_W = 5;
  localparam integer OFF_W = GRF_LINE_OFF_W;

  localparam [2:0] OP_SNP = 3'd0;
  localparam [2:0] OP_REL = 3'd1;
  localparam [2:0] OP_FILL = 3'd2;
  localparam [2:0] OP_AMO = 3'd3;
  localparam [2:0] OP_PF = 3'd4;
  localparam [2:0] OP_PRB = 3'd5;

  localparam [1:0] LOST_EVICT = 2'd0;
  localparam [1:0] LOST_UNIQUE = 2'd1;
  localparam [1:0] LOST_SHARED = 2'd2;
  input clk;
  input rst_n;

  // Operation leaving m1
  input mp_valid_m1;
  input mp_go_m1;
  input [2:0] mp_op_m1;
  input mp_snoop_m1;
  input [GRF_LINE_ADDR_W-1:0] mp_line_m1;
  input [GRF_SETS-1:0] mp_set_sel_m1;
  input [GRF_WAY_W-1:0] mp_use_way_m1;
  input [GRF_SNP_ID_W-1:0] mp_id_m1;
  input mp_unique_m1;
  input [AGE_W-1:0] mp_age_m1;
  input [GRF_MSHR_IDX_W-1:0] mp_mshr_m1;
  input [GRF_BEATS-1:0] mp_beats_m1;
  input mp_first_m1;
  input mp_final_m1;
  input [1:0] mp_grant_m1;
  input mp_prefetch_m1;
  input [OFF_W-1:0] mp_off_m1;
  input [1:0] mp_size_m1;
  input mp_sc_m1;
  input mp_oldest_m1;
  input [GRF_SSN_W-1:0] mp_ssn_m1;
  input [GRF_SB_IDX_W-1:0] mp_sbidx_m1;
  input mp_hit_m1;
  input [1:0] mp_state_m1;
  input mp_victim_m1;
  input [GRF_WAYS-1:0] mp_reserved_m1;
  input [GRF_BANKS-1:0] mp_banks_next_m1;
  input [ROW_W-1:0] tag_row;

  // Write-back buffer check
  input mshr_wbq_hit;
  input mshr_wbq_queued;
  input [GRF_LINE_W-1:0] mshr_wbq_data;

  // Victim choice and state
  input coh_vic_valid_m2;
  input [GRF_WAY_W-1:0] coh_vic_way_m2;
  input coh_vic_park_m2;
  input coh_vic_drop_m2;
  input mshr_wbb_free;
  input [ENTRIES*2-1:0] mesi_q;

  // Stage m2 for m3, the banks and the fill table
  output reg mp_valid_m2;
  output reg [2:0] mp_op_m2;
  output mp_is_snoop_m2;
  output mp_is_fill_m2;
  output reg [GRF_LINE_ADDR_W-1:0] mp_line_m2;
  output [GRF_SET_W-1:0] mp_set_m2;
  output reg [GRF_WAY_W-1:0] mp_way_m2;
  output reg [GRF_SNP_ID_W-1:0] mp_id_m2;
  output reg [AGE_W-1:0] mp_age_m2;
  output reg [GRF_MSHR_IDX_W-1:0] mp_mshr_m2;
  output reg [GRF_BEATS-1:0] mp_beats_m2;
  output reg mp_first_m2;
  output reg mp_final_m2;
  output reg [1:0] mp_grant_m2;
  output reg mp_prefetch_m2;
  output reg [OFF_W-1:0] mp_off_m2;
  output reg [1:0] mp_size_m2;
  output reg [GRF_SB_IDX_W-1:0] mp_sbidx_m2;
  output reg mp_victim_m2;
  output mp_fill_go_m2;
  output mp_evict_m2;
  output [GRF_WAY_W-1:0] mp_fill_way_m2;
  output mp_vic_dirty_m2;
  output [GRF_TAG_W-1:0] mp_vic_tag_m2;
  output reg [2:0] mp_resp_m2;
  output mp_snp_dirty_m2;
  output mp_snp_from_wbq_m2;
  output reg [GRF_LINE_W-1:0] mp_wbq_data_m2;
  output mp_amo_aligned_m2;
  output mp_amo_read_m2;
  output mp_owned_m2;
  output mp_present_m2;
  output reg [GRF_BANKS-1:0] mp_banks_m2;

  // Tag write into all copies
  output tag_wr_valid;
  output tag_busy;
  output [GRF_SET_W-1:0] tag_wr_set;
  output reg [ROW_W-1:0] tag_wr_row;
  output [GRF_WAY_W-1:0] tag_wr_way;
  output [GRF_TAG_W-1:0] tag_wr_tag;

  // State write and broadcasts
  output mp_wr_valid_m2;
  output [GRF_SET_W-1:0] mp_wr_set_m2;
  output [GRF_WAY_W-1:0] mp_wr_way_m2;
  output reg [1:0] mp_wr_state_m2;
  output dp_lost_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_lost_line;
  output [1:0] dp_lost_kind;
  output snoop_lost_valid;
  output [GRF_LINE_ADDR_W-1:0] snoop_lost_line;
  output evict_valid;
  output [GRF_SET_W-1:0] evict_set;
  output [GRF_WAY_W-1:0] evict_way;
  output dp_snp_line_valid_m2;
  output [GRF_LINE_ADDR_W-1:0] dp_snp_line_m2;
  output dp_wbq_cancel_m2;
  output dp_mpf_drop;
  output [GRF_MSHR_IDX_W-1:0] dp_mpf_drop_idx;

  // MSHR port 3, answered in m3
  output mreq_valid;
  output [GRF_LINE_ADDR_W-1:0] mreq_line;
  output reg [1:0] mreq_kind;
  output reg mreq_oldest;
  output reg [GRF_SSN_W-1:0] mreq_ssn;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function [AGE_W-1:0] age_step;
    input [AGE_W-1:0] age;
    begin
      age_step = (age == {AGE_W{1'b1}}) ? age : age + 1'b1;
    end
  endfunction

  integer                 way_index;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  reg                     mp_unique_m2;
  reg                     mp_sc_m2;
  reg                     mp_oldest_m2;
  reg     [GRF_SSN_W-1:0] mp_ssn_m2;
  reg                     mp_hit_m2;
  reg     [          1:0] mp_state_m2;
  reg                     mp_wbq_hit_m2;
  reg                     mp_wbq_queued_m2;
  reg     [    ROW_W-1:0] mp_tag_row_m2;
  reg     [ GRF_WAYS-1:0] mp_reserved_m2;
  reg                     mp_wbb_free_m2;
  reg     [ GRF_SETS-1:0] mp_set_sel_m2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mp_valid_m2 <= 1'b0;
      mp_op_m2    <= OP_SNP;
      mp_banks_m2 <= {GRF_BANKS{1'b0}};
    end else begin
      mp_valid_m2 <= mp_go_m1;
      mp_op_m2    <= mp_op_m1;
      mp_banks_m2 <= mp_go_m1 ? mp_banks_next_m1 : {GRF_BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (mp_valid_m1) begin
      mp_line_m2     <= mp_line_m1;
      mp_way_m2      <= mp_use_way_m1;
      mp_id_m2       <= mp_id_m1;
      mp_unique_m2   <= mp_unique_m1;
      mp_age_m2      <= age_step(mp_age_m1);
      mp_mshr_m2     <= mp_mshr_m1;
      mp_beats_m2    <= mp_beats_m1;
      mp_first_m2    <= mp_first_m1;
      mp_final_m2    <= mp_final_m1;
      mp_grant_m2    <= mp_grant_m1;
      mp_prefetch_m2 <= mp_prefetch_m1;
      mp_off_m2      <= mp_off_m1;
      mp_size_m2     <= mp_size_m1;
      mp_sc_m2       <= mp_sc_m1;
      mp_oldest_m2   <= mp_oldest_m1;
      mp_ssn_m2      <= mp_ssn_m1;
      mp_sbidx_m2    <= mp_sbidx_m1;
      mp_hit_m2      <= mp_hit_m1;
      mp_state_m2    <= mp_state_m1;
      mp_victim_m2   <= mp_victim_m1;
      mp_reserved_m2 <= mp_reserved_m1;
      mp_wbb_free_m2 <= mshr_wbb_free;
      mp_tag_row_m2  <= tag_row;
      mp_set_sel_m2  <= mp_set_sel_m1;
    end
    if (mp_valid_m1 && mp_snoop_m1) begin
      mp_wbq_hit_m2    <= mshr_wbq_hit;
      mp_wbq_queued_m2 <= mshr_wbq_queued;
      mp_wbq_data_m2   <= mshr_wbq_data;
    end
  end

  assign mp_set_m2 = mp_line_m2[GRF_SET_W-1:0];
  wire mp_snoop_m2 = mp_op_m2 == OP_SNP || mp_op_m2 == OP_REL;
  reg [GRF_WAYS*2-1:0] mp_mesi_row_m2;
  integer set_index;

  // State is read again in m2, through the one-hot set select of m1
  always @(*) begin
    mp_mesi_row_m2 = {(GRF_WAYS * 2) {1'b0}};
    for (set_index = 0; set_index < GRF_SETS; set_index = set_index + 1) begin
      mp_mesi_row_m2 = mp_mesi_row_m2 | ({(GRF_WAYS * 2) {mp_set_sel_m2[set_index]}} &
          mesi_q[set_index*GRF_WAYS*2+:GRF_WAYS*2]);
    end
  end

  wire [1:0] mp_cur_state_m2 = mp_mesi_row_m2[mp_way_m2*2+:2];
  wire mp_cur_owned_m2 = mp_cur_state_m2 == GRF_MESI_E || mp_cur_state_m2 == GRF_MESI_M;
  assign mp_is_snoop_m2 = mp_valid_m2 && mp_snoop_m2;
  assign mp_is_fill_m2  = mp_valid_m2 && mp_op_m2 == OP_FILL;
  wire mp_is_amo_m2 = mp_valid_m2 && mp_op_m2 == OP_AMO;
  wire mp_is_pf_m2 = mp_valid_m2 && mp_op_m2 == OP_PF;
  wire mp_is_prb_m2 = mp_valid_m2 && mp_op_m2 == OP_PRB;

  // --------------------------------------------------------------------------
  // Snoop outcome
  // --------------------------------------------------------------------------

  wire mp_snp_present_m2 = mp_hit_m2;
  assign mp_snp_dirty_m2 = mp_snp_present_m2 && mp_state_m2 == GRF_MESI_M;
  wire mp_snp_owned_m2 = mp_state_m2 == GRF_MESI_E || mp_state_m2 == GRF_MESI_M;
  wire mp_snp_change_m2 = mp_snp_present_m2 && (mp_unique_m2 || mp_snp_owned_m2);
  assign mp_snp_from_wbq_m2 = !mp_snp_present_m2 && mp_wbq_hit_m2 && mp_wbq_queued_m2;

  always @(*) begin
    if (mp_snp_present_m2) begin
      if (mp_snp_dirty_m2) begin
        mp_resp_m2 = mp_unique_m2 ? GRF_SNPRESP_I_D : GRF_SNPRESP_S_D;
      end else begin
        mp_resp_m2 = mp_unique_m2 ? GRF_SNPRESP_I : GRF_SNPRESP_S;
      end
    end else if (mp_wbq_hit_m2) begin
      mp_resp_m2 = mp_wbq_queued_m2 ? GRF_SNPRESP_I_D : GRF_SNPRESP_I_WB;
    end else begin
      mp_resp_m2 = GRF_SNPRESP_I;
    end
  end

  // --------------------------------------------------------------------------
  // Victim and tag write
  // --------------------------------------------------------------------------

  // The victim comes from coh, or the way already holds the line. Every way's
  // verdict is formed from registers, and the victim way from coh only drives
  // a one-hot select over them. Room in the write-back buffer is sampled in
  // m1, because only this pipe fills the buffer and the pass before this one
  // wrote its victim no later than that cycle. Room freed in m2 is seen by
  // the next pass.
  wire [GRF_WAY_W-1:0] mp_vic_way_m2 = coh_vic_way_m2;
  wire [ GRF_WAYS-1:0] mp_vic_sel_m2 = {{(GRF_WAYS - 1) {1'b0}}, 1'b1} << coh_vic_way_m2;
  reg  [ GRF_WAYS-1:0] mp_way_valid_m2;
  reg  [ GRF_WAYS-1:0] mp_way_dirty_m2;
  reg  [GRF_TAG_W-1:0] mp_vic_tag_sel_m2;

  always @(*) begin
    mp_vic_tag_sel_m2 = {GRF_TAG_W{1'b0}};
    for (way_index = 0; way_index < GRF_WAYS; way_index = way_index + 1) begin
      mp_way_valid_m2[way_index] = mp_mesi_row_m2[way_index*2+:2] != GRF_MESI_I;
      mp_way_dirty_m2[way_index] = mp_mesi_row_m2[way_index*2+:2] == GRF_MESI_M;
      mp_vic_tag_sel_m2 = mp_vic_tag_sel_m2 | ({GRF_TAG_W{mp_vic_sel_m2[way_index]}} &
          mp_tag_row_m2[way_index*GRF_TAG_W+:GRF_TAG_W]);
    end
  end

  wire mp_vic_valid_m2 = |(mp_vic_sel_m2 & mp_way_valid_m2);
  assign mp_vic_dirty_m2 = |(mp_vic_sel_m2 & mp_way_dirty_m2);
  wire [GRF_WAYS-1:0] mp_way_blocked_m2 = mp_reserved_m2 | (mp_way_dirty_m2 & {GRF_WAYS{!mp_wbb_free_m2}});
  wire mp_abort_m2 = mp_victim_m2 && (!coh_vic_valid_m2 || coh_vic_park_m2 || coh_vic_drop_m2 ||
      |(mp_vic_sel_m2 & mp_way_blocked_m2));
  assign mp_fill_go_m2 = mp_is_fill_m2 && !mp_abort_m2;
  assign mp_evict_m2 = mp_fill_go_m2 && mp_victim_m2;
  assign mp_fill_way_m2 = mp_victim_m2 ? mp_vic_way_m2 : mp_way_m2;
  wire [GRF_TAG_W-1:0] mp_tag_m2 = mp_line_m2[GRF_LINE_ADDR_W-1:GRF_SET_W];
  assign mp_vic_tag_m2 = mp_vic_tag_sel_m2;

  assign dp_mpf_drop = mp_is_fill_m2 && mp_victim_m2 && coh_vic_valid_m2 && coh_vic_drop_m2;
  assign dp_mpf_drop_idx = mp_mshr_m2;

  // Tags of invalid ways are written as zero so that no row holds unknown bits
  assign tag_wr_valid = mp_evict_m2;
  assign tag_busy = mp_is_fill_m2 && mp_victim_m2;
  assign tag_wr_set = mp_set_m2;
  assign tag_wr_way = mp_vic_way_m2;
  assign tag_wr_tag = mp_tag_m2;

  always @(*) begin
    for (way_index = 0; way_index < GRF_WAYS; way_index = way_index + 1) begin
      if (mp_vic_sel_m2[way_index]) begin
        tag_wr_row[way_index*GRF_TAG_W+:GRF_TAG_W] = mp_tag_m2;
      end else if (mp_way_valid_m2[way_index] || mp_reserved_m2[way_index]) begin
        tag_wr_row[way_index*GRF_TAG_W+:GRF_TAG_W] = mp_tag_row_m2[way_index*GRF_TAG_W+:GRF_TAG_W];
      end else begin
        tag_wr_row[way_index*GRF_TAG_W+:GRF_TAG_W] = {GRF_TAG_W{1'b0}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // AMO and probes
  // --------------------------------------------------------------------------

  assign mp_amo_aligned_m2 = (mp_size_m2 == GRF_SIZE_D && mp_off_m2[2:0] == 3'd0) ||
      (mp_size_m2 == GRF_SIZE_W && mp_off_m2[1:0] == 2'd0);
  assign mp_owned_m2 = mp_hit_m2 && mp_cur_owned_m2;
  assign mp_present_m2 = mp_hit_m2 && mp_cur_state_m2 != GRF_MESI_I;
  assign mp_amo_read_m2 = mp_is_amo_m2 && mp_amo_aligned_m2 && mp_owned_m2;
  // An SC without ownership fails at once, so it asks for no MSHR
  wire mp_amo_miss_m2 = mp_is_amo_m2 && mp_amo_aligned_m2 && !mp_owned_m2 && !mp_sc_m2;

  assign mreq_valid = mp_amo_miss_m2 || (mp_is_pf_m2 && !mp_present_m2) || (mp_is_prb_m2 && !mp_owned_m2);
  assign mreq_line = mp_line_m2;

  always @(*) begin
    case (mp_op_m2)
      OP_AMO: begin
        mreq_kind   = GRF_MREQ_ATOMIC;
        mreq_oldest = mp_oldest_m2;
        mreq_ssn    = mp_ssn_m2;
      end
      OP_PF: begin
        mreq_kind   = GRF_MREQ_PREFETCH;
        mreq_oldest = 1'b0;
        mreq_ssn    = mp_ssn_m2;
      end
      default: begin
        mreq_kind   = GRF_MREQ_STORE;
        mreq_oldest = mp_oldest_m2;
        mreq_ssn    = mp_ssn_m2;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // State writes and broadcasts
  // --------------------------------------------------------------------------

  assign mp_wr_valid_m2 = (mp_is_snoop_m2 && mp_snp_change_m2) || (mp_evict_m2 && mp_vic_valid_m2);
  assign mp_wr_set_m2   = mp_set_m2;
  assign mp_wr_way_m2   = mp_is_snoop_m2 ? mp_way_m2 : mp_vic_way_m2;

  always @(*) begin
    if (mp_is_snoop_m2 && !mp_unique_m2) begin
      mp_wr_state_m2 = GRF_MESI_S;
    end else begin
      mp_wr_state_m2 = GRF_MESI_I;
    end
  end

  assign dp_lost_valid = mp_wr_valid_m2;
  assign dp_lost_line = mp_is_snoop_m2 ? mp_line_m2 : {mp_vic_tag_m2, mp_set_m2};
  assign dp_lost_kind = !mp_is_snoop_m2 ? LOST_EVICT : mp_unique_m2 ? LOST_UNIQUE : LOST_SHARED;

  // The same broadcast in the form that the load pipes match. A shared snoop
  // leaves loads alone, and an eviction is matched by set and way, so the
  // victim tag never sits on the path from coh_vic_way_m2.
  assign snoop_lost_valid = mp_is_snoop_m2 && mp_snp_change_m2 && mp_unique_m2;
  assign snoop_lost_line = mp_line_m2;
  assign evict_valid = mp_evict_m2 && mp_vic_valid_m2;
  assign evict_set = mp_set_m2;
  assign evict_way = mp_vic_way_m2;

  assign dp_snp_line_valid_m2 = mp_is_snoop_m2;
  assign dp_snp_line_m2 = mp_line_m2;
  assign dp_wbq_cancel_m2 = mp_is_snoop_m2 && mp_snp_from_wbq_m2;

endmodule
