// ============================================================================
// grf_rrb_rel.v : hand-out of released snoops and replacements
// ============================================================================

module grf_rrb_rel (
    clk,
    rst_n,
    entry_valid,
    entry_rel,
    entry_home,
    entry_repl,
    entry_line,
    entry_way,
    entry_ptr,
    entry_age,
    entry_snp_id,
    entry_unique,
    entry_mshr,
    rrb_rel_valid,
    rrb_rel_idx,
    rrb_rel_line,
    rrb_rel_way,
    rrb_rel_snp_id,
    rrb_rel_unique,
    rrb_rel_age,
    dp_rel_ready,
    dp_snp_res_valid_m3,
    dp_snp_res_rel_m3,
    coh_snp_res_ready,
    coh_repl_park_valid,
    coh_repl_park_idx,
    coh_repl_park_mshr,
    coh_repl_park_ptr,
    mshr_repl_withdraw,
    mshr_repl_withdraw_idx,
    rrb_repl_rel_valid,
    rrb_repl_rel_mshr,
    home_take_vec,
    repl_accept_vec,
    repl_clear_vec,
    rel_pending
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_RRB_ENTRIES;
  localparam integer IDX_W = GRF_RRB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer AGE_W = 4;
  localparam integer WAIT_W = AGE_W + 1;
  localparam integer SNP_W = GRF_SNP_ID_W;
  localparam integer MSHR_W = GRF_MSHR_IDX_W;
  localparam integer DUE_W = IDX_W + 2;

  input clk;
  input rst_n;
  input [ENTRIES-1:0] entry_valid;
  input [ENTRIES-1:0] entry_rel;
  input [ENTRIES-1:0] entry_home;
  input [ENTRIES-1:0] entry_repl;
  input [ENTRIES*LINE_W-1:0] entry_line;
  input [ENTRIES*WAY_W-1:0] entry_way;
  input [ENTRIES*SSN_W-1:0] entry_ptr;
  input [ENTRIES*WAIT_W-1:0] entry_age;
  input [ENTRIES*SNP_W-1:0] entry_snp_id;
  input [ENTRIES-1:0] entry_unique;
  input [ENTRIES*MSHR_W-1:0] entry_mshr;
  output rrb_rel_valid;
  output reg [IDX_W-1:0] rrb_rel_idx;
  output reg [LINE_W-1:0] rrb_rel_line;
  output reg [WAY_W-1:0] rrb_rel_way;
  output reg [SNP_W-1:0] rrb_rel_snp_id;
  output reg rrb_rel_unique;
  output reg [AGE_W-1:0] rrb_rel_age;
  input dp_rel_ready;
  input dp_snp_res_valid_m3;
  input dp_snp_res_rel_m3;
  input coh_snp_res_ready;
  input coh_repl_park_valid;
  input [IDX_W-1:0] coh_repl_park_idx;
  input [MSHR_W-1:0] coh_repl_park_mshr;
  input [SSN_W-1:0] coh_repl_park_ptr;
  input mshr_repl_withdraw;
  input [MSHR_W-1:0] mshr_repl_withdraw_idx;
  output reg rrb_repl_rel_valid;
  output reg [MSHR_W-1:0] rrb_repl_rel_mshr;
  output [ENTRIES-1:0] home_take_vec;
  output [ENTRIES-1:0] repl_accept_vec;
  output [ENTRIES-1:0] repl_clear_vec;
  output rel_pending;

  // --------------------------------------------------------------------------
  // Released snoops, oldest release first
  // --------------------------------------------------------------------------

  // The oldest release has the largest age, and equal ages go to the lowest
  // entry. Every pair of entries is compared on its stored ages, so that the
  // pick is one AND across the pairs rather than a scan of the age bits.
  wire [ENTRIES-1:0] home_wait = entry_valid & entry_rel & entry_home;
  reg [ENTRIES-1:0] home_pick;
  reg [WAIT_W-1:0] own_age;
  reg [WAIT_W-1:0] other_age;
  reg ahead;
  integer scan;
  integer other;

  always @(*) begin
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      own_age = entry_age[scan*WAIT_W+:WAIT_W];
      home_pick[scan] = home_wait[scan];
      for (other = 0; other < ENTRIES; other = other + 1) begin
        other_age = entry_age[other*WAIT_W+:WAIT_W];
        ahead = (other > scan) ? (own_age >= other_age) : (own_age > other_age);
        if (other != scan && home_wait[other] && !ahead) begin
          home_pick[scan] = 1'b0;
        end
      end
    end
  end

  reg  [ WAIT_W-1:0] pick_age;

  always @(*) begin
    pick_age       = {WAIT_W{1'b0}};
    rrb_rel_idx    = {IDX_W{1'b0}};
    rrb_rel_line   = {LINE_W{1'b0}};
    rrb_rel_way    = {WAY_W{1'b0}};
    rrb_rel_snp_id = {SNP_W{1'b0}};
    rrb_rel_unique = 1'b0;
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (home_pick[scan]) begin
        rrb_rel_idx    = rrb_rel_idx | scan[IDX_W-1:0];
        rrb_rel_line   = rrb_rel_line | entry_line[scan*LINE_W+:LINE_W];
        rrb_rel_way    = rrb_rel_way | entry_way[scan*WAY_W+:WAY_W];
        rrb_rel_snp_id = rrb_rel_snp_id | entry_snp_id[scan*SNP_W+:SNP_W];
        rrb_rel_unique = rrb_rel_unique | entry_unique[scan];
        pick_age       = pick_age | entry_age[scan*WAIT_W+:WAIT_W];
      end
    end
    rrb_rel_age = pick_age[AGE_W] ? {AGE_W{1'b1}} : pick_age[AGE_W-1:0];
  end

  assign rrb_rel_valid = |home_wait;
  assign home_take_vec = (rrb_rel_valid && dp_rel_ready) ? home_pick : {ENTRIES{1'b0}};

  // --------------------------------------------------------------------------
  // Replacement slots
  // --------------------------------------------------------------------------

  // The victim was chosen a cycle ago. The parking is taken only if the entry
  // still holds the pointer the choice was made on; otherwise it is sent
  // straight back, and the MSHR chooses again.
  wire park_live = entry_valid[coh_repl_park_idx] && !entry_rel[coh_repl_park_idx] &&
                   !entry_repl[coh_repl_park_idx] &&
                   (entry_ptr[coh_repl_park_idx*SSN_W+:SSN_W] == coh_repl_park_ptr);
  wire park_take = coh_repl_park_valid && park_live;
  wire bounce = coh_repl_park_valid && !park_live;

  assign repl_accept_vec = {{(ENTRIES - 1) {1'b0}}, park_take} << coh_repl_park_idx;

  wire [ENTRIES-1:0] withdraw_vec;
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_withdraw
      assign withdraw_vec[entry] = mshr_repl_withdraw && entry_valid[entry] && entry_repl[entry] &&
                                   (entry_mshr[entry*MSHR_W+:MSHR_W] == mshr_repl_withdraw_idx);
    end
  endgenerate

  wire [ENTRIES-1:0] repl_wait = entry_valid & entry_rel & entry_repl & ~withdraw_vec;
  wire [ENTRIES-1:0] repl_pick = bounce ? {ENTRIES{1'b0}} : repl_wait & (~repl_wait + 1'b1);
  reg  [ MSHR_W-1:0] pick_mshr;

  always @(*) begin
    pick_mshr = {MSHR_W{1'b0}};
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      pick_mshr = pick_mshr | ({MSHR_W{repl_pick[scan]}} & entry_mshr[scan*MSHR_W+:MSHR_W]);
    end
  end

  assign repl_clear_vec = withdraw_vec | repl_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrb_repl_rel_valid <= 1'b0;
      rrb_repl_rel_mshr  <= {MSHR_W{1'b0}};
    end else begin
      rrb_repl_rel_valid <= bounce || (|repl_pick);
      if (bounce) begin
        rrb_repl_rel_mshr <= coh_repl_park_mshr;
      end else if (|repl_pick) begin
        rrb_repl_rel_mshr <= pick_mshr;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Answers still due
  // --------------------------------------------------------------------------

  reg [DUE_W-1:0] due_q;
  wire handed = rrb_rel_valid && dp_rel_ready;
  // The answer is held while grf_coh stalls it, so it counts once, when taken.
  wire answered = dp_snp_res_valid_m3 && dp_snp_res_rel_m3 && coh_snp_res_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= {DUE_W{1'b0}};
    end else if (handed != answered) begin
      due_q <= handed ? due_q + 1'b1 : due_q - 1'b1;
    end
  end

  assign rel_pending = (|(entry_valid & entry_rel & (entry_home | entry_repl))) ||
                       (due_q != {DUE_W{1'b0}}) || rrb_repl_rel_valid;

endmodule
