// ============================================================================
// tb_cl_link_check.sv : rules of the LSU-L2 link and the parked-answer bound
// ============================================================================

// Bound into every grf_l2_top, whose ports are those of the Griffin-L2
// specification, section 3. Every rule is taken from the ports alone, except
// the LSU's answer reservation, which the LSU does not show and which is read
// from tb_rrb_probe, and the parks and their writes, which tb_cl_park_probe
// keeps. No counter of either block is read.
module tb_cl_link_check (
    input logic         clk,
    input logic         rst_n,
    input logic         l2_req_valid,
    input logic [  1:0] l2_req_opcode,
    input logic [  3:0] l2_req_txn,
    input logic [ 37:0] l2_req_addr,
    input logic         home_rsp_credit,
    input logic         l2_rsp_valid,
    input logic         l2_rsp_opcode,
    input logic [  2:0] l2_rsp_resp,
    input logic [  5:0] l2_rsp_id,
    input logic         home_snp_valid,
    input logic         home_snp_opcode,
    input logic [  5:0] home_snp_id,
    input logic [ 37:0] home_snp_addr,
    input logic         home_dat_valid,
    input logic         home_dat_error,
    input logic         lsu_req_valid,
    input logic [  1:0] lsu_req_opcode,
    input logic [  3:0] lsu_req_txn,
    input logic [ 37:0] lsu_req_addr,
    input logic         lsu_rsp_valid,
    input logic         lsu_rsp_opcode,
    input logic [  2:0] lsu_rsp_resp,
    input logic [  5:0] lsu_rsp_id,
    input logic         up_rsp_credit,
    input logic         lsu_dat_valid,
    input logic         lsu_dat_kind,
    input logic [  5:0] lsu_dat_id,
    input logic         lsu_dat_beat,
    input logic         up_dat_credit,
    input logic         up_snp_valid,
    input logic         up_snp_opcode,
    input logic [  5:0] up_snp_id,
    input logic [ 37:0] up_snp_addr,
    input logic         up_snp_mark,
    input logic [  3:0] up_snp_entry,
    input logic         up_rspin_valid,
    input logic [  3:0] up_rspin_txn,
    input logic         up_dat_valid,
    input logic [  3:0] up_dat_txn,
    input logic         up_dat_error,
    input logic         lsu_ent_req_valid,
    input logic [  3:0] lsu_ent_req_idx,
    input logic [ 37:0] lsu_ent_req_line,
    input logic         lsu_ent_req_store,
    input logic         l2_ent_rsp_valid,
    input logic [  3:0] l2_ent_rsp_idx,
    input logic         l2_ent_rsp_grant,
    input logic         lsu_ent_free_valid,
    input logic [  3:0] lsu_ent_free_idx
);

  import tb_cl_probe_pkg::*;

  localparam int ENTRIES = GRF_RRB_ENTRIES;

  int unit;

  initial unit = tb_rrb_probe_pkg::unit_of($sformatf("%m"));

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  typedef struct {
    cl_line_t line;
    bit       mark;
    int       entry;
    bit       is_unique;
    int       kind;
    longint   sent_cycle;
    int       credit_cycles;
    bit       late;
    bit       answered;
    int       beats;
    int       home_id;
  } up_snoop_t;

  typedef struct {
    cl_line_t line;
    bit       is_unique;
    longint   req_cycle;
    bit       home_read;
    int       beats;
    longint   second_beat;
    int       credit_cycles;
    bit       late;
    bit       error;
  } lsu_read_t;

  typedef struct {
    cl_line_t line;
    bit       req_seen;
    int       beats;
  } lsu_wb_t;

  // Answer of a marked snoop due at l2_rsp_*
  typedef struct {
    longint due;
    int     home_id;
    int     lsu_resp;
    int     up_id;
  } forward_t;

  int            home_by_line [cl_line_t];
  cl_line_t      home_line    [int];
  up_snoop_t     up_out       [int];
  int            up_by_line   [cl_line_t];
  lsu_read_t     reads        [int];
  longint        fill_first   [cl_line_t];
  longint        fill_ack     [cl_line_t];  // CompAck cycle of that fill, -1 while open
  lsu_wb_t       wbs          [int];
  forward_t      forwards     [$];
  int            wb_answers   [int];  // home id of a marked snoop answered "data in WriteBack"
  int            wb_answer_up [int];

  bit            req_open;
  int            req_idx;
  cl_line_t      req_line;
  bit            req_store;
  bit            entry_live   [ENTRIES];
  cl_line_t      entry_line   [ENTRIES];
  bit            entry_store  [ENTRIES];
  longint        grant_cycle  [longint];  // by {entry, line}
  bit            grant_store  [longint];

  int            parks_seen;
  int            l2_rsp_avail;
  int            lsu_rsp_avail;
  int            lsu_dat_avail;
  logic          home_rsp_ret;
  logic          up_rsp_ret;
  logic          up_dat_ret;

  function automatic longint grant_key(int entry, cl_line_t line);
    return (longint'(entry) << GRF_LINE_ADDR_W) | longint'(line);
  endfunction

  function automatic bit entry_of_line(cl_line_t line, output bit store);
    store = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_live[e] && entry_line[e] == line) begin
        store = entry_store[e];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit resp_matches(int lsu_resp, int l2_resp);
    case (lsu_resp)
      GRF_SNPRESP_I: return l2_resp inside {GRF_SNPRESP_I, GRF_SNPRESP_I_D};
      GRF_SNPRESP_S: return l2_resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D};
      default:       return l2_resp == lsu_resp;
    endcase
  endfunction

  function automatic void reset_state();
    home_by_line.delete();
    home_line.delete();
    up_out.delete();
    up_by_line.delete();
    reads.delete();
    fill_first.delete();
    fill_ack.delete();
    wbs.delete();
    forwards.delete();
    wb_answers.delete();
    wb_answer_up.delete();
    grant_cycle.delete();
    grant_store.delete();
    req_open      = 1'b0;
    parks_seen    = 0;
    entry_live    = '{default: 1'b0};
    l2_rsp_avail  = GRF_L2_RSP_CREDITS;
    lsu_rsp_avail = GRF_RSP_CREDITS;
    lsu_dat_avail = GRF_DAT_CREDITS;
    home_rsp_ret  = 1'b0;
    up_rsp_ret    = 1'b0;
    up_dat_ret    = 1'b0;
    clear_l2(unit);
  endfunction

  // The answer of a marked snoop reached the home: the bound of a parked one
  function automatic void forwarded(int up_id, longint now);
    view[unit].forwards++;
    if (view[unit].marked_open > 0) view[unit].marked_open--;
    foreach (parks[unit][k]) begin
      if (parks[unit][k].id == up_id && parks[unit][k].answer_cycle >= 0 &&
          parks[unit][k].forward_cycle < 0) begin
        int total;
        parks[unit][k].forward_cycle = now;
        view[unit].parked_answers++;
        if (parks[unit][k].write_cycle < 0) return;
        total = int'(now - parks[unit][k].write_cycle);
        if (total > view[unit].park_total_worst) view[unit].park_total_worst = total;
        if (total > GRF_PARK_ANSWER_BOUND) begin
          fail(unit, $sformatf(
               "parked snoop of line %h answered at l2_rsp %0d cycles after its last older store, bound %0d",
               parks[unit][k].line,
               total,
               GRF_PARK_ANSWER_BOUND
               ));
        end
        return;
      end
    end
    view[unit].marked_served++;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_state();
    end else begin
      longint now;
      bit     lsu_held;
      bit     released_rsp;
      now = tb_cl_probe_pkg::cycle;

      // Credits returned in the previous cycle are usable now
      l2_rsp_avail  += int'(home_rsp_ret);
      lsu_rsp_avail += int'(up_rsp_ret);
      lsu_dat_avail += int'(up_dat_ret);
      lsu_held = lsu_rsp_avail > tb_rrb_probe_pkg::view[unit].rsp_reserved && lsu_dat_avail > 0;

      // Bounds at the LSU, counted in cycles with its credits
      foreach (up_out[id]) begin
        if (up_out[id].mark || up_out[id].answered || now <= up_out[id].sent_cycle || !lsu_held) continue;
        up_out[id].credit_cycles++;
        if (up_out[id].credit_cycles > view[unit].lsu_answer_worst)
          view[unit].lsu_answer_worst = up_out[id].credit_cycles;
        if (up_out[id].credit_cycles > GRF_L2_LSU_ANSWER_BOUND && !up_out[id].late) begin
          up_out[id].late = 1'b1;
          fail(unit, $sformatf("snoop id %0d of line %h unanswered by the LSU after %0d cycles with credits",
                               id, up_out[id].line, up_out[id].credit_cycles));
        end
      end
      foreach (reads[txn]) begin
        if (reads[txn].beats < 2 || now <= reads[txn].second_beat || !lsu_held) continue;
        reads[txn].credit_cycles++;
        if (reads[txn].credit_cycles > view[unit].lsu_compack_worst)
          view[unit].lsu_compack_worst = reads[txn].credit_cycles;
        if (reads[txn].credit_cycles > GRF_COMPACK_BOUND && !reads[txn].late) begin
          reads[txn].late = 1'b1;
          fail(unit, $sformatf("no CompAck from the LSU for read txn %0d after %0d cycles with credits",
                               txn, reads[txn].credit_cycles));
        end
      end

      // Only a marked snoop may park in the LSU. Parks of earlier cycles
      // are taken, so that the order of the two checkers within a cycle
      // does not matter.
      while (parks_seen < parks[unit].size() && parks[unit][parks_seen].park_cycle < now) begin
        int id;
        id = parks[unit][parks_seen].id;
        if (!up_out.exists(id) || !up_out[id].mark)
          fail(unit, $sformatf("the LSU parked snoop id %0d of line %h, which the L2 did not mark", id,
                               parks[unit][parks_seen].line));
        parks_seen++;
      end

      // ----------------------------------------------------------------------
      // LSU to L2: answers, CompAcks, data beats and frees
      // ----------------------------------------------------------------------

      if (lsu_rsp_valid) begin
        if (lsu_rsp_avail == 0) fail(unit, "RSP flit from the LSU without a credit");
        if (lsu_rsp_opcode == GRF_RSP_COMPACK) begin
          int txn;
          txn = int'(lsu_rsp_id);
          if (!reads.exists(txn) || reads[txn].beats < 2) begin
            fail(unit, $sformatf("CompAck from the LSU for read txn %0d before both fill beats", txn));
          end else begin
            fill_ack[reads[txn].line] = now;
            reads.delete(txn);
          end
        end else begin
          int id;
          id = int'(lsu_rsp_id);
          if (!up_out.exists(id) || up_out[id].answered) begin
            fail(unit, $sformatf("answer from the LSU for snoop id %0d, which is not out", id));
          end else begin
            up_out[id].answered = 1'b1;
            if (up_out[id].is_unique && lsu_rsp_resp inside {GRF_SNPRESP_S, GRF_SNPRESP_S_D})
              fail(unit, $sformatf("LSU answered SnpUnique id %0d with %0d", id, lsu_rsp_resp));
            if (up_out[id].mark) begin
              if (up_out[id].home_id < 0) begin
                // Already reported at the snoop
              end else if (lsu_rsp_resp == GRF_SNPRESP_I_WB) begin
                wb_answers[up_out[id].home_id]   = up_out[id].home_id;
                wb_answer_up[up_out[id].home_id] = id;
              end else begin
                forwards.push_back('{now + 1, up_out[id].home_id, int'(lsu_rsp_resp), id});
              end
            end
            if (!(lsu_rsp_resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D}) || up_out[id].beats == 2) begin
              up_by_line.delete(up_out[id].line);
              up_out.delete(id);
            end
          end
        end
      end

      if (lsu_dat_valid) begin
        if (lsu_dat_avail == 0) fail(unit, "DAT beat from the LSU without a credit");
        if (lsu_dat_kind == GRF_DAT_WB) begin
          int txn;
          txn = int'(lsu_dat_id);
          if (!wbs.exists(txn)) wbs[txn] = '{line: '0, req_seen: 1'b0, beats: 0};
          wbs[txn].beats++;
        end else begin
          int id;
          id = int'(lsu_dat_id);
          if (!up_out.exists(id)) begin
            fail(unit, $sformatf("snoop data beat from the LSU for id %0d, which is not out", id));
          end else begin
            up_out[id].beats++;
            if (up_out[id].answered && up_out[id].beats == 2) begin
              up_by_line.delete(up_out[id].line);
              up_out.delete(id);
            end
          end
        end
      end

      // The free of an index is applied before a request of it in the same cycle
      if (lsu_ent_free_valid) begin
        int e;
        e = int'(lsu_ent_free_idx);
        view[unit].ent_frees++;
        if (!entry_live[e]) fail(unit, $sformatf("free of entry %0d, which holds no grant", e));
        foreach (parks[unit][k]) begin
          if (parks[unit][k].id == {GRF_L2_USNP_MARKED, 4'(e)} && parks[unit][k].park_cycle < now &&
              parks[unit][k].answer_cycle < 0) begin
            fail(unit, $sformatf("entry %0d freed before the answer of the snoop parked in it", e));
          end
        end
        entry_live[e] = 1'b0;
      end

      // ----------------------------------------------------------------------
      // L2 to home: forwarded answers and the reservation
      // ----------------------------------------------------------------------

      released_rsp = 1'b0;
      while (forwards.size() > 0 && forwards[0].due <= now) begin
        forward_t due;
        due = forwards.pop_front();
        if (due.due < now) begin
          fail(unit, $sformatf("answer of marked snoop id %0d missed its forward", due.up_id));
          continue;
        end
        if (!(l2_rsp_valid && l2_rsp_opcode == GRF_RSP_SNPRESP && int'(l2_rsp_id) == due.home_id)) begin
          fail(unit, $sformatf(
               "answer of marked snoop id %0d (home id %0d) not at l2_rsp in the cycle after the LSU's answer",
               due.up_id,
               due.home_id
               ));
        end else if (!resp_matches(due.lsu_resp, int'(l2_rsp_resp))) begin
          fail(unit, $sformatf("LSU answer %0d to a marked snoop forwarded to the home as %0d", due.lsu_resp,
                               l2_rsp_resp));
        end
        if (l2_rsp_valid && int'(l2_rsp_id) == due.home_id) released_rsp = 1'b1;
        forwarded(due.up_id, now);
      end

      if (l2_rsp_valid) begin
        if (l2_rsp_avail == 0) fail(unit, "RSP-out flit of the L2 without a credit");
        if (l2_rsp_opcode == GRF_RSP_SNPRESP) begin
          int id;
          id = int'(l2_rsp_id);
          if (wb_answers.exists(id)) begin
            if (!(l2_rsp_resp inside {GRF_SNPRESP_I_D, GRF_SNPRESP_S_D})) begin
              fail(unit, $sformatf(
                   "marked snoop answered data-in-WriteBack by the LSU, sent to the home as %0d without data",
                   l2_rsp_resp));
            end
            released_rsp = 1'b1;
            forwarded(wb_answer_up[id], now);
            wb_answers.delete(id);
            wb_answer_up.delete(id);
          end
          if (home_line.exists(id)) begin
            home_by_line.delete(home_line[id]);
            home_line.delete(id);
          end
        end
        if (!released_rsp && l2_rsp_avail - 1 < reserved(unit)) begin
          fail(unit, $sformatf("RSP-out flit left %0d credits with %0d marked snoops unanswered",
                               l2_rsp_avail - 1, view[unit].marked_open));
        end
        l2_rsp_avail--;
      end

      // ----------------------------------------------------------------------
      // L2 to LSU: snoops, fills, WbAcks and entry answers
      // ----------------------------------------------------------------------

      if (up_snp_valid) begin
        int       id;
        cl_line_t line;
        bit       store;
        up_snoop_t snoop;
        id   = int'(up_snp_id);
        line = cl_line_t'(up_snp_addr);
        view[unit].up_snoops++;
        if (up_out.exists(id)) fail(unit, $sformatf("snoop id %0d sent to the LSU before its answer", id));
        if (up_by_line.exists(line))
          fail(unit, $sformatf("second snoop of line %h sent to the LSU before the first was answered", line));
        if (fill_first.exists(line) && fill_ack[line] < 0)
          fail(unit, $sformatf("snoop of line %h sent to the LSU while its fill waits for CompAck", line));
        snoop = '{
            line: line,
            mark: up_snp_mark,
            entry: int'(up_snp_entry),
            is_unique: up_snp_opcode == GRF_SNP_UNIQUE,
            kind: int'(up_snp_id[5:4]),
            sent_cycle: now,
            credit_cycles: 0,
            late: 1'b0,
            answered: 1'b0,
            beats: 0,
            home_id: -1
        };
        if (snoop.kind == GRF_L2_USNP_RECALL) begin
          view[unit].recalls++;
          if (entry_of_line(line, store))
            fail(unit, $sformatf("recall of line %h, which an RRB entry pins", line));
        end else begin
          view[unit].snp_to_lsu++;
        end
        if (up_snp_mark) begin
          longint key;
          key = grant_key(snoop.entry, line);
          view[unit].marked++;
          view[unit].marked_open++;
          if (!grant_cycle.exists(key)) begin
            fail(unit, $sformatf("marked snoop of line %h names entry %0d, never granted for the line",
                                 line, snoop.entry));
          end else begin
            view[unit].mark_gap_last = int'(now - grant_cycle[key]);
            if (grant_cycle[key] >= now)
              fail(unit, $sformatf("marked snoop of line %h at the LSU before the grant of entry %0d",
                                   line, snoop.entry));
            if (!snoop.is_unique && !grant_store[key])
              fail(unit, $sformatf("SnpShared of line %h marked for load entry %0d", line, snoop.entry));
          end
          if (!home_by_line.exists(line)) begin
            fail(unit, $sformatf("marked snoop of line %h with no home snoop of the line at the L2", line));
          end else begin
            snoop.home_id = home_by_line[line];
            home_marks[unit][snoop.home_id]++;
          end
        end
        up_out[id]       = snoop;
        up_by_line[line] = id;
      end

      if (up_dat_valid) begin
        int txn;
        txn = int'(up_dat_txn);
        if (!reads.exists(txn)) begin
          fail(unit, $sformatf("fill beat to the LSU for txn %0d, which has no read", txn));
        end else begin
          reads[txn].beats++;
          if (up_dat_error) view[unit].fill_errors_to_lsu++;
          if (reads[txn].beats == 1) begin
            fill_first[reads[txn].line] = now;
            fill_ack[reads[txn].line]   = -1;
            if (!reads[txn].home_read) begin
              view[unit].l2_hits++;
              hits[unit].push_back('{reads[txn].req_cycle, now, -1, txn, reads[txn].line});
            end
          end else if (reads[txn].beats == 2) begin
            reads[txn].second_beat = now;
            if (!reads[txn].home_read && hits[unit].size() > 0 && hits[unit][$].txn == txn)
              hits[unit][$].last_beat_cycle = now;
          end else begin
            fail(unit, $sformatf("third fill beat for txn %0d", txn));
          end
        end
      end

      if (up_rspin_valid) begin
        int txn;
        txn = int'(up_rspin_txn);
        view[unit].wbacks_to_lsu++;
        if (!wbs.exists(txn) || !wbs[txn].req_seen || wbs[txn].beats < 2)
          fail(unit, $sformatf("WbAck for WriteBack txn %0d before its REQ and both beats", txn));
        wbs.delete(txn);
      end

      if (l2_ent_rsp_valid) begin
        int e;
        e = int'(l2_ent_rsp_idx);
        if (!req_open) begin
          fail(unit, $sformatf("entry answer for entry %0d with no request open", e));
        end else if (e != req_idx) begin
          fail(unit, $sformatf("entry answer for entry %0d, the request named %0d", e, req_idx));
        end else if (l2_ent_rsp_grant) begin
          longint key;
          view[unit].ent_grants++;
          if (fill_first.exists(req_line) && fill_first[req_line] <= now - 1 &&
              (fill_ack[req_line] < 0 || fill_ack[req_line] >= now - 1)) begin
            fail(unit, $sformatf("entry %0d granted for line %h while its fill to the LSU waits for CompAck",
                                 e, req_line));
          end
          key              = grant_key(e, req_line);
          grant_cycle[key] = now;
          grant_store[key] = req_store || (grant_store.exists(key) && grant_store[key] && entry_live[e]);
          entry_live[e]    = 1'b1;
          entry_line[e]    = req_line;
          entry_store[e]   = req_store;
        end else begin
          view[unit].ent_refusals++;
        end
        req_open = 1'b0;
      end

      // ----------------------------------------------------------------------
      // LSU requests
      // ----------------------------------------------------------------------

      if (lsu_ent_req_valid) begin
        int       e;
        cl_line_t line;
        e    = int'(lsu_ent_req_idx);
        line = cl_line_t'(lsu_ent_req_line);
        view[unit].ent_requests++;
        if (!requested_lines[unit].exists(line)) requested_lines[unit][line] = 0;
        requested_lines[unit][line]++;
        if (req_open) fail(unit, "entry request sent before the answer to the previous one");
        if (entry_live[e] && !(entry_line[e] == line && !entry_store[e] && lsu_ent_req_store))
          fail(unit, $sformatf("entry request for entry %0d, whose grant is not yet freed", e));
        req_open  = 1'b1;
        req_idx   = e;
        req_line  = line;
        req_store = lsu_ent_req_store;
      end

      // A line is pinned in the L1 from its entry request until the entry
      // is released, which the LSU shows on no port, so the park probe's
      // view of the entries is taken for the part after the grant.
      if (lsu_req_valid) begin
        cl_line_t line;
        bit       store;
        bit       pinned;
        line   = cl_line_t'(lsu_req_addr);
        pinned = entry_of_line(line, store) && lsu_pinned[unit].exists(line);
        if (req_open && req_line == line) begin
          pinned = 1'b1;
          store  = store || req_store;
        end
        if (lsu_req_opcode == GRF_REQ_WRITEBACK) begin
          int txn;
          txn = int'(lsu_req_txn);
          view[unit].lsu_writebacks++;
          if (pinned) fail(unit, $sformatf("WriteBack of line %h, which has an RRB entry made or asked for", line));
          if (wbs.exists(txn) && wbs[txn].req_seen)
            fail(unit, $sformatf("WriteBack txn %0d reused before its WbAck", txn));
          if (!wbs.exists(txn)) wbs[txn] = '{line: line, req_seen: 1'b1, beats: 0};
          wbs[txn].line     = line;
          wbs[txn].req_seen = 1'b1;
        end else begin
          int txn;
          txn = int'(lsu_req_txn);
          view[unit].lsu_reads++;
          if (pinned && (lsu_req_opcode == GRF_REQ_RD_SHARED || store))
            fail(unit, $sformatf("read of line %h, which has an RRB entry made or asked for", line));
          if (reads.exists(txn)) fail(unit, $sformatf("LSU read txn %0d reused before its CompAck", txn));
          reads[txn] = '{
              line: line,
              is_unique: lsu_req_opcode == GRF_REQ_RD_UNIQUE,
              req_cycle: now,
              home_read: 1'b0,
              beats: 0,
              second_beat: 0,
              credit_cycles: 0,
              late: 1'b0,
              error: 1'b0
          };
        end
      end

      // ----------------------------------------------------------------------
      // Home side
      // ----------------------------------------------------------------------

      if (home_snp_valid) begin
        view[unit].home_snoops++;
        home_by_line[cl_line_t'(home_snp_addr)] = int'(home_snp_id);
        home_line[int'(home_snp_id)]            = cl_line_t'(home_snp_addr);
      end

      if (l2_req_valid) begin
        if (l2_req_opcode == GRF_REQ_WRITEBACK) begin
          view[unit].l2_writebacks++;
        end else begin
          view[unit].home_reads++;
          if (reads.exists(int'(l2_req_txn))) reads[int'(l2_req_txn)].home_read = 1'b1;
        end
      end

      // Credit returns of this cycle count from the next
      home_rsp_ret = home_rsp_credit;
      up_rsp_ret   = up_rsp_credit;
      up_dat_ret   = up_dat_credit;
      lsu_rsp_avail -= int'(lsu_rsp_valid);
      lsu_dat_avail -= int'(lsu_dat_valid);

      view[unit].home_rsp_credits = l2_rsp_avail;
      view[unit].open_requests    = int'(req_open);
      view[unit].open_snoops      = up_out.size();
      view[unit].open_writebacks  = wbs.size();
      view[unit].open_forwards    = forwards.size() + wb_answers.size();
      view[unit].open_fills       = reads.size();
    end
  end

endmodule

bind grf_l2_top tb_cl_link_check u_tb_cl_link_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .l2_req_valid      (l2_req_valid),
    .l2_req_opcode     (l2_req_opcode),
    .l2_req_txn        (l2_req_txn),
    .l2_req_addr       (l2_req_addr),
    .home_rsp_credit   (home_rsp_credit),
    .l2_rsp_valid      (l2_rsp_valid),
    .l2_rsp_opcode     (l2_rsp_opcode),
    .l2_rsp_resp       (l2_rsp_resp),
    .l2_rsp_id         (l2_rsp_id),
    .home_snp_valid    (home_snp_valid),
    .home_snp_opcode   (home_snp_opcode),
    .home_snp_id       (home_snp_id),
    .home_snp_addr     (home_snp_addr),
    .home_dat_valid    (home_dat_valid),
    .home_dat_error    (home_dat_error),
    .lsu_req_valid     (lsu_req_valid),
    .lsu_req_opcode    (lsu_req_opcode),
    .lsu_req_txn       (lsu_req_txn),
    .lsu_req_addr      (lsu_req_addr),
    .lsu_rsp_valid     (lsu_rsp_valid),
    .lsu_rsp_opcode    (lsu_rsp_opcode),
    .lsu_rsp_resp      (lsu_rsp_resp),
    .lsu_rsp_id        (lsu_rsp_id),
    .up_rsp_credit     (up_rsp_credit),
    .lsu_dat_valid     (lsu_dat_valid),
    .lsu_dat_kind      (lsu_dat_kind),
    .lsu_dat_id        (lsu_dat_id),
    .lsu_dat_beat      (lsu_dat_beat),
    .up_dat_credit     (up_dat_credit),
    .up_snp_valid      (up_snp_valid),
    .up_snp_opcode     (up_snp_opcode),
    .up_snp_id         (up_snp_id),
    .up_snp_addr       (up_snp_addr),
    .up_snp_mark       (up_snp_mark),
    .up_snp_entry      (up_snp_entry),
    .up_rspin_valid    (up_rspin_valid),
    .up_rspin_txn      (up_rspin_txn),
    .up_dat_valid      (up_dat_valid),
    .up_dat_txn        (up_dat_txn),
    .up_dat_error      (up_dat_error),
    .lsu_ent_req_valid (lsu_ent_req_valid),
    .lsu_ent_req_idx   (lsu_ent_req_idx),
    .lsu_ent_req_line  (lsu_ent_req_line),
    .lsu_ent_req_store (lsu_ent_req_store),
    .l2_ent_rsp_valid  (l2_ent_rsp_valid),
    .l2_ent_rsp_idx    (l2_ent_rsp_idx),
    .l2_ent_rsp_grant  (l2_ent_rsp_grant),
    .lsu_ent_free_valid(lsu_ent_free_valid),
    .lsu_ent_free_idx  (lsu_ent_free_idx)
);
