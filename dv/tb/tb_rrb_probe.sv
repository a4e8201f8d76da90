// ============================================================================
// tb_rrb_probe.sv
// Reorder-buffer events of each unit for directed tests
// ============================================================================

// Counts and last values of unit-to-unit signals, kept per unit
package tb_rrb_probe_pkg;

  localparam int UNITS     = 8;
  localparam int SNOOP_IDS = 64;

  typedef struct {
    longint cycles;
    int     hit_way;           // way of the last load hit
    longint hits;
    longint entries;           // RRB entries made or joined by drains
    longint load_entries;      // the same by loads
    logic   [37:0] entry_line;
    int     entry_way;
    longint snoop_parks;       // snoops parked in a home slot
    longint repl_parks;        // replacements parked in a replacement slot
    longint repl_withdraws;
    longint repl_releases;
    longint victim_drops;      // prefetch fills dropped at victim choice
    longint victims;           // victim choices
    int     victim_way;
    longint ooo_drains;
    longint boundaries;
    longint flush_clamps;
    bit     rrb_empty;
    bit     rrb_full;
    bit     group_full;
    bit     mode_pending;
    longint full_cycles;       // cycles with every entry taken
    longint group_full_cycles;
    longint ooo_while_full;    // out-of-order drains offered while rrb_full
    longint rel_pending_cycles;
    int     rsp_reserved;      // RSP-out credits held for released answers
  } tb_rrb_view_t;

  typedef struct {
    longint      cycle;
    logic [37:0] line;
    bit          ooo;
  } tb_rrb_event_t;

  typedef struct {
    longint      cycle;
    logic [37:0] line;
    int          id;
    bit          unique_snoop;
  } tb_rrb_snoop_t;

  // A drain taken in d0 and its outcome in d2; write_cycle is its d1
  typedef struct {
    longint      d0_cycle;
    longint      write_cycle;
    logic [37:0] line;
    bit          ooo;
    bit          entry;
    bit          ok;
    bit          lost;
  } tb_rrb_drain_t;

  typedef struct {
    longint cycle;
    int     id;
    int     resp;
  } tb_rrb_answer_t;

  typedef struct {
    longint cycle;
    int     way;
    bit     drop;
  } tb_rrb_victim_t;

  tb_rrb_view_t  view[UNITS];
  logic [37:0]   entry_lines[UNITS][$];  // line of every entry made by a drain
  tb_rrb_event_t drains     [UNITS][$];  // drains in d0
  tb_rrb_snoop_t snoops_m1  [UNITS][$];  // snoops in m1
  tb_rrb_event_t parks_m1   [UNITS][$];  // snoops parked in m1
  tb_rrb_event_t releases   [UNITS][$];  // released snoops taken by the pipe
  tb_rrb_snoop_t parked     [UNITS][$];  // snoops parked in m1, with their ids
  tb_rrb_drain_t finished   [UNITS][$];  // drains written or cancelled, in d2 order
  tb_rrb_answer_t answers   [UNITS][$];  // snoop responses on RSP out
  tb_rrb_victim_t victim_log[UNITS][$];  // victim choices in m2
  longint        id_parks   [UNITS][SNOOP_IDS];  // snoops parked, by snoop id

  // Forgets the event logs of one unit before a measured run
  function automatic void clear_logs(int unit);
    entry_lines[unit].delete();
    drains[unit].delete();
    snoops_m1[unit].delete();
    parks_m1[unit].delete();
    releases[unit].delete();
    parked[unit].delete();
    finished[unit].delete();
    answers[unit].delete();
    victim_log[unit].delete();
  endfunction

  // Cycle in which a line was first written after CYCLE, or -1
  function automatic longint write_of(int unit, logic [37:0] line, longint after = 0);
    for (int k = 0; k < finished[unit].size(); k++)
      if (finished[unit][k].ok && finished[unit][k].line == line &&
          finished[unit][k].write_cycle >= after)
        return finished[unit][k].write_cycle;
    return -1;
  endfunction

  // Cycle of the first response on RSP out with snoop ID after CYCLE, or -1
  function automatic longint answer_of(int unit, int id, longint after);
    for (int k = 0; k < answers[unit].size(); k++)
      if (answers[unit][k].id == id && answers[unit][k].cycle > after) return answers[unit][k].cycle;
    return -1;
  endfunction

  // Unit number from the instance path (g_unit[N])
  function automatic int unit_of(string path);
    int open_at;
    int number;
    open_at = -1;
    for (int i = 0; i + 7 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "g_unit[") begin
        open_at = i + 7;
        break;
      end
    end
    if (open_at < 0) return 0;
    number = 0;
    for (int i = open_at; i < path.len() && path[i] != "]"; i++) number = 10 * number + (path[i] - "0");
    return number;
  endfunction

