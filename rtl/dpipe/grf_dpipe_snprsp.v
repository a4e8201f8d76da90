// ============================================================================
// grf_dpipe_snprsp.v : snoop response queue with bypass
// ============================================================================

module grf_dpipe_snprsp #(
    parameter integer DEPTH = 4
) (
    clk,
    rst_n,
    in_valid,
    in_id,
    in_resp,
    in_data,
    in_rel,
    in_age,
    out_ready,
    out_valid,
    out_id,
    out_resp,
    out_data,
    out_rel,
    out_age,
    count
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = PTR_W + 1;
  localparam integer AGE_W = 5;

  input clk;
  input rst_n;
  input in_valid;
  input [GRF_SNP_ID_W-1:0] in_id;
  input [2:0] in_resp;
  input [GRF_LINE_W-1:0] in_data;
  input in_rel;
  input [AGE_W-1:0] in_age;
  input out_ready;
  output out_valid;
  output [GRF_SNP_ID_W-1:0] out_id;
  output [2:0] out_resp;
  output [GRF_LINE_W-1:0] out_data;
  output out_rel;
  output [AGE_W-1:0] out_age;
  output reg [COUNT_W-1:0] count;

  reg [GRF_SNP_ID_W-1:0] entry_id[0:DEPTH-1];
  reg [2:0] entry_resp[0:DEPTH-1];
  reg [GRF_LINE_W-1:0] entry_data[0:DEPTH-1];
  reg entry_rel[0:DEPTH-1];
  reg [AGE_W-1:0] entry_age[0:DEPTH-1];
  reg [PTR_W-1:0] head;
  reg [PTR_W-1:0] tail;
  reg [DEPTH-1:0] head_sel;
  reg [DEPTH-1:0] head_pick;
  reg empty;
  reg [GRF_LINE_W-1:0] head_data;
  integer slot;

  wire pop = !empty && out_ready;
  wire push = in_valid && !(empty && out_ready);
  wire    [     COUNT_W-1:0] count_next = count + {{(COUNT_W - 1) {1'b0}}, push} -
      {{(COUNT_W - 1) {1'b0}}, pop};
  wire [DEPTH-1:0] head_sel_next = pop ? {head_sel[DEPTH-2:0], head_sel[DEPTH-1]} : head_sel;

  // The line-wide output select comes straight from flops: a one-hot head
  // that is all zero while the queue is empty, and an empty flag kept beside
  // the count.
  always @(*) begin
    head_data = {GRF_LINE_W{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      head_data = head_data | ({GRF_LINE_W{head_pick[slot]}} & entry_data[slot]);
    end
  end

  // A response goes straight out when nothing waits ahead of it
  assign out_valid = empty ? in_valid : 1'b1;
  assign out_id = empty ? in_id : entry_id[head];
  assign out_resp = empty ? in_resp : entry_resp[head];
  assign out_data = ({GRF_LINE_W{empty}} & in_data) | head_data;
  assign out_rel = empty ? in_rel : entry_rel[head];
  assign out_age = empty ? in_age : entry_age[head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head      <= {PTR_W{1'b0}};
      tail      <= {PTR_W{1'b0}};
      count     <= {COUNT_W{1'b0}};
      head_sel  <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      head_pick <= {DEPTH{1'b0}};
      empty     <= 1'b1;
    end else begin
      if (pop) begin
        head <= head + 1'b1;
      end
      if (push) begin
        tail <= tail + 1'b1;
      end
      count     <= count_next;
      empty     <= count_next == {COUNT_W{1'b0}};
      head_sel  <= head_sel_next;
      head_pick <= (count_next == {COUNT_W{1'b0}}) ? {DEPTH{1'b0}} : head_sel_next;
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (push && tail == slot[PTR_W-1:0]) begin
        entry_id[slot]   <= in_id;
        entry_resp[slot] <= in_resp;
        entry_data[slot] <= in_data;
        entry_rel[slot]  <= in_rel;
        entry_age[slot]  <= in_age;
      end else if (entry_age[slot] != {AGE_W{1'b1}}) begin
        entry_age[slot] <= entry_age[slot] + 1'b1;
      end
    end
  end

endmodule
