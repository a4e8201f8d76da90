// ============================================================================
// grf_rrb_sva.sv : bound checker for grf_rrb
// ============================================================================

module grf_rrb_sva #(
    parameter int ENTRIES    = 16,
    parameter int IDX_W      = 4,
    parameter int LINE_W     = 38,
    parameter int SET_W      = 6,
    parameter int WAY_W      = 3,
    parameter int SSN_W      = 8,
    parameter int SNP_W      = 6,
    parameter int MSHR_W     = 3,
    parameter int MSHRS      = 8,
    parameter int GROUP      = 2,
    parameter int MAX_PINNED = 7,
    parameter int SB_ENTRIES = 16,
    parameter int SB_IDX_W   = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [                   1:0] regs_mode_active,
    input logic                          regs_mode_pending,
    input logic                          regs_en_rrb,
    input logic                          sb_rrb_valid_d0,
    input logic                          rrb_sb_grant_d0,
    input logic                          sb_boundary_valid,
    input logic                          sb_bound_valid,
    input logic [             SSN_W-1:0] sb_bound_ssn,
    input logic                          lq_rrb_valid,
    input logic                          lq_rrb_held,
    input logic                          rrb_lq_grant,
    input logic [             SSN_W-1:0] lq_rrb_ptr,
    input logic [             SSN_W-1:0] sb_ssn_oldest,
    input logic                          sb_ssn_any,
    input logic                          sq_flush_valid,
    input logic [             SSN_W-1:0] sq_flush_ssn,
    input logic [             SSN_W-1:0] sb_rrb_ptr_d0,
    input logic [             SSN_W-1:0] rrb_max_ptr,
    input logic                          rrb_snp_park_m1,
    input logic [             IDX_W-1:0] rrb_snp_idx_m1,
    input logic                          dp_park_valid_m1,
    input logic [             IDX_W-1:0] dp_park_idx_m1,
    input logic [             SNP_W-1:0] dp_park_snp_id_m1,
    input logic                          rrb_rel_valid,
    input logic [             IDX_W-1:0] rrb_rel_idx,
    input logic [             SNP_W-1:0] rrb_rel_snp_id,
    input logic [                   3:0] rrb_rel_age,
    input logic                          dp_rel_ready,
    input logic                          dp_snp_res_valid_m3,
    input logic                          dp_snp_res_rel_m3,
    input logic                          coh_snp_res_ready,
    input logic                          coh_repl_park_valid,
    input logic [             IDX_W-1:0] coh_repl_park_idx,
    input logic [            MSHR_W-1:0] coh_repl_park_mshr,
    input logic                          mshr_repl_withdraw,
    input logic [            MSHR_W-1:0] mshr_repl_withdraw_idx,
    input logic                          rrb_repl_rel_valid,
    input logic [            MSHR_W-1:0] rrb_repl_rel_mshr,
    input logic                          rrb_empty,
    input logic                          rrb_full,
    input logic                          rrb_max_ptr_valid,
    input logic                          rrb_group_full,
    input logic                          rrb_rel_pending,
    input logic                          rrb_ev_park,
    input logic                          rrb_ev_full,
    input logic [           ENTRIES-1:0] entry_valid,
    input logic [           ENTRIES-1:0] entry_rel,
    input logic [           ENTRIES-1:0] entry_open,
    input logic [           ENTRIES-1:0] entry_home,
    input logic [           ENTRIES-1:0] entry_repl,
    input logic [    ENTRIES*LINE_W-1:0] entry_line,
    input logic [     ENTRIES*WAY_W-1:0] entry_way,
    input logic [     ENTRIES*SSN_W-1:0] entry_ptr,
    input logic [    ENTRIES*MSHR_W-1:0] entry_mshr,
    input logic [           ENTRIES-1:0] alloc_a_vec,
    input logic [           ENTRIES-1:0] alloc_b_vec,
    input logic [           ENTRIES-1:0] fwd_a_vec,
    input logic [           ENTRIES-1:0] fwd_b_vec,
    input logic [           ENTRIES-1:0] store_vec,
    input logic [           ENTRIES-1:0] join_vec,
    input logic                          group_reopen,
    input logic [           ENTRIES-1:0] repl_accept_vec,
    input logic [               IDX_W:0] group_count,
    input logic [             IDX_W+1:0] answers_due,
    input logic                          gate_open,
    input logic [            LINE_W-1:0] sb_rrb_line_d0,
    input logic [          SB_IDX_W-1:0] sb_drn_idx_d0,
    input logic [        SB_ENTRIES-1:0] sb_alloc_vec,
    input logic [            LINE_W-1:0] sb_alloc_line,
    input logic [        SB_ENTRIES-1:0] sb_rrb_same_d0,
    input logic [SB_ENTRIES*ENTRIES-1:0] match_q,
    input logic [        SB_ENTRIES-1:0] row_write_q,
    input logic [           ENTRIES-1:0] made_a_q,
    input logic [           ENTRIES-1:0] made_b_q,
    input logic [        SB_ENTRIES-1:0] same_a_q,
    input logic [        SB_ENTRIES-1:0] same_b_q,
    input logic [           ENTRIES-1:0] sb_row,
    input logic                          rrb_rel_drn_hit,
    input logic [            LINE_W-1:0] rrb_rel_line
);

  // Ready cycles an entry may wait once its pointer is satisfied: one for
  // the release cycle, then one for each earlier release and for itself.
  // With ready low at most one cycle in two, every ready cycle but the
  // first may cost two cycles.
  localparam int READY_BOUND = ENTRIES + 1;
  localparam int CYCLE_BOUND = 2 * ENTRIES + 1;

  function automatic logic ssn_before(logic [SSN_W-1:0] earlier, logic [SSN_W-1:0] later);
    logic [SSN_W-1:0] distance;
    distance = later - earlier;
    return distance != '0 && !distance[SSN_W-1];
  endfunction

  function automatic logic [SSN_W-1:0] ptr_of(int entry);
    return entry_ptr[entry*SSN_W+:SSN_W];
  endfunction

  logic [ENTRIES-1:0] satisfied;
  logic [ENTRIES-1:0] moved;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      satisfied[entry] = !sb_ssn_any || ssn_before(ptr_of(entry), sb_ssn_oldest);
    end
    moved = fwd_a_vec | fwd_b_vec;
  end

  wire mode_ok = regs_mode_active == 2'd2 && !regs_mode_pending && regs_en_rrb;
  wire handed = rrb_rel_valid && dp_rel_ready;
  wire answered = dp_snp_res_valid_m3 && dp_snp_res_rel_m3 && coh_snp_res_ready;

  // --------------------------------------------------------------------------
  // Requests and grants
  // --------------------------------------------------------------------------

  a_grant_sb_request :
  assert property (@(posedge clk) disable iff (!rst_n) rrb_sb_grant_d0 |-> sb_rrb_valid_d0)
  else $error("grf_rrb: SB grant without a request");

  a_grant_lq_request :
  assert property (@(posedge clk) disable iff (!rst_n) rrb_lq_grant |-> lq_rrb_valid)
  else $error("grf_rrb: LQ grant without a request");

  a_grant_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrb_sb_grant_d0 || rrb_lq_grant |-> mode_ok && !rrb_group_full)
  else $error("grf_rrb: grant outside TSO with RRB, while pending or with the group full");

  a_boundary_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) sb_boundary_valid |-> rrb_group_full)
  else $error("grf_rrb: boundary marked while the open group has room");

  // RRB_FULL: every refused request and every boundary, a cycle later
  logic entry_refused;
  assign entry_refused = (sb_rrb_valid_d0 && !rrb_sb_grant_d0) ||
                         ((lq_rrb_valid && !rrb_lq_grant || lq_rrb_held) && !sq_flush_valid) ||
                         sb_boundary_valid;

  a_ev_full :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 rrb_ev_full == $past(entry_refused))
  else $error("grf_rrb: RRB_FULL event does not match the refusals of the last cycle");

  // Rule 4: no entry for an operation older than the youngest open boundary
  a_bound_sb :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrb_sb_grant_d0 |-> !(sb_bound_valid && ssn_before(
      sb_rrb_ptr_d0, sb_bound_ssn
  )))
  else
    $error(
        "grf_rrb: SB pointer %0d granted before the open boundary %0d", sb_rrb_ptr_d0, sb_bound_ssn
    );

  a_bound_lq :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrb_lq_grant |-> !(sb_bound_valid && ssn_before(
      lq_rrb_ptr, sb_bound_ssn
  )))
  else
    $error(
        "grf_rrb: LQ pointer %0d granted before the open boundary %0d", lq_rrb_ptr, sb_bound_ssn
    );

  a_sb_before_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_flush_valid && sb_rrb_valid_d0 |-> !ssn_before(
      sq_flush_ssn, sb_rrb_ptr_d0
  ))
  else $error("grf_rrb: SB pointer %0d after the flush point %0d", sb_rrb_ptr_d0, sq_flush_ssn);

  // An open boundary is a committed store, so a flush keeps it. Checked as at
  // or after, since a flush point half the SSN range away is before the
  // boundary in neither order.
  a_flush_keeps_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_flush_valid && sb_bound_valid |->
          sq_flush_ssn == sb_bound_ssn || ssn_before(sb_bound_ssn, sq_flush_ssn))
  else $error("grf_rrb: flush point %0d before the open boundary %0d", sq_flush_ssn, sb_bound_ssn);

  a_flush_keeps_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_flush_valid && sb_boundary_valid |->
          sq_flush_ssn == sb_rrb_ptr_d0 + 1'b1 || ssn_before(sb_rrb_ptr_d0 + 1'b1, sq_flush_ssn))
  else $error("grf_rrb: flush point %0d before the boundary marked now", sq_flush_ssn);

  // A request is made only past an incomplete store, so its pointer is at or
  // after the oldest incomplete SSN and within the SSN window
  a_request_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sb_rrb_valid_d0 || lq_rrb_valid) |-> sb_ssn_any &&
          (!sb_rrb_valid_d0 || sb_rrb_ptr_d0 == sb_ssn_oldest ||
           ssn_before(sb_ssn_oldest, sb_rrb_ptr_d0)) &&
          (!lq_rrb_valid || lq_rrb_ptr == sb_ssn_oldest || ssn_before(sb_ssn_oldest, lq_rrb_ptr)))
  else $error("grf_rrb: request pointer outside the SSN window of the oldest store %0d", sb_ssn_oldest);

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((alloc_a_vec | alloc_b_vec) & entry_valid) == '0 && (alloc_a_vec & alloc_b_vec) == '0)
  else $error("grf_rrb: entry allocated twice");

  // --------------------------------------------------------------------------
  // Registered line matches against a fresh compare
  // --------------------------------------------------------------------------

  // The checker keeps its own copy of every SB entry's line from the
  // allocations it sees, and compares each row of the match matrix with it
  // on every live RRB entry, every cycle but the one in which the row is
  // being written. A column still to be written is taken from its copy, as
  // the RRB reads it.
  logic [LINE_W-1:0] sb_line_copy[SB_ENTRIES];
  logic [SB_ENTRIES-1:0] sb_line_known = '0;
  logic [SB_ENTRIES-1:0] row_wrong;
  logic [SB_ENTRIES-1:0] row_settled;

  assign row_settled = sb_line_known & ~row_write_q;

  always_ff @(posedge clk) begin
    for (int sb_entry = 0; sb_entry < SB_ENTRIES; sb_entry++) begin
      if (sb_alloc_vec[sb_entry]) begin
        sb_line_copy[sb_entry]  <= sb_alloc_line;
        sb_line_known[sb_entry] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int sb_entry = 0; sb_entry < SB_ENTRIES; sb_entry++) begin
      row_wrong[sb_entry] = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        automatic
        logic
        held = made_a_q[entry] ? same_a_q[sb_entry] :
                               made_b_q[entry] ? same_b_q[sb_entry] : match_q[sb_entry*ENTRIES+entry];
        if (row_settled[sb_entry] && entry_valid[entry] &&
            held !== (sb_line_copy[sb_entry] == entry_line[entry*LINE_W+:LINE_W])) begin
          row_wrong[sb_entry] = 1'b1;
        end
      end
    end
  end

  a_match_rows :
  assert property (@(posedge clk) disable iff (!rst_n) row_wrong == '0)
  else $error("grf_rrb: line-match rows %b differ from a fresh compare", row_wrong);

  // The row of an offered drain is that of its line, and so is rule P-6
  logic [ENTRIES-1:0] drain_fresh;
  logic [ENTRIES-1:0] rel_fresh;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      drain_fresh[entry] = entry_valid[entry] && entry_line[entry*LINE_W+:LINE_W] == sb_rrb_line_d0;
    end
  end

  a_match_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_rrb_valid_d0 |-> (sb_row & entry_valid) == drain_fresh)
  else $error("grf_rrb: match row of SB entry %0d differs from its line", sb_drn_idx_d0);

  a_match_drain_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_rrb_valid_d0 |-> row_settled[sb_drn_idx_d0])
  else $error("grf_rrb: drain of SB entry %0d before its match row is written", sb_drn_idx_d0);

  a_match_drain_self :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_rrb_valid_d0 |-> sb_rrb_same_d0[sb_drn_idx_d0])
  else $error("grf_rrb: same-line vector of the drain leaves out its own entry");

  logic released_fresh;

  always_comb begin
    released_fresh = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_valid[entry] && entry_rel[entry] && entry_home[entry] &&
          entry_line[entry*LINE_W+:LINE_W] == sb_line_copy[sb_drn_idx_d0]) begin
        released_fresh = 1'b1;
      end
    end
  end

  a_rule_p6 :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_settled[sb_drn_idx_d0] |-> rrb_rel_drn_hit == released_fresh)
  else $error("grf_rrb: rule P-6 match differs from a compare of the released lines");

  // The hold covers the snoop offered to m0 now
  a_rule_p6_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_settled[sb_drn_idx_d0] && rrb_rel_valid && rrb_rel_line == sb_line_copy[sb_drn_idx_d0]
      |-> rrb_rel_drn_hit)
  else $error("grf_rrb: drain of the line of the offered released snoop not held");

  // --------------------------------------------------------------------------
  // Entry invariants
  // --------------------------------------------------------------------------

  // One entry a line, one entry a way, one slot an MSHR, and the pin limit
  logic line_twice;
  logic way_twice;
  logic mshr_twice;
  logic pins_over;

  always_comb begin
    line_twice = 1'b0;
    way_twice  = 1'b0;
    mshr_twice = 1'b0;
    pins_over  = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      automatic int set_pins = 0;
      for (int second = 0; second < ENTRIES; second++) begin
        automatic logic both = entry_valid[first] && entry_valid[second];
        automatic
        logic
        same_set = entry_line[first*LINE_W+:SET_W] == entry_line[second*LINE_W+:SET_W];
        set_pins += int'(both && same_set);
        if (second > first && both) begin
          line_twice |= entry_line[first*LINE_W+:LINE_W] == entry_line[second*LINE_W+:LINE_W];
          way_twice |= same_set && entry_way[first*WAY_W+:WAY_W] == entry_way[second*WAY_W+:WAY_W];
          mshr_twice |= entry_repl[first] && entry_repl[second] &&
              entry_mshr[first*MSHR_W+:MSHR_W] == entry_mshr[second*MSHR_W+:MSHR_W];
        end
      end
      pins_over |= set_pins > MAX_PINNED;
    end
  end

  a_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice)
  else $error("grf_rrb: two entries hold one line");

  a_way_once :
  assert property (@(posedge clk) disable iff (!rst_n) !way_twice)
  else $error("grf_rrb: two entries pin one way");

  a_mshr_once :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_twice)
  else $error("grf_rrb: two entries park one MSHR");

  a_pin_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !pins_over)
  else $error("grf_rrb: a set has more than %0d pinned ways", MAX_PINNED);

  a_slots_in_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((entry_home | entry_repl | entry_rel | entry_open) & ~entry_valid) == '0)
  else $error("grf_rrb: state left in a free entry");

  // Released the cycle after the pointer is satisfied, and not before
  wire [ENTRIES-1:0] due_release = entry_valid & ~entry_rel & satisfied & ~moved;
  wire [ENTRIES-1:0] held_back = entry_valid & ~entry_rel & ~satisfied & ~alloc_a_vec & ~alloc_b_vec;

  a_release_next :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ($past(due_release) & ~entry_rel) == '0)
  else
    $error(
        "grf_rrb: entries %0h not released the cycle after their pointer was satisfied",
        $past(
            due_release
        ) & ~entry_rel
    );

  a_no_early_release :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ($past(held_back) & entry_rel) == '0)
  else
    $error(
        "grf_rrb: entries %0h released before their pointer was satisfied",
        $past(
            held_back
        ) & entry_rel
    );

  // A merge never moves the pointer of an entry that holds a request
  a_parked_pointer_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((entry_home | entry_repl) & (moved | store_vec)) == '0)
  else $error("grf_rrb: merge into an entry with a parked request");

  // Parked snoop answered within the bound. Counted in ready cycles, and in
  // all cycles while ready has not been low twice in a row.
  int ready_wait[ENTRIES];
  int cycle_wait[ENTRIES];
  logic [ENTRIES-1:0] slow_pipe;
  logic ready_last;
  logic answer_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_last <= 1'b1;
      slow_pipe  <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        ready_wait[entry] <= 0;
        cycle_wait[entry] <= 0;
      end
    end else begin
      ready_last <= dp_rel_ready;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entry_home[entry] && (entry_rel[entry] || satisfied[entry])) begin
          ready_wait[entry] <= ready_wait[entry] + int'(dp_rel_ready);
          cycle_wait[entry] <= cycle_wait[entry] + 1;
          slow_pipe[entry]  <= slow_pipe[entry] || (!ready_last && !dp_rel_ready);
        end else begin
          ready_wait[entry] <= 0;
          cycle_wait[entry] <= 0;
          slow_pipe[entry]  <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    answer_late = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      answer_late |= ready_wait[entry] > READY_BOUND;
      answer_late |= !slow_pipe[entry] && cycle_wait[entry] > CYCLE_BOUND;
    end
  end

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !answer_late)
  else $error("grf_rrb: parked snoop held past the answer bound");

  a_group_limit :
  assert property (@(posedge clk) disable iff (!rst_n) group_count <= GROUP && $countones(
      entry_valid & entry_open
  ) <= group_count)
  else $error("grf_rrb: open group holds %0d entries", $countones(entry_valid & entry_open));

  // --------------------------------------------------------------------------
  // Release groups
  // --------------------------------------------------------------------------

  // The checker numbers the groups: a boundary or a reopening starts the
  // next one, and an entry takes the number of the group it joins last.
  int open_group;
  int group_of[ENTRIES];
  int handed_group;
  wire new_group = sb_boundary_valid || group_reopen;
  wire [ENTRIES-1:0] waiting = entry_valid & entry_rel & (entry_home | entry_repl);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_group   <= 0;
      handed_group <= 0;
      for (int entry = 0; entry < ENTRIES; entry++) group_of[entry] <= 0;
    end else begin
      open_group <= open_group + int'(new_group);
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (join_vec[entry]) group_of[entry] <= open_group + int'(new_group);
      end
      if (handed) handed_group <= group_of[rrb_rel_idx];
    end
  end

  // Requests released and not yet answered all belong to one group
  logic mixed_release;
  logic groups_alive;
  logic older_group_alive;
  int   first_group;

  always_comb begin
    mixed_release     = 1'b0;
    groups_alive      = 1'b0;
    older_group_alive = 1'b0;
    first_group       = -1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (waiting[entry]) begin
        if (first_group < 0) first_group = group_of[entry];
        mixed_release |= group_of[entry] != first_group;
        mixed_release |= answers_due != '0 && group_of[entry] != handed_group;
      end
      if (entry_valid[entry]) begin
        older_group_alive |= group_of[entry] != open_group;
        for (int other = 0; other < ENTRIES; other++) begin
          groups_alive |= entry_valid[other] && group_of[other] != group_of[entry];
        end
      end
    end
    mixed_release |= handed && answers_due != '0 && group_of[rrb_rel_idx] != handed_group;
  end

  a_one_group_released :
  assert property (@(posedge clk) disable iff (!rst_n) !mixed_release)
  else $error("grf_rrb: requests of two release groups released and unanswered");

  // The youngest pointer may be late to drop, never late to rise
  logic max_too_old;

  always_comb begin
    max_too_old = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      max_too_old |= entry_valid[entry] && ssn_before(rrb_max_ptr, ptr_of(entry));
    end
  end

  a_max_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) !max_too_old)
  else $error("grf_rrb: youngest pointer %0d older than an entry", rrb_max_ptr);

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrb_empty == (entry_valid == '0) && rrb_full == (&entry_valid) &&
      rrb_max_ptr_valid == !rrb_empty)
  else $error("grf_rrb: status outputs disagree with the entries");

  // --------------------------------------------------------------------------
  // Parking and hand-out
  // --------------------------------------------------------------------------

  a_park_follows_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_park_valid_m1 |-> rrb_snp_park_m1 && dp_park_idx_m1 == rrb_snp_idx_m1)
  else $error("grf_rrb: snoop parked without a match");

  a_park_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_park_valid_m1 |-> entry_valid[dp_park_idx_m1] && !entry_rel[dp_park_idx_m1] &&
      !entry_home[dp_park_idx_m1])
  else $error("grf_rrb: home slot of entry %0d not free", dp_park_idx_m1);

  a_repl_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_repl_park_valid |-> !(entry_valid[coh_repl_park_idx] && entry_repl[coh_repl_park_idx]))
  else $error("grf_rrb: replacement slot of entry %0d not free", coh_repl_park_idx);

  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrb_rel_valid && !dp_rel_ready |=> rrb_rel_valid)
  else $error("grf_rrb: released snoop withdrawn before it was taken");

  a_rel_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_valid & entry_rel & entry_home) != '0 |-> rrb_rel_valid)
  else $error("grf_rrb: released snoop not offered");

  a_rel_age :
  assert property (@(posedge clk) disable iff (!rst_n) rrb_rel_valid |-> rrb_rel_age >= 4'd2)
  else $error("grf_rrb: released snoop with age %0d", rrb_rel_age);

  a_due_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) answered |-> answers_due != '0)
  else $error("grf_rrb: released snoop answered that was not handed out");

  a_due_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) answers_due != '1)
  else $error("grf_rrb: too many released snoops unanswered");

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      answers_due != '0 || (entry_valid & entry_rel & (entry_home | entry_repl)) != '0
      |-> rrb_rel_pending)
  else $error("grf_rrb: released request not reported as pending");

  // Every parked snoop is handed out once, with its own id
  logic [ENTRIES-1:0] parked_shadow;
  logic [SNP_W-1:0] parked_id[ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_shadow <= '0;
    end else begin
      if (handed) begin
        parked_shadow[rrb_rel_idx] <= 1'b0;
      end
      if (dp_park_valid_m1) begin
        parked_shadow[dp_park_idx_m1] <= 1'b1;
        parked_id[dp_park_idx_m1]     <= dp_park_snp_id_m1;
      end
    end
  end

  a_park_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_park_valid_m1 |-> !parked_shadow[dp_park_idx_m1])
  else $error("grf_rrb: snoop parked over another in entry %0d", dp_park_idx_m1);

  a_hand_out_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      handed |-> parked_shadow[rrb_rel_idx] && rrb_rel_snp_id == parked_id[rrb_rel_idx])
  else $error("grf_rrb: snoop handed out from entry %0d that holds none", rrb_rel_idx);

  a_parked_kept :
  assert property (@(posedge clk) disable iff (!rst_n) parked_shadow == (entry_valid & entry_home))
  else
    $error(
        "grf_rrb: parked snoops %0h but home slots %0h", parked_shadow, entry_valid & entry_home
    );

  // Every replacement park is released or withdrawn once
  logic [MSHRS-1:0] repl_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repl_shadow <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if ((rrb_repl_rel_valid && rrb_repl_rel_mshr == mshr) ||
            (mshr_repl_withdraw && mshr_repl_withdraw_idx == mshr)) begin
          repl_shadow[mshr] <= 1'b0;
        end
      end
      if (coh_repl_park_valid) begin
        repl_shadow[coh_repl_park_mshr] <= 1'b1;
      end
    end
  end

  a_repl_rel_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrb_repl_rel_valid |-> repl_shadow[rrb_repl_rel_mshr])
  else $error("grf_rrb: replacement for MSHR %0d released that was not parked", rrb_repl_rel_mshr);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  logic set_pins_max;

  always_comb begin
    set_pins_max = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      automatic int set_pins = 0;
      for (int second = 0; second < ENTRIES; second++) begin
        set_pins += int'(entry_valid[first] && entry_valid[second] &&
                         entry_line[first*LINE_W+:SET_W] == entry_line[second*LINE_W+:SET_W]);
      end
      set_pins_max |= set_pins == MAX_PINNED;
    end
  end

  rrb_groups_several :
  cover property (@(posedge clk) disable iff (!rst_n) groups_alive);
  rrb_entries_all :
  cover property (@(posedge clk) disable iff (!rst_n) &entry_valid);
  rrb_set_pins_max :
  cover property (@(posedge clk) disable iff (!rst_n) set_pins_max);
  rrb_boundary_group_alive :
  cover property (@(posedge clk) disable iff (!rst_n) sb_boundary_valid && older_group_alive);

  // --------------------------------------------------------------------------
  // Clock gate and reset
  // --------------------------------------------------------------------------

  a_gate_open_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_a_vec | alloc_b_vec | moved | store_vec | repl_accept_vec) != '0 ||
      sq_flush_valid || dp_park_valid_m1 |-> gate_open)
  else $error("grf_rrb: payload written while its clock is gated");

  // Checked from one cycle after the first fall of rst_n, because a random
  // start state can hold the synchronized reset low from time 0 with no
  // falling edge, and the flops are then cleared by the first clock edge
  logic reset_applied = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !rrb_sb_grant_d0 && !rrb_lq_grant && !rrb_snp_park_m1 && !rrb_rel_valid &&
                 !rrb_repl_rel_valid && !rrb_ev_park && !rrb_ev_full && rrb_empty)
  else $error("grf_rrb: output active during reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rrb_sb_grant_d0,
        rrb_lq_grant,
        rrb_snp_park_m1,
        rrb_rel_valid,
        rrb_repl_rel_valid,
        rrb_empty,
        rrb_full,
        rrb_group_full,
        rrb_rel_pending,
        rrb_ev_park,
        rrb_ev_full,
        entry_valid,
        entry_rel,
        entry_home,
        entry_repl
      }
  ))
  else $error("grf_rrb: control output unknown");

