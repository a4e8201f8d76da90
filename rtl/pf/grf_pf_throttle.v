// ============================================================================
// grf_pf_throttle.v : prefetch degree from measured accuracy
// ============================================================================

module grf_pf_throttle (
    clk,
    rst_n,
    enable,
    pf_issued,
    pf_used,
    predict_hit,
    predict_miss,
    degree
);

  localparam integer DEG_W = 3;
  localparam [DEG_W-1:0] DEGREE_MAX = 3'd4;
  localparam [DEG_W-1:0] DEGREE_RESET = 3'd2;

  // Accuracy is judged over windows of 16 issued prefetches: 12 or more used
  // raises the degree, fewer than 8 lowers it, and at degree 0 prefetching
  // stops until 32 saturated-stride predictions in a row have come true.
  localparam integer WIN_W = 5;
  localparam [WIN_W-1:0] WINDOW = 5'd16;
  localparam [WIN_W-1:0] USED_RAISE = 5'd12;
  localparam [WIN_W-1:0] USED_KEEP = 5'd8;
  localparam integer REC_W = 6;
  localparam [REC_W-1:0] RECOVER = 6'd32;

  input clk;
  input rst_n;
  input enable;
  input pf_issued;
  input pf_used;
  input predict_hit;
  input predict_miss;
  output reg [DEG_W-1:0] degree;

  reg [WIN_W-1:0] issued_q;
  reg [WIN_W-1:0] used_q;
  reg [REC_W-1:0] recover_q;

  // --------------------------------------------------------------------------
  // Window counts
  // --------------------------------------------------------------------------

  wire [WIN_W-1:0] issued_next = issued_q + {{(WIN_W - 1) {1'b0}}, pf_issued};
  wire [WIN_W-1:0] used_next = (used_q == WINDOW) ? WINDOW :
      used_q + {{(WIN_W - 1) {1'b0}}, pf_used};
  wire window_end = (issued_next == WINDOW);
  wire stopped = (degree == {DEG_W{1'b0}});
  wire recover = stopped & predict_hit & (recover_q == RECOVER - 1'b1);

  // --------------------------------------------------------------------------
  // Degree
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      degree    <= DEGREE_RESET;
      issued_q  <= {WIN_W{1'b0}};
      used_q    <= {WIN_W{1'b0}};
      recover_q <= {REC_W{1'b0}};
    end else if (enable) begin
      if (window_end | recover) begin
        issued_q <= {WIN_W{1'b0}};
        used_q   <= {WIN_W{1'b0}};
      end else begin
        issued_q <= issued_next;
        used_q   <= used_next;
      end

      if (recover) begin
        degree <= {{(DEG_W - 1) {1'b0}}, 1'b1};
      end else if (window_end) begin
        if (used_next >= USED_RAISE) begin
          if (degree != DEGREE_MAX) degree <= degree + 1'b1;
        end else if (used_next < USED_KEEP) begin
          if (!stopped) degree <= degree - 1'b1;
        end
      end

      if (!stopped | predict_miss | recover) begin
        recover_q <= {REC_W{1'b0}};
      end else if (predict_hit) begin
        recover_q <= recover_q + 1'b1;
      end
    end
  end

endmodule
