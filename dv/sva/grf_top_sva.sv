// ============================================================================
// grf_top_sva.sv : unit invariants and ownership view of one unit
// ============================================================================

module grf_top_sva #(
    parameter int SETS       = 64,
    parameter int WAYS       = 8,
    parameter int SET_W      = 6,
    parameter int WAY_W      = 3,
    parameter int LINE_W     = 38,
    parameter int SSN_W      = 8,
    parameter int SB_ENTRIES = 16,
    parameter int SB_IDX_W   = 4,
    parameter int RRB        = 16,
    parameter int RRB_W      = 4,
    parameter int SNP_W      = 6,
    parameter int MSHRS      = 8,
    parameter int MSHR_W     = 3,
    parameter int WB_TXNS    = 8,
    parameter int PARK_BOUND = 8,
    parameter int LQ_ENTRIES = 32,
    parameter int LQ_IDX_W   = 5,
    parameter int ROB_W      = 8,
    parameter int LD_PORTS   = 2
) (
    input logic                         clk,
    input logic                         rst_n_sync,
    // load port
    input logic [         LD_PORTS-1:0] core_ld_alloc_valid,
    input logic [   LD_PORTS*ROB_W-1:0] core_ld_alloc_rob,
    input logic [         LQ_IDX_W-1:0] lsu_lq_tail,
    input logic [         LD_PORTS-1:0] core_ld_issue_valid,
    input logic [LD_PORTS*LQ_IDX_W-1:0] core_ld_issue_lq_idx,
    input logic                         core_flush_valid,
    input logic [            ROB_W-1:0] core_flush_rob,
    input logic [         LD_PORTS-1:0] lsu_ld_data_valid,
    input logic [   LD_PORTS*ROB_W-1:0] lsu_ld_data_rob,
    input logic [LD_PORTS*LQ_IDX_W-1:0] lsu_ld_data_lq_idx,
    input logic [                  1:0] regs_mode_active,
    input logic [            SSN_W-1:0] sb_ssn_oldest,
    input logic                         sb_ssn_any,
    // drains
    input logic                         sb_drn_valid_d0,
    input logic [         SB_IDX_W-1:0] sb_drn_idx_d0,
    input logic [           LINE_W-1:0] sb_drn_line_d0,
    input logic                         sb_drn_ooo_d0,
    input logic                         dp_drn_done_valid_d2,
    input logic [         SB_IDX_W-1:0] dp_drn_done_idx_d2,
    input logic                         dp_drn_done_ok_d2,
    input logic [ SB_ENTRIES*SSN_W-1:0] sb_entry_ssn_old,
    input logic [       SB_ENTRIES-1:0] sb_entry_live,
    input logic [SB_ENTRIES*LINE_W-1:0] sb_entry_line,
    // loads completing past older stores
    input logic                         lq_rrb_valid,
    input logic [           LINE_W-1:0] lq_rrb_line,
    input logic                         rrb_lq_grant,
    // atomics in the maintenance pipe
    input logic                         atom_mp_valid,
    input logic                         dp_mp_ready,
    input logic [            SSN_W-1:0] atom_mp_ssn,
    input logic                         atom_amo_new_valid,
    input logic                         atom_amo_new_write,
    // RRB entries
    input logic [              RRB-1:0] rrb_entry_valid,
    input logic [              RRB-1:0] rrb_entry_home,
    input logic [              RRB-1:0] rrb_entry_repl,
    input logic [       RRB*LINE_W-1:0] rrb_entry_line,
    input logic [        RRB*SSN_W-1:0] rrb_entry_ptr,
    // cache state and fills
    input logic [      SETS*WAYS*2-1:0] mesi,
    input logic                         dp_fill_valid,
    input logic [           LINE_W-1:0] dp_fill_line,
    input logic [            WAY_W-1:0] dp_fill_way,
    input logic [                  1:0] dp_fill_state,
    input logic                         mshr_req_valid,
    input logic                         coh_req_ready,
    input logic [                  1:0] mshr_req_opcode,
    input logic [                  3:0] mshr_req_txn,
    input logic [           LINE_W-1:0] mshr_req_line,
    input logic                         coh_fill_valid,
    input logic                         mshr_fill_ready,
    input logic [                  3:0] coh_fill_txn,
    input logic [                  1:0] coh_fill_grant,
    input logic                         coh_fill_error,
    input logic                         dp_mpf_done,
    input logic [           MSHR_W-1:0] dp_fill_mshr,
    input logic                         dp_mpf_drop,
    input logic [           MSHR_W-1:0] dp_mpf_drop_idx,
    // victims and write-backs
    input logic                         dp_vic_valid,
    input logic [           LINE_W-1:0] dp_vic_line,
    input logic                         dp_wbq_cancel_m2,
    input logic [           LINE_W-1:0] dp_snp_line_m2,
    input logic                         mshr_wbdat_valid,
    input logic                         coh_wbdat_ready,
    input logic [                  3:0] mshr_wbdat_txn,
    input logic                         mshr_wbdat_beat,
    // snoops and their answers
    input logic                         home_snp_valid,
    input logic [            SNP_W-1:0] home_snp_id,
    input logic                         dp_park_valid_m1,
    input logic [            RRB_W-1:0] dp_park_idx_m1,
    input logic [            SNP_W-1:0] dp_park_snp_id_m1,
    input logic                         lsu_rsp_valid,
    input logic                         lsu_rsp_opcode,
    input logic [                  2:0] lsu_rsp_resp,
    input logic [            SNP_W-1:0] lsu_rsp_id,
    input logic                         lsu_dat_valid,
    input logic                         lsu_dat_kind,
    input logic [            SNP_W-1:0] lsu_dat_id,
    input logic                         lsu_dat_beat,
    input logic                         coh_snp_valid,
    input logic [            SNP_W-1:0] coh_snp_id,
    input logic                         dp_snp_ready,
    input logic                         dp_snp_res_valid_m3,
    input logic                         coh_snp_res_ready,
    input logic [            SNP_W-1:0] dp_snp_res_id_m3,
    input logic                         rrb_rel_valid,
    input logic                         dp_rel_ready,
    input logic [            SNP_W-1:0] rrb_rel_snp_id
);

  `include "grf_defs.vh"

  localparam int ENTRIES = SETS * WAYS;
  localparam int WB_SLOTS = 2 * WB_TXNS;
  localparam logic [SSN_W-1:0] SSN_ONE = 1;

  function automatic logic ssn_before(logic [SSN_W-1:0] earlier, logic [SSN_W-1:0] later);
    logic [SSN_W-1:0] distance;
    distance = later - earlier;
    return distance != '0 && !distance[SSN_W-1];
  endfunction

  // Every SSN before ssn is complete
  function automatic logic older_complete(logic [SSN_W-1:0] ssn);
    return !sb_ssn_any || !ssn_before(sb_ssn_oldest, ssn);
  endfunction

  function automatic logic tso_mode(logic [1:0] mode);
    return mode == GRF_MODE_TSO || mode == GRF_MODE_TSO_RRB;
  endfunction

  // ==========================================================================
  // Store visibility in SSN order
  // ==========================================================================

  logic [SSN_W-1:0] drain_ssn[SB_ENTRIES];
  logic [LINE_W-1:0] drain_line[SB_ENTRIES];
  logic [SB_ENTRIES-1:0] drain_ooo;
  logic [1:0] drain_mode[SB_ENTRIES];
  logic [SSN_W-1:0] amo_ssn;
  logic [1:0] amo_mode;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      drain_ooo <= '0;
      amo_ssn   <= '0;
      amo_mode  <= GRF_MODE_TSO;
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        drain_ssn[entry]  <= '0;
        drain_line[entry] <= '0;
        drain_mode[entry] <= GRF_MODE_TSO;
      end
    end else begin
      if (sb_drn_valid_d0) begin
        drain_ssn[sb_drn_idx_d0]  <= sb_entry_ssn_old[sb_drn_idx_d0*SSN_W+:SSN_W];
        drain_line[sb_drn_idx_d0] <= sb_drn_line_d0;
        drain_ooo[sb_drn_idx_d0]  <= sb_drn_ooo_d0;
        drain_mode[sb_drn_idx_d0] <= regs_mode_active;
      end
      if (atom_mp_valid && dp_mp_ready) begin
        amo_ssn  <= atom_mp_ssn;
        amo_mode <= regs_mode_active;
      end
    end
  end

  // An RRB entry of the line holds every SSN up to ptr back
  function automatic logic rrb_hides(logic [LINE_W-1:0] line, logic [SSN_W-1:0] ptr);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < RRB; entry++) begin
      if (rrb_entry_valid[entry] && rrb_entry_line[entry*LINE_W+:LINE_W] == line && !ssn_before(
              rrb_entry_ptr[entry*SSN_W+:SSN_W], ptr
          )) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic [SSN_W-1:0] done_ssn;
  logic [LINE_W-1:0] done_line;
  logic done_tso;
  logic done_hidden;

  always_comb begin
    done_ssn = drain_ssn[dp_drn_done_idx_d2];
    done_line = drain_line[dp_drn_done_idx_d2];
    done_tso = tso_mode(drain_mode[dp_drn_done_idx_d2]);
    done_hidden = drain_ooo[dp_drn_done_idx_d2] &&
        drain_mode[dp_drn_done_idx_d2] == GRF_MODE_TSO_RRB &&
        rrb_hides(done_line, done_ssn - SSN_ONE);
  end

  a_drain_ssn_order :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      dp_drn_done_valid_d2 && dp_drn_done_ok_d2 && done_tso |->
      older_complete(
      done_ssn
  ) || done_hidden)
  else
    $error(
        "grf_top: SB entry %0d (SSN %0d, line %h) written while SSN %0d is incomplete and no RRB entry hides it",
        $sampled(
            dp_drn_done_idx_d2
        ),
        $sampled(
            done_ssn
        ),
        $sampled(
            done_line
        ),
        $sampled(
            sb_ssn_oldest
        )
    );

  // The SB offers a drain only with its line owned in the hinted way, and no
  // loss of that line reaches m2 in its d1, so the state check never fails
  // and nothing is chained behind a cancelled drain (SB proof).
  a_drain_not_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      dp_drn_done_valid_d2 |-> dp_drn_done_ok_d2)
  else
    $error(
        "grf_top: drain of SB entry %0d (line %h) cancelled in d1",
        $sampled(
            dp_drn_done_idx_d2
        ),
        $sampled(
            done_line
        )
    );

  a_amo_ssn_order :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      atom_amo_new_valid && atom_amo_new_write && tso_mode(
      amo_mode
  ) |-> older_complete(
      amo_ssn
  ))
  else
    $error(
        "grf_top: atomic SSN %0d written while SSN %0d is incomplete",
        $sampled(
            amo_ssn
        ),
        $sampled(
            sb_ssn_oldest
        )
    );

  // A load completes past the SB's undrained stores only to a greater line.
  // Every SB entry is older than every load that is not yet complete.
  function automatic logic sb_lines_below(logic [LINE_W-1:0] line);
    logic below;
    below = 1'b1;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      if (sb_entry_live[entry] && sb_entry_line[entry*LINE_W+:LINE_W] >= line) below = 1'b0;
    end
    return below;
  endfunction

  a_load_address_rule :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      lq_rrb_valid && rrb_lq_grant |-> sb_lines_below(
      lq_rrb_line
  ))
  else
    $error(
        "grf_top: load of line %h completed past an undrained SB store to a line not below it",
        $sampled(
            lq_rrb_line
        )
    );

  // ==========================================================================
  // Parked requests only behind incomplete stores
  // ==========================================================================

  logic [RRB-1:0] rrb_parked;
  logic [RRB-1:0] rrb_satisfied;
  logic [3:0] park_wait[RRB];

  always_comb begin
    for (int entry = 0; entry < RRB; entry++) begin
      rrb_parked[entry] = rrb_entry_valid[entry] && (rrb_entry_home[entry] || rrb_entry_repl[entry]);
      rrb_satisfied[entry] = !sb_ssn_any ||
          ssn_before(rrb_entry_ptr[entry*SSN_W+:SSN_W], sb_ssn_oldest);
    end
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      for (int entry = 0; entry < RRB; entry++) park_wait[entry] <= '0;
    end else begin
      for (int entry = 0; entry < RRB; entry++) begin
        if (rrb_parked[entry] && rrb_satisfied[entry]) begin
          if (park_wait[entry] != 4'hf) park_wait[entry] <= park_wait[entry] + 1'b1;
        end else begin
          park_wait[entry] <= '0;
        end
      end
    end
  end

  for (genvar entry = 0; entry < RRB; entry++) begin : g_park
    a_park_released :
    assert property (@(posedge clk) disable iff (!rst_n_sync) park_wait[entry] < PARK_BOUND)
    else
      $error(
          "grf_top: RRB entry %0d keeps a parked request %0d cycles after its pointer %0d was satisfied",
          entry,
          $sampled(
              park_wait[entry]
          ),
          $sampled(
              rrb_entry_ptr[entry*SSN_W+:SSN_W]
          )
      );
  end

  // ==========================================================================
  // Every snoop answered exactly once
  // ==========================================================================

  localparam int IDS = 1 << SNP_W;

  logic [IDS-1:0] snoop_out;
  logic [IDS-1:0] snoop_data_due;
  logic [IDS-1:0] snoop_parked;
  logic [IDS-1:0] snoop_released;
  logic [RRB_W-1:0] snoop_entry[IDS];
  logic [3:0] snoop_wait[IDS];

  logic [IDS-1:0] snoop_in_pipe;
  logic [IDS-1:0] snoop_result;

  wire snoop_taken = coh_snp_valid && dp_snp_ready;
  wire snoop_handed_back = rrb_rel_valid && dp_rel_ready;
  wire snoop_result_taken = dp_snp_res_valid_m3 && coh_snp_res_ready;
  wire rsp_snoop = lsu_rsp_valid && lsu_rsp_opcode == GRF_RSP_SNPRESP;
  wire rsp_data = lsu_rsp_resp == GRF_SNPRESP_I_D || lsu_rsp_resp == GRF_SNPRESP_S_D;
  wire dat_snoop = lsu_dat_valid && lsu_dat_kind == GRF_DAT_SNP;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      snoop_out      <= '0;
      snoop_data_due <= '0;
      snoop_parked   <= '0;
      snoop_released <= '0;
      snoop_in_pipe  <= '0;
      snoop_result   <= '0;
      for (int id = 0; id < IDS; id++) begin
        snoop_entry[id] <= '0;
        snoop_wait[id]  <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (snoop_parked[id] && rrb_satisfied[snoop_entry[id]]) snoop_released[id] <= 1'b1;
        if (snoop_released[id] && snoop_out[id] && !snoop_data_due[id]) begin
          if (snoop_wait[id] != 4'hf) snoop_wait[id] <= snoop_wait[id] + 1'b1;
        end else begin
          snoop_wait[id] <= '0;
        end
      end
      if (dp_park_valid_m1) begin
        snoop_parked[dp_park_snp_id_m1] <= 1'b1;
        snoop_entry[dp_park_snp_id_m1]  <= dp_park_idx_m1;
      end
      if (rsp_snoop) begin
        snoop_parked[lsu_rsp_id]   <= 1'b0;
        snoop_released[lsu_rsp_id] <= 1'b0;
        if (rsp_data) begin
          snoop_data_due[lsu_rsp_id] <= 1'b1;
        end else begin
          snoop_out[lsu_rsp_id] <= 1'b0;
        end
      end
      if (dat_snoop && lsu_dat_beat) begin
        snoop_out[lsu_dat_id]      <= 1'b0;
        snoop_data_due[lsu_dat_id] <= 1'b0;
      end
      if (snoop_taken) snoop_in_pipe[coh_snp_id] <= 1'b1;
      if (snoop_handed_back) snoop_in_pipe[rrb_rel_snp_id] <= 1'b1;
      if (dp_park_valid_m1) snoop_in_pipe[dp_park_snp_id_m1] <= 1'b0;
      if (snoop_result_taken) begin
        snoop_in_pipe[dp_snp_res_id_m3] <= 1'b0;
        snoop_result[dp_snp_res_id_m3]  <= 1'b1;
      end
      if (rsp_snoop) snoop_result[lsu_rsp_id] <= 1'b0;
      if (home_snp_valid) snoop_out[home_snp_id] <= 1'b1;
    end
  end

  a_snoop_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      rsp_snoop |-> snoop_out[lsu_rsp_id] && !snoop_data_due[lsu_rsp_id])
  else
    $error(
        "grf_top: snoop response for id %0d, which is not waiting for one", $sampled(lsu_rsp_id)
    );

  a_snoop_data_once :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      dat_snoop |-> snoop_out[lsu_dat_id] && snoop_data_due[lsu_dat_id])
  else $error("grf_top: snoop data for id %0d, which is not waiting for any", $sampled(lsu_dat_id));

  // Each stage passes a snoop on once: queue to pipe, pipe to RRB or m3, RRB
  // back to the pipe, m3 to RSP out
  a_snoop_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      snoop_taken |-> snoop_out[coh_snp_id] && !snoop_in_pipe[coh_snp_id] &&
      !snoop_parked[coh_snp_id] && !snoop_result[coh_snp_id])
  else $error("grf_top: snoop %0d taken by the pipe again", $sampled(coh_snp_id));

  a_snoop_park_held :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      dp_park_valid_m1 |-> snoop_in_pipe[dp_park_snp_id_m1])
  else $error("grf_top: snoop %0d parked while not in the pipe", $sampled(dp_park_snp_id_m1));

  a_snoop_release_parked :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      snoop_handed_back |-> snoop_parked[rrb_rel_snp_id] && !snoop_in_pipe[rrb_rel_snp_id])
  else
    $error("grf_top: snoop %0d handed back by the RRB while not parked", $sampled(rrb_rel_snp_id));

  a_snoop_result_held :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      snoop_result_taken |-> snoop_in_pipe[dp_snp_res_id_m3] && !snoop_result[dp_snp_res_id_m3])
  else
    $error(
        "grf_top: m3 result for snoop %0d, which the pipe does not hold", $sampled(dp_snp_res_id_m3)
    );

  a_snoop_rsp_after_result :
  assert property (@(posedge clk) disable iff (!rst_n_sync) rsp_snoop |-> snoop_result[lsu_rsp_id])
  else $error("grf_top: response for snoop %0d before its m3 result", $sampled(lsu_rsp_id));

  a_snoop_fresh_id :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      home_snp_valid |-> !snoop_out[home_snp_id] || rsp_snoop && lsu_rsp_id == home_snp_id && !rsp_data ||
      dat_snoop && lsu_dat_beat && lsu_dat_id == home_snp_id)
  else $error("grf_top: snoop id %0d reused before its answer", $sampled(home_snp_id));

  // Parked answer bound, counted from the first cycle the pointer is
  // satisfied, which is no earlier than the releasing write
  for (genvar id = 0; id < IDS; id++) begin : g_snoop
    a_parked_answer :
    assert property (@(posedge clk) disable iff (!rst_n_sync) snoop_wait[id] < PARK_BOUND)
    else
      $error(
          "grf_top: parked snoop %0d not answered %0d cycles after its pointer was satisfied",
          id,
          $sampled(
              snoop_wait[id]
          )
      );
  end

  // ==========================================================================
  // No load data for an op that a flush removed
  // ==========================================================================

  // Each LQ index keeps the ROB tag of its load and whether that load has
  // issued since its allocation. The flush clears the mark of every index at
  // or after the flush tag in the apply cycle, so data that names the index
  // is refused from the second cycle after the flush until the index is
  // allocated and issued again. An index whose load already retired may be
  // cleared as well, which is harmless because it gets no more data.
  logic [ROB_W-1:0] lq_rob[LQ_ENTRIES];
  logic [LQ_ENTRIES-1:0] lq_issued;
  logic flush_apply;
  logic [ROB_W-1:0] flush_apply_rob;

  function automatic logic at_or_after_flush(logic [ROB_W-1:0] rob);
    logic [ROB_W-1:0] distance;
    distance = rob - flush_apply_rob;
    return !distance[ROB_W-1];
  endfunction

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      flush_apply     <= 1'b0;
      flush_apply_rob <= '0;
      lq_issued       <= '0;
      for (int idx = 0; idx < LQ_ENTRIES; idx++) lq_rob[idx] <= '0;
    end else begin
      flush_apply     <= core_flush_valid;
      flush_apply_rob <= core_flush_rob;
      for (int slot = 0; slot < LD_PORTS; slot++) begin
        automatic logic [LQ_IDX_W-1:0] idx = LQ_IDX_W'((lsu_lq_tail + slot) % LQ_ENTRIES);
        if (core_ld_alloc_valid[slot]) begin
          lq_rob[idx]    <= core_ld_alloc_rob[slot*ROB_W+:ROB_W];
          lq_issued[idx] <= 1'b0;
        end
      end
      for (int port = 0; port < LD_PORTS; port++) begin
        if (core_ld_issue_valid[port]) begin
          lq_issued[core_ld_issue_lq_idx[port*LQ_IDX_W+:LQ_IDX_W]] <= 1'b1;
        end
      end
      if (flush_apply) begin
        for (int idx = 0; idx < LQ_ENTRIES; idx++) begin
          if (at_or_after_flush(lq_rob[idx])) lq_issued[idx] <= 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < LD_PORTS; port++) begin : g_ld_data
    a_ld_data_live :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        lsu_ld_data_valid[port] |-> lq_issued[lsu_ld_data_lq_idx[port*LQ_IDX_W+:LQ_IDX_W]])
    else
      $error(
          "grf_top: load data on port %0d for LQ index %0d (ROB tag %0d), which holds no issued load",
          port,
          $sampled(
              lsu_ld_data_lq_idx[port*LQ_IDX_W+:LQ_IDX_W]
          ),
          $sampled(
              lsu_ld_data_rob[port*ROB_W+:ROB_W]
          )
      );
  end

  // ==========================================================================
  // Writable copies held by this unit
  // ==========================================================================

  // Line of each way, as the fill broadcast installed it
  logic [LINE_W-1:0] way_line[ENTRIES];

  always_ff @(posedge clk) begin
    if (dp_fill_valid) way_line[{dp_fill_line[SET_W-1:0], dp_fill_way}] <= dp_fill_line;
  end

  logic [ENTRIES-1:0] way_writable;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      way_writable[entry] = mesi[entry*2+:2] == GRF_MESI_E || mesi[entry*2+:2] == GRF_MESI_M;
    end
  end

  // Fills: the line comes from the read request, ownership from the first beat
  logic [LINE_W-1:0] read_line[MSHRS];
  logic [MSHRS-1:0] fill_owned;

  wire read_sent = mshr_req_valid && coh_req_ready && mshr_req_opcode != GRF_REQ_WRITEBACK;
  wire fill_beat = coh_fill_valid && mshr_fill_ready && !coh_fill_txn[3];
  wire fill_grant_owned = coh_fill_grant == GRF_GRANT_E || coh_fill_grant == GRF_GRANT_M;
  wire fill_gain = fill_beat && fill_grant_owned && !coh_fill_error;
  wire [MSHR_W-1:0] fill_mshr = coh_fill_txn[MSHR_W-1:0];

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      fill_owned <= '0;
      for (int mshr = 0; mshr < MSHRS; mshr++) read_line[mshr] <= '0;
    end else begin
      if (read_sent) read_line[mshr_req_txn[MSHR_W-1:0]] <= mshr_req_line;
      if (dp_mpf_done) fill_owned[dp_fill_mshr] <= 1'b0;
      if (dp_mpf_drop) fill_owned[dp_mpf_drop_idx] <= 1'b0;
      if (fill_gain) fill_owned[fill_mshr] <= 1'b1;
    end
  end

  // Write-back buffer: from the victim's m3 cycle until its second beat is
  // sent or a snoop cancels the queued WriteBack
  logic [WB_SLOTS-1:0] wb_valid;
  logic [LINE_W-1:0] wb_line[WB_SLOTS];
  logic [LINE_W-1:0] wb_txn_line[WB_TXNS];
  logic [WB_TXNS-1:0] wb_txn_beat;

  wire wb_sent = mshr_req_valid && coh_req_ready && mshr_req_opcode == GRF_REQ_WRITEBACK;
  wire wb_beat = mshr_wbdat_valid && coh_wbdat_ready;
  wire [2:0] wb_beat_txn = mshr_wbdat_txn[2:0];
  wire wb_last = wb_beat && wb_txn_beat[wb_beat_txn];

  logic [WB_SLOTS-1:0] wb_free_slot;

  always_comb begin
    wb_free_slot = '0;
    for (int slot = WB_SLOTS - 1; slot >= 0; slot--) begin
      if (!wb_valid[slot]) wb_free_slot = WB_SLOTS'(1) << slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      wb_valid    <= '0;
      wb_txn_beat <= '0;
      for (int slot = 0; slot < WB_SLOTS; slot++) wb_line[slot] <= '0;
      for (int txn = 0; txn < WB_TXNS; txn++) wb_txn_line[txn] <= '0;
    end else begin
      if (wb_sent) begin
        wb_txn_line[mshr_req_txn[2:0]] <= mshr_req_line;
        wb_txn_beat[mshr_req_txn[2:0]] <= 1'b0;
      end
      if (wb_beat) wb_txn_beat[wb_beat_txn] <= !wb_txn_beat[wb_beat_txn];
      for (int slot = 0; slot < WB_SLOTS; slot++) begin
        if (wb_valid[slot] && ((wb_last && wb_line[slot] == wb_txn_line[wb_beat_txn]) ||
                               (dp_wbq_cancel_m2 && wb_line[slot] == dp_snp_line_m2))) begin
          wb_valid[slot] <= 1'b0;
        end
        if (dp_vic_valid && wb_free_slot[slot]) begin
          wb_valid[slot] <= 1'b1;
          wb_line[slot]  <= dp_vic_line;
        end
      end
    end
  end

  a_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n_sync) dp_vic_valid |-> wb_free_slot != '0)
  else $error("grf_top: more victims held than write-back trackers");

  // --------------------------------------------------------------------------
  // Lookup and gains, for the single-writer check across units
  // --------------------------------------------------------------------------

  function automatic logic cache_holds(logic [LINE_W-1:0] line);
    logic found;
    found = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (way_writable[{line[SET_W-1:0], WAY_W'(way)}] &&
          way_line[{line[SET_W-1:0], WAY_W'(way)}] == line) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic fill_holds(logic [LINE_W-1:0] line);
    logic found;
    found = 1'b0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (fill_owned[mshr] && read_line[mshr] == line) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic wb_holds(logic [LINE_W-1:0] line);
    logic found;
    found = dp_vic_valid && dp_vic_line == line;
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      if (wb_valid[slot] && wb_line[slot] == line) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic holds(logic [LINE_W-1:0] line);
    return cache_holds(line) || fill_holds(line) || wb_holds(line);
  endfunction

  // A unit gains a writable copy with an owned fill beat, moves it into the
  // cache at install and into the write-back buffer at m3 of its eviction.
  logic [2:0] gain_valid;
  logic [LINE_W-1:0] gain_line[3];

  always_comb begin
    gain_valid = {
      dp_vic_valid,
      dp_fill_valid && (dp_fill_state == GRF_MESI_E || dp_fill_state == GRF_MESI_M),
      fill_gain
    };
    gain_line[0] = read_line[fill_mshr];
    gain_line[1] = dp_fill_line;
    gain_line[2] = dp_vic_line;
  end

  // A new fill never finds the line writable elsewhere in the same unit
  a_fill_single :
  assert property (@(posedge clk) disable iff (!rst_n_sync) fill_gain |-> !cache_holds(
      read_line[fill_mshr]
  ) && !wb_holds(
      read_line[fill_mshr]
  ))
  else
    $error(
        "grf_top: owned fill of line %h while the unit already holds it",
        $sampled(
            read_line[fill_mshr]
        )
    );

endmodule

bind grf_top grf_top_sva #(
    .SETS      (GRF_SETS),
    .WAYS      (GRF_WAYS),
    .SET_W     (GRF_SET_W),
    .WAY_W     (GRF_WAY_W),
    .LINE_W    (GRF_LINE_ADDR_W),
    .SSN_W     (GRF_SSN_W),
    .SB_ENTRIES(GRF_SB_ENTRIES),
    .SB_IDX_W  (GRF_SB_IDX_W),
    .RRB       (GRF_RRB_ENTRIES),
    .RRB_W     (GRF_RRB_IDX_W),
    .SNP_W     (GRF_SNP_ID_W),
    .MSHRS     (GRF_MSHR_ENTRIES),
    .MSHR_W    (GRF_MSHR_IDX_W),
    .WB_TXNS   (GRF_WBT_ENTRIES),
    .LQ_ENTRIES(GRF_LQ_ENTRIES),
    .LQ_IDX_W  (GRF_LQ_IDX_W),
    .ROB_W     (GRF_ROB_TAG_W),
    .LD_PORTS  (GRF_LD_PORTS)
) u_grf_top_sva (
    .sb_entry_ssn_old(u_sb.entry_ssn_old),
    .sb_entry_live   (u_sb.entry_live),
    .sb_entry_line   (u_sb.entry_line),
    .rrb_entry_valid (u_rrb.entry_valid),
    .rrb_entry_home  (u_rrb.entry_home),
    .rrb_entry_repl  (u_rrb.entry_repl),
    .rrb_entry_line  (u_rrb.entry_line),
    .rrb_entry_ptr   (u_rrb.entry_ptr),
    .mesi            (u_dpipe.u_state.mesi_q),
    .*
);
