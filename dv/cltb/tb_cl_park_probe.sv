// ============================================================================
// tb_cl_park_probe.sv : parked snoops and their releasing write in the LSU
// ============================================================================

// Bound into every grf_top. Entries are followed by line from the grant
// signals of the microarchitecture (sections 4.6 and 4.7) with their
// pointers, and a pointer is satisfied as the SB reports it (section 4.8).
// A parked snoop's W is the cycle before the first cycle in which its entry's
// pointer is satisfied, which is the d1 write of the last older store.
module tb_cl_park_probe #(
    parameter int LINE_W   = 38,
    parameter int SSN_W    = 8,
    parameter int SNP_ID_W = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                sb_rrb_valid_d0,
    input logic                rrb_sb_grant_d0,
    input logic [  LINE_W-1:0] sb_rrb_line_d0,
    input logic [   SSN_W-1:0] sb_rrb_ptr_d0,
    input logic                lq_rrb_valid,
    input logic                rrb_lq_grant,
    input logic [  LINE_W-1:0] lq_rrb_line,
    input logic [   SSN_W-1:0] lq_rrb_ptr,
    input logic [   SSN_W-1:0] sb_ssn_oldest,
    input logic                sb_ssn_any,
    input logic                sq_flush_valid,
    input logic [   SSN_W-1:0] sq_flush_ssn,
    input logic                dp_park_valid_m1,
    input logic [SNP_ID_W-1:0] dp_park_snp_id_m1,
    input logic [  LINE_W-1:0] dp_snp_line_m1,
    input logic                lsu_rsp_valid,
    input logic                lsu_rsp_opcode,
    input logic [SNP_ID_W-1:0] lsu_rsp_id
);

  import tb_cl_probe_pkg::*;

  int unit;

  initial unit = tb_rrb_probe_pkg::unit_of($sformatf("%m"));

  // --------------------------------------------------------------------------
  // Entries by line
  // --------------------------------------------------------------------------

  logic   [SSN_W-1:0] entry_ptr      [cl_line_t];
  longint             entry_satisfied[cl_line_t];  // first satisfied cycle, or -1
  int                 entry_parked   [cl_line_t];  // open parks

  function automatic bit ssn_before(logic [SSN_W-1:0] first, logic [SSN_W-1:0] second);
    logic [SSN_W-1:0] difference;
    difference = first - second;
    return difference[SSN_W-1];
  endfunction

  function automatic bit satisfied(logic [SSN_W-1:0] pointer);
    return !sb_ssn_any || ssn_before(pointer, sb_ssn_oldest);
  endfunction

  // A grant joins a live entry of the line, or makes a new one once the
  // old one was released with nothing parked.
  function automatic void grant(cl_line_t line, logic [SSN_W-1:0] pointer);
    if (entry_ptr.exists(line) && (entry_satisfied[line] < 0 || entry_parked[line] > 0)) begin
      if (ssn_before(entry_ptr[line], pointer)) entry_ptr[line] = pointer;
      return;
    end
    entry_ptr[line]       = pointer;
    entry_satisfied[line] = -1;
    entry_parked[line]    = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_ptr.delete();
      entry_satisfied.delete();
      entry_parked.delete();
      clear_lsu(unit);
    end else begin
      longint   now;
      cl_line_t gone [$];
      now = tb_cl_probe_pkg::cycle;
      gone.delete();

      // Answers of parked snoops and the LSU's share of the bound
      if (lsu_rsp_valid && lsu_rsp_opcode == GRF_RSP_SNPRESP) begin
        int k;
        k = open_park(unit, int'(lsu_rsp_id));
        if (k >= 0) begin
          parks[unit][k].answer_cycle = now;
          if (parks[unit][k].write_cycle < 0) begin
            fail(unit, $sformatf(
                 "parked snoop id %0d of line %h answered before the pointer of its entry was satisfied",
                 lsu_rsp_id,
                 parks[unit][k].line
                 ));
          end else begin
            int share;
            share = int'(now - parks[unit][k].write_cycle);
            if (share > view[unit].park_share_worst) view[unit].park_share_worst = share;
            if (share > GRF_L2_LSU_PARK_SHARE) begin
              fail(unit, $sformatf(
                   "parked snoop id %0d of line %h answered at lsu_rsp %0d cycles after its last older store, share %0d",
                   lsu_rsp_id,
                   parks[unit][k].line,
                   share,
                   GRF_L2_LSU_PARK_SHARE
                   ));
            end
          end
          if (entry_parked.exists(parks[unit][k].line)) entry_parked[parks[unit][k].line]--;
        end
      end

      // Flush clamp, then the pointers satisfied in this cycle. An entry
      // satisfied in an earlier cycle with nothing parked has been released.
      foreach (entry_ptr[line]) begin
        if (entry_satisfied[line] >= 0 && entry_satisfied[line] < now && entry_parked[line] == 0) begin
          gone.push_back(line);
          continue;
        end
        if (sq_flush_valid && ssn_before(sq_flush_ssn, entry_ptr[line])) entry_ptr[line] = sq_flush_ssn;
        if (!satisfied(entry_ptr[line])) entry_satisfied[line] = -1;
        else if (entry_satisfied[line] < 0) entry_satisfied[line] = now;
      end
      foreach (gone[i]) begin
        entry_ptr.delete(gone[i]);
        entry_satisfied.delete(gone[i]);
        entry_parked.delete(gone[i]);
      end
      foreach (parks[unit][k]) begin
        if (parks[unit][k].write_cycle >= 0 || parks[unit][k].answer_cycle >= 0) continue;
        if (entry_ptr.exists(parks[unit][k].line) && entry_satisfied[parks[unit][k].line] >= 0)
          parks[unit][k].write_cycle = entry_satisfied[parks[unit][k].line] - 1;
      end

      // Snoops parked in m1
      if (dp_park_valid_m1) begin
        park_t    park;
        cl_line_t line;
        line = cl_line_t'(dp_snp_line_m1);
        park = '{
            id: int'(dp_park_snp_id_m1),
            line: line,
            park_cycle: now,
            write_cycle: -1,
            answer_cycle: -1,
            forward_cycle: -1
        };
        if (!entry_ptr.exists(line)) begin
          fail(unit, $sformatf("snoop id %0d parked on line %h, for which no entry was granted",
                               dp_park_snp_id_m1, line));
        end else begin
          entry_parked[line]++;
          if (entry_satisfied[line] >= 0) park.write_cycle = entry_satisfied[line] - 1;
        end
        parks[unit].push_back(park);
      end

      // Entries made or joined in this cycle
      if (sb_rrb_valid_d0 && rrb_sb_grant_d0) grant(cl_line_t'(sb_rrb_line_d0), sb_rrb_ptr_d0);
      if (lq_rrb_valid && rrb_lq_grant) grant(cl_line_t'(lq_rrb_line), lq_rrb_ptr);

      lsu_pinned[unit].delete();
      foreach (entry_ptr[line]) begin
        if (entry_satisfied[line] < 0 || entry_parked[line] > 0) lsu_pinned[unit][line] = 1'b1;
      end
    end
  end

endmodule

bind grf_top tb_cl_park_probe #(
    .LINE_W  (GRF_LINE_ADDR_W),
    .SSN_W   (GRF_SSN_W),
    .SNP_ID_W(GRF_SNP_ID_W)
) u_tb_cl_park_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .sb_rrb_valid_d0  (sb_rrb_valid_d0),
    .rrb_sb_grant_d0  (rrb_sb_grant_d0),
    .sb_rrb_line_d0   (sb_rrb_line_d0),
    .sb_rrb_ptr_d0    (sb_rrb_ptr_d0),
    .lq_rrb_valid     (lq_rrb_valid),
    .rrb_lq_grant     (rrb_lq_grant),
    .lq_rrb_line      (lq_rrb_line),
    .lq_rrb_ptr       (lq_rrb_ptr),
    .sb_ssn_oldest    (sb_ssn_oldest),
    .sb_ssn_any       (sb_ssn_any),
    .sq_flush_valid   (sq_flush_valid),
    .sq_flush_ssn     (sq_flush_ssn),
    .dp_park_valid_m1 (dp_park_valid_m1),
    .dp_park_snp_id_m1(dp_park_snp_id_m1),
    .dp_snp_line_m1   (dp_snp_line_m1),
    .lsu_rsp_valid    (lsu_rsp_valid),
    .lsu_rsp_opcode   (lsu_rsp_opcode),
    .lsu_rsp_id       (lsu_rsp_id)
);
