// ============================================================================
// grf_sb_alloc.v : SB commit, coalescing and entry allocation
// ============================================================================

module grf_sb_alloc (
    clk,
    rst_n,
    regs_mode_active,
    sq_cmt_valid,
    sq_cmt_fence,
    sq_cmt_dw_addr,
    sb_cmt_ready,
    entry_line,
    entry_closed,
    entry_failing,
    entry_free,
    slot_reserved,
    entry_live,
    entry_fence_after,
    alloc_vec,
    merge_vec,
    cmt_line,
    cmt_dword,
    cmt_same,
    cmt_greater
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_SB_ENTRIES;
  localparam integer IDX_W = GRF_SB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;

  input clk;
  input rst_n;
  input [1:0] regs_mode_active;
  input sq_cmt_valid;
  input sq_cmt_fence;
  input [GRF_DW_ADDR_W-1:0] sq_cmt_dw_addr;
  output sb_cmt_ready;
  input [ENTRIES*LINE_W-1:0] entry_line;
  input [ENTRIES-1:0] entry_closed;
  input [ENTRIES-1:0] entry_failing;
  input [ENTRIES-1:0] entry_free;
  input [ENTRIES-1:0] slot_reserved;
  output [ENTRIES-1:0] entry_live;
  output [ENTRIES-1:0] entry_fence_after;
  output [ENTRIES-1:0] alloc_vec;
  output [ENTRIES-1:0] merge_vec;
  output [LINE_W-1:0] cmt_line;
  output [2:0] cmt_dword;
  output [ENTRIES-1:0] cmt_same;
  output [ENTRIES-1:0] cmt_greater;

  reg  [ENTRIES-1:0] live_q;
  reg  [ENTRIES-1:0] fence_after_q;
  reg  [  IDX_W-1:0] tail_q;

  wire               cmt_store = sq_cmt_valid & ~sq_cmt_fence;
  wire               cmt_fence_marker = sq_cmt_valid & sq_cmt_fence;
  wire               relaxed = regs_mode_active == GRF_MODE_RVWMO;

  assign cmt_line  = sq_cmt_dw_addr[GRF_DW_ADDR_W-1:3];
  assign cmt_dword = sq_cmt_dw_addr[2:0];

  // --------------------------------------------------------------------------
  // Line compares against every slot
  // --------------------------------------------------------------------------

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_compare
      wire [LINE_W-1:0] line = entry_line[entry*LINE_W+:LINE_W];
      assign cmt_same[entry]    = line == cmt_line;
      assign cmt_greater[entry] = cmt_line > line;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Coalescing candidate
  // --------------------------------------------------------------------------

  // RVWMO merges into the one open same-line entry with no fence marker
  // behind it; TSO only into the tail. Closed entries have been picked for
  // drain and never reopen, so there is at most one candidate.
  wire    [ENTRIES-1:0] open = live_q & ~entry_closed & ~entry_failing & cmt_same;
  wire    [ENTRIES-1:0] tail_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << tail_q;
  wire    [ENTRIES-1:0] candidate = relaxed ? open & ~fence_after_q : open & tail_onehot;
  // The SQ head's address is unwritten while nothing is offered, so the
  // compare only counts for a committed store.
  wire                  merge_any = cmt_store & (|candidate);

  // --------------------------------------------------------------------------
  // Free slot
  // --------------------------------------------------------------------------

  // A slot with a probe result still due stays reserved so that the late
  // result cannot land on a new entry.
  wire    [ENTRIES-1:0] free_slot = ~live_q & ~slot_reserved;
  wire                  free_any = |free_slot;
  reg     [ENTRIES-1:0] free_pick;
  reg     [  IDX_W-1:0] free_idx;
  reg                   free_found;
  integer               scan;

  always @(*) begin
    free_pick  = {ENTRIES{1'b0}};
    free_idx   = {IDX_W{1'b0}};
    free_found = 1'b0;
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (free_slot[scan] && !free_found) begin
        free_pick[scan] = 1'b1;
        free_idx        = scan[IDX_W-1:0];
        free_found      = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commit decision
  // --------------------------------------------------------------------------

  wire do_merge = cmt_store & merge_any;
  wire do_alloc = cmt_store & ~merge_any & free_any;

  assign sb_cmt_ready = sq_cmt_fence | merge_any | free_any;
  assign merge_vec    = do_merge ? candidate : {ENTRIES{1'b0}};
  assign alloc_vec    = do_alloc ? free_pick : {ENTRIES{1'b0}};

  // --------------------------------------------------------------------------
  // Entry flags
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= {ENTRIES{1'b0}};
      fence_after_q <= {ENTRIES{1'b0}};
      tail_q        <= {IDX_W{1'b0}};
    end else begin
      live_q <= (live_q & ~entry_free) | alloc_vec;
      fence_after_q <= (fence_after_q | (cmt_fence_marker ? live_q : {ENTRIES{1'b0}})) & ~alloc_vec;
      if (do_alloc) begin
        tail_q <= free_idx;
      end
    end
  end

  assign entry_live    = live_q;
  assign entry_fence_after = fence_after_q;

endmodule
