// ============================================================================
// grf_dpipe_fill.v : fill progress and fresh-line markers per MSHR
// ============================================================================

module grf_dpipe_fill (
    clk,
    rst_n,
    of_valid,
    of_idx,
    of_line,
    of_beats,
    of_inflight,
    of_ok,
    of_cont,
    of_way,
    of_written,
    cm_valid,
    cm_idx,
    cm_first,
    cm_line,
    cm_way,
    cm_beats,
    cm_final,
    q_set,
    q_reserved,
    use_valid,
    use_set,
    use_way,
    use_fresh,
    used_valid,
    used_mshr,
    lost_valid,
    lost_line
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer USES = 4;
  localparam integer TIMER_W = 5;
  localparam integer TIMER_LIMIT_INT = GRF_COMPACK_TIMEOUT;
  localparam [TIMER_W-1:0] TIMER_LIMIT = TIMER_LIMIT_INT[TIMER_W-1:0];

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_FILLING = 2'd1;
  localparam [1:0] PHASE_FRESH = 2'd2;

  input clk;
  input rst_n;

  // Offer from the MSHR
  input of_valid;
  input [GRF_MSHR_IDX_W-1:0] of_idx;
  input [GRF_LINE_ADDR_W-1:0] of_line;
  input [GRF_BEATS-1:0] of_beats;
  input [GRF_MSHR_ENTRIES-1:0] of_inflight;
  output reg of_ok;
  output of_cont;
  output [GRF_WAY_W-1:0] of_way;
  output [GRF_BEATS-1:0] of_written;

  // Pass committed in m2
  input cm_valid;
  input [GRF_MSHR_IDX_W-1:0] cm_idx;
  input cm_first;
  input [GRF_LINE_ADDR_W-1:0] cm_line;
  input [GRF_WAY_W-1:0] cm_way;
  input [GRF_BEATS-1:0] cm_beats;
  input cm_final;

  // Ways of a set held by a fill in progress
  input [GRF_SET_W-1:0] q_set;
  output reg [GRF_WAYS-1:0] q_reserved;

  // First use of a fresh line; sources 0 and 1 are the load pipes
  input [USES-1:0] use_valid;
  input [USES*GRF_SET_W-1:0] use_set;
  input [USES*GRF_WAY_W-1:0] use_way;
  output reg [GRF_LD_PORTS-1:0] use_fresh;
  output reg used_valid;
  output reg [GRF_MSHR_IDX_W-1:0] used_mshr;

  input lost_valid;
  input [GRF_LINE_ADDR_W-1:0] lost_line;

  reg [1:0] phase[0:GRF_MSHR_ENTRIES-1];
  reg [GRF_LINE_ADDR_W-1:0] line[0:GRF_MSHR_ENTRIES-1];
  reg [GRF_WAY_W-1:0] way[0:GRF_MSHR_ENTRIES-1];
  reg [GRF_BEATS-1:0] written[0:GRF_MSHR_ENTRIES-1];
  reg [TIMER_W-1:0] timer[0:GRF_MSHR_ENTRIES-1];

  integer entry;
  integer source;

  // --------------------------------------------------------------------------
  // Offer check
  // --------------------------------------------------------------------------

  // Each entry's verdict is formed before the offer's index picks it, so the
  // index only drives a one-hot select. A FRESH entry of the same line means
  // the offer was already installed.
  reg [GRF_MSHR_ENTRIES-1:0] entry_ok;
  reg [GRF_MSHR_ENTRIES-1:0] offer_sel;

  always @(*) begin
    for (entry = 0; entry < GRF_MSHR_ENTRIES; entry = entry + 1) begin
      case (phase[entry])
        PHASE_FILLING: entry_ok[entry] = (of_beats & ~written[entry]) != {GRF_BEATS{1'b0}};
        PHASE_FRESH:   entry_ok[entry] = line[entry] != of_line;
        default:       entry_ok[entry] = 1'b1;
      endcase
      entry_ok[entry]  = entry_ok[entry] && !of_inflight[entry];
      offer_sel[entry] = of_idx == entry[GRF_MSHR_IDX_W-1:0];
    end
    of_ok = of_valid && of_beats != {GRF_BEATS{1'b0}} && |(entry_ok & offer_sel);
  end

  assign of_cont = phase[of_idx] == PHASE_FILLING;
  assign of_way = way[of_idx];
  assign of_written = written[of_idx];

  // --------------------------------------------------------------------------
  // Reserved ways and fresh-line matches
  // --------------------------------------------------------------------------

  reg [GRF_MSHR_ENTRIES-1:0] used_clear;

  always @(*) begin
    q_reserved = {GRF_WAYS{1'b0}};
    for (entry = 0; entry < GRF_MSHR_ENTRIES; entry = entry + 1) begin
      if (phase[entry] == PHASE_FILLING && line[entry][GRF_SET_W-1:0] == q_set) begin
        q_reserved[way[entry]] = 1'b1;
      end
    end
  end

  // The first source whose line is fresh reports its entry. The entry of
  // every source is found from registers, and the late use strobes only
  // choose among the sources.
  reg [   GRF_MSHR_ENTRIES-1:0] fresh_hit   [0:USES-1];
  reg [               USES-1:0] fresh_any;
  reg [USES*GRF_MSHR_IDX_W-1:0] fresh_entry;
  reg [               USES-1:0] fresh_taken;

  always @(*) begin
    for (source = 0; source < USES; source = source + 1) begin
      fresh_entry[source*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] = {GRF_MSHR_IDX_W{1'b0}};
      for (entry = GRF_MSHR_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
        fresh_hit[source][entry] = phase[entry] == PHASE_FRESH &&
            line[entry][GRF_SET_W-1:0] == use_set[source*GRF_SET_W+:GRF_SET_W] &&
            way[entry] == use_way[source*GRF_WAY_W+:GRF_WAY_W];
        if (fresh_hit[source][entry]) begin
          fresh_entry[source*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W] = entry[GRF_MSHR_IDX_W-1:0];
        end
      end
      fresh_any[source] = |fresh_hit[source];
    end
    fresh_taken = use_valid & fresh_any;
    use_fresh   = fresh_taken[GRF_LD_PORTS-1:0];

    used_valid  = |fresh_taken;
    used_mshr   = {GRF_MSHR_IDX_W{1'b0}};
    for (source = USES - 1; source >= 0; source = source - 1) begin
      if (fresh_taken[source]) begin
        used_mshr = fresh_entry[source*GRF_MSHR_IDX_W+:GRF_MSHR_IDX_W];
      end
    end
    used_clear = {GRF_MSHR_ENTRIES{1'b0}};
    if (used_valid) begin
      used_clear[used_mshr] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < GRF_MSHR_ENTRIES; entry = entry + 1) begin
        phase[entry]   <= PHASE_IDLE;
        written[entry] <= {GRF_BEATS{1'b0}};
        timer[entry]   <= {TIMER_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < GRF_MSHR_ENTRIES; entry = entry + 1) begin
        if (cm_valid && cm_idx == entry[GRF_MSHR_IDX_W-1:0]) begin
          phase[entry]   <= cm_final ? PHASE_FRESH : PHASE_FILLING;
          written[entry] <= cm_first ? cm_beats : (written[entry] | cm_beats);
          timer[entry]   <= {TIMER_W{1'b0}};
        end else if (phase[entry] == PHASE_FRESH) begin
          if (used_clear[entry] || timer[entry] == TIMER_LIMIT ||
              (lost_valid && lost_line == line[entry])) begin
            phase[entry] <= PHASE_IDLE;
          end
          timer[entry] <= timer[entry] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < GRF_MSHR_ENTRIES; entry = entry + 1) begin
      if (cm_valid && cm_idx == entry[GRF_MSHR_IDX_W-1:0] && cm_first) begin
        line[entry] <= cm_line;
        way[entry]  <= cm_way;
      end
    end
  end

endmodule
