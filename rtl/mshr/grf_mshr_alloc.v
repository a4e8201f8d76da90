// ============================================================================
// grf_mshr_alloc.v : MSHR merge and allocation for four ports
// ============================================================================

module grf_mshr_alloc (
    req_valid,
    req_line,
    req_kind,
    req_oldest,
    entry_busy,
    entry_open,
    entry_line,
    wb_hazard,
    rsp_ok,
    rsp_idx,
    rsp_hazard,
    rsp_full,
    entry_alloc,
    entry_attach,
    entry_alloc_line,
    alloc_count
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PORTS = 4;
  localparam integer COUNT_W = GRF_MSHR_IDX_W + 1;

  // Free MSHRs a request needs to see before it may allocate
  localparam [COUNT_W-1:0] NEED_OLDEST = 1;
  localparam [COUNT_W-1:0] NEED_DEMAND = 2;
  localparam [COUNT_W-1:0] NEED_PREFETCH = GRF_PF_RESERVED_MSHRS[COUNT_W-1:0] + 1'b1;

  input [PORTS-1:0] req_valid;
  input [PORTS*GRF_LINE_ADDR_W-1:0] req_line;
  input [PORTS*2-1:0] req_kind;
  input [PORTS-1:0] req_oldest;
  input [GRF_MSHR_ENTRIES-1:0] entry_busy;
  input [GRF_MSHR_ENTRIES-1:0] entry_open;
  input [GRF_MSHR_ENTRIES*GRF_LINE_ADDR_W-1:0] entry_line;
  input [PORTS-1:0] wb_hazard;
  output reg [PORTS-1:0] rsp_ok;
  output reg [PORTS*GRF_MSHR_IDX_W-1:0] rsp_idx;
  output reg [PORTS-1:0] rsp_hazard;
  output reg [PORTS-1:0] rsp_full;
  output reg [GRF_MSHR_ENTRIES-1:0] entry_alloc;
  output reg [GRF_MSHR_ENTRIES*PORTS-1:0] entry_attach;
  output reg [GRF_MSHR_ENTRIES*GRF_LINE_ADDR_W-1:0] entry_alloc_line;
  output reg [2:0] alloc_count;

  // --------------------------------------------------------------------------
  // Line compares
  // --------------------------------------------------------------------------

  reg [GRF_MSHR_ENTRIES-1:0] hit_open  [0:PORTS-1];
  reg [GRF_MSHR_ENTRIES-1:0] hit_closed[0:PORTS-1];
  reg [           PORTS-1:0] same_line [0:PORTS-1];
  integer p, q, i;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      for (i = 0; i < GRF_MSHR_ENTRIES; i = i + 1) begin
        hit_open[p][i] = entry_busy[i] && entry_open[i] &&
                         (entry_line[i*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] ==
                          req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]);
        hit_closed[p][i] = entry_busy[i] && !entry_open[i] &&
                           (entry_line[i*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] ==
                            req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]);
      end
      for (q = 0; q < PORTS; q = q + 1) begin
        same_line[p][q] = (req_line[q*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] ==
                           req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port decisions in port order
  // --------------------------------------------------------------------------

  reg [         COUNT_W-1:0] free_left;
  reg [GRF_MSHR_ENTRIES-1:0] claimed;
  reg [           PORTS-1:0] allocating;
  reg [         COUNT_W-1:0] need;
  reg                        joined;
  reg [  GRF_MSHR_IDX_W-1:0] join_idx;
  reg                        pick_found;
  reg [  GRF_MSHR_IDX_W-1:0] pick_idx;

  always @(*) begin
    free_left = {COUNT_W{1'b0}};
    for (i = 0; i < GRF_MSHR_ENTRIES; i = i + 1) begin
      free_left = free_left + {{(COUNT_W - 1) {1'b0}}, !entry_busy[i]};
    end
    claimed     = {GRF_MSHR_ENTRIES{1'b0}};
    allocating  = {PORTS{1'b0}};
    rsp_ok      = {PORTS{1'b0}};
    rsp_idx     = {(PORTS * GRF_MSHR_IDX_W) {1'b0}};
    rsp_hazard  = {PORTS{1'b0}};
    rsp_full    = {PORTS{1'b0}};
    alloc_count = 3'd0;

    for (p = 0; p < PORTS; p = p + 1) begin
      joined   = 1'b0;
      join_idx = {GRF_MSHR_IDX_W{1'b0}};
      for (q = 0; q < p; q = q + 1) begin
        if (allocating[q] && same_line[p][q]) begin
          joined   = 1'b1;
          join_idx = rsp_idx[q*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W];
        end
      end

      pick_found = 1'b0;
      pick_idx   = {GRF_MSHR_IDX_W{1'b0}};
      for (i = GRF_MSHR_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (!entry_busy[i] && !claimed[i]) begin
          pick_found = 1'b1;
          pick_idx   = i[GRF_MSHR_IDX_W-1:0];
        end
      end

      if (req_kind[p*2+:2] == GRF_MREQ_PREFETCH) begin
        need = NEED_PREFETCH;
      end else if (req_oldest[p]) begin
        need = NEED_OLDEST;
      end else begin
        need = NEED_DEMAND;
      end

      if (req_valid[p]) begin
        if (|hit_open[p]) begin
          rsp_ok[p] = 1'b1;
          for (i = 0; i < GRF_MSHR_ENTRIES; i = i + 1) begin
            if (hit_open[p][i]) begin
              rsp_idx[p*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] = i[GRF_MSHR_IDX_W-1:0];
            end
          end
        end else if (|hit_closed[p]) begin
          // fill finishing: the requester retries after the free
        end else if (joined) begin
          rsp_ok[p] = 1'b1;
          rsp_idx[p*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] = join_idx;
        end else if (wb_hazard[p]) begin
          rsp_hazard[p] = 1'b1;
        end else if (pick_found && free_left >= need) begin
          rsp_ok[p] = 1'b1;
          rsp_idx[p*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] = pick_idx;
          allocating[p] = 1'b1;
          claimed[pick_idx] = 1'b1;
          free_left = free_left - 1'b1;
          alloc_count = alloc_count + 1'b1;
        end else begin
          rsp_full[p] = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry updates
  // --------------------------------------------------------------------------

  always @(*) begin
    entry_alloc      = {GRF_MSHR_ENTRIES{1'b0}};
    entry_attach     = {(GRF_MSHR_ENTRIES * PORTS) {1'b0}};
    entry_alloc_line = {(GRF_MSHR_ENTRIES * GRF_LINE_ADDR_W) {1'b0}};
    for (i = 0; i < GRF_MSHR_ENTRIES; i = i + 1) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (rsp_ok[p] && rsp_idx[p*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] == i[GRF_MSHR_IDX_W-1:0]) begin
          entry_attach[i*PORTS+p] = 1'b1;
          if (allocating[p]) begin
            entry_alloc[i] = 1'b1;
            entry_alloc_line[i*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] =
                req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W];
          end
        end
      end
    end
  end

endmodule
