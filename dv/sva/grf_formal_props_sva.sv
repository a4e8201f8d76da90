// ============================================================================
// grf_formal_props_sva.sv : release-group proof properties for simulation
// ============================================================================

module grf_rrb_bound_sva #(
    parameter int ENTRIES = 16,
    parameter int SSN_W   = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sb_bound_valid,
    input logic [        SSN_W-1:0] sb_bound_ssn,
    input logic [      ENTRIES-1:0] entry_valid,
    input logic [      ENTRIES-1:0] entry_open,
    input logic [ENTRIES*SSN_W-1:0] entry_ptr
);

  function automatic logic ssn_before(logic [SSN_W-1:0] earlier, logic [SSN_W-1:0] later);
    logic [SSN_W-1:0] distance;
    distance = later - earlier;
    return distance != '0 && !distance[SSN_W-1];
  endfunction

  // Open-group entries whose pointer is before the youngest open boundary
  logic [ENTRIES-1:0] open_behind;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      open_behind[entry] = entry_valid[entry] && entry_open[entry] &&
          ssn_before(entry_ptr[entry*SSN_W+:SSN_W], sb_bound_ssn);
    end
  end

  a_bound_open_group :
  assert property (@(posedge clk) disable iff (!rst_n) sb_bound_valid |-> open_behind == '0)
  else $error("grf_rrb: open-group pointer before the open boundary (%b)", open_behind);

endmodule

module grf_sb_bound_sva #(
    parameter int ENTRIES = 16,
    parameter int IDX_W   = 4,
    parameter int SSN_W   = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  SSN_W-1:0] sb_rrb_ptr_d0,
    input logic               sb_boundary_valid,
    input logic               sb_bound_valid,
    input logic [  SSN_W-1:0] sb_bound_ssn,
    input logic [  SSN_W-1:0] rrb_max_ptr,
    input logic               rrb_max_ptr_valid,
    input logic [  SSN_W-1:0] sb_ssn_oldest,
    input logic               sb_ssn_any,
    input logic [ENTRIES-1:0] entry_drop,
    input logic [ENTRIES-1:0] drain_done_ok,
    input logic [  IDX_W-1:0] bound_idx
);

  function automatic logic ssn_before(logic [SSN_W-1:0] earlier, logic [SSN_W-1:0] later);
    logic [SSN_W-1:0] distance;
    distance = later - earlier;
    return distance != '0 && !distance[SSN_W-1];
  endfunction

  wire bound_leaving = drain_done_ok[bound_idx] || entry_drop[bound_idx];

  a_boundary_after_ptrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_boundary_valid && rrb_max_ptr_valid |-> ssn_before(
      rrb_max_ptr, sb_rrb_ptr_d0 + 1'b1
  ))
  else $error("grf_sb: boundary not after every RRB pointer");

  // The oldest incomplete store is never younger than the youngest open
  // boundary until that boundary is written or dropped
  a_bound_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_bound_valid && !bound_leaving |-> sb_ssn_any && !ssn_before(
      sb_bound_ssn, sb_ssn_oldest
  ))
  else $error("grf_sb: oldest incomplete store reported past the open boundary");

endmodule

bind grf_rrb grf_rrb_bound_sva #(
    .ENTRIES(GRF_RRB_ENTRIES),
    .SSN_W  (GRF_SSN_W)
) u_grf_rrb_bound_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .sb_bound_valid(sb_bound_valid),
    .sb_bound_ssn  (sb_bound_ssn),
    .entry_valid   (entry_valid),
    .entry_open    (entry_open),
    .entry_ptr     (entry_ptr)
);

bind grf_sb grf_sb_bound_sva #(
    .ENTRIES(GRF_SB_ENTRIES),
    .IDX_W  (GRF_SB_IDX_W),
    .SSN_W  (GRF_SSN_W)
) u_grf_sb_bound_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .sb_rrb_ptr_d0    (sb_rrb_ptr_d0),
    .sb_boundary_valid(sb_boundary_valid),
    .sb_bound_valid   (sb_bound_valid),
    .sb_bound_ssn     (sb_bound_ssn),
    .rrb_max_ptr      (rrb_max_ptr),
    .rrb_max_ptr_valid(rrb_max_ptr_valid),
    .sb_ssn_oldest    (sb_ssn_oldest),
    .sb_ssn_any       (sb_ssn_any),
    .entry_drop       (entry_drop),
    .drain_done_ok    (drain_done_ok),
    .bound_idx        (u_drain.bound_idx_q)
);
