// ============================================================================
// grf_lq_cpl.v : load completion, squash, RRB path and device loads
// ============================================================================

module grf_lq_cpl (
    clk,
    rst_n,
    head,
    from_head,
    entry_valid,
    entry_retire,
    entry_remove,
    entry_rob,
    entry_ptr,
    entry_addr,
    entry_size,
    entry_signed,
    entry_way,
    entry_exc,
    entry_wr_ok,
    entry_wr_open,
    entry_dev_wait,
    entry_perf_open,
    entry_cpl_tso,
    entry_cpl_wmo,
    entry_rrb_elig,
    entry_squash_cand,
    entry_mark_snp,
    core_rob_head,
    core_flush_valid,
    regs_mode_active,
    regs_mode_pending,
    regs_en_rrb,
    sq_noaddr_ssn,
    sq_noaddr_any,
    sq_atomic_ssn,
    sq_atomic_any,
    rrb_lq_grant,
    rrb_group_full,
    sb_bound_valid,
    sb_bound_ssn,
    sq_rrbq_ok,
    sb_rrbq_ok,
    dp_snp_line_valid_m1,
    dp_snp_line_m1,
    dp_snp_line_valid_m2,
    dp_snp_line_m2,
    dp_lost_valid,
    dp_lost_line,
    dp_lost_kind,
    dp_vicq_valid_m1,
    dp_vicq_set_m1,
    atom_dev_ready,
    atom_dev_done_valid,
    atom_dev_done_idx,
    atom_dev_done_exc,
    lsu_ld_cpl_valid,
    lsu_ld_cpl_rob,
    lsu_ld_cpl_exc,
    lsu_squash_valid,
    lsu_squash_rob,
    lq_rrb_valid,
    lq_rrb_held,
    lq_rrb_line,
    lq_rrb_way,
    lq_rrb_ptr,
    lq_rrbq_valid,
    lq_rrbq_line,
    lq_rrbq_ptr,
    lq_dev_valid,
    lq_dev_idx,
    lq_dev_addr,
    lq_dev_size,
    lq_dev_signed,
    lq_dev_rob,
    lq_dev_ptr,
    lq_ev_load,
    lq_ev_snp_squash,
    sqb_mask,
    cpl_set,
    dev_done,
    dev_done_exc,
    lq_dev_kill
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_LQ_ENTRIES;
  localparam integer IDX_W = GRF_LQ_IDX_W;
  localparam integer ROB_W = GRF_ROB_TAG_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer PA_W = GRF_PA_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer SET_W = GRF_SET_W;

  input clk;
  input rst_n;
  input [IDX_W-1:0] head;
  input [ENTRIES-1:0] from_head;

  input [ENTRIES-1:0] entry_valid;
  input [ENTRIES-1:0] entry_retire;
  input [ENTRIES-1:0] entry_remove;
  input [ENTRIES*ROB_W-1:0] entry_rob;
  input [ENTRIES*SSN_W-1:0] entry_ptr;
  input [ENTRIES*PA_W-1:0] entry_addr;
  input [ENTRIES*2-1:0] entry_size;
  input [ENTRIES-1:0] entry_signed;
  input [ENTRIES*WAY_W-1:0] entry_way;
  input [ENTRIES*2-1:0] entry_exc;
  input [ENTRIES-1:0] entry_wr_ok;
  input [ENTRIES-1:0] entry_wr_open;
  input [ENTRIES-1:0] entry_dev_wait;
  input [ENTRIES-1:0] entry_perf_open;
  input [ENTRIES-1:0] entry_cpl_tso;
  input [ENTRIES-1:0] entry_cpl_wmo;
  input [ENTRIES-1:0] entry_rrb_elig;
  input [ENTRIES-1:0] entry_squash_cand;
  input [ENTRIES-1:0] entry_mark_snp;

  input [ROB_W-1:0] core_rob_head;
  input core_flush_valid;
  input [1:0] regs_mode_active;
  input regs_mode_pending;
  input regs_en_rrb;
  input [SSN_W-1:0] sq_noaddr_ssn;
  input sq_noaddr_any;
  input [SSN_W-1:0] sq_atomic_ssn;
  input sq_atomic_any;
  input rrb_lq_grant;
  input rrb_group_full;
  input sb_bound_valid;
  input [SSN_W-1:0] sb_bound_ssn;
  input sq_rrbq_ok;
  input sb_rrbq_ok;
  input dp_snp_line_valid_m1;
  input [LINE_W-1:0] dp_snp_line_m1;
  input dp_snp_line_valid_m2;
  input [LINE_W-1:0] dp_snp_line_m2;
  input dp_lost_valid;
  input [LINE_W-1:0] dp_lost_line;
  input [1:0] dp_lost_kind;
  input dp_vicq_valid_m1;
  input [SET_W-1:0] dp_vicq_set_m1;
  input atom_dev_ready;
  input atom_dev_done_valid;
  input [IDX_W-1:0] atom_dev_done_idx;
  input [1:0] atom_dev_done_exc;

  output reg [1:0] lsu_ld_cpl_valid;
  output reg [2*ROB_W-1:0] lsu_ld_cpl_rob;
  output reg [3:0] lsu_ld_cpl_exc;
  output reg lsu_squash_valid;
  output reg [ROB_W-1:0] lsu_squash_rob;
  output lq_rrb_valid;
  output lq_rrb_held;
  output [LINE_W-1:0] lq_rrb_line;
  output [WAY_W-1:0] lq_rrb_way;
  output [SSN_W-1:0] lq_rrb_ptr;
  output reg lq_rrbq_valid;
  output reg [LINE_W-1:0] lq_rrbq_line;
  output reg [SSN_W-1:0] lq_rrbq_ptr;
  output reg lq_dev_valid;
  output reg [IDX_W-1:0] lq_dev_idx;
  output reg [PA_W-1:0] lq_dev_addr;
  output reg [1:0] lq_dev_size;
  output reg lq_dev_signed;
  output reg [ROB_W-1:0] lq_dev_rob;
  output reg [SSN_W-1:0] lq_dev_ptr;
  output reg [1:0] lq_ev_load;
  output reg lq_ev_snp_squash;
  output reg [ENTRIES-1:0] sqb_mask;
  output [ENTRIES-1:0] cpl_set;
  output [ENTRIES-1:0] dev_done;
  output [1:0] dev_done_exc;
  output lq_dev_kill;

  function ssn_before;
    input [SSN_W-1:0] first;
    input [SSN_W-1:0] second;
    reg [SSN_W-1:0] distance;
    begin
      distance   = second - first;
      ssn_before = (distance != {SSN_W{1'b0}}) && !distance[SSN_W-1];
    end
  endfunction

  function [IDX_W-1:0] encode;
    input [ENTRIES-1:0] onehot;
    integer position;
    begin
      encode = {IDX_W{1'b0}};
      for (position = 0; position < ENTRIES; position = position + 1) begin
        if (onehot[position]) encode = encode | position[IDX_W-1:0];
      end
    end
  endfunction

  function [ENTRIES-1:0] decode;
    input [IDX_W-1:0] index;
    begin
      decode = {{(ENTRIES - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Squash barrier
  // --------------------------------------------------------------------------

  reg sqb_valid_q;
  reg [IDX_W-1:0] sqb_idx_q;

  // A violation is raised from its mark in the next cycle. Every load at or
  // younger than a raised mark is kept from completing in that cycle, so a
  // squash never names a load completed with it or ahead of it.
  wire [ENTRIES-1:0] squash_pool = entry_squash_cand & entry_valid & ~sqb_mask;
  wire [ENTRIES-1:0] squash_older;

  grf_lq_older u_squash_older (
      .request(squash_pool),
      .from_head(from_head),
      .older(squash_older)
  );

  // A flush cycle raises nothing: marks of surviving loads are raised next
  // cycle, and the ROB tag of a removed load may be reused at once.
  wire [ENTRIES-1:0] squash_first = squash_pool & ~squash_older;
  wire [ENTRIES-1:0] squash_block = squash_pool | squash_older;
  wire squash_raise = |squash_pool && !core_flush_valid;
  wire [IDX_W-1:0] squash_idx = encode(squash_first);

  reg [ROB_W-1:0] squash_rob;
  reg squash_snoop;
  integer scan;
  always @(*) begin
    squash_rob   = {ROB_W{1'b0}};
    squash_snoop = 1'b0;
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (squash_first[scan]) begin
        squash_rob   = squash_rob | entry_rob[scan*ROB_W+:ROB_W];
        squash_snoop = squash_snoop | entry_mark_snp[scan];
      end
    end
  end

  // A new barrier takes the blocked set of its own raise. A kept one is
  // extended from the present head, so slots freed by retirement, which
  // are younger from the next cycle on, join it.
  wire [ENTRIES-1:0] sqb_onehot = decode(sqb_idx_q) & {ENTRIES{sqb_valid_q}};
  wire [ENTRIES-1:0] sqb_younger;

  grf_lq_older u_sqb_older (
      .request  (sqb_onehot),
      .from_head(from_head),
      .older    (sqb_younger)
  );

  wire sqb_keep = sqb_valid_q && !entry_remove[sqb_idx_q] && !entry_retire[sqb_idx_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqb_valid_q      <= 1'b0;
      sqb_idx_q        <= {IDX_W{1'b0}};
      sqb_mask         <= {ENTRIES{1'b0}};
      lsu_squash_valid <= 1'b0;
      lsu_squash_rob   <= {ROB_W{1'b0}};
      lq_ev_snp_squash <= 1'b0;
    end else begin
      sqb_valid_q <= squash_raise || sqb_keep;
      if (squash_raise) begin
        sqb_idx_q <= squash_idx;
        sqb_mask  <= squash_block;
      end else if (sqb_keep) begin
        sqb_mask <= sqb_onehot | sqb_younger;
      end else begin
        sqb_mask <= {ENTRIES{1'b0}};
      end
      lsu_squash_valid <= squash_raise;
      lsu_squash_rob   <= squash_rob;
      lq_ev_snp_squash <= squash_raise && squash_snoop;
    end
  end

  // --------------------------------------------------------------------------
  // Older store addresses
  // --------------------------------------------------------------------------

  // A load completes only once every older store-type op has its address, so
  // a completed load is never found stale by a late store. The check is one
  // cycle late on purpose: a store leaves the unaddressed set in the cycle its
  // address reaches the violation check, and the mark set then blocks
  // completion from the next cycle on. The RRB request takes both checks of
  // the same cycle, because a request made a cycle late was seen to stretch
  // the answer time of a snoop parked on the new entry past its bound.
  reg [ENTRIES-1:0] addr_known_q;
  wire [ENTRIES-1:0] addr_known_now;
  wire [ENTRIES-1:0] addr_wait;
  wire [ENTRIES*LINE_W-1:0] entry_line;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_addr
      wire [SSN_W-1:0] ptr = entry_ptr[entry*SSN_W+:SSN_W];

      assign addr_known_now[entry] = !sq_noaddr_any || ssn_before(ptr, sq_noaddr_ssn);
      assign addr_wait[entry] = !addr_known_q[entry] && (entry_exc[entry*2+:2] == GRF_EXC_NONE);
      assign entry_line[entry*LINE_W+:LINE_W] = entry_addr[entry*PA_W+GRF_LINE_OFF_W+:LINE_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_known_q <= {ENTRIES{1'b0}};
    end else begin
      addr_known_q <= addr_known_now & entry_valid;
    end
  end

  // --------------------------------------------------------------------------
  // RRB candidate and address query
  // --------------------------------------------------------------------------

  reg cand_valid_q;
  reg [IDX_W-1:0] cand_idx_q;
  reg [LINE_W-1:0] cand_line_q;
  reg [WAY_W-1:0] cand_way_q;
  reg [SSN_W-1:0] cand_ptr_q;
  reg [ROB_W-1:0] cand_rob_q;
  reg query_wait_q;
  reg [ENTRIES-1:0] cand_onehot_q;
  reg [ENTRIES-1:0] query_onehot_q;
  reg [ENTRIES-1:0] wait_onehot_q;
  reg [ENTRIES-1:0] addr_ok_q;

  wire rrb_mode = (regs_mode_active == GRF_MODE_TSO_RRB) && regs_en_rrb && !regs_mode_pending;

  // The entries held by the candidate and the query stages are kept one-hot
  // beside their indices, so that the next pick starts from flops.
  wire [ENTRIES-1:0] busy = cand_onehot_q | query_onehot_q | wait_onehot_q;
  wire [ENTRIES-1:0] rrb_pool = entry_rrb_elig & ~sqb_mask & ~busy;
  wire [ENTRIES-1:0] rrb_older;

  grf_lq_older u_rrb_older (
      .request(rrb_pool),
      .from_head(from_head),
      .older(rrb_older)
  );

  wire [ENTRIES-1:0] rrb_first = rrb_pool & ~rrb_older;
  wire rrb_any = |rrb_pool;

  reg [IDX_W-1:0] rrb_idx;
  reg [LINE_W-1:0] rrb_line;
  reg [WAY_W-1:0] rrb_way;
  reg [SSN_W-1:0] rrb_ptr;
  reg [ROB_W-1:0] rrb_rob;
  always @(*) begin
    rrb_idx  = {IDX_W{1'b0}};
    rrb_line = {LINE_W{1'b0}};
    rrb_way  = {WAY_W{1'b0}};
    rrb_ptr  = {SSN_W{1'b0}};
    rrb_rob  = {ROB_W{1'b0}};
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (rrb_first[scan]) begin
        rrb_idx  = rrb_idx | scan[IDX_W-1:0];
        rrb_line = rrb_line | entry_line[scan*LINE_W+:LINE_W];
        rrb_way  = rrb_way | entry_way[scan*WAY_W+:WAY_W];
        rrb_ptr  = rrb_ptr | entry_ptr[scan*SSN_W+:SSN_W];
        rrb_rob  = rrb_rob | entry_rob[scan*ROB_W+:ROB_W];
      end
    end
  end

  // Loads ahead in the queue have smaller pointers, so checking the oldest
  // candidate against the SQ's oldest unaddressed and atomic ops keeps order.
  // Its pointer is selected from flops first, so that the SQ's status meets
  // one compare rather than one for every entry.
  wire rrb_known = !sq_noaddr_any || ssn_before(rrb_ptr, sq_noaddr_ssn);
  wire rrb_clear = !sq_atomic_any || ssn_before(rrb_ptr, sq_atomic_ssn);
  wire rrb_order = rrb_any && rrb_known && rrb_clear && rrb_mode && !core_flush_valid;
  wire rrb_addr_ok = |(rrb_first & addr_ok_q);
  wire cand_next = rrb_order && rrb_addr_ok;
  wire query_next = rrb_order && !rrb_addr_ok;


  // A snoop or eviction already past the RRB match would not see the new
  // entry, so the request waits while one is in flight to the same line.
  wire line_in_flight = (dp_snp_line_valid_m1 && (dp_snp_line_m1 == cand_line_q)) ||
                        (dp_snp_line_valid_m2 && (dp_snp_line_m2 == cand_line_q)) ||
                        (dp_lost_valid && (dp_lost_kind != 2'd2) && (dp_lost_line == cand_line_q)) ||
                        (dp_vicq_valid_m1 && (dp_vicq_set_m1 == cand_line_q[SET_W-1:0]));

  // The request checks the barrier against this cycle's SSN of the SB, not
  // the registered view, so that no entry is made for a load whose older
  // stores are already written. Such an entry would stretch the answer time
  // of a snoop parked on it.
  wire rrb_want = cand_valid_q && entry_perf_open[cand_idx_q] && !sqb_mask[cand_idx_q] &&
                  !squash_block[cand_idx_q] && entry_wr_open[cand_idx_q] && rrb_mode &&
                  !core_flush_valid && !line_in_flight;

  // A load older than the youngest open boundary stays incomplete. A
  // candidate held back by it or by a full release group is reported for
  // RRB_FULL.
  wire cand_before_bound = sb_bound_valid && ssn_before(cand_ptr_q, sb_bound_ssn);
  wire rrb_hold = rrb_group_full || cand_before_bound;

  assign lq_rrb_valid = rrb_want && !rrb_hold;
  assign lq_rrb_held  = rrb_want && rrb_hold;
  assign lq_rrb_line  = cand_line_q;
  assign lq_rrb_way   = cand_way_q;
  assign lq_rrb_ptr   = cand_ptr_q;

  wire rrb_done = lq_rrb_valid && rrb_lq_grant;
  wire query_answer = query_wait_q && !core_flush_valid && sq_rrbq_ok && sb_rrbq_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q   <= 1'b0;
      cand_idx_q     <= {IDX_W{1'b0}};
      cand_line_q    <= {LINE_W{1'b0}};
      cand_way_q     <= {WAY_W{1'b0}};
      cand_ptr_q     <= {SSN_W{1'b0}};
      cand_rob_q     <= {ROB_W{1'b0}};
      lq_rrbq_valid  <= 1'b0;
      lq_rrbq_line   <= {LINE_W{1'b0}};
      lq_rrbq_ptr    <= {SSN_W{1'b0}};
      query_wait_q   <= 1'b0;
      cand_onehot_q  <= {ENTRIES{1'b0}};
      query_onehot_q <= {ENTRIES{1'b0}};
      wait_onehot_q  <= {ENTRIES{1'b0}};
      addr_ok_q      <= {ENTRIES{1'b0}};
    end else begin
      // The candidate fields are read only while cand_valid_q is set, so they
      // follow the oldest eligible load and cand_next stays off their enables.
      cand_valid_q <= cand_next;
      if (rrb_any) begin
        cand_idx_q  <= rrb_idx;
        cand_line_q <= rrb_line;
        cand_way_q  <= rrb_way;
        cand_ptr_q  <= rrb_ptr;
        cand_rob_q  <= rrb_rob;
      end

      // The SQ and the SB read the query fields only in the cycle of
      // lq_rrbq_valid, so the fields load like the candidate's.
      lq_rrbq_valid <= query_next;
      if (rrb_any) begin
        lq_rrbq_line <= rrb_line;
        lq_rrbq_ptr  <= rrb_ptr;
      end
      query_wait_q <= lq_rrbq_valid && !core_flush_valid;
      cand_onehot_q <= cand_next ? rrb_first : {ENTRIES{1'b0}};
      query_onehot_q <= query_next ? rrb_first : {ENTRIES{1'b0}};
      wait_onehot_q <= (lq_rrbq_valid && !core_flush_valid) ? query_onehot_q : {ENTRIES{1'b0}};

      addr_ok_q <= (addr_ok_q & entry_valid) | (wait_onehot_q & {ENTRIES{query_answer}});
    end
  end

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------

  // Raised marks take part in the pick as blockers: a load is completed only
  // when no mark is at or ahead of it, which saves a second scan in series.
  // Marked loads are never ready to complete, so the two sets are disjoint.
  // Each mode's completion rule has its own pick, and the mode chooses
  // between them after the scans instead of fanning out ahead of them.
  wire mode_tso = (regs_mode_active != GRF_MODE_RVWMO);
  wire [ENTRIES-1:0] cpl_open = ~addr_wait & ~sqb_mask & ~cand_onehot_q;
  wire [ENTRIES-1:0] tso_first;
  wire [ENTRIES-1:0] tso_second;
  wire [ENTRIES-1:0] wmo_first;
  wire [ENTRIES-1:0] wmo_second;

  grf_lq_pick2 u_cpl_pick_tso (
      .request  ((entry_cpl_tso & cpl_open) | squash_pool),
      .from_head(from_head),
      .first    (tso_first),
      .second   (tso_second)
  );

  grf_lq_pick2 u_cpl_pick_wmo (
      .request  ((entry_cpl_wmo & cpl_open) | squash_pool),
      .from_head(from_head),
      .first    (wmo_first),
      .second   (wmo_second)
  );

  wire [ENTRIES-1:0] cpl_pick_first = mode_tso ? tso_first : wmo_first;
  wire [ENTRIES-1:0] cpl_pick_second = mode_tso ? tso_second : wmo_second;

  // The flush is applied after the pick, and the RRB path takes the second
  // completion slot while it asks. A pick that lands on a mark completes
  // nothing, and a second pick is behind a mark exactly when some mark is
  // older, so each entry is decided from its own bits without a reduction
  // over the first pick.
  wire [ENTRIES-1:0] cpl_first = cpl_pick_first & ~squash_pool & {ENTRIES{!core_flush_valid}};
  wire [ENTRIES-1:0] cpl_second = cpl_pick_second & ~squash_block &
                                  {ENTRIES{!core_flush_valid && !lq_rrb_valid}};
  wire [ENTRIES-1:0] rrb_onehot = rrb_done ? cand_onehot_q : {ENTRIES{1'b0}};

  wire first_valid = |cpl_first;
  wire second_valid = |cpl_second;
  wire other_valid = second_valid || rrb_done;

  reg [ROB_W-1:0] first_rob;
  reg [1:0] first_exc;
  reg [ROB_W-1:0] second_rob;
  reg [1:0] second_exc;
  always @(*) begin
    first_rob  = {ROB_W{1'b0}};
    first_exc  = 2'b00;
    second_rob = {ROB_W{1'b0}};
    second_exc = 2'b00;
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (cpl_pick_first[scan]) begin
        first_rob = first_rob | entry_rob[scan*ROB_W+:ROB_W];
        first_exc = first_exc | entry_exc[scan*2+:2];
      end
      if (cpl_pick_second[scan]) begin
        second_rob = second_rob | entry_rob[scan*ROB_W+:ROB_W];
        second_exc = second_exc | entry_exc[scan*2+:2];
      end
    end
  end

  wire [ROB_W-1:0] other_rob = rrb_done ? cand_rob_q : second_rob;
  wire [1:0] other_exc = rrb_done ? GRF_EXC_NONE : second_exc;

  // Without a first completion there is no second one either, so the first
  // slot then carries the RRB path's load and the second pick never reaches
  // it. The second slot keeps its fields when it is not valid.
  wire [ROB_W-1:0] lead_rob = first_valid ? first_rob : cand_rob_q;
  wire [1:0] lead_exc = first_valid ? first_exc : GRF_EXC_NONE;

  assign cpl_set = cpl_first | cpl_second | rrb_onehot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsu_ld_cpl_valid <= 2'b00;
      lsu_ld_cpl_rob   <= {(2 * ROB_W) {1'b0}};
      lsu_ld_cpl_exc   <= 4'b0000;
      lq_ev_load       <= 2'd0;
    end else begin
      lsu_ld_cpl_valid <= first_valid ? {other_valid, 1'b1} : {1'b0, rrb_done};
      lsu_ld_cpl_rob   <= {other_rob, lead_rob};
      lsu_ld_cpl_exc   <= {other_exc, lead_exc};
      lq_ev_load       <= {1'b0, first_valid} + {1'b0, other_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Device loads
  // --------------------------------------------------------------------------

  reg dev_busy_q;
  reg dev_killed_q;
  reg [IDX_W-1:0] dev_idx_q;

  wire dev_start = entry_dev_wait[head] && entry_wr_ok[head] &&
                   (entry_rob[head*ROB_W+:ROB_W] == core_rob_head) &&
                   !dev_busy_q && !lq_dev_valid && !core_flush_valid;
  wire dev_accept = lq_dev_valid && atom_dev_ready;
  wire dev_finish = atom_dev_done_valid && dev_busy_q && (atom_dev_done_idx == dev_idx_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_dev_valid  <= 1'b0;
      lq_dev_idx    <= {IDX_W{1'b0}};
      lq_dev_addr   <= {PA_W{1'b0}};
      lq_dev_size   <= 2'b00;
      lq_dev_signed <= 1'b0;
      lq_dev_rob    <= {ROB_W{1'b0}};
      lq_dev_ptr    <= {SSN_W{1'b0}};
      dev_busy_q    <= 1'b0;
      dev_killed_q  <= 1'b0;
      dev_idx_q     <= {IDX_W{1'b0}};
    end else begin
      if (dev_accept || (lq_dev_valid && entry_remove[lq_dev_idx])) begin
        lq_dev_valid <= 1'b0;
      end else if (dev_start) begin
        lq_dev_valid  <= 1'b1;
        lq_dev_idx    <= head;
        lq_dev_addr   <= entry_addr[head*PA_W+:PA_W];
        lq_dev_size   <= entry_size[head*2+:2];
        lq_dev_signed <= entry_signed[head];
        lq_dev_rob    <= entry_rob[head*ROB_W+:ROB_W];
        lq_dev_ptr    <= entry_ptr[head*SSN_W+:SSN_W];
      end

      if (dev_accept) begin
        dev_busy_q   <= 1'b1;
        dev_killed_q <= entry_remove[lq_dev_idx];
        dev_idx_q    <= lq_dev_idx;
      end else begin
        if (dev_finish) dev_busy_q <= 1'b0;
        if (dev_busy_q && entry_remove[dev_idx_q]) dev_killed_q <= 1'b1;
      end
    end
  end

  // A finish in the cycle of a flush that removes the load is overridden by
  // the removal in the entry state.
  wire dev_live = dev_finish && !dev_killed_q;

  assign dev_done = decode(dev_idx_q) & {ENTRIES{dev_live}};
  assign dev_done_exc = atom_dev_done_exc;

  // The read of a removed load may still be performed on the bus, so its data
  // is dropped on the way to the result port. The removal is taken in the
  // apply cycle as well, because data taken then leaves in the next cycle.
  assign lq_dev_kill = dev_busy_q && (dev_killed_q || entry_remove[dev_idx_q]);

endmodule
