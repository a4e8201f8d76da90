// ============================================================================
// grf_dpipe_mp_out.v : maintenance pipe stages m3 and m4
// ============================================================================

module grf_dpipe_mp_out #(
    parameter integer RESP_DEPTH = 4
) (
    clk,
    rst_n,
    m2_go,
    m2_valid,
    m2_op,
    m2_amo_read,
    m2_line,
    m2_way,
    m2_id,
    m2_age,
    m2_mshr,
    m2_beats,
    m2_final,
    m2_grant,
    m2_prefetch,
    m2_off,
    m2_size,
    m2_sbidx,
    m2_resp,
    m2_from_wbq,
    m2_wbq_data,
    m2_vic_dirty,
    m2_vic_line,
    m2_asked,
    m2_owned,
    m2_present,
    m2_fault,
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
    m3_wr_valid,
    m3_wr_set,
    m3_wr_way,
    m3_wr_state,
    m3_wr_hash,
    m3_wr_prefetch,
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
    m4_wr_valid,
    m4_wr_set,
    m4_wr_way,
    m3_snoop,
    m3_fill,
    m3_mshr,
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

  input wire clk;
  input wire rst_n;

  // m2 outcome, registered here
  input wire m2_go;
  input wire m2_valid;
  input wire [2:0] m2_op;
  input wire m2_amo_read;
  input wire [GRF_LINE_ADDR_W-1:0] m2_line;
  input wire [GRF_WAY_W-1:0] m2_way;
  input wire [GRF_SNP_ID_W-1:0] m2_id;
  input wire [AGE_W-1:0] m2_age;
  input wire [GRF_MSHR_IDX_W-1:0] m2_mshr;
  input wire [GRF_BEATS-1:0] m2_beats;
  input wire m2_final;
  input wire [1:0] m2_grant;
  input wire m2_prefetch;
  input wire [OFF_W-1:0] m2_off;
  input wire [1:0] m2_size;
  input wire [GRF_SB_IDX_W-1:0] m2_sbidx;
  input wire [2:0] m2_resp;
  input wire m2_from_wbq;
  input wire [GRF_LINE_W-1:0] m2_wbq_data;
  input wire m2_vic_dirty;
  input wire [GRF_LINE_ADDR_W-1:0] m2_vic_line;
  input wire m2_asked;
  input wire m2_owned;
  input wire m2_present;
  input wire m2_fault;
  input wire [GRF_LINE_W-1:0] fill_data;
  input wire [GRF_LINE_W-1:0] bank_rdata;

  // MSHR answer to the m2 request
  input wire mrsp_valid;
  input wire mrsp_ok;
  input wire [GRF_MSHR_IDX_W-1:0] mrsp_idx;

  // Snoop answers
  input wire coh_snp_res_ready;
  output wire dp_snp_res_valid_m3;
  output wire [GRF_SNP_ID_W-1:0] dp_snp_res_id_m3;
  output wire [2:0] dp_snp_res_resp_m3;
  output wire [GRF_LINE_W-1:0] dp_snp_res_data_m3;
  output wire dp_snp_res_rel_m3;
  output wire [AGE_W-1:0] dp_snp_res_age_m3;
  output wire [COUNT_W-1:0] resp_count;

  // Fill install
  output wire m3_wr_valid;
  output wire [GRF_SET_W-1:0] m3_wr_set;
  output wire [GRF_WAY_W-1:0] m3_wr_way;
  output wire [1:0] m3_wr_state;
  output wire [GRF_WPRED_W-1:0] m3_wr_hash;
  output wire m3_wr_prefetch;
  output wire dp_fill_valid;
  output wire [GRF_LINE_ADDR_W-1:0] dp_fill_line;
  output wire [GRF_WAY_W-1:0] dp_fill_way;
  output wire [1:0] dp_fill_state;
  output wire [GRF_MSHR_IDX_W-1:0] dp_fill_mshr;
  output wire dp_mpf_done;
  output wire dp_vic_valid;
  output wire [GRF_LINE_ADDR_W-1:0] dp_vic_line;
  output wire [GRF_LINE_W-1:0] dp_vic_data;

  // AMO
  output wire dp_amo_old_valid;
  output reg [GRF_DATA_W-1:0] dp_amo_old_data;
  output wire [1:0] dp_amo_status;
  output wire [GRF_MSHR_IDX_W-1:0] dp_amo_mshr;
  input wire atom_amo_new_valid;
  input wire [GRF_DATA_W-1:0] atom_amo_new_data;
  input wire atom_amo_new_write;
  output wire amo_use_valid;
  output wire [GRF_SET_W-1:0] amo_use_set;
  output wire [GRF_WAY_W-1:0] amo_use_way;

  // Probes
  output wire dp_pf_issued;
  output wire dp_pf_dropped;
  output wire dp_prb_res_valid;
  output wire [GRF_SB_IDX_W-1:0] dp_prb_res_idx;
  output wire dp_prb_res_owned;
  output wire [GRF_WAY_W-1:0] dp_prb_res_way;
  output wire dp_prb_res_mshr;
  output wire dp_prb_res_retry;

  // AMO write
  output wire m4_wr_valid;
  output wire [GRF_SET_W-1:0] m4_wr_set;
  output wire [GRF_WAY_W-1:0] m4_wr_way;

  // Stage status and bank use for m2
  output wire m3_snoop;
  output wire m3_fill;
  output wire [GRF_MSHR_IDX_W-1:0] m3_mshr;
  output wire [GRF_BANKS-1:0] bank_use;
  output wire [GRF_BANKS-1:0] bank_next;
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

  reg                       m3_valid;
  reg [                2:0] m3_op;
  reg                       m3_done;
  reg [GRF_LINE_ADDR_W-1:0] m3_line;
  reg [      GRF_WAY_W-1:0] m3_way;
  reg [   GRF_SNP_ID_W-1:0] m3_id;
  reg [          AGE_W-1:0] m3_age;
  reg [ GRF_MSHR_IDX_W-1:0] m3_mshr_q;
  reg [      GRF_BEATS-1:0] m3_beats;
  reg                       m3_final;
  reg [                1:0] m3_grant;
  reg                       m3_prefetch;
  reg [          OFF_W-1:0] m3_off;
  reg [                1:0] m3_size;
  reg [   GRF_SB_IDX_W-1:0] m3_sbidx;
  reg [                2:0] m3_resp;
  reg                       m3_from_wbq;
  reg [     GRF_LINE_W-1:0] m3_wbq_data;
  reg                       m3_vic_dirty;
  reg [GRF_LINE_ADDR_W-1:0] m3_vic_line;
  reg                       m3_asked;
  reg                       m3_owned;
  reg                       m3_present;
  reg                       m3_fault;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m3_valid <= 1'b0;
      m3_op    <= OP_SNP;
      m3_done  <= 1'b0;
    end else begin
      m3_valid <= m2_go;
      m3_op    <= m2_op;
      m3_done  <= m2_amo_read;
    end
  end

  always @(posedge clk) begin
    if (m2_valid) begin
      m3_line      <= m2_line;
      m3_way       <= m2_way;
      m3_id        <= m2_id;
      m3_age       <= age_step(m2_age);
      m3_mshr_q    <= m2_mshr;
      m3_beats     <= m2_beats;
      m3_final     <= m2_final;
      m3_grant     <= m2_grant;
      m3_prefetch  <= m2_prefetch;
      m3_off       <= m2_off;
      m3_size      <= m2_size;
      m3_sbidx     <= m2_sbidx;
      m3_resp      <= m2_resp;
      m3_from_wbq  <= m2_from_wbq;
      m3_vic_dirty <= m2_vic_dirty;
      m3_vic_line  <= m2_vic_line;
      m3_asked     <= m2_asked;
      m3_owned     <= m2_owned;
      m3_present   <= m2_present;
      m3_fault     <= m2_fault;
    end
    if (m2_from_wbq) begin
      m3_wbq_data <= m2_wbq_data;
    end
  end

  wire m3_is_snoop = m3_valid && (m3_op == OP_SNP || m3_op == OP_REL);
  wire m3_is_fill = m3_valid && m3_op == OP_FILL;
  wire m3_is_amo = m3_valid && m3_op == OP_AMO;
  wire m3_is_pf = m3_valid && m3_op == OP_PF;
  wire m3_is_prb = m3_valid && m3_op == OP_PRB;
  wire m3_install = m3_is_fill && m3_final;
  wire m3_granted = mrsp_valid && mrsp_ok;
  wire [GRF_SET_W-1:0] m3_set = m3_line[GRF_SET_W-1:0];

  assign m3_snoop = m3_is_snoop;
  assign m3_fill  = m3_is_fill;
  assign m3_mshr  = m3_mshr_q;

  // Snoop answer
  grf_dpipe_snprsp #(
      .DEPTH(RESP_DEPTH)
  ) u_snprsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m3_is_snoop),
      .in_id    (m3_id),
      .in_resp  (m3_resp),
      .in_data  (m3_from_wbq ? m3_wbq_data : bank_rdata),
      .in_rel   (m3_op == OP_REL),
      .in_age   (m3_age),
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
  assign m3_wr_valid = m3_install;
  assign m3_wr_set = m3_set;
  assign m3_wr_way = m3_way;
  assign m3_wr_state = m3_grant;
  assign m3_wr_hash = hash_fold(m3_line[GRF_LINE_ADDR_W-1:GRF_SET_W]);
  assign m3_wr_prefetch = m3_prefetch;

  assign dp_fill_valid = m3_install;
  assign dp_fill_line = m3_line;
  assign dp_fill_way = m3_way;
  assign dp_fill_state = m3_grant;
  assign dp_fill_mshr = m3_mshr_q;
  assign dp_mpf_done = m3_install;

  assign dp_vic_valid = m3_is_fill && m3_vic_dirty;
  assign dp_vic_line = m3_vic_line;
  assign dp_vic_data = bank_rdata;

  // AMO old value, aligned to bit 0 and sign-extended from a word
  wire [GRF_DATA_W-1:0] m3_dword = bank_rdata[m3_off[OFF_W-1:3]*GRF_DATA_W+:GRF_DATA_W];
  wire [GRF_DATA_W-1:0] m3_shifted = m3_dword >> {m3_off[2:0], 3'b000};

  always @(*) begin
    if (m3_size == GRF_SIZE_D) begin
      dp_amo_old_data = m3_shifted;
    end else begin
      dp_amo_old_data = {{32{m3_shifted[31]}}, m3_shifted[31:0]};
    end
  end

  assign dp_amo_old_valid = m3_is_amo;
  assign dp_amo_status = m3_fault ? AMO_FAULT : m3_done ? AMO_DONE :
      m3_granted ? AMO_MISSED : AMO_RETRY;
  assign dp_amo_mshr = mrsp_idx;

  assign amo_use_valid = m3_is_amo && m3_done;
  assign amo_use_set = m3_set;
  assign amo_use_way = m3_way;

  // Probe results
  assign dp_pf_issued = m3_is_pf && !m3_present && m3_granted;
  assign dp_pf_dropped = m3_is_pf && (m3_present || !m3_granted);
  assign dp_prb_res_valid = m3_is_prb;
  assign dp_prb_res_idx = m3_sbidx;
  assign dp_prb_res_owned = m3_owned;
  assign dp_prb_res_way = m3_way;
  assign dp_prb_res_mshr = !m3_owned && m3_asked && m3_granted;
  assign dp_prb_res_retry = !m3_owned && !(m3_asked && m3_granted);

  // --------------------------------------------------------------------------
  // m4
  // --------------------------------------------------------------------------

  reg                 m4_valid;
  reg [GRF_SET_W-1:0] m4_set;
  reg [GRF_WAY_W-1:0] m4_way;
  reg [    OFF_W-1:0] m4_off;
  reg [          1:0] m4_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m4_valid <= 1'b0;
    end else begin
      m4_valid <= m3_is_amo && m3_done;
    end
  end

  always @(posedge clk) begin
    if (m3_is_amo) begin
      m4_set  <= m3_set;
      m4_way  <= m3_way;
      m4_off  <= m3_off;
      m4_size <= m3_size;
    end
  end

  wire m4_write = m4_valid && atom_amo_new_valid && atom_amo_new_write;
  wire [GRF_DW_BYTES-1:0] m4_lanes = ((m4_size == GRF_SIZE_D) ? 8'hFF : 8'h0F) << m4_off[2:0];
  wire [GRF_DATA_W-1:0] m4_dword = atom_amo_new_data << {m4_off[2:0], 3'b000};

  assign m4_wr_valid = m4_write;
  assign m4_wr_set   = m4_set;
  assign m4_wr_way   = m4_way;

  // --------------------------------------------------------------------------
  // Data banks of m3 and m4
  // --------------------------------------------------------------------------

  wire [GRF_BANKS-1:0] bank_m3 = m3_is_fill ?
      {{(GRF_BANKS / 2) {m3_beats[1]}}, {(GRF_BANKS / 2) {m3_beats[0]}}} : {GRF_BANKS{1'b0}};
  wire [GRF_BANKS-1:0] bank_m4 = m4_valid ? one_bank(m4_off[OFF_W-1:3]) : {GRF_BANKS{1'b0}};

  assign bank_use  = bank_m3 | bank_m4;
  assign bank_next = (m3_is_amo && m3_done) ? one_bank(m3_off[OFF_W-1:3]) : {GRF_BANKS{1'b0}};

  always @(*) begin
    ce_lane = {GRF_LINE_BYTES{1'b0}};
    we_lane = {GRF_LINE_BYTES{1'b0}};
    row     = {m3_way, m3_set};
    wdata   = fill_data;
    if (m3_is_fill) begin
      ce_lane = {{(GRF_LINE_BYTES / 2) {m3_beats[1]}}, {(GRF_LINE_BYTES / 2) {m3_beats[0]}}};
      we_lane = ce_lane;
    end else if (m4_write) begin
      ce_lane = {{(GRF_LINE_BYTES - GRF_LANES) {1'b0}}, m4_lanes} << {m4_off[OFF_W-1:3], 3'b000};
      we_lane = ce_lane;
      row     = {m4_way, m4_set};
      wdata   = {GRF_BANKS{m4_dword}};
    end
  end

endmodule
