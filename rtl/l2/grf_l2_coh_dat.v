// ============================================================================
// grf_l2_coh_dat.v : DAT-out channel and answer lines
// ============================================================================

module grf_l2_coh_dat (
    clk,
    rst_n,
    l2p_t2_ans_claim,
    claim_idx,
    l2c_ans_room,
    line_valid_d2,
    line_data_d2,
    ans_full,
    park_found,
    park_entry,
    park_src,
    park_idx,
    park_id,
    park_take,
    park_done,
    park_done_entry,
    slot_found,
    slot_slot,
    slot_src,
    slot_idx,
    slot_id,
    slot_take,
    slot_done,
    slot_done_slot,
    park_read_entry,
    park_read_beat,
    park_read_data,
    l2c_ansbuf_idx,
    l2u_ansbuf_data,
    l2c_ans_release,
    l2c_ans_release_idx,
    l2m_wbdat_valid,
    l2m_wbdat_txn,
    l2m_wbdat_beat,
    l2m_wbdat_data,
    l2c_wbdat_ready,
    home_dat_credit,
    l2_dat_valid,
    l2_dat_kind,
    l2_dat_id,
    l2_dat_beat,
    l2_dat_data
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer ENTRY_W = GRF_L2_MIRROR_IDX_W;
  localparam integer SLOT_W = GRF_L2_SNPQ_IDX_W;
  localparam integer UANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer CANS_W = GRF_L2_COH_ANS_LINE_W;
  localparam integer CANS = GRF_L2_COH_ANS_LINES;
  localparam integer SRC_IDX_W = (UANS_W > CANS_W) ? UANS_W : CANS_W;
  localparam integer STATE_W = 2;

  localparam [GRF_CREDIT_W-1:0] DAT_CREDITS = GRF_L2_DAT_CREDITS[GRF_CREDIT_W-1:0];

  localparam [STATE_W-1:0] AL_FREE = 2'd0;
  localparam [STATE_W-1:0] AL_CLAIMED = 2'd1;  // data in d2
  localparam [STATE_W-1:0] AL_FULL = 2'd2;

  input clk;
  input rst_n;

  // coh answer lines
  input l2p_t2_ans_claim;
  output reg [CANS_W-1:0] claim_idx;
  output reg l2c_ans_room;
  input line_valid_d2;
  input [GRF_LINE_W-1:0] line_data_d2;
  output [CANS-1:0] ans_full;

  // answer data waiting to go
  input park_found;
  input [ENTRY_W-1:0] park_entry;
  input [GRF_L2_ADSRC_W-1:0] park_src;
  input [SRC_IDX_W-1:0] park_idx;
  input [GRF_SNP_ID_W-1:0] park_id;
  output park_take;
  output park_done;
  output [ENTRY_W-1:0] park_done_entry;
  input slot_found;
  input [SLOT_W-1:0] slot_slot;
  input [GRF_L2_ADSRC_W-1:0] slot_src;
  input [SRC_IDX_W-1:0] slot_idx;
  input [GRF_SNP_ID_W-1:0] slot_id;
  output slot_take;
  output slot_done;
  output [SLOT_W-1:0] slot_done_slot;

  // data sources outside the unit part
  output [ENTRY_W-1:0] park_read_entry;
  output park_read_beat;
  input [GRF_BEAT_W-1:0] park_read_data;
  output [UANS_W-1:0] l2c_ansbuf_idx;
  input [GRF_LINE_W-1:0] l2u_ansbuf_data;
  output reg l2c_ans_release;
  output reg [UANS_W-1:0] l2c_ans_release_idx;

  // WriteBack beats
  input l2m_wbdat_valid;
  input [GRF_TXN_W-1:0] l2m_wbdat_txn;
  input l2m_wbdat_beat;
  input [GRF_BEAT_W-1:0] l2m_wbdat_data;
  output reg l2c_wbdat_ready;

  // channel
  input home_dat_credit;
  output reg l2_dat_valid;
  output reg l2_dat_kind;
  output reg [GRF_SNP_ID_W-1:0] l2_dat_id;
  output reg l2_dat_beat;
  output reg [GRF_BEAT_W-1:0] l2_dat_data;

  integer                  i;

  // --------------------------------------------------------------------------
  // Answer lines of the unit
  // --------------------------------------------------------------------------

  reg     [   STATE_W-1:0] al_state_q       [0:CANS-1];
  reg     [GRF_LINE_W-1:0] al_data_q        [0:CANS-1];
  reg                      claim_valid_d1_q;
  reg     [    CANS_W-1:0] claim_idx_d1_q;
  reg                      claim_valid_d2_q;
  reg     [    CANS_W-1:0] claim_idx_d2_q;
  reg                      free_found;

  always @(*) begin
    free_found = 1'b0;
    claim_idx  = {CANS_W{1'b0}};
    for (i = CANS - 1; i >= 0; i = i - 1) begin
      if (al_state_q[i] == AL_FREE) begin
        free_found = 1'b1;
        claim_idx  = i[CANS_W-1:0];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < CANS; g = g + 1) begin : g_full
      assign ans_full[g] = (al_state_q[g] == AL_FULL);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Current answer line going out
  // --------------------------------------------------------------------------

  // Released data is picked before plain answer data. Once picked, a line's
  // two beats go out in order, and plain lines share the channel with
  // WriteBack beats a beat at a time.
  reg                       job_valid_q;
  reg                       job_park_q;
  reg  [       ENTRY_W-1:0] job_owner_q;
  reg  [GRF_L2_ADSRC_W-1:0] job_src_q;
  reg  [     SRC_IDX_W-1:0] job_idx_q;
  reg  [  GRF_SNP_ID_W-1:0] job_id_q;
  reg                       job_beat_q;

  // Who may use the channel in this cycle, chosen in the cycle before
  reg                       use_job_q;
  reg                       use_wb_q;
  reg                       wb_turn_q;
  reg  [  GRF_CREDIT_W-1:0] credit_q;

  wire                      job_send = use_job_q;
  wire                      wb_send = use_wb_q && l2m_wbdat_valid;
  wire                      dat_send = job_send || wb_send;
  wire                      job_last = job_send && job_beat_q;
  wire                      job_free = !job_valid_q || job_last;

  assign park_take       = job_free && park_found;
  assign slot_take       = job_free && !park_found && slot_found;

  assign park_done       = job_last && job_park_q;
  assign park_done_entry = job_owner_q;
  assign slot_done       = job_last && !job_park_q;
  assign slot_done_slot  = job_owner_q[SLOT_W-1:0];

  assign park_read_entry = job_owner_q;
  assign park_read_beat  = job_beat_q;
  assign l2c_ansbuf_idx  = job_idx_q[UANS_W-1:0];

  wire job_next_valid = (job_valid_q && !job_last) || park_take || slot_take;
  wire job_next_park = park_take || (!slot_take && job_park_q);
  wire wb_turn_next = wb_send ? 1'b0 : (job_send && !job_park_q) ? 1'b1 : wb_turn_q;
  wire [GRF_CREDIT_W-1:0] credit_next = credit_q - {{(GRF_CREDIT_W - 1) {1'b0}}, dat_send} +
      {{(GRF_CREDIT_W - 1) {1'b0}}, home_dat_credit};
  wire credit_next_any = (credit_next != {GRF_CREDIT_W{1'b0}});
  wire job_goes = job_next_valid && (job_next_park || !l2m_wbdat_valid || !wb_turn_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q     <= 1'b0;
      job_park_q      <= 1'b0;
      job_owner_q     <= {ENTRY_W{1'b0}};
      job_src_q       <= GRF_L2_ADSRC_NONE;
      job_idx_q       <= {SRC_IDX_W{1'b0}};
      job_id_q        <= {GRF_SNP_ID_W{1'b0}};
      job_beat_q      <= 1'b0;
      use_job_q       <= 1'b0;
      use_wb_q        <= 1'b0;
      wb_turn_q       <= 1'b0;
      credit_q        <= DAT_CREDITS;
      l2c_wbdat_ready <= 1'b0;
    end else begin
      credit_q        <= credit_next;
      wb_turn_q       <= wb_turn_next;
      use_job_q       <= credit_next_any && job_goes;
      use_wb_q        <= credit_next_any && !job_goes;
      l2c_wbdat_ready <= credit_next_any && !job_goes;
      job_valid_q     <= job_next_valid;

      if (park_take) begin
        job_park_q  <= 1'b1;
        job_owner_q <= park_entry;
        job_src_q   <= park_src;
        job_idx_q   <= park_idx;
        job_id_q    <= park_id;
        job_beat_q  <= 1'b0;
      end else if (slot_take) begin
        job_park_q  <= 1'b0;
        job_owner_q <= {{(ENTRY_W - SLOT_W) {1'b0}}, slot_slot};
        job_src_q   <= slot_src;
        job_idx_q   <= slot_idx;
        job_id_q    <= slot_id;
        job_beat_q  <= 1'b0;
      end else if (job_send) begin
        job_beat_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // DAT flit
  // --------------------------------------------------------------------------

  reg [GRF_BEAT_W-1:0] job_data;

  always @(*) begin
    case (job_src_q)
      GRF_L2_ADSRC_ANS:
      job_data = al_data_q[job_idx_q[CANS_W-1:0]][job_beat_q*GRF_BEAT_W+:GRF_BEAT_W];
      GRF_L2_ADSRC_UPANS: job_data = l2u_ansbuf_data[job_beat_q*GRF_BEAT_W+:GRF_BEAT_W];
      default: job_data = park_read_data;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_dat_valid <= 1'b0;
      l2_dat_kind  <= GRF_DAT_WB;
      l2_dat_id    <= {GRF_SNP_ID_W{1'b0}};
      l2_dat_beat  <= 1'b0;
    end else begin
      l2_dat_valid <= dat_send;
      if (job_send) begin
        l2_dat_kind <= GRF_DAT_SNP;
        l2_dat_id   <= job_id_q;
        l2_dat_beat <= job_beat_q;
      end else if (wb_send) begin
        l2_dat_kind <= GRF_DAT_WB;
        l2_dat_id   <= {{(GRF_SNP_ID_W - GRF_TXN_W) {1'b0}}, l2m_wbdat_txn};
        l2_dat_beat <= l2m_wbdat_beat;
      end
    end
  end

  always @(posedge clk) begin
    if (job_send) begin
      l2_dat_data <= job_data;
    end else if (wb_send) begin
      l2_dat_data <= l2m_wbdat_data;
    end
  end

  // --------------------------------------------------------------------------
  // Answer line control
  // --------------------------------------------------------------------------

  wire line_freed = job_last && (job_src_q == GRF_L2_ADSRC_ANS);
  reg [CANS_W:0] free_count_next;

  always @(*) begin
    free_count_next = {(CANS_W + 1) {1'b0}};
    for (i = 0; i < CANS; i = i + 1) begin
      if ((al_state_q[i] == AL_FREE && !(l2p_t2_ans_claim && claim_idx == i[CANS_W-1:0])) ||
          (line_freed && job_idx_q[CANS_W-1:0] == i[CANS_W-1:0])) begin
        free_count_next = free_count_next + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_d1_q <= 1'b0;
      claim_idx_d1_q   <= {CANS_W{1'b0}};
      claim_valid_d2_q <= 1'b0;
      claim_idx_d2_q   <= {CANS_W{1'b0}};
      l2c_ans_room     <= 1'b1;
      for (i = 0; i < CANS; i = i + 1) begin
        al_state_q[i] <= AL_FREE;
      end
    end else begin
      claim_valid_d1_q <= l2p_t2_ans_claim && free_found;
      claim_idx_d1_q   <= claim_idx;
      claim_valid_d2_q <= claim_valid_d1_q;
      claim_idx_d2_q   <= claim_idx_d1_q;
      l2c_ans_room     <= (free_count_next != {(CANS_W + 1) {1'b0}});
      if (l2p_t2_ans_claim && free_found) begin
        al_state_q[claim_idx] <= AL_CLAIMED;
      end
      if (claim_valid_d2_q && line_valid_d2) begin
        al_state_q[claim_idx_d2_q] <= AL_FULL;
      end
      if (line_freed) begin
        al_state_q[job_idx_q[CANS_W-1:0]] <= AL_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (claim_valid_d2_q && line_valid_d2) begin
      al_data_q[claim_idx_d2_q] <= line_data_d2;
    end
  end

  // --------------------------------------------------------------------------
  // LSU answer lines handed back to grf_l2_up
  // --------------------------------------------------------------------------

  wire job_releases = job_last && (job_src_q == GRF_L2_ADSRC_UPANS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2c_ans_release     <= 1'b0;
      l2c_ans_release_idx <= {UANS_W{1'b0}};
    end else begin
      l2c_ans_release <= job_releases;
      if (job_releases) begin
        l2c_ans_release_idx <= job_idx_q[UANS_W-1:0];
      end
    end
  end

endmodule
