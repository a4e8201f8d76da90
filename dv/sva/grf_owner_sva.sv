// ============================================================================
// grf_owner_sva.sv : at most one writable copy of a line
// ============================================================================

module grf_owner_sva #(
    parameter int UNITS  = 2,
    parameter int LINE_W = 38
) (
    input logic clk
);

  localparam int GAINS = 3;

  // --------------------------------------------------------------------------
  // Gains and holders of every unit
  // --------------------------------------------------------------------------

  logic [ UNITS-1:0] unit_live;
  logic [ GAINS-1:0] gain_valid[UNITS];
  logic [LINE_W-1:0] gain_line [UNITS] [GAINS];

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_tap
    assign unit_live[unit]  = g_unit[unit].u_dut.rst_n_sync;
    assign gain_valid[unit] = g_unit[unit].u_dut.u_grf_top_sva.gain_valid;
    for (genvar gain = 0; gain < GAINS; gain++) begin : g_gain
      assign gain_line[unit][gain] = g_unit[unit].u_dut.u_grf_top_sva.gain_line[gain];
    end
  end

  // Each unit's lookup sees the registers before the edge, so a gain is
  // compared with the holders of the same cycle. The verdict is registered
  // and reported one cycle later.
  logic [UNITS-1:0] holder_hit[UNITS][GAINS];

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_gainer
    for (genvar gain = 0; gain < GAINS; gain++) begin : g_gain
      for (genvar other = 0; other < UNITS; other++) begin : g_other
        if (other == unit) begin : g_self
          always_ff @(posedge clk) holder_hit[unit][gain][other] <= 1'b0;
        end else begin : g_cross
          always_ff @(posedge clk) begin
            holder_hit[unit][gain][other] <= unit_live[unit] === 1'b1 && unit_live[other] === 1'b1 &&
                gain_valid[unit][gain] === 1'b1 &&
                g_unit[other].u_dut.u_grf_top_sva.holds(gain_line[unit][gain]);
          end
        end
      end
    end
  end

  logic [LINE_W-1:0] gain_line_q[UNITS][GAINS];

  always_ff @(posedge clk) gain_line_q <= gain_line;

  // Testbench start: the verdict registers hold no value before the first edge
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // --------------------------------------------------------------------------
  // Property
  // --------------------------------------------------------------------------

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_check
    for (genvar gain = 0; gain < GAINS; gain++) begin : g_gain
      a_single_writer :
      assert property (@(posedge clk) started |-> holder_hit[unit][gain] == '0)
      else
        $error(
            "grf_owner: unit %0d gained line %h (%s) while unit(s) %b hold it writable",
            unit,
            $sampled(
                gain_line_q[unit][gain]
            ),
            gain == 0 ? "owned fill beat" : gain == 1 ? "install" : "victim to write-back",
            $sampled(
                holder_hit[unit][gain]
            )
        );
    end
  end

endmodule
