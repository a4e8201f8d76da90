// ============================================================================
// grf_lq_state.v : load entry states, replay wake-up and squash marks
// ============================================================================

module grf_lq_state (
    clk,
    rst_n,
    mode_tso,
    from_head,
    entry_valid,
    entry_alloc,
    tail,
    entry_retire,
    entry_remove,
    entry_ptr,
    entry_wr_ok,
    entry_rr_ok,
    issue_valid,
    issue_idx,
    issue_device,
    issue_misaligned,
    issue_bypass,
    sel_pick,
    result_entry,
    dp_ld_res_kind_s3,
    dp_ld_res_cause_s3,
    dp_ld_res_exc_s3,
    dp_ld_res_way_s3,
    dp_ld_res_mshr_s3,
    dp_ld_res_sq_idx_s3,
    dp_ld_res_fwd_s3,
    dp_ld_res_fwd_ssn_s3,
    dp_ld_res_hit_s3,
    sq_leave_valid,
    sq_leave_idx,
    sq_stdata_valid,
    sq_stdata_idx,
    mshr_free_valid,
    dp_fill_valid,
    dp_fill_mshr,
    mshr_err_valid,
    mshr_err_idx,
    sq_st_issued_valid,
    sq_st_issued_ssn,
    store_hit,
    dp_lost_valid,
    dp_lost_kind,
    lost_hit,
    same_line_block,
    dev_done,
    dev_done_exc,
    cpl_set,
    entry_issued,
    entry_unperf,
    entry_ready,
    entry_dev_wait,
    entry_perf_open,
    entry_cpl_tso,
    entry_cpl_wmo,
    entry_rrb_elig,
    entry_squash_cand,
    entry_mark_snp,
    entry_exc,
    entry_way_known,
    entry_way,
    oldest_unperf_any,
    oldest_unperf_idx
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_LQ_ENTRIES;
  localparam integer IDX_W = GRF_LQ_IDX_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer SQ_W = GRF_SQ_IDX_W;
  localparam integer MSHR_W = GRF_MSHR_IDX_W;
  localparam integer SQ_SLOTS = 1 << SQ_W;
  localparam integer MSHR_SLOTS = 1 << MSHR_W;
  localparam integer TAG_W = (SQ_W > MSHR_W) ? SQ_W : MSHR_W;

  // entry states
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_ALLOC = 3'd1;  // allocated, address not yet issued
  localparam [2:0] ST_READY = 3'd2;  // waits for a pipe
  localparam [2:0] ST_PIPE = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;  // replayed, waits for its wake-up
  localparam [2:0] ST_DEV = 3'd5;  // device load, waits for the device path
  localparam [2:0] ST_PERF = 3'd6;  // performed, not complete
  localparam [2:0] ST_CPL = 3'd7;

  // wake-up kinds
  localparam [1:0] WAKE_LEAVE = 2'd0;
  localparam [1:0] WAKE_DATA = 2'd1;
  localparam [1:0] WAKE_FREE = 2'd2;
  localparam [1:0] WAKE_FILL = 2'd3;

  input clk;
  input rst_n;
  input mode_tso;
  input [ENTRIES-1:0] from_head;

  input [ENTRIES-1:0] entry_valid;
  input [ENTRIES-1:0] entry_alloc;
  input [IDX_W-1:0] tail;
  input [ENTRIES-1:0] entry_retire;
  input [ENTRIES-1:0] entry_remove;
  input [ENTRIES*SSN_W-1:0] entry_ptr;
  input [ENTRIES-1:0] entry_wr_ok;
  input [ENTRIES-1:0] entry_rr_ok;

  input [1:0] issue_valid;
  input [2*IDX_W-1:0] issue_idx;
  input [1:0] issue_device;
  input [1:0] issue_misaligned;
  input [1:0] issue_bypass;
  input [ENTRIES-1:0] sel_pick;

  input [2*ENTRIES-1:0] result_entry;
  input [3:0] dp_ld_res_kind_s3;
  input [5:0] dp_ld_res_cause_s3;
  input [3:0] dp_ld_res_exc_s3;
  input [2*WAY_W-1:0] dp_ld_res_way_s3;
  input [2*MSHR_W-1:0] dp_ld_res_mshr_s3;
  input [2*SQ_W-1:0] dp_ld_res_sq_idx_s3;
  input [1:0] dp_ld_res_fwd_s3;
  input [2*SSN_W-1:0] dp_ld_res_fwd_ssn_s3;
  input [1:0] dp_ld_res_hit_s3;

  input sq_leave_valid;
  input [SQ_W-1:0] sq_leave_idx;
  input sq_stdata_valid;
  input [SQ_W-1:0] sq_stdata_idx;
  input mshr_free_valid;
  input dp_fill_valid;
  input [MSHR_W-1:0] dp_fill_mshr;
  input mshr_err_valid;
  input [MSHR_W-1:0] mshr_err_idx;

  input sq_st_issued_valid;
  input [SSN_W-1:0] sq_st_issued_ssn;
  input [ENTRIES-1:0] store_hit;
  input dp_lost_valid;
  input [1:0] dp_lost_kind;
  input [ENTRIES-1:0] lost_hit;
  input [ENTRIES-1:0] same_line_block;

  input [ENTRIES-1:0] dev_done;
  input [1:0] dev_done_exc;
  input [ENTRIES-1:0] cpl_set;

  output [ENTRIES-1:0] entry_issued;
  output [ENTRIES-1:0] entry_unperf;
  output [ENTRIES-1:0] entry_ready;
  output [ENTRIES-1:0] entry_dev_wait;
  output [ENTRIES-1:0] entry_perf_open;
  output [ENTRIES-1:0] entry_cpl_tso;
  output [ENTRIES-1:0] entry_cpl_wmo;
  output [ENTRIES-1:0] entry_rrb_elig;
  output [ENTRIES-1:0] entry_squash_cand;
  output [ENTRIES-1:0] entry_mark_snp;
  output [ENTRIES*2-1:0] entry_exc;
  output [ENTRIES-1:0] entry_way_known;
  output [ENTRIES*WAY_W-1:0] entry_way;
  output reg oldest_unperf_any;
  output reg [IDX_W-1:0] oldest_unperf_idx;

  function ssn_before;
    input [SSN_W-1:0] first;
    input [SSN_W-1:0] second;
    reg [SSN_W-1:0] distance;
    begin
      distance   = second - first;
      ssn_before = (distance != {SSN_W{1'b0}}) && !distance[SSN_W-1];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Wake-up events and their recent history
  // --------------------------------------------------------------------------

  // A wake-up may arrive while its load is still between the check in s1 or
  // s2 and the result in s3, so a replay cause is also checked against the
  // events of the two cycles before the result. A spurious wake costs one
  // replay and a lost one would hang the load.
  wire [SQ_SLOTS-1:0] leave_now = sq_leave_valid ? ({{(SQ_SLOTS - 1) {1'b0}}, 1'b1} << sq_leave_idx) :
                                                   {SQ_SLOTS{1'b0}};
  wire [SQ_SLOTS-1:0] stdata_now = sq_stdata_valid ?
                                   ({{(SQ_SLOTS - 1) {1'b0}}, 1'b1} << sq_stdata_idx) : {SQ_SLOTS{1'b0}};
  wire [MSHR_SLOTS-1:0] fill_now = dp_fill_valid ?
                                   ({{(MSHR_SLOTS - 1) {1'b0}}, 1'b1} << dp_fill_mshr) : {MSHR_SLOTS{1'b0}};
  wire [MSHR_SLOTS-1:0] err_now = mshr_err_valid ?
                                  ({{(MSHR_SLOTS - 1) {1'b0}}, 1'b1} << mshr_err_idx) : {MSHR_SLOTS{1'b0}};

  reg [SQ_SLOTS-1:0] leave_h1_q;
  reg [SQ_SLOTS-1:0] leave_h2_q;
  reg [SQ_SLOTS-1:0] stdata_h1_q;
  reg [SQ_SLOTS-1:0] stdata_h2_q;
  reg [MSHR_SLOTS-1:0] fill_h1_q;
  reg [MSHR_SLOTS-1:0] fill_h2_q;
  reg [MSHR_SLOTS-1:0] err_h1_q;
  reg [MSHR_SLOTS-1:0] err_h2_q;
  reg [1:0] free_h_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_h1_q  <= {SQ_SLOTS{1'b0}};
      leave_h2_q  <= {SQ_SLOTS{1'b0}};
      stdata_h1_q <= {SQ_SLOTS{1'b0}};
      stdata_h2_q <= {SQ_SLOTS{1'b0}};
      fill_h1_q   <= {MSHR_SLOTS{1'b0}};
      fill_h2_q   <= {MSHR_SLOTS{1'b0}};
      err_h1_q    <= {MSHR_SLOTS{1'b0}};
      err_h2_q    <= {MSHR_SLOTS{1'b0}};
      free_h_q    <= 2'b00;
    end else begin
      leave_h1_q  <= leave_now;
      leave_h2_q  <= leave_h1_q;
      stdata_h1_q <= stdata_now;
      stdata_h2_q <= stdata_h1_q;
      fill_h1_q   <= fill_now;
      fill_h2_q   <= fill_h1_q;
      err_h1_q    <= err_now;
      err_h2_q    <= err_h1_q;
      free_h_q    <= {free_h_q[0], mshr_free_valid};
    end
  end

  wire [SQ_SLOTS-1:0] leave_recent = leave_now | leave_h1_q | leave_h2_q;
  wire [SQ_SLOTS-1:0] stdata_recent = stdata_now | stdata_h1_q | stdata_h2_q | leave_recent;
  wire [MSHR_SLOTS-1:0] fill_recent = fill_now | fill_h1_q | fill_h2_q | err_h1_q | err_h2_q;
  wire free_recent = mshr_free_valid || |free_h_q;

  // --------------------------------------------------------------------------
  // Store issue and line loss
  // --------------------------------------------------------------------------

  wire lost_now = dp_lost_valid && (dp_lost_kind != 2'd2);
  wire lost_snoop = (dp_lost_kind == 2'd1);

  // scans of the next state, registered
  reg [ENTRIES-1:0] older_perf_q;
  reg [ENTRIES-1:0] older_unissued_q;

  wire [ENTRIES-1:0] unperf_scan;
  wire [ENTRIES-1:0] unissued_scan;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [IDX_W-1:0] INDEX = entry;

      reg [2:0] state_q;
      reg [2:0] state_base;
      reg [2:0] state_run;
      reg [2:0] state_next;
      reg [1:0] exc_q;
      reg [1:0] exc_next;
      reg [1:0] wake_q;
      reg [1:0] wake_next;
      reg [TAG_W-1:0] tag_q;
      reg [TAG_W-1:0] tag_next;
      reg way_known_q;
      reg way_known_next;
      reg [WAY_W-1:0] way_q;
      reg [WAY_W-1:0] way_next;
      reg hit_q;
      reg hit_next;
      reg fwd_q;
      reg fwd_next;
      reg [SSN_W-1:0] fwd_ssn_q;
      reg [SSN_W-1:0] fwd_ssn_next;
      reg pipe_vio_q;
      reg pipe_vio_next;
      reg [SSN_W-1:0] pipe_vio_ssn_q;
      reg [SSN_W-1:0] pipe_vio_ssn_next;
      reg pipe_lost_q;
      reg pipe_lost_next;
      reg pipe_snoop_q;
      reg pipe_snoop_next;
      reg vio_q;
      reg lost_q;
      reg snoop_q;

      // registered issue and result ports
      wire issue_0 = issue_valid[0] && (issue_idx[0+:IDX_W] == INDEX);
      wire issue_1 = issue_valid[1] && (issue_idx[IDX_W+:IDX_W] == INDEX);
      wire issue_hit = issue_0 || issue_1;
      wire issue_mis = issue_0 ? issue_misaligned[0] : issue_misaligned[1];
      wire issue_dev = issue_0 ? issue_device[0] : issue_device[1];
      wire issue_direct = issue_0 ? issue_bypass[0] : issue_bypass[1];
      wire issue_taken = issue_hit && (state_q == ST_ALLOC);

      // A load that went straight into a pipe is in s1 while its issue is
      // applied, and is watched for store issues and line losses as in ST_PIPE.
      wire in_pipe = (state_q == ST_PIPE) || (issue_taken && issue_direct);

      wire result_0 = result_entry[entry];
      wire result_1 = result_entry[ENTRIES+entry];
      wire result_hit = result_0 || result_1;
      wire port = result_1;
      wire [1:0] res_kind = dp_ld_res_kind_s3[port*2+:2];
      wire [2:0] res_cause = dp_ld_res_cause_s3[port*3+:3];
      wire [1:0] res_exc = dp_ld_res_exc_s3[port*2+:2];
      wire [WAY_W-1:0] res_way = dp_ld_res_way_s3[port*WAY_W+:WAY_W];
      wire [MSHR_W-1:0] res_mshr = dp_ld_res_mshr_s3[port*MSHR_W+:MSHR_W];
      wire [SQ_W-1:0] res_sq = dp_ld_res_sq_idx_s3[port*SQ_W+:SQ_W];
      wire res_fwd = dp_ld_res_fwd_s3[port];
      wire [SSN_W-1:0] res_fwd_ssn = dp_ld_res_fwd_ssn_s3[port*SSN_W+:SSN_W];
      wire res_line_hit = dp_ld_res_hit_s3[port];
      wire res_done = result_hit && (res_kind == GRF_LDRES_DONE);

      // order conditions
      wire older_perf = older_perf_q[entry];
      wire order_block = older_unissued_q[entry] || same_line_block[entry];
      wire fence_held = !entry_wr_ok[entry] || !entry_rr_ok[entry];
      wire lost_need = mode_tso ? (!older_perf || !entry_wr_ok[entry]) : (order_block || fence_held);
      wire perf_data = ((state_q == ST_PERF) || (state_q == ST_CPL)) && (exc_q == GRF_EXC_NONE);
      wire [SSN_W-1:0] ptr = entry_ptr[entry*SSN_W+:SSN_W];

      // A load is younger than a store when its pointer is at or after the
      // store. It is safe when every byte it took from the SQ came from that
      // store or a younger one, so the recorded SSN is the oldest supplier.
      wire store_younger = !ssn_before(ptr, sq_st_issued_ssn);
      wire store_match = sq_st_issued_valid && store_hit[entry] && store_younger;
      wire safe_now = fwd_q && !ssn_before(fwd_ssn_q, sq_st_issued_ssn);
      wire safe_res_now = res_fwd && !ssn_before(res_fwd_ssn, sq_st_issued_ssn);
      wire safe_res_pipe = res_fwd && !ssn_before(res_fwd_ssn, pipe_vio_ssn_q);
      wire vio_perf = store_match && perf_data && !safe_now;
      wire vio_res = res_done && ((pipe_vio_q && !safe_res_pipe) || (store_match && !safe_res_now));

      wire lost_match = lost_now && lost_hit[entry];
      wire lost_perf = lost_match && (state_q == ST_PERF) && (exc_q == GRF_EXC_NONE) &&
                       (mode_tso || lost_need);
      wire lost_res = res_done && (pipe_lost_q || (lost_match && lost_need));
      wire lost_res_snoop = res_done && ((pipe_lost_q && pipe_snoop_q) ||
                                         (lost_match && lost_need && lost_snoop));

      // ----------------------------------------------------------------------
      // Next state
      // ----------------------------------------------------------------------

      always @(*) begin
        state_base        = state_q;
        exc_next          = exc_q;
        wake_next         = wake_q;
        tag_next          = tag_q;
        way_known_next    = way_known_q;
        way_next          = way_q;
        hit_next          = hit_q;
        fwd_next          = fwd_q;
        fwd_ssn_next      = fwd_ssn_q;
        pipe_vio_next     = pipe_vio_q;
        pipe_vio_ssn_next = pipe_vio_ssn_q;
        pipe_lost_next    = pipe_lost_q;
        pipe_snoop_next   = pipe_snoop_q;

        // A free entry is cleared in every cycle, so an allocation only has
        // to set the state.
        if (state_q == ST_FREE) begin
          exc_next       = GRF_EXC_NONE;
          way_known_next = 1'b0;
          hit_next       = 1'b0;
          fwd_next       = 1'b0;
          pipe_vio_next  = 1'b0;
          pipe_lost_next = 1'b0;
        end

        if (in_pipe) begin
          if (store_match) begin
            pipe_vio_next = 1'b1;
            if (!pipe_vio_q || ssn_before(pipe_vio_ssn_q, sq_st_issued_ssn)) begin
              pipe_vio_ssn_next = sq_st_issued_ssn;
            end
          end
          if (lost_match && lost_need) begin
            pipe_lost_next  = 1'b1;
            pipe_snoop_next = lost_snoop || (pipe_lost_q && pipe_snoop_q);
          end
        end

        case (state_q)
          ST_PIPE: begin
            if (result_hit) begin
              pipe_vio_next  = 1'b0;
              pipe_lost_next = 1'b0;
              case (res_kind)
                GRF_LDRES_DONE: begin
                  state_base   = ST_PERF;
                  hit_next     = res_line_hit;
                  way_next     = res_way;
                  fwd_next     = res_fwd;
                  fwd_ssn_next = res_fwd_ssn;
                end
                GRF_LDRES_FAULT: begin
                  state_base = ST_PERF;
                  exc_next   = (res_exc == GRF_EXC_NONE) ? GRF_EXC_ACCESS : res_exc;
                end
                default: begin
                  state_base = ST_READY;
                  if (res_cause != GRF_RPL_BANK) way_known_next = 1'b0;
                  case (res_cause)
                    GRF_RPL_WAY: begin
                      way_known_next = 1'b1;
                      way_next       = res_way;
                    end
                    GRF_RPL_PARTIAL: begin
                      if (!leave_recent[res_sq]) begin
                        state_base = ST_WAIT;
                        wake_next  = WAKE_LEAVE;
                        tag_next   = res_sq;
                      end
                    end
                    GRF_RPL_STDATA: begin
                      if (!stdata_recent[res_sq]) begin
                        state_base = ST_WAIT;
                        wake_next  = WAKE_DATA;
                        tag_next   = res_sq;
                      end
                    end
                    GRF_RPL_MSHR_FULL: begin
                      if (!free_recent) begin
                        state_base = ST_WAIT;
                        wake_next  = WAKE_FREE;
                      end
                    end
                    GRF_RPL_FILL: begin
                      if (err_now[res_mshr]) begin
                        state_base = ST_PERF;
                        exc_next   = GRF_EXC_ACCESS;
                      end else if (!fill_recent[res_mshr]) begin
                        state_base = ST_WAIT;
                        wake_next  = WAKE_FILL;
                        tag_next   = {{(TAG_W - MSHR_W) {1'b0}}, res_mshr};
                      end
                    end
                    default: ;
                  endcase
                end
              endcase
            end
          end

          ST_WAIT: begin
            case (wake_q)
              WAKE_LEAVE: if (leave_now[tag_q[SQ_W-1:0]]) state_base = ST_READY;
              WAKE_DATA: begin
                if (stdata_now[tag_q[SQ_W-1:0]] || leave_now[tag_q[SQ_W-1:0]]) begin
                  state_base = ST_READY;
                end
              end
              WAKE_FREE:  if (mshr_free_valid) state_base = ST_READY;
              default: begin
                if (err_now[tag_q[MSHR_W-1:0]]) begin
                  state_base = ST_PERF;
                  exc_next   = GRF_EXC_ACCESS;
                end else if (fill_now[tag_q[MSHR_W-1:0]]) begin
                  state_base = ST_READY;
                end
              end
            endcase
          end

          ST_DEV: begin
            if (dev_done[entry]) begin
              state_base = ST_PERF;
              exc_next   = dev_done_exc;
            end
          end

          default: ;
        endcase

        // An issue finds the entry allocated and in none of the states above,
        // so it only sets the state and the exception
        if (issue_taken) begin
          if (issue_mis) begin
            state_base = ST_PERF;
            exc_next   = GRF_EXC_MISALIGN;
          end else if (issue_dev) begin
            state_base = ST_DEV;
          end else if (issue_direct) begin
            state_base = ST_PIPE;
          end else begin
            state_base = ST_READY;
          end
        end
      end

      // Moves into the pipe and into completion change neither the issued nor
      // the performed view, so they are added after the scans take the state.
      always @(*) begin
        state_run = state_base;
        if ((state_q == ST_READY) && sel_pick[entry]) state_run = ST_PIPE;
        if ((state_q == ST_PERF) && cpl_set[entry]) state_run = ST_CPL;
      end

      // Only a free entry is allocated, and it is neither retired nor
      // removed, so the allocation enters at the last select.
      always @(*) begin
        state_next = state_run;
        if (entry_remove[entry] || entry_retire[entry]) state_next = ST_FREE;
        if (state_q == ST_FREE) state_next = entry_alloc[entry] ? ST_ALLOC : ST_FREE;
      end

      // ----------------------------------------------------------------------
      // Registers
      // ----------------------------------------------------------------------

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q        <= ST_FREE;
          exc_q          <= GRF_EXC_NONE;
          wake_q         <= WAKE_LEAVE;
          tag_q          <= {TAG_W{1'b0}};
          way_known_q    <= 1'b0;
          way_q          <= {WAY_W{1'b0}};
          hit_q          <= 1'b0;
          fwd_q          <= 1'b0;
          fwd_ssn_q      <= {SSN_W{1'b0}};
          pipe_vio_q     <= 1'b0;
          pipe_vio_ssn_q <= {SSN_W{1'b0}};
          pipe_lost_q    <= 1'b0;
          pipe_snoop_q   <= 1'b0;
          vio_q          <= 1'b0;
          lost_q         <= 1'b0;
          snoop_q        <= 1'b0;
        end else begin
          state_q        <= state_next;
          exc_q          <= exc_next;
          wake_q         <= wake_next;
          tag_q          <= tag_next;
          way_known_q    <= way_known_next;
          way_q          <= way_next;
          hit_q          <= hit_next;
          fwd_q          <= fwd_next;
          fwd_ssn_q      <= fwd_ssn_next;
          pipe_vio_q     <= pipe_vio_next;
          pipe_vio_ssn_q <= pipe_vio_ssn_next;
          pipe_lost_q    <= pipe_lost_next;
          pipe_snoop_q   <= pipe_snoop_next;
          if (!entry_valid[entry]) begin
            vio_q   <= 1'b0;
            lost_q  <= 1'b0;
            snoop_q <= 1'b0;
          end else begin
            vio_q   <= vio_q || vio_perf || vio_res;
            lost_q  <= lost_q || lost_perf || lost_res;
            snoop_q <= snoop_q || (lost_perf && lost_snoop) || lost_res_snoop;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Views
      // ----------------------------------------------------------------------

      wire marked = vio_q || lost_q;
      wire order_tso = older_perf && entry_wr_ok[entry];
      wire order_wmo = !order_block && entry_rr_ok[entry] && entry_wr_ok[entry];
      wire cpl_base = (state_q == ST_PERF) && !marked;
      wire cpl_exc = (exc_q != GRF_EXC_NONE);

      // The scans take the issued and performed views of the next state,
      // formed from their causes, because the encoded state hides that
      // wake-ups, replays and the choice of pipe change neither view. An
      // issue of this cycle is left out, so a load counts as unissued, and a
      // misaligned one as unperformed, for one cycle more. That only delays
      // younger loads and keeps the core's issue port off the scans.
      wire res_perf = result_hit && ((res_kind == GRF_LDRES_DONE) ||
                                     (res_kind == GRF_LDRES_FAULT) ||
                                     ((res_cause == GRF_RPL_FILL) && err_now[res_mshr]));
      wire wait_perf = (wake_q == WAKE_FILL) && err_now[tag_q[MSHR_W-1:0]];
      wire perf_scan = (state_q == ST_PERF) || (state_q == ST_CPL) ||
                       ((state_q == ST_PIPE) && res_perf) ||
                       ((state_q == ST_WAIT) && wait_perf) ||
                       ((state_q == ST_DEV) && dev_done[entry]);

      // The loads allocated in this cycle are added after the scans. They are
      // younger than every other entry, so they change only the oldest
      // unperformed load, and only when no other load is unperformed.
      assign unperf_scan[entry] = (state_q != ST_FREE) && !perf_scan;
      // A load allocated in this cycle is left out of the unissued view. It is
      // younger than every other entry, and the loads allocated with it cannot
      // complete before the view has been taken again.
      assign unissued_scan[entry] = (state_q == ST_ALLOC);

      assign entry_issued[entry] = (state_q != ST_FREE) && (state_q != ST_ALLOC);
      assign entry_unperf[entry] = (state_q != ST_FREE) && (state_q != ST_PERF) && (state_q != ST_CPL);
      assign entry_ready[entry] = (state_q == ST_READY);
      assign entry_dev_wait[entry] = (state_q == ST_DEV);
      assign entry_perf_open[entry] = (state_q == ST_PERF) && !marked;
      assign entry_cpl_tso[entry] = cpl_base && (cpl_exc || order_tso);
      assign entry_cpl_wmo[entry] = cpl_base && (cpl_exc || order_wmo);
      assign entry_rrb_elig[entry] = (state_q == ST_PERF) && !marked && (exc_q == GRF_EXC_NONE) &&
                                     hit_q && older_perf && !entry_wr_ok[entry];

      // A line-loss mark on a load that completed in the same cycle is
      // dropped: the completion was decided on the state before the loss.
      assign entry_squash_cand[entry] = entry_valid[entry] &&
                                        (vio_q || (lost_q && (state_q != ST_CPL)));
      assign entry_mark_snp[entry] = snoop_q;
      assign entry_exc[entry*2+:2] = exc_q;
      assign entry_way_known[entry] = way_known_q;
      assign entry_way[entry*WAY_W+:WAY_W] = way_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Order scans
  // --------------------------------------------------------------------------

  // The scans run on the views of the next state before retirement and
  // flush, from the present head. A retiring load has performed and a removed one is younger
  // than every load that stays, so neither changes the view of a survivor.
  // When the oldest unperformed load is a removed one, no survivor is
  // unperformed.
  wire [ENTRIES-1:0] older_unperf_scan;
  wire [ENTRIES-1:0] older_unissued_scan;

  grf_lq_older u_older_unperf (
      .request(unperf_scan),
      .from_head(from_head),
      .older(older_unperf_scan)
  );

  grf_lq_older u_older_unissued (
      .request(unissued_scan),
      .from_head(from_head),
      .older(older_unissued_scan)
  );

  wire [ENTRIES-1:0] oldest_unperf = unperf_scan & ~older_unperf_scan;
  wire unperf_left = |(unperf_scan & ~entry_remove);
  wire [ENTRIES-1:0] tail_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << tail;

  // The oldest unperformed load is kept one-hot and encoded behind the
  // register, so that the encoder is not in series with the scan.
  reg [ENTRIES-1:0] oldest_unperf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_perf_q      <= {ENTRIES{1'b1}};
      older_unissued_q  <= {ENTRIES{1'b0}};
      oldest_unperf_any <= 1'b0;
      oldest_unperf_q   <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
    end else begin
      older_perf_q      <= ~older_unperf_scan;
      older_unissued_q  <= older_unissued_scan;
      oldest_unperf_any <= unperf_left || |entry_alloc;
      oldest_unperf_q   <= unperf_left ? oldest_unperf : tail_onehot;
    end
  end

  integer scan;
  always @(*) begin
    oldest_unperf_idx = {IDX_W{1'b0}};
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (oldest_unperf_q[scan]) oldest_unperf_idx = oldest_unperf_idx | scan[IDX_W-1:0];
    end
  end

endmodule
