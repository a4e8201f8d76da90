// ============================================================================
// grf_mshr_entry.v : one miss status holding register
// ============================================================================

module grf_mshr_entry (
    clk,
    clk_gated,
    rst_n,
    alloc,
    alloc_port,
    merge,
    alloc_line,
    port_ssn,
    group_store,
    group_demand,
    group_oldest,
    group_ssn,
    group_win,
    req_issue,
    beat_valid,
    beat_num,
    beat_grant,
    beat_error,
    beat_data,
    take_full,
    park,
    park_ptr,
    drop,
    rrb_release,
    withdraw_grant,
    done,
    used,
    err_grant,
    compack_accept,
    busy,
    open,
    line,
    read_unique,
    prefetch,
    kept,
    has_store,
    store_ssn,
    grant,
    data,
    want_req,
    want_offer,
    arrived,
    park_spent,
    want_withdraw,
    want_err,
    want_compack,
    ack_frees
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PORTS = 4;
  localparam integer PHASE_W = 3;
  localparam integer TIMER_W = 5;
  localparam integer PARK_W = 6;

  localparam [PHASE_W-1:0] PH_FREE = 3'd0;
  localparam [PHASE_W-1:0] PH_REQ = 3'd1;
  localparam [PHASE_W-1:0] PH_WAIT = 3'd2;
  localparam [PHASE_W-1:0] PH_PARK = 3'd3;
  localparam [PHASE_W-1:0] PH_DONE = 3'd4;
  localparam [PHASE_W-1:0] PH_ERR = 3'd5;
  localparam [PHASE_W-1:0] PH_DROP = 3'd6;
  localparam [PHASE_W-1:0] PH_ACK = 3'd7;

  localparam [GRF_BEATS-1:0] ALL_BEATS = {GRF_BEATS{1'b1}};
  // The ACK phase and the CompAck register each add a cycle, so the count
  // stops three short to raise mshr_compack_valid on time.
  localparam [TIMER_W-1:0] COMPACK_DUE = GRF_COMPACK_TIMEOUT[TIMER_W-1:0] - 5'd3;
  // The withdrawal waits for its turn among the MSHRs and is seen by the RRB
  // a cycle after the grant, so the timer asks that many cycles early.
  localparam integer PARK_ASK_INT = GRF_REPL_PARK_LIMIT - GRF_MSHR_ENTRIES - 1;
  localparam [PARK_W-1:0] PARK_ASK = PARK_ASK_INT[PARK_W-1:0];

  input clk;
  input clk_gated;
  input rst_n;
  input alloc;
  input [PORTS-1:0] alloc_port;
  input [PORTS-1:0] merge;
  input [GRF_LINE_ADDR_W-1:0] alloc_line;
  input [PORTS*GRF_SSN_W-1:0] port_ssn;
  input [PORTS-1:0] group_store;
  input [PORTS-1:0] group_demand;
  input [PORTS-1:0] group_oldest;
  input [PORTS*GRF_SSN_W-1:0] group_ssn;
  input [PORTS*PORTS-1:0] group_win;
  input req_issue;
  input beat_valid;
  input beat_num;
  input [1:0] beat_grant;
  input beat_error;
  input [GRF_BEAT_W-1:0] beat_data;
  input take_full;
  input park;
  input [GRF_SSN_W-1:0] park_ptr;
  input drop;
  input rrb_release;
  input withdraw_grant;
  input done;
  input used;
  input err_grant;
  input compack_accept;
  output busy;
  output open;
  output [GRF_LINE_ADDR_W-1:0] line;
  output read_unique;
  output prefetch;
  output kept;
  output has_store;
  output [GRF_SSN_W-1:0] store_ssn;
  output [1:0] grant;
  output [GRF_LINE_W-1:0] data;
  output want_req;
  output want_offer;
  output [GRF_BEATS-1:0] arrived;
  output park_spent;
  output want_withdraw;
  output want_err;
  output want_compack;
  output ack_frees;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  reg [        PHASE_W-1:0] phase_q;
  reg [GRF_LINE_ADDR_W-1:0] line_q;
  reg                       unique_q;
  reg                       prefetch_q;
  reg                       kept_q;
  reg                       has_store_q;
  reg [      GRF_SSN_W-1:0] store_ssn_q;
  reg                       upgrade_q;
  reg [      GRF_BEATS-1:0] arrived_q;
  reg                       closed_q;
  reg                       error_q;
  reg [                1:0] grant_q;
  reg [      GRF_SSN_W-1:0] park_ptr_q;
  reg                       used_q;
  reg [        TIMER_W-1:0] timer_q;
  reg [         PARK_W-1:0] park_timer_q;
  reg                       park_spent_q;
  reg [     GRF_LINE_W-1:0] data_q;

  // --------------------------------------------------------------------------
  // Store sequence order
  // --------------------------------------------------------------------------

  function ssn_at_or_before;
    input [GRF_SSN_W-1:0] first;
    input [GRF_SSN_W-1:0] second;
    reg [GRF_SSN_W-1:0] distance;
    begin
      distance = second - first;
      ssn_at_or_before = ~distance[GRF_SSN_W-1];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Requests attaching this cycle
  // --------------------------------------------------------------------------

  // The attaching ports are one port group, chosen by the port that
  // allocates this MSHR or by the group's lead port when it merges. The
  // group's oldest store is compared with store_ssn_q through its winning
  // port, whose compare does not wait for the choice.
  reg     [    PORTS-1:0] group;
  reg     [    PORTS-1:0] port_first;
  reg     [    PORTS-1:0] group_first;
  reg                     attach_any;
  reg                     attach_store;
  reg                     attach_demand;
  reg                     attach_oldest;
  reg                     attach_first;
  reg     [GRF_SSN_W-1:0] attach_ssn;
  integer                 p;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      port_first[p] = ssn_at_or_before(port_ssn[p*GRF_SSN_W+:GRF_SSN_W], store_ssn_q);
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      group_first[p] = |(group_win[p*PORTS+:PORTS] & port_first);
    end
  end

  always @(*) begin
    group         = alloc_port | merge;
    attach_any    = |merge;
    attach_store  = |(group & group_store);
    attach_demand = |(group & group_demand);
    attach_oldest = |(group & group_oldest);
    attach_first  = |(group & group_first);
    attach_ssn    = {GRF_SSN_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      if (group[p]) begin
        attach_ssn = attach_ssn | group_ssn[p*GRF_SSN_W+:GRF_SSN_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  wire error_now = beat_valid && beat_error;
  wire mergeable = (phase_q == PH_REQ) || (phase_q == PH_WAIT) || (phase_q == PH_PARK);
  wire drop_abandons = prefetch_q && !attach_demand;
  wire upgrade_ready = upgrade_q && !error_q && (grant_q == GRF_GRANT_S);
  wire park_expired = (park_timer_q == PARK_ASK);

  // Merges close once a pass with every beat is taken, so that a waiter never
  // attaches after the fill broadcast it waits for. A pass that the pipe
  // abandons is offered again with merges still closed; the requester
  // retries after the free.
  assign busy = (phase_q != PH_FREE);
  assign open = mergeable && !closed_q && !take_full && !error_now;
  assign line = line_q;
  assign read_unique = unique_q;
  assign prefetch = prefetch_q;
  assign kept = kept_q;
  assign has_store = has_store_q;
  assign store_ssn = store_ssn_q;
  assign grant = grant_q;
  assign data = data_q;
  assign want_req = (phase_q == PH_REQ);
  assign want_offer = (phase_q == PH_WAIT) && (|arrived_q);
  assign arrived = arrived_q;
  assign park_spent = park_spent_q;
  assign want_withdraw = (phase_q == PH_PARK) && (kept_q || park_expired || (has_store_q &&
      ssn_at_or_before(
      store_ssn_q, park_ptr_q
  )));
  assign want_err = (phase_q == PH_ERR) && (arrived_q == ALL_BEATS);
  assign want_compack = (phase_q == PH_ACK);
  assign ack_frees = !upgrade_ready;

  // --------------------------------------------------------------------------
  // Line and oldest store
  // --------------------------------------------------------------------------

  // Both change only in a cycle with a request on some port, and a request
  // opens the gate of clk_gated in its own cycle.
  always @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      line_q      <= {GRF_LINE_ADDR_W{1'b0}};
      store_ssn_q <= {GRF_SSN_W{1'b0}};
    end else if (alloc) begin
      line_q      <= alloc_line;
      store_ssn_q <= attach_ssn;
    end else if (attach_store && (!has_store_q || attach_first)) begin
      store_ssn_q <= attach_ssn;
    end
  end

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PH_FREE;
      unique_q     <= 1'b0;
      prefetch_q   <= 1'b0;
      kept_q       <= 1'b0;
      has_store_q  <= 1'b0;
      upgrade_q    <= 1'b0;
      arrived_q    <= {GRF_BEATS{1'b0}};
      closed_q     <= 1'b0;
      error_q      <= 1'b0;
      grant_q      <= 2'd0;
      park_ptr_q   <= {GRF_SSN_W{1'b0}};
      used_q       <= 1'b0;
      timer_q      <= {TIMER_W{1'b0}};
      park_timer_q <= {PARK_W{1'b0}};
      park_spent_q <= 1'b0;
    end else if (alloc) begin
      phase_q      <= PH_REQ;
      unique_q     <= attach_store;
      prefetch_q   <= !attach_demand;
      kept_q       <= attach_oldest;
      has_store_q  <= attach_store;
      upgrade_q    <= 1'b0;
      arrived_q    <= {GRF_BEATS{1'b0}};
      closed_q     <= 1'b0;
      error_q      <= 1'b0;
      used_q       <= 1'b0;
      timer_q      <= {TIMER_W{1'b0}};
      park_timer_q <= {PARK_W{1'b0}};
      park_spent_q <= 1'b0;
    end else begin

      // secondary misses
      if (attach_any) begin
        if (attach_demand) begin
          prefetch_q <= 1'b0;
        end
        if (attach_oldest) begin
          kept_q <= 1'b1;
        end
        if (attach_store) begin
          has_store_q <= 1'b1;
          if (phase_q == PH_REQ && !req_issue) begin
            unique_q <= 1'b1;
          end else if (!unique_q) begin
            upgrade_q <= 1'b1;
          end
        end
      end

      // fill beats
      if (beat_valid) begin
        arrived_q[beat_num] <= 1'b1;
        grant_q <= beat_grant;
        if (beat_error) begin
          error_q  <= 1'b1;
          closed_q <= 1'b1;
        end
      end

      if (used) begin
        used_q <= 1'b1;
      end

      case (phase_q)
        PH_REQ: begin
          if (req_issue) begin
            phase_q <= PH_WAIT;
          end
        end

        PH_WAIT: begin
          if (error_now) begin
            phase_q <= PH_ERR;
          end else if (park) begin
            phase_q      <= PH_PARK;
            closed_q     <= 1'b0;
            park_ptr_q   <= park_ptr;
            park_timer_q <= {PARK_W{1'b0}};
          end else if (drop) begin
            if (drop_abandons) begin
              phase_q <= PH_DROP;
            end
            closed_q <= 1'b0;
          end else if (done) begin
            phase_q <= PH_DONE;
            timer_q <= {TIMER_W{1'b0}};
          end else if (take_full) begin
            closed_q <= 1'b1;
          end
        end

        PH_PARK: begin
          if (!park_expired) begin
            park_timer_q <= park_timer_q + 1'b1;
          end
          if (rrb_release || withdraw_grant) begin
            phase_q <= PH_WAIT;
          end

          // a fill whose park ran out never parks again
          if (withdraw_grant && park_expired && !rrb_release) begin
            park_spent_q <= 1'b1;
          end
        end

        PH_DONE: begin
          timer_q <= timer_q + 1'b1;
          if (used || used_q || timer_q == COMPACK_DUE) begin
            phase_q <= PH_ACK;
          end
        end

        PH_ERR: begin
          if (err_grant) begin
            phase_q <= PH_ACK;
          end
        end

        PH_DROP: begin
          if (arrived_q == ALL_BEATS) begin
            phase_q <= PH_ACK;
          end
        end

        PH_ACK: begin
          if (compack_accept) begin
            if (upgrade_ready) begin
              phase_q   <= PH_REQ;
              unique_q  <= 1'b1;
              upgrade_q <= 1'b0;
              arrived_q <= {GRF_BEATS{1'b0}};
              closed_q  <= 1'b0;
              used_q    <= 1'b0;
              timer_q   <= {TIMER_W{1'b0}};
            end else begin
              phase_q <= PH_FREE;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Fill data
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (beat_valid) begin
      data_q[beat_num*GRF_BEAT_W+:GRF_BEAT_W] <= beat_data;
    end
  end

endmodule
