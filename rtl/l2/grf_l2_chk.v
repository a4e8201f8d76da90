// ============================================================================
// grf_l2_chk.v : mirror of the LSU's RRB entries and pins
// ============================================================================

module grf_l2_chk (
    clk,
    rst_n,
    lsu_ent_req_valid,
    lsu_ent_req_idx,
    lsu_ent_req_line,
    lsu_ent_req_store,
    l2_ent_rsp_valid,
    l2_ent_rsp_idx,
    l2_ent_rsp_grant,
    lsu_ent_free_valid,
    lsu_ent_free_idx,
    l2k_ent_valid,
    l2k_ent_idx,
    l2k_ent_line,
    l2k_ent_store,
    l2p_ent_ready,
    l2p_t1_line,
    l2p_t2_valid,
    l2p_t2_line,
    l2p_t2_set,
    l2p_t2_grant_valid,
    l2p_t2_grant,
    l2p_t2_grant_idx,
    l2p_t2_grant_way,
    l2p_t2_grant_store,
    l2p_t2_refuse_cause,
    l2p_t2_park_valid,
    l2p_t2_park_idx,
    l2p_t2_parkdone_valid,
    l2p_t2_parkdone_idx,
    l2k_t2_match,
    l2k_t2_match_idx,
    l2k_t2_match_store,
    l2k_t2_pin_mask,
    l2k_t2_pins_full,
    l2r_en_clkgate,
    l2r_force_on,
    l2k_clk_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer ENTRIES = GRF_L2_MIRROR;
  localparam integer IDX_W = GRF_L2_MIRROR_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer SET_W = GRF_L2_SET_W;
  localparam integer WAYS = GRF_L2_WAYS;
  localparam integer WAY_W = GRF_L2_WAY_W;
  localparam integer COUNT_W = WAY_W + 1;
  localparam integer IDLE_W = 5;
  localparam [IDLE_W-1:0] IDLE_LIMIT = GRF_L2_IDLE_GATE_CYCLES[IDLE_W-1:0];
  localparam [COUNT_W-1:0] PIN_CAP = GRF_L2_MAX_PINNED[COUNT_W-1:0];

  input clk;
  input rst_n;
  input lsu_ent_req_valid;
  input [IDX_W-1:0] lsu_ent_req_idx;
  input [LINE_W-1:0] lsu_ent_req_line;
  input lsu_ent_req_store;
  output reg l2_ent_rsp_valid;
  output reg [IDX_W-1:0] l2_ent_rsp_idx;
  output reg l2_ent_rsp_grant;
  input lsu_ent_free_valid;
  input [IDX_W-1:0] lsu_ent_free_idx;
  output reg l2k_ent_valid;
  output reg [IDX_W-1:0] l2k_ent_idx;
  output reg [LINE_W-1:0] l2k_ent_line;
  output reg l2k_ent_store;
  input l2p_ent_ready;
  input [LINE_W-1:0] l2p_t1_line;
  input l2p_t2_valid;
  input [LINE_W-1:0] l2p_t2_line;
  input [SET_W-1:0] l2p_t2_set;
  input l2p_t2_grant_valid;
  input l2p_t2_grant;
  input [IDX_W-1:0] l2p_t2_grant_idx;
  input [WAY_W-1:0] l2p_t2_grant_way;
  input l2p_t2_grant_store;
  input [GRF_L2_REFUSE_W-1:0] l2p_t2_refuse_cause;
  input l2p_t2_park_valid;
  input [IDX_W-1:0] l2p_t2_park_idx;
  input l2p_t2_parkdone_valid;
  input [IDX_W-1:0] l2p_t2_parkdone_idx;
  output l2k_t2_match;
  output [IDX_W-1:0] l2k_t2_match_idx;
  output l2k_t2_match_store;
  output [WAYS-1:0] l2k_t2_pin_mask;
  output l2k_t2_pins_full;
  input l2r_en_clkgate;
  input l2r_force_on;
  output reg l2k_clk_gated;

  // --------------------------------------------------------------------------
  // Entry request offer
  // --------------------------------------------------------------------------

  // The LSU sends one request and waits for its answer, so one register holds
  // the offer until the pipe takes it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2k_ent_valid <= 1'b0;
    end else if (lsu_ent_req_valid) begin
      l2k_ent_valid <= 1'b1;
    end else if (l2p_ent_ready) begin
      l2k_ent_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lsu_ent_req_valid) begin
      l2k_ent_idx   <= lsu_ent_req_idx;
      l2k_ent_line  <= lsu_ent_req_line;
      l2k_ent_store <= lsu_ent_req_store;
    end
  end

  // --------------------------------------------------------------------------
  // Grant answer
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_ent_rsp_valid <= 1'b0;
      l2_ent_rsp_idx   <= {IDX_W{1'b0}};
      l2_ent_rsp_grant <= 1'b0;
    end else begin
      l2_ent_rsp_valid <= l2p_t2_grant_valid;
      if (l2p_t2_grant_valid) begin
        l2_ent_rsp_idx   <= l2p_t2_grant_idx;
        l2_ent_rsp_grant <= l2p_t2_grant;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Frees
  // --------------------------------------------------------------------------

  reg free_valid_q;
  reg [IDX_W-1:0] free_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_idx_q   <= {IDX_W{1'b0}};
    end else begin
      free_valid_q <= lsu_ent_free_valid;
      if (lsu_ent_free_valid) begin
        free_idx_q <= lsu_ent_free_idx;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Mirror clock gate
  // --------------------------------------------------------------------------

  // An entry request keeps the gate open until its decision, which writes the
  // mirror, because the pipe may take the offer late under load.
  wire grant_write = l2p_t2_grant_valid && l2p_t2_grant;
  reg [1:0] ent_flight_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_flight_q <= 2'b00;
    end else begin
      ent_flight_q <= {ent_flight_q[0], l2p_ent_ready};
    end
  end

  wire mirror_activity = lsu_ent_req_valid || lsu_ent_free_valid || free_valid_q || l2k_ent_valid ||
                         (|ent_flight_q) || l2p_t2_grant_valid;
  reg [IDLE_W-1:0] idle_q;
  wire gate_open = !l2r_en_clkgate || l2r_force_on || mirror_activity || (idle_q != IDLE_LIMIT);
  wire clk_mirror;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (mirror_activity) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (idle_q != IDLE_LIMIT) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  grf_clkgate u_clkgate (
      .clk        (clk),
      .enable     (gate_open),
      .test_enable(1'b0),
      .clk_gated  (clk_mirror)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2k_clk_gated <= 1'b0;
    end else begin
      l2k_clk_gated <= !gate_open;
    end
  end

  // --------------------------------------------------------------------------
  // Mirror entries
  // --------------------------------------------------------------------------

  reg [ENTRIES-1:0] mirror_valid;
  reg [ENTRIES-1:0] mirror_store;
  reg [LINE_W-1:0] mirror_line[0:ENTRIES-1];
  reg [WAY_W-1:0] mirror_way[0:ENTRIES-1];
  integer entry;

  // A grant and a free of one entry in one cycle leave the grant, which is
  // the later event at the LSU.
  always @(posedge clk_mirror or negedge rst_n) begin
    if (!rst_n) begin
      mirror_valid <= {ENTRIES{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (grant_write && l2p_t2_grant_idx == entry[IDX_W-1:0]) begin
          mirror_valid[entry] <= 1'b1;
        end else if (free_valid_q && free_idx_q == entry[IDX_W-1:0]) begin
          mirror_valid[entry] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk_mirror) begin
    if (grant_write) begin
      mirror_store[l2p_t2_grant_idx] <= l2p_t2_grant_store;
    end
  end

  // The line and way are written on every decision, granted or not, to keep
  // the late grant off the wide payload. A request names a valid entry only
  // to turn it into a store entry of the same line and way, so a refusal
  // rewrites the same values.
  always @(posedge clk_mirror) begin
    if (l2p_t2_grant_valid) begin
      mirror_line[l2p_t2_grant_idx] <= l2p_t2_line;
      mirror_way[l2p_t2_grant_idx]  <= l2p_t2_grant_way;
    end
  end

  // --------------------------------------------------------------------------
  // Parked pins
  // --------------------------------------------------------------------------

  // A parked snoop keeps its way pinned until its completion pass, past the
  // free of its entry and a new grant of the same index, so the pin is copied
  // out of the mirror when the snoop parks. These registers take the ungated
  // clock because a park comes with no request or free.
  reg [ENTRIES-1:0] park_valid;
  reg [SET_W-1:0] park_set[0:ENTRIES-1];
  reg [WAY_W-1:0] park_way[0:ENTRIES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid <= {ENTRIES{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (l2p_t2_park_valid && l2p_t2_park_idx == entry[IDX_W-1:0]) begin
          park_valid[entry] <= 1'b1;
        end else if (l2p_t2_parkdone_valid && l2p_t2_parkdone_idx == entry[IDX_W-1:0]) begin
          park_valid[entry] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (l2p_t2_park_valid) begin
      park_set[l2p_t2_park_idx] <= l2p_t2_set;
      park_way[l2p_t2_park_idx] <= mirror_way[l2p_t2_park_idx];
    end
  end

  // --------------------------------------------------------------------------
  // Pins of the t1 set
  // --------------------------------------------------------------------------

  // The pins are matched against the t1 set and registered, to keep the
  // mirror compare off the victim choice of t2. The grant decided in t2
  // meanwhile is added before the register. A free or completion pass of
  // that op is seen one op late, which only keeps a way pinned a cycle
  // longer.
  wire [SET_W-1:0] t1_set = l2p_t1_line[SET_W-1:0];
  reg [WAYS-1:0] t1_pin_mask;
  reg [WAYS-1:0] t2_pin_mask_q;
  integer way;

  always @(*) begin
    t1_pin_mask = {WAYS{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      for (way = 0; way < WAYS; way = way + 1) begin
        if (mirror_valid[entry] && mirror_line[entry][SET_W-1:0] == t1_set &&
            mirror_way[entry] == way[WAY_W-1:0]) begin
          t1_pin_mask[way] = 1'b1;
        end
        if (park_valid[entry] && park_set[entry] == t1_set && park_way[entry] == way[WAY_W-1:0]) begin
          t1_pin_mask[way] = 1'b1;
        end
      end
    end
    if (grant_write && l2p_t2_set == t1_set) begin
      t1_pin_mask[l2p_t2_grant_way] = 1'b1;
    end
  end

  always @(posedge clk) begin
    t2_pin_mask_q <= t1_pin_mask;
  end

  // --------------------------------------------------------------------------
  // Match of the t1 line
  // --------------------------------------------------------------------------

  // The mirror is compared with the line in t1 and the result registered, to
  // keep the compare off the decision of t2. The mirror changes at the end of
  // t1 by the grant of the op in t2 and by a free, and both are applied
  // before the register, so that t2 sees a compare of the mirror as it is
  // then. A grant wins over a free of the same entry, as in the mirror.
  reg [ENTRIES-1:0] t1_match_vec;
  reg [ENTRIES-1:0] t2_match_q;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      t1_match_vec[entry] = mirror_valid[entry] && mirror_line[entry] == l2p_t1_line;
    end
    if (free_valid_q) begin
      t1_match_vec[free_idx_q] = 1'b0;
    end
    if (grant_write) begin
      t1_match_vec[l2p_t2_grant_idx] = l2p_t2_line == l2p_t1_line;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_match_q <= {ENTRIES{1'b0}};
    end else begin
      t2_match_q <= t1_match_vec;
    end
  end

  // --------------------------------------------------------------------------
  // Match and pins of the t2 operation
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] match_vec = t2_match_q & {ENTRIES{l2p_t2_valid}};
  wire [WAYS-1:0] pin_mask = t2_pin_mask_q;
  reg [IDX_W-1:0] match_idx;
  reg [COUNT_W-1:0] pin_count;

  // One entry holds a line at most, so the lowest match is the match
  always @(*) begin
    match_idx = {IDX_W{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (match_vec[entry]) begin
        match_idx = entry[IDX_W-1:0];
      end
    end
  end

  always @(*) begin
    pin_count = {COUNT_W{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      pin_count = pin_count + {{(COUNT_W - 1) {1'b0}}, pin_mask[way]};
    end
  end

  assign l2k_t2_match       = |match_vec;
  assign l2k_t2_match_idx   = match_idx;
  assign l2k_t2_match_store = mirror_store[match_idx];
  assign l2k_t2_pin_mask    = pin_mask;
  assign l2k_t2_pins_full   = pin_count >= PIN_CAP;

endmodule