endpackage

module tb_rrb_probe #(
    parameter int LQ_IDX_W = 5,
    parameter int WAY_W    = 3,
    parameter int LINE_W   = 38,
    parameter int IDX_W    = 4,
    parameter int SB_IDX_W = 4,
    parameter int SNP_ID_W = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] dp_ld_res_valid_s3,
    input logic [         2*2-1:0] dp_ld_res_kind_s3,
    input logic [     2*WAY_W-1:0] dp_ld_res_way_s3,
    input logic [           1:0] dp_ld_res_hit_s3,
    input logic                  sb_rrb_valid_d0,
    input logic                  rrb_sb_grant_d0,
    input logic [      LINE_W-1:0] sb_rrb_line_d0,
    input logic [       WAY_W-1:0] sb_rrb_way_d0,
    input logic                  sb_drn_valid_d0,
    input logic                  sb_drn_ooo_d0,
    input logic [      LINE_W-1:0] sb_drn_line_d0,
    input logic [    SB_IDX_W-1:0] sb_drn_idx_d0,
    input logic                  dp_drn_ready_d0,
    input logic                  dp_drn_done_valid_d2,
    input logic [    SB_IDX_W-1:0] dp_drn_done_idx_d2,
    input logic                  dp_drn_done_ok_d2,
    input logic                  dp_drn_done_lost_d2,
    input logic                  dp_snp_unique_m1,
    input logic [    SNP_ID_W-1:0] dp_park_snp_id_m1,
    input logic                  lsu_rsp_valid,
    input logic                  lsu_rsp_opcode,
    input logic [           2:0] lsu_rsp_resp,
    input logic [    SNP_ID_W-1:0] lsu_rsp_id,
    input logic                  rrb_rel_pending,
    input logic                  dp_snp_line_valid_m1,
    input logic [      LINE_W-1:0] dp_snp_line_m1,
    input logic                  sb_boundary_valid,
    input logic                  lq_rrb_valid,
    input logic                  rrb_lq_grant,
    input logic                  dp_park_valid_m1,
    input logic                  rrb_rel_valid,
    input logic [      LINE_W-1:0] rrb_rel_line,
    input logic                  dp_rel_ready,
    input logic                  coh_repl_park_valid,
    input logic                  mshr_repl_withdraw,
    input logic                  rrb_repl_rel_valid,
    input logic                  coh_vic_valid_m2,
    input logic [       WAY_W-1:0] coh_vic_way_m2,
    input logic                  coh_vic_drop_m2,
    input logic                  sq_flush_valid,
    input logic                  rrb_empty,
    input logic                  rrb_full,
    input logic                  rrb_group_full,
    input logic                  regs_mode_pending,
    input logic [           5:0] coh_rsp_reserved
);

  import tb_rrb_probe_pkg::*;

  int unit;

  // Drains between d0 and d2, by SB entry
  tb_rrb_drain_t in_flight[1 << SB_IDX_W];

  initial unit = unit_of($sformatf("%m"));

  always @(posedge clk) begin
    if (rst_n) begin
      view[unit].cycles++;
      for (int pipe = 0; pipe < 2; pipe++) begin
        if (dp_ld_res_valid_s3[pipe] && dp_ld_res_kind_s3[2*pipe+:2] == 2'd0 &&
            dp_ld_res_hit_s3[pipe]) begin
          view[unit].hit_way = int'(dp_ld_res_way_s3[WAY_W*pipe+:WAY_W]);
          view[unit].hits++;
        end
      end
      if (sb_rrb_valid_d0 && rrb_sb_grant_d0) begin
        view[unit].entries++;
        view[unit].entry_line = sb_rrb_line_d0;
        view[unit].entry_way  = int'(sb_rrb_way_d0);
        entry_lines[unit].push_back(sb_rrb_line_d0);
      end
      if (sb_drn_valid_d0 && sb_drn_ooo_d0) view[unit].ooo_drains++;
      if (sb_drn_valid_d0 && sb_drn_ooo_d0 && rrb_full) view[unit].ooo_while_full++;
      if (rrb_rel_pending) view[unit].rel_pending_cycles++;

      // Drain outcome, matched to its d0 by SB entry
      if (dp_drn_done_valid_d2) begin
        tb_rrb_drain_t done;
        done             = in_flight[dp_drn_done_idx_d2];
        done.write_cycle = view[unit].cycles - 1;
        done.ok          = dp_drn_done_ok_d2;
        done.lost        = dp_drn_done_lost_d2;
        finished[unit].push_back(done);
      end
      if (sb_drn_valid_d0 && dp_drn_ready_d0) begin
        in_flight[sb_drn_idx_d0] = '{
            d0_cycle: view[unit].cycles,
            write_cycle: 0,
            line: sb_drn_line_d0,
            ooo: sb_drn_ooo_d0,
            entry: sb_rrb_valid_d0 && rrb_sb_grant_d0,
            ok: 1'b0,
            lost: 1'b0
        };
      end
      if (lsu_rsp_valid && lsu_rsp_opcode == 1'b0)
        answers[unit].push_back('{view[unit].cycles, int'(lsu_rsp_id), int'(lsu_rsp_resp)});
      if (sb_drn_valid_d0) drains[unit].push_back('{view[unit].cycles, sb_drn_line_d0, sb_drn_ooo_d0});
      if (dp_snp_line_valid_m1)
        snoops_m1[unit].push_back('{view[unit].cycles, dp_snp_line_m1, -1, dp_snp_unique_m1});
      if (sb_boundary_valid) view[unit].boundaries++;
      if (lq_rrb_valid && rrb_lq_grant) view[unit].load_entries++;
      if (dp_park_valid_m1) begin
        view[unit].snoop_parks++;
        parks_m1[unit].push_back('{view[unit].cycles, dp_snp_line_m1, 1'b0});
        parked[unit].push_back('{view[unit].cycles, dp_snp_line_m1, int'(dp_park_snp_id_m1),
                                 dp_snp_unique_m1});
        id_parks[unit][dp_park_snp_id_m1]++;
      end
      if (rrb_rel_valid && dp_rel_ready) releases[unit].push_back('{view[unit].cycles, rrb_rel_line, 1'b0});
      if (coh_repl_park_valid) view[unit].repl_parks++;
      if (mshr_repl_withdraw) view[unit].repl_withdraws++;
      if (rrb_repl_rel_valid) view[unit].repl_releases++;
      if (coh_vic_valid_m2) begin
        view[unit].victims++;
        view[unit].victim_way = int'(coh_vic_way_m2);
        victim_log[unit].push_back('{view[unit].cycles, int'(coh_vic_way_m2), coh_vic_drop_m2});
        if (coh_vic_drop_m2) view[unit].victim_drops++;
      end
      if (sq_flush_valid) view[unit].flush_clamps++;
      if (rrb_full) view[unit].full_cycles++;
      if (rrb_group_full) view[unit].group_full_cycles++;
    end
    view[unit].rrb_empty    = rrb_empty;
    view[unit].rrb_full     = rrb_full;
    view[unit].group_full   = rrb_group_full;
    view[unit].mode_pending = regs_mode_pending;
    view[unit].rsp_reserved = int'(coh_rsp_reserved);
  end

