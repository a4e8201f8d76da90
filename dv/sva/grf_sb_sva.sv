// ============================================================================
// grf_sb_sva.sv : bound checker for the committed-store buffer
// ============================================================================

module grf_sb_sva (
    clk,
    rst_n,
    regs_mode_active,
    regs_mode_pending,
    regs_en_rrb,
    sq_cmt_valid,
    sq_cmt_fence,
    sb_cmt_ready,
    sb_drn_valid_d0,
    sb_drn_idx_d0,
    sb_drn_line_d0,
    sb_drn_ooo_d0,
    sb_drn_chain_d0,
    dp_drn_ready_d0,
    sb_rrb_valid_d0,
    sb_rrb_ptr_d0,
    sb_boundary_valid,
    sb_bound_valid,
    sb_bound_ssn,
    bound_idx,
    rrb_group_full,
    rrb_rel_pending,
    coh_resv_ok,
    dp_drn_done_valid_d2,
    dp_drn_done_idx_d2,
    dp_drn_done_ok_d2,
    dp_snp_line_valid_m1,
    dp_snp_line_m1,
    dp_snp_line_valid_m2,
    dp_snp_line_m2,
    sb_prb_valid,
    sb_prb_idx,
    dp_prb_res_valid,
    dp_prb_res_idx,
    sb_ssn_any,
    sb_empty,
    entry_live,
    entry_head,
    entry_owned,
    entry_inflight,
    entry_closed,
    entry_drop,
    entry_failing,
    entry_fenced,
    entry_boundary,
    slot_reserved,
    alloc_vec,
    merge_vec,
    drain_done_ok,
    entry_line,
    entry_ssn_old,
    entry_older,
    gate_open,
    lq_rrbq_valid,
    lq_rrbq_line,
    sb_rrbq_ok,
    sb_ssn_oldest,
    sq_oldest_ssn,
    sq_oldest_any,
    sb_rrb_same_d0,
    sb_alloc_vec,
    sb_alloc_line,
    cmt_line
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam int ENTRIES = GRF_SB_ENTRIES;
  localparam int IDX_W = GRF_SB_IDX_W;
  localparam int LINE_W = GRF_LINE_ADDR_W;
  localparam int SSN_W = GRF_SSN_W;

  input logic clk;
  input logic rst_n;
  input logic [1:0] regs_mode_active;
  input logic regs_mode_pending;
  input logic regs_en_rrb;
  input logic sq_cmt_valid;
  input logic sq_cmt_fence;
  input logic sb_cmt_ready;
  input logic sb_drn_valid_d0;
  input logic [IDX_W-1:0] sb_drn_idx_d0;
  input logic [LINE_W-1:0] sb_drn_line_d0;
  input logic sb_drn_ooo_d0;
  input logic sb_drn_chain_d0;
  input logic dp_drn_ready_d0;
  input logic sb_rrb_valid_d0;
  input logic [SSN_W-1:0] sb_rrb_ptr_d0;
  input logic sb_boundary_valid;
  input logic sb_bound_valid;
  input logic [SSN_W-1:0] sb_bound_ssn;
  input logic [IDX_W-1:0] bound_idx;
  input logic rrb_group_full;
  input logic rrb_rel_pending;
  input logic coh_resv_ok;
  input logic dp_drn_done_valid_d2;
  input logic [IDX_W-1:0] dp_drn_done_idx_d2;
  input logic dp_drn_done_ok_d2;
  input logic dp_snp_line_valid_m1;
  input logic [LINE_W-1:0] dp_snp_line_m1;
  input logic dp_snp_line_valid_m2;
  input logic [LINE_W-1:0] dp_snp_line_m2;
  input logic sb_prb_valid;
  input logic [IDX_W-1:0] sb_prb_idx;
  input logic dp_prb_res_valid;
  input logic [IDX_W-1:0] dp_prb_res_idx;
  input logic sb_ssn_any;
  input logic sb_empty;
  input logic [ENTRIES-1:0] entry_live;
  input logic [ENTRIES-1:0] entry_head;
  input logic [ENTRIES-1:0] entry_owned;
  input logic [ENTRIES-1:0] entry_inflight;
  input logic [ENTRIES-1:0] entry_closed;
  input logic [ENTRIES-1:0] entry_drop;
  input logic [ENTRIES-1:0] entry_failing;
  input logic [ENTRIES*ENTRIES-1:0] entry_fenced;
  input logic [ENTRIES-1:0] entry_boundary;
  input logic [ENTRIES-1:0] slot_reserved;
  input logic [ENTRIES-1:0] alloc_vec;
  input logic [ENTRIES-1:0] merge_vec;
  input logic [ENTRIES-1:0] drain_done_ok;
  input logic [ENTRIES*LINE_W-1:0] entry_line;
  input logic [ENTRIES*SSN_W-1:0] entry_ssn_old;
  input logic [ENTRIES*ENTRIES-1:0] entry_older;
  input logic gate_open;
  input logic lq_rrbq_valid;
  input logic [LINE_W-1:0] lq_rrbq_line;
  input logic sb_rrbq_ok;
  input logic [SSN_W-1:0] sb_ssn_oldest;
  input logic [SSN_W-1:0] sq_oldest_ssn;
  input logic sq_oldest_any;
  input logic [ENTRIES-1:0] sb_rrb_same_d0;
  input logic [ENTRIES-1:0] sb_alloc_vec;
  input logic [LINE_W-1:0] sb_alloc_line;
  input logic [LINE_W-1:0] cmt_line;

  // --------------------------------------------------------------------------
  // Helpers recomputed from stored lines, not from the matrices
  // --------------------------------------------------------------------------

  // Computed combinationally so that the assertions sample them like any
  // other signal before the clock edge.
  logic [ENTRIES-1:0] older_of_drain;
  logic               address_rule_ok;
  logic               older_all_inflight;
  logic               drain_has_older;
  logic               relaxed_order_ok;
  logic               age_consistent;
  logic [ LINE_W-1:0] drain_line_stored;
  logic [  SSN_W-1:0] drain_ssn_stored;

  function automatic logic ssn_before(input logic [SSN_W-1:0] earlier,
                                      input logic [SSN_W-1:0] later);
    logic [SSN_W-1:0] distance;
    distance = later - earlier;
    return (distance != '0) && !distance[SSN_W-1];
  endfunction

  always_comb begin
    logic [LINE_W-1:0] line;
    line = entry_line[sb_drn_idx_d0*LINE_W+:LINE_W];
    drain_line_stored = line;
    drain_ssn_stored = entry_ssn_old[sb_drn_idx_d0*SSN_W+:SSN_W];
    address_rule_ok = 1'b1;
    older_all_inflight = 1'b1;
    drain_has_older = 1'b0;
    relaxed_order_ok = 1'b1;
    for (int other = 0; other < ENTRIES; other++) begin
      older_of_drain[other] = other != int'(sb_drn_idx_d0) && entry_live[other] &&
                              entry_older[sb_drn_idx_d0*ENTRIES+other];
      if (older_of_drain[other]) begin
        drain_has_older = 1'b1;
        if (!(entry_line[other*LINE_W+:LINE_W] < line)) address_rule_ok = 1'b0;
        if (!entry_inflight[other]) older_all_inflight = 1'b0;
        if (entry_line[other*LINE_W+:LINE_W] == line) relaxed_order_ok = 1'b0;
      end
      if (entry_live[other] && entry_fenced[sb_drn_idx_d0*ENTRIES+other]) relaxed_order_ok = 1'b0;
    end
  end

  always_comb begin
    age_consistent = 1'b1;
    for (int row = 0; row < ENTRIES; row++) begin
      for (int other = 0; other < ENTRIES; other++) begin
        if (row != other && entry_live[row] && entry_live[other]) begin
          if (entry_older[row*ENTRIES+other] == entry_older[other*ENTRIES+row])
            age_consistent = 1'b0;
          if (entry_older[row*ENTRIES+other] && !ssn_before(
                  entry_ssn_old[other*SSN_W+:SSN_W], entry_ssn_old[row*SSN_W+:SSN_W]
              ))
            age_consistent = 1'b0;
        end
      end
    end
  end

  // Every entry still to be written lies below the queried line
  logic rrbq_all_lower;

  always_comb begin
    rrbq_all_lower = 1'b1;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (entry_live[slot] && !drain_done_ok[slot] &&
          !(entry_line[slot*LINE_W+:LINE_W] < lq_rrbq_line))
        rrbq_all_lower = 1'b0;
    end
  end

  // Stores older than a written drain by SSN, and the oldest-SSN report
  // against every store not yet written
  logic written_older;
  logic written_older_above;
  logic report_before_all;
  logic report_names_one;

  always_comb begin
    logic [LINE_W-1:0] line;
    logic [ SSN_W-1:0] ssn;
    logic              older;
    line = entry_line[dp_drn_done_idx_d2*LINE_W+:LINE_W];
    ssn = entry_ssn_old[dp_drn_done_idx_d2*SSN_W+:SSN_W];
    written_older = 1'b0;
    written_older_above = 1'b0;
    report_before_all = 1'b1;
    report_names_one = 1'b0;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      older = ssn_before(entry_ssn_old[slot*SSN_W+:SSN_W], ssn);
      if (entry_live[slot] && slot != int'(dp_drn_done_idx_d2) && older) begin
        written_older = 1'b1;
        if (!(entry_line[slot*LINE_W+:LINE_W] < line)) written_older_above = 1'b1;
      end
      if (entry_live[slot] && !drain_done_ok[slot]) begin
        if (ssn_before(entry_ssn_old[slot*SSN_W+:SSN_W], sb_ssn_oldest)) report_before_all = 1'b0;
        if (entry_ssn_old[slot*SSN_W+:SSN_W] == sb_ssn_oldest) report_names_one = 1'b1;
      end
    end
  end

  wire drain_fire = sb_drn_valid_d0 & dp_drn_ready_d0;
  wire store_taken = sq_cmt_valid & ~sq_cmt_fence & sb_cmt_ready;

  // --------------------------------------------------------------------------
  // Known values
  // --------------------------------------------------------------------------

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sb_drn_valid_d0,
        sb_prb_valid,
        sb_ssn_any,
        sb_empty,
        sb_boundary_valid,
        sb_rrb_valid_d0,
        entry_live,
        entry_inflight
      }
  ))
  else $error("grf_sb: control output unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) sq_cmt_valid |-> !$isunknown(sb_cmt_ready))
  else $error("grf_sb: sb_cmt_ready unknown");

  // --------------------------------------------------------------------------
  // Commit and allocation
  // --------------------------------------------------------------------------

  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_vec))
  else $error("grf_sb: two entries allocated in one cycle");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_vec & (entry_live | slot_reserved)) == '0)
  else $error("grf_sb: allocation into a live or reserved slot");

  a_merge_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      merge_vec
  ) && (merge_vec & alloc_vec) == '0)
  else $error("grf_sb: store coalesced into two entries");

  a_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (merge_vec & (~entry_live | entry_closed | entry_failing)) == '0)
  else $error("grf_sb: store coalesced into a closed, failed or free entry");

  a_store_placed :
  assert property (@(posedge clk) disable iff (!rst_n) store_taken |-> |(alloc_vec | merge_vec))
  else $error("grf_sb: accepted store went nowhere");

  a_no_place_without_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !(sq_cmt_valid && sb_cmt_ready) |-> (alloc_vec | merge_vec) == '0)
  else $error("grf_sb: entry written without a commit");

  a_free_live :
  assert property (@(posedge clk) disable iff (!rst_n) ((drain_done_ok | entry_drop) & ~entry_live) == '0)
  else $error("grf_sb: free of an entry that is not live");

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sb_empty == ~|entry_live)
  else $error("grf_sb: sb_empty wrong");

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) age_consistent)
  else $error("grf_sb: age matrix disagrees with SSN order");

  a_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n) sq_cmt_valid |-> gate_open)
  else $error("grf_sb: storage clock closed during a commit");

  // --------------------------------------------------------------------------
  // Drain handshake
  // --------------------------------------------------------------------------

  a_drain_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 |-> entry_live[sb_drn_idx_d0] && entry_owned[sb_drn_idx_d0] &&
                          !entry_inflight[sb_drn_idx_d0] && drain_line_stored == sb_drn_line_d0)
  else $error("grf_sb: drain of an entry that is free, unowned or already in the pipe");

  a_drain_snoop_m1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && dp_snp_line_valid_m1 |-> sb_drn_line_d0 != dp_snp_line_m1)
  else $error("grf_sb: drain offered for the line of a snoop in m1");

  a_drain_snoop_m2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && dp_snp_line_valid_m2 |-> sb_drn_line_d0 != dp_snp_line_m2)
  else $error("grf_sb: drain offered for the line of a snoop in m2");

  a_done_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) dp_drn_done_valid_d2 |-> entry_inflight[dp_drn_done_idx_d2])
  else $error("grf_sb: drain result for an entry not in the pipe");

  a_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_fire |-> ##2 dp_drn_done_valid_d2 && dp_drn_done_idx_d2 == $past(
      sb_drn_idx_d0, 2
  ))
  else $error("grf_sb: drain result not two cycles after d0");

  a_chain_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && sb_drn_chain_d0 |-> !(dp_drn_done_valid_d2 && !dp_drn_done_ok_d2))
  else $error("grf_sb: chained drain offered while the store pipe reports a cancellation");

  a_chain_plain :
  assert property (@(posedge clk) disable iff (!rst_n) sb_drn_chain_d0 |-> sb_drn_valid_d0 && !sb_drn_ooo_d0)
  else $error("grf_sb: chained drain that is not an in-order drain");

  // --------------------------------------------------------------------------
  // Drain order by mode
  // --------------------------------------------------------------------------

  a_tso_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && !sb_drn_ooo_d0 && regs_mode_active != GRF_MODE_RVWMO |->
          older_all_inflight && (sb_drn_chain_d0 == drain_has_older))
  else $error("grf_sb: in-order drain passes an older store not in the pipe");

  a_reorder_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && sb_drn_ooo_d0 |->
          regs_mode_active == GRF_MODE_TSO_RRB && regs_en_rrb && !regs_mode_pending)
  else $error("grf_sb: out-of-order drain outside TSO with the RRB");

  a_reorder_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && sb_drn_ooo_d0 |-> address_rule_ok)
  else $error("grf_sb: out-of-order drain breaks the address rule");

  a_reorder_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_rrb_valid_d0 |-> sb_drn_ooo_d0 && !rrb_group_full &&
                          sb_rrb_ptr_d0 == drain_ssn_stored - 1'b1)
  else $error("grf_sb: RRB request with a full group or a wrong pointer");

  a_relaxed_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && regs_mode_active == GRF_MODE_RVWMO |->
          !sb_drn_ooo_d0 && relaxed_order_ok)
  else $error("grf_sb: RVWMO drain breaks same-line or fence order");

  a_boundary_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && entry_boundary[sb_drn_idx_d0] |->
          entry_head[sb_drn_idx_d0] && !rrb_rel_pending && !sb_drn_ooo_d0)
  else $error("grf_sb: boundary drained before it was the oldest store or with releases pending");

  // Only a drain in order can complete the oldest incomplete store and so
  // satisfy an RRB pointer. It leaves only with the reservation of grf_coh.
  a_release_drain_resv :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && dp_drn_ready_d0 && !sb_drn_ooo_d0 |-> coh_resv_ok)
  else $error("grf_sb: in-order drain of entry %0d without the answer reservation", sb_drn_idx_d0);

  // A dropped store completes its SSN as well, so it waits for the same
  a_drop_resv :
  assert property (@(posedge clk) disable iff (!rst_n) entry_drop != '0 |-> coh_resv_ok)
  else $error("grf_sb: entries %0h dropped without the answer reservation", entry_drop);

  a_ooo_drain_not_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 && sb_drn_ooo_d0 |-> !entry_head[sb_drn_idx_d0])
  else $error("grf_sb: out-of-order drain of entry %0d, the oldest store", sb_drn_idx_d0);

  a_boundary_mark :
  assert property (@(posedge clk) disable iff (!rst_n) sb_boundary_valid |-> rrb_group_full && !sb_drn_valid_d0)
  else $error("grf_sb: boundary marked while the group is open");

  // --------------------------------------------------------------------------
  // Youngest open boundary
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] before_bound = entry_older[bound_idx*ENTRIES+:ENTRIES];
  wire [ENTRIES-1:0] bound_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << bound_idx;

  a_bound_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_bound_valid |-> |(bound_onehot & entry_live & entry_boundary) &&
          entry_ssn_old[bound_idx*SSN_W+:SSN_W] == sb_bound_ssn)
  else $error("grf_sb: open boundary %0d is not a live boundary entry", bound_idx);

  a_bound_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_boundary_valid |=> sb_bound_valid && sb_bound_ssn == $past(
      sb_rrb_ptr_d0
  ) + 1'b1)
  else $error("grf_sb: marked boundary not reported as the youngest open one");

  // Rule 4: nothing older than the youngest open boundary drains out of order
  a_bound_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_rrb_valid_d0 || sb_drn_valid_d0 && sb_drn_ooo_d0 |->
          !(sb_bound_valid && before_bound[sb_drn_idx_d0]) &&
          !(sb_bound_valid && ssn_before(
      sb_rrb_ptr_d0, sb_bound_ssn
  )))
  else $error("grf_sb: slot %0d older than the open boundary drains out of order", sb_drn_idx_d0);

  a_written_tso_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_drn_done_valid_d2 && dp_drn_done_ok_d2 && regs_mode_active == GRF_MODE_TSO |->
          !written_older)
  else $error("grf_sb: TSO drain of slot %0d written before an older store", dp_drn_done_idx_d2);

  a_written_rrb_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_drn_done_valid_d2 && dp_drn_done_ok_d2 && regs_mode_active == GRF_MODE_TSO_RRB |->
          !written_older_above)
  else
    $error(
        "grf_sb: drain of slot %0d written past an older store at or above its line",
        dp_drn_done_idx_d2
    );

  a_ssn_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(entry_live & ~drain_done_ok) |-> sb_ssn_any && report_before_all && report_names_one)
  else
    $error("grf_sb: oldest-SSN report %0h is not the oldest store not yet written", sb_ssn_oldest);

  a_ssn_report_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(entry_live & ~drain_done_ok)) |->
          sb_ssn_any == sq_oldest_any && (!sq_oldest_any || sb_ssn_oldest == sq_oldest_ssn))
  else $error("grf_sb: oldest-SSN report %0h with no store left is not the SQ's", sb_ssn_oldest);

  // --------------------------------------------------------------------------
  // Address-rule query
  // --------------------------------------------------------------------------

  a_rrbq_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_rrbq_valid && rrbq_all_lower |=> sb_rrbq_ok)
  else $error("grf_sb: query refused with every store below its line");

  a_rrbq_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lq_rrbq_valid && rrbq_all_lower) |=> !sb_rrbq_ok)
  else $error("grf_sb: query answered ok past a store at or above its line");

  a_rrbq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sb_rrbq_ok))
  else $error("grf_sb: sb_rrbq_ok unknown");

  // --------------------------------------------------------------------------
  // Ownership probes
  // --------------------------------------------------------------------------

  a_probe_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_prb_valid |-> entry_live[sb_prb_idx] && !entry_owned[sb_prb_idx] && !slot_reserved[sb_prb_idx])
  else $error("grf_sb: probe for an owned, free or already probing entry");

  a_probe_result :
  assert property (@(posedge clk) disable iff (!rst_n) dp_prb_res_valid |-> slot_reserved[dp_prb_res_idx])
  else $error("grf_sb: probe result without a probe out");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) |merge_vec);
  c_reorder :
  cover property (@(posedge clk) disable iff (!rst_n) drain_fire && sb_drn_ooo_d0);
  c_chain :
  cover property (@(posedge clk) disable iff (!rst_n) drain_fire && sb_drn_chain_d0);
  c_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) sb_boundary_valid);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |entry_drop);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) &(entry_live | slot_reserved));

  // An owned entry behind an older store that only the open boundary keeps
  // from draining out of order
  wire [ENTRIES-1:0] behind_older;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_behind
    assign behind_older[entry] = |(entry_older[entry*ENTRIES+:ENTRIES] & entry_live);
  end

  sb_bound_older_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_mode_active == GRF_MODE_TSO_RRB && sb_bound_valid &&
      |(before_bound & entry_live & entry_owned & ~entry_inflight & ~entry_boundary & behind_older));

  // --------------------------------------------------------------------------
  // Line matches sent to the RRB
  // --------------------------------------------------------------------------

  // The same-line vector of an offered drain comes from the registered
  // same-line matrix. On live entries it must equal a fresh compare.
  logic [ENTRIES-1:0] drain_same_fresh;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      drain_same_fresh[entry] = entry_line[entry*LINE_W+:LINE_W] == sb_drn_line_d0;
    end
  end

  a_rrb_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_drn_valid_d0 || sb_rrb_valid_d0 |-> ((sb_rrb_same_d0 ^ drain_same_fresh) & entry_live) == '0)
  else $error("grf_sb: same-line vector of drain entry %0d differs from its line", sb_drn_idx_d0);

  a_rrb_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_alloc_vec == alloc_vec && (alloc_vec == '0 || sb_alloc_line == cmt_line))
  else $error("grf_sb: allocation sent to the RRB differs from the SB's own");

endmodule

bind grf_sb grf_sb_sva u_grf_sb_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_mode_active    (regs_mode_active),
    .regs_mode_pending   (regs_mode_pending),
    .regs_en_rrb         (regs_en_rrb),
    .sq_cmt_valid        (sq_cmt_valid),
    .sq_cmt_fence        (sq_cmt_fence),
    .sb_cmt_ready        (sb_cmt_ready),
    .sb_drn_valid_d0     (sb_drn_valid_d0),
    .sb_drn_idx_d0       (sb_drn_idx_d0),
    .sb_drn_line_d0      (sb_drn_line_d0),
    .sb_drn_ooo_d0       (sb_drn_ooo_d0),
    .sb_drn_chain_d0     (sb_drn_chain_d0),
    .dp_drn_ready_d0     (dp_drn_ready_d0),
    .sb_rrb_valid_d0     (sb_rrb_valid_d0),
    .sb_rrb_ptr_d0       (sb_rrb_ptr_d0),
    .sb_boundary_valid   (sb_boundary_valid),
    .sb_bound_valid      (sb_bound_valid),
    .sb_bound_ssn        (sb_bound_ssn),
    .bound_idx           (u_drain.bound_idx_q),
    .rrb_group_full      (rrb_group_full),
    .rrb_rel_pending     (rrb_rel_pending),
    .coh_resv_ok         (coh_resv_ok),
    .dp_drn_done_valid_d2(dp_drn_done_valid_d2),
    .dp_drn_done_idx_d2  (dp_drn_done_idx_d2),
    .dp_drn_done_ok_d2   (dp_drn_done_ok_d2),
    .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
    .dp_snp_line_m1      (dp_snp_line_m1),
    .dp_snp_line_valid_m2(dp_snp_line_valid_m2),
    .dp_snp_line_m2      (dp_snp_line_m2),
    .sb_prb_valid        (sb_prb_valid),
    .sb_prb_idx          (sb_prb_idx),
    .dp_prb_res_valid    (dp_prb_res_valid),
    .dp_prb_res_idx      (dp_prb_res_idx),
    .sb_ssn_any          (sb_ssn_any),
    .sb_empty            (sb_empty),
    .entry_live          (entry_live),
    .entry_head          (entry_head),
    .entry_owned         (entry_owned),
    .entry_inflight      (entry_inflight),
    .entry_closed        (entry_closed),
    .entry_drop          (entry_drop),
    .entry_failing       (entry_failing),
    .entry_fenced        (entry_fenced),
    .entry_boundary      (u_drain.boundary_q),
    .slot_reserved       (slot_reserved),
    .alloc_vec           (alloc_vec),
    .merge_vec           (merge_vec),
    .drain_done_ok       (drain_done_ok),
    .entry_line          (entry_line),
    .entry_ssn_old       (entry_ssn_old),
    .entry_older         (entry_older),
    .gate_open           (gate_open),
    .lq_rrbq_valid       (lq_rrbq_valid),
    .lq_rrbq_line        (lq_rrbq_line),
    .sb_rrbq_ok          (sb_rrbq_ok),
    .sb_ssn_oldest       (sb_ssn_oldest),
    .sq_oldest_ssn       (sq_oldest_ssn),
    .sq_oldest_any       (sq_oldest_any),
    .sb_rrb_same_d0      (sb_rrb_same_d0),
    .sb_alloc_vec        (sb_alloc_vec),
    .sb_alloc_line       (sb_alloc_line),
    .cmt_line            (cmt_line)
);
