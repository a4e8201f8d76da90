// ============================================================================
// grf_sq_hint.v : ownership hints and store-pipe lookups
// ============================================================================

module grf_sq_hint (
    clk,
    rst_n,
    entry_alloc,
    entry_lookup_set,
    entry_drop,
    entry_line,
    entry_ssn,
    entry_line_valid,
    from_head,
    head_onehot,
    dp_lkp_ready_t0,
    dp_hint_valid_t2,
    dp_hint_idx_t2,
    dp_hint_hit_t2,
    dp_hint_way_t2,
    dp_hint_owned_t2,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_way,
    dp_fill_state,
    dp_lost_valid,
    dp_lost_line,
    dp_lost_kind,
    sq_lkp_valid_t0,
    sq_lkp_idx_t0,
    sq_lkp_line_t0,
    sq_lkp_ssn_t0,
    head_hint_hit,
    head_hint_way,
    head_hint_owned
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer N = GRF_SQ_ENTRIES;
  localparam integer IW = GRF_SQ_IDX_W;
  localparam integer LW = GRF_LINE_ADDR_W;
  localparam integer WW = GRF_WAY_W;
  localparam integer SW = GRF_SSN_W;
  localparam [1:0] LOST_DOWNGRADE = 2'd2;

  input clk;
  input rst_n;
  input [N-1:0] entry_alloc;
  input [N-1:0] entry_lookup_set;
  input [N-1:0] entry_drop;
  input [N*LW-1:0] entry_line;
  input [N*SW-1:0] entry_ssn;
  input [N-1:0] entry_line_valid;
  input [N-1:0] from_head;
  input [N-1:0] head_onehot;
  input dp_lkp_ready_t0;
  input dp_hint_valid_t2;
  input [IW-1:0] dp_hint_idx_t2;
  input dp_hint_hit_t2;
  input [WW-1:0] dp_hint_way_t2;
  input dp_hint_owned_t2;
  input dp_fill_valid;
  input [LW-1:0] dp_fill_line;
  input [WW-1:0] dp_fill_way;
  input [1:0] dp_fill_state;
  input dp_lost_valid;
  input [LW-1:0] dp_lost_line;
  input [1:0] dp_lost_kind;
  output sq_lkp_valid_t0;
  output [IW-1:0] sq_lkp_idx_t0;
  output [LW-1:0] sq_lkp_line_t0;
  output [SW-1:0] sq_lkp_ssn_t0;
  output head_hint_hit;
  output [WW-1:0] head_hint_way;
  output head_hint_owned;

  // --------------------------------------------------------------------------
  // Lookup request, oldest first
  // --------------------------------------------------------------------------

  wire [N-1:0] lookup_need;
  wire [N-1:0] lookup_grant;
  wire         lookup_fire = sq_lkp_valid_t0 & dp_lkp_ready_t0;

  grf_sq_pick #(
      .ENTRIES (N),
      .YOUNGEST(0)
  ) u_lookup_pick (
      .request  (lookup_need),
      .from_head(from_head),
      .grant    (lookup_grant)
  );

  assign sq_lkp_valid_t0 = |lookup_need;

  reg [IW-1:0] lookup_idx;
  reg [LW-1:0] lookup_line;
  reg [SW-1:0] lookup_ssn;
  integer slot;
  always @(*) begin
    lookup_idx  = {IW{1'b0}};
    lookup_line = {LW{1'b0}};
    lookup_ssn  = {SW{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      if (lookup_grant[slot]) begin
        lookup_idx = lookup_idx | slot[IW-1:0];
      end
      lookup_line = lookup_line | ({LW{lookup_grant[slot]}} & entry_line[slot*LW+:LW]);
      lookup_ssn  = lookup_ssn | ({SW{lookup_grant[slot]}} & entry_ssn[slot*SW+:SW]);
    end
  end

  assign sq_lkp_idx_t0  = lookup_idx;
  assign sq_lkp_line_t0 = lookup_line;
  assign sq_lkp_ssn_t0  = lookup_ssn;

  // --------------------------------------------------------------------------
  // Broadcast decode
  // --------------------------------------------------------------------------

  wire fill_owned = dp_fill_valid & ((dp_fill_state == GRF_MESI_E) | (dp_fill_state == GRF_MESI_M));
  wire lost_all = dp_lost_kind != LOST_DOWNGRADE;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  wire [N-1:0] hit_now;
  wire [N*WW-1:0] way_now;
  wire [N-1:0] owned_now;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      localparam [IW-1:0] INDEX = entry;

      reg           need_q;
      reg           inflight_q;
      reg           hit_q;
      reg  [WW-1:0] way_q;
      reg           owned_q;

      wire [LW-1:0] line = entry_line[entry*LW+:LW];
      wire          hint_here = dp_hint_valid_t2 & inflight_q & (dp_hint_idx_t2 == INDEX);
      wire          fill_here = fill_owned & entry_line_valid[entry] & (line == dp_fill_line);
      wire          lost_here = dp_lost_valid & entry_line_valid[entry] & (line == dp_lost_line);
      wire          sent_here = lookup_fire & lookup_grant[entry];

      reg           hit_d;
      reg  [WW-1:0] way_d;
      reg           owned_d;

      // A fill is newer than a hint of the same cycle, and a loss overrides both
      always @(*) begin
        hit_d   = hit_q;
        way_d   = way_q;
        owned_d = owned_q;
        if (hint_here) begin
          hit_d   = dp_hint_hit_t2;
          way_d   = dp_hint_way_t2;
          owned_d = dp_hint_hit_t2 & dp_hint_owned_t2;
        end
        if (fill_here) begin
          hit_d   = 1'b1;
          way_d   = dp_fill_way;
          owned_d = 1'b1;
        end
        if (lost_here) begin
          owned_d = 1'b0;
          if (lost_all) begin
            hit_d = 1'b0;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          need_q     <= 1'b0;
          inflight_q <= 1'b0;
          hit_q      <= 1'b0;
          way_q      <= {WW{1'b0}};
          owned_q    <= 1'b0;
        end else if (entry_alloc[entry]) begin
          need_q     <= 1'b0;
          inflight_q <= 1'b0;
          hit_q      <= 1'b0;
          way_q      <= {WW{1'b0}};
          owned_q    <= 1'b0;
        end else if (entry_drop[entry]) begin
          need_q     <= 1'b0;
          inflight_q <= 1'b0;
        end else begin
          if (entry_lookup_set[entry]) begin
            need_q <= 1'b1;
          end else if (sent_here) begin
            need_q <= 1'b0;
          end
          if (sent_here) begin
            inflight_q <= 1'b1;
          end else if (hint_here) begin
            inflight_q <= 1'b0;
          end
          hit_q   <= hit_d;
          way_q   <= way_d;
          owned_q <= owned_d;
        end
      end

      assign lookup_need[entry]    = need_q;
      assign hit_now[entry]        = hit_q;
      assign way_now[entry*WW+:WW] = way_q;
      assign owned_now[entry]      = owned_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Head hint
  // --------------------------------------------------------------------------

  // The head hint is read from the registers, without this cycle's fill, loss
  // and lookup result. The SB applies the fill and loss of the commit cycle
  // to the line it takes, and a missed lookup result only costs a probe.
  reg [WW-1:0] head_way;
  always @(*) begin
    head_way = {WW{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      head_way = head_way | ({WW{head_onehot[slot]}} & way_now[slot*WW+:WW]);
    end
  end

  assign head_hint_hit   = |(head_onehot & hit_now);
  assign head_hint_way   = head_way;
  assign head_hint_owned = |(head_onehot & owned_now);

endmodule
