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

  input clk;
  input rst_n;
  input block;
  input rel_soon;
  input req_retry;
  input req_rel;
  input req_fill;
  input req_snp;
  input req_amo;
  input req_pf;
  input req_prb;
  output reg gnt_retry;
  output reg gnt_rel;
  output reg gnt_fill;
  output reg gnt_snp;
  output reg gnt_amo;
  output reg gnt_pf;
  output reg gnt_prb;

  reg     [ WAIT_W-1:0] wait_count                                                 [0:CLASSES-1];
  reg                   prefer_pf;
  reg     [CLASSES-1:0] starving;
  reg     [CLASSES-1:0] class_gnt;
  reg     [CLASSES-1:0] grant_with_fill;
  reg     [CLASSES-1:0] grant_without_fill;
  integer               class_index;

  wire    [CLASSES-1:0] class_req = {req_pf | req_prb, req_amo, req_snp, req_fill};
  wire                  class_open = !block && !req_retry && !req_rel;

  // --------------------------------------------------------------------------
  // Priority
  // --------------------------------------------------------------------------

  // A class that lost 16 cycles in a row goes ahead of the normal order, the
  // lowest class first. Released and returning snoops stay on top because
  // their answer time is bounded. While a release is coming, new snoops, fills
  // and AMOs wait unless starving, so that no plain snoop answer takes the RSP
  // credits ahead of the released ones.
  function [CLASSES-1:0] arbitrate;
    input [CLASSES-1:0] requests;
    input [CLASSES-1:0] waited;
    input open;
    input soon;
    reg [CLASSES-1:0] raised;
    reg [CLASSES-1:0] ordinary;
    integer candidate;
    begin
      arbitrate = {CLASSES{1'b0}};
      raised    = requests & waited;
      ordinary  = requests & ~{1'b0, soon, soon, soon};
      if (open && |raised) begin
        for (candidate = 0; candidate < CLASSES; candidate = candidate + 1) begin
          if (raised[candidate]) begin
            arbitrate = {CLASSES{1'b0}};
            arbitrate[candidate] = 1'b1;
          end
        end
      end else if (open) begin
        for (candidate = CLASSES - 1; candidate >= 0; candidate = candidate - 1) begin
          if (ordinary[candidate]) begin
            arbitrate = {CLASSES{1'b0}};
            arbitrate[candidate] = 1'b1;
          end
        end
      end
    end
  endfunction

  // The fill request comes late from the MSHR offer check, so the choice is
  // made for both of its values and the request only selects one of them.
  always @(*) begin
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      starving[class_index] = wait_count[class_index] == STARVE_LIMIT;
    end
    grant_with_fill = arbitrate({class_req[CLASSES-1:1], 1'b1}, starving, class_open, rel_soon);
    grant_without_fill = arbitrate({class_req[CLASSES-1:1], 1'b0}, starving, class_open, rel_soon);

    class_gnt = req_fill ? grant_with_fill : grant_without_fill;
    gnt_retry = !block && req_retry;
    gnt_rel   = !block && !req_retry && req_rel;
    gnt_fill  = class_gnt[CLASS_FILL];
    gnt_snp   = class_gnt[CLASS_SNP];
    gnt_amo   = class_gnt[CLASS_AMO];
    gnt_pf    = class_gnt[CLASS_PROBE] && req_pf && (prefer_pf || !req_prb);
    gnt_prb   = class_gnt[CLASS_PROBE] && req_prb && !(prefer_pf && req_pf);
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
      // A fill granted while starving keeps its class raised, so that the
      // fills queued behind it are not starved again one by one. This bounds
      // the CompAck wait with every MSHR busy.
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        if (!class_req[class_index] ||
            (class_gnt[class_index] && !(class_index == CLASS_FILL && starving[class_index]))) begin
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
