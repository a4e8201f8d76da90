// ============================================================================
// grf_coh_resv.v : RSP-out reservation for released snoop answers
// ============================================================================

module grf_coh_resv #(
    parameter integer RESP_ENTRIES = 4,
    parameter integer DATA_ENTRIES = 2,
    parameter integer COUNT_W      = 4,
    parameter integer NEED_W       = 6
) (
    clk,
    rst_n,
    snp_queued,
    snp_taken,
    park_valid,
    rel_taken,
    plain_accepted,
    rel_accepted,
    rsp_count,
    rsp_send,
    plain_resp_count,
    plain_data_count,
    rel_resp_count,
    rel_data_count,
    snp_admit,
    rsp_keep,
    resv_ok
);

  `include "grf_params.vh"

  localparam integer HOME_W = GRF_RRB_IDX_W + 1;
  localparam integer FLIGHT_W = 4;

  localparam [NEED_W-1:0] GROUP = GRF_RRB_GROUP[NEED_W-1:0];
  localparam [NEED_W-1:0] RESP_MAX = RESP_ENTRIES[NEED_W-1:0];
  localparam [NEED_W-1:0] DATA_MAX = DATA_ENTRIES[NEED_W-1:0];
  localparam [NEED_W-1:0] ONE = {{(NEED_W - 1) {1'b0}}, 1'b1};

  input clk;
  input rst_n;
  input snp_queued;
  input snp_taken;
  input park_valid;
  input rel_taken;
  input plain_accepted;
  input rel_accepted;
  input [GRF_CREDIT_W-1:0] rsp_count;
  input rsp_send;
  input [COUNT_W-1:0] plain_resp_count;
  input [COUNT_W-1:0] plain_data_count;
  input [COUNT_W-1:0] rel_resp_count;
  input [COUNT_W-1:0] rel_data_count;
  output snp_admit;
  output [NEED_W-1:0] rsp_keep;
  output resv_ok;

  // --------------------------------------------------------------------------
  // Snoops that can still turn into released answers
  // --------------------------------------------------------------------------

  // home_q: parked in the RRB, released or not, until the pipe takes them back
  // flight_q: taken from the queue, neither parked nor answered yet
  // handed_q: released snoops between the pipe's grant and grf_coh
  reg [HOME_W-1:0] home_q;
  reg [FLIGHT_W-1:0] flight_q;
  reg [FLIGHT_W-1:0] handed_q;
  reg offer_q;
  reg fresh_ok_q;
  reg resv_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_q   <= {HOME_W{1'b0}};
      flight_q <= {FLIGHT_W{1'b0}};
      handed_q <= {FLIGHT_W{1'b0}};
    end else begin
      home_q <= home_q + {{(HOME_W - 1) {1'b0}}, park_valid} - {{(HOME_W - 1) {1'b0}}, rel_taken};
      flight_q <= flight_q + {{(FLIGHT_W - 1) {1'b0}}, snp_taken} -
          {{(FLIGHT_W - 1) {1'b0}}, park_valid} - {{(FLIGHT_W - 1) {1'b0}}, plain_accepted};
      handed_q <= handed_q + {{(FLIGHT_W - 1) {1'b0}}, rel_taken} -
          {{(FLIGHT_W - 1) {1'b0}}, rel_accepted};
    end
  end

  wire [NEED_W-1:0] home = {{(NEED_W - HOME_W) {1'b0}}, home_q};
  wire [NEED_W-1:0] flight = {{(NEED_W - FLIGHT_W) {1'b0}}, flight_q};
  wire [NEED_W-1:0] handed = {{(NEED_W - FLIGHT_W) {1'b0}}, handed_q};
  wire [NEED_W-1:0] credits = {{(NEED_W - GRF_CREDIT_W) {1'b0}}, rsp_count};
  wire [NEED_W-1:0] plain_resp = {{(NEED_W - COUNT_W) {1'b0}}, plain_resp_count};
  wire [NEED_W-1:0] plain_data = {{(NEED_W - COUNT_W) {1'b0}}, plain_data_count};
  wire [NEED_W-1:0] rel_resp = {{(NEED_W - COUNT_W) {1'b0}}, rel_resp_count};
  wire [NEED_W-1:0] rel_data = {{(NEED_W - COUNT_W) {1'b0}}, rel_data_count};

  // --------------------------------------------------------------------------
  // Next release group
  // --------------------------------------------------------------------------

  // One write releases one group, and a group is released only after the
  // answers of the one before have reached grf_coh, so the next release
  // needs at most GRF_RRB_GROUP answers beyond those already handed out.
  wire [NEED_W-1:0] may_park = home + flight;
  wire [NEED_W-1:0] next_with_new = (may_park + ONE > GROUP) ? GROUP : may_park + ONE;
  wire [NEED_W-1:0] next_now = (may_park > GROUP) ? GROUP : may_park;

  // --------------------------------------------------------------------------
  // Admission of a snoop into the pipe
  // --------------------------------------------------------------------------

  // A snoop is offered only when its answer has room either way: as a plain
  // answer, or parked and later released. Once offered it stays offered, so
  // that coh_snp_valid is held until taken.
  //
  // The check for a new offer is registered, so that coh_snp_valid comes
  // from flops. It is made on bounds of next cycle's counts: a snoop taken
  // now, a released snoop handed now and a credit spent now are counted,
  // and credits returned now are not.
  wire [NEED_W-1:0] taken = {{(NEED_W - 1) {1'b0}}, snp_taken};
  wire [NEED_W-1:0] handed_now = {{(NEED_W - 1) {1'b0}}, rel_taken};
  wire [NEED_W-1:0] spent = {{(NEED_W - 1) {1'b0}}, rsp_send};
  wire [NEED_W-1:0] may_park_next = home + flight + taken + ONE;
  wire [NEED_W-1:0] next_group_new = (may_park_next > GROUP) ? GROUP : may_park_next;
  wire [NEED_W-1:0] owed_new = handed + handed_now + rel_resp + next_group_new;
  wire fresh_ok_next = (credits >= owed_new + spent) && (owed_new <= GROUP) &&
                       (rel_data + handed + handed_now + next_group_new <= GROUP) &&
                       (plain_resp + flight + taken + ONE <= RESP_MAX) &&
                       (plain_data + flight + taken + ONE <= DATA_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_ok_q <= 1'b0;
    end else begin
      fresh_ok_q <= fresh_ok_next;
    end
  end

  assign snp_admit = offer_q || fresh_ok_q;

  wire offered = snp_queued && snp_admit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= offered && !snp_taken;
    end
  end

  // --------------------------------------------------------------------------
  // Credits held back, and the reservation for the SB drain
  // --------------------------------------------------------------------------

  wire [NEED_W-1:0] next_group = offered ? next_with_new : next_now;
  wire [NEED_W-1:0] owed = handed + rel_resp + next_group;

  assign rsp_keep = owed;

  // Registered, so the SB drain select sees a flop. It is a cycle old when
  // used, which is safe because every credit spent in between was above the
  // reservation or went to an answer already counted in it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_ok_q <= 1'b0;
    end else begin
      resv_ok_q <= (credits >= owed) && (owed <= GROUP) && (rel_data + handed + next_group <= GROUP);
    end
  end

  assign resv_ok = resv_ok_q;

endmodule
