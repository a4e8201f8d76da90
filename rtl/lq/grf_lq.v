// ============================================================================
// grf_lq.v : load queue
// ============================================================================

module grf_lq (
    clk,
    rst_n,
    core_ld_alloc_valid,
    core_ld_alloc_rob,
    core_st_alloc_valid,
    core_st_alloc_type,
    core_st_alloc_pos,
    core_st_alloc_aq,
    core_st_alloc_fence_pred,
    core_st_alloc_fence_succ,
    core_st_alloc_fence_tso,
    sq_ssn_next,
    lsu_lq_free,
    lsu_lq_tail,
    core_ld_issue_valid,
    core_ld_issue_lq_idx,
    core_ld_issue_addr,
    core_ld_issue_size,
    core_ld_issue_signed,
    core_ld_issue_device,
    core_retire_ld,
    core_rob_head,
    core_flush_valid,
    core_flush_rob,
    lsu_ld_cpl_valid,
    lsu_ld_cpl_rob,
    lsu_ld_cpl_exc,
    lsu_squash_valid,
    lsu_squash_rob,
    lq_ld_valid_s0,
    lq_ld_idx_s0,
    lq_ld_rob_s0,
    lq_ld_addr_s0,
    lq_ld_size_s0,
    lq_ld_signed_s0,
    lq_ld_ptr_s0,
    lq_ld_way_known_s0,
    lq_ld_way_s0,
    lq_ld_oldest_s0,
    dp_ld_res_valid_s3,
    dp_ld_res_idx_s3,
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
    sb_ssn_oldest,
    sb_ssn_any,
    sq_noaddr_ssn,
    sq_noaddr_any,
    sq_atomic_ssn,
    sq_atomic_any,
    sq_flush_valid,
    sq_flush_ssn,
    sq_st_issued_valid,
    sq_st_issued_dw_addr,
    sq_st_issued_mask,
    sq_st_issued_ssn,
    dp_lost_valid,
    dp_lost_line,
    dp_lost_kind,
    dp_snp_line_valid_m1,
    dp_snp_line_m1,
    dp_snp_line_valid_m2,
    dp_snp_line_m2,
    dp_vicq_valid_m1,
    dp_vicq_set_m1,
    lq_rrb_valid,
    lq_rrb_held,
    lq_rrb_line,
    lq_rrb_way,
    lq_rrb_ptr,
    rrb_lq_grant,
    rrb_group_full,
    sb_bound_valid,
    sb_bound_ssn,
    lq_rrbq_valid,
    lq_rrbq_line,
    lq_rrbq_ptr,
    sq_rrbq_ok,
    sb_rrbq_ok,
    regs_mode_active,
    regs_mode_pending,
    regs_en_rrb,
    regs_en_clkgate,
    lq_dev_valid,
    lq_dev_idx,
    lq_dev_addr,
    lq_dev_size,
    lq_dev_signed,
    lq_dev_rob,
    lq_dev_ptr,
    atom_dev_ready,
    atom_dev_done_valid,
    atom_dev_done_idx,
    atom_dev_done_exc,
    lq_dev_kill,
    lq_ev_load,
    lq_ev_snp_squash,
    lq_clk_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_LQ_ENTRIES;
  localparam integer IDX_W = GRF_LQ_IDX_W;
  localparam integer CNT_W = GRF_LQ_CNT_W;
  localparam integer ROB_W = GRF_ROB_TAG_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer PA_W = GRF_PA_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer DW_W = GRF_DW_ADDR_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer SET_W = GRF_SET_W;
  localparam integer SQ_W = GRF_SQ_IDX_W;
  localparam integer MSHR_W = GRF_MSHR_IDX_W;

  input clk;
  input rst_n;

  // allocation
  input [1:0] core_ld_alloc_valid;
  input [2*ROB_W-1:0] core_ld_alloc_rob;
  input core_st_alloc_valid;
  input [2:0] core_st_alloc_type;
  input [1:0] core_st_alloc_pos;
  input core_st_alloc_aq;
  input [3:0] core_st_alloc_fence_pred;
  input [3:0] core_st_alloc_fence_succ;
  input core_st_alloc_fence_tso;
  input [SSN_W-1:0] sq_ssn_next;
  output [CNT_W-1:0] lsu_lq_free;
  output [IDX_W-1:0] lsu_lq_tail;

  // issue
  input [1:0] core_ld_issue_valid;
  input [2*IDX_W-1:0] core_ld_issue_lq_idx;
  input [2*PA_W-1:0] core_ld_issue_addr;
  input [3:0] core_ld_issue_size;
  input [1:0] core_ld_issue_signed;
  input [1:0] core_ld_issue_device;

  // retire, flush, completion and squash
  input [1:0] core_retire_ld;
  input [ROB_W-1:0] core_rob_head;
  input core_flush_valid;
  input [ROB_W-1:0] core_flush_rob;
  output [1:0] lsu_ld_cpl_valid;
  output [2*ROB_W-1:0] lsu_ld_cpl_rob;
  output [3:0] lsu_ld_cpl_exc;
  output lsu_squash_valid;
  output [ROB_W-1:0] lsu_squash_rob;

  // load pipes
  output [1:0] lq_ld_valid_s0;
  output [2*IDX_W-1:0] lq_ld_idx_s0;
  output [2*ROB_W-1:0] lq_ld_rob_s0;
  output [2*PA_W-1:0] lq_ld_addr_s0;
  output [3:0] lq_ld_size_s0;
  output [1:0] lq_ld_signed_s0;
  output [2*SSN_W-1:0] lq_ld_ptr_s0;
  output [1:0] lq_ld_way_known_s0;
  output [2*WAY_W-1:0] lq_ld_way_s0;
  output [1:0] lq_ld_oldest_s0;
  input [1:0] dp_ld_res_valid_s3;
  input [2*IDX_W-1:0] dp_ld_res_idx_s3;
  input [3:0] dp_ld_res_kind_s3;
  input [5:0] dp_ld_res_cause_s3;
  input [3:0] dp_ld_res_exc_s3;
  input [2*WAY_W-1:0] dp_ld_res_way_s3;
  input [2*MSHR_W-1:0] dp_ld_res_mshr_s3;
  input [2*SQ_W-1:0] dp_ld_res_sq_idx_s3;
  input [1:0] dp_ld_res_fwd_s3;
  input [2*SSN_W-1:0] dp_ld_res_fwd_ssn_s3;
  input [1:0] dp_ld_res_hit_s3;

  // wake-ups
  input sq_leave_valid;
  input [SQ_W-1:0] sq_leave_idx;
  input sq_stdata_valid;
  input [SQ_W-1:0] sq_stdata_idx;
  input mshr_free_valid;
  input dp_fill_valid;
  input [MSHR_W-1:0] dp_fill_mshr;
  input mshr_err_valid;
  input [MSHR_W-1:0] mshr_err_idx;

  // store sequence
  input [SSN_W-1:0] sb_ssn_oldest;
  input sb_ssn_any;
  input [SSN_W-1:0] sq_noaddr_ssn;
  input sq_noaddr_any;
  input [SSN_W-1:0] sq_atomic_ssn;
  input sq_atomic_any;
  input sq_flush_valid;
  input [SSN_W-1:0] sq_flush_ssn;
  input sq_st_issued_valid;
  input [DW_W-1:0] sq_st_issued_dw_addr;
  input [7:0] sq_st_issued_mask;
  input [SSN_W-1:0] sq_st_issued_ssn;

  // line loss and lines in the maintenance pipe
  input dp_lost_valid;
  input [LINE_W-1:0] dp_lost_line;
  input [1:0] dp_lost_kind;
  input dp_snp_line_valid_m1;
  input [LINE_W-1:0] dp_snp_line_m1;
  input dp_snp_line_valid_m2;
  input [LINE_W-1:0] dp_snp_line_m2;
  input dp_vicq_valid_m1;
  input [SET_W-1:0] dp_vicq_set_m1;

  // request reorder buffer
  output lq_rrb_valid;
  output lq_rrb_held;
  output [LINE_W-1:0] lq_rrb_line;
  output [WAY_W-1:0] lq_rrb_way;
  output [SSN_W-1:0] lq_rrb_ptr;
  input rrb_lq_grant;
  input rrb_group_full;
  input sb_bound_valid;
  input [SSN_W-1:0] sb_bound_ssn;
  output lq_rrbq_valid;
  output [LINE_W-1:0] lq_rrbq_line;
  output [SSN_W-1:0] lq_rrbq_ptr;
  input sq_rrbq_ok;
  input sb_rrbq_ok;

  // registers
  input [1:0] regs_mode_active;
  input regs_mode_pending;
  input regs_en_rrb;
  input regs_en_clkgate;

  // device path
  output lq_dev_valid;
  output [IDX_W-1:0] lq_dev_idx;
  output [PA_W-1:0] lq_dev_addr;
  output [1:0] lq_dev_size;
  output lq_dev_signed;
  output [ROB_W-1:0] lq_dev_rob;
  output [SSN_W-1:0] lq_dev_ptr;
  input atom_dev_ready;
  input atom_dev_done_valid;
  input [IDX_W-1:0] atom_dev_done_idx;
  input [1:0] atom_dev_done_exc;
  output lq_dev_kill;

  // events and power
  output [1:0] lq_ev_load;
  output lq_ev_snp_squash;
  output lq_clk_gated;

  // --------------------------------------------------------------------------
  // Shared entry views
  // --------------------------------------------------------------------------

  wire [IDX_W-1:0] head;
  wire [ENTRIES-1:0] from_head;
  wire [ENTRIES-1:0] entry_valid;
  wire [ENTRIES-1:0] entry_alloc;
  wire [ENTRIES-1:0] entry_retire;
  wire [ENTRIES-1:0] entry_remove;
  wire [ENTRIES*IDX_W-1:0] entry_age;
  wire [ENTRIES*ROB_W-1:0] entry_rob;
  wire [ENTRIES*SSN_W-1:0] entry_ptr;
  wire [ENTRIES-1:0] entry_wr_ok;
  wire [ENTRIES-1:0] entry_wr_open;
  wire [ENTRIES-1:0] entry_rr_ok;
  wire [ENTRIES*PA_W-1:0] entry_addr;
  wire [ENTRIES*2-1:0] entry_size;
  wire [ENTRIES-1:0] entry_signed;
  wire [ENTRIES-1:0] entry_issued;
  wire [ENTRIES-1:0] entry_unperf;
  wire [ENTRIES-1:0] entry_ready;
  wire [ENTRIES-1:0] entry_dev_wait;
  wire [ENTRIES-1:0] entry_perf_open;
  wire [ENTRIES-1:0] entry_cpl_tso;
  wire [ENTRIES-1:0] entry_cpl_wmo;
  wire [ENTRIES-1:0] entry_rrb_elig;
  wire [ENTRIES-1:0] entry_squash_cand;
  wire [ENTRIES-1:0] entry_mark_snp;
  wire [ENTRIES*2-1:0] entry_exc;
  wire [ENTRIES-1:0] entry_way_known;
  wire [ENTRIES*WAY_W-1:0] entry_way;
  wire [ENTRIES-1:0] lost_hit;
  wire [ENTRIES-1:0] store_hit;
  wire [ENTRIES-1:0] same_line_block;
  wire [ENTRIES-1:0] sqb_mask;
  wire [ENTRIES-1:0] sel_pick;
  wire [ENTRIES-1:0] cpl_set;
  wire [ENTRIES-1:0] dev_done;
  wire [1:0] dev_done_exc;
  wire [1:0] port_room;
  wire [2*ENTRIES-1:0] result_entry;
  wire oldest_unperf_any;
  wire [IDX_W-1:0] oldest_unperf_idx;

  wire mode_tso = (regs_mode_active != GRF_MODE_RVWMO);

  // --------------------------------------------------------------------------
  // Flush register
  // --------------------------------------------------------------------------

  // The flush is applied one cycle after the port, in the same cycle as in
  // the SQ and the load pipes.
  reg flush_valid_q;
  reg [ROB_W-1:0] flush_rob_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
      flush_rob_q   <= {ROB_W{1'b0}};
    end else begin
      flush_valid_q <= core_flush_valid;
      flush_rob_q   <= core_flush_rob;
    end
  end

  // --------------------------------------------------------------------------
  // Retire register
  // --------------------------------------------------------------------------

  // Retirement is applied one cycle after the port. It only frees entries,
  // so the free count and the barriers lag by a cycle, and core_retire_ld
  // stays off the count and barrier adders.
  reg [1:0] retire_ld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_ld_q <= 2'b00;
    end else begin
      retire_ld_q <= core_retire_ld;
    end
  end

  // --------------------------------------------------------------------------
  // Issue checks
  // --------------------------------------------------------------------------

  wire [1:0] issue_misaligned;
  wire [1:0] issue_direct;

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_issue
      wire [2:0] offset = core_ld_issue_addr[port*PA_W+:3];
      wire [1:0] size = core_ld_issue_size[port*2+:2];
      wire [IDX_W-1:0] idx = core_ld_issue_lq_idx[port*IDX_W+:IDX_W];

      assign issue_misaligned[port] = ((size == GRF_SIZE_H) && (offset == 3'd7)) ||
                                      ((size == GRF_SIZE_W) && (offset > 3'd4)) ||
                                      ((size == GRF_SIZE_D) && (offset != 3'd0));

      // Only a load allocated in an earlier cycle goes straight into a pipe.
      assign issue_direct[port] = core_ld_issue_valid[port] && !core_ld_issue_device[port] &&
                                  !issue_misaligned[port] && entry_valid[idx] && !sqb_mask[idx];
    end
  endgenerate

  // The entry states take the issue one cycle after the port, from these
  // registers, with the pipe choice made in the issue cycle. A load that
  // went into a pipe then reaches ST_PIPE in its s2, and one that did not
  // can be replayed from the second cycle after its issue.
  reg [1:0] issue_valid_q;
  reg [2*IDX_W-1:0] issue_idx_q;
  reg [1:0] issue_device_q;
  reg [1:0] issue_misaligned_q;
  reg [1:0] issue_bypass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q      <= 2'b00;
      issue_idx_q        <= {2 * IDX_W{1'b0}};
      issue_device_q     <= 2'b00;
      issue_misaligned_q <= 2'b00;
      issue_bypass_q     <= 2'b00;
    end else begin
      issue_valid_q      <= core_ld_issue_valid;
      issue_idx_q        <= core_ld_issue_lq_idx;
      issue_device_q     <= core_ld_issue_device;
      issue_misaligned_q <= issue_misaligned;
      issue_bypass_q     <= port_room & issue_direct;
    end
  end

  // --------------------------------------------------------------------------
  // Parts
  // --------------------------------------------------------------------------

  grf_lq_alloc u_alloc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .core_ld_alloc_valid     (core_ld_alloc_valid),
      .core_ld_alloc_rob       (core_ld_alloc_rob),
      .core_st_alloc_valid     (core_st_alloc_valid),
      .core_st_alloc_type      (core_st_alloc_type),
      .core_st_alloc_pos       (core_st_alloc_pos),
      .core_st_alloc_aq        (core_st_alloc_aq),
      .core_st_alloc_fence_pred(core_st_alloc_fence_pred),
      .core_st_alloc_fence_succ(core_st_alloc_fence_succ),
      .core_st_alloc_fence_tso (core_st_alloc_fence_tso),
      .sq_ssn_next             (sq_ssn_next),
      .retire_ld               (retire_ld_q),
      .flush_valid             (flush_valid_q),
      .flush_rob               (flush_rob_q),
      .sq_flush_valid          (sq_flush_valid),
      .sq_flush_ssn            (sq_flush_ssn),
      .sb_ssn_oldest           (sb_ssn_oldest),
      .sb_ssn_any              (sb_ssn_any),
      .regs_mode_active        (regs_mode_active),
      .regs_mode_pending       (regs_mode_pending),
      .oldest_unperf_any       (oldest_unperf_any),
      .oldest_unperf_idx       (oldest_unperf_idx),
      .lsu_lq_free             (lsu_lq_free),
      .lsu_lq_tail             (lsu_lq_tail),
      .head                    (head),
      .from_head               (from_head),
      .entry_valid             (entry_valid),
      .entry_alloc             (entry_alloc),
      .entry_retire            (entry_retire),
      .entry_remove            (entry_remove),
      .entry_age               (entry_age),
      .entry_rob               (entry_rob),
      .entry_ptr               (entry_ptr),
      .entry_wr_ok             (entry_wr_ok),
      .entry_wr_open           (entry_wr_open),
      .entry_rr_ok             (entry_rr_ok)
  );

  grf_lq_cam u_cam (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_en_clkgate     (regs_en_clkgate),
      .core_ld_alloc_valid (core_ld_alloc_valid),
      .core_ld_issue_valid (core_ld_issue_valid),
      .core_ld_issue_lq_idx(core_ld_issue_lq_idx),
      .core_ld_issue_addr  (core_ld_issue_addr),
      .core_ld_issue_size  (core_ld_issue_size),
      .core_ld_issue_signed(core_ld_issue_signed),
      .core_ld_issue_device(core_ld_issue_device),
      .entry_valid         (entry_valid),
      .entry_issued        (entry_issued),
      .entry_unperf        (entry_unperf),
      .entry_age           (entry_age),
      .dp_lost_line        (dp_lost_line),
      .sq_st_issued_dw_addr(sq_st_issued_dw_addr),
      .sq_st_issued_mask   (sq_st_issued_mask),
      .entry_addr          (entry_addr),
      .entry_size          (entry_size),
      .entry_signed        (entry_signed),
      .lost_hit            (lost_hit),
      .store_hit           (store_hit),
      .same_line_block     (same_line_block),
      .lq_clk_gated        (lq_clk_gated)
  );

  grf_lq_state u_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode_tso            (mode_tso),
      .from_head           (from_head),
      .entry_valid         (entry_valid),
      .entry_alloc         (entry_alloc),
      .tail                (lsu_lq_tail),
      .entry_retire        (entry_retire),
      .entry_remove        (entry_remove),
      .entry_ptr           (entry_ptr),
      .entry_wr_ok         (entry_wr_ok),
      .entry_rr_ok         (entry_rr_ok),
      .issue_valid         (issue_valid_q),
      .issue_idx           (issue_idx_q),
      .issue_device        (issue_device_q),
      .issue_misaligned    (issue_misaligned_q),
      .issue_bypass        (issue_bypass_q),
      .sel_pick            (sel_pick),
      .result_entry        (result_entry),
      .dp_ld_res_kind_s3   (dp_ld_res_kind_s3),
      .dp_ld_res_cause_s3  (dp_ld_res_cause_s3),
      .dp_ld_res_exc_s3    (dp_ld_res_exc_s3),
      .dp_ld_res_way_s3    (dp_ld_res_way_s3),
      .dp_ld_res_mshr_s3   (dp_ld_res_mshr_s3),
      .dp_ld_res_sq_idx_s3 (dp_ld_res_sq_idx_s3),
      .dp_ld_res_fwd_s3    (dp_ld_res_fwd_s3),
      .dp_ld_res_fwd_ssn_s3(dp_ld_res_fwd_ssn_s3),
      .dp_ld_res_hit_s3    (dp_ld_res_hit_s3),
      .sq_leave_valid      (sq_leave_valid),
      .sq_leave_idx        (sq_leave_idx),
      .sq_stdata_valid     (sq_stdata_valid),
      .sq_stdata_idx       (sq_stdata_idx),
      .mshr_free_valid     (mshr_free_valid),
      .dp_fill_valid       (dp_fill_valid),
      .dp_fill_mshr        (dp_fill_mshr),
      .mshr_err_valid      (mshr_err_valid),
      .mshr_err_idx        (mshr_err_idx),
      .sq_st_issued_valid  (sq_st_issued_valid),
      .sq_st_issued_ssn    (sq_st_issued_ssn),
      .store_hit           (store_hit),
      .dp_lost_valid       (dp_lost_valid),
      .dp_lost_kind        (dp_lost_kind),
      .lost_hit            (lost_hit),
      .same_line_block     (same_line_block),
      .dev_done            (dev_done),
      .dev_done_exc        (dev_done_exc),
      .cpl_set             (cpl_set),
      .entry_issued        (entry_issued),
      .entry_unperf        (entry_unperf),
      .entry_ready         (entry_ready),
      .entry_dev_wait      (entry_dev_wait),
      .entry_perf_open     (entry_perf_open),
      .entry_cpl_tso       (entry_cpl_tso),
      .entry_cpl_wmo       (entry_cpl_wmo),
      .entry_rrb_elig      (entry_rrb_elig),
      .entry_squash_cand   (entry_squash_cand),
      .entry_mark_snp      (entry_mark_snp),
      .entry_exc           (entry_exc),
      .entry_way_known     (entry_way_known),
      .entry_way           (entry_way),
      .oldest_unperf_any   (oldest_unperf_any),
      .oldest_unperf_idx   (oldest_unperf_idx)
  );

  grf_lq_sel u_sel (
      .clk                 (clk),
      .rst_n               (rst_n),
      .from_head           (from_head),
      .entry_ready         (entry_ready & ~sqb_mask),
      .entry_remove        (entry_remove),
      .entry_rob           (entry_rob),
      .entry_ptr           (entry_ptr),
      .entry_addr          (entry_addr),
      .entry_size          (entry_size),
      .entry_signed        (entry_signed),
      .entry_way_known     (entry_way_known),
      .entry_way           (entry_way),
      .issue_direct        (issue_direct),
      .core_ld_issue_lq_idx(core_ld_issue_lq_idx),
      .core_ld_issue_addr  (core_ld_issue_addr),
      .core_ld_issue_size  (core_ld_issue_size),
      .core_ld_issue_signed(core_ld_issue_signed),
      .oldest_unperf_any   (oldest_unperf_any),
      .oldest_unperf_idx   (oldest_unperf_idx),
      .sb_ssn_any          (sb_ssn_any),
      .dp_ld_res_valid_s3  (dp_ld_res_valid_s3),
      .dp_ld_res_idx_s3    (dp_ld_res_idx_s3),
      .lq_ld_valid_s0      (lq_ld_valid_s0),
      .lq_ld_idx_s0        (lq_ld_idx_s0),
      .lq_ld_rob_s0        (lq_ld_rob_s0),
      .lq_ld_addr_s0       (lq_ld_addr_s0),
      .lq_ld_size_s0       (lq_ld_size_s0),
      .lq_ld_signed_s0     (lq_ld_signed_s0),
      .lq_ld_ptr_s0        (lq_ld_ptr_s0),
      .lq_ld_way_known_s0  (lq_ld_way_known_s0),
      .lq_ld_way_s0        (lq_ld_way_s0),
      .lq_ld_oldest_s0     (lq_ld_oldest_s0),
      .sel_pick            (sel_pick),
      .port_room           (port_room),
      .result_entry        (result_entry)
  );

  grf_lq_cpl u_cpl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .head                (head),
      .from_head           (from_head),
      .entry_valid         (entry_valid),
      .entry_retire        (entry_retire),
      .entry_remove        (entry_remove),
      .entry_rob           (entry_rob),
      .entry_ptr           (entry_ptr),
      .entry_addr          (entry_addr),
      .entry_size          (entry_size),
      .entry_signed        (entry_signed),
      .entry_way           (entry_way),
      .entry_exc           (entry_exc),
      .entry_wr_ok         (entry_wr_ok),
      .entry_wr_open       (entry_wr_open),
      .entry_dev_wait      (entry_dev_wait),
      .entry_perf_open     (entry_perf_open),
      .entry_cpl_tso       (entry_cpl_tso),
      .entry_cpl_wmo       (entry_cpl_wmo),
      .entry_rrb_elig      (entry_rrb_elig),
      .entry_squash_cand   (entry_squash_cand),
      .entry_mark_snp      (entry_mark_snp),
      .core_rob_head       (core_rob_head),
      .core_flush_valid    (flush_valid_q),
      .regs_mode_active    (regs_mode_active),
      .regs_mode_pending   (regs_mode_pending),
      .regs_en_rrb         (regs_en_rrb),
      .sq_noaddr_ssn       (sq_noaddr_ssn),
      .sq_noaddr_any       (sq_noaddr_any),
      .sq_atomic_ssn       (sq_atomic_ssn),
      .sq_atomic_any       (sq_atomic_any),
      .rrb_lq_grant        (rrb_lq_grant),
      .rrb_group_full      (rrb_group_full),
      .sb_bound_valid      (sb_bound_valid),
      .sb_bound_ssn        (sb_bound_ssn),
      .sq_rrbq_ok          (sq_rrbq_ok),
      .sb_rrbq_ok          (sb_rrbq_ok),
      .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
      .dp_snp_line_m1      (dp_snp_line_m1),
      .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
      .dp_snp_line_m2      (dp_snp_line_m2),
      .dp_lost_valid       (dp_lost_valid),
      .dp_lost_line        (dp_lost_line),
      .dp_lost_kind        (dp_lost_kind),
      .dp_vicq_valid_m1    (dp_vicq_valid_m1),
      .dp_vicq_set_m1      (dp_vicq_set_m1),
      .atom_dev_ready      (atom_dev_ready),
      .atom_dev_done_valid (atom_dev_done_valid),
      .atom_dev_done_idx   (atom_dev_done_idx),
      .atom_dev_done_exc   (atom_dev_done_exc),
      .lsu_ld_cpl_valid    (lsu_ld_cpl_valid),
      .lsu_ld_cpl_rob      (lsu_ld_cpl_rob),
      .lsu_ld_cpl_exc      (lsu_ld_cpl_exc),
      .lsu_squash_valid    (lsu_squash_valid),
      .lsu_squash_rob      (lsu_squash_rob),
      .lq_rrb_valid        (lq_rrb_valid),
      .lq_rrb_held         (lq_rrb_held),
      .lq_rrb_line         (lq_rrb_line),
      .lq_rrb_way          (lq_rrb_way),
      .lq_rrb_ptr          (lq_rrb_ptr),
      .lq_rrbq_valid       (lq_rrbq_valid),
      .lq_rrbq_line        (lq_rrbq_line),
      .lq_rrbq_ptr         (lq_rrbq_ptr),
      .lq_dev_valid        (lq_dev_valid),
      .lq_dev_idx          (lq_dev_idx),
      .lq_dev_addr         (lq_dev_addr),
      .lq_dev_size         (lq_dev_size),
      .lq_dev_signed       (lq_dev_signed),
      .lq_dev_rob          (lq_dev_rob),
      .lq_dev_ptr          (lq_dev_ptr),
      .lq_ev_load          (lq_ev_load),
      .lq_ev_snp_squash    (lq_ev_snp_squash),
      .sqb_mask            (sqb_mask),
      .cpl_set             (cpl_set),
      .dev_done            (dev_done),
      .dev_done_exc        (dev_done_exc),
      .lq_dev_kill         (lq_dev_kill)
  );

endmodule
