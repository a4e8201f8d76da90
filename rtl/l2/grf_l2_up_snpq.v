// ============================================================================
// grf_l2_up_snpq.v : snoops and recalls waiting for the LSU
// ============================================================================

module grf_l2_up_snpq (
    clk,
    rst_n,
    l2p_t2_usnp_valid,
    l2p_t2_usnp_unique,
    l2p_t2_usnp_line,
    l2p_t2_usnp_kind,
    l2p_t2_usnp_idx,
    l2u_snpq_room,
    up_snp_valid,
    up_snp_opcode,
    up_snp_id,
    up_snp_addr,
    up_snp_mark,
    up_snp_entry,
    lsu_snp_credit,
    head_line,
    head_unacked
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer KIND_W = GRF_L2_UP_SNP_KIND_W;
  localparam integer SIDX_W = GRF_L2_UP_SNP_IDX_W;
  localparam integer ENTRIES = GRF_L2_UP_SNPQ_ENTRIES;
  localparam integer PTR_W = (ENTRIES > 2) ? 2 : 1;
  localparam integer CNT_W = PTR_W + 1;
  localparam integer LAST_INT = ENTRIES - 1;

  localparam [PTR_W-1:0] LAST = LAST_INT[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL = ENTRIES[CNT_W-1:0];
  localparam [GRF_CREDIT_W-1:0] SNP_CREDITS = GRF_L2_UP_SNP_CREDITS[GRF_CREDIT_W-1:0];

  input clk;
  input rst_n;
  input l2p_t2_usnp_valid;
  input l2p_t2_usnp_unique;
  input [GRF_LINE_ADDR_W-1:0] l2p_t2_usnp_line;
  input [KIND_W-1:0] l2p_t2_usnp_kind;
  input [SIDX_W-1:0] l2p_t2_usnp_idx;
  output reg l2u_snpq_room;
  output reg up_snp_valid;
  output reg up_snp_opcode;
  output reg [GRF_SNP_ID_W-1:0] up_snp_id;
  output reg [GRF_LINE_ADDR_W-1:0] up_snp_addr;
  output reg up_snp_mark;
  output reg [GRF_L2_MIRROR_IDX_W-1:0] up_snp_entry;
  input lsu_snp_credit;
  output [GRF_LINE_ADDR_W-1:0] head_line;
  input head_unacked;

  integer i;

  function [PTR_W-1:0] ptr_next;
    input [PTR_W-1:0] pointer;
    begin
      ptr_next = (pointer == LAST) ? {PTR_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  reg [ENTRIES-1:0] unique_q;
  reg [GRF_LINE_ADDR_W-1:0] line_q[0:ENTRIES-1];
  reg [KIND_W-1:0] kind_q[0:ENTRIES-1];
  reg [SIDX_W-1:0] idx_q[0:ENTRIES-1];
  reg [PTR_W-1:0] head_q;
  reg [PTR_W-1:0] tail_q;
  reg [CNT_W-1:0] count_q;
  reg [GRF_CREDIT_W-1:0] credit_q;

  wire push = l2p_t2_usnp_valid;
  wire pop = (count_q != {CNT_W{1'b0}}) && (credit_q != {GRF_CREDIT_W{1'b0}}) && !head_unacked;
  wire [CNT_W-1:0] count_next = count_q + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
  wire [KIND_W-1:0] head_kind = kind_q[head_q];
  wire head_marked = (head_kind == GRF_L2_USNP_MARKED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unique_q      <= {ENTRIES{1'b0}};
      head_q        <= {PTR_W{1'b0}};
      tail_q        <= {PTR_W{1'b0}};
      count_q       <= {CNT_W{1'b0}};
      credit_q      <= SNP_CREDITS;
      l2u_snpq_room <= 1'b1;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        line_q[i] <= {GRF_LINE_ADDR_W{1'b0}};
        kind_q[i] <= {KIND_W{1'b0}};
        idx_q[i]  <= {SIDX_W{1'b0}};
      end
    end else begin
      count_q <= count_next;
      l2u_snpq_room <= (count_next != FULL);
      credit_q      <= credit_q - {{(GRF_CREDIT_W - 1) {1'b0}}, pop} +
          {{(GRF_CREDIT_W - 1) {1'b0}}, lsu_snp_credit};
      if (push) begin
        unique_q[tail_q] <= l2p_t2_usnp_unique;
        line_q[tail_q]   <= l2p_t2_usnp_line;
        kind_q[tail_q]   <= l2p_t2_usnp_kind;
        idx_q[tail_q]    <= l2p_t2_usnp_idx;
        tail_q           <= ptr_next(tail_q);
      end
      if (pop) begin
        head_q <= ptr_next(head_q);
      end
    end
  end

  assign head_line = line_q[head_q];

  // --------------------------------------------------------------------------
  // SNP flit
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_snp_valid  <= 1'b0;
      up_snp_opcode <= GRF_SNP_SHARED;
      up_snp_id     <= {GRF_SNP_ID_W{1'b0}};
      up_snp_addr   <= {GRF_LINE_ADDR_W{1'b0}};
      up_snp_mark   <= 1'b0;
      up_snp_entry  <= {GRF_L2_MIRROR_IDX_W{1'b0}};
    end else begin
      up_snp_valid <= pop;
      if (pop) begin
        up_snp_opcode <= unique_q[head_q] ? GRF_SNP_UNIQUE : GRF_SNP_SHARED;
        up_snp_id <= {head_kind, idx_q[head_q]};
        up_snp_addr <= line_q[head_q];
        up_snp_mark <= head_marked;
        up_snp_entry  <= head_marked ? idx_q[head_q][GRF_L2_MIRROR_IDX_W-1:0] :
            {GRF_L2_MIRROR_IDX_W{1'b0}};
      end
    end
  end

endmodule
