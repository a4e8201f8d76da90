// ============================================================================
// grf_regs_cnt.v : 48-bit event counters
// ============================================================================

module grf_regs_cnt (
    clk,
    rst_n,
    cnt_run,
    cnt_clear,
    read_idx,
    read_value,
    lq_ev_load,
    sq_ev_store,
    dp_ev_way_read,
    dp_ev_mispred,
    dp_ev_hit,
    mshr_ev_miss,
    mshr_busy_count,
    sb_ev_drain,
    coh_ev_snoop,
    dp_park_valid_m1,
    coh_park_lat_valid,
    coh_park_lat,
    lq_ev_snp_squash,
    sb_ev_rrb_full,
    mshr_ev_full,
    dp_pf_issued,
    dp_pf_used_valid
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer CNT_W = GRF_COUNTER_W;
  localparam integer EV_N = GRF_EV_COUNT;
  localparam integer EV_IDX_W = 5;
  localparam integer BUSY_W = GRF_MSHR_IDX_W + 1;
  localparam integer INC_W = 4;
  localparam integer LAT_W = 8;
  localparam integer PIPES = GRF_LD_PORTS;

  input clk;
  input rst_n;
  input cnt_run;
  input cnt_clear;
  input [EV_IDX_W-1:0] read_idx;
  output [CNT_W-1:0] read_value;

  // event pulses
  input [1:0] lq_ev_load;
  input sq_ev_store;
  input [PIPES-1:0] dp_ev_way_read;
  input [PIPES-1:0] dp_ev_mispred;
  input [PIPES-1:0] dp_ev_hit;
  input [2:0] mshr_ev_miss;
  input [BUSY_W-1:0] mshr_busy_count;
  input sb_ev_drain;
  input coh_ev_snoop;
  input dp_park_valid_m1;
  input coh_park_lat_valid;
  input [LAT_W-1:0] coh_park_lat;
  input lq_ev_snp_squash;
  input sb_ev_rrb_full;
  input mshr_ev_full;
  input dp_pf_issued;
  input dp_pf_used_valid;

  // --------------------------------------------------------------------------
  // Event capture
  // --------------------------------------------------------------------------

  function [INC_W-1:0] pair_count;
    input [1:0] bits;
    begin
      pair_count = {{(INC_W - 1) {1'b0}}, bits[0]} + {{(INC_W - 1) {1'b0}}, bits[1]};
    end
  endfunction

  function [INC_W-1:0] one;
    input bit_in;
    begin
      one = {{(INC_W - 1) {1'b0}}, bit_in};
    end
  endfunction

  reg [EV_N*INC_W-1:0] inc_q;
  reg [LAT_W-1:0] park_lat_q;
  reg park_lat_valid_q;
  reg [BUSY_W-1:0] busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q            <= {(EV_N * INC_W) {1'b0}};
      park_lat_q       <= {LAT_W{1'b0}};
      park_lat_valid_q <= 1'b0;
      busy_q           <= {BUSY_W{1'b0}};
    end else begin
      inc_q[GRF_EV_LOADS*INC_W+:INC_W]        <= {2'b00, lq_ev_load};
      inc_q[GRF_EV_STORES*INC_W+:INC_W]       <= one(sq_ev_store);
      inc_q[GRF_EV_WAY_READS*INC_W+:INC_W]    <= pair_count(dp_ev_way_read);
      inc_q[GRF_EV_WAY_MISPRED*INC_W+:INC_W]  <= pair_count(dp_ev_mispred);
      inc_q[GRF_EV_HITS*INC_W+:INC_W]         <= pair_count(dp_ev_hit);
      inc_q[GRF_EV_MISSES*INC_W+:INC_W]       <= {1'b0, mshr_ev_miss};
      inc_q[GRF_EV_MISS_CYCLES*INC_W+:INC_W]  <= mshr_busy_count;
      inc_q[GRF_EV_STORES_DRAIN*INC_W+:INC_W] <= one(sb_ev_drain);
      inc_q[GRF_EV_SNOOPS*INC_W+:INC_W]       <= one(coh_ev_snoop);
      inc_q[GRF_EV_PARKED*INC_W+:INC_W]       <= one(dp_park_valid_m1);
      inc_q[GRF_EV_PARK_WORST*INC_W+:INC_W]   <= {INC_W{1'b0}};
      inc_q[GRF_EV_SNP_SQUASH*INC_W+:INC_W]   <= one(lq_ev_snp_squash);
      inc_q[GRF_EV_RRB_FULL*INC_W+:INC_W]     <= one(sb_ev_rrb_full);
      inc_q[GRF_EV_MSHR_FULL*INC_W+:INC_W]    <= one(mshr_ev_full);
      inc_q[GRF_EV_PF_ISSUED*INC_W+:INC_W]    <= one(dp_pf_issued);
      inc_q[GRF_EV_PF_USED*INC_W+:INC_W]      <= one(dp_pf_used_valid);
      inc_q[GRF_EV_CYCLES*INC_W+:INC_W]       <= one(1'b1);
      inc_q[GRF_EV_MISS_MAX*INC_W+:INC_W]     <= {INC_W{1'b0}};
      park_lat_q                              <= coh_park_lat;
      park_lat_valid_q                        <= coh_park_lat_valid;
      busy_q                                  <= mshr_busy_count;
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  reg [CNT_W-1:0] count_q[0:EV_N-1];

  wire [CNT_W-1:0] park_wide = {{(CNT_W - LAT_W) {1'b0}}, park_lat_q};
  wire [CNT_W-1:0] busy_wide = {{(CNT_W - BUSY_W) {1'b0}}, busy_q};

  // Counters add in three segments with the upper two incremented ahead and
  // picked by the carry, to avoid a 48-bit ripple chain from the increment.
  localparam integer SEG_W = 16;
  localparam integer TOP_W = CNT_W - 2 * SEG_W;

  function [CNT_W-1:0] count_add;
    input [CNT_W-1:0] value;
    input [INC_W-1:0] inc;
    reg [SEG_W:0] low_sum;
    reg [SEG_W-1:0] mid;
    reg [TOP_W-1:0] top;
    reg mid_carry;
    begin
      low_sum = {1'b0, value[SEG_W-1:0]} + {{(SEG_W + 1 - INC_W) {1'b0}}, inc};
      mid = value[2*SEG_W-1:SEG_W];
      top = value[CNT_W-1:2*SEG_W];
      mid_carry = low_sum[SEG_W] & (&mid);
      count_add = {
        mid_carry ? top + 1'b1 : top, low_sum[SEG_W] ? mid + 1'b1 : mid, low_sum[SEG_W-1:0]
      };
    end
  endfunction

  // Stopping masks the increments instead of holding every counter, so that
  // cnt_run loads a few gates rather than the enable of every counter bit.
  wire [EV_N*INC_W-1:0] inc_run = inc_q & {(EV_N * INC_W) {cnt_run}};

  integer ev;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ev = 0; ev < EV_N; ev = ev + 1) begin
        count_q[ev] <= {CNT_W{1'b0}};
      end
    end else if (cnt_clear) begin
      for (ev = 0; ev < EV_N; ev = ev + 1) begin
        count_q[ev] <= {CNT_W{1'b0}};
      end
    end else begin
      for (ev = 0; ev < EV_N; ev = ev + 1) begin
        if (ev == GRF_EV_PARK_WORST) begin
          if (cnt_run && park_lat_valid_q && count_q[ev] < park_wide) count_q[ev] <= park_wide;
        end else if (ev == GRF_EV_MISS_MAX) begin
          if (cnt_run && count_q[ev] < busy_wide) count_q[ev] <= busy_wide;
        end else begin
          count_q[ev] <= count_add(count_q[ev], inc_run[ev*INC_W+:INC_W]);
        end
      end
    end
  end

  assign read_value = (read_idx < EV_N[EV_IDX_W-1:0]) ? count_q[read_idx] : {CNT_W{1'b0}};

endmodule
