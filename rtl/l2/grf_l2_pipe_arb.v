// ============================================================================
// grf_l2_pipe_arb.v : t0 arbitration of the L2 tag pipeline
// ============================================================================

module grf_l2_pipe_arb (
    clk,
    rst_n,
    src_valid,
    src_bank,
    grant_vec,
    grant_any
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer CLASSES = GRF_L2_CLASSES;
  localparam integer BANK_W = GRF_L2_TAG_BANK_W;
  localparam integer STARVE_W = 5;
  localparam [STARVE_W-1:0] STARVE_LIMIT = GRF_L2_STARVE_CYCLES[STARVE_W-1:0];
  localparam [GRF_L2_CLASS_W-1:0] FILL = GRF_L2_CLASS_FILL;

  input clk;
  input rst_n;
  input [CLASSES-1:0] src_valid;
  input [CLASSES*BANK_W-1:0] src_bank;
  output reg [CLASSES-1:0] grant_vec;
  output grant_any;

  // --------------------------------------------------------------------------
  // Tag bank hold
  // --------------------------------------------------------------------------

  // A fill writes its tag row at the end of its t2. The ops granted one and
  // two cycles after it would read that single-port bank before or during the
  // write, so its bank is closed for GRF_L2_TAG_WRITE_HOLD cycles.
  reg [GRF_L2_TAG_WRITE_HOLD-1:0] hold_valid;
  reg [GRF_L2_TAG_WRITE_HOLD*BANK_W-1:0] hold_bank;
  reg [CLASSES-1:0] held_vec;
  integer source;
  integer stage;

  always @(*) begin
    held_vec = {CLASSES{1'b0}};
    for (source = 0; source < CLASSES; source = source + 1) begin
      for (stage = 0; stage < GRF_L2_TAG_WRITE_HOLD; stage = stage + 1) begin
        if (hold_valid[stage] && hold_bank[stage*BANK_W+:BANK_W] == src_bank[source*BANK_W+:BANK_W]) begin
          held_vec[source] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= {GRF_L2_TAG_WRITE_HOLD{1'b0}};
      hold_bank  <= {(GRF_L2_TAG_WRITE_HOLD * BANK_W) {1'b0}};
    end else begin
      hold_valid <= {hold_valid[GRF_L2_TAG_WRITE_HOLD-2:0], grant_vec[FILL]};
      hold_bank <= {hold_bank[(GRF_L2_TAG_WRITE_HOLD-1)*BANK_W-1:0], src_bank[FILL*BANK_W+:BANK_W]};
    end
  end

  // --------------------------------------------------------------------------
  // Starvation counters
  // --------------------------------------------------------------------------

  reg [STARVE_W-1:0] starve_count[0:CLASSES-1];
  reg [ CLASSES-1:0] starving;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (source = 0; source < CLASSES; source = source + 1) begin
        starve_count[source] <= {STARVE_W{1'b0}};
      end
    end else begin
      for (source = 0; source < CLASSES; source = source + 1) begin
        if (!src_valid[source] || grant_vec[source]) begin
          starve_count[source] <= {STARVE_W{1'b0}};
        end else if (starve_count[source] != STARVE_LIMIT) begin
          starve_count[source] <= starve_count[source] + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    for (source = 0; source < CLASSES; source = source + 1) begin
      starving[source] = starve_count[source] == STARVE_LIMIT;
    end
  end

  // --------------------------------------------------------------------------
  // Fixed priority with starved classes first
  // --------------------------------------------------------------------------

  wire [CLASSES-1:0] eligible = src_valid & ~held_vec;
  wire [CLASSES-1:0] raised = eligible & starving;
  wire [CLASSES-1:0] pool = (|raised) ? raised : eligible;
  reg found;

  always @(*) begin
    grant_vec = {CLASSES{1'b0}};
    found     = 1'b0;
    for (source = 0; source < CLASSES; source = source + 1) begin
      if (pool[source] && !found) begin
        grant_vec[source] = 1'b1;
        found             = 1'b1;
      end
    end
  end

  assign grant_any = |eligible;

endmodule
