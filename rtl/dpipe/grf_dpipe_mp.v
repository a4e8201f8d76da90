// ============================================================================
// grf_dpipe_mp.v : maintenance pipe, source choice and m0 to m2
// ============================================================================

module grf_dpipe_mp (
    clk,
    rst_n,
    rrb_rel_valid,
    rrb_rel_line,
    rrb_rel_snp_id,
    rrb_rel_unique,
    rrb_rel_age,
    dp_rel_ready,
    mshr_mpf_valid,
    mshr_mpf_idx,
    mshr_mpf_line,
    mshr_mpf_beat_mask,
    mshr_mpf_data,
    mshr_mpf_grant,
    mshr_mpf_prefetch,
    dp_mpf_ready,
    coh_snp_valid,
    coh_snp_id,
    coh_snp_line,
    coh_snp_unique,
    dp_snp_ready,
    atom_mp_valid,
    atom_mp_type,
    atom_mp_addr,
    atom_mp_size,
    atom_mp_oldest,
    atom_mp_ssn,
    dp_mp_ready,
    pf_req_valid,
    pf_req_line,
    dp_pf_ready,
    sb_prb_valid,
    sb_prb_idx,
    sb_prb_line,
    sb_prb_oldest,
    sb_prb_ssn,
    dp_prb_ready,
    tag_rd_ce,
    tag_rd_set,
    tag_row,
    tag_wr_valid,
    tag_wr_set,
    tag_wr_row,
    tag_wr_way,
    tag_wr_tag,
    mesi_q,
    plru_q,
    m2_wr_valid,
    m2_wr_set,
    m2_wr_way,
    m2_wr_state,
    m3_wr_valid,
    m3_wr_set,
    m3_wr_way,
    m3_wr_state,
    m3_wr_hash,
    m3_wr_prefetch,
    m4_wr_valid,
    m4_wr_set,
    m4_wr_way,
    use_valid,
    use_set,
    use_way,
    use_fresh,
    used_valid,
    used_mshr,
    amo_use_valid,
    amo_use_set,
    amo_use_way,
    rrb_snp_park_m1,
    rrb_snp_idx_m1,
    dp_snp_line_valid_m1,
    dp_snp_line_m1,
    dp_snp_unique_m1,
    dp_snp_line_valid_m2,
    dp_snp_line_m2,
    dp_park_valid_m1,
    dp_park_idx_m1,
    dp_park_snp_id_m1,
    dp_park_unique_m1,
    d1_valid,
    d1_line,
    d2_written,
    hold_valid,
    hold_line,
    dp_wbq_valid_m1,
    dp_wbq_line_m1,
    mshr_wbq_hit,
    mshr_wbq_queued,
    mshr_wbq_data,
    dp_wbq_cancel_m2,
    dp_vicq_valid_m1,
    dp_vicq_set_m1,
    dp_vicq_mshr_m1,
    dp_vicq_valid_ways_m1,
    dp_vicq_plru_m1,
    dp_vicq_prefetch_m1,
    dp_vicq_reserved_m1,
    coh_vic_valid_m2,
    coh_vic_way_m2,
    coh_vic_park_m2,
    coh_vic_drop_m2,
    mshr_wbb_free,
    dp_vic_valid,
    dp_vic_line,
    dp_vic_data,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_way,
    dp_fill_state,
    dp_fill_mshr,
    dp_mpf_done,
    dp_mpf_drop,
    dp_mpf_drop_idx,
    dp_lost_valid,
    dp_lost_line,
    dp_lost_kind,
    mreq_valid,
    mreq_line,
    mreq_kind,
    mreq_oldest,
    mreq_ssn,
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
    dp_amo_old_valid,
    dp_amo_old_data,
    dp_amo_status,
    dp_amo_mshr,
    atom_amo_new_valid,
    atom_amo_new_data,
    atom_amo_new_write,
    dp_pf_issued,
    dp_pf_dropped,
    dp_prb_res_valid,
    dp_prb_res_idx,
    dp_prb_res_owned,
    dp_prb_res_way,
    dp_prb_res_mshr,
    dp_prb_res_retry,
    bank_rdata,
    mp_bank,
    mp_ce_lane,
    mp_we_lane,
    mp_row,
    mp_wdata,
    mp_bank_next
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ROW_W = GRF_WAYS * GRF_TAG_W;
  localparam integer ENTRIES = GRF_SETS * GRF_WAYS;
  localparam integer USES = 3;
  localparam integer AGE_W = 5;
  localparam integer OFF_W = GRF_LINE_OFF_W;
  localparam integer RESP_DEPTH = 4;
  localparam integer BLOCK_W = 2;

  localparam [2:0] OP_SNP = 3'd0;
  localparam [2:0] OP_REL = 3'd1;
  localparam [2:0] OP_FILL = 3'd2;
  localparam [2:0] OP_AMO = 3'd3;
  localparam [2:0] OP_PF = 3'd4;
  localparam [2:0] OP_PRB = 3'd5;

  localparam [1:0] LOST_EVICT = 2'd0;
  localparam [1:0] LOST_UNIQUE = 2'd1;
  localparam [1:0] LOST_SHARED = 2'd2;

  input wire clk;
  input wire rst_n;

  // Released snoops
  input wire rrb_rel_valid;
  input wire [GRF_LINE_ADDR_W-1:0] rrb_rel_line;
  input wire [GRF_SNP_ID_W-1:0] rrb_rel_snp_id;
  input wire rrb_rel_unique;
  input wire [3:0] rrb_rel_age;
  output wire dp_rel_ready;

  // Fill writes
  input wire mshr_mpf_valid;
  input wire [GRF_MSHR_IDX_W-1:0] mshr_mpf_idx;
  input wire [GRF_LINE_ADDR_W-1:0] mshr_mpf_line;
  input wire [GRF_BEATS-1:0] mshr_mpf_beat_mask;
  input wire [GRF_LINE_W-1:0] mshr_mpf_data;
  input wire [1:0] mshr_mpf_grant;
  input wire mshr_mpf_prefetch;
  output wire dp_mpf_ready;

  // New snoops
  input wire coh_snp_valid;
  input wire [GRF_SNP_ID_W-1:0] coh_snp_id;
  input wire [GRF_LINE_ADDR_W-1:0] coh_snp_line;
  input wire coh_snp_unique;
  output wire dp_snp_ready;

  // AMO, LR and SC
  input wire atom_mp_valid;
  input wire [2:0] atom_mp_type;
  input wire [GRF_PA_W-1:0] atom_mp_addr;
  input wire [1:0] atom_mp_size;
  input wire atom_mp_oldest;
  input wire [GRF_SSN_W-1:0] atom_mp_ssn;
  output wire dp_mp_ready;

  // Prefetch and ownership probes
  input wire pf_req_valid;
  input wire [GRF_LINE_ADDR_W-1:0] pf_req_line;
  output wire dp_pf_ready;
  input wire sb_prb_valid;
  input wire [GRF_SB_IDX_W-1:0] sb_prb_idx;
  input wire [GRF_LINE_ADDR_W-1:0] sb_prb_line;
  input wire sb_prb_oldest;
  input wire [GRF_SSN_W-1:0] sb_prb_ssn;
  output wire dp_prb_ready;

  // Tag copy of this pipe, and the write into all copies
  output wire tag_rd_ce;
  output wire [GRF_SET_W-1:0] tag_rd_set;
  input wire [ROW_W-1:0] tag_row;
  output wire tag_wr_valid;
  output wire [GRF_SET_W-1:0] tag_wr_set;
  output reg [ROW_W-1:0] tag_wr_row;
  output wire [GRF_WAY_W-1:0] tag_wr_way;
  output wire [GRF_TAG_W-1:0] tag_wr_tag;

  input wire [ENTRIES*2-1:0] mesi_q;
  input wire [GRF_SETS*GRF_PLRU_W-1:0] plru_q;

  // State writes
  output wire m2_wr_valid;
  output wire [GRF_SET_W-1:0] m2_wr_set;
  output wire [GRF_WAY_W-1:0] m2_wr_way;
  output reg [1:0] m2_wr_state;
  output wire m3_wr_valid;
  output wire [GRF_SET_W-1:0] m3_wr_set;
  output wire [GRF_WAY_W-1:0] m3_wr_way;
  output wire [1:0] m3_wr_state;
  output wire [GRF_WPRED_W-1:0] m3_wr_hash;
  output wire m3_wr_prefetch;
  output wire m4_wr_valid;
  output wire [GRF_SET_W-1:0] m4_wr_set;
  output wire [GRF_WAY_W-1:0] m4_wr_way;

  // First use of fresh lines by loads and drains
  input wire [USES-1:0] use_valid;
  input wire [USES*GRF_SET_W-1:0] use_set;
  input wire [USES*GRF_WAY_W-1:0] use_way;
  output wire [GRF_LD_PORTS-1:0] use_fresh;
  output wire used_valid;
  output wire [GRF_MSHR_IDX_W-1:0] used_mshr;
  output wire amo_use_valid;
  output wire [GRF_SET_W-1:0] amo_use_set;
  output wire [GRF_WAY_W-1:0] amo_use_way;

  // RRB match and parking
  input wire rrb_snp_park_m1;
  input wire [GRF_RRB_IDX_W-1:0] rrb_snp_idx_m1;
  output wire dp_snp_line_valid_m1;
  output wire [GRF_LINE_ADDR_W-1:0] dp_snp_line_m1;
  output wire dp_snp_unique_m1;
  output wire dp_snp_line_valid_m2;
  output wire [GRF_LINE_ADDR_W-1:0] dp_snp_line_m2;
  output wire dp_park_valid_m1;
  output wire [GRF_RRB_IDX_W-1:0] dp_park_idx_m1;
  output wire [GRF_SNP_ID_W-1:0] dp_park_snp_id_m1;
  output wire dp_park_unique_m1;

  // Drain in d1, and the snoop held for a second pass
  input wire d1_valid;
  input wire [GRF_LINE_ADDR_W-1:0] d1_line;
  input wire d2_written;
  output wire hold_valid;
  output wire [GRF_LINE_ADDR_W-1:0] hold_line;

  // Write-back buffer check
  output wire dp_wbq_valid_m1;
  output wire [GRF_LINE_ADDR_W-1:0] dp_wbq_line_m1;
  input wire mshr_wbq_hit;
  input wire mshr_wbq_queued;
  input wire [GRF_LINE_W-1:0] mshr_wbq_data;
  output wire dp_wbq_cancel_m2;

  // Victim choice
  output wire dp_vicq_valid_m1;
  output wire [GRF_SET_W-1:0] dp_vicq_set_m1;
  output wire [GRF_MSHR_IDX_W-1:0] dp_vicq_mshr_m1;
  output wire [GRF_WAYS-1:0] dp_vicq_valid_ways_m1;
  output wire [GRF_PLRU_W-1:0] dp_vicq_plru_m1;
  output wire dp_vicq_prefetch_m1;
  output wire [GRF_WAYS-1:0] dp_vicq_reserved_m1;
  input wire coh_vic_valid_m2;
  input wire [GRF_WAY_W-1:0] coh_vic_way_m2;
  input wire coh_vic_park_m2;
  input wire coh_vic_drop_m2;
  input wire mshr_wbb_free;
  output wire dp_vic_valid;
  output wire [GRF_LINE_ADDR_W-1:0] dp_vic_line;
  output wire [GRF_LINE_W-1:0] dp_vic_data;

  // Broadcasts
  output wire dp_fill_valid;
  output wire [GRF_LINE_ADDR_W-1:0] dp_fill_line;
  output wire [GRF_WAY_W-1:0] dp_fill_way;
  output wire [1:0] dp_fill_state;
  output wire [GRF_MSHR_IDX_W-1:0] dp_fill_mshr;
  output wire dp_mpf_done;
  output wire dp_mpf_drop;
  output wire [GRF_MSHR_IDX_W-1:0] dp_mpf_drop_idx;
  output wire dp_lost_valid;
  output wire [GRF_LINE_ADDR_W-1:0] dp_lost_line;
  output wire [1:0] dp_lost_kind;

  // MSHR port 3 (m2), answer in m3
  output wire mreq_valid;
  output wire [GRF_LINE_ADDR_W-1:0] mreq_line;
  output reg [1:0] mreq_kind;
  output reg mreq_oldest;
  output reg [GRF_SSN_W-1:0] mreq_ssn;
  input wire mrsp_valid;
  input wire mrsp_ok;
  input wire [GRF_MSHR_IDX_W-1:0] mrsp_idx;

  // Snoop responses
  input wire coh_snp_res_ready;
  output wire dp_snp_res_valid_m3;
  output wire [GRF_SNP_ID_W-1:0] dp_snp_res_id_m3;
  output wire [2:0] dp_snp_res_resp_m3;
  output wire [GRF_LINE_W-1:0] dp_snp_res_data_m3;
  output wire dp_snp_res_rel_m3;
  output wire [AGE_W-1:0] dp_snp_res_age_m3;

  // AMO results
  output wire dp_amo_old_valid;
  output reg [GRF_DATA_W-1:0] dp_amo_old_data;
  output wire [1:0] dp_amo_status;
  output wire [GRF_MSHR_IDX_W-1:0] dp_amo_mshr;
  input wire atom_amo_new_valid;
  input wire [GRF_DATA_W-1:0] atom_amo_new_data;
  input wire atom_amo_new_write;

  // Probe results
  output wire dp_pf_issued;
  output wire dp_pf_dropped;
  output wire dp_prb_res_valid;
  output wire [GRF_SB_IDX_W-1:0] dp_prb_res_idx;
  output wire dp_prb_res_owned;
  output wire [GRF_WAY_W-1:0] dp_prb_res_way;
  output wire dp_prb_res_mshr;
  output wire dp_prb_res_retry;

  // Data banks
  input wire [GRF_LINE_W-1:0] bank_rdata;
  output wire [GRF_BANKS-1:0] mp_bank;
  output reg [GRF_LINE_BYTES-1:0] mp_ce_lane;
  output reg [GRF_LINE_BYTES-1:0] mp_we_lane;
  output reg [GRF_DATA_ROW_W-1:0] mp_row;
  output reg [GRF_LINE_W-1:0] mp_wdata;
  output wire [GRF_BANKS-1:0] mp_bank_next;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function [AGE_W-1:0] age_step;
    input [AGE_W-1:0] age;
    begin
      age_step = (age == {AGE_W{1'b1}}) ? age : age + 1'b1;
    end
  endfunction

  function [GRF_BANKS-1:0] beat_banks;
    input [GRF_BEATS-1:0] beats;
    begin
      beat_banks = {{(GRF_BANKS / 2) {beats[1]}}, {(GRF_BANKS / 2) {beats[0]}}};
    end
  endfunction

  function [GRF_BANKS-1:0] one_bank;
    input [GRF_BANK_W-1:0] bank;
    begin
      one_bank = {{(GRF_BANKS - 1) {1'b0}}, 1'b1} << bank;
    end
  endfunction

  integer way_index;

  // --------------------------------------------------------------------------
  // m0: source selection
  // --------------------------------------------------------------------------

  reg m1_valid;
  reg [2:0] m1_op;
  reg [GRF_LINE_ADDR_W-1:0] m1_line;
  reg [GRF_WAY_W-1:0] m1_way;
  reg [GRF_SNP_ID_W-1:0] m1_id;
  reg m1_unique;
  reg [AGE_W-1:0] m1_age;
  reg [GRF_MSHR_IDX_W-1:0] m1_mshr;
  reg [GRF_BEATS-1:0] m1_beats;
  reg m1_first;
  reg m1_final;
  reg [1:0] m1_grant;
  reg m1_prefetch;
  reg [OFF_W-1:0] m1_off;
  reg [1:0] m1_size;
  reg m1_sc;
  reg m1_oldest;
  reg [GRF_SSN_W-1:0] m1_ssn;
  reg [GRF_SB_IDX_W-1:0] m1_sbidx;

  reg m2_valid;
  reg [2:0] m2_op;

  reg hold_valid_q;
  reg [2:0] hold_op;
  reg [GRF_LINE_ADDR_W-1:0] hold_line_q;
  reg [GRF_SNP_ID_W-1:0] hold_id;
  reg hold_unique;
  reg [AGE_W-1:0] hold_age;

  reg [BLOCK_W-1:0] block_count;
  reg [GRF_LINE_W-1:0] fill_data_q;

  wire gnt_retry;
  wire gnt_rel;
  wire gnt_fill;
  wire gnt_snp;
  wire gnt_amo;
  wire gnt_pf;
  wire gnt_prb;

  wire of_ok;
  wire of_cont;
  wire [GRF_WAY_W-1:0] of_way;
  wire [GRF_BEATS-1:0] of_written;
  wire [GRF_MSHR_ENTRIES-1:0] of_inflight;
  wire [2:0] resp_count;
  wire m3_snoop;
  wire m3_fill;
  wire [GRF_MSHR_IDX_W-1:0] m3_mshr;
  wire [GRF_BANKS-1:0] out_bank;
  wire [GRF_BANKS-1:0] out_bank_next;
  wire [GRF_LINE_BYTES-1:0] out_ce_lane;
  wire [GRF_LINE_BYTES-1:0] out_we_lane;
  wire [GRF_DATA_ROW_W-1:0] out_row;
  wire [GRF_LINE_W-1:0] out_wdata;

  wire m1_snoop = m1_op == OP_SNP || m1_op == OP_REL;
  wire m2_snoop = m2_op == OP_SNP || m2_op == OP_REL;

  // Every snoop in flight may need a queue slot when coh is not ready
  wire [3:0] snoops_in_flight = {3'b000, m1_valid && m1_snoop} + {3'b000, m2_valid && m2_snoop} +
      {3'b000, m3_snoop} + {3'b000, hold_valid_q};
  wire resp_room = {1'b0, resp_count} + snoops_in_flight < RESP_DEPTH[3:0];

  wire rel_soon;

  grf_dpipe_mp_sel u_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .block    (block_count != {BLOCK_W{1'b0}}),
      .rel_soon (rel_soon),
      .req_retry(hold_valid_q),
      .req_rel  (rrb_rel_valid && resp_room),
      .req_fill (of_ok),
      .req_snp  (coh_snp_valid && resp_room && !hold_valid_q),
      .req_amo  (atom_mp_valid),
      .req_pf   (pf_req_valid),
      .req_prb  (sb_prb_valid),
      .gnt_retry(gnt_retry),
      .gnt_rel  (gnt_rel),
      .gnt_fill (gnt_fill),
      .gnt_snp  (gnt_snp),
      .gnt_amo  (gnt_amo),
      .gnt_pf   (gnt_pf),
      .gnt_prb  (gnt_prb)
  );

  assign dp_rel_ready = gnt_rel;
  assign dp_mpf_ready = gnt_fill;
  assign dp_snp_ready = gnt_snp;
  assign dp_mp_ready  = gnt_amo;
  assign dp_pf_ready  = gnt_pf;
  assign dp_prb_ready = gnt_prb;

  wire any_gnt = gnt_retry | gnt_rel | gnt_fill | gnt_snp | gnt_amo | gnt_pf | gnt_prb;

  reg [GRF_LINE_ADDR_W-1:0] m0_line;

  always @(*) begin
    case (1'b1)
      gnt_retry: m0_line = hold_line_q;
      gnt_rel:   m0_line = rrb_rel_line;
      gnt_fill:  m0_line = mshr_mpf_line;
      gnt_snp:   m0_line = coh_snp_line;
      gnt_amo:   m0_line = atom_mp_addr[GRF_PA_W-1:OFF_W];
      gnt_pf:    m0_line = pf_req_line;
      default:   m0_line = sb_prb_line;
    endcase
  end

  // A released snoop reads the tags as well, although its entry kept the way.
  // The entry may have been made in the cycle its line was chosen as a
  // victim, and the kept way then holds another line.
  assign tag_rd_ce  = any_gnt;
  assign tag_rd_set = m0_line[GRF_SET_W-1:0];

  // A fill holds the banks in m2 and m3 and writes the tags in m2, and an AMO
  // holds its bank until its write in m4, so nothing else starts meanwhile.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= {BLOCK_W{1'b0}};
    end else if (gnt_fill) begin
      block_count <= 2'd2;
    end else if (gnt_amo) begin
      block_count <= 2'd3;
    end else if (block_count != {BLOCK_W{1'b0}}) begin
      block_count <= block_count - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gnt_fill) begin
      fill_data_q <= mshr_mpf_data;
    end
  end

  // --------------------------------------------------------------------------
  // m1
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= any_gnt;
    end
  end

  always @(posedge clk) begin
    if (any_gnt) begin
      m1_line <= m0_line;
      m1_way <= of_way;
      m1_id <= gnt_retry ? hold_id : gnt_rel ? rrb_rel_snp_id : coh_snp_id;
      m1_unique <= gnt_retry ? hold_unique : gnt_rel ? rrb_rel_unique : coh_snp_unique;
      m1_age <= gnt_retry ? age_step(
          hold_age
      ) : gnt_rel ? age_step(
          {1'b0, rrb_rel_age}
      ) : {AGE_W{1'b0}};
      m1_mshr <= mshr_mpf_idx;
      m1_beats <= of_cont ? (mshr_mpf_beat_mask & ~of_written) : mshr_mpf_beat_mask;
      m1_first <= !of_cont;
      m1_final    <= (mshr_mpf_beat_mask | (of_cont ? of_written : {GRF_BEATS{1'b0}})) ==
          {GRF_BEATS{1'b1}};
      m1_grant <= mshr_mpf_grant;
      m1_prefetch <= mshr_mpf_prefetch;
      m1_off <= atom_mp_addr[OFF_W-1:0];
      m1_size <= atom_mp_size;
      m1_sc <= atom_mp_type == GRF_SOP_SC;
      m1_oldest <= gnt_amo ? atom_mp_oldest : sb_prb_oldest;
      m1_ssn <= gnt_amo ? atom_mp_ssn : sb_prb_ssn;
      m1_sbidx <= sb_prb_idx;
      case (1'b1)
        gnt_retry: m1_op <= hold_op;
        gnt_rel:   m1_op <= OP_REL;
        gnt_fill:  m1_op <= OP_FILL;
        gnt_snp:   m1_op <= OP_SNP;
        gnt_amo:   m1_op <= OP_AMO;
        gnt_pf:    m1_op <= OP_PF;
        default:   m1_op <= OP_PRB;
      endcase
    end
  end

  wire [GRF_SET_W-1:0] m1_set = m1_line[GRF_SET_W-1:0];
  wire [GRF_TAG_W-1:0] m1_tag = m1_line[GRF_LINE_ADDR_W-1:GRF_SET_W];
  wire [GRF_WAYS*2-1:0] m1_mesi_row = mesi_q[m1_set*GRF_WAYS*2+:GRF_WAYS*2];
  reg [GRF_WAYS-1:0] m1_way_valid;
  reg m1_tag_hit;
  reg [GRF_WAY_W-1:0] m1_tag_way;

  always @(*) begin
    m1_tag_hit = 1'b0;
    m1_tag_way = {GRF_WAY_W{1'b0}};
    for (way_index = GRF_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
      m1_way_valid[way_index] = m1_mesi_row[way_index*2+:2] != GRF_MESI_I;
      if (m1_way_valid[way_index] && tag_row[way_index*GRF_TAG_W+:GRF_TAG_W] == m1_tag) begin
        m1_tag_hit = 1'b1;
        m1_tag_way = way_index[GRF_WAY_W-1:0];
      end
    end
  end

  // Continuing fills use the way they carry
  wire m1_kept_way = m1_op == OP_FILL && !m1_first;
  wire [GRF_WAY_W-1:0] m1_use_way = m1_kept_way ? m1_way : m1_tag_way;
  wire [1:0] m1_state = m1_mesi_row[m1_use_way*2+:2];
  wire m1_hit = m1_kept_way ? m1_state != GRF_MESI_I : m1_tag_hit;
  wire m1_victim = m1_op == OP_FILL && m1_first && !m1_tag_hit;

  // Snoop against the RRB and against a drain in d1
  wire m1_meet = d1_valid && d1_line == m1_line;
  wire m1_park = m1_valid && m1_op == OP_SNP && rrb_snp_park_m1;
  wire m1_retry = m1_valid && m1_snoop && !m1_park && m1_meet;
  wire m1_go = m1_valid && !m1_park && !m1_retry;

  // Parked snoops not yet handed back by the RRB
  reg [GRF_RRB_IDX_W:0] parked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= {(GRF_RRB_IDX_W + 1) {1'b0}};
    end else if (m1_park != gnt_rel) begin
      parked_q <= m1_park ? parked_q + 1'b1 : parked_q - 1'b1;
    end
  end

  // A drain written in d1 can release a parked snoop two cycles later. A fill
  // or AMO started in d1 or d2 of that drain would stop the pipe just when
  // the released snoop arrives, so neither starts then while a snoop is
  // parked, unless its class is starving.
  assign rel_soon = (parked_q != {(GRF_RRB_IDX_W + 1) {1'b0}}) && (d1_valid || d2_written);

  assign dp_snp_line_valid_m1 = m1_valid && m1_snoop;
  assign dp_snp_line_m1 = m1_line;
  assign dp_snp_unique_m1 = m1_unique;
  assign dp_park_valid_m1 = m1_park;
  assign dp_park_idx_m1 = rrb_snp_idx_m1;
  assign dp_park_snp_id_m1 = m1_id;
  assign dp_park_unique_m1 = m1_unique;

  assign dp_wbq_valid_m1 = m1_valid && m1_snoop;
  assign dp_wbq_line_m1 = m1_line;

  wire [GRF_WAYS-1:0] m1_reserved;

  assign dp_vicq_valid_m1 = m1_valid && m1_victim;
  assign dp_vicq_set_m1 = m1_set;
  assign dp_vicq_mshr_m1 = m1_mshr;
  assign dp_vicq_valid_ways_m1 = m1_way_valid | m1_reserved;
  assign dp_vicq_plru_m1 = plru_q[m1_set*GRF_PLRU_W+:GRF_PLRU_W];
  assign dp_vicq_prefetch_m1 = m1_prefetch;
  assign dp_vicq_reserved_m1 = m1_reserved;

  // A snoop that meets an in-order drain in d1 goes around again behind it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (m1_retry) begin
      hold_valid_q <= 1'b1;
    end else if (gnt_retry) begin
      hold_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (m1_retry) begin
      hold_op     <= m1_op;
      hold_line_q <= m1_line;
      hold_id     <= m1_id;
      hold_unique <= m1_unique;
      hold_age    <= age_step(m1_age);
    end else if (hold_valid_q) begin
      hold_age <= age_step(hold_age);
    end
  end

  assign hold_valid = hold_valid_q;
  assign hold_line  = hold_line_q;

  // --------------------------------------------------------------------------
  // m2
  // --------------------------------------------------------------------------

  reg [GRF_LINE_ADDR_W-1:0] m2_line;
  reg [      GRF_WAY_W-1:0] m2_way;
  reg [   GRF_SNP_ID_W-1:0] m2_id;
  reg                       m2_unique;
  reg [          AGE_W-1:0] m2_age;
  reg [ GRF_MSHR_IDX_W-1:0] m2_mshr;
  reg [      GRF_BEATS-1:0] m2_beats;
  reg                       m2_first;
  reg                       m2_final;
  reg [                1:0] m2_grant;
  reg                       m2_prefetch;
  reg [          OFF_W-1:0] m2_off;
  reg [                1:0] m2_size;
  reg                       m2_sc;
  reg                       m2_oldest;
  reg [      GRF_SSN_W-1:0] m2_ssn;
  reg [   GRF_SB_IDX_W-1:0] m2_sbidx;
  reg                       m2_hit;
  reg [                1:0] m2_state;
  reg                       m2_victim;
  reg                       m2_wbq_hit;
  reg                       m2_wbq_queued;
  reg [     GRF_LINE_W-1:0] m2_wbq_data;
  reg [          ROW_W-1:0] m2_tag_row;
  reg [       GRF_WAYS-1:0] m2_reserved;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m2_valid <= 1'b0;
      m2_op    <= OP_SNP;
    end else begin
      m2_valid <= m1_go;
      m2_op    <= m1_op;
    end
  end

  always @(posedge clk) begin
    if (m1_valid) begin
      m2_line     <= m1_line;
      m2_way      <= m1_use_way;
      m2_id       <= m1_id;
      m2_unique   <= m1_unique;
      m2_age      <= age_step(m1_age);
      m2_mshr     <= m1_mshr;
      m2_beats    <= m1_beats;
      m2_first    <= m1_first;
      m2_final    <= m1_final;
      m2_grant    <= m1_grant;
      m2_prefetch <= m1_prefetch;
      m2_off      <= m1_off;
      m2_size     <= m1_size;
      m2_sc       <= m1_sc;
      m2_oldest   <= m1_oldest;
      m2_ssn      <= m1_ssn;
      m2_sbidx    <= m1_sbidx;
      m2_hit      <= m1_hit;
      m2_state    <= m1_state;
      m2_victim   <= m1_victim;
      m2_reserved <= m1_reserved;
      m2_tag_row  <= tag_row;
    end
    if (m1_valid && m1_snoop) begin
      m2_wbq_hit    <= mshr_wbq_hit;
      m2_wbq_queued <= mshr_wbq_queued;
      m2_wbq_data   <= mshr_wbq_data;
    end
  end

  wire [GRF_SET_W-1:0] m2_set = m2_line[GRF_SET_W-1:0];
  wire [GRF_WAYS*2-1:0] m2_mesi_row = mesi_q[m2_set*GRF_WAYS*2+:GRF_WAYS*2];
  wire [1:0] m2_cur_state = m2_mesi_row[m2_way*2+:2];
  wire m2_cur_owned = m2_cur_state == GRF_MESI_E || m2_cur_state == GRF_MESI_M;
  wire m2_is_snoop = m2_valid && m2_snoop;
  wire m2_is_fill = m2_valid && m2_op == OP_FILL;
  wire m2_is_amo = m2_valid && m2_op == OP_AMO;
  wire m2_is_pf = m2_valid && m2_op == OP_PF;
  wire m2_is_prb = m2_valid && m2_op == OP_PRB;

  // Snoop outcome
  wire m2_snp_present = m2_hit;
  wire m2_snp_dirty = m2_snp_present && m2_state == GRF_MESI_M;
  wire m2_snp_owned = m2_state == GRF_MESI_E || m2_state == GRF_MESI_M;
  wire m2_snp_change = m2_snp_present && (m2_unique || m2_snp_owned);
  wire m2_snp_from_wbq = !m2_snp_present && m2_wbq_hit && m2_wbq_queued;
  reg [2:0] m2_resp;

  always @(*) begin
    if (m2_snp_present) begin
      if (m2_snp_dirty) begin
        m2_resp = m2_unique ? GRF_SNPRESP_I_D : GRF_SNPRESP_S_D;
      end else begin
        m2_resp = m2_unique ? GRF_SNPRESP_I : GRF_SNPRESP_S;
      end
    end else if (m2_wbq_hit) begin
      m2_resp = m2_wbq_queued ? GRF_SNPRESP_I_D : GRF_SNPRESP_I_WB;
    end else begin
      m2_resp = GRF_SNPRESP_I;
    end
  end

  // Fill: victim from coh, or the way already holding the line
  wire [GRF_WAY_W-1:0] m2_vic_way = coh_vic_way_m2;
  wire [1:0] m2_vic_state = m2_mesi_row[m2_vic_way*2+:2];
  wire m2_vic_valid = m2_vic_state != GRF_MESI_I;
  wire m2_vic_dirty = m2_vic_state == GRF_MESI_M;
  wire m2_abort = m2_victim && (!coh_vic_valid_m2 || coh_vic_park_m2 || coh_vic_drop_m2 ||
      m2_reserved[m2_vic_way] || (m2_vic_dirty && !mshr_wbb_free));
  wire m2_fill_go = m2_is_fill && !m2_abort;
  wire m2_evict = m2_fill_go && m2_victim;
  wire [GRF_WAY_W-1:0] m2_fill_way = m2_victim ? m2_vic_way : m2_way;
  wire [GRF_TAG_W-1:0] m2_tag = m2_line[GRF_LINE_ADDR_W-1:GRF_SET_W];
  wire [GRF_TAG_W-1:0] m2_vic_tag = m2_tag_row[m2_vic_way*GRF_TAG_W+:GRF_TAG_W];

  assign dp_mpf_drop = m2_is_fill && m2_victim && coh_vic_valid_m2 && coh_vic_drop_m2;
  assign dp_mpf_drop_idx = m2_mshr;

  // Tags of invalid ways are written as zero so that no row holds unknown bits
  assign tag_wr_valid = m2_evict;
  assign tag_wr_set = m2_set;
  assign tag_wr_way = m2_vic_way;
  assign tag_wr_tag = m2_tag;

  always @(*) begin
    for (way_index = 0; way_index < GRF_WAYS; way_index = way_index + 1) begin
      if (way_index[GRF_WAY_W-1:0] == m2_vic_way) begin
        tag_wr_row[way_index*GRF_TAG_W+:GRF_TAG_W] = m2_tag;
      end else if (m2_mesi_row[way_index*2+:2] != GRF_MESI_I || m2_reserved[way_index]) begin
        tag_wr_row[way_index*GRF_TAG_W+:GRF_TAG_W] = m2_tag_row[way_index*GRF_TAG_W+:GRF_TAG_W];
      end else begin
        tag_wr_row[way_index*GRF_TAG_W+:GRF_TAG_W] = {GRF_TAG_W{1'b0}};
      end
    end
  end

  // AMO and probes
  wire m2_amo_aligned = (m2_size == GRF_SIZE_D && m2_off[2:0] == 3'd0) ||
      (m2_size == GRF_SIZE_W && m2_off[1:0] == 2'd0);
  wire m2_owned = m2_hit && m2_cur_owned;
  wire m2_present = m2_hit && m2_cur_state != GRF_MESI_I;
  wire m2_amo_read = m2_is_amo && m2_amo_aligned && m2_owned;
  // An SC without ownership fails at once, so it asks for no MSHR
  wire m2_amo_miss = m2_is_amo && m2_amo_aligned && !m2_owned && !m2_sc;

  assign mreq_valid = m2_amo_miss || (m2_is_pf && !m2_present) || (m2_is_prb && !m2_owned);
  assign mreq_line  = m2_line;

  always @(*) begin
    case (m2_op)
      OP_AMO: begin
        mreq_kind   = GRF_MREQ_ATOMIC;
        mreq_oldest = m2_oldest;
        mreq_ssn    = m2_ssn;
      end
      OP_PF: begin
        mreq_kind   = GRF_MREQ_PREFETCH;
        mreq_oldest = 1'b0;
        mreq_ssn    = m2_ssn;
      end
      default: begin
        mreq_kind   = GRF_MREQ_STORE;
        mreq_oldest = m2_oldest;
        mreq_ssn    = m2_ssn;
      end
    endcase
  end

  // State writes and broadcasts of m2
  assign m2_wr_valid = (m2_is_snoop && m2_snp_change) || (m2_evict && m2_vic_valid);
  assign m2_wr_set   = m2_set;
  assign m2_wr_way   = m2_is_snoop ? m2_way : m2_vic_way;

  always @(*) begin
    if (m2_is_snoop && !m2_unique) begin
      m2_wr_state = GRF_MESI_S;
    end else begin
      m2_wr_state = GRF_MESI_I;
    end
  end

  assign dp_lost_valid = m2_wr_valid;
  assign dp_lost_line = m2_is_snoop ? m2_line : {m2_vic_tag, m2_set};
  assign dp_lost_kind = !m2_is_snoop ? LOST_EVICT : m2_unique ? LOST_UNIQUE : LOST_SHARED;

  assign dp_snp_line_valid_m2 = m2_is_snoop;
  assign dp_snp_line_m2 = m2_line;
  assign dp_wbq_cancel_m2 = m2_is_snoop && m2_snp_from_wbq;

  // --------------------------------------------------------------------------
  // m3 and m4
  // --------------------------------------------------------------------------

  grf_dpipe_mp_out #(
      .RESP_DEPTH(RESP_DEPTH)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .m2_go              (m2_valid && (!m2_is_fill || m2_fill_go)),
      .m2_valid           (m2_valid),
      .m2_op              (m2_op),
      .m2_amo_read        (m2_amo_read),
      .m2_line            (m2_line),
      .m2_way             (m2_fill_way),
      .m2_id              (m2_id),
      .m2_age             (m2_age),
      .m2_mshr            (m2_mshr),
      .m2_beats           (m2_beats),
      .m2_final           (m2_final),
      .m2_grant           (m2_grant),
      .m2_prefetch        (m2_prefetch),
      .m2_off             (m2_off),
      .m2_size            (m2_size),
      .m2_sbidx           (m2_sbidx),
      .m2_resp            (m2_resp),
      .m2_from_wbq        (m2_is_snoop && m2_snp_from_wbq),
      .m2_wbq_data        (m2_wbq_data),
      .m2_vic_dirty       (m2_evict && m2_vic_dirty),
      .m2_vic_line        ({m2_vic_tag, m2_set}),
      .m2_asked           (mreq_valid),
      .m2_owned           (m2_owned),
      .m2_present         (m2_present),
      .m2_fault           (!m2_amo_aligned),
      .fill_data          (fill_data_q),
      .bank_rdata         (bank_rdata),
      .mrsp_valid         (mrsp_valid),
      .mrsp_ok            (mrsp_ok),
      .mrsp_idx           (mrsp_idx),
      .coh_snp_res_ready  (coh_snp_res_ready),
      .dp_snp_res_valid_m3(dp_snp_res_valid_m3),
      .dp_snp_res_id_m3   (dp_snp_res_id_m3),
      .dp_snp_res_resp_m3 (dp_snp_res_resp_m3),
      .dp_snp_res_data_m3 (dp_snp_res_data_m3),
      .dp_snp_res_rel_m3  (dp_snp_res_rel_m3),
      .dp_snp_res_age_m3  (dp_snp_res_age_m3),
      .resp_count         (resp_count),
      .m3_wr_valid        (m3_wr_valid),
      .m3_wr_set          (m3_wr_set),
      .m3_wr_way          (m3_wr_way),
      .m3_wr_state        (m3_wr_state),
      .m3_wr_hash         (m3_wr_hash),
      .m3_wr_prefetch     (m3_wr_prefetch),
      .dp_fill_valid      (dp_fill_valid),
      .dp_fill_line       (dp_fill_line),
      .dp_fill_way        (dp_fill_way),
      .dp_fill_state      (dp_fill_state),
      .dp_fill_mshr       (dp_fill_mshr),
      .dp_mpf_done        (dp_mpf_done),
      .dp_vic_valid       (dp_vic_valid),
      .dp_vic_line        (dp_vic_line),
      .dp_vic_data        (dp_vic_data),
      .dp_amo_old_valid   (dp_amo_old_valid),
      .dp_amo_old_data    (dp_amo_old_data),
      .dp_amo_status      (dp_amo_status),
      .dp_amo_mshr        (dp_amo_mshr),
      .atom_amo_new_valid (atom_amo_new_valid),
      .atom_amo_new_data  (atom_amo_new_data),
      .atom_amo_new_write (atom_amo_new_write),
      .amo_use_valid      (amo_use_valid),
      .amo_use_set        (amo_use_set),
      .amo_use_way        (amo_use_way),
      .dp_pf_issued       (dp_pf_issued),
      .dp_pf_dropped      (dp_pf_dropped),
      .dp_prb_res_valid   (dp_prb_res_valid),
      .dp_prb_res_idx     (dp_prb_res_idx),
      .dp_prb_res_owned   (dp_prb_res_owned),
      .dp_prb_res_way     (dp_prb_res_way),
      .dp_prb_res_mshr    (dp_prb_res_mshr),
      .dp_prb_res_retry   (dp_prb_res_retry),
      .m4_wr_valid        (m4_wr_valid),
      .m4_wr_set          (m4_wr_set),
      .m4_wr_way          (m4_wr_way),
      .m3_snoop           (m3_snoop),
      .m3_fill            (m3_fill),
      .m3_mshr            (m3_mshr),
      .bank_use           (out_bank),
      .bank_next          (out_bank_next),
      .ce_lane            (out_ce_lane),
      .we_lane            (out_we_lane),
      .row                (out_row),
      .wdata              (out_wdata)
  );

  // --------------------------------------------------------------------------
  // Data banks
  // --------------------------------------------------------------------------

  // At most one stage uses the banks in a cycle, because of the m0 block
  wire m2_read_line = (m2_is_snoop && m2_snp_dirty) || (m2_evict && m2_vic_dirty);
  wire [GRF_BANKS-1:0] bank_m2 = ((m2_is_snoop && m2_snp_dirty) || (m2_is_fill && m2_victim)) ?
      {GRF_BANKS{1'b1}} : m2_is_amo ? one_bank(
      m2_off[OFF_W-1:3]
  ) : {GRF_BANKS{1'b0}};

  assign mp_bank = bank_m2 | out_bank;

  always @(*) begin
    mp_ce_lane = out_ce_lane;
    mp_we_lane = out_we_lane;
    mp_row     = out_row;
    mp_wdata   = out_wdata;
    if (m2_read_line) begin
      mp_ce_lane = {GRF_LINE_BYTES{1'b1}};
      mp_we_lane = {GRF_LINE_BYTES{1'b0}};
      mp_row     = {m2_fill_way, m2_set};
    end else if (m2_amo_read) begin
      mp_ce_lane = {{(GRF_LINE_BYTES - GRF_LANES) {1'b0}}, {GRF_LANES{1'b1}}} <<
          {m2_off[OFF_W-1:3], 3'b000};
      mp_we_lane = {GRF_LINE_BYTES{1'b0}};
      mp_row = {m2_way, m2_set};
    end
  end

  // Banks of the next cycle, from registers only, for drains and clock gates
  wire m1_dirty_snoop = m1_valid && m1_snoop && m1_hit && m1_state == GRF_MESI_M;
  wire [GRF_BANKS-1:0] next_m2 = (m1_dirty_snoop || (m1_valid && m1_victim)) ?
      {GRF_BANKS{1'b1}} : (m1_valid && m1_op == OP_AMO) ? one_bank(
      m1_off[OFF_W-1:3]
  ) : {GRF_BANKS{1'b0}};
  wire [GRF_BANKS-1:0] next_m3 = m2_is_fill ? beat_banks(m2_beats) : {GRF_BANKS{1'b0}};

  assign mp_bank_next = next_m2 | next_m3 | out_bank_next;

  // --------------------------------------------------------------------------
  // Fill progress
  // --------------------------------------------------------------------------

  wire [GRF_MSHR_ENTRIES-1:0] inflight_m1 = (m1_valid && m1_op == OP_FILL) ?
      ({{(GRF_MSHR_ENTRIES - 1) {1'b0}}, 1'b1} << m1_mshr) : {GRF_MSHR_ENTRIES{1'b0}};
  wire [GRF_MSHR_ENTRIES-1:0] inflight_m2 = m2_is_fill ?
      ({{(GRF_MSHR_ENTRIES - 1) {1'b0}}, 1'b1} << m2_mshr) : {GRF_MSHR_ENTRIES{1'b0}};
  wire [GRF_MSHR_ENTRIES-1:0] inflight_m3 = m3_fill ?
      ({{(GRF_MSHR_ENTRIES - 1) {1'b0}}, 1'b1} << m3_mshr) : {GRF_MSHR_ENTRIES{1'b0}};

  assign of_inflight = inflight_m1 | inflight_m2 | inflight_m3;

  grf_dpipe_fill u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .of_valid   (mshr_mpf_valid),
      .of_idx     (mshr_mpf_idx),
      .of_line    (mshr_mpf_line),
      .of_beats   (mshr_mpf_beat_mask),
      .of_inflight(of_inflight),
      .of_ok      (of_ok),
      .of_cont    (of_cont),
      .of_way     (of_way),
      .of_written (of_written),
      .cm_valid   (m2_fill_go),
      .cm_idx     (m2_mshr),
      .cm_first   (m2_first),
      .cm_line    (m2_line),
      .cm_way     (m2_fill_way),
      .cm_beats   (m2_beats),
      .cm_final   (m2_final),
      .q_set      (m1_set),
      .q_reserved (m1_reserved),
      .use_valid  ({amo_use_valid, use_valid}),
      .use_set    ({amo_use_set, use_set}),
      .use_way    ({amo_use_way, use_way}),
      .use_fresh  (use_fresh),
      .used_valid (used_valid),
      .used_mshr  (used_mshr),
      .lost_valid (dp_lost_valid),
      .lost_line  (dp_lost_line)
  );

endmodule
