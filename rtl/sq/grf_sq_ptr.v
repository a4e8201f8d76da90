// ============================================================================
// grf_sq_ptr.v : store queue pointers, counts and flush
// ============================================================================

module grf_sq_ptr (
    clk,
    rst_n,
    alloc_fire,
    leave_fire,
    core_retire_st,
    flush_valid,
    flush_rob,
    sb_ssn_oldest,
    sb_ssn_any,
    entry_valid,
    entry_committed,
    entry_taken,
    entry_rob,
    entry_ssn,
    head,
    tail,
    count,
    ssn_next,
    free_count,
    head_onehot,
    tail_onehot,
    from_head,
    retire_onehot,
    flush_remove,
    flush_orphan,
    sq_flush_valid,
    sq_flush_ssn
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer IW = GRF_SQ_IDX_W;
  localparam integer CW = GRF_SQ_CNT_W;
  localparam integer SW = GRF_SSN_W;
  localparam integer RW = GRF_ROB_TAG_W;
  localparam integer LAST = N - 1;
  localparam [IW-1:0] LAST_INDEX = LAST[IW-1:0];
  localparam [CW-1:0] ENTRY_COUNT = N[CW-1:0];
  localparam [SW:0] SSN_WINDOW = GRF_SSN_WINDOW[SW:0];

  input clk;
  input rst_n;

  input alloc_fire;
  input leave_fire;
  input core_retire_st;
  input flush_valid;
  input [RW-1:0] flush_rob;
  input [SW-1:0] sb_ssn_oldest;
  input sb_ssn_any;

  input [N-1:0] entry_valid;
  input [N-1:0] entry_committed;
  input [N-1:0] entry_taken;
  input [N*RW-1:0] entry_rob;
  input [N*SW-1:0] entry_ssn;

  output reg [IW-1:0] head;
  output reg [IW-1:0] tail;
  output reg [CW-1:0] count;
  output reg [SW-1:0] ssn_next;
  output reg [CW-1:0] free_count;
  output [N-1:0] head_onehot;
  output [N-1:0] tail_onehot;
  output [N-1:0] from_head;
  output [N-1:0] retire_onehot;
  output [N-1:0] flush_remove;
  output [N-1:0] flush_orphan;
  output sq_flush_valid;
  output [SW-1:0] sq_flush_ssn;

  reg [IW-1:0] commit_ptr;

  function [IW-1:0] next_index;
    input [IW-1:0] index;
    begin
      next_index = (index == LAST_INDEX) ? {IW{1'b0}} : index + 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Pointer decode
  // --------------------------------------------------------------------------

  // The head is also kept decoded and as the split of the ring, so that the
  // head view and the age picks start from registers.
  reg  [ N-1:0] head_onehot_q;
  reg  [ N-1:0] from_head_q;
  wire [ N-1:0] head_onehot_next;
  wire [ N-1:0] from_head_next;
  wire [ N-1:0] commit_onehot;
  wire [IW-1:0] head_next;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_pointer
      localparam [IW-1:0] INDEX = entry;
      assign head_onehot_next[entry] = (head_next == INDEX);
      assign from_head_next[entry]   = (INDEX >= head_next);
      assign tail_onehot[entry]      = (tail == INDEX);
      assign commit_onehot[entry]    = (commit_ptr == INDEX);
    end
  endgenerate

  assign head_onehot = head_onehot_q;
  assign from_head = from_head_q;

  assign retire_onehot = {N{core_retire_st}} & commit_onehot;

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------

  // Unretired tags lie within half the tag space of the ROB head, so an entry
  // is at or after the flush tag exactly when its distance from that tag has a
  // clear top bit; this keeps core_rob_head off the path to sq_flush_ssn.
  //
  // An op retired in the cycle that applies a flush is older than the flush
  // tag, so retirement is left off the cover and core_retire_st off the path
  // to sq_flush_ssn.
  //
  // A flush never takes an AMO, LR or SC that grf_atom has already accepted:
  // it is kept as committed, so that it leaves on atom_done and the queue stays
  // in step with grf_atom.
  wire [N-1:0] flush_cover;
  wire [N-1:0] flush_first;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_flush
      localparam integer PREVIOUS = (entry == 0) ? N - 1 : entry - 1;
      wire [RW-1:0] from_flush = entry_rob[entry*RW+:RW] - flush_rob;
      assign flush_cover[entry] = flush_valid & entry_valid[entry] &
          ~entry_committed[entry] & ~from_flush[RW-1];
      assign flush_remove[entry] = flush_cover[entry] & ~entry_taken[entry];
      assign flush_orphan[entry] = flush_cover[entry] & entry_taken[entry];
      assign flush_first[entry] = flush_remove[entry] &
          (head_onehot[entry] | ~flush_remove[PREVIOUS]);
    end
  endgenerate

  reg [IW-1:0] flush_tail;
  reg [SW-1:0] flush_first_ssn;
  integer slot;
  always @(*) begin
    flush_tail      = {IW{1'b0}};
    flush_first_ssn = {SW{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      if (flush_first[slot]) begin
        flush_tail      = flush_tail | slot[IW-1:0];
        flush_first_ssn = flush_first_ssn | entry_ssn[slot*SW+:SW];
      end
    end
  end

  wire flush_any = |flush_remove;
  wire flush_orphan_any = |flush_orphan;

  assign sq_flush_valid = flush_any;
  assign sq_flush_ssn = (flush_any ? flush_first_ssn : ssn_next) - 1'b1;

  // --------------------------------------------------------------------------
  // Pointer update
  // --------------------------------------------------------------------------

  assign head_next = leave_fire ? next_index(head) : head;
  wire [IW-1:0] tail_next = flush_any ? flush_tail : alloc_fire ? next_index(tail) : tail;
  wire [SW-1:0] ssn_next_next = flush_any ? flush_first_ssn :
      alloc_fire ? ssn_next + 1'b1 : ssn_next;

  // Entries left behind a flush, counted from the old head
  wire [IW:0] flush_span = {1'b0, flush_tail} - {1'b0, head};
  wire [CW-1:0] flush_count = flush_span[IW] ? flush_span[CW-1:0] + ENTRY_COUNT :
      flush_span[CW-1:0];
  wire [CW-1:0] count_base = flush_any ? flush_count : count + {{(CW - 1) {1'b0}}, alloc_fire};
  wire [CW-1:0] count_next = count_base - {{(CW - 1) {1'b0}}, leave_fire};

  // The window is measured from the SB's oldest incomplete SSN of this cycle,
  // which can only move forward, so the registered count errs on the safe side.
  wire [SW-1:0] window_used = ssn_next_next - sb_ssn_oldest;
  wire window_room = ~sb_ssn_any | ({1'b0, window_used} < SSN_WINDOW);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head          <= {IW{1'b0}};
      head_onehot_q <= {{(N - 1) {1'b0}}, 1'b1};
      from_head_q   <= {N{1'b1}};
      tail          <= {IW{1'b0}};
      commit_ptr    <= {IW{1'b0}};
      count         <= {CW{1'b0}};
      ssn_next      <= {SW{1'b0}};
      free_count    <= ENTRY_COUNT;
    end else begin
      head          <= head_next;
      head_onehot_q <= head_onehot_next;
      from_head_q   <= from_head_next;
      tail          <= tail_next;
      count         <= count_next;
      ssn_next      <= ssn_next_next;
      free_count    <= window_room ? ENTRY_COUNT - count_next : {CW{1'b0}};
      if (flush_orphan_any) begin
        commit_ptr <= next_index(head);
      end else if (core_retire_st) begin
        commit_ptr <= next_index(commit_ptr);
      end
    end
  end

endmodule
