// ============================================================================
// grf_l2_coh_slot.v : home snoop queue slots
// ============================================================================

module grf_l2_coh_slot (
    clk,
    rst_n,
    home_snp_valid,
    home_snp_opcode,
    home_snp_id,
    home_snp_addr,
    l2_snp_credit,
    ans_valid,
    ans_slot,
    ans_resp,
    ansdat_valid,
    ansdat_slot,
    ansdat_line,
    pass_found,
    pass_slot,
    pass_done,
    pass_line,
    pass_unique,
    pass_lsu_resp,
    pass_ans_valid,
    pass_ans_idx,
    pass_take,
    t2_valid,
    t2_slot,
    t2_done,
    t2_out,
    t2_resp,
    t2_adsrc,
    t2_claim_idx,
    t2_id,
    t2_line,
    t2_unique,
    rsp_found,
    rsp_resp,
    rsp_id,
    rsp_sent,
    dat_found,
    dat_slot,
    dat_src,
    dat_idx,
    dat_id,
    dat_take,
    dat_done,
    dat_done_slot,
    ans_full,
    l2p_t1_valid,
    l2p_t1_line,
    busy_t2,
    first_count
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer SLOTS = GRF_L2_SNPQ_ENTRIES;
  localparam integer SLOT_W = GRF_L2_SNPQ_IDX_W;
  localparam integer STATE_W = 3;
  localparam integer UANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer CANS_W = GRF_L2_COH_ANS_LINE_W;
  localparam integer SRC_IDX_W = (UANS_W > CANS_W) ? UANS_W : CANS_W;
  localparam integer OWED_W = SLOT_W + 2;

  localparam [STATE_W-1:0] S_FREE = 3'd0;
  localparam [STATE_W-1:0] S_FIRST = 3'd1;  // waits for its first pass
  localparam [STATE_W-1:0] S_PASS = 3'd2;  // first pass granted
  localparam [STATE_W-1:0] S_LSU = 3'd3;  // out at the LSU
  localparam [STATE_W-1:0] S_DONE = 3'd4;  // LSU answered, completion pass to come
  localparam [STATE_W-1:0] S_CPASS = 3'd5;  // completion pass granted
  localparam [STATE_W-1:0] S_REPLY = 3'd6;  // answer to the home being sent

  input clk;
  input rst_n;

  // home snoops
  input home_snp_valid;
  input home_snp_opcode;
  input [GRF_SNP_ID_W-1:0] home_snp_id;
  input [GRF_LINE_ADDR_W-1:0] home_snp_addr;
  output reg l2_snp_credit;

  // LSU answers of plain snoops
  input ans_valid;
  input [SLOT_W-1:0] ans_slot;
  input [GRF_SNPRESP_W-1:0] ans_resp;
  input ansdat_valid;
  input [SLOT_W-1:0] ansdat_slot;
  input [UANS_W-1:0] ansdat_line;

  // pass offer
  output pass_found;
  output [SLOT_W-1:0] pass_slot;
  output pass_done;
  output [GRF_LINE_ADDR_W-1:0] pass_line;
  output pass_unique;
  output [GRF_SNPRESP_W-1:0] pass_lsu_resp;
  output pass_ans_valid;
  output [UANS_W-1:0] pass_ans_idx;
  input pass_take;

  // t2 of a first pass or plain completion
  input t2_valid;
  input [SLOT_W-1:0] t2_slot;
  input t2_done;
  input [GRF_L2_SNPOUT_W-1:0] t2_out;
  input [GRF_SNPRESP_W-1:0] t2_resp;
  input [GRF_L2_ADSRC_W-1:0] t2_adsrc;
  input [CANS_W-1:0] t2_claim_idx;
  output [GRF_SNP_ID_W-1:0] t2_id;
  output [GRF_LINE_ADDR_W-1:0] t2_line;
  output t2_unique;

  // answers to the home
  output rsp_found;
  output [GRF_SNPRESP_W-1:0] rsp_resp;
  output [GRF_SNP_ID_W-1:0] rsp_id;
  input rsp_sent;
  output dat_found;
  output [SLOT_W-1:0] dat_slot;
  output [GRF_L2_ADSRC_W-1:0] dat_src;
  output [SRC_IDX_W-1:0] dat_idx;
  output [GRF_SNP_ID_W-1:0] dat_id;
  input dat_take;
  input dat_done;
  input [SLOT_W-1:0] dat_done_slot;
  input [GRF_L2_COH_ANS_LINES-1:0] ans_full;

  // busy lines
  input l2p_t1_valid;
  input [GRF_LINE_ADDR_W-1:0] l2p_t1_line;
  output reg busy_t2;
  output reg [SLOT_W:0] first_count;

  integer i;

  function has_data;
    input [GRF_SNPRESP_W-1:0] code;
    begin
      has_data = (code == GRF_SNPRESP_I_D) || (code == GRF_SNPRESP_S_D);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  reg [        STATE_W-1:0] state_q     [0:SLOTS-1];
  reg [   GRF_SNP_ID_W-1:0] id_q        [0:SLOTS-1];
  reg [GRF_LINE_ADDR_W-1:0] line_q      [0:SLOTS-1];
  reg [          SLOTS-1:0] unique_q;
  reg [  GRF_SNPRESP_W-1:0] lsu_resp_q  [0:SLOTS-1];
  reg [          SLOTS-1:0] ans_valid_q;
  reg [         UANS_W-1:0] ans_idx_q   [0:SLOTS-1];
  reg [  GRF_SNPRESP_W-1:0] home_resp_q [0:SLOTS-1];
  reg [ GRF_L2_ADSRC_W-1:0] src_q       [0:SLOTS-1];
  reg [      SRC_IDX_W-1:0] src_idx_q   [0:SLOTS-1];
  reg [          SLOTS-1:0] rsp_sent_q;
  reg [          SLOTS-1:0] dat_busy_q;
  reg [          SLOTS-1:0] dat_sent_q;
  reg [         OWED_W-1:0] owed_q;

  // --------------------------------------------------------------------------
  // New snoop into the lowest free slot
  // --------------------------------------------------------------------------

  reg                       free_found;
  reg [         SLOT_W-1:0] free_pick;

  always @(*) begin
    free_found = 1'b0;
    free_pick  = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (state_q[i] == S_FREE) begin
        free_found = 1'b1;
        free_pick  = i[SLOT_W-1:0];
      end
    end
  end

  wire snp_take = home_snp_valid && free_found;

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------

  reg [SLOTS-1:0] first_want;
  reg [SLOTS-1:0] done_want;
  reg [SLOTS-1:0] rsp_want;
  reg [SLOTS-1:0] dat_want;
  reg [SLOTS-1:0] reply_over;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      first_want[i] = (state_q[i] == S_FIRST);
      done_want[i] = (state_q[i] == S_DONE) && (!has_data(lsu_resp_q[i]) || ans_valid_q[i]);
      rsp_want[i] = (state_q[i] == S_REPLY) && !rsp_sent_q[i];
      dat_want[i]   = (state_q[i] == S_REPLY) && rsp_sent_q[i] && !dat_busy_q[i] && !dat_sent_q[i] &&
                      ((src_q[i] == GRF_L2_ADSRC_UPANS) ||
                       ((src_q[i] == GRF_L2_ADSRC_ANS) && ans_full[src_idx_q[i][CANS_W-1:0]]));
      reply_over[i] = (state_q[i] == S_REPLY) && rsp_sent_q[i] &&
                      ((src_q[i] == GRF_L2_ADSRC_NONE) || dat_sent_q[i]);
    end
  end

  // Completion passes go ahead of first passes
  wire              first_found;
  wire [SLOT_W-1:0] first_pick;
  wire              done_found;
  wire [SLOT_W-1:0] done_pick;

  grf_l2_arb #(
      .COUNT  (SLOTS),
      .INDEX_W(SLOT_W)
  ) u_first_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(first_want),
      .advance(pass_take && !done_found),
      .found  (first_found),
      .index  (first_pick)
  );

  grf_l2_arb #(
      .COUNT  (SLOTS),
      .INDEX_W(SLOT_W)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(done_want),
      .advance(pass_take),
      .found  (done_found),
      .index  (done_pick)
  );

  assign pass_found     = first_found || done_found;
  assign pass_done      = done_found;
  assign pass_slot      = done_found ? done_pick : first_pick;
  assign pass_line      = line_q[pass_slot];
  assign pass_unique    = unique_q[pass_slot];
  assign pass_lsu_resp  = lsu_resp_q[pass_slot];
  assign pass_ans_valid = ans_valid_q[pass_slot];
  assign pass_ans_idx   = ans_idx_q[pass_slot];

  wire [SLOT_W-1:0] rsp_slot;

  grf_l2_arb #(
      .COUNT  (SLOTS),
      .INDEX_W(SLOT_W)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rsp_want),
      .advance(rsp_sent),
      .found  (rsp_found),
      .index  (rsp_slot)
  );

  assign rsp_resp = home_resp_q[rsp_slot];
  assign rsp_id   = id_q[rsp_slot];

  grf_l2_arb #(
      .COUNT  (SLOTS),
      .INDEX_W(SLOT_W)
  ) u_dat_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(dat_want),
      .advance(dat_take),
      .found  (dat_found),
      .index  (dat_slot)
  );

  assign dat_src   = src_q[dat_slot];
  assign dat_idx   = src_idx_q[dat_slot];
  assign dat_id    = id_q[dat_slot];

  assign t2_id     = id_q[t2_slot];
  assign t2_line   = line_q[t2_slot];
  assign t2_unique = unique_q[t2_slot];

  // --------------------------------------------------------------------------
  // Pass results
  // --------------------------------------------------------------------------

  wire t2_first = t2_valid && !t2_done;
  wire t2_last = t2_valid && t2_done && (t2_out != GRF_L2_SNPOUT_HELD);
  wire t2_park = t2_first && (t2_out == GRF_L2_SNPOUT_PARK);
  wire t2_reply = (t2_first && (t2_out == GRF_L2_SNPOUT_ANSWER)) || t2_last;
  wire [GRF_L2_ADSRC_W-1:0] t2_src = (t2_adsrc == GRF_L2_ADSRC_PARK) ? GRF_L2_ADSRC_NONE : t2_adsrc;
  wire [SRC_IDX_W-1:0] t2_src_idx = (t2_adsrc == GRF_L2_ADSRC_UPANS) ?
      {{(SRC_IDX_W - UANS_W) {1'b0}}, ans_idx_q[t2_slot]} :
      {{(SRC_IDX_W - CANS_W) {1'b0}}, t2_claim_idx};

  reg [OWED_W-1:0] frees;

  always @(*) begin
    frees = {{(OWED_W - 1) {1'b0}}, t2_park};
    for (i = 0; i < SLOTS; i = i + 1) begin
      frees = frees + {{(OWED_W - 1) {1'b0}}, reply_over[i]};
    end
  end

  wire credit_back = (owed_q != {OWED_W{1'b0}}) || (frees != {OWED_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unique_q      <= {SLOTS{1'b0}};
      ans_valid_q   <= {SLOTS{1'b0}};
      rsp_sent_q    <= {SLOTS{1'b0}};
      dat_busy_q    <= {SLOTS{1'b0}};
      dat_sent_q    <= {SLOTS{1'b0}};
      owed_q        <= {OWED_W{1'b0}};
      l2_snp_credit <= 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        state_q[i]     <= S_FREE;
        id_q[i]        <= {GRF_SNP_ID_W{1'b0}};
        line_q[i]      <= {GRF_LINE_ADDR_W{1'b0}};
        lsu_resp_q[i]  <= GRF_SNPRESP_I;
        ans_idx_q[i]   <= {UANS_W{1'b0}};
        home_resp_q[i] <= GRF_SNPRESP_I;
        src_q[i]       <= GRF_L2_ADSRC_NONE;
        src_idx_q[i]   <= {SRC_IDX_W{1'b0}};
      end
    end else begin

      // Credits go back one a cycle, so a free that meets another waits
      l2_snp_credit <= credit_back;
      owed_q        <= owed_q + frees - {{(OWED_W - 1) {1'b0}}, credit_back};

      for (i = 0; i < SLOTS; i = i + 1) begin
        case (state_q[i])
          S_FREE: begin
            if (snp_take && free_pick == i[SLOT_W-1:0]) begin
              state_q[i]     <= S_FIRST;
              id_q[i]        <= home_snp_id;
              line_q[i]      <= home_snp_addr;
              unique_q[i]    <= (home_snp_opcode == GRF_SNP_UNIQUE);
              ans_valid_q[i] <= 1'b0;
            end
          end
          S_FIRST: begin
            if (pass_take && !done_found && first_pick == i[SLOT_W-1:0]) begin
              state_q[i] <= S_PASS;
            end
          end
          S_PASS: begin
            if (t2_first && t2_slot == i[SLOT_W-1:0]) begin
              case (t2_out)
                GRF_L2_SNPOUT_ANSWER: state_q[i] <= S_REPLY;
                GRF_L2_SNPOUT_FORWARD: state_q[i] <= S_LSU;
                GRF_L2_SNPOUT_PARK: state_q[i] <= S_FREE;
                default: state_q[i] <= S_FIRST;
              endcase
            end
          end
          S_LSU: begin
            if (ans_valid && ans_slot == i[SLOT_W-1:0]) begin
              state_q[i]    <= S_DONE;
              lsu_resp_q[i] <= ans_resp;
            end
          end
          S_DONE: begin
            if (pass_take && done_found && done_pick == i[SLOT_W-1:0]) begin
              state_q[i] <= S_CPASS;
            end
          end
          S_CPASS: begin
            if (t2_valid && t2_done && t2_slot == i[SLOT_W-1:0]) begin
              state_q[i] <= t2_last ? S_REPLY : S_DONE;
            end
          end
          default: begin
            if (reply_over[i]) begin
              state_q[i] <= S_FREE;
            end
          end
        endcase

        if (t2_reply && t2_slot == i[SLOT_W-1:0]) begin
          home_resp_q[i] <= t2_resp;
          src_q[i]       <= t2_src;
          src_idx_q[i]   <= t2_src_idx;
          rsp_sent_q[i]  <= 1'b0;
          dat_busy_q[i]  <= 1'b0;
          dat_sent_q[i]  <= 1'b0;
        end
        if (ansdat_valid && ansdat_slot == i[SLOT_W-1:0] &&
            (state_q[i] == S_LSU || state_q[i] == S_DONE)) begin
          ans_valid_q[i] <= 1'b1;
          ans_idx_q[i]   <= ansdat_line;
        end
        if (rsp_sent && rsp_slot == i[SLOT_W-1:0]) begin
          rsp_sent_q[i] <= 1'b1;
        end
        if (dat_take && dat_slot == i[SLOT_W-1:0]) begin
          dat_busy_q[i] <= 1'b1;
        end
        if (dat_done && dat_done_slot == i[SLOT_W-1:0]) begin
          dat_sent_q[i] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Busy lines, for the pipe's t2
  // --------------------------------------------------------------------------

  reg [SLOTS-1:0] busy_match;

  always @(*) begin
    first_count = {(SLOT_W + 1) {1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      first_count = first_count + {{SLOT_W{1'b0}}, (state_q[i] == S_PASS)};
      busy_match[i] = ((state_q[i] == S_LSU) || (state_q[i] == S_DONE) ||
                       (state_q[i] == S_CPASS)) && (line_q[i] == l2p_t1_line);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_t2 <= 1'b0;
    end else begin
      busy_t2 <= l2p_t1_valid && |busy_match;
    end
  end

endmodule
