// ============================================================================
// grf_dpipe_state.v : MESI, way-prediction, PLRU and prefetch flops
// ============================================================================

module grf_dpipe_state (
    clk,
    rst_n,
    mp_wr_valid_m2,
    mp_wr_set_m2,
    mp_wr_way_m2,
    mp_wr_state_m2,
    mp_wr_valid_m3,
    mp_wr_set_m3,
    mp_wr_way_m3,
    mp_wr_state_m3,
    mp_wr_hash_m3,
    mp_wr_prefetch_m3,
    mp_wr_valid_m4,
    mp_wr_set_m4,
    mp_wr_way_m4,
    drn_wr_valid_d1,
    drn_wr_set_d1,
    drn_wr_way_d1,
    plru_up_valid,
    plru_up_set,
    plru_up_way,
    pfm_clr_valid,
    pfm_clr_set,
    pfm_clr_way,
    mesi_q,
    hash_q,
    plru_q,
    pfm_q
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_SETS * GRF_WAYS;
  localparam integer PLRU_SOURCES = 4;

  input clk;
  input rst_n;

  // Snoop and eviction updates (m2)
  input mp_wr_valid_m2;
  input [GRF_SET_W-1:0] mp_wr_set_m2;
  input [GRF_WAY_W-1:0] mp_wr_way_m2;
  input [1:0] mp_wr_state_m2;

  // Fill install (m3)
  input mp_wr_valid_m3;
  input [GRF_SET_W-1:0] mp_wr_set_m3;
  input [GRF_WAY_W-1:0] mp_wr_way_m3;
  input [1:0] mp_wr_state_m3;
  input [GRF_WPRED_W-1:0] mp_wr_hash_m3;
  input mp_wr_prefetch_m3;

  // AMO write (m4) and drain write (d1), both E to M
  input mp_wr_valid_m4;
  input [GRF_SET_W-1:0] mp_wr_set_m4;
  input [GRF_WAY_W-1:0] mp_wr_way_m4;
  input drn_wr_valid_d1;
  input [GRF_SET_W-1:0] drn_wr_set_d1;
  input [GRF_WAY_W-1:0] drn_wr_way_d1;

  // PLRU touches, source 0 first
  input [PLRU_SOURCES-1:0] plru_up_valid;
  input [PLRU_SOURCES*GRF_SET_W-1:0] plru_up_set;
  input [PLRU_SOURCES*GRF_WAY_W-1:0] plru_up_way;

  // Prefetched-line marker clear on first demand use
  input pfm_clr_valid;
  input [GRF_SET_W-1:0] pfm_clr_set;
  input [GRF_WAY_W-1:0] pfm_clr_way;

  output [ENTRIES*2-1:0] mesi_q;
  output [ENTRIES*GRF_WPRED_W-1:0] hash_q;
  output [GRF_SETS*GRF_PLRU_W-1:0] plru_q;
  output [ENTRIES-1:0] pfm_q;

  // --------------------------------------------------------------------------
  // PLRU tree
  // --------------------------------------------------------------------------

  // Node n has children 2n+1 and 2n+2. A node bit of 0 points the victim at
  // the lower-numbered half, so a touch sets every node on the path to 1 for a
  // way in the lower half.
  function [GRF_PLRU_W-1:0] plru_touch;
    input [GRF_PLRU_W-1:0] bits;
    input [GRF_WAY_W-1:0] way;
    integer level;
    integer node;
    begin
      plru_touch = bits;
      node = 0;
      for (level = 0; level < GRF_WAY_W; level = level + 1) begin
        plru_touch[node] = ~way[GRF_WAY_W-1-level];
        node = 2 * node + 1 + way[GRF_WAY_W-1-level];
      end
    end
  endfunction

  // Touches are applied one cycle after the use. The replacement order only
  // lags by that cycle, and the late hit strobes of the load pipes reach a
  // register instead of the 64 set updates.
  reg     [           PLRU_SOURCES-1:0] touch_valid;
  reg     [ PLRU_SOURCES*GRF_SET_W-1:0] touch_set;
  reg     [ PLRU_SOURCES*GRF_WAY_W-1:0] touch_way;
  reg     [PLRU_SOURCES*GRF_PLRU_W-1:0] plru_new;
  integer                               source;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_valid <= {PLRU_SOURCES{1'b0}};
    end else begin
      touch_valid <= plru_up_valid;
    end
  end

  always @(posedge clk) begin
    touch_set <= plru_up_set;
    touch_way <= plru_up_way;
  end

  always @(*) begin
    for (source = 0; source < PLRU_SOURCES; source = source + 1) begin
      plru_new[source*GRF_PLRU_W+:GRF_PLRU_W] = plru_touch(
        plru_q[touch_set[source*GRF_SET_W+:GRF_SET_W]*GRF_PLRU_W+:GRF_PLRU_W],
        touch_way[source*GRF_WAY_W+:GRF_WAY_W]
      );
    end
  end

  // --------------------------------------------------------------------------
  // Per-entry update
  // --------------------------------------------------------------------------

  genvar set_index;
  genvar way_index;

  generate
    for (set_index = 0; set_index < GRF_SETS; set_index = set_index + 1) begin : g_set
      reg     [GRF_PLRU_W-1:0] plru_bits;
      reg     [GRF_PLRU_W-1:0] plru_next;
      reg                      plru_write;
      integer                  pick;

      assign plru_q[set_index*GRF_PLRU_W+:GRF_PLRU_W] = plru_bits;

      always @(*) begin
        plru_next  = plru_bits;
        plru_write = 1'b0;
        for (pick = PLRU_SOURCES - 1; pick >= 0; pick = pick - 1) begin
          if (touch_valid[pick] && touch_set[pick*GRF_SET_W+:GRF_SET_W] == set_index) begin
            plru_next  = plru_new[pick*GRF_PLRU_W+:GRF_PLRU_W];
            plru_write = 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          plru_bits <= {GRF_PLRU_W{1'b0}};
        end else if (plru_write) begin
          plru_bits <= plru_next;
        end
      end

      for (way_index = 0; way_index < GRF_WAYS; way_index = way_index + 1) begin : g_way
        localparam integer ENTRY = set_index * GRF_WAYS + way_index;

        wire hit_m2 = mp_wr_valid_m2 && mp_wr_set_m2 == set_index && mp_wr_way_m2 == way_index;
        wire hit_m3 = mp_wr_valid_m3 && mp_wr_set_m3 == set_index && mp_wr_way_m3 == way_index;
        wire hit_m4 = mp_wr_valid_m4 && mp_wr_set_m4 == set_index && mp_wr_way_m4 == way_index;
        wire hit_d1 = drn_wr_valid_d1 && drn_wr_set_d1 == set_index && drn_wr_way_d1 == way_index;
        wire hit_clr = pfm_clr_valid && pfm_clr_set == set_index && pfm_clr_way == way_index;

        reg [1:0] state;
        reg [GRF_WPRED_W-1:0] hash;
        reg prefetched;

        assign mesi_q[ENTRY*2+:2] = state;
        assign hash_q[ENTRY*GRF_WPRED_W+:GRF_WPRED_W] = hash;
        assign pfm_q[ENTRY] = prefetched;

        // State
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            state <= GRF_MESI_I;
          end else if (hit_m2) begin
            state <= mp_wr_state_m2;
          end else if (hit_m3) begin
            state <= mp_wr_state_m3;
          end else if (hit_m4 || hit_d1) begin
            state <= GRF_MESI_M;
          end
        end

        // Way-prediction hash
        always @(posedge clk) begin
          if (hit_m3) begin
            hash <= mp_wr_hash_m3;
          end
        end

        // Prefetched-line marker
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            prefetched <= 1'b0;
          end else if (hit_m2 && mp_wr_state_m2 == GRF_MESI_I) begin
            prefetched <= 1'b0;
          end else if (hit_m3) begin
            prefetched <= mp_wr_prefetch_m3;
          end else if (hit_clr) begin
            prefetched <= 1'b0;
          end
        end
      end
    end
  endgenerate

endmodule