endmodule

bind grf_top tb_rrb_probe #(
    .LQ_IDX_W(GRF_LQ_IDX_W),
    .WAY_W   (GRF_WAY_W),
    .LINE_W  (GRF_LINE_ADDR_W),
    .IDX_W   (GRF_RRB_IDX_W),
    .SB_IDX_W(GRF_SB_IDX_W),
    .SNP_ID_W(GRF_SNP_ID_W)
) u_tb_rrb_probe (
    .clk                (clk),
    .rst_n              (rst_n),
    .dp_ld_res_valid_s3 (dp_ld_res_valid_s3),
    .dp_ld_res_kind_s3  (dp_ld_res_kind_s3),
    .dp_ld_res_way_s3   (dp_ld_res_way_s3),
    .dp_ld_res_hit_s3   (dp_ld_res_hit_s3),
    .sb_rrb_valid_d0    (sb_rrb_valid_d0),
    .rrb_sb_grant_d0    (rrb_sb_grant_d0),
    .sb_rrb_line_d0     (sb_rrb_line_d0),
    .sb_rrb_way_d0      (sb_rrb_way_d0),
    .sb_drn_valid_d0    (sb_drn_valid_d0),
    .sb_drn_ooo_d0      (sb_drn_ooo_d0),
    .sb_drn_line_d0     (sb_drn_line_d0),
    .sb_drn_idx_d0      (sb_drn_idx_d0),
    .dp_drn_ready_d0    (dp_drn_ready_d0),
    .dp_drn_done_valid_d2(dp_drn_done_valid_d2),
    .dp_drn_done_idx_d2 (dp_drn_done_idx_d2),
    .dp_drn_done_ok_d2  (dp_drn_done_ok_d2),
    .dp_drn_done_lost_d2(dp_drn_done_lost_d2),
    .dp_snp_unique_m1   (dp_snp_unique_m1),
    .dp_park_snp_id_m1  (dp_park_snp_id_m1),
    .lsu_rsp_valid      (lsu_rsp_valid),
    .lsu_rsp_opcode     (lsu_rsp_opcode),
    .lsu_rsp_resp       (lsu_rsp_resp),
    .lsu_rsp_id         (lsu_rsp_id),
    .rrb_rel_pending    (rrb_rel_pending),
    .dp_snp_line_valid_m1(dp_snp_line_valid_m1),
    .dp_snp_line_m1     (dp_snp_line_m1),
    .sb_boundary_valid  (sb_boundary_valid),
    .lq_rrb_valid       (lq_rrb_valid),
    .rrb_lq_grant       (rrb_lq_grant),
    .dp_park_valid_m1   (dp_park_valid_m1),
    .rrb_rel_valid      (rrb_rel_valid),
    .rrb_rel_line       (rrb_rel_line),
    .dp_rel_ready       (dp_rel_ready),
    .coh_repl_park_valid(coh_repl_park_valid),
    .mshr_repl_withdraw (mshr_repl_withdraw),
    .rrb_repl_rel_valid (rrb_repl_rel_valid),
    .coh_vic_valid_m2   (coh_vic_valid_m2),
    .coh_vic_way_m2     (coh_vic_way_m2),
    .coh_vic_drop_m2    (coh_vic_drop_m2),
    .sq_flush_valid     (sq_flush_valid),
    .rrb_empty          (rrb_empty),
    .rrb_full           (rrb_full),
    .rrb_group_full     (rrb_group_full),
    .regs_mode_pending  (regs_mode_pending),
    .coh_rsp_reserved   (u_coh.rsp_keep)
);
