// ============================================================================
// tb_grf_lq.sv : load queue testbench with a transaction model
// ============================================================================

module tb_grf_lq;

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam int N = GRF_LQ_ENTRIES;
  localparam int IW = GRF_LQ_IDX_W;
  localparam int SQ_N = GRF_SQ_ENTRIES;
  localparam int SQW = GRF_SQ_IDX_W;
  localparam int MW = GRF_MSHR_IDX_W;
  localparam int ROB_LIMIT = 100;
  localparam int WATCHDOG = 4000;
  localparam int SQUASH_SLACK = 6;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n;

  logic [1:0] core_ld_alloc_valid;
  logic [15:0] core_ld_alloc_rob;
  logic core_st_alloc_valid;
  logic [2:0] core_st_alloc_type;
  logic [1:0] core_st_alloc_pos;
  logic core_st_alloc_aq;
  logic [3:0] core_st_alloc_fence_pred;
  logic [3:0] core_st_alloc_fence_succ;
  logic core_st_alloc_fence_tso;
  logic [7:0] sq_ssn_next;
  logic [GRF_LQ_CNT_W-1:0] lsu_lq_free;
  logic [IW-1:0] lsu_lq_tail;
  logic [1:0] core_ld_issue_valid;
  logic [2*IW-1:0] core_ld_issue_lq_idx;
  logic [87:0] core_ld_issue_addr;
  logic [3:0] core_ld_issue_size;
  logic [1:0] core_ld_issue_signed;
  logic [1:0] core_ld_issue_device;
  logic [1:0] core_retire_ld;
  logic [7:0] core_rob_head;
  logic core_flush_valid;
  logic [7:0] core_flush_rob;
  logic [1:0] lsu_ld_cpl_valid;
  logic [15:0] lsu_ld_cpl_rob;
  logic [3:0] lsu_ld_cpl_exc;
  logic lsu_squash_valid;
  logic [7:0] lsu_squash_rob;
  logic [1:0] lq_ld_valid_s0;
  logic [2*IW-1:0] lq_ld_idx_s0;
  logic [15:0] lq_ld_rob_s0;
  logic [87:0] lq_ld_addr_s0;
  logic [3:0] lq_ld_size_s0;
  logic [1:0] lq_ld_signed_s0;
  logic [15:0] lq_ld_ptr_s0;
  logic [1:0] lq_ld_way_known_s0;
  logic [5:0] lq_ld_way_s0;
  logic [1:0] lq_ld_oldest_s0;
  logic [1:0] dp_ld_res_valid_s3;
  logic [2*IW-1:0] dp_ld_res_idx_s3;
  logic [3:0] dp_ld_res_kind_s3;
  logic [5:0] dp_ld_res_cause_s3;
  logic [3:0] dp_ld_res_exc_s3;
  logic [5:0] dp_ld_res_way_s3;
  logic [2*MW-1:0] dp_ld_res_mshr_s3;
  logic [2*SQW-1:0] dp_ld_res_sq_idx_s3;
  logic [1:0] dp_ld_res_fwd_s3;
  logic [15:0] dp_ld_res_fwd_ssn_s3;
  logic [1:0] dp_ld_res_hit_s3;
  logic sq_leave_valid;
  logic [SQW-1:0] sq_leave_idx;
  logic sq_stdata_valid;
  logic [SQW-1:0] sq_stdata_idx;
  logic mshr_free_valid;
  logic dp_fill_valid;
  logic [MW-1:0] dp_fill_mshr;
  logic mshr_err_valid;
  logic [MW-1:0] mshr_err_idx;
  logic [7:0] sb_ssn_oldest;
  logic sb_ssn_any;
  logic [7:0] sq_noaddr_ssn;
  logic sq_noaddr_any;
  logic [7:0] sq_atomic_ssn;
  logic sq_atomic_any;
  logic sq_flush_valid;
  logic [7:0] sq_flush_ssn;
  logic sq_st_issued_valid;
  logic [40:0] sq_st_issued_dw_addr;
  logic [7:0] sq_st_issued_mask;
  logic [7:0] sq_st_issued_ssn;
  logic dp_lost_valid;
  logic [37:0] dp_lost_line;
  logic [1:0] dp_lost_kind;
  logic dp_snp_line_valid_m1;
  logic [37:0] dp_snp_line_m1;
  logic dp_snp_line_valid_m2;
  logic [37:0] dp_snp_line_m2;
  logic dp_vicq_valid_m1;
  logic [5:0] dp_vicq_set_m1;
  logic lq_rrb_valid;
  logic lq_rrb_held;
  logic [37:0] lq_rrb_line;
  logic [2:0] lq_rrb_way;
  logic [7:0] lq_rrb_ptr;
  logic rrb_lq_grant;
  logic rrb_group_full;
  logic lq_rrbq_valid;
  logic [37:0] lq_rrbq_line;
  logic [7:0] lq_rrbq_ptr;
  logic sq_rrbq_ok;
  logic sb_rrbq_ok;
  logic [1:0] regs_mode_active;
  logic regs_mode_pending;
  logic regs_en_rrb;
  logic regs_en_clkgate;
  logic lq_dev_valid;
  logic [IW-1:0] lq_dev_idx;
  logic [43:0] lq_dev_addr;
  logic [1:0] lq_dev_size;
  logic lq_dev_signed;
  logic [7:0] lq_dev_rob;
  logic [7:0] lq_dev_ptr;
  logic atom_dev_ready;
  logic atom_dev_done_valid;
  logic [IW-1:0] atom_dev_done_idx;
  logic [1:0] atom_dev_done_exc;
  logic lq_dev_kill;
  logic [1:0] lq_ev_load;
  logic lq_ev_snp_squash;
  logic lq_clk_gated;

  grf_lq u_dut (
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
      .lsu_lq_free             (lsu_lq_free),
      .lsu_lq_tail             (lsu_lq_tail),
      .core_ld_issue_valid     (core_ld_issue_valid),
      .core_ld_issue_lq_idx    (core_ld_issue_lq_idx),
      .core_ld_issue_addr      (core_ld_issue_addr),
      .core_ld_issue_size      (core_ld_issue_size),
      .core_ld_issue_signed    (core_ld_issue_signed),
      .core_ld_issue_device    (core_ld_issue_device),
      .core_retire_ld          (core_retire_ld),
      .core_rob_head           (core_rob_head),
      .core_flush_valid        (core_flush_valid),
      .core_flush_rob          (core_flush_rob),
      .lsu_ld_cpl_valid        (lsu_ld_cpl_valid),
      .lsu_ld_cpl_rob          (lsu_ld_cpl_rob),
      .lsu_ld_cpl_exc          (lsu_ld_cpl_exc),
      .lsu_squash_valid        (lsu_squash_valid),
      .lsu_squash_rob          (lsu_squash_rob),
      .lq_ld_valid_s0          (lq_ld_valid_s0),
      .lq_ld_idx_s0            (lq_ld_idx_s0),
      .lq_ld_rob_s0            (lq_ld_rob_s0),
      .lq_ld_addr_s0           (lq_ld_addr_s0),
      .lq_ld_size_s0           (lq_ld_size_s0),
      .lq_ld_signed_s0         (lq_ld_signed_s0),
      .lq_ld_ptr_s0            (lq_ld_ptr_s0),
      .lq_ld_way_known_s0      (lq_ld_way_known_s0),
      .lq_ld_way_s0            (lq_ld_way_s0),
      .lq_ld_oldest_s0         (lq_ld_oldest_s0),
      .dp_ld_res_valid_s3      (dp_ld_res_valid_s3),
      .dp_ld_res_idx_s3        (dp_ld_res_idx_s3),
      .dp_ld_res_kind_s3       (dp_ld_res_kind_s3),
      .dp_ld_res_cause_s3      (dp_ld_res_cause_s3),
      .dp_ld_res_exc_s3        (dp_ld_res_exc_s3),
      .dp_ld_res_way_s3        (dp_ld_res_way_s3),
      .dp_ld_res_mshr_s3       (dp_ld_res_mshr_s3),
      .dp_ld_res_sq_idx_s3     (dp_ld_res_sq_idx_s3),
      .dp_ld_res_fwd_s3        (dp_ld_res_fwd_s3),
      .dp_ld_res_fwd_ssn_s3    (dp_ld_res_fwd_ssn_s3),
      .dp_ld_res_hit_s3        (dp_ld_res_hit_s3),
      .sq_leave_valid          (sq_leave_valid),
      .sq_leave_idx            (sq_leave_idx),
      .sq_stdata_valid         (sq_stdata_valid),
      .sq_stdata_idx           (sq_stdata_idx),
      .mshr_free_valid         (mshr_free_valid),
      .dp_fill_valid           (dp_fill_valid),
      .dp_fill_mshr            (dp_fill_mshr),
      .mshr_err_valid          (mshr_err_valid),
      .mshr_err_idx            (mshr_err_idx),
      .sb_ssn_oldest           (sb_ssn_oldest),
      .sb_ssn_any              (sb_ssn_any),
      .sq_noaddr_ssn           (sq_noaddr_ssn),
      .sq_noaddr_any           (sq_noaddr_any),
      .sq_atomic_ssn           (sq_atomic_ssn),
      .sq_atomic_any           (sq_atomic_any),
      .sq_flush_valid          (sq_flush_valid),
      .sq_flush_ssn            (sq_flush_ssn),
      .sq_st_issued_valid      (sq_st_issued_valid),
      .sq_st_issued_dw_addr    (sq_st_issued_dw_addr),
      .sq_st_issued_mask       (sq_st_issued_mask),
      .sq_st_issued_ssn        (sq_st_issued_ssn),
      .dp_lost_valid           (dp_lost_valid),
      .dp_lost_line            (dp_lost_line),
      .dp_lost_kind            (dp_lost_kind),
      .dp_snp_line_valid_m1    (dp_snp_line_valid_m1),
      .dp_snp_line_m1          (dp_snp_line_m1),
      .dp_snp_line_valid_m2    (dp_snp_line_valid_m2),
      .dp_snp_line_m2          (dp_snp_line_m2),
      .dp_vicq_valid_m1        (dp_vicq_valid_m1),
      .dp_vicq_set_m1          (dp_vicq_set_m1),
      .lq_rrb_valid            (lq_rrb_valid),
      .lq_rrb_held             (lq_rrb_held),
      .lq_rrb_line             (lq_rrb_line),
      .lq_rrb_way              (lq_rrb_way),
      .lq_rrb_ptr              (lq_rrb_ptr),
      .rrb_lq_grant            (rrb_lq_grant),
      .rrb_group_full          (rrb_group_full),
      .sb_bound_valid          (1'b0),
      .sb_bound_ssn            (8'd0),
      .lq_rrbq_valid           (lq_rrbq_valid),
      .lq_rrbq_line            (lq_rrbq_line),
      .lq_rrbq_ptr             (lq_rrbq_ptr),
      .sq_rrbq_ok              (sq_rrbq_ok),
      .sb_rrbq_ok              (sb_rrbq_ok),
      .regs_mode_active        (regs_mode_active),
      .regs_mode_pending       (regs_mode_pending),
      .regs_en_rrb             (regs_en_rrb),
      .regs_en_clkgate         (regs_en_clkgate),
      .lq_dev_valid            (lq_dev_valid),
      .lq_dev_idx              (lq_dev_idx),
      .lq_dev_addr             (lq_dev_addr),
      .lq_dev_size             (lq_dev_size),
      .lq_dev_signed           (lq_dev_signed),
      .lq_dev_rob              (lq_dev_rob),
      .lq_dev_ptr              (lq_dev_ptr),
      .atom_dev_ready          (atom_dev_ready),
      .atom_dev_done_valid     (atom_dev_done_valid),
      .atom_dev_done_idx       (atom_dev_done_idx),
      .atom_dev_done_exc       (atom_dev_done_exc),
      .lq_dev_kill             (lq_dev_kill),
      .lq_ev_load              (lq_ev_load),
      .lq_ev_snp_squash        (lq_ev_snp_squash),
      .lq_clk_gated            (lq_clk_gated)
  );

  `include "tb_grf_lq_model.svh"
  `include "tb_grf_lq_tests.svh"

endmodule
