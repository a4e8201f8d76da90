// ============================================================================
// grf_sb_formal.sv : proof harness for the committed-store buffer
// ============================================================================

module grf_sb_formal (
    clk,
    rst_n,
    regs_mode_active,
    regs_mode_pending,
    regs_en_rrb,
    regs_en_clkgate,
    sq_cmt_valid,
    sq_cmt_fence,
    sq_cmt_dw_addr,
    sq_cmt_mask,
    sq_cmt_data,
    sq_cmt_ssn,
    sq_cmt_hint_valid,
    sq_cmt_way,
    sq_cmt_owned,
    sq_oldest_ssn,
    sq_oldest_any,
    atom_line_q,
    dp_drn_ready_d0,
    rrb_sb_grant_d0,
    rrb_group_full,
    rrb_rel_pending,
    coh_resv_ok,
    rrb_max_ptr,
    rrb_max_ptr_valid,
    dp_drn_done_ok_d2,
    dp_drn_done_lost_d2,
    dp_snp_line_valid_m1,
    dp_snp_line_m1,
    dp_snp_line_valid_m2,
    dp_snp_line_m2,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_way,
    dp_fill_state,
    dp_lost_valid,
    dp_lost_line,
    dp_prb_ready,
    dp_prb_res_valid,
    dp_prb_res_idx,
    dp_prb_res_owned,
    dp_prb_res_way,
    dp_prb_res_mshr,
    dp_prb_res_retry,
    mshr_err_valid,
    mshr_err_line,
    lq_rrbq_valid,
    lq_rrbq_line,
    track_pick,
    watch_line_in,
    watch_owned,
    watch_way,
    victim_m1
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_formal_ssn.vh"

  localparam integer ENTRIES = GRF_SB_ENTRIES;
  localparam integer IDX_W = GRF_SB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer PIPES = GRF_LD_PORTS;

  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_PENDING = 2'd1;
  localparam [1:0] TRACK_DONE = 2'd2;
  localparam [1:0] TRACK_RETIRED = 2'd3;

  input clk;
  input rst_n;
  input [1:0] regs_mode_active;
  input regs_mode_pending;
  input regs_en_rrb;
  input regs_en_clkgate;
  input sq_cmt_valid;
  input sq_cmt_fence;
  input [GRF_DW_ADDR_W-1:0] sq_cmt_dw_addr;
  input [GRF_DW_BYTES-1:0] sq_cmt_mask;
  input [GRF_DATA_W-1:0] sq_cmt_data;
  input [SSN_W-1:0] sq_cmt_ssn;
  input sq_cmt_hint_valid;
  input [WAY_W-1:0] sq_cmt_way;
  input sq_cmt_owned;
  input [SSN_W-1:0] sq_oldest_ssn;
  input sq_oldest_any;
  input [LINE_W-1:0] atom_line_q;
  input dp_drn_ready_d0;
  input rrb_sb_grant_d0;
  input rrb_group_full;
  input rrb_rel_pending;
  input coh_resv_ok;
  input [SSN_W-1:0] rrb_max_ptr;
  input rrb_max_ptr_valid;
  input dp_drn_done_ok_d2;
  input dp_drn_done_lost_d2;
  input dp_snp_line_valid_m1;
  input [LINE_W-1:0] dp_snp_line_m1;
  input dp_snp_line_valid_m2;
  input [LINE_W-1:0] dp_snp_line_m2;
  input dp_fill_valid;
  input [LINE_W-1:0] dp_fill_line;
  input [WAY_W-1:0] dp_fill_way;
  input [1:0] dp_fill_state;
  input dp_lost_valid;
  input [LINE_W-1:0] dp_lost_line;
  input dp_prb_ready;
  input dp_prb_res_valid;
  input [IDX_W-1:0] dp_prb_res_idx;
  input dp_prb_res_owned;
  input [WAY_W-1:0] dp_prb_res_way;
  input dp_prb_res_mshr;
  input dp_prb_res_retry;
  input mshr_err_valid;
  input [LINE_W-1:0] mshr_err_line;
  input lq_rrbq_valid;
  input [LINE_W-1:0] lq_rrbq_line;
  input track_pick;
  input [LINE_W-1:0] watch_line_in;
  input watch_owned;
  input [WAY_W-1:0] watch_way;
  input victim_m1;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  wire sb_cmt_ready;
  wire [SSN_W-1:0] sb_ssn_oldest;
  wire sb_ssn_any;
  wire sb_empty;
  wire sb_line_busy;
  wire sb_drn_valid_d0;
  wire [IDX_W-1:0] sb_drn_idx_d0;
  wire [LINE_W-1:0] sb_drn_line_d0;
  wire [WAY_W-1:0] sb_drn_way_d0;
  wire [GRF_LINE_W-1:0] sb_drn_data_d0;
  wire [GRF_LINE_BYTES-1:0] sb_drn_mask_d0;
  wire sb_drn_ooo_d0;
  wire sb_drn_chain_d0;
  wire sb_rrb_valid_d0;
  wire [LINE_W-1:0] sb_rrb_line_d0;
  wire [WAY_W-1:0] sb_rrb_way_d0;
  wire [SSN_W-1:0] sb_rrb_ptr_d0;
  wire sb_boundary_valid;
  wire sb_bound_valid;
  wire [SSN_W-1:0] sb_bound_ssn;
  wire [ENTRIES-1:0] sb_rrb_same_d0;
  wire [ENTRIES-1:0] sb_lq_same;
  wire [ENTRIES-1:0] sb_alloc_vec;
  wire [LINE_W-1:0] sb_alloc_line;
  wire dp_drn_done_valid_d2;
  wire [IDX_W-1:0] dp_drn_done_idx_d2;
  wire sb_prb_valid;
  wire [IDX_W-1:0] sb_prb_idx;
  wire [LINE_W-1:0] sb_prb_line;
  wire sb_prb_oldest;
  wire [SSN_W-1:0] sb_prb_ssn;
  wire sb_err_drop_valid;
  wire [LINE_W-1:0] sb_err_drop_line;
  wire [PIPES*GRF_DW_BYTES-1:0] sb_fwd_mask_s2;
  wire [PIPES*GRF_DATA_W-1:0] sb_fwd_data_s2;
  wire sb_rrbq_ok;
  wire sb_ev_drain;
  wire sb_clk_gated;

  grf_sb dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_mode_active    (regs_mode_active),
      .regs_mode_pending   (regs_mode_pending),
      .regs_en_rrb         (regs_en_rrb),
      .regs_en_clkgate     (regs_en_clkgate),
      .sq_cmt_valid        (sq_cmt_valid),
      .sq_cmt_fence        (sq_cmt_fence),
      .sq_cmt_dw_addr      (sq_cmt_dw_addr),
      .sq_cmt_mask         (sq_cmt_mask),
      .sq_cmt_data         (sq_cmt_data),
      .sq_cmt_ssn          (sq_cmt_ssn),
      .sq_cmt_hint_valid   (sq_cmt_hint_valid),
      .sq_cmt_way          (sq_cmt_way),
      .sq_cmt_owned        (sq_cmt_owned),
      .sb_cmt_ready        (sb_cmt_ready),
      .sq_oldest_ssn       (sq_oldest_ssn),
      .sq_oldest_any       (sq_oldest_any),
      .sb_ssn_oldest       (sb_ssn_oldest),
      .sb_ssn_any          (sb_ssn_any),
      .sb_empty            (sb_empty),
      .atom_line_q         (atom_line_q),
      .sb_line_busy        (sb_line_busy),
      .sb_drn_valid_d0     (sb_drn_valid_d0),
      .sb_drn_idx_d0       (sb_drn_idx_d0),
      .sb_drn_line_d0      (sb_drn_line_d0),
      .sb_drn_way_d0       (sb_drn_way_d0),
      .sb_drn_data_d0      (sb_drn_data_d0),
      .sb_drn_mask_d0      (sb_drn_mask_d0),
      .sb_drn_ooo_d0       (sb_drn_ooo_d0),
      .sb_drn_chain_d0     (sb_drn_chain_d0),
      .dp_drn_ready_d0     (dp_drn_ready_d0),
      .sb_rrb_valid_d0     (sb_rrb_valid_d0),
      .sb_rrb_line_d0      (sb_rrb_line_d0),
      .sb_rrb_way_d0       (sb_rrb_way_d0),
      .sb_rrb_ptr_d0       (sb_rrb_ptr_d0),
      .rrb_sb_grant_d0     (rrb_sb_grant_d0),
      .sb_rrb_same_d0      (sb_rrb_same_d0),
      .lq_rrb_line         (lq_rrbq_line),
      .sb_lq_same          (sb_lq_same),
      .sb_alloc_vec        (sb_alloc_vec),
      .sb_alloc_line       (sb_alloc_line),
      .sb_boundary_valid   (sb_boundary_valid),
      .sb_bound_valid      (sb_bound_valid),
      .sb_bound_ssn        (sb_bound_ssn),
      .rrb_group_full      (rrb_group_full),
      .rrb_rel_pending     (rrb_rel_pending),
      .coh_resv_ok         (coh_resv_ok),
      .rrb_max_ptr         (rrb_max_ptr),
      .rrb_max_ptr_valid   (rrb_max_ptr_valid),
      .dp_drn_done_valid_d2(dp_drn_done_valid_d2),
      .dp_drn_done_idx_d2  (dp_drn_done_idx_d2),
      .dp_drn_done_ok_d2   (dp_drn_done_ok_d2),
      .dp_drn_done_lost_d2 (dp_drn_done_lost_d2),
      .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
      .dp_snp_line_m1      (dp_snp_line_m1),
      .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
      .dp_snp_line_m2      (dp_snp_line_m2),
      .dp_fill_valid       (dp_fill_valid),
      .dp_fill_line        (dp_fill_line),
      .dp_fill_way         (dp_fill_way),
      .dp_fill_state       (dp_fill_state),
      .dp_lost_valid       (dp_lost_valid),
      .dp_lost_line        (dp_lost_line),
      .sb_prb_valid        (sb_prb_valid),
      .sb_prb_idx          (sb_prb_idx),
      .sb_prb_line         (sb_prb_line),
      .sb_prb_oldest       (sb_prb_oldest),
      .sb_prb_ssn          (sb_prb_ssn),
      .dp_prb_ready        (dp_prb_ready),
      .dp_prb_res_valid    (dp_prb_res_valid),
      .dp_prb_res_idx      (dp_prb_res_idx),
      .dp_prb_res_owned    (dp_prb_res_owned),
      .dp_prb_res_way      (dp_prb_res_way),
      .dp_prb_res_mshr     (dp_prb_res_mshr),
      .dp_prb_res_retry    (dp_prb_res_retry),
      .mshr_err_valid      (mshr_err_valid),
      .mshr_err_line       (mshr_err_line),
      .sb_err_drop_valid   (sb_err_drop_valid),
      .sb_err_drop_line    (sb_err_drop_line),
      .dp_fwd_valid_s1     ({PIPES{1'b0}}),
      .dp_fwd_dw_addr_s1   ({(PIPES * GRF_DW_ADDR_W) {1'b0}}),
      .dp_fwd_mask_s1      ({(PIPES * GRF_DW_BYTES) {1'b0}}),
      .sb_fwd_mask_s2      (sb_fwd_mask_s2),
      .sb_fwd_data_s2      (sb_fwd_data_s2),
      .lq_rrbq_valid       (lq_rrbq_valid),
      .lq_rrbq_line        (lq_rrbq_line),
      .sb_rrbq_ok          (sb_rrbq_ok),
      .sb_ev_drain         (sb_ev_drain),
      .sb_clk_gated        (sb_clk_gated)
  );

  function automatic [IDX_W-1:0] sb_idx;
    input [ENTRIES-1:0] onehot;
    integer bit_index;
    begin
      sb_idx = {IDX_W{1'b0}};
      for (bit_index = 0; bit_index < ENTRIES; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) sb_idx = sb_idx | bit_index[IDX_W-1:0];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Unit state read by the properties
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] entry_live = dut.entry_live;
  wire [ENTRIES-1:0] entry_inflight = dut.entry_inflight;
  wire [ENTRIES-1:0] entry_owned = dut.entry_owned;
  wire [ENTRIES-1:0] entry_drop = dut.entry_drop;
  wire [ENTRIES-1:0] alloc_vec = dut.alloc_vec;
  wire [ENTRIES-1:0] merge_vec = dut.merge_vec;
  wire [ENTRIES-1:0] drain_done_ok = dut.drain_done_ok;
  wire [ENTRIES*LINE_W-1:0] entry_line = dut.entry_line;
  wire [ENTRIES*SSN_W-1:0] entry_ssn_old = dut.entry_ssn_old;
  wire [ENTRIES*SSN_W-1:0] entry_ptr = dut.entry_ptr;
  wire [ENTRIES-1:0] live_after = entry_live & ~drain_done_ok;

  wire [ENTRIES-1:0] one = {{(ENTRIES - 1) {1'b0}}, 1'b1};
  wire [ENTRIES-1:0] drain_onehot = one << sb_drn_idx_d0;
  wire [ENTRIES-1:0] done_onehot = one << dp_drn_done_idx_d2;
  wire [SSN_W-1:0] drain_ssn = entry_ssn_old[sb_drn_idx_d0*SSN_W+:SSN_W];
  wire [SSN_W-1:0] done_ssn = entry_ssn_old[dp_drn_done_idx_d2*SSN_W+:SSN_W];
  wire [LINE_W-1:0] drain_line = entry_line[sb_drn_idx_d0*LINE_W+:LINE_W];
  wire [LINE_W-1:0] done_line = entry_line[dp_drn_done_idx_d2*LINE_W+:LINE_W];

  wire fire = sb_drn_valid_d0 && dp_drn_ready_d0;
  wire store_taken = sq_cmt_valid && !sq_cmt_fence && sb_cmt_ready;
  wire commit_taken = sq_cmt_valid && sb_cmt_ready;
  wire tso = regs_mode_active == GRF_MODE_TSO;
  wire tso_rrb = regs_mode_active == GRF_MODE_TSO_RRB;

  // Age by store sequence number, independent of the unit's age matrix
  reg [ENTRIES-1:0] older_than_drain;
  reg [ENTRIES-1:0] older_than_done;
  reg [ENTRIES-1:0] drain_line_above;
  reg [ENTRIES-1:0] done_line_above;
  reg [ENTRIES-1:0] report_at_or_before;
  reg [ENTRIES-1:0] report_equal;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      older_than_drain[slot] = entry_live[slot] && (slot != sb_drn_idx_d0) &&
          ssn_before(entry_ssn_old[slot*SSN_W+:SSN_W], drain_ssn);
      older_than_done[slot] = entry_live[slot] && (slot != dp_drn_done_idx_d2) &&
          ssn_before(entry_ssn_old[slot*SSN_W+:SSN_W], done_ssn);
      drain_line_above[slot] = entry_line[slot*LINE_W+:LINE_W] < drain_line;
      done_line_above[slot] = entry_line[slot*LINE_W+:LINE_W] < done_line;
      report_at_or_before[slot] = !ssn_before(entry_ssn_old[slot*SSN_W+:SSN_W], sb_ssn_oldest);
      report_equal[slot] = entry_ssn_old[slot*SSN_W+:SSN_W] == sb_ssn_oldest;
    end
  end

  // --------------------------------------------------------------------------
  // Store pipe model
  // --------------------------------------------------------------------------

  reg started = 1'b0;
  reg d1_valid;
  reg d1_chain;
  reg d1_ooo;
  reg [IDX_W-1:0] d1_idx;
  reg d2_valid;
  reg d2_chain;
  reg d2_ooo;
  reg [IDX_W-1:0] d2_idx;
  reg cancel_last;

  assign dp_drn_done_valid_d2 = d2_valid;
  assign dp_drn_done_idx_d2   = d2_idx;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      d1_valid    <= 1'b0;
      d1_chain    <= 1'b0;
      d1_ooo      <= 1'b0;
      d1_idx      <= {IDX_W{1'b0}};
      d2_valid    <= 1'b0;
      d2_chain    <= 1'b0;
      d2_ooo      <= 1'b0;
      d2_idx      <= {IDX_W{1'b0}};
      cancel_last <= 1'b0;
    end else begin
      d1_valid    <= fire;
      d1_chain    <= fire && sb_drn_chain_d0;
      d1_ooo      <= fire && sb_drn_ooo_d0;
      d1_idx      <= sb_drn_idx_d0;
      d2_valid    <= d1_valid;
      d2_chain    <= d1_chain;
      d2_ooo      <= d1_ooo;
      d2_idx      <= d1_idx;
      cancel_last <= d2_valid && !dp_drn_done_ok_d2;
    end
  end

  // --------------------------------------------------------------------------
  // Environment shadows
  // --------------------------------------------------------------------------

  reg [ENTRIES-1:0] probe_out;
  reg [1:0] mode_last;
  reg mode_change_ok;
  reg ssn_last_valid;
  reg [SSN_W-1:0] ssn_last;

  wire [ENTRIES-1:0] probe_sent = (sb_prb_valid && dp_prb_ready) ? one << sb_prb_idx : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] probe_back = dp_prb_res_valid ? one << dp_prb_res_idx : {ENTRIES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_out      <= {ENTRIES{1'b0}};
      mode_last      <= GRF_MODE_TSO;
      mode_change_ok <= 1'b0;
      ssn_last_valid <= 1'b0;
      ssn_last       <= {SSN_W{1'b0}};
    end else begin
      probe_out      <= (probe_out & ~probe_back) | probe_sent;
      mode_last      <= regs_mode_active;
      mode_change_ok <= sb_empty && regs_mode_pending && !sq_cmt_valid;
      if (commit_taken) begin
        ssn_last_valid <= 1'b1;
        ssn_last       <= sq_cmt_ssn;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  integer window;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started) assume (rst_n);

    // The mode changes only once a pending change finds the SB empty, and
    // the SQ holds its commits in that cycle
    assume (regs_mode_active != 2'd3);
    if (rst_n && regs_mode_active != mode_last) assume (mode_change_ok);

    // Store-type ops commit in SSN order and within the window of live
    // numbers, and every op still in the SQ is younger than every committed one
    if (sq_cmt_valid && ssn_last_valid) assume (ssn_before(ssn_last, sq_cmt_ssn));
    if (sq_oldest_any && ssn_last_valid) assume (ssn_before(ssn_last, sq_oldest_ssn));
    for (window = 0; window < ENTRIES; window = window + 1) begin
      if (entry_live[window] && sq_cmt_valid)
        assume (ssn_before(entry_ssn_old[window*SSN_W+:SSN_W], sq_cmt_ssn));
      if (entry_live[window] && sq_oldest_any)
        assume (ssn_before(entry_ssn_old[window*SSN_W+:SSN_W], sq_oldest_ssn));
    end

    // Probe results only for probes sent
    if (dp_prb_res_valid) assume (probe_out[dp_prb_res_idx]);

    // A fill error names a line that is not held in M or E, and the SB's
    // ownership hints follow that state
    for (window = 0; window < ENTRIES; window = window + 1) begin
      if (mshr_err_valid && entry_live[window] && entry_owned[window])
        assume (entry_line[window*LINE_W+:LINE_W] != mshr_err_line);
    end

    // The store pipe reports lost only with a cancellation, and cancels a
    // chained drain in d1 when the drain ahead of it was cancelled
    if (dp_drn_done_lost_d2) assume (!dp_drn_done_ok_d2);
    if (d2_valid && d2_chain && cancel_last) assume (!dp_drn_done_ok_d2);
  end

  // --------------------------------------------------------------------------
  // Tracked store
  // --------------------------------------------------------------------------

  reg [1:0] track_state;
  reg [ENTRIES-1:0] track_entry;
  reg [SSN_W-1:0] track_ssn;
  reg [LINE_W-1:0] track_line;
  reg [2:0] track_dword;
  reg [GRF_DW_BYTES-1:0] track_bytes;
  reg [GRF_DATA_W-1:0] track_data;
  reg track_fired;

  wire [ENTRIES-1:0] placed = alloc_vec | merge_vec;
  wire capture = (track_state == TRACK_IDLE) && store_taken && track_pick;
  wire pending = track_state == TRACK_PENDING;
  wire track_fire = fire && |(drain_onehot & track_entry);
  wire track_done = d2_valid && |(done_onehot & track_entry);
  wire track_done_ok = track_done && dp_drn_done_ok_d2;
  wire track_drop = |(entry_drop & track_entry);
  wire track_overwrite = |(merge_vec & track_entry) && (sq_cmt_dw_addr[2:0] == track_dword);

  wire [IDX_W-1:0] track_idx = sb_idx(track_entry);
  wire [LINE_W-1:0] track_entry_line = entry_line[track_idx*LINE_W+:LINE_W];
  wire [SSN_W-1:0] track_entry_ssn = entry_ssn_old[track_idx*SSN_W+:SSN_W];
  wire [GRF_DW_BYTES-1:0] fire_mask = sb_drn_mask_d0[track_dword*GRF_DW_BYTES+:GRF_DW_BYTES];
  wire [GRF_DATA_W-1:0] fire_data = sb_drn_data_d0[track_dword*GRF_DATA_W+:GRF_DATA_W];

  integer lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_state <= TRACK_IDLE;
      track_entry <= {ENTRIES{1'b0}};
      track_ssn   <= {SSN_W{1'b0}};
      track_line  <= {LINE_W{1'b0}};
      track_dword <= 3'd0;
      track_bytes <= {GRF_DW_BYTES{1'b0}};
      track_data  <= {GRF_DATA_W{1'b0}};
      track_fired <= 1'b0;
    end else begin
      case (track_state)
        TRACK_IDLE: begin
          if (capture) begin
            // The store lands in exactly one entry
            assert ((placed & (placed - 1'b1)) == {ENTRIES{1'b0}} && placed != {ENTRIES{1'b0}});
            track_state <= TRACK_PENDING;
            track_entry <= placed;
            track_ssn   <= sq_cmt_ssn;
            track_line  <= sq_cmt_dw_addr[GRF_DW_ADDR_W-1:3];
            track_dword <= sq_cmt_dw_addr[2:0];
            track_bytes <= sq_cmt_mask;
            track_data  <= sq_cmt_data;
            track_fired <= 1'b0;
          end
        end

        TRACK_PENDING: begin
          // Held in its entry until completed
          assert (|(entry_live & track_entry));
          assert (!(|(alloc_vec & track_entry)));
          assert (track_entry_line == track_line);
          assert (!ssn_before(track_ssn, track_entry_ssn));

          // A younger store merged over the same bytes supersedes them
          if (track_overwrite) track_bytes <= track_bytes & ~sq_cmt_mask;

          // Drained with its bytes, once per pass through the store pipe
          if (track_fire) begin
            assert (!track_fired);
            for (lane = 0; lane < GRF_DW_BYTES; lane = lane + 1) begin
              if (track_bytes[lane]) begin
                assert (fire_mask[lane]);
                assert (fire_data[lane*8+:8] == track_data[lane*8+:8]);
              end
            end
            track_fired <= 1'b1;
          end

          // Completed exactly once, written or dropped on a fill error
          if (track_done) begin
            assert (track_fired);
            assert (!track_drop);
            if (dp_drn_done_ok_d2) begin
              track_state <= TRACK_DONE;
            end else begin
              track_fired <= 1'b0;
            end
          end
          if (track_drop) begin
            assert (!track_fired);
            track_state <= TRACK_DONE;
          end

          // The oldest-SSN report never passes it while it is incomplete
          if (!track_done_ok) begin
            assert (sb_ssn_any);
            assert (!ssn_before(track_ssn, sb_ssn_oldest));
          end
        end

        TRACK_DONE: begin
          // Never completed again, and the entry stays free until reused
          if (|(alloc_vec & track_entry)) begin
            track_state <= TRACK_RETIRED;
          end
          assert (!(|(entry_live & track_entry)));
          assert (!track_done);
          assert (!track_drop);
        end

        default: begin
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Invariants that make the properties inductive
  // --------------------------------------------------------------------------

  wire sel_valid = dut.u_drain.sel_valid_q;
  wire [ENTRIES-1:0] sel_vec = dut.u_drain.sel_q;
  wire [IDX_W-1:0] sel_idx = dut.u_drain.sel_idx_q;
  wire [LINE_W-1:0] sel_line = dut.u_drain.sel_line_q;
  wire [ENTRIES*ENTRIES-1:0] entry_older = dut.entry_older;
  wire [ENTRIES*ENTRIES-1:0] entry_greater = dut.entry_greater;
  wire [ENTRIES*ENTRIES-1:0] entry_same = dut.entry_same;
  wire [ENTRIES*GRF_LINE_BYTES-1:0] entry_mask = dut.entry_mask;
  wire [ENTRIES-1:0] entry_closed = dut.entry_closed;
  wire [ENTRIES-1:0] entry_fence_after = dut.entry_fence_after;
  wire relaxed = regs_mode_active == GRF_MODE_RVWMO;
  wire [ENTRIES-1:0] d1_onehot = d1_valid ? one << d1_idx : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] d2_onehot = d2_valid ? one << d2_idx : {ENTRIES{1'b0}};
  wire [GRF_LINE_BYTES-1:0] track_entry_mask = entry_mask[track_idx*GRF_LINE_BYTES+:GRF_LINE_BYTES];
  wire [GRF_DW_BYTES-1:0] track_held_mask = track_entry_mask[track_dword*GRF_DW_BYTES+:GRF_DW_BYTES];
  wire [SSN_W-1:0] track_age = ssn_last - track_ssn;
  wire [ENTRIES*GRF_LINE_W-1:0] entry_data = dut.entry_data;
  wire [GRF_LINE_W-1:0] track_entry_data = entry_data[track_idx*GRF_LINE_W+:GRF_LINE_W];
  wire [GRF_DATA_W-1:0] track_held_data = track_entry_data[track_dword*GRF_DATA_W+:GRF_DATA_W];

  // Live entries older than the one in d1 and the one in d2, by SSN
  reg [ENTRIES-1:0] older_than_d1;
  reg [ENTRIES-1:0] older_than_d2;
  reg [ENTRIES-1:0] d1_line_above;
  reg [ENTRIES-1:0] d2_line_above;
  reg [SSN_W-1:0] entry_age[0:ENTRIES-1];
  integer other;
  integer row;
  integer column;

  always @(*) begin
    for (other = 0; other < ENTRIES; other = other + 1) begin
      older_than_d1[other] = entry_live[other] && (other != d1_idx) &&
          ssn_before(entry_ssn_old[other*SSN_W+:SSN_W], entry_ssn_old[d1_idx*SSN_W+:SSN_W]);
      older_than_d2[other] = entry_live[other] && (other != d2_idx) &&
          ssn_before(entry_ssn_old[other*SSN_W+:SSN_W], entry_ssn_old[d2_idx*SSN_W+:SSN_W]);
      d1_line_above[other] = entry_line[other*LINE_W+:LINE_W] < entry_line[d1_idx*LINE_W+:LINE_W];
      d2_line_above[other] = entry_line[other*LINE_W+:LINE_W] < entry_line[d2_idx*LINE_W+:LINE_W];
      entry_age[other] = ssn_last - entry_ssn_old[other*SSN_W+:SSN_W];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Drain pick and store pipe
      assert (sel_vec == (sel_valid ? one << sel_idx : {ENTRIES{1'b0}}));
      if (sel_valid) assert (sel_line == entry_line[sel_idx*LINE_W+:LINE_W]);
      assert ((sel_vec & ~entry_live) == {ENTRIES{1'b0}});
      assert ((sel_vec & entry_inflight) == {ENTRIES{1'b0}});
      assert (entry_inflight == (d1_onehot | d2_onehot));
      assert ((d1_onehot & d2_onehot) == {ENTRIES{1'b0}});
      assert ((entry_inflight & ~entry_live) == {ENTRIES{1'b0}});
      assert (((sel_vec | entry_inflight) & ~entry_closed) == {ENTRIES{1'b0}});
      assert (probe_out == dut.u_own.probe_out_q);
      assert ((dut.u_own.failed_q & ~entry_live) == {ENTRIES{1'b0}});

      // A mode change finds the SB idle
      if (mode_change_ok) begin
        assert (entry_live == {ENTRIES{1'b0}});
        assert (!sel_valid && !d1_valid && !d2_valid);
      end

      // Live SSNs lie in the window behind the last commit, and the age,
      // greater-than and same-line matrices agree with SSNs and lines
      for (row = 0; row < ENTRIES; row = row + 1) begin
        if (entry_live[row]) begin
          assert (ssn_last_valid);
          assert (!entry_age[row][SSN_W-1]);
          assert (entry_ptr[row*SSN_W+:SSN_W] == entry_ssn_old[row*SSN_W+:SSN_W] - 1'b1);
          assert (!entry_older[row*ENTRIES+row]);
          assert (!entry_greater[row*ENTRIES+row]);
          assert (!entry_same[row*ENTRIES+row]);
        end
        for (column = 0; column < ENTRIES; column = column + 1) begin
          if (row != column && entry_live[row] && entry_live[column]) begin
            assert (entry_older[row*ENTRIES+column] == ssn_before(
                entry_ssn_old[column*SSN_W+:SSN_W], entry_ssn_old[row*SSN_W+:SSN_W]
            ));
            assert (entry_older[row*ENTRIES+column] != entry_older[column*ENTRIES+row]);
            assert (entry_greater[row*ENTRIES+column] ==
                    (entry_line[column*LINE_W+:LINE_W] < entry_line[row*LINE_W+:LINE_W]));
            assert (entry_same[row*ENTRIES+column] ==
                    (entry_line[column*LINE_W+:LINE_W] == entry_line[row*LINE_W+:LINE_W]));
            if (relaxed && !entry_closed[row] && !entry_closed[column] &&
                !entry_fence_after[row] && !entry_fence_after[column] &&
                !dut.u_own.failed_q[row] && !dut.u_own.failed_q[column])
              assert (entry_line[column*LINE_W+:LINE_W] != entry_line[row*LINE_W+:LINE_W]);
          end
        end
      end

      // An in-order drain in flight has older stores only ahead of it in the
      // pipe, and an out-of-order one only below its line
      if (regs_mode_active != GRF_MODE_RVWMO) begin
        if (d1_valid && !d1_ooo) begin
          assert ((older_than_d1 & ~d2_onehot) == {ENTRIES{1'b0}});
          if (older_than_d1 != {ENTRIES{1'b0}}) assert (d1_chain);
        end
        if (d2_valid && !d2_ooo && older_than_d2 != {ENTRIES{1'b0}}) begin
          assert (d2_chain && cancel_last);
          assert ((older_than_d2 & entry_inflight) == {ENTRIES{1'b0}});
        end
        if (d1_valid && d1_ooo) assert ((older_than_d1 & ~d1_line_above) == {ENTRIES{1'b0}});
        if (d2_valid && d2_ooo) assert ((older_than_d2 & ~d2_line_above) == {ENTRIES{1'b0}});
      end
      if (d1_ooo || d2_ooo) assert (tso_rrb);

      // The tracked store
      if (pending) begin
        assert ((track_entry & (track_entry - 1'b1)) == {ENTRIES{1'b0}});
        assert (track_fired == |(entry_inflight & track_entry));
        assert ((track_bytes & ~track_held_mask) == {GRF_DW_BYTES{1'b0}});
        for (column = 0; column < GRF_DW_BYTES; column = column + 1) begin
          if (track_bytes[column]) assert (track_held_data[column*8+:8] == track_data[column*8+:8]);
        end
        assert (ssn_last_valid);
        assert (!track_age[SSN_W-1]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ranking of the two oldest entries, kept a cycle ahead
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] rank_head = one << dut.head_idx_q;
  wire [ENTRIES-1:0] rank_others = entry_live & ~rank_head;
  reg rank_next_named;
  reg rank_next_oldest;
  reg rank_only_named;

  always @(*) begin
    rank_next_named  = 1'b0;
    rank_next_oldest = 1'b1;
    rank_only_named  = 1'b0;
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (rank_others[slot]) begin
        if (entry_ssn_old[slot*SSN_W+:SSN_W] == dut.next_ssn_q) rank_next_named = 1'b1;
        if (ssn_before(entry_ssn_old[slot*SSN_W+:SSN_W], dut.next_ssn_q)) rank_next_oldest = 1'b0;
      end
      if (entry_live[slot] && entry_ssn_old[slot*SSN_W+:SSN_W] == dut.head_ssn_q)
        rank_only_named = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.head_entry_q) begin
        assert (dut.head_valid_q);
        assert (entry_live[dut.head_idx_q]);
        assert ((entry_older[dut.head_idx_q*ENTRIES+:ENTRIES] & entry_live) == {ENTRIES{1'b0}});
        assert (dut.head_ssn_q == entry_ssn_old[dut.head_idx_q*SSN_W+:SSN_W]);
        if (rank_others != {ENTRIES{1'b0}}) begin
          assert (dut.next_valid_q);
          assert (rank_next_named && rank_next_oldest);
        end else if (dut.next_valid_q) begin
          assert (!entry_inflight[dut.head_idx_q]);
        end
      end else begin
        assert ((entry_live & (entry_live - 1'b1)) == {ENTRIES{1'b0}});
        assert (dut.head_valid_q == |entry_live);
        assert ((entry_live & entry_inflight) == {ENTRIES{1'b0}});
        if (|entry_live) assert (rank_only_named);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Drain order and the oldest-SSN report
  // --------------------------------------------------------------------------

  wire offered = sb_drn_valid_d0 || sb_rrb_valid_d0;
  reg [ENTRIES-1:0] alloc_last;
  reg [LINE_W-1:0] alloc_line_last;

  always @(posedge clk) begin
    alloc_last      <= rst_n ? sb_alloc_vec : {ENTRIES{1'b0}};
    alloc_line_last <= sb_alloc_line;
  end
  wire [ENTRIES-1:0] entry_boundary = dut.u_drain.boundary_q;
  wire [ENTRIES-1:0] bound_onehot = one << dut.u_drain.bound_idx_q;
  wire bound_leaving = |(bound_onehot & (drain_done_ok | entry_drop));

  always @(posedge clk) begin
    if (rst_n) begin
      // An offered drain names a live entry not already in the store pipe
      if (offered) begin
        assert (entry_live[sb_drn_idx_d0]);
        assert (!entry_inflight[sb_drn_idx_d0]);
        assert (sb_drn_line_d0 == drain_line);
      end

      // TSO with in-order drain writes only the oldest store
      if (offered && tso) begin
        assert (!sb_drn_ooo_d0);
        assert ((older_than_drain & ~entry_inflight) == {ENTRIES{1'b0}});
      end
      if (d2_valid && dp_drn_done_ok_d2 && tso) begin
        assert (older_than_done == {ENTRIES{1'b0}});
      end

      // TSO with the RRB drains past an older incomplete store only above
      // every older incomplete store, and any other drain is in order
      if (offered && tso_rrb) begin
        if (sb_drn_ooo_d0) begin
          assert (regs_en_rrb && !regs_mode_pending);
          assert ((older_than_drain & ~drain_line_above) == {ENTRIES{1'b0}});
        end else begin
          assert ((older_than_drain & ~entry_inflight) == {ENTRIES{1'b0}});
        end
      end
      if (d2_valid && dp_drn_done_ok_d2 && tso_rrb) begin
        assert ((older_than_done & ~done_line_above) == {ENTRIES{1'b0}});
      end
      if (sb_drn_ooo_d0 || sb_rrb_valid_d0) assert (tso_rrb);

      // The report names the oldest incomplete store, at or before every one
      if (|live_after) begin
        assert (sb_ssn_any);
        assert ((live_after & ~report_at_or_before) == {ENTRIES{1'b0}});
        assert (|(live_after & report_equal));
      end else begin
        assert (sb_ssn_any == sq_oldest_any);
        if (sq_oldest_any) assert (sb_ssn_oldest == sq_oldest_ssn);
      end
      if (sq_oldest_any) assert (!ssn_before(sq_oldest_ssn, sb_ssn_oldest));

      // Release-group boundaries. A boundary is marked with the group full, in
      // place of a drain, and follows every RRB pointer. It drains only as the
      // oldest store and with every release answered, and nothing older than
      // the youngest open boundary drains out of order.
      if (sb_boundary_valid) begin
        assert (rrb_group_full && tso_rrb);
        assert (!sb_drn_valid_d0 && !sb_rrb_valid_d0);
        if (rrb_max_ptr_valid) assert (ssn_before(rrb_max_ptr, sb_rrb_ptr_d0 + 1'b1));
      end
      if (offered && |(entry_boundary & drain_onehot)) begin
        assert (!sb_drn_ooo_d0 && !rrb_rel_pending);
        assert (older_than_drain == {ENTRIES{1'b0}});
      end
      if (offered && sb_drn_ooo_d0 && sb_bound_valid) assert (ssn_before(sb_bound_ssn, drain_ssn));

      // Only a drain in order can complete the oldest store and release a
      // parked request, and it is offered only with the answer reservation
      if (sb_drn_valid_d0 && !sb_drn_ooo_d0) assert (coh_resv_ok);
      if (sb_drn_valid_d0 && sb_drn_ooo_d0) assert ((older_than_drain & ~entry_inflight) != {ENTRIES{1'b0}});

      // The youngest open boundary is a live boundary entry, and the oldest
      // incomplete store is never younger than it until it is written or
      // dropped
      assert (tso_rrb || (entry_boundary & entry_live) == {ENTRIES{1'b0}});
      if (sb_bound_valid) begin
        assert (tso_rrb);
        assert (entry_live[dut.u_drain.bound_idx_q]);
        assert (|(entry_boundary & bound_onehot));
        assert (sb_bound_ssn == entry_ssn_old[dut.u_drain.bound_idx_q*SSN_W+:SSN_W]);
      end
      if (sb_bound_valid && !bound_leaving) begin
        assert (sb_ssn_any);
        assert (!ssn_before(sb_bound_ssn, sb_ssn_oldest));
      end

      // Line-match rows for the RRB. An entry holds the line sent with its
      // allocation, drains two cycles after it at the earliest, when its row
      // has been written, and the drain's same-line vector names the live
      // entries of its line.
      assert (sb_alloc_vec == alloc_vec);
      for (row = 0; row < ENTRIES; row = row + 1) begin
        if (alloc_last[row]) assert (entry_line[row*LINE_W+:LINE_W] == alloc_line_last);
        if (offered && entry_live[row])
          assert (sb_rrb_same_d0[row] == (entry_line[row*LINE_W+:LINE_W] == drain_line));
      end
      if (offered) assert (!(|(alloc_last & drain_onehot)));

      // No drain is offered to the line of a snoop in m1 or m2, which the
      // RRB no longer compares
      if (offered) begin
        assert (!(dp_snp_line_valid_m1 && dp_snp_line_m1 == sb_drn_line_d0));
        assert (!(dp_snp_line_valid_m2 && dp_snp_line_m2 == sb_drn_line_d0));
      end

      // The gated storage is written only with its clock running
      if (|placed) assert (dut.gate_open);

      // Reachable cases, so that the proof is not empty
      cover (track_done_ok && pending && (older_than_done != {ENTRIES{1'b0}}));
      cover (track_drop && pending);
      cover (track_done && !dp_drn_done_ok_d2 && pending);
      cover (d2_valid && d2_chain && cancel_last);
      cover (track_overwrite && pending);
      cover (&entry_live && tso_rrb && sb_drn_ooo_d0 && fire);
      cover (d2_valid && dp_drn_done_ok_d2 && tso && d2_chain);
      cover (pending && track_done_ok && relaxed && (older_than_done != {ENTRIES{1'b0}}));
      cover (d2_valid && dp_drn_done_ok_d2 && |(entry_boundary & d2_onehot) && sb_bound_valid);
      cover (sb_boundary_valid && sb_bound_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Drain state check of one line (rule P-3 of the pipe model)
  // --------------------------------------------------------------------------

  // The cache's hold on one line, chosen at reset, is followed in the
  // harness. watch_owned says that the state flops hold the line in M or E
  // in way watch_way during the cycle. A loss in m2 (dp_lost) takes effect at
  // the end of its cycle, and only a loss ends the hold.
  reg [LINE_W-1:0] watch_line;
  reg watch_owned_last;
  reg [WAY_W-1:0] watch_way_last;
  reg watch_lost_last;
  reg watch_fill_last;
  reg [WAY_W-1:0] watch_fill_way_last;
  reg watch_snoop_m1_last;
  reg victim_m1_last;
  reg [ENTRIES-1:0] watch_probe_lost;
  reg watch_d1_valid;
  reg [WAY_W-1:0] watch_d1_way;

  wire watch_lost = dp_lost_valid && dp_lost_line == watch_line;
  wire watch_fill = dp_fill_valid && dp_fill_line == watch_line &&
      (dp_fill_state == GRF_MESI_E || dp_fill_state == GRF_MESI_M);
  wire watch_snoop_m1 = dp_snp_line_valid_m1 && dp_snp_line_m1 == watch_line;
  wire watch_commit = sq_cmt_valid && sq_cmt_hint_valid && sq_cmt_owned &&
      sq_cmt_dw_addr[GRF_DW_ADDR_W-1:3] == watch_line;
  wire watch_result = dp_prb_res_valid && dp_prb_res_owned && probe_out[dp_prb_res_idx] &&
      entry_line[dp_prb_res_idx*LINE_W+:LINE_W] == watch_line;
  wire watch_fire = fire && sb_drn_line_d0 == watch_line;

  reg [ENTRIES-1:0] watch_entry;

  always @(*) begin
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      watch_entry[slot] = entry_live[slot] && entry_line[slot*LINE_W+:LINE_W] == watch_line;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) watch_line <= watch_line_in;
    watch_owned_last    <= watch_owned;
    watch_way_last      <= watch_way;
    watch_lost_last     <= rst_n && watch_lost;
    watch_fill_last     <= rst_n && watch_fill;
    watch_fill_way_last <= dp_fill_way;
    watch_snoop_m1_last <= rst_n && watch_snoop_m1;
    victim_m1_last      <= rst_n && victim_m1;
    watch_d1_valid      <= rst_n && watch_fire;
    watch_d1_way        <= sb_drn_way_d0;
    if (!rst_n) begin
      watch_probe_lost <= {ENTRIES{1'b0}};
    end else begin
      watch_probe_lost <= (watch_probe_lost | (probe_out & watch_entry & {ENTRIES{watch_lost}})) &
          ~probe_back & ~probe_sent & ~alloc_vec;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      // The hold lasts, in its way, until a loss, and a fill of the line in
      // M or E holds it from the next cycle
      if (watch_owned_last && !watch_lost_last)
        assume (watch_owned && watch_way == watch_way_last);
      if (watch_fill_last) assume (watch_owned && watch_way == watch_fill_way_last);
      assume (!(watch_fill && watch_lost));

      // The SQ's commit hint and a probe result say M or E only for a line
      // held in that way. A probe reads the state after it is sent, so a
      // result may be stale only after a loss while it was out.
      if (watch_commit) assume (watch_owned && sq_cmt_way == watch_way);
      if (watch_result && !watch_probe_lost[dp_prb_res_idx])
        assume (watch_owned && dp_prb_res_way == watch_way);

      // A loss in m2 comes from the snoop or fill pass in m1 a cycle before.
      // A fill pass that may choose a victim holds every bank in m2, so the
      // store pipe takes no drain in its m1 cycle.
      if (watch_lost) assume (watch_snoop_m1_last || victim_m1_last);
      if (victim_m1) assume (!dp_drn_ready_d0);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // A drain of the line in d1 finds it held in the hinted way with no
      // loss in m2, so its state check passes
      assert (!watch_d1_valid || (watch_owned && watch_d1_way == watch_way && !watch_lost));

      // Every owned hint of the line names the way that holds it, and a
      // probe out across a loss is marked stale in the SB
      for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
        if (watch_entry[slot] && entry_owned[slot])
          assert (watch_owned && dut.u_own.entry_way[slot*WAY_W+:WAY_W] == watch_way);
        if (watch_probe_lost[slot]) assert (dut.u_own.probe_stale_q[slot]);
      end
      if (watch_d1_valid) assert (d1_valid && entry_line[d1_idx*LINE_W+:LINE_W] == watch_line);

      cover (watch_d1_valid && d1_ooo);
      cover (watch_lost && |(watch_entry & entry_owned));
    end
  end

endmodule
