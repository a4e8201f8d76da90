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
    tag_busy,
    mesi_q,
    plru_q,
    mp_wr_valid_m2,
    mp_wr_set_m2,
    mp_wr_way_m2,
    mp_wr_state_m2,
    mp_wr_valid_m3,
    mp_wr_set_m3,
    mp_wr_way_m3,
    mp_wr_state_m3,
    mp_wr_hash_m3,
    mp_wr_prefetch_m3,
    mp_wr_valid_m4,
    mp_wr_set_m4,
    mp_wr_way_m4,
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
    drn_valid_d1,
    drn_line_d1,
    drn_written_d2,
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
    snoop_lost_valid,
    snoop_lost_line,
    evict_valid,
    evict_set,
    evict_way,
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


  input clk;
  input rst_n;

  // Released snoops
  input rrb_rel_valid;
  input [GRF_LINE_ADDR_W-1:0] rrb_rel_line;
  input [GRF_SNP_ID_W-1:0] rrb_rel_snp_id;
  input rrb_rel_unique;
  input [3:0] rrb_rel_age;
  output dp_rel_ready;

  // Fill writes
  input mshr_mpf_valid;
  input [GRF_MSHR_IDX_W-1:0] mshr_mpf_idx;
  input [GRF_LINE_ADDR_W-1:0] mshr_mpf_line;
  input [GRF_BEATS-1:0] mshr_mpf_beat_mask;
  input [GRF_LINE_W-1:0] mshr_mpf_data;
  input [1:0] mshr_mpf_grant;
  input mshr_mpf_prefetch;
  output dp_mpf_ready;

  // New snoops
  input coh_snp_valid;
  input [GRF_SNP_ID_W-1:0] coh_snp_id;
  input [GRF_LINE_ADDR_W-1:0] coh_snp_line;
  input coh_snp_unique;
  output dp_snp_ready;

  // AMO, LR and SC
  input atom_mp_valid;
  input [2:0] atom_mp_type;
  input [GRF_PA_W-1:0] atom_mp_addr;
  input [1:0] atom_mp_size;
  input atom_mp_oldest;
  input [GRF_SSN_W-1:0] atom_mp_ssn;
  output dp_mp_ready;

  // Prefetch and ownership probes
  input pf_req_valid;
  input [GRF_LINE_ADDR_W-1:0] pf_req_line;
  output dp_pf_ready;
  input sb_prb_valid;
  input [GRF_SB_IDX_W-1:0] sb_prb_idx;
  input [GRF_LINE_ADDR_W-1:0] sb_prb_line;
  input sb_prb_oldest;
  input [GRF_SSN_W-1:0] sb_prb_ssn;
  output dp_prb_ready;

  // Tag copy of this pipe, and the write into all copies
  output tag_rd_ce;
  output [GRF_SET_W-1:0] tag_rd_set;
  input [ROW_W-1:0] tag_row;
  output tag_wr_valid;
  output [GRF_SET_W-1:0] tag_wr_set;
  output reg [ROW_W-1:0] tag_wr_row;
  output [GRF_WAY_W-1:0] tag_wr_way;
  output [GRF_TAG_W-1:0] tag_wr_tag;

  // Tag write possible this cycle, from registers only
  output tag_busy;

  input [ENTRIES*2-1:0] mesi_q;
  input [GRF_SETS*GRF_PLRU_W-1:0] plru_q;

  // State writes
  output mp_wr_valid_m2;
  output [GRF_SET_W-1:0] mp_wr_set_m2;
  output [GRF_WAY_W-1:0] mp_wr_way_m2;
  output reg [1:0] mp_wr_state_m2;
  output mp_wr_valid_m3;
  output [GRF_SET_W-1:0] mp_wr_set_m3;
  output [GRF_WAY_W-1:0] mp_wr_way_m3;
  output [1:0] mp_wr_state_m3;
  output [GRF_WPRED_W-1:0] mp_wr_hash_m3;
  output mp_wr_prefetch_m3;
  output mp_wr_valid_m4;
  output [GRF_SET_W-1:0] mp_wr_set_m4;
  output [GRF_WAY_W-1:0] mp_wr_way_m4;

  // First use of fresh lines by loads and drains
  input [USES-1:0] use_valid;
  input [USES*GRF_SET_W-1:0] use_set;
  input [USES*GRF_WAY_W-1:0] use_way;
  output [GRF_LD_PORTS-1:0] use_fresh;
  output used_valid;
  output [GRF_MSHR_IDX_W-1:0] used_mshr;
  output amo_use_valid;
  output [GRF_SET_W-1:0] amo_use_set;
  output [GRF_WAY_W-1:0] amo_use_way;

  // RRB match and parking
  input rrb_snp_park_m1;
  input [GRF_RRB_IDX_W-1:0] rrb_snp_idx_m1;
  output dp_snp_line_valid_m1;
  output [GRF_LINE_ADDR_W-1:0] dp_snp_line_m1;
  output dp_snp_unique_m1;
  output dp_snp_line_valid_m2;
  output [GRF_LINE_ADDR_W-1:0] dp_snp_line_m2;
  output dp_park_valid_m1;
  output [GRF_RRB_IDX_W-1:0] dp_park_idx_m1;
  output [GRF_SNP_ID_W-1:0] dp_park_snp_id_m1;
  output dp_park_unique_m1;

  // Drain in d1, and the snoop held for a second pass
  input drn_valid_d1;
  input [GRF_LINE_ADDR_W-1:0] drn_line_d1;
  input drn_written_d2;
  output hold_valid;
  output [GRF_LINE_ADDR_W-1:0] hold_line;

  // Write-back buffer check
  output dp_wbq_valid_m1;
  output [GRF_LINE_ADDR_W-1:0] dp_wbq_line_m1;
  input mshr_wbq_hit;
  input mshr_wbq_queued;
  input [GRF_LINE_W-1:0] mshr_wbq_data;
  output dp_wbq_cancel_m2;

  // Victim choice
  output dp_vicq_valid_m1;
  output [GRF_SET_W-1:0] dp_vicq_set_m1;
  output [GRF_MSHR_IDX_W-1:0] dp_vicq_mshr_m1;
  output [GRF_WAYS-1:0] dp_vicq_valid_ways_m1;
  output [GRF_PLRU_W-1:0] dp_vicq_plru_m1;
  output dp_vicq_prefetch_m1;
  output [GRF_WAYS-1:0] dp_vicq_reserved_m1;
  input coh_vic_valid_m2;
  input [GRF_WAY_W-1:0] coh_vic_way_m2;
  input coh_vic_park_m2;
  input coh_vic_drop_m2;
  input mshr_wbb_free;
  output dp_vic_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_vic_line;
  output [GRF_LINE_W-1:0] dp_vic_data;

  // Broadcasts
  output dp_fill_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_fill_line;
  output [GRF_WAY_W-1:0] dp_fill_way;
  output [1:0] dp_fill_state;
  output [GRF_MSHR_IDX_W-1:0] dp_fill_mshr;
  output dp_mpf_done;
  output dp_mpf_drop;
  output [GRF_MSHR_IDX_W-1:0] dp_mpf_drop_idx;
  output dp_lost_valid;
  output [GRF_LINE_ADDR_W-1:0] dp_lost_line;
  output [1:0] dp_lost_kind;
  output snoop_lost_valid;
  output [GRF_LINE_ADDR_W-1:0] snoop_lost_line;
  output evict_valid;
  output [GRF_SET_W-1:0] evict_set;
  output [GRF_WAY_W-1:0] evict_way;

  // MSHR port 3 (m2), answer in m3
  output mreq_valid;
  output [GRF_LINE_ADDR_W-1:0] mreq_line;
  output reg [1:0] mreq_kind;
  output reg mreq_oldest;
  output reg [GRF_SSN_W-1:0] mreq_ssn;
  input mrsp_valid;
  input mrsp_ok;
  input [GRF_MSHR_IDX_W-1:0] mrsp_idx;

  // Snoop responses
  input coh_snp_res_ready;
  output dp_snp_res_valid_m3;
  output [GRF_SNP_ID_W-1:0] dp_snp_res_id_m3;
  output [2:0] dp_snp_res_resp_m3;
  output [GRF_LINE_W-1:0] dp_snp_res_data_m3;
  output dp_snp_res_rel_m3;
  output [AGE_W-1:0] dp_snp_res_age_m3;

  // AMO results
  output dp_amo_old_valid;
  output reg [GRF_DATA_W-1:0] dp_amo_old_data;
  output [1:0] dp_amo_status;
  output [GRF_MSHR_IDX_W-1:0] dp_amo_mshr;
  input atom_amo_new_valid;
  input [GRF_DATA_W-1:0] atom_amo_new_data;
  input atom_amo_new_write;

  // Probe results
  output dp_pf_issued;
  output dp_pf_dropped;
  output dp_prb_res_valid;
  output [GRF_SB_IDX_W-1:0] dp_prb_res_idx;
  output dp_prb_res_owned;
  output [GRF_WAY_W-1:0] dp_prb_res_way;
  output dp_prb_res_mshr;
  output dp_prb_res_retry;

  // Data banks
  input [GRF_LINE_W-1:0] bank_rdata;
  output [GRF_BANKS-1:0] mp_bank;
  output reg [GRF_LINE_BYTES-1:0] mp_ce_lane;
  output reg [GRF_LINE_BYTES-1:0] mp_we_lane;
  output reg [GRF_DATA_ROW_W-1:0] mp_row;
  output reg [GRF_LINE_W-1:0] mp_wdata;
  output [GRF_BANKS-1:0] mp_bank_next;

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

  reg mp_valid_m1;
  reg [2:0] mp_op_m1;
  reg [GRF_LINE_ADDR_W-1:0] mp_line_m1;
  reg [GRF_SETS-1:0] mp_set_sel_m1;
  reg [GRF_WAY_W-1:0] mp_way_m1;
  reg [GRF_SNP_ID_W-1:0] mp_id_m1;
  reg mp_unique_m1;
  reg [AGE_W-1:0] mp_age_raw_m1;
  reg mp_age_step_m1;
  reg [GRF_MSHR_IDX_W-1:0] mp_mshr_m1;
  reg [GRF_BEATS-1:0] mp_beats_m1;
  reg mp_first_m1;
  reg mp_final_m1;
  reg [1:0] mp_grant_m1;
  reg mp_prefetch_m1;
  reg [OFF_W-1:0] mp_off_m1;
  reg [1:0] mp_size_m1;
  reg mp_sc_m1;
  reg mp_oldest_m1;
  reg [GRF_SSN_W-1:0] mp_ssn_m1;
  reg [GRF_SB_IDX_W-1:0] mp_sbidx_m1;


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
  wire mp_snoop_m3;

  // Stage m2
  wire [AGE_W-1:0] mp_age_m2;
  wire mp_amo_aligned_m2;
  wire mp_amo_read_m2;
  wire [GRF_BANKS-1:0] mp_banks_m2;
  wire [GRF_BEATS-1:0] mp_beats_m2;
  wire mp_evict_m2;
  wire mp_fill_go_m2;
  wire [GRF_WAY_W-1:0] mp_fill_way_m2;
  wire mp_final_m2;
  wire mp_first_m2;
  wire [1:0] mp_grant_m2;
  wire [GRF_SNP_ID_W-1:0] mp_id_m2;
  wire mp_is_fill_m2;
  wire mp_is_snoop_m2;
  wire [GRF_LINE_ADDR_W-1:0] mp_line_m2;
  wire [GRF_MSHR_IDX_W-1:0] mp_mshr_m2;
  wire [OFF_W-1:0] mp_off_m2;
  wire mp_owned_m2;
  wire mp_prefetch_m2;
  wire mp_present_m2;
  wire [2:0] mp_resp_m2;
  wire [GRF_SB_IDX_W-1:0] mp_sbidx_m2;
  wire [GRF_SET_W-1:0] mp_set_m2;
  wire [1:0] mp_size_m2;
  wire mp_snp_dirty_m2;
  wire mp_snp_from_wbq_m2;
  wire mp_vic_dirty_m2;
  wire [GRF_TAG_W-1:0] mp_vic_tag_m2;
  wire mp_victim_m2;
  wire [GRF_WAY_W-1:0] mp_way_m2;
  wire [GRF_LINE_W-1:0] mp_wbq_data_m2;
  wire mp_valid_m2;
  wire [2:0] mp_op_m2;
  wire mp_fill_m3;
  wire [GRF_MSHR_IDX_W-1:0] mp_mshr_m3;
  wire [GRF_BANKS-1:0] out_bank;
  wire [GRF_BANKS-1:0] out_bank_next;
  wire [GRF_LINE_BYTES-1:0] out_ce_lane;
  wire [GRF_LINE_BYTES-1:0] out_we_lane;
  wire [GRF_DATA_ROW_W-1:0] out_row;
  wire [GRF_LINE_W-1:0] out_wdata;

  wire mp_snoop_m1 = mp_op_m1 == OP_SNP || mp_op_m1 == OP_REL;

  // Every snoop in flight may need a queue slot when coh is not ready
  wire [3:0] snoops_in_flight = {3'b000, mp_valid_m1 && mp_snoop_m1} + {3'b000, mp_is_snoop_m2} +
      {3'b000, mp_snoop_m3} + {3'b000, hold_valid_q};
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

  reg [GRF_LINE_ADDR_W-1:0] mp_line_m0;

  // The grants are one-hot, so the source fields are picked with AND-OR
  // selects instead of a priority chain behind the late grants.
  reg [GRF_SNP_ID_W-1:0] mp_id_m0;
  reg mp_unique_m0;
  reg [AGE_W-1:0] mp_age_m0;
  reg [2:0] mp_op_m0;
  reg [GRF_SETS-1:0] mp_set_sel_m0;

  function [GRF_SETS-1:0] set_select;
    input [GRF_SET_W-1:0] set;
    begin
      set_select = {{(GRF_SETS - 1) {1'b0}}, 1'b1} << set;
    end
  endfunction

  always @(*) begin
    mp_line_m0 = ({GRF_LINE_ADDR_W{gnt_retry}} & hold_line_q) |
        ({GRF_LINE_ADDR_W{gnt_rel}} & rrb_rel_line) |
        ({GRF_LINE_ADDR_W{gnt_fill}} & mshr_mpf_line) |
        ({GRF_LINE_ADDR_W{gnt_snp}} & coh_snp_line) |
        ({GRF_LINE_ADDR_W{gnt_amo}} & atom_mp_addr[GRF_PA_W-1:OFF_W]) |
        ({GRF_LINE_ADDR_W{gnt_pf}} & pf_req_line) | ({GRF_LINE_ADDR_W{gnt_prb}} & sb_prb_line);
    mp_id_m0 = ({GRF_SNP_ID_W{gnt_retry}} & hold_id) | ({GRF_SNP_ID_W{gnt_rel}} & rrb_rel_snp_id) |
        ({GRF_SNP_ID_W{!gnt_retry && !gnt_rel}} & coh_snp_id);
    mp_unique_m0 = (gnt_retry && hold_unique) || (gnt_rel && rrb_rel_unique) ||
        (!gnt_retry && !gnt_rel && coh_snp_unique);
    mp_age_m0 = ({AGE_W{gnt_retry}} & hold_age) | ({AGE_W{gnt_rel}} & {1'b0, rrb_rel_age});
    mp_op_m0 = ({3{gnt_retry}} & hold_op) | ({3{gnt_rel}} & OP_REL) | ({3{gnt_fill}} & OP_FILL) |
        ({3{gnt_snp}} & OP_SNP) | ({3{gnt_amo}} & OP_AMO) | ({3{gnt_pf}} & OP_PF) |
        ({3{gnt_prb}} & OP_PRB);

    // Each source's set is decoded before the grant picks one
    mp_set_sel_m0 = {GRF_SETS{gnt_retry}} & set_select(hold_line_q[GRF_SET_W-1:0]);
    mp_set_sel_m0 = mp_set_sel_m0 | ({GRF_SETS{gnt_rel}} & set_select(rrb_rel_line[GRF_SET_W-1:0]));
    mp_set_sel_m0 = mp_set_sel_m0 |
        ({GRF_SETS{gnt_fill}} & set_select(mshr_mpf_line[GRF_SET_W-1:0]));
    mp_set_sel_m0 = mp_set_sel_m0 | ({GRF_SETS{gnt_snp}} & set_select(coh_snp_line[GRF_SET_W-1:0]));
    mp_set_sel_m0 = mp_set_sel_m0 |
        ({GRF_SETS{gnt_amo}} & set_select(atom_mp_addr[OFF_W+:GRF_SET_W]));
    mp_set_sel_m0 = mp_set_sel_m0 | ({GRF_SETS{gnt_pf}} & set_select(pf_req_line[GRF_SET_W-1:0]));
    mp_set_sel_m0 = mp_set_sel_m0 | ({GRF_SETS{gnt_prb}} & set_select(sb_prb_line[GRF_SET_W-1:0]));
  end

  // A released snoop reads the tags as well, although its entry kept the way.
  // The entry may have been made in the cycle its line was chosen as a
  // victim, and the kept way then holds another line.
  assign tag_rd_ce  = any_gnt;
  assign tag_rd_set = mp_line_m0[GRF_SET_W-1:0];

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
      mp_valid_m1 <= 1'b0;
    end else begin
      mp_valid_m1 <= any_gnt;
    end
  end

  // The fields are taken in every cycle, because nothing reads them while
  // mp_valid_m1 is low, and an enable would hang on the late grants.
  always @(posedge clk) begin
    mp_line_m1 <= mp_line_m0;
    mp_set_sel_m1 <= mp_set_sel_m0;
    mp_way_m1 <= of_way;
    mp_id_m1 <= mp_id_m0;
    mp_unique_m1 <= mp_unique_m0;
    mp_age_raw_m1 <= mp_age_m0;
    mp_age_step_m1 <= gnt_retry | gnt_rel;
    mp_mshr_m1 <= mshr_mpf_idx;
    mp_beats_m1 <= of_cont ? (mshr_mpf_beat_mask & ~of_written) : mshr_mpf_beat_mask;
    mp_first_m1 <= !of_cont;
    mp_final_m1 <= (mshr_mpf_beat_mask | (of_cont ? of_written : {GRF_BEATS{1'b0}})) ==
        {GRF_BEATS{1'b1}};
    mp_grant_m1 <= mshr_mpf_grant;
    mp_prefetch_m1 <= mshr_mpf_prefetch;
    mp_off_m1 <= atom_mp_addr[OFF_W-1:0];
    mp_size_m1 <= atom_mp_size;
    mp_sc_m1 <= atom_mp_type == GRF_SOP_SC;
    mp_oldest_m1 <= gnt_amo ? atom_mp_oldest : sb_prb_oldest;
    mp_ssn_m1 <= gnt_amo ? atom_mp_ssn : sb_prb_ssn;
    mp_sbidx_m1 <= sb_prb_idx;
    mp_op_m1 <= mp_op_m0;
  end

  // The age of m0 is stepped here, off the path from the release pick
  wire [AGE_W-1:0] mp_age_m1 = mp_age_step_m1 ? age_step(mp_age_raw_m1) : mp_age_raw_m1;
  wire [GRF_SET_W-1:0] mp_set_m1 = mp_line_m1[GRF_SET_W-1:0];
  wire [GRF_TAG_W-1:0] mp_tag_m1 = mp_line_m1[GRF_LINE_ADDR_W-1:GRF_SET_W];
  reg [GRF_WAYS*2-1:0] mp_mesi_row_m1;
  reg [GRF_PLRU_W-1:0] mp_plru_m1;
  integer set_index;

  // State and PLRU bits of the set, through a one-hot select taken in m0
  always @(*) begin
    mp_mesi_row_m1 = {(GRF_WAYS * 2) {1'b0}};
    mp_plru_m1 = {GRF_PLRU_W{1'b0}};
    for (set_index = 0; set_index < GRF_SETS; set_index = set_index + 1) begin
      mp_mesi_row_m1 = mp_mesi_row_m1 | ({(GRF_WAYS * 2) {mp_set_sel_m1[set_index]}} &
          mesi_q[set_index*GRF_WAYS*2+:GRF_WAYS*2]);
      mp_plru_m1 = mp_plru_m1 | ({GRF_PLRU_W{mp_set_sel_m1[set_index]}} &
          plru_q[set_index*GRF_PLRU_W+:GRF_PLRU_W]);
    end
  end

  reg [GRF_WAYS-1:0] mp_way_valid_m1;
  reg [GRF_WAYS-1:0] mp_way_dirty_m1;
  reg [GRF_WAYS-1:0] mp_tag_match_m1;
  reg mp_tag_hit_m1;
  reg [GRF_WAY_W-1:0] mp_tag_way_m1;

  always @(*) begin
    mp_tag_hit_m1 = 1'b0;
    mp_tag_way_m1 = {GRF_WAY_W{1'b0}};
    for (way_index = GRF_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
      mp_way_valid_m1[way_index] = mp_mesi_row_m1[way_index*2+:2] != GRF_MESI_I;
      mp_way_dirty_m1[way_index] = mp_mesi_row_m1[way_index*2+:2] == GRF_MESI_M;
      mp_tag_match_m1[way_index] = mp_way_valid_m1[way_index] &&
          tag_row[way_index*GRF_TAG_W+:GRF_TAG_W] == mp_tag_m1;
      if (mp_tag_match_m1[way_index]) begin
        mp_tag_hit_m1 = 1'b1;
        mp_tag_way_m1 = way_index[GRF_WAY_W-1:0];
      end
    end
  end

  // Continuing fills use the way they carry
  wire mp_kept_way_m1 = mp_op_m1 == OP_FILL && !mp_first_m1;
  wire [GRF_WAY_W-1:0] mp_use_way_m1 = mp_kept_way_m1 ? mp_way_m1 : mp_tag_way_m1;
  wire [1:0] mp_state_m1 = mp_mesi_row_m1[mp_use_way_m1*2+:2];
  wire mp_hit_m1 = mp_kept_way_m1 ? mp_state_m1 != GRF_MESI_I : mp_tag_hit_m1;
  wire mp_victim_m1 = mp_op_m1 == OP_FILL && mp_first_m1 && !mp_tag_hit_m1;

  // Banks that the operation will hold in m2. A snoop counts as dirty from
  // its matching ways directly, without the way choice, because drains wait
  // on this in the same cycle.
  wire mp_dirty_snoop_m1 = mp_snoop_m1 && |(mp_tag_match_m1 & mp_way_dirty_m1);
  wire [GRF_BANKS-1:0] mp_banks_next_m1 = (mp_dirty_snoop_m1 || mp_victim_m1) ?
      {GRF_BANKS{1'b1}} : (mp_op_m1 == OP_AMO) ? one_bank(
      mp_off_m1[OFF_W-1:3]
  ) : {GRF_BANKS{1'b0}};

  // Snoop against the RRB and against a drain in d1
  wire mp_meet_m1 = drn_valid_d1 && drn_line_d1 == mp_line_m1;
  wire mp_park_m1 = mp_valid_m1 && mp_op_m1 == OP_SNP && rrb_snp_park_m1;
  wire mp_retry_m1 = mp_valid_m1 && mp_snoop_m1 && !mp_park_m1 && mp_meet_m1;
  wire mp_go_m1 = mp_valid_m1 && !mp_park_m1 && !mp_retry_m1;

  // Parked snoops not yet handed back by the RRB
  reg [GRF_RRB_IDX_W:0] parked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= {(GRF_RRB_IDX_W + 1) {1'b0}};
    end else if (mp_park_m1 != gnt_rel) begin
      parked_q <= mp_park_m1 ? parked_q + 1'b1 : parked_q - 1'b1;
    end
  end

  // A drain written in d1 can release a parked snoop two cycles later. A fill
  // or AMO started in d1 or d2 of that drain would stop the pipe just when
  // the released snoop arrives, so neither starts then while a snoop is
  // parked, unless its class is starving.
  assign rel_soon = (parked_q != {(GRF_RRB_IDX_W + 1) {1'b0}}) && (drn_valid_d1 || drn_written_d2);

  assign dp_snp_line_valid_m1 = mp_valid_m1 && mp_snoop_m1;
  assign dp_snp_line_m1 = mp_line_m1;
  assign dp_snp_unique_m1 = mp_unique_m1;
  assign dp_park_valid_m1 = mp_park_m1;
  assign dp_park_idx_m1 = rrb_snp_idx_m1;
  assign dp_park_snp_id_m1 = mp_id_m1;
  assign dp_park_unique_m1 = mp_unique_m1;

  assign dp_wbq_valid_m1 = mp_valid_m1 && mp_snoop_m1;
  assign dp_wbq_line_m1 = mp_line_m1;

  wire [GRF_WAYS-1:0] mp_reserved_m1;

  assign dp_vicq_valid_m1 = mp_valid_m1 && mp_victim_m1;
  assign dp_vicq_set_m1 = mp_set_m1;
  assign dp_vicq_mshr_m1 = mp_mshr_m1;
  assign dp_vicq_valid_ways_m1 = mp_way_valid_m1 | mp_reserved_m1;
  assign dp_vicq_plru_m1 = mp_plru_m1;
  assign dp_vicq_prefetch_m1 = mp_prefetch_m1;
  assign dp_vicq_reserved_m1 = mp_reserved_m1;

  // A snoop that meets an in-order drain in d1 goes around again behind it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (mp_retry_m1) begin
      hold_valid_q <= 1'b1;
    end else if (gnt_retry) begin
      hold_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mp_retry_m1) begin
      hold_op     <= mp_op_m1;
      hold_line_q <= mp_line_m1;
      hold_id     <= mp_id_m1;
      hold_unique <= mp_unique_m1;
      hold_age    <= age_step(mp_age_m1);
    end else if (hold_valid_q) begin
      hold_age <= age_step(hold_age);
    end
  end

  assign hold_valid = hold_valid_q;
  assign hold_line  = hold_line_q;

  // --------------------------------------------------------------------------
  // m2
  // --------------------------------------------------------------------------

  grf_dpipe_mp_m2 u_m2 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mp_valid_m1         (mp_valid_m1),
      .mp_go_m1            (mp_go_m1),
      .mp_op_m1            (mp_op_m1),
      .mp_snoop_m1         (mp_snoop_m1),
      .mp_line_m1          (mp_line_m1),
      .mp_set_sel_m1       (mp_set_sel_m1),
      .mp_use_way_m1       (mp_use_way_m1),
      .mp_id_m1            (mp_id_m1),
      .mp_unique_m1        (mp_unique_m1),
      .mp_age_m1           (mp_age_m1),
      .mp_mshr_m1          (mp_mshr_m1),
      .mp_beats_m1         (mp_beats_m1),
      .mp_first_m1         (mp_first_m1),
      .mp_final_m1         (mp_final_m1),
      .mp_grant_m1         (mp_grant_m1),
      .mp_prefetch_m1      (mp_prefetch_m1),
      .mp_off_m1           (mp_off_m1),
      .mp_size_m1          (mp_size_m1),
      .mp_sc_m1            (mp_sc_m1),
      .mp_oldest_m1        (mp_oldest_m1),
      .mp_ssn_m1           (mp_ssn_m1),
      .mp_sbidx_m1         (mp_sbidx_m1),
      .mp_hit_m1           (mp_hit_m1),
      .mp_state_m1         (mp_state_m1),
      .mp_victim_m1        (mp_victim_m1),
      .mp_reserved_m1      (mp_reserved_m1),
      .mp_banks_next_m1    (mp_banks_next_m1),
      .tag_row             (tag_row),
      .mshr_wbq_hit        (mshr_wbq_hit),
      .mshr_wbq_queued     (mshr_wbq_queued),
      .mshr_wbq_data       (mshr_wbq_data),
      .coh_vic_valid_m2    (coh_vic_valid_m2),
      .coh_vic_way_m2      (coh_vic_way_m2),
      .coh_vic_park_m2     (coh_vic_park_m2),
      .coh_vic_drop_m2     (coh_vic_drop_m2),
      .mshr_wbb_free       (mshr_wbb_free),
      .mesi_q              (mesi_q),
      .mp_valid_m2         (mp_valid_m2),
      .mp_op_m2            (mp_op_m2),
      .mp_is_snoop_m2      (mp_is_snoop_m2),
      .mp_is_fill_m2       (mp_is_fill_m2),
      .mp_line_m2          (mp_line_m2),
      .mp_set_m2           (mp_set_m2),
      .mp_way_m2           (mp_way_m2),
      .mp_id_m2            (mp_id_m2),
      .mp_age_m2           (mp_age_m2),
      .mp_mshr_m2          (mp_mshr_m2),
      .mp_beats_m2         (mp_beats_m2),
      .mp_first_m2         (mp_first_m2),
      .mp_final_m2         (mp_final_m2),
      .mp_grant_m2         (mp_grant_m2),
      .mp_prefetch_m2      (mp_prefetch_m2),
      .mp_off_m2           (mp_off_m2),
      .mp_size_m2          (mp_size_m2),
      .mp_sbidx_m2         (mp_sbidx_m2),
      .mp_victim_m2        (mp_victim_m2),
      .mp_fill_go_m2       (mp_fill_go_m2),
      .mp_evict_m2         (mp_evict_m2),
      .mp_fill_way_m2      (mp_fill_way_m2),
      .mp_vic_dirty_m2     (mp_vic_dirty_m2),
      .mp_vic_tag_m2       (mp_vic_tag_m2),
      .mp_resp_m2          (mp_resp_m2),
      .mp_snp_dirty_m2     (mp_snp_dirty_m2),
      .mp_snp_from_wbq_m2  (mp_snp_from_wbq_m2),
      .mp_wbq_data_m2      (mp_wbq_data_m2),
      .mp_amo_aligned_m2   (mp_amo_aligned_m2),
      .mp_amo_read_m2      (mp_amo_read_m2),
      .mp_owned_m2         (mp_owned_m2),
      .mp_present_m2       (mp_present_m2),
      .mp_banks_m2         (mp_banks_m2),
      .tag_wr_valid        (tag_wr_valid),
      .tag_busy            (tag_busy),
      .tag_wr_set          (tag_wr_set),
      .tag_wr_row          (tag_wr_row),
      .tag_wr_way          (tag_wr_way),
      .tag_wr_tag          (tag_wr_tag),
      .mp_wr_valid_m2      (mp_wr_valid_m2),
      .mp_wr_set_m2        (mp_wr_set_m2),
      .mp_wr_way_m2        (mp_wr_way_m2),
      .mp_wr_state_m2      (mp_wr_state_m2),
      .dp_lost_valid       (dp_lost_valid),
      .dp_lost_line        (dp_lost_line),
      .dp_lost_kind        (dp_lost_kind),
      .snoop_lost_valid    (snoop_lost_valid),
      .snoop_lost_line     (snoop_lost_line),
      .evict_valid         (evict_valid),
      .evict_set           (evict_set),
      .evict_way           (evict_way),
      .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
      .dp_snp_line_m2      (dp_snp_line_m2),
      .dp_wbq_cancel_m2    (dp_wbq_cancel_m2),
      .dp_mpf_drop         (dp_mpf_drop),
      .dp_mpf_drop_idx     (dp_mpf_drop_idx),
      .mreq_valid          (mreq_valid),
      .mreq_line           (mreq_line),
      .mreq_kind           (mreq_kind),
      .mreq_oldest         (mreq_oldest),
      .mreq_ssn            (mreq_ssn)
  );

  // --------------------------------------------------------------------------
  // m3 and m4
  // --------------------------------------------------------------------------

  grf_dpipe_mp_out #(
      .RESP_DEPTH(RESP_DEPTH)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .mp_go_m2           (mp_valid_m2 && (!mp_is_fill_m2 || mp_fill_go_m2)),
      .mp_valid_m2        (mp_valid_m2),
      .mp_op_m2           (mp_op_m2),
      .mp_amo_read_m2     (mp_amo_read_m2),
      .mp_line_m2         (mp_line_m2),
      .mp_way_m2          (mp_fill_way_m2),
      .mp_id_m2           (mp_id_m2),
      .mp_age_m2          (mp_age_m2),
      .mp_mshr_m2         (mp_mshr_m2),
      .mp_beats_m2        (mp_beats_m2),
      .mp_final_m2        (mp_final_m2),
      .mp_grant_m2        (mp_grant_m2),
      .mp_prefetch_m2     (mp_prefetch_m2),
      .mp_off_m2          (mp_off_m2),
      .mp_size_m2         (mp_size_m2),
      .mp_sbidx_m2        (mp_sbidx_m2),
      .mp_resp_m2         (mp_resp_m2),
      .mp_from_wbq_m2     (mp_is_snoop_m2 && mp_snp_from_wbq_m2),
      .mp_wbq_data_m2     (mp_wbq_data_m2),
      .mp_vic_dirty_m2    (mp_evict_m2 && mp_vic_dirty_m2),
      .mp_vic_line_m2     ({mp_vic_tag_m2, mp_set_m2}),
      .mp_asked_m2        (mreq_valid),
      .mp_owned_m2        (mp_owned_m2),
      .mp_present_m2      (mp_present_m2),
      .mp_fault_m2        (!mp_amo_aligned_m2),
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
      .mp_wr_valid_m3     (mp_wr_valid_m3),
      .mp_wr_set_m3       (mp_wr_set_m3),
      .mp_wr_way_m3       (mp_wr_way_m3),
      .mp_wr_state_m3     (mp_wr_state_m3),
      .mp_wr_hash_m3      (mp_wr_hash_m3),
      .mp_wr_prefetch_m3  (mp_wr_prefetch_m3),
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
      .mp_wr_valid_m4     (mp_wr_valid_m4),
      .mp_wr_set_m4       (mp_wr_set_m4),
      .mp_wr_way_m4       (mp_wr_way_m4),
      .mp_snoop_m3        (mp_snoop_m3),
      .mp_fill_m3         (mp_fill_m3),
      .mp_mshr_m3         (mp_mshr_m3),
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

  // At most one stage uses the banks in a cycle, because of the m0 block. A
  // fill with a victim reads the line even when the victim turns out clean or
  // the fill stops, so that the victim choice from coh only steers the row.
  wire mp_read_line_m2 = (mp_is_snoop_m2 && mp_snp_dirty_m2) || (mp_is_fill_m2 && mp_victim_m2);
  assign mp_bank = mp_banks_m2 | out_bank;

  always @(*) begin
    mp_ce_lane = out_ce_lane;
    mp_we_lane = out_we_lane;
    mp_row     = out_row;
    mp_wdata   = out_wdata;
    if (mp_read_line_m2) begin
      mp_ce_lane = {GRF_LINE_BYTES{1'b1}};
      mp_we_lane = {GRF_LINE_BYTES{1'b0}};
      mp_row     = {mp_fill_way_m2, mp_set_m2};
    end else if (mp_amo_read_m2) begin
      mp_ce_lane = {{(GRF_LINE_BYTES - GRF_LANES) {1'b0}}, {GRF_LANES{1'b1}}} <<
          {mp_off_m2[OFF_W-1:3], 3'b000};
      mp_we_lane = {GRF_LINE_BYTES{1'b0}};
      mp_row = {mp_way_m2, mp_set_m2};
    end
  end

  // Banks of the next cycle for drains and clock gates. They come from
  // registers and the state flops only, without the tag compare of m1, so a
  // snoop to a set holding a dirty way and every first fill pass count as
  // whole-line users.
  wire mp_may_read_m1 = (mp_snoop_m1 && |mp_way_dirty_m1) || (mp_op_m1 == OP_FILL && mp_first_m1);
  wire [GRF_BANKS-1:0] next_m2 = !mp_valid_m1 ? {GRF_BANKS{1'b0}} : mp_may_read_m1 ?
      {GRF_BANKS{1'b1}} : (mp_op_m1 == OP_AMO) ? one_bank(
      mp_off_m1[OFF_W-1:3]
  ) : {GRF_BANKS{1'b0}};
  wire [GRF_BANKS-1:0] next_m3 = mp_is_fill_m2 ? beat_banks(mp_beats_m2) : {GRF_BANKS{1'b0}};

  assign mp_bank_next = next_m2 | next_m3 | out_bank_next;

  // --------------------------------------------------------------------------
  // Fill progress
  // --------------------------------------------------------------------------

  wire [GRF_MSHR_ENTRIES-1:0] inflight_m1 = (mp_valid_m1 && mp_op_m1 == OP_FILL) ?
      ({{(GRF_MSHR_ENTRIES - 1) {1'b0}}, 1'b1} << mp_mshr_m1) : {GRF_MSHR_ENTRIES{1'b0}};
  wire [GRF_MSHR_ENTRIES-1:0] inflight_m2 = mp_is_fill_m2 ?
      ({{(GRF_MSHR_ENTRIES - 1) {1'b0}}, 1'b1} << mp_mshr_m2) : {GRF_MSHR_ENTRIES{1'b0}};
  wire [GRF_MSHR_ENTRIES-1:0] inflight_m3 = mp_fill_m3 ?
      ({{(GRF_MSHR_ENTRIES - 1) {1'b0}}, 1'b1} << mp_mshr_m3) : {GRF_MSHR_ENTRIES{1'b0}};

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
      .cm_valid   (mp_fill_go_m2),
      .cm_idx     (mp_mshr_m2),
      .cm_first   (mp_first_m2),
      .cm_line    (mp_line_m2),
      .cm_way     (mp_fill_way_m2),
      .cm_beats   (mp_beats_m2),
      .cm_final   (mp_final_m2),
      .q_set      (mp_set_m1),
      .q_reserved (mp_reserved_m1),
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
