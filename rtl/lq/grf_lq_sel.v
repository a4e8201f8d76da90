// ============================================================================
// grf_lq_sel.v : load issue and replay selection into the pipes
// ============================================================================

module grf_lq_sel (
    clk,
    rst_n,
    from_head,
    entry_ready,
    entry_remove,
    entry_rob,
    entry_ptr,
    entry_addr,
    entry_size,
    entry_signed,
    entry_way_known,
    entry_way,
    issue_direct,
    core_ld_issue_lq_idx,
    core_ld_issue_addr,
    core_ld_issue_size,
    core_ld_issue_signed,
    oldest_unperf_any,
    oldest_unperf_idx,
    sb_ssn_any,
    dp_ld_res_valid_s3,
    dp_ld_res_idx_s3,
    lq_ld_valid_s0,
    lq_ld_idx_s0,
    lq_ld_rob_s0,
    lq_ld_addr_s0,
    lq_ld_size_s0,
    lq_ld_signed_s0,
    lq_ld_ptr_s0,
    lq_ld_way_known_s0,
    lq_ld_way_s0,
    lq_ld_oldest_s0,
    sel_pick,
    port_room,
    result_entry
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_LQ_ENTRIES;
  localparam integer IDX_W = GRF_LQ_IDX_W;
  localparam integer ROB_W = GRF_ROB_TAG_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer PA_W = GRF_PA_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer STAGES = 3;  // s1 to s3

  input clk;
  input rst_n;
  input [ENTRIES-1:0] from_head;
  input [ENTRIES-1:0] entry_ready;
  input [ENTRIES-1:0] entry_remove;
  input [ENTRIES*ROB_W-1:0] entry_rob;
  input [ENTRIES*SSN_W-1:0] entry_ptr;
  input [ENTRIES*PA_W-1:0] entry_addr;
  input [ENTRIES*2-1:0] entry_size;
  input [ENTRIES-1:0] entry_signed;
  input [ENTRIES-1:0] entry_way_known;
  input [ENTRIES*WAY_W-1:0] entry_way;

  input [1:0] issue_direct;
  input [2*IDX_W-1:0] core_ld_issue_lq_idx;
  input [2*PA_W-1:0] core_ld_issue_addr;
  input [3:0] core_ld_issue_size;
  input [1:0] core_ld_issue_signed;

  input oldest_unperf_any;
  input [IDX_W-1:0] oldest_unperf_idx;
  input sb_ssn_any;

  input [1:0] dp_ld_res_valid_s3;
  input [2*IDX_W-1:0] dp_ld_res_idx_s3;

  output [1:0] lq_ld_valid_s0;
  output [2*IDX_W-1:0] lq_ld_idx_s0;
  output [2*ROB_W-1:0] lq_ld_rob_s0;
  output [2*PA_W-1:0] lq_ld_addr_s0;
  output [3:0] lq_ld_size_s0;
  output [1:0] lq_ld_signed_s0;
  output [2*SSN_W-1:0] lq_ld_ptr_s0;
  output [1:0] lq_ld_way_known_s0;
  output [2*WAY_W-1:0] lq_ld_way_s0;
  output [1:0] lq_ld_oldest_s0;
  output [ENTRIES-1:0] sel_pick;
  output [1:0] port_room;
  output [2*ENTRIES-1:0] result_entry;

  // --------------------------------------------------------------------------
  // Oldest two replays
  // --------------------------------------------------------------------------

  wire [ENTRIES-1:0] replay_first;
  wire [ENTRIES-1:0] replay_second;

  grf_lq_pick2 u_pick (
      .request(entry_ready),
      .from_head(from_head),
      .first(replay_first),
      .second(replay_second)
  );

  wire first_valid = |replay_first;
  wire second_valid = |replay_second;

  // --------------------------------------------------------------------------
  // Pipe assignment
  // --------------------------------------------------------------------------

  // Replays take the pipes first, oldest in pipe 0. A pipe that no replay
  // takes is given to a fixed issue port: port n to pipe n without replays,
  // and port 0 to pipe 1 beside one replay. The choice of fields then depends
  // on registered state alone, which keeps the issue port's checks off the
  // address that the load pipes decode for their macros. A port load left
  // out waits in the queue for its replay.
  wire [1:0] pipe_replay = {second_valid, first_valid};
  wire pipe1_port = !first_valid;

  assign port_room[0] = !second_valid;
  assign port_room[1] = !first_valid;
  assign sel_pick = replay_first | replay_second;

  // --------------------------------------------------------------------------
  // Stage s0 fields
  // --------------------------------------------------------------------------

  reg [IDX_W-1:0] replay_idx[0:1];
  reg [ROB_W-1:0] replay_rob[0:1];
  reg [SSN_W-1:0] replay_ptr[0:1];
  reg [PA_W-1:0] replay_addr[0:1];
  reg [1:0] replay_size[0:1];
  reg [1:0] replay_signed;
  reg [1:0] replay_way_known;
  reg [WAY_W-1:0] replay_way[0:1];

  integer scan;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      replay_idx[slot]       = {IDX_W{1'b0}};
      replay_rob[slot]       = {ROB_W{1'b0}};
      replay_ptr[slot]       = {SSN_W{1'b0}};
      replay_addr[slot]      = {PA_W{1'b0}};
      replay_size[slot]      = 2'b00;
      replay_signed[slot]    = 1'b0;
      replay_way_known[slot] = 1'b0;
      replay_way[slot]       = {WAY_W{1'b0}};
      for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
        if ((slot == 0) ? replay_first[scan] : replay_second[scan]) begin
          replay_idx[slot]       = replay_idx[slot] | scan[IDX_W-1:0];
          replay_rob[slot]       = replay_rob[slot] | entry_rob[scan*ROB_W+:ROB_W];
          replay_ptr[slot]       = replay_ptr[slot] | entry_ptr[scan*SSN_W+:SSN_W];
          replay_addr[slot]      = replay_addr[slot] | entry_addr[scan*PA_W+:PA_W];
          replay_size[slot]      = replay_size[slot] | entry_size[scan*2+:2];
          replay_signed[slot]    = replay_signed[slot] | entry_signed[scan];
          replay_way_known[slot] = replay_way_known[slot] | entry_way_known[scan];
          replay_way[slot]       = replay_way[slot] | entry_way[scan*WAY_W+:WAY_W];
        end
      end
    end
  end

  // Entry fields of both issue ports are read ahead of the pipe assignment,
  // which then only chooses between them.
  wire [ROB_W-1:0] port_rob[0:1];
  wire [SSN_W-1:0] port_ptr[0:1];
  wire [1:0] port_oldest;
  wire [1:0] replay_oldest;

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port
      wire [IDX_W-1:0] issue_idx = core_ld_issue_lq_idx[port*IDX_W+:IDX_W];

      assign port_rob[port] = entry_rob[issue_idx*ROB_W+:ROB_W];
      assign port_ptr[port] = entry_ptr[issue_idx*SSN_W+:SSN_W];
      assign port_oldest[port] = (issue_idx == oldest_unperf_idx);
      assign replay_oldest[port] = (replay_idx[port] == oldest_unperf_idx);
    end
  endgenerate

  wire oldest_open = oldest_unperf_any && !sb_ssn_any;

  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_pipe
      wire replay = pipe_replay[pipe];
      wire new_port = (pipe == 0) ? 1'b0 : pipe1_port;
      wire take_new = !replay && issue_direct[new_port];
      wire [IDX_W-1:0] new_idx = core_ld_issue_lq_idx[new_port*IDX_W+:IDX_W];
      wire [ROB_W-1:0] new_rob = new_port ? port_rob[1] : port_rob[0];
      wire [SSN_W-1:0] new_ptr = new_port ? port_ptr[1] : port_ptr[0];
      wire new_oldest = new_port ? port_oldest[1] : port_oldest[0];

      assign lq_ld_valid_s0[pipe] = replay || take_new;
      assign lq_ld_idx_s0[pipe*IDX_W+:IDX_W] = replay ? replay_idx[pipe] : new_idx;
      assign lq_ld_rob_s0[pipe*ROB_W+:ROB_W] = replay ? replay_rob[pipe] : new_rob;
      assign lq_ld_ptr_s0[pipe*SSN_W+:SSN_W] = replay ? replay_ptr[pipe] : new_ptr;
      assign lq_ld_addr_s0[pipe*PA_W+:PA_W] = replay ? replay_addr[pipe] :
                                                       core_ld_issue_addr[new_port*PA_W+:PA_W];
      assign lq_ld_size_s0[pipe*2+:2] = replay ? replay_size[pipe] : core_ld_issue_size[new_port*2+:2];
      assign lq_ld_signed_s0[pipe] = replay ? replay_signed[pipe] : core_ld_issue_signed[new_port];
      assign lq_ld_way_known_s0[pipe] = replay && replay_way_known[pipe];
      assign lq_ld_way_s0[pipe*WAY_W+:WAY_W] = replay_way[pipe];
      assign lq_ld_oldest_s0[pipe] = oldest_open && (replay ? replay_oldest[pipe] : new_oldest);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Shadow of the pipes
  // --------------------------------------------------------------------------

  // Results are taken only for loads the LQ still holds: a load flushed while
  // in the pipe may have its entry reused before its result arrives.
  reg [IDX_W-1:0] shadow_idx_q[0:1][1:STAGES];
  reg [STAGES:1] shadow_valid_q[0:1];

  // The entry of the last stage is also kept decoded, so that a result
  // reaches its entry without a decode of the pipe's index.
  reg [ENTRIES-1:0] shadow_entry_q[0:1];

  // A removal in the s0 cycle is checked in s1 from a registered copy, which
  // keeps the issue port's pipe choice off the removal lookup.
  reg [ENTRIES-1:0] removed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      removed_q <= {ENTRIES{1'b0}};
    end else begin
      removed_q <= entry_remove;
    end
  end

  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_shadow
      integer stage;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_valid_q[pipe] <= {STAGES{1'b0}};
          shadow_entry_q[pipe] <= {ENTRIES{1'b0}};
          for (stage = 1; stage <= STAGES; stage = stage + 1) begin
            shadow_idx_q[pipe][stage] <= {IDX_W{1'b0}};
          end
        end else begin
          shadow_valid_q[pipe][1] <= lq_ld_valid_s0[pipe];
          shadow_idx_q[pipe][1] <= lq_ld_idx_s0[pipe*IDX_W+:IDX_W];
          shadow_valid_q[pipe][2] <= shadow_valid_q[pipe][1] && !removed_q[shadow_idx_q[pipe][1]] &&
                                     !entry_remove[shadow_idx_q[pipe][1]];
          shadow_idx_q[pipe][2] <= shadow_idx_q[pipe][1];
          for (stage = 3; stage <= STAGES; stage = stage + 1) begin
            shadow_valid_q[pipe][stage] <= shadow_valid_q[pipe][stage-1] &&
                                           !entry_remove[shadow_idx_q[pipe][stage-1]];
            shadow_idx_q[pipe][stage] <= shadow_idx_q[pipe][stage-1];
          end
          shadow_entry_q[pipe] <= {{(ENTRIES - 1) {1'b0}}, 1'b1} << shadow_idx_q[pipe][STAGES-1];
        end
      end

      // A removal in the result cycle itself is left to the entry state,
      // where it takes priority. The pipe's index is decoded and met with the
      // decoded shadow entry bit by bit, which is the index compare without
      // a fan-out of its result to every entry.
      wire result_live = dp_ld_res_valid_s3[pipe] && shadow_valid_q[pipe][STAGES];
      wire [ENTRIES-1:0] result_decoded = {{(ENTRIES - 1) {1'b0}}, 1'b1} <<
          dp_ld_res_idx_s3[pipe*IDX_W+:IDX_W];

      assign result_entry[pipe*ENTRIES+:ENTRIES] = shadow_entry_q[pipe] & result_decoded &
                                                   {ENTRIES{result_live}};
    end
  endgenerate

endmodule
