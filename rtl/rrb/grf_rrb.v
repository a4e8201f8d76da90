// ============================================================================
// grf_rrb.v : request reorder buffer
// ============================================================================

module grf_rrb (
    clk,
    rst_n,
    regs_mode_active,
    regs_mode_pending,
    regs_en_rrb,
    regs_en_clkgate,
    sb_rrb_valid_d0,
    sb_rrb_line_d0,
    sb_rrb_way_d0,
    sb_rrb_ptr_d0,
    rrb_sb_grant_d0,
    sb_drn_idx_d0,
    sb_rrb_same_d0,
    sb_lq_same,
    sb_alloc_vec,
    sb_alloc_line,
    sb_boundary_valid,
    sb_bound_valid,
    sb_bound_ssn,
    lq_rrb_valid,
    lq_rrb_held,
    lq_rrb_line,
    lq_rrb_way,
    lq_rrb_ptr,
    rrb_lq_grant,
    sb_ssn_oldest,
    sb_ssn_any,
    sq_flush_valid,
    sq_flush_ssn,
    dp_snp_line_valid_m1,
    dp_snp_line_m1,
    dp_snp_unique_m1,
    rrb_snp_park_m1,
    rrb_snp_idx_m1,
    dp_park_valid_m1,
    dp_park_idx_m1,
    dp_park_snp_id_m1,
    dp_park_unique_m1,
    rrb_rel_valid,
    rrb_rel_idx,
    rrb_rel_line,
    rrb_rel_way,
    rrb_rel_snp_id,
    rrb_rel_unique,
    rrb_rel_age,
    rrb_rel_drn_hit,
    dp_rel_ready,
    dp_snp_res_valid_m3,
    dp_snp_res_rel_m3,
    coh_snp_res_ready,
    dp_vicq_valid_m1,
    coh_pin_q_set,
    rrb_pin_mask,
    rrb_pin_ptr,
    rrb_pin_idx,
    rrb_pin_slot_busy,
    coh_repl_park_valid,
    coh_repl_park_idx,
    coh_repl_park_mshr,
    coh_repl_park_ptr,
    mshr_repl_withdraw,
    mshr_repl_withdraw_idx,
    rrb_repl_rel_valid,
    rrb_repl_rel_mshr,
    rrb_empty,
    rrb_full,
    rrb_max_ptr,
    rrb_max_ptr_valid,
    rrb_group_full,
    rrb_rel_pending,
    rrb_ev_park,
    rrb_ev_full,
    rrb_clk_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_RRB_ENTRIES;
  localparam integer IDX_W = GRF_RRB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SET_W = GRF_SET_W;
  localparam integer WAYS = GRF_WAYS;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer AGE_W = 4;
  localparam integer WAIT_W = AGE_W + 1;
  localparam integer SNP_W = GRF_SNP_ID_W;
  localparam integer MSHR_W = GRF_MSHR_IDX_W;
  localparam integer GROUP_W = IDX_W + 1;
  localparam integer IDLE_W = 5;
  localparam integer SB_ENTRIES = GRF_SB_ENTRIES;
  localparam integer SB_IDX_W = GRF_SB_IDX_W;
  localparam [GROUP_W-1:0] GROUP_SIZE = GRF_RRB_GROUP[GROUP_W-1:0];
  localparam [IDLE_W-1:0] IDLE_LIMIT = GRF_IDLE_GATE_CYCLES[IDLE_W-1:0];

  input clk;
  input rst_n;
  input [1:0] regs_mode_active;
  input regs_mode_pending;
  input regs_en_rrb;
  input regs_en_clkgate;
  input sb_rrb_valid_d0;
  input [LINE_W-1:0] sb_rrb_line_d0;
  input [WAY_W-1:0] sb_rrb_way_d0;
  input [SSN_W-1:0] sb_rrb_ptr_d0;
  output rrb_sb_grant_d0;
  input [SB_IDX_W-1:0] sb_drn_idx_d0;
  input [SB_ENTRIES-1:0] sb_rrb_same_d0;
  input [SB_ENTRIES-1:0] sb_lq_same;
  input [SB_ENTRIES-1:0] sb_alloc_vec;
  input [LINE_W-1:0] sb_alloc_line;
  input sb_boundary_valid;
  input sb_bound_valid;
  input [SSN_W-1:0] sb_bound_ssn;
  input lq_rrb_valid;
  input lq_rrb_held;
  input [LINE_W-1:0] lq_rrb_line;
  input [WAY_W-1:0] lq_rrb_way;
  input [SSN_W-1:0] lq_rrb_ptr;
  output rrb_lq_grant;
  input [SSN_W-1:0] sb_ssn_oldest;
  input sb_ssn_any;
  input sq_flush_valid;
  input [SSN_W-1:0] sq_flush_ssn;
  input dp_snp_line_valid_m1;
  input [LINE_W-1:0] dp_snp_line_m1;
  input dp_snp_unique_m1;
  output rrb_snp_park_m1;
  output [IDX_W-1:0] rrb_snp_idx_m1;
  input dp_park_valid_m1;
  input [IDX_W-1:0] dp_park_idx_m1;
  input [SNP_W-1:0] dp_park_snp_id_m1;
  input dp_park_unique_m1;
  output rrb_rel_valid;
  output [IDX_W-1:0] rrb_rel_idx;
  output [LINE_W-1:0] rrb_rel_line;
  output [WAY_W-1:0] rrb_rel_way;
  output [SNP_W-1:0] rrb_rel_snp_id;
  output rrb_rel_unique;
  output [AGE_W-1:0] rrb_rel_age;
  output rrb_rel_drn_hit;
  input dp_rel_ready;
  input dp_snp_res_valid_m3;
  input dp_snp_res_rel_m3;
  input coh_snp_res_ready;
  input dp_vicq_valid_m1;
  input [SET_W-1:0] coh_pin_q_set;
  output [WAYS-1:0] rrb_pin_mask;
  output [WAYS*SSN_W-1:0] rrb_pin_ptr;
  output [WAYS*IDX_W-1:0] rrb_pin_idx;
  output [WAYS-1:0] rrb_pin_slot_busy;
  input coh_repl_park_valid;
  input [IDX_W-1:0] coh_repl_park_idx;
  input [MSHR_W-1:0] coh_repl_park_mshr;
  input [SSN_W-1:0] coh_repl_park_ptr;
  input mshr_repl_withdraw;
  input [MSHR_W-1:0] mshr_repl_withdraw_idx;
  output rrb_repl_rel_valid;
  output [MSHR_W-1:0] rrb_repl_rel_mshr;
  output rrb_empty;
  output rrb_full;
  output [SSN_W-1:0] rrb_max_ptr;
  output rrb_max_ptr_valid;
  output rrb_group_full;
  output rrb_rel_pending;
  output reg rrb_ev_park;
  output reg rrb_ev_full;
  output rrb_clk_gated;

  // --------------------------------------------------------------------------
  // Internal buses
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] entry_valid;
  wire [ENTRIES-1:0] entry_rel;
  wire [ENTRIES-1:0] entry_open;
  wire [ENTRIES-1:0] entry_store;
  wire [ENTRIES-1:0] entry_home;
  wire [ENTRIES-1:0] entry_repl;
  wire [ENTRIES*LINE_W-1:0] entry_line;
  wire [ENTRIES*WAY_W-1:0] entry_way;
  wire [ENTRIES*SSN_W-1:0] entry_ptr;
  wire [ENTRIES*WAIT_W-1:0] entry_age;
  wire [ENTRIES*SNP_W-1:0] entry_snp_id;
  wire [ENTRIES-1:0] entry_unique;
  wire [ENTRIES*MSHR_W-1:0] entry_mshr;
  wire [LINE_W-1:0] req_a_line;
  wire [WAY_W-1:0] req_a_way;
  wire [SSN_W-1:0] req_a_ptr;
  wire [LINE_W-1:0] req_b_line;
  wire [WAY_W-1:0] req_b_way;
  wire [SSN_W-1:0] req_b_ptr;
  wire [ENTRIES-1:0] alloc_a_vec;
  wire [ENTRIES-1:0] alloc_b_vec;
  wire [ENTRIES-1:0] fwd_a_vec;
  wire [ENTRIES-1:0] fwd_b_vec;
  wire [ENTRIES-1:0] store_vec;
  wire [ENTRIES-1:0] join_vec;
  wire [1:0] join_flags;
  wire [1:0] grant_ptr_valid;
  wire [2*SSN_W-1:0] grant_ptr;
  wire [ENTRIES-1:0] home_take_vec;
  wire [ENTRIES-1:0] repl_accept_vec;
  wire [ENTRIES-1:0] repl_clear_vec;
  wire clk_cam;

  // --------------------------------------------------------------------------
  // Clock gate for the entry payload
  // --------------------------------------------------------------------------

  // Every write of the payload comes with one of these inputs in its own
  // cycle, so the gate opens in time and adds no latency.
  wire cam_write = sb_rrb_valid_d0 || lq_rrb_valid || sq_flush_valid || dp_park_valid_m1 ||
                   coh_repl_park_valid;
  reg [IDLE_W-1:0] idle_q;
  wire gate_open = !regs_en_clkgate || cam_write || (idle_q != IDLE_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (cam_write) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (idle_q != IDLE_LIMIT) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  grf_clkgate u_clkgate (
      .clk        (clk),
      .enable     (gate_open),
      .test_enable(1'b0),
      .clk_gated  (clk_cam)
  );

  assign rrb_clk_gated = !gate_open;

  // --------------------------------------------------------------------------
  // SB-entry by RRB-entry line matches
  // --------------------------------------------------------------------------

  // Row s holds the RRB entries whose line is that of SB entry s. A row or
  // column of a free entry is stale and is masked by its valid bit.
  //
  // Both kinds of write land a cycle late, from registered copies, so that
  // neither the SB's coalescing compare nor the grant drives the matrix. A
  // row is written in the cycle after its SB entry is allocated, which is in
  // time because an SB entry drains two cycles after its allocation at the
  // earliest. A column is written in the cycle after its RRB entry is made,
  // from the SB's same-line vector of the requester, and is read from that
  // copy until then. A row write compares against every entry line, those
  // of the entries made a cycle before included, so it takes precedence.
  reg [SB_ENTRIES-1:0] row_write_q;
  reg [LINE_W-1:0] row_line_q;
  reg [ENTRIES-1:0] made_a_q;
  reg [ENTRIES-1:0] made_b_q;
  reg [SB_ENTRIES-1:0] same_a_q;
  reg [SB_ENTRIES-1:0] same_b_q;
  reg [SB_ENTRIES*ENTRIES-1:0] match_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_write_q <= {SB_ENTRIES{1'b0}};
      made_a_q    <= {ENTRIES{1'b0}};
      made_b_q    <= {ENTRIES{1'b0}};
    end else begin
      row_write_q <= sb_alloc_vec;
      made_a_q    <= alloc_a_vec;
      made_b_q    <= alloc_b_vec;
    end
  end

  always @(posedge clk) begin
    if (|sb_alloc_vec) begin
      row_line_q <= sb_alloc_line;
    end
    same_a_q <= sb_rrb_same_d0;
    same_b_q <= sb_lq_same;
  end

  wire [ENTRIES-1:0] row_match;
  wire [ENTRIES-1:0] made_q = made_a_q | made_b_q;

  genvar entry;
  genvar sb_entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_row_match
      assign row_match[entry] = entry_line[entry*LINE_W+:LINE_W] == row_line_q;
    end

    for (sb_entry = 0; sb_entry < SB_ENTRIES; sb_entry = sb_entry + 1) begin : g_match_row
      wire [ENTRIES-1:0] made_same = ({ENTRIES{same_a_q[sb_entry]}} & made_a_q) |
                                     ({ENTRIES{same_b_q[sb_entry]}} & made_b_q);

      always @(posedge clk) begin
        if (row_write_q[sb_entry]) begin
          match_q[sb_entry*ENTRIES+:ENTRIES] <= row_match;
        end else if (|made_q) begin
          match_q[sb_entry*ENTRIES+:ENTRIES] <= (match_q[sb_entry*ENTRIES+:ENTRIES] & ~made_q) |
                                                made_same;
        end
      end
    end
  endgenerate

  // Row of the offered drain, with the columns still to be written
  wire [ENTRIES-1:0] row_stored = match_q[sb_drn_idx_d0*ENTRIES+:ENTRIES];
  wire [ENTRIES-1:0] sb_row = (row_stored & ~made_q) |
                              ({ENTRIES{same_a_q[sb_drn_idx_d0]}} & made_a_q) |
                              ({ENTRIES{same_b_q[sb_drn_idx_d0]}} & made_b_q);

  // Rule P-6. The drain waits while any released snoop of its line is still
  // to be handed out, not only the one offered now, so that the hold comes
  // from flops and not from the age scan of the hand-out.
  assign rrb_rel_drn_hit = |(entry_valid & entry_rel & entry_home & sb_row);

  // --------------------------------------------------------------------------
  // Release groups
  // --------------------------------------------------------------------------

  // The open group is full once GRF_RRB_GROUP entries have joined it. A
  // boundary marked by the SB opens the next one. The group also reopens
  // when none of its entries is left and every release has been answered,
  // because nothing can then be released together with a new entry.
  reg [GROUP_W-1:0] group_count_q;

  wire group_full = group_count_q == GROUP_SIZE;
  wire group_reopen = group_full && !(|(entry_valid & entry_open)) && !rrb_rel_pending;
  wire [GROUP_W-1:0] group_base = (sb_boundary_valid || group_reopen) ?
                                  {GROUP_W{1'b0}} : group_count_q;
  wire [GROUP_W-1:0] group_joins = {{(GROUP_W - 1) {1'b0}}, join_flags[0]} +
                                   {{(GROUP_W - 1) {1'b0}}, join_flags[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= {GROUP_W{1'b0}};
    end else begin
      group_count_q <= group_base + group_joins;
    end
  end

  assign rrb_group_full = group_full;

  // --------------------------------------------------------------------------
  // Snoop match in m1
  // --------------------------------------------------------------------------

  // A d0 grant of the previous cycle is already in the entries. A request to
  // the line of the snoop now in m1 or m2 is refused, so nothing newer can
  // be missed.
  wire [ENTRIES-1:0] snoop_hit;
  wire [ENTRIES*SET_W-1:0] entry_set;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_snoop
      assign entry_set[entry*SET_W+:SET_W] = entry_line[entry*LINE_W+:SET_W];
      assign snoop_hit[entry] = entry_valid[entry] && !entry_rel[entry] &&
                                (entry_line[entry*LINE_W+:LINE_W] == dp_snp_line_m1) &&
                                (dp_snp_unique_m1 || entry_store[entry]);
    end
  endgenerate

  reg [IDX_W-1:0] snoop_idx;
  integer scan;

  always @(*) begin
    snoop_idx = {IDX_W{1'b0}};
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      snoop_idx = snoop_idx | ({IDX_W{snoop_hit[scan]}} & scan[IDX_W-1:0]);
    end
  end

  assign rrb_snp_park_m1 = dp_snp_line_valid_m1 && (|snoop_hit);
  assign rrb_snp_idx_m1 = snoop_idx;

  // --------------------------------------------------------------------------
  // Status and events
  // --------------------------------------------------------------------------

  assign rrb_empty = !(|entry_valid);
  assign rrb_full = &entry_valid;

  // Every refusal counts as RRB_FULL, and so does a boundary, since its drain
  // wanted an entry, and a load the LQ holds back while the group is full. A
  // load in a flush cycle is left out because the flush may remove it.
  wire sb_refused = sb_rrb_valid_d0 && !rrb_sb_grant_d0;
  wire lq_refused = (lq_rrb_valid && !rrb_lq_grant || lq_rrb_held) && !sq_flush_valid;
  wire entry_refused = sb_refused || lq_refused || sb_boundary_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrb_ev_park <= 1'b0;
      rrb_ev_full <= 1'b0;
    end else begin
      rrb_ev_park <= dp_park_valid_m1;
      rrb_ev_full <= entry_refused;
    end
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------

  grf_rrb_req u_req (
      .regs_mode_active   (regs_mode_active),
      .regs_mode_pending  (regs_mode_pending),
      .regs_en_rrb        (regs_en_rrb),
      .sb_rrb_valid_d0    (sb_rrb_valid_d0),
      .sb_rrb_line_d0     (sb_rrb_line_d0),
      .sb_rrb_way_d0      (sb_rrb_way_d0),
      .sb_rrb_ptr_d0      (sb_rrb_ptr_d0),
      .rrb_sb_grant_d0    (rrb_sb_grant_d0),
      .lq_rrb_valid       (lq_rrb_valid),
      .lq_rrb_line        (lq_rrb_line),
      .lq_rrb_way         (lq_rrb_way),
      .lq_rrb_ptr         (lq_rrb_ptr),
      .rrb_lq_grant       (rrb_lq_grant),
      .sb_hit             (sb_row),
      .dp_park_valid_m1   (dp_park_valid_m1),
      .dp_park_idx_m1     (dp_park_idx_m1),
      .coh_repl_park_valid(coh_repl_park_valid),
      .coh_repl_park_idx  (coh_repl_park_idx),
      .dp_vicq_valid_m1   (dp_vicq_valid_m1),
      .coh_pin_q_set      (coh_pin_q_set),
      .sq_flush_valid     (sq_flush_valid),
      .entry_valid        (entry_valid),
      .entry_rel          (entry_rel),
      .entry_open         (entry_open),
      .entry_home         (entry_home),
      .entry_repl         (entry_repl),
      .entry_line         (entry_line),
      .entry_ptr          (entry_ptr),
      .group_full         (group_full),
      .group_count        (group_count_q),
      .sb_bound_valid     (sb_bound_valid),
      .sb_bound_ssn       (sb_bound_ssn),
      .req_a_line         (req_a_line),
      .req_a_way          (req_a_way),
      .req_a_ptr          (req_a_ptr),
      .req_b_line         (req_b_line),
      .req_b_way          (req_b_way),
      .req_b_ptr          (req_b_ptr),
      .alloc_a_vec        (alloc_a_vec),
      .alloc_b_vec        (alloc_b_vec),
      .fwd_a_vec          (fwd_a_vec),
      .fwd_b_vec          (fwd_b_vec),
      .store_vec          (store_vec),
      .join_vec           (join_vec),
      .join_flags         (join_flags),
      .grant_ptr_valid    (grant_ptr_valid),
      .grant_ptr          (grant_ptr)
  );

  grf_rrb_state u_state (
      .clk               (clk),
      .clk_cam           (clk_cam),
      .rst_n             (rst_n),
      .sb_ssn_oldest     (sb_ssn_oldest),
      .sb_ssn_any        (sb_ssn_any),
      .sq_flush_valid    (sq_flush_valid),
      .sq_flush_ssn      (sq_flush_ssn),
      .sb_boundary_valid (sb_boundary_valid),
      .req_a_line        (req_a_line),
      .req_a_way         (req_a_way),
      .req_a_ptr         (req_a_ptr),
      .req_b_line        (req_b_line),
      .req_b_way         (req_b_way),
      .req_b_ptr         (req_b_ptr),
      .alloc_a_vec       (alloc_a_vec),
      .alloc_b_vec       (alloc_b_vec),
      .fwd_a_vec         (fwd_a_vec),
      .fwd_b_vec         (fwd_b_vec),
      .store_vec         (store_vec),
      .join_vec          (join_vec),
      .dp_park_valid_m1  (dp_park_valid_m1),
      .dp_park_idx_m1    (dp_park_idx_m1),
      .dp_park_snp_id_m1 (dp_park_snp_id_m1),
      .dp_park_unique_m1 (dp_park_unique_m1),
      .coh_repl_park_mshr(coh_repl_park_mshr),
      .repl_accept_vec   (repl_accept_vec),
      .home_take_vec     (home_take_vec),
      .repl_clear_vec    (repl_clear_vec),
      .entry_valid       (entry_valid),
      .entry_rel         (entry_rel),
      .entry_open        (entry_open),
      .entry_store       (entry_store),
      .entry_home        (entry_home),
      .entry_repl        (entry_repl),
      .entry_line        (entry_line),
      .entry_way         (entry_way),
      .entry_ptr         (entry_ptr),
      .entry_age         (entry_age),
      .entry_snp_id      (entry_snp_id),
      .entry_unique      (entry_unique),
      .entry_mshr        (entry_mshr)
  );

  grf_rrb_rel u_rel (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .entry_valid           (entry_valid),
      .entry_rel             (entry_rel),
      .entry_home            (entry_home),
      .entry_repl            (entry_repl),
      .entry_line            (entry_line),
      .entry_way             (entry_way),
      .entry_ptr             (entry_ptr),
      .entry_age             (entry_age),
      .entry_snp_id          (entry_snp_id),
      .entry_unique          (entry_unique),
      .entry_mshr            (entry_mshr),
      .rrb_rel_valid         (rrb_rel_valid),
      .rrb_rel_idx           (rrb_rel_idx),
      .rrb_rel_line          (rrb_rel_line),
      .rrb_rel_way           (rrb_rel_way),
      .rrb_rel_snp_id        (rrb_rel_snp_id),
      .rrb_rel_unique        (rrb_rel_unique),
      .rrb_rel_age           (rrb_rel_age),
      .dp_rel_ready          (dp_rel_ready),
      .dp_snp_res_valid_m3   (dp_snp_res_valid_m3),
      .dp_snp_res_rel_m3     (dp_snp_res_rel_m3),
      .coh_snp_res_ready     (coh_snp_res_ready),
      .coh_repl_park_valid   (coh_repl_park_valid),
      .coh_repl_park_idx     (coh_repl_park_idx),
      .coh_repl_park_mshr    (coh_repl_park_mshr),
      .coh_repl_park_ptr     (coh_repl_park_ptr),
      .mshr_repl_withdraw    (mshr_repl_withdraw),
      .mshr_repl_withdraw_idx(mshr_repl_withdraw_idx),
      .rrb_repl_rel_valid    (rrb_repl_rel_valid),
      .rrb_repl_rel_mshr     (rrb_repl_rel_mshr),
      .home_take_vec         (home_take_vec),
      .repl_accept_vec       (repl_accept_vec),
      .repl_clear_vec        (repl_clear_vec),
      .rel_pending           (rrb_rel_pending)
  );

  grf_rrb_pin u_pin (
      .clk                (clk),
      .rst_n              (rst_n),
      .coh_pin_q_set      (coh_pin_q_set),
      .rrb_pin_mask       (rrb_pin_mask),
      .rrb_pin_ptr        (rrb_pin_ptr),
      .rrb_pin_idx        (rrb_pin_idx),
      .rrb_pin_slot_busy  (rrb_pin_slot_busy),
      .coh_repl_park_valid(coh_repl_park_valid),
      .coh_repl_park_idx  (coh_repl_park_idx),
      .entry_valid        (entry_valid),
      .entry_rel          (entry_rel),
      .entry_repl         (entry_repl),
      .entry_set          (entry_set),
      .entry_way          (entry_way),
      .entry_ptr          (entry_ptr),
      .grant_ptr_valid    (grant_ptr_valid),
      .grant_ptr          (grant_ptr),
      .rrb_max_ptr        (rrb_max_ptr),
      .rrb_max_ptr_valid  (rrb_max_ptr_valid)
  );

endmodule
