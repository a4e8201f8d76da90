// ============================================================================
// grf_rrb_req.v : entry creation and merge for the SB and LQ
// ============================================================================

module grf_rrb_req (
    regs_mode_active,
    regs_mode_pending,
    regs_en_rrb,
    sb_rrb_valid_d0,
    sb_rrb_line_d0,
    sb_rrb_way_d0,
    sb_rrb_ptr_d0,
    rrb_sb_grant_d0,
    lq_rrb_valid,
    lq_rrb_line,
    lq_rrb_way,
    lq_rrb_ptr,
    rrb_lq_grant,
    sb_hit,
    dp_park_valid_m1,
    dp_park_idx_m1,
    coh_repl_park_valid,
    coh_repl_park_idx,
    dp_vicq_valid_m1,
    coh_pin_q_set,
    sq_flush_valid,
    entry_valid,
    entry_rel,
    entry_open,
    entry_home,
    entry_repl,
    entry_line,
    entry_ptr,
    group_full,
    group_count,
    sb_bound_valid,
    sb_bound_ssn,
    req_a_line,
    req_a_way,
    req_a_ptr,
    req_b_line,
    req_b_way,
    req_b_ptr,
    alloc_a_vec,
    alloc_b_vec,
    fwd_a_vec,
    fwd_b_vec,
    store_vec,
    join_vec,
    join_flags,
    grant_ptr_valid,
    grant_ptr
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_RRB_ENTRIES;
  localparam integer IDX_W = GRF_RRB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SET_W = GRF_SET_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer CNT_W = IDX_W + 1;
  localparam integer GROUP_W = CNT_W;
  localparam [CNT_W-1:0] PIN_LIMIT = GRF_MAX_PINNED[CNT_W-1:0];
  localparam [GROUP_W-1:0] GROUP_SIZE = GRF_RRB_GROUP[GROUP_W-1:0];

  input [1:0] regs_mode_active;
  input regs_mode_pending;
  input regs_en_rrb;
  input sb_rrb_valid_d0;
  input [LINE_W-1:0] sb_rrb_line_d0;
  input [WAY_W-1:0] sb_rrb_way_d0;
  input [SSN_W-1:0] sb_rrb_ptr_d0;
  output rrb_sb_grant_d0;
  input lq_rrb_valid;
  input [LINE_W-1:0] lq_rrb_line;
  input [WAY_W-1:0] lq_rrb_way;
  input [SSN_W-1:0] lq_rrb_ptr;
  output rrb_lq_grant;
  input [ENTRIES-1:0] sb_hit;
  input dp_park_valid_m1;
  input [IDX_W-1:0] dp_park_idx_m1;
  input coh_repl_park_valid;
  input [IDX_W-1:0] coh_repl_park_idx;
  input dp_vicq_valid_m1;
  input [SET_W-1:0] coh_pin_q_set;
  input sq_flush_valid;
  input [ENTRIES-1:0] entry_valid;
  input [ENTRIES-1:0] entry_rel;
  input [ENTRIES-1:0] entry_open;
  input [ENTRIES-1:0] entry_home;
  input [ENTRIES-1:0] entry_repl;
  input [ENTRIES*LINE_W-1:0] entry_line;
  input [ENTRIES*SSN_W-1:0] entry_ptr;
  input group_full;
  input [GROUP_W-1:0] group_count;
  input sb_bound_valid;
  input [SSN_W-1:0] sb_bound_ssn;
  output [LINE_W-1:0] req_a_line;
  output [WAY_W-1:0] req_a_way;
  output [SSN_W-1:0] req_a_ptr;
  output [LINE_W-1:0] req_b_line;
  output [WAY_W-1:0] req_b_way;
  output [SSN_W-1:0] req_b_ptr;
  output [ENTRIES-1:0] alloc_a_vec;
  output [ENTRIES-1:0] alloc_b_vec;
  output [ENTRIES-1:0] fwd_a_vec;
  output [ENTRIES-1:0] fwd_b_vec;
  output [ENTRIES-1:0] store_vec;
  output [ENTRIES-1:0] join_vec;
  output [1:0] join_flags;
  output [1:0] grant_ptr_valid;
  output [2*SSN_W-1:0] grant_ptr;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function ssn_before;
    input [SSN_W-1:0] earlier;
    input [SSN_W-1:0] later;
    reg [SSN_W-1:0] distance;
    begin
      distance   = later - earlier;
      ssn_before = (distance != {SSN_W{1'b0}}) && !distance[SSN_W-1];
    end
  endfunction

  function [CNT_W-1:0] count_ones;
    input [ENTRIES-1:0] bits;
    integer bit_index;
    begin
      count_ones = {CNT_W{1'b0}};
      for (bit_index = 0; bit_index < ENTRIES; bit_index = bit_index + 1) begin
        count_ones = count_ones + {{(CNT_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Effective requests
  // --------------------------------------------------------------------------

  // Request A is the SB drain; request B is the LQ load. Both to one line
  // make a single store-type request with the younger pointer, granted to
  // both ports or to neither. Both valids arrive late, so each outcome is
  // worked out without them and chosen at the end. The pointer of a
  // committed store is never after a flush point, so only the load waits in
  // a flush cycle.
  wire mode_ok = (regs_mode_active == GRF_MODE_TSO_RRB) && !regs_mode_pending && regs_en_rrb;
  wire open_ok = mode_ok && !group_full;

  wire lq_live = lq_rrb_valid && !sq_flush_valid;
  wire lines_equal = sb_rrb_line_d0 == lq_rrb_line;
  wire same_line = sb_rrb_valid_d0 && lq_live && lines_equal;
  wire lq_younger = ssn_before(sb_rrb_ptr_d0, lq_rrb_ptr);

  assign req_a_line = sb_rrb_line_d0;
  assign req_a_way  = sb_rrb_way_d0;
  assign req_a_ptr  = (same_line && lq_younger) ? lq_rrb_ptr : sb_rrb_ptr_d0;
  assign req_b_line = lq_rrb_line;
  assign req_b_way  = lq_rrb_way;
  assign req_b_ptr  = lq_rrb_ptr;

  // --------------------------------------------------------------------------
  // Free entries
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] free_vec = ~entry_valid;
  wire [ENTRIES-1:0] free_first = free_vec & (~free_vec + 1'b1);
  wire [ENTRIES-1:0] free_rest = free_vec & ~free_first;
  wire [ENTRIES-1:0] free_second = free_rest & (~free_rest + 1'b1);
  wire free_one = |free_vec;
  wire free_two = |free_rest;

  // --------------------------------------------------------------------------
  // Line and set compares
  // --------------------------------------------------------------------------

  // The younger of two pointers is after another one when either of them is
  wire [ENTRIES-1:0] hit_a;
  wire [ENTRIES-1:0] hit_b;
  wire [ENTRIES-1:0] set_a;
  wire [ENTRIES-1:0] set_b;
  wire [ENTRIES-1:0] fwd_sb;
  wire [ENTRIES-1:0] fwd_lq;
  wire [ENTRIES-1:0] parking = ({{(ENTRIES - 1) {1'b0}}, dp_park_valid_m1} << dp_park_idx_m1) |
                               ({{(ENTRIES - 1) {1'b0}}, coh_repl_park_valid} << coh_repl_park_idx);
  wire [ENTRIES-1:0] blocked = entry_rel | entry_home | entry_repl | parking;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_cmp
      wire [LINE_W-1:0] line = entry_line[entry*LINE_W+:LINE_W];
      wire [ SSN_W-1:0] ptr = entry_ptr[entry*SSN_W+:SSN_W];

      assign hit_a[entry]  = entry_valid[entry] && sb_hit[entry];
      assign hit_b[entry]  = entry_valid[entry] && (line == lq_rrb_line);
      assign set_a[entry]  = entry_valid[entry] && (line[SET_W-1:0] == sb_rrb_line_d0[SET_W-1:0]);
      assign set_b[entry]  = entry_valid[entry] && (line[SET_W-1:0] == lq_rrb_line[SET_W-1:0]);
      assign fwd_sb[entry] = ssn_before(ptr, sb_rrb_ptr_d0);
      assign fwd_lq[entry] = ssn_before(ptr, lq_rrb_ptr);
    end
  endgenerate

  // A victim being chosen in the set could be the line of a new entry. A
  // snoop of the line in m1 or m2 is kept out by the SB and the LQ, which
  // never offer such a request.
  wire busy_a = dp_vicq_valid_m1 && (sb_rrb_line_d0[SET_W-1:0] == coh_pin_q_set);
  wire busy_b = dp_vicq_valid_m1 && (lq_rrb_line[SET_W-1:0] == coh_pin_q_set);

  // Nothing older than the youngest open boundary is granted
  wire bound_sb = !sb_bound_valid || !ssn_before(sb_rrb_ptr_d0, sb_bound_ssn);
  wire bound_lq = !sb_bound_valid || !ssn_before(lq_rrb_ptr, sb_bound_ssn);
  wire [CNT_W-1:0] a_pins = count_ones(set_a);
  wire [CNT_W-1:0] b_pins = count_ones(set_b);
  wire same_set = sb_rrb_line_d0[SET_W-1:0] == lq_rrb_line[SET_W-1:0];

  // --------------------------------------------------------------------------
  // Outcomes with and without the load
  // --------------------------------------------------------------------------

  // The load's valid is the latest input, so the grants and entry updates
  // are worked out for both of its values and chosen at the end. Case 1 is
  // the outcome with the load live.
  localparam integer CASES = 2;

  wire [CASES-1:0] case_grant_a;
  wire [CASES-1:0] case_lq_grant;
  wire [CASES*ENTRIES-1:0] case_alloc_a_vec;
  wire [CASES*ENTRIES-1:0] case_alloc_b_vec;
  wire [CASES*ENTRIES-1:0] case_fwd_a_vec;
  wire [CASES*ENTRIES-1:0] case_fwd_b_vec;
  wire [CASES*ENTRIES-1:0] case_join_vec;
  wire [CASES*2-1:0] case_join_flags;
  wire [CASES*2-1:0] case_grant_ptr_valid;

  genvar load;
  generate
    for (load = 0; load < CASES; load = load + 1) begin : g_load
      wire live = load == 1;

      // Request A, alone and joined by the load
      wire a_hit = |hit_a;
      wire a_hit_ok = !(|(hit_a & blocked));
      wire a_hit_open = |(hit_a & entry_open);
      wire a_fwd_alone = |(hit_a & fwd_sb);
      wire a_fwd_joint = |(hit_a & (fwd_sb | fwd_lq));
      wire a_join_alone = !a_hit || (a_fwd_alone && !a_hit_open);
      wire a_join_joint = !a_hit || (a_fwd_joint && !a_hit_open);
      wire a_fits = open_ok && !busy_a && (a_hit ? a_hit_ok : (free_one && (a_pins < PIN_LIMIT)));
      wire a_ok_alone = a_fits && bound_sb;
      wire a_ok_joint = a_fits && bound_sb && bound_lq;
      wire joint = live && lines_equal;
      wire same = sb_rrb_valid_d0 && joint;
      wire grant_a = sb_rrb_valid_d0 && (joint ? a_ok_joint : a_ok_alone);
      wire a_fwd = joint ? a_fwd_joint : a_fwd_alone;
      wire alloc_a = grant_a && !a_hit;
      wire a_joins = grant_a && (joint ? a_join_joint : a_join_alone);

      // Request B, after the effects of A
      wire b_hit = |hit_b;
      wire b_hit_ok = !(|(hit_b & blocked));
      wire b_fwd = |(hit_b & fwd_lq);
      wire b_join = !b_hit || (b_fwd && !(|(hit_b & entry_open)));
      wire b_pin_alone = b_pins < PIN_LIMIT;
      wire b_pin_after_a = b_pins < PIN_LIMIT - 1'b1;
      wire b_room_alone = group_count < GROUP_SIZE;
      wire b_room_after_a = group_count < GROUP_SIZE - 1'b1;
      wire b_pin_ok = (alloc_a && same_set) ? b_pin_after_a : b_pin_alone;
      wire b_room = !b_join || (a_joins ? b_room_after_a : b_room_alone);
      wire b_free = alloc_a ? free_two : free_one;
      wire b_fits = b_hit ? b_hit_ok : (b_free && b_pin_ok);
      wire grant_b = live && !same && open_ok && bound_lq && !busy_b && b_fits && b_room;
      wire alloc_b = grant_b && !b_hit;

      // Entry updates
      wire [ENTRIES-1:0] slot_b = alloc_a ? free_second : free_first;

      assign case_grant_a[load] = grant_a;
      assign case_lq_grant[load] = same ? grant_a : grant_b;
      assign case_alloc_a_vec[load*ENTRIES+:ENTRIES] = alloc_a ? free_first : {ENTRIES{1'b0}};
      assign case_alloc_b_vec[load*ENTRIES+:ENTRIES] = alloc_b ? slot_b : {ENTRIES{1'b0}};
      assign case_fwd_a_vec[load*ENTRIES+:ENTRIES] =
          grant_a ? (hit_a & (joint ? (fwd_sb | fwd_lq) : fwd_sb)) : {ENTRIES{1'b0}};
      assign case_fwd_b_vec[load*ENTRIES+:ENTRIES] = grant_b ? (hit_b & fwd_lq) : {ENTRIES{1'b0}};
      assign case_join_vec[load*ENTRIES+:ENTRIES] =
          (a_joins ? (a_hit ? hit_a : free_first) : {ENTRIES{1'b0}}) |
          (grant_b && b_join ? (b_hit ? hit_b : slot_b) : {ENTRIES{1'b0}});
      assign case_join_flags[load*2+:2] = {grant_b && b_join, a_joins};

      // Pointers that may have become the youngest
      assign case_grant_ptr_valid[load*2+:2] = {
        grant_b && (alloc_b || b_fwd), grant_a && (alloc_a || a_fwd)
      };
    end
  endgenerate

  wire pick = lq_live;

  assign rrb_sb_grant_d0 = case_grant_a[pick];
  assign rrb_lq_grant = case_lq_grant[pick];
  assign alloc_a_vec = case_alloc_a_vec[pick*ENTRIES+:ENTRIES];
  assign alloc_b_vec = case_alloc_b_vec[pick*ENTRIES+:ENTRIES];
  assign fwd_a_vec = case_fwd_a_vec[pick*ENTRIES+:ENTRIES];
  assign fwd_b_vec = case_fwd_b_vec[pick*ENTRIES+:ENTRIES];
  assign store_vec = case_grant_a[pick] ? hit_a : {ENTRIES{1'b0}};
  assign join_vec = case_join_vec[pick*ENTRIES+:ENTRIES];
  assign join_flags = case_join_flags[pick*2+:2];
  assign grant_ptr_valid = case_grant_ptr_valid[pick*2+:2];
  assign grant_ptr = {req_b_ptr, req_a_ptr};

endmodule
