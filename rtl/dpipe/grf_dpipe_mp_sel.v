// ============================================================================
// grf_dpipe_mp_sel.v : maintenance pipe source selection
// ============================================================================

module grf_dpipe_mp_sel (
    clk,
    rst_n,
    block,
    rel_soon,
    req_retry,
    req_rel,
    req_fill,
    req_snp,
    req_amo,
    req_pf,
    req_prb,
    gnt_retry,
    gnt_rel,
    gnt_fill,
    gnt_snp,
    gnt_amo,
    gnt_pf,
    gnt_prb
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer CLASSES = 4;
  localparam integer CLASS_FILL = 0;
  localparam integer CLASS_SNP = 1;
  localparam integer CLASS_AMO = 2;
  localparam integer CLASS_PROBE = 3;
  localparam integer WAIT_W = 5;
  localparam [WAIT_W-1:0] STARVE_LIMIT = 5'd16;

  input wire clk;
  input wire rst_n;
  input wire block;
  input wire rel_soon;
  input wire req_retry;
  input wire req_rel;
  input wire req_fill;
  input wire req_snp;
  input wire req_amo;
  input wire req_pf;
  input wire req_prb;
  output reg gnt_retry;
  output reg gnt_rel;
  output reg gnt_fill;
  output reg gnt_snp;
  output reg gnt_amo;
  output reg gnt_pf;
  output reg gnt_prb;

  reg     [ WAIT_W-1:0] wait_count                                                 [0:CLASSES-1];
  reg                   prefer_pf;
  wire    [CLASSES-1:0] class_req = {req_pf | req_prb, req_amo, req_snp, req_fill};
  wire    [CLASSES-1:0] class_now = class_req & ~{1'b0, rel_soon, 1'b0, rel_soon};
  reg     [CLASSES-1:0] boosted;
  reg     [CLASSES-1:0] class_gnt;
  integer               class_index;

  // --------------------------------------------------------------------------
  // Priority
  // --------------------------------------------------------------------------

  // A class that lost 16 cycles in a row goes ahead of the normal order, the
  // lowest class first. Released and returning snoops stay on top because
  // their answer time is bounded.
  always @(*) begin
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      boosted[class_index] = class_req[class_index] && wait_count[class_index] == STARVE_LIMIT;
    end

    gnt_retry = 1'b0;
    gnt_rel   = 1'b0;
    class_gnt = {CLASSES{1'b0}};
    if (!block) begin
      if (req_retry) begin
        gnt_retry = 1'b1;
      end else if (req_rel) begin
        gnt_rel = 1'b1;
      end else if (|boosted) begin
        for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
          if (boosted[class_index]) begin
            class_gnt = {CLASSES{1'b0}};
            class_gnt[class_index] = 1'b1;
          end
        end
      end else begin
        for (class_index = CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
          if (class_now[class_index]) begin
            class_gnt = {CLASSES{1'b0}};
            class_gnt[class_index] = 1'b1;
          end
        end
      end
    end

    gnt_fill = class_gnt[CLASS_FILL];
    gnt_snp  = class_gnt[CLASS_SNP];
    gnt_amo  = class_gnt[CLASS_AMO];
    gnt_pf   = class_gnt[CLASS_PROBE] && req_pf && (prefer_pf || !req_prb);
    gnt_prb  = class_gnt[CLASS_PROBE] && req_prb && !(prefer_pf && req_pf);
  end

  // --------------------------------------------------------------------------
  // Starvation counters
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        wait_count[class_index] <= {WAIT_W{1'b0}};
      end
      prefer_pf <= 1'b0;
    end else begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        if (!class_req[class_index] || class_gnt[class_index]) begin
          wait_count[class_index] <= {WAIT_W{1'b0}};
        end else if (!block && wait_count[class_index] != STARVE_LIMIT) begin
          wait_count[class_index] <= wait_count[class_index] + 1'b1;
        end
      end
      if (gnt_pf) begin
        prefer_pf <= 1'b0;
      end else if (gnt_prb) begin
        prefer_pf <= 1'b1;
      end
    end
  end

endmodule
