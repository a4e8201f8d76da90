// ============================================================================
// grf_sq_pick.v : oldest or youngest entry of a circular queue
// ============================================================================

module grf_sq_pick (
    request,
    from_head,
    grant
);

  parameter integer ENTRIES = 24;
  parameter integer YOUNGEST = 0;

  input [ENTRIES-1:0] request;
  input [ENTRIES-1:0] from_head;  // bit i set when index i is at or after the head
  output [ENTRIES-1:0] grant;

  // --------------------------------------------------------------------------
  // Priority functions
  // --------------------------------------------------------------------------

  function [ENTRIES-1:0] lowest;
    input [ENTRIES-1:0] vector;
    integer index;
    reg seen;
    begin
      seen   = 1'b0;
      lowest = {ENTRIES{1'b0}};
      for (index = 0; index < ENTRIES; index = index + 1) begin
        lowest[index] = vector[index] & ~seen;
        seen          = seen | vector[index];
      end
    end
  endfunction

  function [ENTRIES-1:0] highest;
    input [ENTRIES-1:0] vector;
    integer index;
    reg seen;
    begin
      seen    = 1'b0;
      highest = {ENTRIES{1'b0}};
      for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
        highest[index] = vector[index] & ~seen;
        seen           = seen | vector[index];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Pick
  // --------------------------------------------------------------------------

  // Entries below the head index have wrapped, so they are younger than every
  // entry at or above it.
  wire [ENTRIES-1:0] upper = request & from_head;
  wire [ENTRIES-1:0] wrapped = request & ~from_head;

  generate
    if (YOUNGEST != 0) begin : g_youngest
      assign grant = (|wrapped) ? highest(wrapped) : highest(upper);
    end else begin : g_oldest
      assign grant = (|upper) ? lowest(upper) : lowest(wrapped);
    end
  endgenerate

endmodule
