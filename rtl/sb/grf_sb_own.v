// ============================================================================
// grf_sb_own.v : SB ownership hints, probes and dropped stores
// ============================================================================

module grf_sb_own (
    clk,
    rst_n,
    entry_live,
    entry_head,
    entry_inflight,
    entry_line,
    entry_ssn_old,
    entry_older,
    alloc_vec,
    merge_vec,
    cmt_line,
    sq_cmt_hint_valid,
    sq_cmt_way,
    sq_cmt_owned,
    drain_cancel_lost,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_way,
    dp_fill_state,
    dp_lost_valid,
    dp_lost_line,
    sb_prb_valid,
    sb_prb_idx,
    sb_prb_line,
    sb_prb_oldest,
    sb_prb_ssn,
    dp_prb_ready,
    dp_prb_res_valid,
    dp_prb_res_idx,
    dp_prb_res_owned,
    dp_prb_res_way,
    dp_prb_res_mshr,
    dp_prb_res_retry,
    mshr_err_valid,
    mshr_err_line,
    coh_resv_ok,
    entry_owned,
    entry_way,
    entry_drop,
    entry_failing,
    entry_failed,
    slot_reserved,
    sb_err_drop_valid,
    sb_err_drop_line
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_SB_ENTRIES;
  localparam integer IDX_W = GRF_SB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer WAY_W = GRF_WAY_W;

  input clk;
  input rst_n;
  input [ENTRIES-1:0] entry_live;
  input [ENTRIES-1:0] entry_head;
  input [ENTRIES-1:0] entry_inflight;
  input [ENTRIES*LINE_W-1:0] entry_line;
  input [ENTRIES*SSN_W-1:0] entry_ssn_old;
  input [ENTRIES*ENTRIES-1:0] entry_older;
  input [ENTRIES-1:0] alloc_vec;
  input [ENTRIES-1:0] merge_vec;
  input [LINE_W-1:0] cmt_line;
  input sq_cmt_hint_valid;
  input [WAY_W-1:0] sq_cmt_way;
  input sq_cmt_owned;
  input [ENTRIES-1:0] drain_cancel_lost;
  input dp_fill_valid;
  input [LINE_W-1:0] dp_fill_line;
  input [WAY_W-1:0] dp_fill_way;
  input [1:0] dp_fill_state;
  input dp_lost_valid;
  input [LINE_W-1:0] dp_lost_line;
  output sb_prb_valid;
  output [IDX_W-1:0] sb_prb_idx;
  output [LINE_W-1:0] sb_prb_line;
  output sb_prb_oldest;
  output [SSN_W-1:0] sb_prb_ssn;
  input dp_prb_ready;
  input dp_prb_res_valid;
  input [IDX_W-1:0] dp_prb_res_idx;
  input dp_prb_res_owned;
  input [WAY_W-1:0] dp_prb_res_way;
  input dp_prb_res_mshr;
  input dp_prb_res_retry;
  input mshr_err_valid;
  input [LINE_W-1:0] mshr_err_line;
  input coh_resv_ok;
  output [ENTRIES-1:0] entry_owned;
  output [ENTRIES*WAY_W-1:0] entry_way;
  output [ENTRIES-1:0] entry_drop;
  output [ENTRIES-1:0] entry_failing;
  output [ENTRIES-1:0] entry_failed;
  output [ENTRIES-1:0] slot_reserved;
  output sb_err_drop_valid;
  output [LINE_W-1:0] sb_err_drop_line;

  reg [ENTRIES-1:0] owned_q;
  reg [ENTRIES-1:0] probe_out_q;
  reg [ENTRIES-1:0] probe_stale_q;
  reg [ENTRIES-1:0] wait_fill_q;
  reg [ENTRIES-1:0] failed_q;
  reg drop_valid_q;
  reg [LINE_W-1:0] drop_line_q;

  wire fill_grants_owned = (dp_fill_state == GRF_MESI_E) | (dp_fill_state == GRF_MESI_M);
  wire cmt_hint_owned = sq_cmt_hint_valid & sq_cmt_owned;
  wire fill_new = dp_fill_valid & fill_grants_owned & (dp_fill_line == cmt_line);
  wire lost_new = dp_lost_valid & (dp_lost_line == cmt_line);

  // --------------------------------------------------------------------------
  // Broadcast matches
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] fill_match;
  wire [ENTRIES-1:0] lost_match;
  wire [ENTRIES-1:0] err_match;
  wire [ENTRIES-1:0] result_match;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
      wire [LINE_W-1:0] line = entry_line[entry*LINE_W+:LINE_W];
      assign fill_match[entry]   = dp_fill_valid & (line == dp_fill_line);
      assign lost_match[entry]   = dp_lost_valid & (line == dp_lost_line);
      assign err_match[entry]    = mshr_err_valid & (line == mshr_err_line);
      assign result_match[entry] = dp_prb_res_valid & (dp_prb_res_idx == entry);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Probe selection
  // --------------------------------------------------------------------------

  // Oldest first, so that MSHRs are taken in store order and the head can
  // use the kept one. An entry is left out while its probe is out, so the
  // next few entries are probed in the meantime.
  wire [ENTRIES-1:0] need = entry_live & ~owned_q & ~probe_out_q & ~wait_fill_q & ~entry_inflight &
                            ~failed_q;
  wire [ENTRIES-1:0] oldest_need;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_oldest
      assign oldest_need[entry] = need[entry] & ~|(need & entry_older[entry*ENTRIES+:ENTRIES]);
    end
  endgenerate

  reg [ENTRIES-1:0] probe_pick;
  reg [IDX_W-1:0] probe_idx;
  reg probe_found;
  reg [LINE_W-1:0] probe_line;
  reg [SSN_W-1:0] probe_ssn;
  integer pick_scan;
  integer mux_scan;

  always @(*) begin
    probe_pick  = {ENTRIES{1'b0}};
    probe_idx   = {IDX_W{1'b0}};
    probe_found = 1'b0;
    for (pick_scan = 0; pick_scan < ENTRIES; pick_scan = pick_scan + 1) begin
      if (oldest_need[pick_scan] && !probe_found) begin
        probe_pick[pick_scan] = 1'b1;
        probe_idx             = pick_scan[IDX_W-1:0];
        probe_found           = 1'b1;
      end
    end
  end

  always @(*) begin
    probe_line = {LINE_W{1'b0}};
    probe_ssn  = {SSN_W{1'b0}};
    for (mux_scan = 0; mux_scan < ENTRIES; mux_scan = mux_scan + 1) begin
      probe_line = probe_line | ({LINE_W{probe_pick[mux_scan]}} & entry_line[mux_scan*LINE_W+:LINE_W]);
      probe_ssn  = probe_ssn | ({SSN_W{probe_pick[mux_scan]}} & entry_ssn_old[mux_scan*SSN_W+:SSN_W]);
    end
  end

  wire               probe_fire = probe_found & dp_prb_ready;
  wire [ENTRIES-1:0] probe_sent = probe_fire ? probe_pick : {ENTRIES{1'b0}};

  assign sb_prb_valid  = probe_found;
  assign sb_prb_idx    = probe_idx;
  assign sb_prb_line   = probe_line;
  assign sb_prb_oldest = |(probe_pick & entry_head);
  assign sb_prb_ssn    = probe_ssn;

  // --------------------------------------------------------------------------
  // Hint updates
  // --------------------------------------------------------------------------

  // A clear beats a set in the same cycle. An owned result is ignored when
  // the line was lost while the probe was out, because the probe may have
  // read the state before that loss.
  wire [ENTRIES-1:0] result_owned = result_match & probe_out_q & ~probe_stale_q &
                                    {ENTRIES{dp_prb_res_owned}};
  wire [ENTRIES-1:0] result_wait = result_match & probe_out_q &
                                   {ENTRIES{~dp_prb_res_owned & dp_prb_res_mshr & ~dp_prb_res_retry}};
  wire [ENTRIES-1:0] fill_owned = fill_match & {ENTRIES{fill_grants_owned}};
  wire [ENTRIES-1:0] merge_owned = merge_vec & {ENTRIES{cmt_hint_owned}};
  wire [ENTRIES-1:0] clear_owned = lost_match | drain_cancel_lost;
  wire [ENTRIES-1:0] owned_next = (owned_q | fill_owned | result_owned | merge_owned) & ~clear_owned;
  wire alloc_owned = (cmt_hint_owned | fill_new) & ~lost_new;
  wire [WAY_W-1:0] alloc_way = fill_new ? dp_fill_way : sq_cmt_way;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_hint
      reg [WAY_W-1:0] way_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          way_q <= {WAY_W{1'b0}};
        end else if (alloc_vec[entry]) begin
          way_q <= alloc_way;
        end else if (fill_owned[entry]) begin
          way_q <= dp_fill_way;
        end else if (result_owned[entry]) begin
          way_q <= dp_prb_res_way;
        end else if (merge_owned[entry] && !owned_q[entry]) begin
          way_q <= sq_cmt_way;
        end
      end

      assign entry_way[entry*WAY_W+:WAY_W] = way_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Dropped stores
  // --------------------------------------------------------------------------

  // Only an entry that asked for the line is dropped on its fill error; one
  // that never asked probes again and gets a new request.
  //
  // A drop completes the store's SSN, so it waits for the answer reservation
  // of grf_coh, as an in-order drain does. Until then the failed entry stays
  // live and keeps its place in the store order, but it neither drains, nor
  // probes, nor forwards, nor takes a coalescing store.
  wire [ENTRIES-1:0] fail_now = entry_live & (probe_out_q | wait_fill_q) & err_match;
  wire [ENTRIES-1:0] failing = (fail_now | failed_q) & ~entry_inflight;

  assign entry_drop = failing & {ENTRIES{coh_resv_ok}};

  // The line of the lowest dropped entry is reported
  reg [LINE_W-1:0] drop_line;
  reg drop_found;
  integer drop_scan;

  always @(*) begin
    drop_line  = {LINE_W{1'b0}};
    drop_found = 1'b0;
    for (drop_scan = 0; drop_scan < ENTRIES; drop_scan = drop_scan + 1) begin
      if (entry_drop[drop_scan] && !drop_found) begin
        drop_line  = entry_line[drop_scan*LINE_W+:LINE_W];
        drop_found = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] live_next = (entry_live & ~entry_drop) | alloc_vec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q       <= {ENTRIES{1'b0}};
      probe_out_q   <= {ENTRIES{1'b0}};
      probe_stale_q <= {ENTRIES{1'b0}};
      wait_fill_q   <= {ENTRIES{1'b0}};
      failed_q      <= {ENTRIES{1'b0}};
      drop_valid_q  <= 1'b0;
      drop_line_q   <= {LINE_W{1'b0}};
    end else begin
      owned_q <= (owned_next & ~alloc_vec) | (alloc_vec & {ENTRIES{alloc_owned}});
      probe_out_q <= (probe_out_q & ~result_match) | probe_sent;
      probe_stale_q <= ((probe_stale_q | (probe_out_q & lost_match)) & ~result_match) & ~probe_sent;
      wait_fill_q   <= (wait_fill_q | result_wait) & ~fill_match & ~owned_next & live_next & ~alloc_vec;
      failed_q <= failing & ~entry_drop;
      drop_valid_q <= drop_found;
      if (drop_found) begin
        drop_line_q <= drop_line;
      end
    end
  end

  assign entry_owned       = owned_q & ~failed_q;
  assign entry_failing     = failing;
  assign entry_failed      = failed_q;
  assign slot_reserved     = probe_out_q;
  assign sb_err_drop_valid = drop_valid_q;
  assign sb_err_drop_line  = drop_line_q;

endmodule
