// ============================================================================
// grf_mshr_alloc.v : MSHR merge and allocation for four ports
// ============================================================================

module grf_mshr_alloc (
    clk,
    rst_n,
    req_valid,
    req_line,
    req_kind,
    req_oldest,
    req_ssn,
    entry_busy,
    entry_open,
    entry_line,
    wb_hazard,
    release_offer,
    release_accept,
    rsp_ok,
    rsp_idx,
    rsp_hazard,
    rsp_full,
    entry_alloc,
    entry_alloc_port,
    entry_merge,
    entry_alloc_line,
    group_store,
    group_demand,
    group_oldest,
    group_ssn,
    group_win,
    alloc_count
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PORTS = 4;
  localparam integer PATTERNS = 1 << PORTS;
  localparam integer COUNT_W = GRF_MSHR_IDX_W + 1;
  localparam integer ROOM_W = COUNT_W + 1;

  // Free MSHRs a request needs to see before it may allocate
  localparam [ROOM_W-1:0] NEED_OLDEST = 1;
  localparam [ROOM_W-1:0] NEED_DEMAND = 2;
  localparam [ROOM_W-1:0] NEED_PREFETCH = GRF_PF_RESERVED_MSHRS[ROOM_W-1:0] + 1'b1;

  input clk;
  input rst_n;
  input [PORTS-1:0] req_valid;
  input [PORTS*GRF_LINE_ADDR_W-1:0] req_line;
  input [PORTS*2-1:0] req_kind;
  input [PORTS-1:0] req_oldest;
  input [PORTS*GRF_SSN_W-1:0] req_ssn;
  input [GRF_MSHR_ENTRIES-1:0] entry_busy;
  input [GRF_MSHR_ENTRIES-1:0] entry_open;
  input [GRF_MSHR_ENTRIES*GRF_LINE_ADDR_W-1:0] entry_line;
  input [PORTS-1:0] wb_hazard;
  input [GRF_MSHR_ENTRIES-1:0] release_offer;
  input release_accept;
  output reg [PORTS-1:0] rsp_ok;
  output reg [PORTS*GRF_MSHR_IDX_W-1:0] rsp_idx;
  output reg [PORTS-1:0] rsp_hazard;
  output reg [PORTS-1:0] rsp_full;
  output reg [GRF_MSHR_ENTRIES-1:0] entry_alloc;
  output reg [GRF_MSHR_ENTRIES*PORTS-1:0] entry_alloc_port;
  output reg [GRF_MSHR_ENTRIES*PORTS-1:0] entry_merge;
  output reg [GRF_MSHR_ENTRIES*GRF_LINE_ADDR_W-1:0] entry_alloc_line;
  output reg [PORTS-1:0] group_store;
  output reg [PORTS-1:0] group_demand;
  output reg [PORTS-1:0] group_oldest;
  output reg [PORTS*GRF_SSN_W-1:0] group_ssn;
  output reg [PORTS*PORTS-1:0] group_win;
  output reg [2:0] alloc_count;

  integer p, q, i, k, m;

  function integer ones;
    input integer pattern;
    integer b;
    begin
      ones = 0;
      for (b = 0; b < PORTS; b = b + 1) begin
        ones = ones + ((pattern >> b) & 1);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Line compares
  // --------------------------------------------------------------------------

  // Request valid is folded into every match, so that the decisions below
  // need no further gating by it.
  reg [GRF_MSHR_ENTRIES-1:0] hit_open [0:PORTS-1];
  reg [           PORTS-1:0] hit_busy;
  reg [           PORTS-1:0] same_line[0:PORTS-1];
  reg [           PORTS-1:0] lead;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      hit_busy[p] = 1'b0;
      for (i = 0; i < GRF_MSHR_ENTRIES; i = i + 1) begin
        hit_open[p][i] = req_valid[p] && entry_busy[i] && entry_open[i] &&
                         (entry_line[i*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] ==
                          req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]);
        if (entry_busy[i] && (entry_line[i*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] ==
                              req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W])) begin
          hit_busy[p] = 1'b1;
        end
      end
      for (q = 0; q < PORTS; q = q + 1) begin
        same_line[p][q] = req_valid[p] && req_valid[q] && (q != p) &&
                          (req_line[q*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] ==
                           req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W]);
      end
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      lead[p] = req_valid[p];
      for (q = 0; q < p; q = q + 1) begin
        if (same_line[p][q]) begin
          lead[p] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port groups
  // --------------------------------------------------------------------------

  // The group of port g is g and every later valid port on its line: the
  // ports that attach to an MSHR when g allocates it, or all ports on the
  // line when g leads it. Each group's store, kind and oldest-store summary
  // is formed beside the line compares, so that an MSHR only selects one.
  // Of equal store numbers the later port wins.
  reg [    PORTS-1:0] member;
  reg [    PORTS-1:0] port_store;
  reg [    PORTS-1:0] win;
  reg                 win_older;
  reg [GRF_SSN_W-1:0] ssn_distance;
  reg [    PORTS-1:0] ssn_order    [0:PORTS-1];

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      port_store[p] = (req_kind[p*2+:2] == GRF_MREQ_STORE) || (req_kind[p*2+:2] == GRF_MREQ_ATOMIC);
      for (q = 0; q < PORTS; q = q + 1) begin
        ssn_distance = req_ssn[q*GRF_SSN_W+:GRF_SSN_W] - req_ssn[p*GRF_SSN_W+:GRF_SSN_W];
        ssn_order[p][q] = (q < p) && !ssn_distance[GRF_SSN_W-1];
      end
    end

    for (k = 0; k < PORTS; k = k + 1) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        member[p] = (p == k) ? req_valid[p] : (p > k) && same_line[p][k];
      end
      win             = {PORTS{1'b0}};
      group_store[k]  = 1'b0;
      group_demand[k] = 1'b0;
      group_oldest[k] = 1'b0;
      for (p = 0; p < PORTS; p = p + 1) begin
        win_older = |(win & ssn_order[p]);
        if (member[p] && port_store[p] && (!group_store[k] || win_older)) begin
          win    = {PORTS{1'b0}};
          win[p] = 1'b1;
        end
        if (member[p] && port_store[p]) begin
          group_store[k] = 1'b1;
        end
        if (member[p] && req_kind[p*2+:2] != GRF_MREQ_PREFETCH) begin
          group_demand[k] = 1'b1;
        end
        if (member[p] && req_oldest[p]) begin
          group_oldest[k] = 1'b1;
        end
      end
      group_win[k*PORTS+:PORTS] = win;
      group_ssn[k*GRF_SSN_W+:GRF_SSN_W] = {GRF_SSN_W{1'b0}};
      for (p = 0; p < PORTS; p = p + 1) begin
        if (win[p]) begin
          group_ssn[k*GRF_SSN_W+:GRF_SSN_W] = group_ssn[k*GRF_SSN_W+:GRF_SSN_W] |
              req_ssn[p*GRF_SSN_W+:GRF_SSN_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Free entries in index order
  // --------------------------------------------------------------------------

  // free_nth_q[k] is the k-th lowest free MSHR, one-hot, and bit j of
  // free_least_q is set while more than j MSHRs are free. Both are flops, so
  // that allocation starts without a count of the busy bits. The ports take
  // the lowest free entries, and at most one entry is released a cycle, so
  // the next free list is formed for every allocation count and for either
  // outcome of the release, and picked by the two at the end.
  localparam integer VARIANTS = 2 * (PORTS + 1);

  reg [GRF_MSHR_ENTRIES-1:0] free_nth_q[0:PORTS-1];
  reg [GRF_MSHR_ENTRIES-1:0] free_least_q;

  function [PORTS*GRF_MSHR_ENTRIES-1:0] nth_free;
    input [GRF_MSHR_ENTRIES-1:0] free;
    integer b;
    integer n;
    reg [COUNT_W-1:0] below;
    begin
      nth_free = {(PORTS * GRF_MSHR_ENTRIES) {1'b0}};
      below    = {COUNT_W{1'b0}};
      for (b = 0; b < GRF_MSHR_ENTRIES; b = b + 1) begin
        for (n = 0; n < PORTS; n = n + 1) begin
          nth_free[n*GRF_MSHR_ENTRIES+b] = free[b] && (below == n[COUNT_W-1:0]);
        end
        below = below + {{(COUNT_W - 1) {1'b0}}, free[b]};
      end
    end
  endfunction

  function [GRF_MSHR_ENTRIES-1:0] least_free;
    input [GRF_MSHR_ENTRIES-1:0] free;
    integer b;
    reg [COUNT_W-1:0] total;
    begin
      least_free = {GRF_MSHR_ENTRIES{1'b0}};
      total      = {COUNT_W{1'b0}};
      for (b = 0; b < GRF_MSHR_ENTRIES; b = b + 1) begin
        total = total + {{(COUNT_W - 1) {1'b0}}, free[b]};
      end
      for (b = 0; b < GRF_MSHR_ENTRIES; b = b + 1) begin
        least_free[b] = (total > b[COUNT_W-1:0]);
      end
    end
  endfunction

  // Next free list for every outcome
  reg [      GRF_MSHR_ENTRIES-1:0] taken;
  reg [      GRF_MSHR_ENTRIES-1:0] free_left;
  reg [PORTS*GRF_MSHR_ENTRIES-1:0] nth_after  [0:VARIANTS-1];
  reg [      GRF_MSHR_ENTRIES-1:0] least_after[0:VARIANTS-1];

  always @(*) begin
    taken = {GRF_MSHR_ENTRIES{1'b0}};
    for (m = 0; m <= PORTS; m = m + 1) begin
      if (m > 0) begin
        taken = taken | free_nth_q[m-1];
      end
      free_left          = ~entry_busy & ~taken;
      nth_after[2*m]     = nth_free(free_left);
      least_after[2*m]   = least_free(free_left);
      nth_after[2*m+1]   = nth_free(free_left | release_offer);
      least_after[2*m+1] = least_free(free_left | release_offer);
    end
  end

  wire [3:0] variant = {alloc_count, 1'b0} + {3'd0, release_accept};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PORTS; k = k + 1) begin
        free_nth_q[k] <= {{(GRF_MSHR_ENTRIES - 1) {1'b0}}, 1'b1} << k;
      end
      free_least_q <= {GRF_MSHR_ENTRIES{1'b1}};
    end else begin
      for (k = 0; k < PORTS; k = k + 1) begin
        free_nth_q[k] <= nth_after[variant][k*GRF_MSHR_ENTRIES+:GRF_MSHR_ENTRIES];
      end
      free_least_q <= least_after[variant];
    end
  end

  // At least j free MSHRs, for any j
  wire [(1 << ROOM_W)-1:0] free_at_least = {
    {((1 << ROOM_W) - GRF_MSHR_ENTRIES - 1) {1'b0}}, free_least_q, 1'b1
  };

  // --------------------------------------------------------------------------
  // Allocation for every pattern of earlier allocations
  // --------------------------------------------------------------------------

  // Each port's outcome is formed for every set of earlier ports that may
  // allocate (bit q of the pattern), then chosen by the actual set. The
  // choice is a mux whose last select is the port just before, so that
  // the chain through the four ports costs one mux a port.
  reg [          ROOM_W-1:0] need;
  reg [           PORTS-1:0] room      [   0:PORTS-1];
  reg [           PORTS-1:0] may_alloc;
  reg [        PATTERNS-1:0] alloc_if  [   0:PORTS-1];
  reg [GRF_MSHR_ENTRIES-1:0] free_after[0:PATTERNS-1];

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (req_kind[p*2+:2] == GRF_MREQ_PREFETCH) begin
        need = NEED_PREFETCH;
      end else if (req_oldest[p]) begin
        need = NEED_OLDEST;
      end else begin
        need = NEED_DEMAND;
      end
      for (k = 0; k < PORTS; k = k + 1) begin
        room[p][k] = free_at_least[need+k[ROOM_W-1:0]];
      end
      may_alloc[p] = req_valid[p] && !hit_busy[p] && !wb_hazard[p];
      for (m = 0; m < PATTERNS; m = m + 1) begin
        alloc_if[p][m] = 1'b0;
        if (m < (1 << p)) begin
          alloc_if[p][m] = may_alloc[p] && !(|(m[PORTS-1:0] & same_line[p])) && room[p][ones(m)];
        end
      end
    end
    for (m = 0; m < PATTERNS; m = m + 1) begin
      free_after[m] = {GRF_MSHR_ENTRIES{1'b0}};
      if (ones(m) < PORTS) begin
        free_after[m] = free_nth_q[ones(m)];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port decisions in port order
  // --------------------------------------------------------------------------

  // A port joins the entry that an earlier port allocates for the same line.
  // Two allocating ports never share a line, so at most one earlier port
  // matches and every target vector is one-hot.
  reg [           PORTS-1:0] allocating;
  reg [           PORTS-1:0] earlier;
  reg [GRF_MSHR_ENTRIES-1:0] alloc_vec  [0:PORTS-1];
  reg [GRF_MSHR_ENTRIES-1:0] join_vec;
  reg [GRF_MSHR_ENTRIES-1:0] target     [0:PORTS-1];
  reg                        joined;

  always @(*) begin
    allocating = {PORTS{1'b0}};
    rsp_ok     = {PORTS{1'b0}};
    rsp_hazard = {PORTS{1'b0}};
    rsp_full   = {PORTS{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      joined   = 1'b0;
      join_vec = {GRF_MSHR_ENTRIES{1'b0}};
      for (q = 0; q < p; q = q + 1) begin
        if (allocating[q] && same_line[p][q]) begin
          joined   = 1'b1;
          join_vec = join_vec | alloc_vec[q];
        end
      end

      earlier       = allocating;
      allocating[p] = alloc_if[p][earlier];
      alloc_vec[p]  = allocating[p] ? free_after[earlier] : {GRF_MSHR_ENTRIES{1'b0}};

      target[p]     = hit_open[p] | join_vec | alloc_vec[p];
      rsp_ok[p]     = (|hit_open[p]) || joined || allocating[p];
      rsp_hazard[p] = req_valid[p] && !hit_busy[p] && !joined && wb_hazard[p];
      rsp_full[p]   = may_alloc[p] && !joined && !allocating[p];
    end
  end

  // --------------------------------------------------------------------------
  // Answers and entry updates
  // --------------------------------------------------------------------------

  always @(*) begin
    rsp_idx          = {(PORTS * GRF_MSHR_IDX_W) {1'b0}};
    entry_alloc      = {GRF_MSHR_ENTRIES{1'b0}};
    entry_alloc_port = {(GRF_MSHR_ENTRIES * PORTS) {1'b0}};
    entry_merge      = {(GRF_MSHR_ENTRIES * PORTS) {1'b0}};
    entry_alloc_line = {(GRF_MSHR_ENTRIES * GRF_LINE_ADDR_W) {1'b0}};
    alloc_count      = 3'd0;
    for (p = 0; p < PORTS; p = p + 1) begin
      alloc_count = alloc_count + {2'd0, allocating[p]};
      for (i = 0; i < GRF_MSHR_ENTRIES; i = i + 1) begin
        if (target[p][i]) begin
          rsp_idx[p*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] =
              rsp_idx[p*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] | i[GRF_MSHR_IDX_W-1:0];
        end
        entry_alloc_port[i*PORTS+p] = alloc_vec[p][i];
        entry_merge[i*PORTS+p] = hit_open[p][i] && lead[p];
        if (alloc_vec[p][i]) begin
          entry_alloc[i] = 1'b1;
          entry_alloc_line[i*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] =
              entry_alloc_line[i*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W] |
              req_line[p*GRF_LINE_ADDR_W+:GRF_LINE_ADDR_W];
        end
      end
    end
  end

endmodule
