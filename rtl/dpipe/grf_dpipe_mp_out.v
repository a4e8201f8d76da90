// ============================================================================
// grf_dpipe_mp_out.v : maintenance pipe stages m3 and m4
// ============================================================================

module grf_dpipe_mp_out #(
    parameter integer RESP_DEPTH = 4
) (
    clk,
    rst_n,
    mp_go_m2,
    mp_valid_m2,
    mp_op_m2,
    mp_amo_read_m2,
    mp_line_m2,
    mp_way_m2,
    mp_id_m2,
    mp_age_m2,
    mp_mshr_m2,
    mp_beats_m2,
    mp_final_m2,
    mp_grant_m2,
    mp_prefetch_m2,
    mp_off_m2,
    mp_size_m2,
    mp_sbidx_m2,
    mp_resp_m2,
    mp_from_wbq_m2,
    mp_wbq_data_m2,
    mp_vic_dirty_m2,
    mp_vic_line_m2,
    mp_asked_m2,
    mp_owned_m2,
    mp_present_m2,
    mp_fault_m2,
    fill_data,
    bank_rdata,
    mrsp_valid,
    mrsp_ok,
    mrsp_idx,
    coh_snp_res_ready,
    dp_snp_res_valid_m3,
    dp_snp_res_id_m3,
    dp_snp_res_resp_m3,
    dp_snp_res_data_m3,
    dp_snp_res_rel_m3,
    dp_snp_res_age_m3,
    resp_count,
    mp_wr_valid_m3,
    mp_wr_set_m3,
    mp_wr_way_m3,
    mp_wr_state_m3,
    mp_wr_hash_m3,
    mp_wr_prefetch_m3,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_way,
    dp_fill_state,
    dp_fill_mshr,
    dp_mpf_done,
    dp_vic_valid,
    dp_vic_line,
    dp_vic_data,
    dp_amo_old_valid,
    dp_amo_old_data,
    dp_amo_status,
    dp_amo_mshr,
    atom_amo_new_valid,
    atom_amo_new_data,
    atom_amo_new_write,
    amo_use_valid,
    amo_use_set,
    amo_use_way,
    dp_pf_issued,
    dp_pf_dropped,
    dp_prb_res_valid,
    dp_prb_res_idx,
    dp_prb_res_owned,
    dp_prb_res_way,
    dp_prb_res_mshr,
    dp_prb_res_retry,
    mp_wr_valid_m4,
    mp_wr_set_m4,
    mp_wr_way_m4,
    mp_snoop_m3,
    mp_fill_m3,
    mp_mshr_m3,
    bank_use,
    bank_next,
    ce_lane,
    we_lane,
    row,
    wdata
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer AGE_W = 5;
  localparam integer OFF_W = GRF_LINE_OFF_W;
  localparam integer COUNT_W = $clog2(RESP_DEPTH) + 1;
  localparam integer WORDS = GRF_LINE_W / 32;

  localparam [2:0] OP_SNP = 3'd0;
  localparam [2:0] OP_REL = 3'd1;
  localparam [2:0] OP_FILL = 3'd2;
  localparam [2:0] OP_AMO = 3'd3;
  localparam [2:0] OP_PF = 3'd4;
  localparam [2:0] OP_PRB = 3'd5;

  localparam [1:0] AMO_DONE = 2'd0;
  localparam [1:0] AMO_MISSED = 2'd1;
  localparam [1:0] AMO_RETRY = 2'd2;
  localparam [1:0] AMO_FAULT = 2'd3;

  input clk;
  input rst_n;

  // m2 outcome, registered here
  input mp_go_m2;
  input mp_valid_m2;
  input [2:0] mp_op_m2;
  input mp_amo_read_m2;
  input [GRF_LINE_ADDR_W-1:0] mp_line_m2;
  input [GRF_WAY_W-1:0] mp_way_m2;
  input [GRF_SNP_ID_W-1:0] mp_id_m2;
  input [AGE_W-1:0] mp_age_m2;
  input [GRF_MSHR_IDX_W-1:0] mp_mshr_m2;
  input [GRF_BEATS-1:0] mp_beats_m2;
  input mp_final_m2;
  input [1:0] mp_grant_m2;
  input mp_prefetch_m2;
  input [OFF_W-1:0] mp_off_m2;
  input [1:0] mp_size_m2;
  input [GRF_SB_IDX_W-1:0] mp_sbidx_m2;
  input [2:0] mp_resp_m2;
  input mp_from_wbq_m2;
  input [GRF_LINE_W-1:0] mp_wbq_data_m2;
  input mp_vic_dirty_m2;
  input [GRF_LINE_ADDR_W-1:0] mp_vic_line_m2;
  input mp_asked_m2;
  input mp_owned_m2;
  input mp_present_m2;
  input mp_fault_m2;
  input [GRF_LINE_W-1:0] fill_data;
  input [GRF_LINE_W-1:0] bank_rdata;

  // MSHR answer to the m2 request
  input mrsp_valid;
  input mrsp_ok;
  input [GRF_MSHR_IDX_W-1:0] mrsp_idx;

  // Snoop answers
  input coh_snp_res_ready;
  output dp_snp_res_valid_m3;
  output [GRF_SNP_ID_W-1:0] dp_snp_res_id_m3;
  output [2:0] dp_snp_res_resp_m3;
  output [GRF_LINE_W-1:0] dp_snp_res_data_m3;
  output dp_snp_res_rel_m3;
  output [AGE_W-1:0] dp_snp_res_age_m3;
  output [COUNT_W-1:0] resp_count;

  // Fill install
  output mp_wr_valid_m3;
  output [GRF_SET_W-1:0] mp_wr_set_m3;
  output [GRF_WAY_W-1:0] mp_wr_way_m3;
  output [1:0] mp_wr_state_m3;
  output [GRF_WPRED_W-1:0] mp_wr_hash_m3;
  output mp_wr_prefetch_m3;
  output dp_fill_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_fill_line;
  output [GRF_WAY_W-1:0] dp_fill_way;
  output [1:0] dp_fill_state;
  output [GRF_MSHR_IDX_W-1:0] dp_fill_mshr;
  output dp_mpf_done;
  output dp_vic_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_vic_line;
  output [GRF_LINE_W-1:0] dp_vic_data;

  // AMO
  output dp_amo_old_valid;
  output reg [GRF_DATA_W-1:0] dp_amo_old_data;
  output [1:0] dp_amo_status;
  output [GRF_MSHR_IDX_W-1:0] dp_amo_mshr;
  input atom_amo_new_valid;
  input [GRF_DATA_W-1:0] atom_amo_new_data;
  input atom_amo_new_write;
  output amo_use_valid;
  output [GRF_SET_W-1:0] amo_use_set;
  output [GRF_WAY_W-1:0] amo_use_way;

  // Probes
  output dp_pf_issued;
  output dp_pf_dropped;
  output dp_prb_res_valid;
  output [GRF_SB_IDX_W-1:0] dp_prb_res_idx;
  output dp_prb_res_owned;
  output [GRF_WAY_W-1:0] dp_prb_res_way;
  output dp_prb_res_mshr;
  output dp_prb_res_retry;

  // AMO write
  output mp_wr_valid_m4;
  output [GRF_SET_W-1:0] mp_wr_set_m4;
  output [GRF_WAY_W-1:0] mp_wr_way_m4;

  // Stage status and bank use for m2
  output mp_snoop_m3;
  output mp_fill_m3;
  output reg [GRF_MSHR_IDX_W-1:0] mp_mshr_m3;
  output [GRF_BANKS-1:0] bank_use;
  output [GRF_BANKS-1:0] bank_next;
  output reg [GRF_LINE_BYTES-1:0] ce_lane;
  output reg [GRF_LINE_BYTES-1:0] we_lane;
  output reg [GRF_DATA_ROW_W-1:0] row;
  output reg [GRF_LINE_W-1:0] wdata;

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

  function [AGE_W-1:0] age_step;
    input [AGE_W-1:0] age;
    begin
      age_step = (age == {AGE_W{1'b1}}) ? age : age + 1'b1;
    end
  endfunction

  function [GRF_BANKS-1:0] one_bank;
    input [GRF_BANK_W-1:0] bank;
    begin
      one_bank = {{(GRF_BANKS - 1) {1'b0}}, 1'b1} << bank;
    end
  endfunction

  // --------------------------------------------------------------------------
  // m3
  // --------------------------------------------------------------------------

  reg                       mp_valid_m3;
  reg [                2:0] mp_op_m3;
  reg                       mp_done_m3;
  reg [GRF_LINE_ADDR_W-1:0] mp_line_m3;
  reg [      GRF_WAY_W-1:0] mp_way_m3;
  reg [   GRF_SNP_ID_W-1:0] mp_id_m3;
  reg [          AGE_W-1:0] mp_age_m3;
  reg [      GRF_BEATS-1:0] mp_beats_m3;
  reg                       mp_final_m3;
  reg [                1:0] mp_grant_m3;
  reg                       mp_prefetch_m3;
  reg [          OFF_W-1:0] mp_off_m3;
  reg [          WORDS-1:0] mp_word_sel_m3;
  reg [      GRF_BANKS-1:0] mp_dword_sel_m3;
  reg [                1:0] mp_size_m3;
  reg [   GRF_SB_IDX_W-1:0] mp_sbidx_m3;
  reg [                2:0] mp_resp_m3;
  reg                       mp_from_wbq_m3;
  reg [     GRF_LINE_W-1:0] mp_wbq_data_m3;
  reg                       mp_vic_dirty_m3;
  reg [GRF_LINE_ADDR_W-1:0] mp_vic_line_m3;
  reg                       mp_asked_m3;
  reg                       mp_owned_m3;
  reg                       mp_present_m3;
  reg                       mp_fault_m3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mp_valid_m3 <= 1'b0;
      mp_op_m3    <= OP_SNP;
      mp_done_m3  <= 1'b0;
    end else begin
      mp_valid_m3 <= mp_go_m2;
      mp_op_m3    <= mp_op_m2;
      mp_done_m3  <= mp_amo_read_m2;
    end
  end

  always @(posedge clk) begin
    if (mp_valid_m2) begin
      mp_line_m3      <= mp_line_m2;
      mp_way_m3       <= mp_way_m2;
      mp_id_m3        <= mp_id_m2;
      mp_age_m3       <= age_step(mp_age_m2);
      mp_mshr_m3      <= mp_mshr_m2;
      mp_beats_m3     <= mp_beats_m2;
      mp_final_m3     <= mp_final_m2;
      mp_grant_m3     <= mp_grant_m2;
      mp_prefetch_m3  <= mp_prefetch_m2;
      mp_off_m3       <= mp_off_m2;
      mp_word_sel_m3  <= {{(WORDS - 1) {1'b0}}, 1'b1} << mp_off_m2[OFF_W-1:2];
      mp_dword_sel_m3 <= one_bank(mp_off_m2[OFF_W-1:3]);
      mp_size_m3      <= mp_size_m2;
      mp_sbidx_m3     <= mp_sbidx_m2;
      mp_resp_m3      <= mp_resp_m2;
      mp_from_wbq_m3  <= mp_from_wbq_m2;
      mp_vic_dirty_m3 <= mp_vic_dirty_m2;
      mp_vic_line_m3  <= mp_vic_line_m2;
      mp_asked_m3     <= mp_asked_m2;
      mp_owned_m3     <= mp_owned_m2;
      mp_present_m3   <= mp_present_m2;
      mp_fault_m3     <= mp_fault_m2;
    end
    if (mp_from_wbq_m2) begin
      mp_wbq_data_m3 <= mp_wbq_data_m2;
    end
  end

  wire mp_is_snoop_m3 = mp_valid_m3 && (mp_op_m3 == OP_SNP || mp_op_m3 == OP_REL);
  wire mp_is_fill_m3 = mp_valid_m3 && mp_op_m3 == OP_FILL;
  wire mp_is_amo_m3 = mp_valid_m3 && mp_op_m3 == OP_AMO;
  wire mp_is_pf_m3 = mp_valid_m3 && mp_op_m3 == OP_PF;
  wire mp_is_prb_m3 = mp_valid_m3 && mp_op_m3 == OP_PRB;
  wire mp_install_m3 = mp_is_fill_m3 && mp_final_m3;
  wire mp_granted_m3 = mrsp_valid && mrsp_ok;
  wire [GRF_SET_W-1:0] mp_set_m3 = mp_line_m3[GRF_SET_W-1:0];

  assign mp_snoop_m3 = mp_is_snoop_m3;
  assign mp_fill_m3  = mp_is_fill_m3;

  // Snoop answer
  grf_dpipe_snprsp #(
      .DEPTH(RESP_DEPTH)
  ) u_snprsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mp_is_snoop_m3),
      .in_id    (mp_id_m3),
      .in_resp  (mp_resp_m3),
      .in_data  (mp_from_wbq_m3 ? mp_wbq_data_m3 : bank_rdata),
      .in_rel   (mp_op_m3 == OP_REL),
      .in_age   (mp_age_m3),
      .out_ready(coh_snp_res_ready),
      .out_valid(dp_snp_res_valid_m3),
      .out_id   (dp_snp_res_id_m3),
      .out_resp (dp_snp_res_resp_m3),
      .out_data (dp_snp_res_data_m3),
      .out_rel  (dp_snp_res_rel_m3),
      .out_age  (dp_snp_res_age_m3),
      .count    (resp_count)
  );

  // Fill install and victim data
  assign mp_wr_valid_m3 = mp_install_m3;
  assign mp_wr_set_m3 = mp_set_m3;
  assign mp_wr_way_m3 = mp_way_m3;
  assign mp_wr_state_m3 = mp_grant_m3;
  assign mp_wr_hash_m3 = hash_fold(mp_line_m3[GRF_LINE_ADDR_W-1:GRF_SET_W]);
  assign mp_wr_prefetch_m3 = mp_prefetch_m3;

  assign dp_fill_valid = mp_install_m3;
  assign dp_fill_line = mp_line_m3;
  assign dp_fill_way = mp_way_m3;
  assign dp_fill_state = mp_grant_m3;
  assign dp_fill_mshr = mp_mshr_m3;
  assign dp_mpf_done = mp_install_m3;

  assign dp_vic_valid = mp_is_fill_m3 && mp_vic_dirty_m3;
  assign dp_vic_line = mp_vic_line_m3;
  assign dp_vic_data = bank_rdata;

  // AMO old value, aligned to bit 0 and sign-extended from a word. Only
  // aligned words and doublewords complete, so one-hot word and doubleword
  // selects from m2 replace the shifter on the path into grf_atom.
  reg     [GRF_DATA_W-1:0] mp_old_m3;
  integer                  word_index;

  always @(*) begin
    mp_old_m3 = {GRF_DATA_W{1'b0}};
    for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
      mp_old_m3[31:0] = mp_old_m3[31:0] | ({32{mp_word_sel_m3[word_index]}} &
          bank_rdata[word_index*32+:32]);
    end
    for (word_index = 0; word_index < GRF_BANKS; word_index = word_index + 1) begin
      mp_old_m3[63:32] = mp_old_m3[63:32] | ({32{mp_dword_sel_m3[word_index]}} &
          bank_rdata[word_index*GRF_DATA_W+32+:32]);
    end
    if (mp_size_m3 == GRF_SIZE_D) begin
      dp_amo_old_data = mp_old_m3;
    end else begin
      dp_amo_old_data = {{32{mp_old_m3[31]}}, mp_old_m3[31:0]};
    end
  end

  assign dp_amo_old_valid = mp_is_amo_m3;
  assign dp_amo_status = mp_fault_m3 ? AMO_FAULT : mp_done_m3 ? AMO_DONE :
      mp_granted_m3 ? AMO_MISSED : AMO_RETRY;
  assign dp_amo_mshr = mrsp_idx;

  assign amo_use_valid = mp_is_amo_m3 && mp_done_m3;
  assign amo_use_set = mp_set_m3;
  assign amo_use_way = mp_way_m3;

  // Probe results
  assign dp_pf_issued = mp_is_pf_m3 && !mp_present_m3 && mp_granted_m3;
  assign dp_pf_dropped = mp_is_pf_m3 && (mp_present_m3 || !mp_granted_m3);
  assign dp_prb_res_valid = mp_is_prb_m3;
  assign dp_prb_res_idx = mp_sbidx_m3;
  assign dp_prb_res_owned = mp_owned_m3;
  assign dp_prb_res_way = mp_way_m3;
  assign dp_prb_res_mshr = !mp_owned_m3 && mp_asked_m3 && mp_granted_m3;
  assign dp_prb_res_retry = !mp_owned_m3 && !(mp_asked_m3 && mp_granted_m3);

  // --------------------------------------------------------------------------
  // m4
  // --------------------------------------------------------------------------

  reg                 mp_valid_m4;
  reg [GRF_SET_W-1:0] mp_set_m4;
  reg [GRF_WAY_W-1:0] mp_way_m4;
  reg [    OFF_W-1:0] mp_off_m4;
  reg [          1:0] mp_size_m4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mp_valid_m4 <= 1'b0;
    end else begin
      mp_valid_m4 <= mp_is_amo_m3 && mp_done_m3;
    end
  end

  always @(posedge clk) begin
    if (mp_is_amo_m3) begin
      mp_set_m4  <= mp_set_m3;
      mp_way_m4  <= mp_way_m3;
      mp_off_m4  <= mp_off_m3;
      mp_size_m4 <= mp_size_m3;
    end
  end

  wire mp_write_m4 = mp_valid_m4 && atom_amo_new_valid && atom_amo_new_write;
  wire [GRF_DW_BYTES-1:0] mp_lanes_m4 = ((mp_size_m4 == GRF_SIZE_D) ? 8'hFF : 8'h0F) << mp_off_m4[2:0];
  wire [GRF_DATA_W-1:0] mp_dword_m4 = atom_amo_new_data << {mp_off_m4[2:0], 3'b000};

  assign mp_wr_valid_m4 = mp_write_m4;
  assign mp_wr_set_m4   = mp_set_m4;
  assign mp_wr_way_m4   = mp_way_m4;

  // --------------------------------------------------------------------------
  // Data banks of m3 and m4
  // --------------------------------------------------------------------------

  wire [GRF_BANKS-1:0] bank_m3 = mp_is_fill_m3 ?
      {{(GRF_BANKS / 2) {mp_beats_m3[1]}}, {(GRF_BANKS / 2) {mp_beats_m3[0]}}} : {GRF_BANKS{1'b0}};
  wire [GRF_BANKS-1:0] bank_m4 = mp_valid_m4 ? one_bank(mp_off_m4[OFF_W-1:3]) : {GRF_BANKS{1'b0}};

  assign bank_use = bank_m3 | bank_m4;
  assign bank_next = (mp_is_amo_m3 && mp_done_m3) ? one_bank(
      mp_off_m3[OFF_W-1:3]
  ) : {GRF_BANKS{1'b0}};

  always @(*) begin
    ce_lane = {GRF_LINE_BYTES{1'b0}};
    we_lane = {GRF_LINE_BYTES{1'b0}};
    row     = {mp_way_m3, mp_set_m3};
    wdata   = fill_data;
    if (mp_is_fill_m3) begin
      ce_lane = {{(GRF_LINE_BYTES / 2) {mp_beats_m3[1]}}, {(GRF_LINE_BYTES / 2) {mp_beats_m3[0]}}};
      we_lane = ce_lane;
    end else if (mp_write_m4) begin
      ce_lane = {{(GRF_LINE_BYTES - GRF_LANES) {1'b0}}, mp_lanes_m4} << {mp_off_m4[OFF_W-1:3], 3'b000};
      we_lane = ce_lane;
      row = {mp_way_m4, mp_set_m4};
      wdata = {GRF_BANKS{mp_dword_m4}};
    end
  end

endmodule
