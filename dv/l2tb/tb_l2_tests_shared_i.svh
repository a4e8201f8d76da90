// ============================================================================
// tb_l2_tests_shared_i.svh : marked SnpShared answered I by the LSU
// ============================================================================

  // --------------------------------------------------------------------------
  // Marked SnpShared answered I by the LSU
  // --------------------------------------------------------------------------

  static function string snpresp_name(int resp);
    case (resp)
      GRF_SNPRESP_I:    return "I";
      GRF_SNPRESP_S:    return "S";
      GRF_SNPRESP_I_D:  return "I_D";
      GRF_SNPRESP_S_D:  return "S_D";
      GRF_SNPRESP_I_WB: return "I_WB";
      default:          return $sformatf("%0d", resp);
    endcase
  endfunction

  // The marked snoop of LINE that reaches the LSU in cycle SINCE or later
  task wait_marked_at_lsu(tb_l2_line_t line, longint since, string what, output tb_l2_lsu_snoop marked);
    marked = null;
    while (board.cycle - since < 2000) begin
      if (lsu.last_snoop != null && lsu.last_snoop.line == line && lsu.last_snoop.mark &&
          lsu.last_snoop.arrive >= since) begin
        marked = lsu.last_snoop;
        return;
      end
      @(posedge vif.clk);
    end
    fail($sformatf("%s: no marked snoop of line %h reached the LSU", what, line));
  endtask

  task wait_core_request(tb_l2_home_txn txn, string what);
    longint start;
    start = board.cycle;
    while (txn.state != HTXN_DONE && board.cycle - start < 2000) @(posedge vif.clk);
    if (txn.state != HTXN_DONE) fail($sformatf("%s: request of another agent on line %h not done", what, txn.line));
  endtask

  // The LSU must have answered I. A clean L2 line gives GRF_SNPRESP_S, a
  // dirty one GRF_SNPRESP_S_D with its data, and the L2 stays in S.
  task check_kept_answer(tb_l2_home_txn txn, tb_l2_lsu_snoop marked, bit dirty, tb_l2_data_t l2_data,
                         string what);
    int expected;
    expected = dirty ? GRF_SNPRESP_S_D : GRF_SNPRESP_S;
    if (marked == null) return;
    if (!marked.decided || marked.resp != GRF_SNPRESP_I) begin
      fail($sformatf("%s: the LSU answered the marked snoop %s, not I", what, snpresp_name(marked.resp)));
    end
    if (txn.snoop == null || !txn.snoop.responded) begin
      fail($sformatf("%s: the SnpShared of line %h got no answer", what, txn.line));
      return;
    end
    board.hit($sformatf("shared_i_answer_%0d", txn.snoop.resp));
    if (txn.snoop.resp != expected) begin
      fail($sformatf("%s: SnpShared of line %h answered %s at l2_rsp, expected %s (L2 copy %s, LSU answer I)",
                     what, txn.line, snpresp_name(txn.snoop.resp), snpresp_name(expected),
                     tb_l2_board::choose(dirty, "dirty", "clean")));
    end else if (dirty && txn.snoop.data != l2_data) begin
      fail($sformatf("%s: data of the S_D answer for line %h at l2_dat is not the L2's dirty line", what,
                     txn.line));
    end
  endtask

  // Another agent writes LINE, snooping the L2 only when the home believes
  // the cluster holds a copy, and the LSU reads the line back.
  task write_elsewhere_then_read(tb_l2_line_t line, string what);
    tb_l2_home_txn other_write;
    tb_l2_lsu_read read;
    int            txn;
    other_write = home.core_request(line, 1'b1);
    wait_core_request(other_write, what);
    board.hit(other_write.snoop == null ? "shared_i_write_unsnooped" : "shared_i_write_snooped");
    txn = lsu.read(line, 1'b0);
    if (txn == TB_L2_NONE) begin
      fail($sformatf("%s: no read txn free", what));
      return;
    end
    read = lsu.reads[txn];
    wait_read(txn, what);
    if (!read.filled || read.error) return;
    if (read.data != home.read_memory(line)) begin
      fail($sformatf("%s: fill of line %h after another agent's write %s in the L2 and lacks the home's data (%s)",
                     what, line, tb_l2_board::choose(read.home_read, "missed", "hit"),
                     tb_l2_board::choose(other_write.snoop == null, "written with no snoop",
                                         "written after a snoop")));
    end
  endtask

  // A SnpShared parked in store entry IDX and released 40 cycles later
  task shared_i_released(int idx, tb_l2_line_t line, bit dirty, tb_l2_data_t l2_data, string what);
    tb_l2_home_txn  txn;
    tb_l2_lsu_snoop marked;
    longint         start;
    make_entry(idx, line, 1'b1, 1, what);
    start = board.cycle;
    txn   = home.core_request(line, 1'b0, GRF_SNP_SHARED);
    wait_marked_at_lsu(line, start, what, marked);
    if (marked == null) return;
    if (!marked.parked) fail($sformatf("%s: the SnpShared did not park", what));
    wait_cycles(40);
    if (txn.snoop == null || txn.snoop.responded) fail($sformatf("%s: the home got an answer before the release",
                                                                   what));
    lsu.release_entry(idx);
    wait_core_request(txn, what);
    check_kept_answer(txn, marked, dirty, l2_data, what);
    wait_idle(what);
    write_elsewhere_then_read(line, what);
    wait_idle(what);
  endtask

  task test_marked_shared_i();
    tb_l2_line_t    line;
    tb_l2_data_t    dirty_data;
    tb_l2_home_txn  txn;
    tb_l2_lsu_snoop marked;
    longint         start;
    int             seen;
    string          what;
    home.knobs.fixed_latency   = 4;
    home.knobs.grant_s_alone   = 0;
    home.knobs.grant_m         = 0;
    home.knobs.probe_rate      = 0;
    lsu.knobs.manual_release     = 1'b1;
    lsu.knobs.release_unwritten  = 1'b1;
    lsu.knobs.drop_marked_shared = 1'b1;

    // Released, L2 clean at park
    line = line_at(180, 15);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the clean park");
    shared_i_released(1, line, 1'b0, '0, "released, L2 clean");

    // Released, L2 dirty at park: the LSU's line was written back and read again
    line = line_at(181, 15);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the write-back");
    void'(lsu.store(line));
    void'(lsu.evict(line, 0));
    wait_idle("write-back before the dirty park");
    fetch(line, 1'b0, GRF_GRANT_E, 0, "hit on the written-back line");
    dirty_data = board.latest(line);
    if (dirty_data == home.read_memory(line)) fail("the L2's copy is not dirty before the dirty park");
    shared_i_released(2, line, 1'b1, dirty_data, "released, L2 dirty");

    // Served at once: the snoop is marked, waits for a SNP credit while its
    // entry is freed and the clean line dropped, and finds no entry
    what = "served at once after the free";
    for (int k = 0; k < GRF_L2_UP_SNP_CREDITS; k++) begin
      home.share_with_others(line_at(190 + k, 16));
      fetch(line_at(190 + k, 16), 1'b0, GRF_GRANT_S, 1, "read to use SNP credits");
    end
    line = line_at(189, 16);
    fetch(line, 1'b1, GRF_GRANT_E, 1, "read before the snoop served at once");
    make_entry(3, line, 1'b1, 1, what);
    lsu.knobs.hold_snp_credits = 1'b1;
    for (int k = 0; k < GRF_L2_UP_SNP_CREDITS; k++) begin
      void'(home.core_request(line_at(190 + k, 16), 1'b0, GRF_SNP_SHARED));
    end
    wait_cycles(60);
    seen  = lsu.snoops_taken;
    start = board.cycle;
    txn   = home.core_request(line, 1'b0, GRF_SNP_SHARED);
    wait_cycles(20);
    if (lsu.snoops_taken != seen) fail($sformatf("%s: snoop sent to the LSU without a SNP credit", what));
    lsu.release_entry(3);
    while (lsu.entries[3].valid || lsu.entries[3].releasing) @(posedge vif.clk);
    wait_cycles(2);
    if (!lsu.evict(line)) fail($sformatf("%s: the clean line could not be dropped", what));
    lsu.knobs.hold_snp_credits = 1'b0;
    wait_marked_at_lsu(line, start, what, marked);
    if (marked != null && !marked.at_once) fail($sformatf("%s: the marked snoop was not served at once", what));
    wait_core_request(txn, what);
    check_kept_answer(txn, marked, 1'b0, '0, what);
    wait_idle(what);
    write_elsewhere_then_read(line, what);

    lsu.knobs.release_unwritten  = 1'b0;
    lsu.knobs.drop_marked_shared = 1'b0;
    finish("marked_shared_i");
  endtask
