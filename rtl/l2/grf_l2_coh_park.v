// ============================================================================
// grf_l2_coh_park.v : parked snoops and their released answers
// ============================================================================

module grf_l2_coh_park (
    clk,
    rst_n,
    park_valid,
    park_entry,
    park_id,
    park_line,
    park_unique,
    park_dirty,
    free_valid,
    free_entry,
    line_valid_d2,
    line_entry_d2,
    line_data_d2,
    l2u_fwd_valid,
    l2u_fwd_entry,
    l2u_fwd_resp,
    fwd_go,
    fwd_resp,
    fwd_id,
    fwd_sent,
    ansdat_valid,
    ansdat_entry,
    ansdat_line,
    pass_found,
    pass_entry,
    pass_line,
    pass_unique,
    pass_lsu_resp,
    pass_ans_valid,
    pass_ans_idx,
    pass_released,
    pass_take,
    t2_valid,
    t2_entry,
    t2_out,
    t2_resp,
    t2_adsrc,
    t2_claim_idx,
    rsp_found,
    rsp_released,
    rsp_resp,
    rsp_id,
    rsp_sent,
    dat_found,
    dat_entry,
    dat_src,
    dat_idx,
    dat_id,
    dat_take,
    dat_done,
    dat_done_entry,
    read_entry,
    read_beat,
    read_data,
    ans_full,
    parked,
    park_used,
    l2p_t1_valid,
    l2p_t1_line,
    busy_t2
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer ENTRIES = GRF_L2_PARK_LINES;
  localparam integer ENTRY_W = GRF_L2_MIRROR_IDX_W;
  localparam integer STATE_W = 3;
  localparam integer UANS_W = GRF_L2_UP_ANS_LINE_W;
  localparam integer CANS_W = GRF_L2_COH_ANS_LINE_W;
  localparam integer SRC_IDX_W = (UANS_W > CANS_W) ? UANS_W : CANS_W;
  localparam integer COUNT_W = ENTRY_W + 1;

  localparam [STATE_W-1:0] P_FREE = 3'd0;
  localparam [STATE_W-1:0] P_PARKED = 3'd1;  // out at the LSU, answer not yet in
  localparam [STATE_W-1:0] P_FREED = 3'd2;  // the same, and the entry's free has arrived
  localparam [STATE_W-1:0] P_DONE = 3'd3;  // answered, completion pass to come
  localparam [STATE_W-1:0] P_CPASS = 3'd4;  // completion pass granted
  localparam [STATE_W-1:0] P_CLOSED = 3'd5;  // completed, answer or data still going out

  input clk;
  input rst_n;

  // park outcome and park data
  input park_valid;
  input [ENTRY_W-1:0] park_entry;
  input [GRF_SNP_ID_W-1:0] park_id;
  input [GRF_LINE_ADDR_W-1:0] park_line;
  input park_unique;
  input park_dirty;
  input free_valid;
  input [ENTRY_W-1:0] free_entry;
  input line_valid_d2;
  input [ENTRY_W-1:0] line_entry_d2;
  input [GRF_LINE_W-1:0] line_data_d2;

  // forward of a released answer
  input l2u_fwd_valid;
  input [ENTRY_W-1:0] l2u_fwd_entry;
  input [GRF_SNPRESP_W-1:0] l2u_fwd_resp;
  output fwd_go;
  output [GRF_SNPRESP_W-1:0] fwd_resp;
  output [GRF_SNP_ID_W-1:0] fwd_id;
  input fwd_sent;
  input ansdat_valid;
  input [ENTRY_W-1:0] ansdat_entry;
  input [UANS_W-1:0] ansdat_line;

  // completion pass
  output pass_found;
  output [ENTRY_W-1:0] pass_entry;
  output [GRF_LINE_ADDR_W-1:0] pass_line;
  output pass_unique;
  output [GRF_SNPRESP_W-1:0] pass_lsu_resp;
  output pass_ans_valid;
  output [UANS_W-1:0] pass_ans_idx;
  output pass_released;
  input pass_take;
  input t2_valid;
  input [ENTRY_W-1:0] t2_entry;
  input [GRF_L2_SNPOUT_W-1:0] t2_out;
  input [GRF_SNPRESP_W-1:0] t2_resp;
  input [GRF_L2_ADSRC_W-1:0] t2_adsrc;
  input [CANS_W-1:0] t2_claim_idx;

  // answers and data to the home
  output rsp_found;
  output rsp_released;
  output [GRF_SNPRESP_W-1:0] rsp_resp;
  output [GRF_SNP_ID_W-1:0] rsp_id;
  input rsp_sent;
  output dat_found;
  output [ENTRY_W-1:0] dat_entry;
  output [GRF_L2_ADSRC_W-1:0] dat_src;
  output [SRC_IDX_W-1:0] dat_idx;
  output [GRF_SNP_ID_W-1:0] dat_id;
  input dat_take;
  input dat_done;
  input [ENTRY_W-1:0] dat_done_entry;
  input [ENTRY_W-1:0] read_entry;
  input read_beat;
  output [GRF_BEAT_W-1:0] read_data;
  input [GRF_L2_COH_ANS_LINES-1:0] ans_full;

  // reservation, park use and busy lines
  output reg [COUNT_W-1:0] parked;
  output [ENTRIES-1:0] park_used;
  input l2p_t1_valid;
  input [GRF_LINE_ADDR_W-1:0] l2p_t1_line;
  output reg busy_t2;

  integer i;

  function has_data;
    input [GRF_SNPRESP_W-1:0] code;
    begin
      has_data = (code == GRF_SNPRESP_I_D) || (code == GRF_SNPRESP_S_D);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Entries, one per RRB entry
  // --------------------------------------------------------------------------

  reg  [        STATE_W-1:0] state_q                                           [0:ENTRIES-1];
  reg  [   GRF_SNP_ID_W-1:0] id_q                                              [0:ENTRIES-1];
  reg  [GRF_LINE_ADDR_W-1:0] line_q                                            [0:ENTRIES-1];
  reg  [        ENTRIES-1:0] unique_q;
  reg  [        ENTRIES-1:0] dirty_q;
  reg  [        ENTRIES-1:0] data_ready_q;
  reg  [  GRF_SNPRESP_W-1:0] lsu_resp_q                                        [0:ENTRIES-1];
  reg  [        ENTRIES-1:0] ans_valid_q;
  reg  [         UANS_W-1:0] ans_idx_q                                         [0:ENTRIES-1];
  reg  [  GRF_SNPRESP_W-1:0] home_resp_q                                       [0:ENTRIES-1];
  reg  [        ENTRIES-1:0] rsp_need_q;
  reg  [        ENTRIES-1:0] released_q;
  reg  [ GRF_L2_ADSRC_W-1:0] src_q                                             [0:ENTRIES-1];
  reg  [         CANS_W-1:0] src_idx_q                                         [0:ENTRIES-1];
  reg  [        ENTRIES-1:0] dat_need_q;
  reg  [        ENTRIES-1:0] dat_busy_q;

  // --------------------------------------------------------------------------
  // Forward of a released answer
  // --------------------------------------------------------------------------

  // This is the L2's share of the parked-answer bound: the LSU's answer at
  // the port is looked up by its entry and turned into the home's answer in
  // the same cycle. Keep other logic off it. The state alone tells a released
  // answer, because an entry freed since its snoop's mirror read is P_FREED.
  wire                       fwd_parked = (state_q[l2u_fwd_entry] == P_PARKED);
  wire                       fwd_dirty = dirty_q[l2u_fwd_entry];
  wire                       fwd_unique = unique_q[l2u_fwd_entry];
  wire                       fwd_lsu_data = has_data(l2u_fwd_resp);
  wire [  GRF_SNPRESP_W-1:0] fwd_l2_resp;

  assign fwd_l2_resp = fwd_unique ? (fwd_dirty ? GRF_SNPRESP_I_D : GRF_SNPRESP_I) :
      (fwd_dirty ? GRF_SNPRESP_S_D : GRF_SNPRESP_S);
  assign fwd_go = l2u_fwd_valid && fwd_parked && (l2u_fwd_resp != GRF_SNPRESP_I_WB);
  assign fwd_id = id_q[l2u_fwd_entry];
  assign fwd_resp = fwd_lsu_data ? l2u_fwd_resp : fwd_l2_resp;

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------

  reg [ENTRIES-1:0] done_want;
  reg [ENTRIES-1:0] rsp_want;
  reg [ENTRIES-1:0] dat_want;
  reg [ENTRIES-1:0] closing;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      done_want[i] = (state_q[i] == P_DONE) && (!has_data(lsu_resp_q[i]) || ans_valid_q[i]);
      rsp_want[i] = rsp_need_q[i] && (released_q[i] || !(|(rsp_need_q & released_q)));
      dat_want[i]  = dat_need_q[i] && !dat_busy_q[i] && !rsp_need_q[i] &&
                     (((src_q[i] == GRF_L2_ADSRC_UPANS) && ans_valid_q[i]) ||
                      ((src_q[i] == GRF_L2_ADSRC_PARK) && data_ready_q[i]) ||
                      ((src_q[i] == GRF_L2_ADSRC_ANS) && ans_full[src_idx_q[i]]));
      closing[i] = (state_q[i] == P_CLOSED) && !rsp_need_q[i] && !dat_need_q[i];
    end
  end

  grf_l2_arb #(
      .COUNT  (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(done_want),
      .advance(pass_take),
      .found  (pass_found),
      .index  (pass_entry)
  );

  assign pass_line      = line_q[pass_entry];
  assign pass_unique    = unique_q[pass_entry];
  assign pass_lsu_resp  = lsu_resp_q[pass_entry];
  assign pass_ans_valid = ans_valid_q[pass_entry];
  assign pass_ans_idx   = ans_idx_q[pass_entry];
  assign pass_released  = released_q[pass_entry];

  wire [ENTRY_W-1:0] rsp_entry;

  grf_l2_arb #(
      .COUNT  (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rsp_want),
      .advance(rsp_sent),
      .found  (rsp_found),
      .index  (rsp_entry)
  );

  // A released answer that found no credit goes first. An answer served at
  // once was not released, and it goes on the credits above the reservation
  // of the other marked snoops.
  assign rsp_released = |(rsp_need_q & released_q);
  assign rsp_resp = home_resp_q[rsp_entry];
  assign rsp_id = id_q[rsp_entry];

  grf_l2_arb #(
      .COUNT  (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_dat_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(dat_want),
      .advance(dat_take),
      .found  (dat_found),
      .index  (dat_entry)
  );

  assign dat_src = src_q[dat_entry];
  assign dat_idx = (src_q[dat_entry] == GRF_L2_ADSRC_UPANS) ?
      {{(SRC_IDX_W - UANS_W) {1'b0}}, ans_idx_q[dat_entry]} :
      {{(SRC_IDX_W - CANS_W) {1'b0}}, src_idx_q[dat_entry]};
  assign dat_id = id_q[dat_entry];

  // --------------------------------------------------------------------------
  // Park lines
  // --------------------------------------------------------------------------

  // One register a line, so that the lines stay flops
  wire [GRF_LINE_W-1:0] line_data[0:ENTRIES-1];

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_line
      reg [GRF_LINE_W-1:0] data_q;

      always @(posedge clk) begin
        if (line_valid_d2 && line_entry_d2 == g[ENTRY_W-1:0]) begin
          data_q <= line_data_d2;
        end
      end

      assign line_data[g] = data_q;
    end
  endgenerate

  assign read_data = line_data[read_entry][read_beat*GRF_BEAT_W+:GRF_BEAT_W];

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------

  // The count is ready for both outcomes of the forward, which arrives late
  // from the port
  wire [COUNT_W-1:0] parked_kept = parked + {{(COUNT_W - 1) {1'b0}}, park_valid} -
      {{(COUNT_W - 1) {1'b0}}, rsp_sent};
  wire [COUNT_W-1:0] parked_less = parked_kept - {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // Frees since the first pass read the mirror. The mirror applies a free in
  // the cycle after it arrives, so the t1 read of a snoop that parks now
  // missed the free of the cycle before as well as that of this cycle.
  reg free_last_valid_q;
  reg [ENTRY_W-1:0] free_last_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_last_valid_q <= 1'b0;
      free_last_entry_q <= {ENTRY_W{1'b0}};
    end else begin
      free_last_valid_q <= free_valid;
      free_last_entry_q <= free_entry;
    end
  end

  wire park_freed = (free_valid && free_entry == park_entry) ||
                    (free_last_valid_q && free_last_entry_q == park_entry);

  wire t2_last = t2_valid && (t2_out != GRF_L2_SNPOUT_HELD);
  wire t2_answers = t2_last && !released_q[t2_entry];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unique_q     <= {ENTRIES{1'b0}};
      dirty_q      <= {ENTRIES{1'b0}};
      data_ready_q <= {ENTRIES{1'b0}};
      ans_valid_q  <= {ENTRIES{1'b0}};
      rsp_need_q   <= {ENTRIES{1'b0}};
      released_q   <= {ENTRIES{1'b0}};
      dat_need_q   <= {ENTRIES{1'b0}};
      dat_busy_q   <= {ENTRIES{1'b0}};
      parked       <= {COUNT_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        state_q[i]     <= P_FREE;
        id_q[i]        <= {GRF_SNP_ID_W{1'b0}};
        line_q[i]      <= {GRF_LINE_ADDR_W{1'b0}};
        lsu_resp_q[i]  <= GRF_SNPRESP_I;
        ans_idx_q[i]   <= {UANS_W{1'b0}};
        home_resp_q[i] <= GRF_SNPRESP_I;
        src_q[i]       <= GRF_L2_ADSRC_NONE;
        src_idx_q[i]   <= {CANS_W{1'b0}};
      end
    end else begin
      parked <= fwd_sent ? parked_less : parked_kept;

      for (i = 0; i < ENTRIES; i = i + 1) begin
        case (state_q[i])
          P_FREE: begin
            if (park_valid && park_entry == i[ENTRY_W-1:0]) begin
              state_q[i]      <= park_freed ? P_FREED : P_PARKED;
              id_q[i]         <= park_id;
              line_q[i]       <= park_line;
              unique_q[i]     <= park_unique;
              dirty_q[i]      <= park_dirty;
              data_ready_q[i] <= 1'b0;
              ans_valid_q[i]  <= 1'b0;
              rsp_need_q[i]   <= 1'b0;
              released_q[i]   <= 1'b0;
              dat_need_q[i]   <= 1'b0;
              dat_busy_q[i]   <= 1'b0;
            end
          end

          // A free in the cycle of the answer is that of a released entry
          P_PARKED, P_FREED: begin
            if (l2u_fwd_valid && l2u_fwd_entry == i[ENTRY_W-1:0]) begin
              state_q[i]    <= P_DONE;
              lsu_resp_q[i] <= l2u_fwd_resp;
              released_q[i] <= fwd_go;
              if (fwd_go) begin
                home_resp_q[i] <= fwd_resp;
                rsp_need_q[i] <= !fwd_sent;
                dat_need_q[i] <= has_data(fwd_resp);
                src_q[i] <= fwd_lsu_data ? GRF_L2_ADSRC_UPANS :
                    fwd_dirty ? GRF_L2_ADSRC_PARK : GRF_L2_ADSRC_NONE;
              end
            end else if (free_valid && free_entry == i[ENTRY_W-1:0]) begin
              state_q[i] <= P_FREED;
            end
          end

          P_DONE: begin
            if (pass_take && pass_entry == i[ENTRY_W-1:0]) begin
              state_q[i] <= P_CPASS;
            end
          end

          // An answer that was not released goes to the home from this pass
          P_CPASS: begin
            if (t2_valid && t2_entry == i[ENTRY_W-1:0]) begin
              state_q[i] <= t2_last ? P_CLOSED : P_DONE;
              if (t2_answers) begin
                home_resp_q[i] <= t2_resp;
                rsp_need_q[i]  <= 1'b1;
                src_q[i]       <= t2_adsrc;
                src_idx_q[i]   <= t2_claim_idx;
                dat_need_q[i]  <= (t2_adsrc != GRF_L2_ADSRC_NONE);
              end
            end
          end

          default: begin
            if (closing[i]) begin
              state_q[i] <= P_FREE;
            end
          end
        endcase

        if (line_valid_d2 && line_entry_d2 == i[ENTRY_W-1:0]) begin
          data_ready_q[i] <= 1'b1;
        end
        if (ansdat_valid && ansdat_entry == i[ENTRY_W-1:0] &&
            (state_q[i] == P_PARKED || state_q[i] == P_FREED || state_q[i] == P_DONE)) begin
          ans_valid_q[i] <= 1'b1;
          ans_idx_q[i]   <= ansdat_line;
        end
        if (rsp_sent && rsp_entry == i[ENTRY_W-1:0]) begin
          rsp_need_q[i] <= 1'b0;
        end
        if (dat_take && dat_entry == i[ENTRY_W-1:0]) begin
          dat_busy_q[i] <= 1'b1;
        end
        if (dat_done && dat_done_entry == i[ENTRY_W-1:0]) begin
          dat_need_q[i] <= 1'b0;
          dat_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Use and busy lines
  // --------------------------------------------------------------------------

  reg [ENTRIES-1:0] used;
  reg [ENTRIES-1:0] busy_match;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      used[i] = (state_q[i] != P_FREE);
      busy_match[i] = ((state_q[i] == P_PARKED) || (state_q[i] == P_FREED) ||
                       (state_q[i] == P_DONE) || (state_q[i] == P_CPASS)) &&
                      (line_q[i] == l2p_t1_line);
    end
  end

  assign park_used = used;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_t2 <= 1'b0;
    end else begin
      busy_t2 <= l2p_t1_valid && |busy_match;
    end
  end

endmodule
