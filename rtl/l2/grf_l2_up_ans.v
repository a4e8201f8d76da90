// ============================================================================
// grf_l2_up_ans.v : LSU snoop answers and answer lines
// ============================================================================

module grf_l2_up_ans (
    clk,
    rst_n,
    rsp_valid,
    rsp_id,
    rsp_resp,
    l2u_ans_valid,
    l2u_ans_kind,
    l2u_ans_idx,
    l2u_ans_resp,
    l2u_fwd_valid,
    l2u_fwd_entry,
    l2u_fwd_resp,
    push_valid,
    push_kind,
    push_idx,
    beat_valid,
    beat_id,
    beat_num,
    beat_data,
    beat_accept,
    l2u_ansdat_valid,
    l2u_ansdat_kind,
    l2u_ansdat_idx,
    l2u_ansdat_line,
    l2p_t1_valid,
    l2p_t1_ans_idx,
    l2u_t2_ans_data,
    l2p_t2_ans_release,
    l2c_ansbuf_idx,
    l2u_ansbuf_data,
    l2c_ans_release,
    l2c_ans_release_idx,
    proto_valid,
    proto_line,
    rsp_stray
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer KIND_W = GRF_L2_UP_SNP_KIND_W;
  localparam integer SIDX_W = GRF_L2_UP_SNP_IDX_W;
  localparam integer LINES = GRF_L2_UP_ANS_LINES;
  localparam integer LINE_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer HOME_IDS = GRF_L2_SNPQ_ENTRIES;
  localparam integer MARK_IDS = GRF_L2_MIRROR;
  localparam integer RECALL_IDS = GRF_L2_MSHR_ENTRIES;
  localparam integer IDS = HOME_IDS + MARK_IDS + RECALL_IDS;
  localparam integer FLAT_W = $clog2(IDS);
  localparam integer STATE_W = 2;

  localparam [FLAT_W-1:0] MARK_BASE = HOME_IDS[FLAT_W-1:0];
  localparam [FLAT_W-1:0] RECALL_BASE = MARK_BASE + MARK_IDS[FLAT_W-1:0];
  localparam [SIDX_W:0] HOME_LIMIT = HOME_IDS[SIDX_W:0];
  localparam [SIDX_W:0] MARK_LIMIT = MARK_IDS[SIDX_W:0];
  localparam [SIDX_W:0] RECALL_LIMIT = RECALL_IDS[SIDX_W:0];

  localparam [STATE_W-1:0] AL_FREE = 2'd0;
  localparam [STATE_W-1:0] AL_FILL = 2'd1;  // first beat in
  localparam [STATE_W-1:0] AL_FULL = 2'd2;  // both beats in, users to release it

  localparam integer USER_PIPE = 0;
  localparam integer USER_COH = 1;

  input clk;
  input rst_n;

  // LSU answers
  input rsp_valid;
  input [GRF_SNP_ID_W-1:0] rsp_id;
  input [GRF_SNPRESP_W-1:0] rsp_resp;
  output reg l2u_ans_valid;
  output reg [KIND_W-1:0] l2u_ans_kind;
  output reg [SIDX_W-1:0] l2u_ans_idx;
  output reg [GRF_SNPRESP_W-1:0] l2u_ans_resp;
  output l2u_fwd_valid;
  output [GRF_L2_MIRROR_IDX_W-1:0] l2u_fwd_entry;
  output [GRF_SNPRESP_W-1:0] l2u_fwd_resp;

  // snoops sent to the LSU
  input push_valid;
  input [KIND_W-1:0] push_kind;
  input [SIDX_W-1:0] push_idx;

  // answer data
  input beat_valid;
  input [GRF_SNP_ID_W-1:0] beat_id;
  input beat_num;
  input [GRF_BEAT_W-1:0] beat_data;
  output beat_accept;
  output reg l2u_ansdat_valid;
  output reg [KIND_W-1:0] l2u_ansdat_kind;
  output reg [SIDX_W-1:0] l2u_ansdat_idx;
  output reg [LINE_W-1:0] l2u_ansdat_line;

  // readers and releases
  input l2p_t1_valid;
  input [LINE_W-1:0] l2p_t1_ans_idx;
  output reg [GRF_LINE_W-1:0] l2u_t2_ans_data;
  input l2p_t2_ans_release;
  input [LINE_W-1:0] l2c_ansbuf_idx;
  output [GRF_LINE_W-1:0] l2u_ansbuf_data;
  input l2c_ans_release;
  input [LINE_W-1:0] l2c_ans_release_idx;

  // errors
  output proto_valid;
  output [GRF_LINE_ADDR_W-1:0] proto_line;
  output rsp_stray;

  integer i;

  function has_data;
    input [GRF_SNPRESP_W-1:0] code;
    begin
      has_data = (code == GRF_SNPRESP_I_D) || (code == GRF_SNPRESP_S_D);
    end
  endfunction

  // Flat index of an id over the three kinds, and whether the id exists
  function [FLAT_W:0] id_flat;
    input [GRF_SNP_ID_W-1:0] id;
    reg [KIND_W-1:0] kind;
    reg [  SIDX_W:0] index;
    begin
      kind  = id[GRF_SNP_ID_W-1:SIDX_W];
      index = {1'b0, id[SIDX_W-1:0]};
      case (kind)
        GRF_L2_USNP_HOME: id_flat = {index < HOME_LIMIT, index[FLAT_W-1:0]};
        GRF_L2_USNP_MARKED: id_flat = {index < MARK_LIMIT, MARK_BASE + index[FLAT_W-1:0]};
        GRF_L2_USNP_RECALL: id_flat = {index < RECALL_LIMIT, RECALL_BASE + index[FLAT_W-1:0]};
        default: id_flat = {1'b0, {FLAT_W{1'b0}}};
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Snoops out at the LSU
  // --------------------------------------------------------------------------

  // An id stays open from its snoop until its answer has arrived with every
  // beat, so beats may come before or after the RSP flit.
  reg [IDS-1:0] open_q;
  reg [IDS-1:0] rsp_got_q;
  reg [IDS-1:0] data_exp_q;
  reg [IDS-1:0] data_got_q;

  wire [FLAT_W:0] push_flat = id_flat({push_kind, push_idx});
  wire [FLAT_W:0] rsp_flat = id_flat(rsp_id);
  wire [FLAT_W:0] beat_flat = id_flat(beat_id);
  wire [FLAT_W-1:0] rsp_at = rsp_flat[FLAT_W-1:0];
  wire [FLAT_W-1:0] beat_at = beat_flat[FLAT_W-1:0];

  wire rsp_take = rsp_valid && rsp_flat[FLAT_W] && open_q[rsp_at] && !rsp_got_q[rsp_at];
  assign rsp_stray = rsp_valid && !rsp_take;
  wire beat_expected = beat_flat[FLAT_W] && open_q[beat_at] && !data_got_q[beat_at] &&
                       !(rsp_got_q[beat_at] && !data_exp_q[beat_at]);

  // --------------------------------------------------------------------------
  // Answer lines
  // --------------------------------------------------------------------------

  reg [STATE_W-1:0] al_state_q[0:LINES-1];
  reg [GRF_SNP_ID_W-1:0] al_id_q[0:LINES-1];
  reg [LINES-1:0] al_beat0_q;
  reg [LINES-1:0] al_beat1_q;
  reg [1:0] al_users_q[0:LINES-1];
  reg [GRF_LINE_W-1:0] al_data_q[0:LINES-1];

  reg match_found;
  reg [LINE_W-1:0] match_pick;
  reg free_found;
  reg [LINE_W-1:0] free_pick;

  always @(*) begin
    match_found = 1'b0;
    match_pick  = {LINE_W{1'b0}};
    free_found  = 1'b0;
    free_pick   = {LINE_W{1'b0}};
    for (i = LINES - 1; i >= 0; i = i - 1) begin
      if (al_state_q[i] == AL_FILL && al_id_q[i] == beat_id) begin
        match_found = 1'b1;
        match_pick  = i[LINE_W-1:0];
      end
      if (al_state_q[i] == AL_FREE) begin
        free_found = 1'b1;
        free_pick  = i[LINE_W-1:0];
      end
    end
  end

  wire [LINE_W-1:0] beat_line = match_found ? match_pick : free_pick;
  wire beat_seen = match_found && (beat_num ? al_beat1_q[match_pick] : al_beat0_q[match_pick]);
  wire beat_write = beat_valid && beat_expected && !beat_seen && (match_found || free_found);
  wire beat_stray = beat_valid && (!beat_expected || beat_seen);
  wire beat_done = beat_write && match_found;
  wire beat_kind_recall = (beat_id[GRF_SNP_ID_W-1:SIDX_W] == GRF_L2_USNP_RECALL);

  assign beat_accept = beat_write || beat_stray;

  always @(posedge clk) begin
    if (beat_write) begin
      al_data_q[beat_line][beat_num*GRF_BEAT_W+:GRF_BEAT_W] <= beat_data;
    end
  end

  // --------------------------------------------------------------------------
  // Releases
  // --------------------------------------------------------------------------

  reg [LINE_W-1:0] release_idx_t2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_idx_t2_q <= {LINE_W{1'b0}};
    end else begin
      release_idx_t2_q <= l2p_t1_ans_idx;
    end
  end

  always @(posedge clk) begin
    if (l2p_t1_valid) begin
      l2u_t2_ans_data <= al_data_q[l2p_t1_ans_idx];
    end
  end

  assign l2u_ansbuf_data = al_data_q[l2c_ansbuf_idx];

  reg [1:0] users_next[0:LINES-1];

  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      users_next[i] = al_users_q[i];
      if (l2p_t2_ans_release && release_idx_t2_q == i[LINE_W-1:0]) begin
        users_next[i][USER_PIPE] = 1'b0;
      end
      if (l2c_ans_release && l2c_ans_release_idx == i[LINE_W-1:0]) begin
        users_next[i][USER_COH] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Line and id state
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_beat0_q <= {LINES{1'b0}};
      al_beat1_q <= {LINES{1'b0}};
      open_q     <= {IDS{1'b0}};
      rsp_got_q  <= {IDS{1'b0}};
      data_exp_q <= {IDS{1'b0}};
      data_got_q <= {IDS{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        al_state_q[i] <= AL_FREE;
        al_id_q[i]    <= {GRF_SNP_ID_W{1'b0}};
        al_users_q[i] <= 2'b00;
      end
    end else begin
      for (i = 0; i < LINES; i = i + 1) begin
        al_users_q[i] <= users_next[i];
        if (al_state_q[i] == AL_FULL && users_next[i] == 2'b00) begin
          al_state_q[i] <= AL_FREE;
        end
      end

      if (beat_write) begin
        if (beat_num) begin
          al_beat1_q[beat_line] <= 1'b1;
        end else begin
          al_beat0_q[beat_line] <= 1'b1;
        end
        if (!match_found) begin
          al_state_q[beat_line] <= AL_FILL;
          al_id_q[beat_line]    <= beat_id;
          al_users_q[beat_line] <= beat_kind_recall ? 2'b01 : 2'b11;
          if (beat_num) begin
            al_beat0_q[beat_line] <= 1'b0;
          end else begin
            al_beat1_q[beat_line] <= 1'b0;
          end
        end else begin
          al_state_q[beat_line] <= AL_FULL;
        end
      end

      for (i = 0; i < IDS; i = i + 1) begin
        if (push_valid && push_flat[FLAT_W] && push_flat[FLAT_W-1:0] == i[FLAT_W-1:0]) begin
          open_q[i]     <= 1'b1;
          rsp_got_q[i]  <= 1'b0;
          data_exp_q[i] <= 1'b0;
          data_got_q[i] <= 1'b0;
        end else begin
          if (rsp_take && rsp_at == i[FLAT_W-1:0]) begin
            rsp_got_q[i]  <= 1'b1;
            data_exp_q[i] <= has_data(rsp_resp);
          end
          if (beat_done && beat_at == i[FLAT_W-1:0]) begin
            data_got_q[i] <= 1'b1;
          end
          if (open_q[i] && rsp_got_q[i] && (!data_exp_q[i] || data_got_q[i])) begin
            open_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Answers and complete lines to the other units
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2u_ans_valid    <= 1'b0;
      l2u_ans_kind     <= {KIND_W{1'b0}};
      l2u_ans_idx      <= {SIDX_W{1'b0}};
      l2u_ans_resp     <= GRF_SNPRESP_I;
      l2u_ansdat_valid <= 1'b0;
      l2u_ansdat_kind  <= {KIND_W{1'b0}};
      l2u_ansdat_idx   <= {SIDX_W{1'b0}};
      l2u_ansdat_line  <= {LINE_W{1'b0}};
    end else begin
      l2u_ans_valid    <= rsp_take;
      l2u_ansdat_valid <= beat_done;
      if (rsp_take) begin
        l2u_ans_kind <= rsp_id[GRF_SNP_ID_W-1:SIDX_W];
        l2u_ans_idx  <= rsp_id[SIDX_W-1:0];
        l2u_ans_resp <= rsp_resp;
      end
      if (beat_done) begin
        l2u_ansdat_kind <= beat_id[GRF_SNP_ID_W-1:SIDX_W];
        l2u_ansdat_idx  <= beat_id[SIDX_W-1:0];
        l2u_ansdat_line <= beat_line;
      end
    end
  end

  // The forward to grf_l2_coh is a plain decode of the port, with no check
  // of the id, to keep the one-cycle path to the home port short.
  assign l2u_fwd_valid = rsp_valid && (rsp_id[GRF_SNP_ID_W-1:SIDX_W] == GRF_L2_USNP_MARKED);
  assign l2u_fwd_entry = rsp_id[GRF_L2_MIRROR_IDX_W-1:0];
  assign l2u_fwd_resp = rsp_resp;

  // --------------------------------------------------------------------------
  // Flits that match no transaction
  // --------------------------------------------------------------------------

  assign proto_valid = beat_stray;
  assign proto_line = {{(GRF_LINE_ADDR_W - GRF_SNP_ID_W) {1'b0}}, beat_id};

endmodule
