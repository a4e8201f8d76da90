// ============================================================================
// grf_rrb_formal.sv : proof harness for the request reorder buffer
// ============================================================================

module grf_rrb_formal (
    input clk,
    input rst_n,
    input [1:0] regs_mode_active,
    input regs_mode_pending,
    input regs_en_rrb,
    input regs_en_clkgate,
    input sb_rrb_valid_d0,
    input [4:0] sb_rrb_line_d0,
    input [7:0] sb_rrb_way_d0,
    input [7:0] sb_rrb_ptr_d0,
    input sb_boundary_valid,
    input sb_boundary_written,
    input [7:0] sb_drn_idx_d0,
    input [7:0] sb_alloc_idx,
    input sb_alloc_valid,
    input [4:0] sb_alloc_line,
    input lq_rrb_valid,
    input [4:0] lq_rrb_line,
    input [7:0] lq_rrb_way,
    input [7:0] lq_rrb_ptr,
    input [7:0] sb_ssn_oldest,
    input sb_ssn_any,
    input sq_flush_valid,
    input [7:0] sq_flush_ssn,
    input dp_snp_line_valid_m1,
    input [4:0] dp_snp_line_m1,
    input dp_snp_unique_m1,
    input dp_park_valid_m1,
    input [7:0] dp_park_idx_m1,
    input [7:0] dp_park_snp_id_m1,
    input dp_park_unique_m1,
    input dp_rel_ready,
    input dp_snp_res_valid_m3,
    input dp_snp_res_rel_m3,
    input coh_snp_res_ready,
    input dp_vicq_valid_m1,
    input [7:0] coh_pin_q_set,
    input coh_repl_park_valid,
    input [7:0] coh_repl_park_idx,
    input [7:0] coh_repl_park_mshr,
    input [7:0] coh_repl_park_ptr,
    input mshr_repl_withdraw,
    input [7:0] mshr_repl_withdraw_idx
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_formal_ssn.vh"

  localparam integer ENTRIES = GRF_RRB_ENTRIES;
  localparam integer IDX_W = GRF_RRB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer SNP_W = GRF_SNP_ID_W;
  localparam integer COUNT_W = 4;
  localparam integer SB_ENTRIES = GRF_SB_ENTRIES;
  localparam integer SB_IDX_W = GRF_SB_IDX_W;
  localparam integer DRAWN_W = 5;

  // Cycles a parked request may stay once its pointer is satisfied, with
  // dp_rel_ready high at least every other cycle: one to release, then two
  // for each entry handed out ahead of it and for itself.
  localparam [COUNT_W-1:0] HOME_BOUND = 2 * ENTRIES + 1;

  // A replacement is held back only by a parking sent straight back, which
  // the harness allows at most every other cycle.
  localparam [COUNT_W-1:0] REPL_BOUND = 2 * ENTRIES + 2;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  wire rrb_sb_grant_d0;
  wire rrb_lq_grant;
  wire rrb_snp_park_m1;
  wire [IDX_W-1:0] rrb_snp_idx_m1;
  wire rrb_rel_valid;
  wire [IDX_W-1:0] rrb_rel_idx;
  wire [LINE_W-1:0] rrb_rel_line;
  wire [GRF_WAY_W-1:0] rrb_rel_way;
  wire [SNP_W-1:0] rrb_rel_snp_id;
  wire rrb_rel_unique;
  wire [3:0] rrb_rel_age;
  wire [GRF_WAYS-1:0] rrb_pin_mask;
  wire [GRF_WAYS*SSN_W-1:0] rrb_pin_ptr;
  wire [GRF_WAYS*IDX_W-1:0] rrb_pin_idx;
  wire [GRF_WAYS-1:0] rrb_pin_slot_busy;
  wire rrb_repl_rel_valid;
  wire [GRF_MSHR_IDX_W-1:0] rrb_repl_rel_mshr;
  wire rrb_empty;
  wire rrb_full;
  wire [SSN_W-1:0] rrb_max_ptr;
  wire rrb_max_ptr_valid;
  wire rrb_group_full;
  wire rrb_rel_pending;
  wire rrb_ev_park;
  wire rrb_ev_full;
  wire rrb_clk_gated;
  wire rrb_rel_drn_hit;
  wire sb_bound_valid;
  wire [SSN_W-1:0] sb_bound_ssn;

  // --------------------------------------------------------------------------
  // SB stand-in
  // --------------------------------------------------------------------------

  // Lines are drawn from 32, sixteen in each set. The RRB only compares lines
  // and reads their set bits, and at most nine lines are held at once by the
  // RRB, the SB stand-in, an allocation and the requests, so every pattern of
  // equal and differing lines is still reached. Narrow lines keep the
  // stand-in small enough for the prove task.
  wire [LINE_W-1:0] drain_line = {{(LINE_W - DRAWN_W) {1'b0}}, sb_rrb_line_d0[DRAWN_W-1:0]};
  wire [LINE_W-1:0] alloc_line = {{(LINE_W - DRAWN_W) {1'b0}}, sb_alloc_line[DRAWN_W-1:0]};
  wire [LINE_W-1:0] load_line = {{(LINE_W - DRAWN_W) {1'b0}}, lq_rrb_line[DRAWN_W-1:0]};
  wire [LINE_W-1:0] snoop_line = {{(LINE_W - DRAWN_W) {1'b0}}, dp_snp_line_m1[DRAWN_W-1:0]};

  // The SB's entries hold the lines written at allocation. The same-line
  // vectors are computed from them as the SB does.
  reg [DRAWN_W-1:0] sb_line[0:SB_ENTRIES-1];
  reg [SB_ENTRIES-1:0] sb_known = {SB_ENTRIES{1'b0}};
  reg [SB_ENTRIES-1:0] sb_recent = {SB_ENTRIES{1'b0}};

  wire [SB_IDX_W-1:0] drain_idx = sb_drn_idx_d0[SB_IDX_W-1:0];
  wire [SB_ENTRIES-1:0] sb_alloc_vec = sb_alloc_valid ?
      ({{(SB_ENTRIES - 1) {1'b0}}, 1'b1} << sb_alloc_idx[SB_IDX_W-1:0]) : {SB_ENTRIES{1'b0}};
  wire [SB_ENTRIES-1:0] sb_rrb_same_d0;
  wire [SB_ENTRIES-1:0] sb_lq_same;

  genvar sb_entry;
  generate
    for (sb_entry = 0; sb_entry < SB_ENTRIES; sb_entry = sb_entry + 1) begin : g_sb
      assign sb_rrb_same_d0[sb_entry] = sb_line[sb_entry] == sb_line[drain_idx];
      assign sb_lq_same[sb_entry] = sb_line[sb_entry] == load_line[DRAWN_W-1:0];

      always @(posedge clk) begin
        sb_recent[sb_entry] <= sb_alloc_vec[sb_entry];
        if (sb_alloc_vec[sb_entry]) sb_line[sb_entry] <= alloc_line[DRAWN_W-1:0];
        if (!rst_n) begin
          sb_known[sb_entry] <= 1'b0;
        end else if (sb_alloc_vec[sb_entry]) begin
          sb_known[sb_entry] <= 1'b1;
        end
      end
    end
  endgenerate

  grf_rrb dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_mode_active      (regs_mode_active),
      .regs_mode_pending     (regs_mode_pending),
      .regs_en_rrb           (regs_en_rrb),
      .regs_en_clkgate       (regs_en_clkgate),
      .sb_rrb_valid_d0       (sb_rrb_valid_d0),
      .sb_rrb_line_d0        (drain_line),
      .sb_rrb_way_d0         (sb_rrb_way_d0[GRF_WAY_W-1:0]),
      .sb_rrb_ptr_d0         (sb_rrb_ptr_d0[SSN_W-1:0]),
      .rrb_sb_grant_d0       (rrb_sb_grant_d0),
      .sb_drn_idx_d0         (drain_idx),
      .sb_rrb_same_d0        (sb_rrb_same_d0),
      .sb_lq_same            (sb_lq_same),
      .sb_alloc_vec          (sb_alloc_vec),
      .sb_alloc_line         (alloc_line),
      .sb_boundary_valid     (sb_boundary_valid),
      .sb_bound_valid        (sb_bound_valid),
      .sb_bound_ssn          (sb_bound_ssn),
      .lq_rrb_valid          (lq_rrb_valid),
      .lq_rrb_held           (1'b0),
      .lq_rrb_line           (load_line),
      .lq_rrb_way            (lq_rrb_way[GRF_WAY_W-1:0]),
      .lq_rrb_ptr            (lq_rrb_ptr[SSN_W-1:0]),
      .rrb_lq_grant          (rrb_lq_grant),
      .sb_ssn_oldest         (sb_ssn_oldest[SSN_W-1:0]),
      .sb_ssn_any            (sb_ssn_any),
      .sq_flush_valid        (sq_flush_valid),
      .sq_flush_ssn          (sq_flush_ssn[SSN_W-1:0]),
      .dp_snp_line_valid_m1  (dp_snp_line_valid_m1),
      .dp_snp_line_m1        (snoop_line),
      .dp_snp_unique_m1      (dp_snp_unique_m1),
      .rrb_snp_park_m1       (rrb_snp_park_m1),
      .rrb_snp_idx_m1        (rrb_snp_idx_m1),
      .dp_park_valid_m1      (dp_park_valid_m1),
      .dp_park_idx_m1        (dp_park_idx_m1[IDX_W-1:0]),
      .dp_park_snp_id_m1     (dp_park_snp_id_m1[SNP_W-1:0]),
      .dp_park_unique_m1     (dp_park_unique_m1),
      .rrb_rel_valid         (rrb_rel_valid),
      .rrb_rel_idx           (rrb_rel_idx),
      .rrb_rel_line          (rrb_rel_line),
      .rrb_rel_way           (rrb_rel_way),
      .rrb_rel_snp_id        (rrb_rel_snp_id),
      .rrb_rel_unique        (rrb_rel_unique),
      .rrb_rel_age           (rrb_rel_age),
      .rrb_rel_drn_hit       (rrb_rel_drn_hit),
      .dp_rel_ready          (dp_rel_ready),
      .dp_snp_res_valid_m3   (dp_snp_res_valid_m3),
      .dp_snp_res_rel_m3     (dp_snp_res_rel_m3),
      .coh_snp_res_ready     (coh_snp_res_ready),
      .dp_vicq_valid_m1      (dp_vicq_valid_m1),
      .coh_pin_q_set         (coh_pin_q_set[GRF_SET_W-1:0]),
      .rrb_pin_mask          (rrb_pin_mask),
      .rrb_pin_ptr           (rrb_pin_ptr),
      .rrb_pin_idx           (rrb_pin_idx),
      .rrb_pin_slot_busy     (rrb_pin_slot_busy),
      .coh_repl_park_valid   (coh_repl_park_valid),
      .coh_repl_park_idx     (coh_repl_park_idx[IDX_W-1:0]),
      .coh_repl_park_mshr    (coh_repl_park_mshr[GRF_MSHR_IDX_W-1:0]),
      .coh_repl_park_ptr     (coh_repl_park_ptr[SSN_W-1:0]),
      .mshr_repl_withdraw    (mshr_repl_withdraw),
      .mshr_repl_withdraw_idx(mshr_repl_withdraw_idx[GRF_MSHR_IDX_W-1:0]),
      .rrb_repl_rel_valid    (rrb_repl_rel_valid),
      .rrb_repl_rel_mshr     (rrb_repl_rel_mshr),
      .rrb_empty             (rrb_empty),
      .rrb_full              (rrb_full),
      .rrb_max_ptr           (rrb_max_ptr),
      .rrb_max_ptr_valid     (rrb_max_ptr_valid),
      .rrb_group_full        (rrb_group_full),
      .rrb_rel_pending       (rrb_rel_pending),
      .rrb_ev_park           (rrb_ev_park),
      .rrb_ev_full           (rrb_ev_full),
      .rrb_clk_gated         (rrb_clk_gated)
  );

  // --------------------------------------------------------------------------
  // Harness state
  // --------------------------------------------------------------------------

  reg ready_last = 1'b1;
  reg repl_park_last = 1'b0;
  reg answer_stalled = 1'b0;
  reg [ENTRIES-1:0] parked_shadow = {ENTRIES{1'b0}};
  reg [SNP_W-1:0] parked_id[0:ENTRIES-1];
  reg [DRAWN_W-1:0] parked_line[0:ENTRIES-1];
  reg [COUNT_W-1:0] home_wait[0:ENTRIES-1];
  reg [COUNT_W-1:0] repl_wait[0:ENTRIES-1];
  reg [ENTRIES-1:0] satisfied_last = {ENTRIES{1'b0}};
  reg [COUNT_W-1:0] answers_due = {COUNT_W{1'b0}};

  wire [ENTRIES-1:0] entry_valid = dut.entry_valid;
  wire [ENTRIES-1:0] entry_rel = dut.entry_rel;
  wire [ENTRIES-1:0] entry_home = dut.entry_home;
  wire [ENTRIES-1:0] entry_repl = dut.entry_repl;
  wire [ENTRIES-1:0] entry_open = dut.entry_open;
  wire [ENTRIES*SSN_W-1:0] entry_ptr = dut.entry_ptr;
  wire [ENTRIES-1:0] moved = dut.fwd_a_vec | dut.fwd_b_vec;
  wire [ENTRIES-1:0] drain_row = dut.sb_row;
  wire [ENTRIES-1:0] drain_line_hit;
  wire [SB_ENTRIES*ENTRIES-1:0] match = dut.match_q;
  wire [SB_ENTRIES-1:0] same_a = dut.same_a_q;
  wire [SB_ENTRIES-1:0] same_b = dut.same_b_q;
  wire [ENTRIES-1:0] made_a = dut.made_a_q;
  wire [ENTRIES-1:0] made_b = dut.made_b_q;
  wire [SB_ENTRIES*ENTRIES-1:0] line_equal;
  wire handed = rrb_rel_valid && dp_rel_ready;
  wire answer_offered = dp_snp_res_valid_m3 && dp_snp_res_rel_m3;
  wire answer_taken = answer_offered && coh_snp_res_ready;

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  // Reset may return at any time, and no snoop id is followed. The SB's
  // boundary report is modelled from the marks and free write events.
  wire started;
  wire [ENTRIES-1:0] satisfied;

  grf_formal_env #(
      .RESET_ONCE(0),
      .ID_BITS   (1),
      .ENTRIES   (ENTRIES)
  ) env (
      .clk              (clk),
      .rst_n            (rst_n),
      .started          (started),
      .home_snp_valid   (1'b0),
      .home_snp_id      (1'b0),
      .rsp_close_valid  (1'b0),
      .rsp_close_id     (1'b0),
      .dat_close_valid  (1'b0),
      .dat_close_id     (1'b0),
      .id_out           (),
      .id_closing       (),
      .entry_ptr        (entry_ptr),
      .sb_ssn_oldest    (sb_ssn_oldest[SSN_W-1:0]),
      .sb_ssn_any       (sb_ssn_any),
      .rrb_group_full   (rrb_group_full),
      .rrb_max_ptr      (rrb_max_ptr),
      .rrb_max_ptr_valid(rrb_max_ptr_valid),
      .sq_flush_valid   (sq_flush_valid),
      .sq_flush_ssn     (sq_flush_ssn[SSN_W-1:0]),
      .sb_boundary_valid(sb_boundary_valid),
      .boundary_ssn     (sb_rrb_ptr_d0[SSN_W-1:0] + 1'b1),
      .boundary_written (sb_boundary_written),
      .satisfied        (satisfied),
      .bound_valid      (sb_bound_valid),
      .bound_ssn        (sb_bound_ssn),
      .bound_oldest_ssn ()
  );

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_line
      assign drain_line_hit[entry] = dut.entry_line[entry*LINE_W+:LINE_W] == drain_line;

      for (sb_entry = 0; sb_entry < SB_ENTRIES; sb_entry = sb_entry + 1) begin : g_equal
        assign line_equal[sb_entry*ENTRIES+entry] = dut.entry_line[entry*LINE_W+:LINE_W] ==
            {{(LINE_W - DRAWN_W) {1'b0}}, sb_line[sb_entry]};
      end
    end
  endgenerate

  integer index;
  integer row;

  always @(*) begin
    // The maintenance pipe parks what the RRB matched and takes a released
    // snoop at least every other cycle
    if (dp_park_valid_m1) assume (rrb_snp_park_m1 && dp_park_idx_m1[IDX_W-1:0] == rrb_snp_idx_m1);
    if (!ready_last) assume (dp_rel_ready);

    // The home sends one snoop per line until it is answered
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (parked_shadow[index] && dp_snp_line_valid_m1)
        assume (snoop_line[DRAWN_W-1:0] != parked_line[index]);
    end

    // Only handed-out snoops come back as released answers
    if (answer_offered) assume (answers_due != {COUNT_W{1'b0}});

    // A released answer that grf_coh stalls stays in m3 until it is taken
    if (answer_stalled) assume (answer_offered);

    // The SB and the LQ hold back the line of a snoop in m1. A drain is of an
    // SB entry allocated two cycles before or earlier, and carries its line.
    if (sb_rrb_valid_d0) begin
      assume (!(dp_snp_line_valid_m1 && snoop_line == drain_line));
      assume (sb_known[drain_idx] && !sb_recent[drain_idx]);
      assume (sb_line[drain_idx] == drain_line[DRAWN_W-1:0]);
    end
    if (lq_rrb_valid) assume (!(dp_snp_line_valid_m1 && snoop_line == load_line));

    // Victim parkings come at most every other cycle
    if (repl_park_last) assume (!coh_repl_park_valid);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  wire payload_write = (|(dut.alloc_a_vec | dut.alloc_b_vec | moved | dut.store_vec |
                          dut.repl_accept_vec)) || sq_flush_valid || dp_park_valid_m1;

  always @(posedge clk) begin
    ready_last     <= !rst_n || dp_rel_ready;
    repl_park_last <= rst_n && coh_repl_park_valid;
    answer_stalled <= rst_n && answer_offered && !coh_snp_res_ready;
    satisfied_last <= entry_valid & ~entry_rel & satisfied & ~moved & (entry_home | entry_repl);

    if (!rst_n) begin
      parked_shadow <= {ENTRIES{1'b0}};
      answers_due   <= {COUNT_W{1'b0}};
      for (index = 0; index < ENTRIES; index = index + 1) begin
        home_wait[index] <= {COUNT_W{1'b0}};
        repl_wait[index] <= {COUNT_W{1'b0}};
      end
    end else begin
      // Each parked snoop is handed out once, with its id
      if (dp_park_valid_m1) begin
        assert (!parked_shadow[dp_park_idx_m1[IDX_W-1:0]]);
      end
      if (handed) begin
        assert (parked_shadow[rrb_rel_idx]);
        assert (rrb_rel_snp_id == parked_id[rrb_rel_idx]);
        assert (rrb_rel_line == {{(LINE_W - DRAWN_W) {1'b0}}, parked_line[rrb_rel_idx]});
      end
      for (index = 0; index < ENTRIES; index = index + 1) begin
        if (handed && rrb_rel_idx == index) begin
          parked_shadow[index] <= 1'b0;
        end
        if (dp_park_valid_m1 && dp_park_idx_m1[IDX_W-1:0] == index) begin
          parked_shadow[index] <= 1'b1;
          parked_id[index]     <= dp_park_snp_id_m1[SNP_W-1:0];
          parked_line[index]   <= snoop_line[DRAWN_W-1:0];
        end
        assert (parked_shadow[index] == (entry_valid[index] && entry_home[index]));

        // Parked requests leave within the bound once the pointer is satisfied
        if (entry_home[index] && (entry_rel[index] || satisfied[index])) begin
          home_wait[index] <= home_wait[index] + 1'b1;
        end else begin
          home_wait[index] <= {COUNT_W{1'b0}};
        end
        if (entry_repl[index] && (entry_rel[index] || satisfied[index])) begin
          repl_wait[index] <= repl_wait[index] + 1'b1;
        end else begin
          repl_wait[index] <= {COUNT_W{1'b0}};
        end
        assert (home_wait[index] <= HOME_BOUND);
        assert (repl_wait[index] <= REPL_BOUND);

        // Released the cycle after its last older store completed
        if (started && satisfied_last[index]) assert (entry_rel[index]);
      end

      // Nothing older than the youngest open boundary makes or joins an
      // entry, so every pointer of the open group is at or after it
      if (sb_bound_valid && sb_rrb_valid_d0 && rrb_sb_grant_d0)
        assert (!ssn_before(sb_rrb_ptr_d0[SSN_W-1:0], sb_bound_ssn));
      if (sb_bound_valid && lq_rrb_valid && rrb_lq_grant)
        assert (!ssn_before(lq_rrb_ptr[SSN_W-1:0], sb_bound_ssn));
      for (index = 0; index < ENTRIES; index = index + 1) begin
        if (sb_bound_valid && entry_valid[index] && entry_open[index])
          assert (!ssn_before(entry_ptr[index*SSN_W+:SSN_W], sb_bound_ssn));
      end

      // The drain's row of the line-match matrix names the live entries of
      // its line, so grants and rule P-6 see what a line compare would
      if (sb_rrb_valid_d0) begin
        assert ((drain_row & entry_valid) == (drain_line_hit & entry_valid));
        assert (rrb_rel_drn_hit == |(entry_valid & entry_rel & entry_home & drain_line_hit));
      end

      // Every written row agrees with the lines, in the matrix or, for an
      // entry made in the last cycle, in the requester's same-line vector
      for (row = 0; row < SB_ENTRIES; row = row + 1) begin
        for (index = 0; index < ENTRIES; index = index + 1) begin
          if (sb_known[row] && !sb_recent[row] && entry_valid[index]) begin
            if (made_a[index]) begin
              assert (same_a[row] == line_equal[row*ENTRIES+index]);
            end else if (made_b[index]) begin
              assert (same_b[row] == line_equal[row*ENTRIES+index]);
            end else begin
              assert (match[row*ENTRIES+index] == line_equal[row*ENTRIES+index]);
            end
          end
        end
      end

      // A released snoop is always offered
      if (|(entry_valid & entry_rel & entry_home)) assert (rrb_rel_valid);

      // The gated payload is written only with its clock running
      if (payload_write) assert (dut.gate_open);

      answers_due <= answers_due + handed - answer_taken;

      // Reachable cases, so that the proof is not empty
      cover (handed && rrb_rel_age == 4'd3);
      cover (home_wait[0] == HOME_BOUND || home_wait[1] == HOME_BOUND);
      cover (rrb_repl_rel_valid && !coh_repl_park_valid);
      cover (&entry_valid && !sb_rrb_valid_d0);
      cover (sb_boundary_valid && !rrb_empty);
      cover (&(entry_valid & entry_home) && sb_ssn_any);
      cover (answer_stalled && rrb_rel_pending);
      cover (sb_rrb_valid_d0 && rrb_rel_drn_hit);
      cover (sb_rrb_valid_d0 && rrb_sb_grant_d0 && |(drain_row & entry_valid));
      cover (sb_bound_valid && |(entry_valid & entry_open & entry_home) &&
             |(entry_valid & ~entry_open & entry_home));
    end
  end

endmodule