endmodule

bind grf_rrb grf_rrb_sva #(
    .ENTRIES   (GRF_RRB_ENTRIES),
    .IDX_W     (GRF_RRB_IDX_W),
    .LINE_W    (GRF_LINE_ADDR_W),
    .SET_W     (GRF_SET_W),
    .WAY_W     (GRF_WAY_W),
    .SSN_W     (GRF_SSN_W),
    .SNP_W     (GRF_SNP_ID_W),
    .MSHR_W    (GRF_MSHR_IDX_W),
    .MSHRS     (GRF_MSHR_ENTRIES),
    .GROUP     (GRF_RRB_GROUP),
    .MAX_PINNED(GRF_MAX_PINNED),
    .SB_ENTRIES(GRF_SB_ENTRIES),
    .SB_IDX_W  (GRF_SB_IDX_W)
) u_grf_rrb_sva (
    .group_count(group_count_q),
    .answers_due(u_rel.due_q),
    .*
);

// ============================================================================
// Answer reservation at every release of a parked snoop
// ============================================================================

module grf_rrb_resv_sva #(
    parameter int ENTRIES    = 16,
    parameter int IDX_W      = 4,
    parameter int SSN_W      = 8,
    parameter int SB_ENTRIES = 16,
    parameter int SB_IDX_W   = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        coh_resv_ok,
    input logic [           SSN_W-1:0] sb_ssn_oldest,
    input logic                        sb_ssn_any,
    input logic                        dp_park_valid_m1,
    input logic [           IDX_W-1:0] dp_park_idx_m1,
    input logic [         ENTRIES-1:0] entry_valid,
    input logic [         ENTRIES-1:0] entry_rel,
    input logic [         ENTRIES-1:0] entry_home,
    input logic [   ENTRIES*SSN_W-1:0] entry_ptr,
    input logic [         ENTRIES-1:0] fwd_a_vec,
    input logic [         ENTRIES-1:0] fwd_b_vec,
    // events that can complete the oldest incomplete op
    input logic                        sb_drn_valid_d0,
    input logic                        dp_drn_ready_d0,
    input logic                        sb_drn_ooo_d0,
    input logic [        SB_IDX_W-1:0] sb_drn_idx_d0,
    input logic [SB_ENTRIES*SSN_W-1:0] sb_entry_ssn_old,
    input logic [      SB_ENTRIES-1:0] sb_entry_drop,
    input logic                        atom_mp_valid,
    input logic [           SSN_W-1:0] atom_mp_ssn,
    input logic                        atom_sc_fail_early,
    input logic [           SSN_W-1:0] atom_seq_ssn,
    input logic                        sq_atom_valid,
    input logic                        sq_atom_device,
    input logic                        atom_sq_ready,
    input logic [           SSN_W-1:0] sq_atom_ssn,
    input logic                        sq_leave_fire,
    input logic                        sq_cmt_valid,
    input logic                        sb_cmt_ready,
    input logic                        sq_cmt_fence,
    input logic [           SSN_W-1:0] sq_cmt_ssn,
    input logic                        core_st_alloc_valid,
    input logic [           SSN_W-1:0] lsu_ssn_next
);

  localparam int SSNS = 1 << SSN_W;
  localparam logic [SSN_W-1:0] SSN_ONE = 1;

  function automatic logic ssn_before(logic [SSN_W-1:0] earlier, logic [SSN_W-1:0] later);
    logic [SSN_W-1:0] distance;
    distance = later - earlier;
    return distance != '0 && !distance[SSN_W-1];
  endfunction

  logic [SSN_W-1:0] oldest_last;
  logic             any_last;
  logic             resv_last;
  logic             mp_valid_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_last   <= '0;
      any_last      <= 1'b1;
      resv_last     <= 1'b0;
      mp_valid_last <= 1'b0;
    end else begin
      oldest_last   <= sb_ssn_oldest;
      any_last      <= sb_ssn_any;
      resv_last     <= coh_resv_ok;
      mp_valid_last <= atom_mp_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Reservation at each completing event
  // --------------------------------------------------------------------------

  // Every event that can complete the oldest incomplete op marks the SSN it
  // completes with coh_resv_ok of the cycle in which it was allowed. A leave
  // of the SQ head marks its own SSN and the next one, because the leave
  // completes an op that never completes by itself as well as a fence or
  // performed op that it makes the head. An atomic is allowed in the cycle
  // before it is offered to the pipe. A mark lives until its SSN is given to
  // a new op.
  logic [SSNS-1:0] event_seen;
  logic [SSNS-1:0] event_held;

  wire drain_event = sb_drn_valid_d0 && dp_drn_ready_d0 && !sb_drn_ooo_d0;
  wire mp_event = atom_mp_valid && !mp_valid_last;
  wire device_event = sq_atom_valid && sq_atom_device && atom_sq_ready;
  wire leave_event = sq_leave_fire && !(sq_cmt_valid && sb_cmt_ready && !sq_cmt_fence);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_seen <= '0;
      event_held <= '0;
    end else begin
      if (core_st_alloc_valid) event_seen[lsu_ssn_next] <= 1'b0;

      if (drain_event) begin
        event_seen[sb_entry_ssn_old[sb_drn_idx_d0*SSN_W+:SSN_W]] <= 1'b1;
        event_held[sb_entry_ssn_old[sb_drn_idx_d0*SSN_W+:SSN_W]] <= coh_resv_ok;
      end
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        if (sb_entry_drop[entry]) begin
          event_seen[sb_entry_ssn_old[entry*SSN_W+:SSN_W]] <= 1'b1;
          event_held[sb_entry_ssn_old[entry*SSN_W+:SSN_W]] <= coh_resv_ok;
        end
      end
      if (mp_event) begin
        event_seen[atom_mp_ssn] <= 1'b1;
        event_held[atom_mp_ssn] <= resv_last;
      end
      if (atom_sc_fail_early) begin
        event_seen[atom_seq_ssn] <= 1'b1;
        event_held[atom_seq_ssn] <= coh_resv_ok;
      end
      if (device_event) begin
        event_seen[sq_atom_ssn] <= 1'b1;
        event_held[sq_atom_ssn] <= coh_resv_ok;
      end
      if (leave_event) begin
        event_seen[sq_cmt_ssn]         <= 1'b1;
        event_held[sq_cmt_ssn]         <= coh_resv_ok;
        event_seen[sq_cmt_ssn+SSN_ONE] <= 1'b1;
        event_held[sq_cmt_ssn+SSN_ONE] <= coh_resv_ok;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Release of a parked snoop
  // --------------------------------------------------------------------------

  // An entry is released in the cycle in which its pointer is satisfied. The
  // pointer is satisfied by a completion when the report of the cycle before
  // did not yet satisfy it, and that completion is of the op the report of
  // the cycle before named. Otherwise a flush moved the pointer back to a
  // store that was already complete, and no store completes.
  logic [ENTRIES-1:0] parked;
  logic [ENTRIES-1:0] by_completion;
  logic [ENTRIES-1:0] by_flush;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      automatic logic [SSN_W-1:0] ptr = entry_ptr[entry*SSN_W+:SSN_W];
      automatic logic satisfied = !sb_ssn_any || ssn_before(ptr, sb_ssn_oldest);
      automatic logic satisfied_last = !any_last || ssn_before(ptr, oldest_last);
      automatic
      logic
      releasing = entry_valid[entry] && !entry_rel[entry] && satisfied &&
          !fwd_a_vec[entry] && !fwd_b_vec[entry];
      parked[entry] = entry_home[entry] || (dp_park_valid_m1 && dp_park_idx_m1 == entry);
      by_completion[entry] = releasing && parked[entry] && !satisfied_last;
      by_flush[entry] = releasing && parked[entry] && satisfied_last;
    end
  end

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      by_completion != '0 |-> event_seen[oldest_last] && event_held[oldest_last])
  else
    $error(
        "grf_rrb: entries %0h with a parked snoop released by the completion of SSN %0d, %s",
        $sampled(
            by_completion
        ),
        $sampled(
            oldest_last
        ),
        $sampled(
            event_seen[oldest_last]
        ) ? "allowed without the answer reservation" : "which no reserved event completed"
    );

  rrb_release_parked :
  cover property (@(posedge clk) disable iff (!rst_n) by_completion != '0);
  rrb_release_parked_by_flush :
  cover property (@(posedge clk) disable iff (!rst_n) by_flush != '0);
  rrb_release_resv_short :
  cover property (@(posedge clk) disable iff (!rst_n) by_completion != '0 && !coh_resv_ok);

endmodule
