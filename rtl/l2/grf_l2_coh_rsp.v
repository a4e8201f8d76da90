// ============================================================================
// grf_l2_coh_rsp.v : RSP-out channel and answer reservation
// ============================================================================

module grf_l2_coh_rsp (
    clk,
    rst_n,
    fwd_arrival,
    fwd_go,
    fwd_resp,
    fwd_id,
    fwd_sent,
    park_found,
    park_released,
    park_resp,
    park_id,
    park_sent,
    slot_found,
    slot_resp,
    slot_id,
    slot_sent,
    l2m_compack_valid,
    l2m_compack_txn,
    l2c_compack_ready,
    l2c_compack_owed,
    parked,
    park_new,
    first_count,
    first_load,
    first_admit,
    home_rsp_credit,
    l2_rsp_valid,
    l2_rsp_opcode,
    l2_rsp_resp,
    l2_rsp_id,
    l2_resv_ok
);

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam integer COUNT_W = GRF_L2_MIRROR_IDX_W + 1;
  localparam integer FIRST_W = GRF_L2_SNPQ_IDX_W + 1;
  localparam integer NEED_W = (COUNT_W > GRF_CREDIT_W) ? COUNT_W + 2 : GRF_CREDIT_W + 2;
  localparam integer MISSES = GRF_L2_MSHR_ENTRIES;
  localparam integer MISS_W = GRF_L2_MSHR_IDX_W;

  localparam [GRF_CREDIT_W-1:0] RSP_CREDITS = GRF_L2_RSP_CREDITS[GRF_CREDIT_W-1:0];
  localparam [NEED_W-1:0] GROUP = GRF_RRB_GROUP[NEED_W-1:0];

  input clk;
  input rst_n;

  // candidates, highest first
  input fwd_arrival;
  input fwd_go;
  input [GRF_SNPRESP_W-1:0] fwd_resp;
  input [GRF_SNP_ID_W-1:0] fwd_id;
  output fwd_sent;
  input park_found;
  input park_released;
  input [GRF_SNPRESP_W-1:0] park_resp;
  input [GRF_SNP_ID_W-1:0] park_id;
  output park_sent;
  input slot_found;
  input [GRF_SNPRESP_W-1:0] slot_resp;
  input [GRF_SNP_ID_W-1:0] slot_id;
  output slot_sent;
  input l2m_compack_valid;
  input [GRF_TXN_W-1:0] l2m_compack_txn;
  output reg l2c_compack_ready;
  output [MISSES-1:0] l2c_compack_owed;

  // reservation
  input [COUNT_W-1:0] parked;
  input park_new;
  input [GRF_L2_SNPQ_IDX_W:0] first_count;
  input first_load;
  output reg first_admit;

  // channel
  input home_rsp_credit;
  output reg l2_rsp_valid;
  output reg l2_rsp_opcode;
  output reg [GRF_SNPRESP_W-1:0] l2_rsp_resp;
  output reg [GRF_SNP_ID_W-1:0] l2_rsp_id;
  output reg l2_resv_ok;

  integer i;

  // --------------------------------------------------------------------------
  // Credits and the reservation
  // --------------------------------------------------------------------------

  // A snoop whose first pass is under way may still park, so it is counted
  // with the parked snoops. Without it, a snoop that parks after the LSU
  // has seen l2_resv_ok could be released in that drain's group and find
  // its credit spent on a CompAck.
  reg [GRF_CREDIT_W-1:0] credit_q;

  wire [NEED_W-1:0] credits = {{(NEED_W - GRF_CREDIT_W) {1'b0}}, credit_q};
  wire [      NEED_W-1:0] parked_wide = {{(NEED_W - COUNT_W) {1'b0}}, parked} +
      {{(NEED_W - FIRST_W) {1'b0}}, first_count};
  wire [NEED_W-1:0] reserve = (parked_wide > GROUP) ? GROUP : parked_wide;
  wire credit_any = (credit_q != {GRF_CREDIT_W{1'b0}});
  wire [NEED_W-1:0] others = parked_wide - {{(NEED_W - 1) {1'b0}}, 1'b1};
  wire [NEED_W-1:0] reserve_others = (others > GROUP) ? GROUP : others;
  wire credit_above = (credits > reserve);

  // --------------------------------------------------------------------------
  // CompAcks, one per miss
  // --------------------------------------------------------------------------

  reg [MISSES-1:0] compack_q;
  wire ck_found;
  wire [MISS_W-1:0] ck_pick;
  wire ck_sent;

  assign l2c_compack_owed = compack_q;

  grf_l2_arb #(
      .COUNT  (MISSES),
      .INDEX_W(MISS_W)
  ) u_compack_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(compack_q),
      .advance(ck_sent),
      .found  (ck_found),
      .index  (ck_pick)
  );

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------

  // A released answer is loaded from the LSU's port in its arrival cycle. In
  // that cycle nothing else is sent, whatever the answer turns out to be, so
  // that the other senders see only a decode of the port valid.
  reg  ck_turn_q;

  wire others_ok = !fwd_arrival && !park_found && credit_above;
  wire ck_first = !slot_found || ck_turn_q;

  assign fwd_sent = fwd_go && credit_any;
  assign park_sent = !fwd_arrival && park_found &&
      (park_released ? credit_any : (credits > reserve_others));
  assign ck_sent = others_ok && ck_found && ck_first;
  assign slot_sent = others_ok && slot_found && !ck_sent;

  wire rsp_send = fwd_sent || park_sent || ck_sent || slot_sent;

  // Both counts are ready before the late send, which comes from the port
  // through the forward of a released answer
  wire [GRF_CREDIT_W-1:0] credit_kept = credit_q + {{(GRF_CREDIT_W - 1) {1'b0}}, home_rsp_credit};
  wire [GRF_CREDIT_W-1:0] credit_spent = credit_kept - {{(GRF_CREDIT_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q          <= RSP_CREDITS;
      compack_q         <= {MISSES{1'b0}};
      l2c_compack_ready <= 1'b0;
      ck_turn_q         <= 1'b0;
      l2_rsp_valid      <= 1'b0;
      l2_rsp_opcode     <= GRF_RSP_SNPRESP;
      l2_rsp_resp       <= GRF_SNPRESP_I;
      l2_rsp_id         <= {GRF_SNP_ID_W{1'b0}};
    end else begin
      credit_q <= rsp_send ? credit_spent : credit_kept;
      l2c_compack_ready <= 1'b1;
      l2_rsp_valid <= rsp_send;

      for (i = 0; i < MISSES; i = i + 1) begin
        if (l2m_compack_valid && l2c_compack_ready && l2m_compack_txn[MISS_W-1:0] == i[MISS_W-1:0]) begin
          compack_q[i] <= 1'b1;
        end else if (ck_sent && ck_pick == i[MISS_W-1:0]) begin
          compack_q[i] <= 1'b0;
        end
      end

      if (ck_sent) begin
        ck_turn_q <= 1'b0;
      end else if (slot_sent && ck_found) begin
        ck_turn_q <= 1'b1;
      end

      // The flit registers take the forward on its arrival alone, sent or
      // not, because nothing else is sent in that cycle
      if (fwd_arrival) begin
        l2_rsp_opcode <= GRF_RSP_SNPRESP;
        l2_rsp_resp   <= fwd_resp;
        l2_rsp_id     <= fwd_id;
      end else if (park_sent) begin
        l2_rsp_opcode <= GRF_RSP_SNPRESP;
        l2_rsp_resp   <= park_resp;
        l2_rsp_id     <= park_id;
      end else if (ck_sent) begin
        l2_rsp_opcode <= GRF_RSP_COMPACK;
        l2_rsp_resp   <= GRF_SNPRESP_I;
        l2_rsp_id     <= {{(GRF_SNP_ID_W - MISS_W) {1'b0}}, ck_pick};
      end else if (slot_sent) begin
        l2_rsp_opcode <= GRF_RSP_SNPRESP;
        l2_rsp_resp   <= slot_resp;
        l2_rsp_id     <= slot_id;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reservation held, for the LSU's in-order drain
  // --------------------------------------------------------------------------

  // Taken on the worst next-cycle counts: a marked answer at the port spends
  // a credit and frees no reservation, and a snoop parked or a first pass
  // offered now adds one. A first pass is offered only while the credits
  // would cover the reservation with it counted.
  wire [NEED_W-1:0] spent = {
    {(NEED_W - 1) {1'b0}}, fwd_arrival || park_sent || ck_sent || slot_sent
  };
  wire [NEED_W-1:0] returned = {{(NEED_W - 1) {1'b0}}, home_rsp_credit};
  wire [NEED_W-1:0] parked_next = parked_wide + {{(NEED_W - 1) {1'b0}}, park_new} +
      {{(NEED_W - 1) {1'b0}}, first_load};
  wire [NEED_W-1:0] parked_more = parked_next + {{(NEED_W - 1) {1'b0}}, 1'b1};
  wire [NEED_W-1:0] reserve_next = (parked_next > GROUP) ? GROUP : parked_next;
  wire [NEED_W-1:0] reserve_more = (parked_more > GROUP) ? GROUP : parked_more;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_resv_ok  <= 1'b0;
      first_admit <= 1'b0;
    end else begin
      l2_resv_ok  <= (credits + returned >= reserve_next + spent);
      first_admit <= (credits + returned >= reserve_more + spent);
    end
  end

endmodule
