// ============================================================================
// tb_grf_sb_step.svh : per-cycle model update and checks
// ============================================================================

// Results of the store pipe and fills decided for the next cycle
bit nx_done_valid;
int nx_done_slot;
bit nx_done_ok;
bit nx_done_lost;
bit nx_fill_valid;
int nx_fill_line;
logic [1:0] nx_fill_state;
bit nx_err_valid;
int nx_err_line;
bit nx_lost_valid;
int nx_lost_line;

always @(posedge clk) begin
  if (!rst_n) begin
    drive_idle();
  end else begin
    cycle++;
    step();
  end
end

// --------------------------------------------------------------------------
// Entry helpers used by the checks
// --------------------------------------------------------------------------

function automatic bit older_live(int slot, int other);
  return other != slot && m_live[other] && m_age[other] < m_age[slot];
endfunction

function automatic int commit_candidate(int line, bit [ENTRIES-1:0] drop_vec);
  int best = -1;
  if (regs_mode_active == GRF_MODE_RVWMO) begin
    for (int slot = 0; slot < ENTRIES; slot++)
    if (m_live[slot] && m_line[slot] == line && (best < 0 || m_age[slot] > m_age[best]))
      best = slot;
    if (best >= 0 && (m_fence_after[best] || drop_vec[best])) best = -1;
  end else begin
    if (tail_slot >= 0 && m_live[tail_slot] && m_line[tail_slot] == line && !drop_vec[tail_slot])
      best = tail_slot;
  end
  return best;
endfunction

function automatic bit fence_ahead_live(int slot);
  foreach (fence_pos[index]) begin
    if (fence_pos[index] <= m_age[slot]) begin
      for (int other = 0; other < ENTRIES; other++)
      if (m_live[other] && m_age[other] < fence_pos[index]) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Order rules of the mode for a drain offered in d0
task automatic check_order(int slot, bit ooo, bit chain);
  bit any_older = 0;
  bit older_waiting = 0;
  for (int other = 0; other < ENTRIES; other++) begin
    if (older_live(slot, other)) begin
      any_older = 1;
      if (!m_inflight[other]) older_waiting = 1;
      if (regs_mode_active == GRF_MODE_RVWMO && m_line[other] == m_line[slot])
        fail($sformatf("RVWMO drain of slot %0d passes an older store to its line", slot));
      if (ooo && !(pool[m_line[other]] < pool[m_line[slot]]))
        fail($sformatf("drain of slot %0d passes an older store to a greater line", slot));
    end
  end
  if (regs_mode_active == GRF_MODE_RVWMO) begin
    if (ooo || chain) fail("RVWMO drain marked out of order or chained");
    if (fence_ahead_live(slot)) fail($sformatf("RVWMO drain of slot %0d passes a fence", slot));
  end else if (!ooo) begin
    if (older_waiting)
      fail($sformatf("TSO drain of slot %0d passes an older store not yet drained", slot));
    if (chain != any_older) fail($sformatf("chain flag %0d wrong for slot %0d", chain, slot));
  end else begin
    if (regs_mode_active != GRF_MODE_TSO_RRB || !regs_en_rrb || regs_mode_pending)
      fail("out-of-order drain outside TSO with the RRB");
    if (!older_waiting) fail("out-of-order drain with no older store waiting");
  end
endtask

// --------------------------------------------------------------------------
// One cycle
// --------------------------------------------------------------------------

task automatic step();
  bit fire;
  bit progress;
  bit cmt_store;
  bit cmt_fence;
  int cmt_line;
  int lost_now;
  int fill_now;
  int err_now;
  bit fill_grants;
  bit hint_owned;
  bit [ENTRIES-1:0] drop_vec;
  bit [ENTRIES-1:0] failing;
  int drop_first;
  bit [ENTRIES-1:0] need;
  int head;
  int slot;
  bit exp_any;
  logic [SSN_W-1:0] exp_ssn;
  int oldest_after;
  bit [ENTRIES-1:0] owned_next;
  bit [ENTRIES-1:0] owned_set;
  logic [WAY_W-1:0] way_next[ENTRIES];
  bit [ENTRIES-1:0] wait_next;
  bit [ENTRIES-1:0] stale_next;
  bit [ENTRIES-1:0] probe_next;
  bit [ENTRIES-1:0] live_own;
  bit probe_sent;

  fire = sb_drn_valid_d0 && dp_drn_ready_d0;
  if (trace_on) begin
    if (sq_cmt_valid)
      $display(
          "[%0d] commit fence %0d line %0d ssn %0d ready %0d alloc %b merge %b",
          cycle,
          sq_cmt_fence,
          line_id(
              sq_cmt_dw_addr[GRF_DW_ADDR_W-1:3]
          ),
          sq_cmt_ssn,
          sb_cmt_ready,
          peek_alloc,
          peek_merge
      );
    if (sb_drn_valid_d0 || sb_rrb_valid_d0 || sb_boundary_valid)
      $display(
          "[%0d] drain slot %0d line %0d valid %0d ready %0d ooo %0d chain %0d rrb %0d grant %0d bound %0d",
          cycle,
          sb_drn_idx_d0,
          line_id(
              sb_drn_line_d0
          ),
          sb_drn_valid_d0,
          dp_drn_ready_d0,
          sb_drn_ooo_d0,
          sb_drn_chain_d0,
          sb_rrb_valid_d0,
          rrb_sb_grant_d0,
          sb_boundary_valid
      );
    if (dp_drn_done_valid_d2)
      $display(
          "[%0d] done slot %0d ok %0d lost %0d",
          cycle,
          dp_drn_done_idx_d2,
          dp_drn_done_ok_d2,
          dp_drn_done_lost_d2
      );
    if (sb_prb_valid && dp_prb_ready) $display("[%0d] probe slot %0d", cycle, sb_prb_idx);
    if (dp_prb_res_valid)
      $display(
          "[%0d] probe result slot %0d owned %0d mshr %0d retry %0d",
          cycle,
          dp_prb_res_idx,
          dp_prb_res_owned,
          dp_prb_res_mshr,
          dp_prb_res_retry
      );
    if (dp_fill_valid)
      $display("[%0d] fill line %0d state %0d", cycle, line_id(dp_fill_line), dp_fill_state);
    if (dp_lost_valid) $display("[%0d] lost line %0d", cycle, line_id(dp_lost_line));
    if (mshr_err_valid) $display("[%0d] fill error line %0d", cycle, line_id(mshr_err_line));
  end
  cmt_store = sq_cmt_valid && !sq_cmt_fence;
  cmt_fence = sq_cmt_valid && sq_cmt_fence;
  cmt_line = line_id(sq_cmt_dw_addr[GRF_DW_ADDR_W-1:3]);
  lost_now = dp_lost_valid ? line_id(dp_lost_line) : -1;
  fill_now = dp_fill_valid ? line_id(dp_fill_line) : -1;
  err_now = mshr_err_valid ? line_id(mshr_err_line) : -1;
  fill_grants = dp_fill_state == GRF_MESI_E || dp_fill_state == GRF_MESI_M;
  hint_owned = sq_cmt_hint_valid && sq_cmt_owned;
  probe_sent = sb_prb_valid && dp_prb_ready;
  progress = 0;

  // A store whose fill failed is dropped only with the answer reservation
  drop_first = -1;
  for (int k = 0; k < ENTRIES; k++) begin
    failing[k] = !m_inflight[k] && (m_failed[k] || (m_live[k] && (m_probe_out[k] || m_wait_fill[k]) &&
                                                  err_now >= 0 && m_line[k] == err_now));
    drop_vec[k] = failing[k] && coh_resv_ok;
    if (drop_vec[k] && drop_first < 0) drop_first = k;
  end

  // ---- store sequence and status
  oldest_after = -1;
  for (int k = 0; k < ENTRIES; k++) begin
    if (m_live[k] && !(dp_drn_done_valid_d2 && dp_drn_done_ok_d2 && dp_drn_done_idx_d2 == k) &&
          (oldest_after < 0 || m_age[k] < m_age[oldest_after]))
      oldest_after = k;
  end
  exp_any = oldest_after >= 0 || sq_oldest_any;
  exp_ssn = oldest_after >= 0 ? m_ssn[oldest_after] : sq_oldest_ssn;
  if (sb_ssn_any !== exp_any || (exp_any && sb_ssn_oldest !== exp_ssn))
    fail($sformatf("oldest SSN %0d/%0d, model %0d/%0d", sb_ssn_any, sb_ssn_oldest, exp_any, exp_ssn
         ));
  if (sb_empty !== model_empty()) fail("sb_empty wrong");
  begin
    bit busy = 0;
    for (int k = 0; k < ENTRIES; k++) if (m_live[k] && pool[m_line[k]] == atom_line_q) busy = 1;
    if (sb_line_busy !== busy) fail("sb_line_busy wrong");
  end
  begin
    bit gated = regs_en_clkgate && !sq_cmt_valid && idle_cycles >= GRF_IDLE_GATE_CYCLES;
    if (sb_clk_gated !== gated)
      fail($sformatf("sb_clk_gated %0d, expected %0d", sb_clk_gated, gated));
    if (gated) n_gated++;
    idle_cycles = sq_cmt_valid ? 0 : (idle_cycles < GRF_IDLE_GATE_CYCLES ? idle_cycles + 1 : idle_cycles);
  end

  // ---- commit
  if ($isunknown(sb_cmt_ready)) fail("sb_cmt_ready unknown");
  if (sq_cmt_valid) begin
    if (cmt_fence) begin
      if (sb_cmt_ready !== 1'b1) fail("fence marker refused");
      if (peek_alloc != 0 || peek_merge != 0) fail("fence marker wrote an entry");
    end else begin
      int cand = commit_candidate(cmt_line, failing);
      bit must_merge = cand >= 0 && !m_owned_before[cand];
      bit free_slot = 0;
      for (int k = 0; k < ENTRIES; k++) if (!m_live[k] && !m_probe_out[k]) free_slot = 1;
      if (sb_cmt_ready !== 1'b1 && (must_merge || free_slot))
        fail($sformatf("store refused with room (merge %0d, free %0d)", must_merge, free_slot));
      if (sb_cmt_ready === 1'b1) begin
        if (peek_merge != 0) begin
          if (!$onehot(peek_merge) || cand < 0 || !peek_merge[cand])
            fail($sformatf("illegal coalescing into %b (candidate %0d)", peek_merge, cand));
        end else if (peek_alloc != 0) begin
          if (must_merge) fail($sformatf("store not coalesced into open slot %0d", cand));
          for (int k = 0; k < ENTRIES; k++)
          if (peek_alloc[k] && (m_live[k] || m_probe_out[k])) fail("allocation into a busy slot");
        end else begin
          fail("accepted store written nowhere");
        end
      end
    end
  end else if (peek_alloc != 0 || peek_merge != 0) begin
    fail("entry written without a commit");
  end

  // ---- probes
  head = oldest_slot();
  for (int k = 0; k < ENTRIES; k++)
    need[k] = m_live[k] && !m_owned[k] && !m_probe_out[k] && !m_wait_fill[k] && !m_inflight[k] &&
              !m_failed[k];
  if (sb_prb_valid !== (need != 0))
    fail($sformatf("probe valid %0d, model need %b", sb_prb_valid, need));
  if (sb_prb_valid) begin
    slot = sb_prb_idx;
    if (!need[slot]) fail($sformatf("probe for slot %0d that needs none", slot));
    if (head >= 0 && need[head] && slot != head) fail("probe skips the oldest entry");
    for (int k = 0; k < ENTRIES; k++)
      if (need[k] && m_age[k] < m_age[slot])
        fail($sformatf("probe for slot %0d ahead of older slot %0d", slot, k));
    if (sb_prb_oldest !== (slot == head)) fail("sb_prb_oldest wrong");
    if (m_live[slot] && (sb_prb_ssn !== m_ssn[slot] || sb_prb_line !== pool[m_line[slot]]))
      fail("probe line or SSN wrong");
  end

  // ---- drain offer
  if (sb_drn_valid_d0 || sb_rrb_valid_d0) begin
    slot = sb_drn_idx_d0;
    if (!m_live[slot] || !m_owned[slot] || m_inflight[slot] || m_failed[slot]) begin
      fail($sformatf(
           "drain offer of slot %0d live %0d owned %0d inflight %0d",
           slot,
           m_live[slot],
           m_owned[slot],
           m_inflight[slot]
           ));
    end else begin
      if (sb_drn_line_d0 !== pool[m_line[slot]] || sb_drn_way_d0 !== m_way[slot])
        fail($sformatf("drain line or way wrong for slot %0d", slot));
      if (!c_owned[m_line[slot]] || c_way[m_line[slot]] !== sb_drn_way_d0)
        fail($sformatf("drain of slot %0d to a line not owned in that way", slot));
      for (int b = 0; b < BYTES; b++) begin
        if (sb_drn_mask_d0[b] !== m_mask[slot][b]) fail($sformatf("drain mask byte %0d wrong", b));
        else if (m_mask[slot][b] && sb_drn_data_d0[b*8+:8] !== m_data[slot][b])
          fail($sformatf(
               "drain data byte %0d of slot %0d: %h, model %h",
               b,
               slot,
               sb_drn_data_d0[b*8+:8],
               m_data[slot][b]
               ));
      end
      if (dp_snp_line_valid_m1 && dp_snp_line_m1 == sb_drn_line_d0)
        fail("drain of a line snooped in m1");
      if (dp_snp_line_valid_m2 && dp_snp_line_m2 == sb_drn_line_d0)
        fail("drain of a line snooped in m2");
      if (dp_lost_valid && dp_lost_line == sb_drn_line_d0) fail("drain of a line lost this cycle");
      check_order(slot, sb_drn_ooo_d0 || sb_rrb_valid_d0, sb_drn_chain_d0);
      if (sb_drn_valid_d0 && !sb_drn_ooo_d0 && !coh_resv_ok)
        fail($sformatf("drain of slot %0d in order without the answer reservation", slot));
    end
  end
  if (sb_rrb_valid_d0) begin
    if (!dp_drn_ready_d0) fail("RRB request without the store pipe ready");
    if (rrb_group_full) fail("RRB request while the group is full");
    if (m_live[sb_drn_idx_d0] && sb_rrb_ptr_d0 !== m_ssn[sb_drn_idx_d0] - 1'b1)
      fail("RRB pointer wrong");
    if (sb_rrb_line_d0 !== sb_drn_line_d0 || sb_rrb_way_d0 !== sb_drn_way_d0)
      fail("RRB line or way wrong");
    if (!rrb_sb_grant_d0) begin
      n_refused++;
      if (sb_drn_valid_d0) fail("refused out-of-order drain still offered");
    end
  end
  if (sb_drn_valid_d0 && sb_drn_ooo_d0 && !rrb_sb_grant_d0)
    fail("out-of-order drain without a grant");
  if (sb_boundary_valid) begin
    n_boundary++;
    if (!rrb_group_full) fail("boundary marked with the group open");
  end

  // Youngest open boundary
  if (bound_seen && (sb_bound_valid !== 1'b1 || sb_bound_ssn !== bound_seen_ssn))
    fail("open boundary not reported the cycle after it was marked");
  if (sb_empty && sb_bound_valid) fail("open boundary reported with the SB empty");
  if (sb_rrb_valid_d0 && sb_bound_valid && ssn_before(sb_rrb_ptr_d0, sb_bound_ssn))
    fail("out-of-order drain older than the open boundary");
  bound_seen = sb_boundary_valid;
  bound_seen_ssn = sb_rrb_ptr_d0 + 1'b1;
  if (sb_ev_drain) n_ev_drain++;

  // ---- forwarding in s2
  for (int p = 0; p < 2; p++) begin
    if (f2_valid[p]) begin
      for (int b = 0; b < 8; b++) begin
        int best = -1;
        int index = f2_dword[p] * 8 + b;
        if (f2_mask[p][b]) begin
          for (int k = 0; k < ENTRIES; k++) begin
            if (f2_age[p][k] >= 0 && m_live[k] && !m_failed[k] && m_age[k] == f2_age[p][k] &&
                  m_mask[k][index] &&
                  (best < 0 || m_byte_seq[k][index] > m_byte_seq[best][index]))
              best = k;
          end
        end
        if (sb_fwd_mask_s2[p*8+b] !== (best >= 0))
          fail($sformatf(
               "forward mask pipe %0d byte %0d is %0d, model %0d",
               p,
               b,
               sb_fwd_mask_s2[p*8+b],
               best >= 0
               ));
        else if (best >= 0) begin
          n_fwd_bytes++;
          if (sb_fwd_data_s2[p*64+b*8+:8] !== m_data[best][index])
            fail($sformatf("forward data pipe %0d byte %0d wrong", p, b));
        end
      end
    end
  end

  // ---- address-rule query: every store not yet written lies below the line
  if (sb_rrbq_ok !== q_exp_ok) fail($sformatf("sb_rrbq_ok %0d, model %0d", sb_rrbq_ok, q_exp_ok));
  if (q_dir_out && sb_rrbq_ok !== q_dir_out_ok)
    fail($sformatf("directed query: sb_rrbq_ok %0d, expected %0d", sb_rrbq_ok, q_dir_out_ok));
  if (q_dir_out) n_rrbq_directed++;
  q_dir_out = q_dir_in;
  q_dir_out_ok = q_dir_in_ok;
  q_dir_in = 0;
  q_exp_ok = 0;
  if (lq_rrbq_valid) begin
    bit drained_now = 0;
    q_exp_ok = 1;
    for (int k = 0; k < ENTRIES; k++) begin
      bit written = dp_drn_done_valid_d2 && dp_drn_done_ok_d2 && dp_drn_done_idx_d2 == k;
      if (m_live[k] && !(pool[m_line[k]] < lq_rrbq_line)) begin
        if (written) drained_now = 1;
        else q_exp_ok = 0;
      end
    end
    if (q_exp_ok) n_rrbq_ok++;
    else n_rrbq_refused++;
    if (q_exp_ok && drained_now) n_rrbq_drained++;
  end

  // ---- dropped stores seen one cycle later
  if (sb_err_drop_valid !== drop_expected) fail("sb_err_drop_valid wrong");
  else if (drop_expected && sb_err_drop_line !== pool[drop_line_expected])
    fail("sb_err_drop_line wrong");
  drop_expected = drop_vec != 0;
  drop_line_expected = drop_first >= 0 ? m_line[drop_first] : -1;

  // ------------------------------------------------------------------------
  // Transitions
  // ------------------------------------------------------------------------

  // ---- store pipe d1: state check and write
  nx_done_valid = 0;
  if (d1_valid) begin
    bit owned_now = c_owned[d1_line] && c_way[d1_line] == d1_way && lost_now != d1_line;
    bit ahead_cancelled = dp_drn_done_valid_d2 && !dp_drn_done_ok_d2;
    nx_done_valid = 1;
    nx_done_slot = d1_slot;
    nx_done_ok = 0;
    nx_done_lost = 0;
    if (!owned_now) nx_done_lost = 1;
    else if (d1_chain && ahead_cancelled) n_chain_cancel++;
    else if (!chance(p_cancel)) nx_done_ok = 1;
    if (nx_done_ok) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (older_live(d1_slot, k) && !m_written[k]) begin
          if (regs_mode_active != GRF_MODE_RVWMO && !d1_ooo)
            fail($sformatf("TSO write of slot %0d before older slot %0d", d1_slot, k));
          if (regs_mode_active == GRF_MODE_RVWMO && m_line[k] == m_line[d1_slot])
            fail($sformatf("RVWMO write of slot %0d before an older store to its line", d1_slot));
          if (d1_ooo && !(pool[m_line[k]] < pool[d1_line]))
            fail($sformatf("out-of-order write of slot %0d before a smaller line", d1_slot));
        end
      end
      m_written[d1_slot] = 1;
      n_written++;
      for (int b = 0; b < BYTES; b++) begin
        if (d1_mask[b]) begin
          mem_data[d1_line][b]  = d1_data[b];
          mem_valid[d1_line][b] = 1;
        end
      end
      foreach (stores[seq]) if (stores[seq].entry_age == m_age[d1_slot]) stores[seq].state = 1;
    end else begin
      n_cancel++;
    end
  end

  // ---- hints and probes of every slot
  for (int k = 0; k < ENTRIES; k++) begin
    bit lost_k = lost_now >= 0 && m_line[k] == lost_now;
    bit fill_k = fill_now >= 0 && m_line[k] == fill_now;
    bit res_k = dp_prb_res_valid && dp_prb_res_idx == k;
    bit done_k = dp_drn_done_valid_d2 && dp_drn_done_idx_d2 == k;
    bit fill_own = fill_k && fill_grants;
    bit res_own = res_k && m_probe_out[k] && !m_stale[k] && dp_prb_res_owned;
    bit merge_own = peek_merge[k] && hint_owned;
    bit clear = lost_k || (done_k && !dp_drn_done_ok_d2 && dp_drn_done_lost_d2);
    bit res_wait = res_k && m_probe_out[k] && !dp_prb_res_owned && dp_prb_res_mshr && !dp_prb_res_retry;
    bit sent_k = probe_sent && sb_prb_idx == k;
    owned_next[k] = (m_owned[k] || fill_own || res_own || merge_own) && !clear;
    owned_set[k] = owned_next[k] && !m_owned[k];
    way_next[k] = fill_own ? dp_fill_way : res_own ? dp_prb_res_way :
                    (merge_own && !m_owned[k]) ? sq_cmt_way : m_way[k];
    live_own[k] = (m_live[k] && !drop_vec[k]) || peek_alloc[k];
    probe_next[k] = (m_probe_out[k] && !res_k) || sent_k;
    stale_next[k] = (m_stale[k] || (m_probe_out[k] && lost_k)) && !res_k && !sent_k;
    if (res_k && m_probe_out[k] && m_stale[k] && dp_prb_res_owned) n_stale++;
    wait_next[k] = (m_wait_fill[k] || res_wait) && !fill_k && !owned_next[k] && live_own[k] && !peek_alloc[k];
    if (res_k && !m_probe_out[k]) fail("probe result without a probe out");
  end
  if (probe_sent) begin
    n_probe++;
    progress = 1;
  end
  for (int k = 0; k < ENTRIES; k++) begin
    if (m_live[k]) m_owned_before[k] = m_owned_before[k] || m_owned[k];
    m_owned[k] = owned_next[k];
    m_way[k] = way_next[k];
    m_probe_out[k] = probe_next[k];
    m_stale[k] = stale_next[k];
    m_wait_fill[k] = wait_next[k];
  end

  // ---- drain results from d2
  if (dp_drn_done_valid_d2) begin
    slot = dp_drn_done_idx_d2;
    progress = 1;
    if (!m_inflight[slot]) fail("drain result for a slot not in the pipe");
    m_inflight[slot] = 0;
    if (dp_drn_done_ok_d2) begin
      if (!m_written[slot]) fail("drain reported written but the model saw no write");
      m_live[slot] = 0;
    end
  end

  // ---- dropped stores
  for (int k = 0; k < ENTRIES; k++) begin
    if (drop_vec[k] && m_failed[k]) n_drop_held++;
    m_failed[k] = failing[k] && !drop_vec[k];
    if (drop_vec[k]) begin
      n_drop++;
      if (m_probe_out[k]) n_drop_reserved++;
      m_live[k] = 0;
      foreach (stores[seq]) if (stores[seq].entry_age == m_age[k]) stores[seq].state = 2;
    end
  end

  // ---- new drain into d1
  d1_valid = fire;
  if (fire) begin
    slot = sb_drn_idx_d0;
    progress = 1;
    n_fire++;
    if (sb_drn_ooo_d0) n_ooo++;
    if (sb_drn_chain_d0) n_chain++;
    m_inflight[slot] = 1;
    d1_slot = slot;
    d1_line = m_line[slot];
    d1_way = sb_drn_way_d0;
    d1_chain = sb_drn_chain_d0;
    d1_ooo = sb_drn_ooo_d0;
    for (int b = 0; b < BYTES; b++) begin
      d1_mask[b] = sb_drn_mask_d0[b];
      d1_data[b] = sb_drn_data_d0[b*8+:8];
    end
  end

  // ---- forwarding stages (s1 matches taken before this cycle's commit)
  for (int p = 0; p < 2; p++) begin
    f2_valid[p] = f1_valid[p];
    f2_dword[p] = f1_dword[p];
    f2_mask[p]  = f1_mask[p];
    for (int k = 0; k < ENTRIES; k++)
    f2_age[p][k] = (f1_valid[p] && m_live[k] && !m_failed[k] && m_line[k] == f1_line[p]) ? m_age[k] : -1;
  end

  // ---- commit
  if (sq_cmt_valid && sb_cmt_ready) begin
    op_t op = sq_q[0];
    progress = 1;
    void'(sq_q.pop_front());
    if (cmt_fence) begin
      for (int k = 0; k < ENTRIES; k++) if (m_live[k]) m_fence_after[k] = 1;
      fence_pos.push_back(next_age);
    end else begin
      slot = -1;
      for (int k = 0; k < ENTRIES; k++) if (peek_alloc[k] || peek_merge[k]) slot = k;
      n_commit++;
      last_cmt_ssn = op.ssn;
      if (slot >= 0) begin
        if (peek_alloc[slot]) begin
          bit fill_new = fill_now == cmt_line && fill_grants;
          m_live[slot] = 1;
          m_age[slot] = next_age++;
          m_line[slot] = cmt_line;
          m_ssn[slot] = op.ssn;
          m_owned[slot] = (hint_owned || fill_new) && lost_now != cmt_line;
          m_way[slot] = fill_new ? dp_fill_way : sq_cmt_way;
          m_owned_before[slot] = 0;
          m_fence_after[slot] = 0;
          m_written[slot] = 0;
          m_inflight[slot] = 0;
          for (int b = 0; b < BYTES; b++) m_mask[slot][b] = 0;
          tail_slot = slot;
        end else begin
          n_merge++;
        end
        for (int b = 0; b < 8; b++) begin
          if (op.mask[b]) begin
            m_mask[slot][op.dword*8+b] = 1;
            m_data[slot][op.dword*8+b] = op.data[b*8+:8];
            m_byte_seq[slot][op.dword*8+b] = op.seq;
          end
        end
        stores[op.seq].entry_age = m_age[slot];
      end
    end
  end

  // ---- fence positions no longer holding anything back
  while (fence_pos.size() > 0) begin
    bit holds = 0;
    for (int k = 0; k < ENTRIES; k++) if (m_live[k] && m_age[k] < fence_pos[0]) holds = 1;
    if (holds) break;
    void'(fence_pos.pop_front());
  end

  update_rrb(fire);
  update_cache(lost_now, fill_now, fill_grants);
  update_probes();
  progress |= update_sq();

  if (!progress && (!model_empty() || sq_q.size() > 0 || program_q.size() > 0)) quiet_cycles++;
  else quiet_cycles = 0;
  if (quiet_cycles > WATCHDOG_CYCLES) $fatal(1, "no progress for %0d cycles", WATCHDOG_CYCLES);

  drive_next(fire);
endtask

// --------------------------------------------------------------------------
// RRB model
// --------------------------------------------------------------------------

task automatic update_rrb(bit fire);
  int released = 0;

  // Answers of released requests
  for (int index = 0; index < RRB_SIZE; index++) begin
    if (r_valid[index] && r_released[index]) begin
      if (r_timer[index] > 0) r_timer[index]--;
      if (r_timer[index] == 0) r_valid[index] = 0;
    end
  end

  // Release in the cycle after the pointer is satisfied
  for (int index = 0; index < RRB_SIZE; index++) begin
    if (r_valid[index] && !r_released[index] && (!sb_ssn_any || ssn_before(
            r_ptr[index], sb_ssn_oldest
        ))) begin
      r_released[index] = 1;
      if (r_parked[index]) r_timer[index] = pick(2, 6);
      else r_valid[index] = 0;
    end
  end

  if (sb_boundary_valid) begin
    open_group++;
    open_count = 0;
  end

  if (sb_rrb_valid_d0 && rrb_sb_grant_d0) begin
    int same = -1;
    int free = -1;
    if (!fire) fail("RRB entry granted without the drain");
    n_rrb_made++;
    for (int index = 0; index < RRB_SIZE; index++) begin
      if (r_valid[index] && r_line[index] == sb_rrb_line_d0) same = index;
      if (!r_valid[index] && free < 0) free = index;
    end
    if (same >= 0) begin
      if (ssn_before(r_ptr[same], sb_rrb_ptr_d0)) r_ptr[same] = sb_rrb_ptr_d0;
      if (r_group[same] != open_group) begin
        r_group[same] = open_group;
        open_count++;
      end
    end else begin
      r_valid[free] = 1;
      r_line[free] = sb_rrb_line_d0;
      r_ptr[free] = sb_rrb_ptr_d0;
      r_group[free] = open_group;
      r_parked[free] = chance(p_parked);
      r_released[free] = 0;
      open_count++;
    end
  end

  // A load completing past older stores makes or joins an entry; its
  // pointer lies between the youngest committed store and the SQ tail.
  if (chance(
          p_load_entry
      ) && regs_mode_active == GRF_MODE_TSO_RRB && regs_en_rrb && !regs_mode_pending &&
          !rrb_group_full && !(sb_rrb_valid_d0 && rrb_sb_grant_d0) && !sb_boundary_valid) begin
    int line = pick(0, lines_used - 1);
    int same = -1;
    int free = -1;
    logic [SSN_W-1:0] span = next_ssn - last_cmt_ssn;
    logic [SSN_W-1:0] ptr = last_cmt_ssn + SSN_W'(pick(0, span > 0 ? int'(span) - 1 : 0));
    for (int index = 0; index < RRB_SIZE; index++) begin
      if (r_valid[index] && r_line[index] == pool[line]) same = index;
      if (!r_valid[index] && free < 0) free = index;
    end
    // A load older than the open boundary is held back by the LQ
    if (sb_bound_valid && ssn_before(ptr, sb_bound_ssn)) begin
      n_load_held++;
    end else if (same >= 0 && !r_parked[same] && !r_released[same]) begin
      if (ssn_before(r_ptr[same], ptr)) r_ptr[same] = ptr;
      if (r_group[same] != open_group) begin
        r_group[same] = open_group;
        open_count++;
      end
      n_load_entries++;
    end else if (same < 0 && free >= 0 && (sb_ssn_any && !ssn_before(ptr, sb_ssn_oldest))) begin
      r_valid[free] = 1;
      r_line[free] = pool[line];
      r_ptr[free] = ptr;
      r_group[free] = open_group;
      r_parked[free] = chance(p_parked);
      r_released[free] = 0;
      open_count++;
      n_load_entries++;
    end
  end

  // The open group either counts every entry made in it until a boundary,
  // or only its entries still held
  if (!group_sticky) begin
    open_count = 0;
    for (int index = 0; index < RRB_SIZE; index++)
    if (r_valid[index] && r_group[index] == open_group) open_count++;
  end

  for (int index = 0; index < RRB_SIZE; index++)
    if (r_valid[index] && r_released[index] && r_parked[index]) released++;
  if (released > max_released) max_released = released;
  if (released > GROUP)
    fail($sformatf("%0d released requests outstanding, group is %0d", released, GROUP));
endtask

// --------------------------------------------------------------------------
// Cache, MSHRs and probe results
// --------------------------------------------------------------------------

task automatic update_cache(int lost_now, int fill_now, bit fill_grants);
  if (lost_now >= 0) c_owned[lost_now] = 0;
  if (fill_now >= 0) begin
    c_owned[fill_now] = fill_grants;
    c_way[fill_now]   = dp_fill_way;
  end
endtask

function automatic int mshr_of(int line);
  for (int index = 0; index < MSHRS; index++)
  if (ms_valid[index] && ms_line[index] == line) return index;
  return -1;
endfunction

task automatic update_probes();
  int free;

  // m1 read of the probed line, result in m3
  pr3_valid = pr2_valid;
  pr3_slot  = pr2_slot;
  pr3_kind  = pr2_kind;
  pr3_way   = pr2_way;
  pr2_valid = pr1_valid;
  if (pr1_valid) begin
    pr2_slot = pr1_slot;
    pr2_way  = c_way[pr1_line];
    if (c_owned[pr1_line]) begin
      pr2_kind = 0;
      if (chance(p_stale_force)) force_lost_line = pr1_line;
    end else if (c_blocked[pr1_line]) pr2_kind = 2;
    else if (mshr_of(pr1_line) >= 0) pr2_kind = 1;
    else begin
      free = -1;
      for (int index = 0; index < MSHRS; index++) if (!ms_valid[index] && free < 0) free = index;
      if (free >= 0 && !chance(p_retry)) begin
        ms_valid[free] = 1;
        ms_line[free] = pr1_line;
        ms_timer[free] = pick(fill_min, fill_max);
        pr2_kind = 1;
      end else begin
        pr2_kind = 2;
      end
    end
  end
  pr1_valid = sb_prb_valid && dp_prb_ready;
  if (pr1_valid) begin
    pr1_slot = sb_prb_idx;
    pr1_line = line_id(sb_prb_line);
  end

  for (int index = 0; index < MSHRS; index++)
    if (ms_valid[index] && ms_timer[index] > 0) ms_timer[index]--;
endtask

// --------------------------------------------------------------------------
// SQ and program
// --------------------------------------------------------------------------

function automatic op_t random_op();
  op_t op;
  int  size;
  op.kind = chance(p_fence) ? OP_FENCE : chance(p_other) ? OP_OTHER : OP_STORE;
  op.line = chance(p_same_line) ? last_line : pick(0, lines_used - 1);
  last_line = op.line;
  op.dword = pick(0, 7);
  size = pick(0, 4);
  case (size)
    0: op.mask = 8'h01 << pick(0, 7);
    1: op.mask = 8'h03 << (2 * pick(0, 3));
    2: op.mask = 8'h0F << (4 * pick(0, 1));
    3: op.mask = 8'hFF;
    default: op.mask = 8'(rnd32()) | 8'h01;
  endcase
  op.data  = {rnd32(), rnd32()};
  op.delay = pick(0, 3);
  return op;
endfunction

function automatic bit update_sq();
  bit moved = 0;
  logic [SSN_W-1:0] oldest;

  // AMO and device ops leave after a short delay
  if (sq_q.size() > 0 && sq_q[0].kind == OP_OTHER) begin
    if (sq_q[0].delay > 0) sq_q[0].delay--;
    else begin
      void'(sq_q.pop_front());
      moved = 1;
    end
  end

  if (generate_on && program_q.size() < 4) program_q.push_back(random_op());

  oldest = oldest_incomplete();
  while (program_q.size() > 0 && sq_q.size() < SQ_DEPTH && SSN_W'(next_ssn - oldest) < SSN_LIMIT) begin
    op_t op = program_q.pop_front();
    op.ssn = next_ssn;
    op.seq = next_seq;
    next_ssn++;
    next_seq++;
    if (op.kind == OP_STORE) begin
      stores[op.seq] = '{
          line: op.line,
          dword: op.dword,
          mask: op.mask,
          data: op.data,
          entry_age: -1,
          state: 0
      };
    end
    sq_q.push_back(op);
  end
  return moved;
endfunction

// --------------------------------------------------------------------------
// Next-cycle inputs
// --------------------------------------------------------------------------

function automatic logic [SSN_W-1:0] max_pointer(output bit valid);
  logic [SSN_W-1:0] best = 0;
  valid = 0;
  for (int index = 0; index < RRB_SIZE; index++) begin
    if (r_valid[index] && (!valid || ssn_before(best, r_ptr[index]))) begin
      best  = r_ptr[index];
      valid = 1;
    end
  end
  return best;
endfunction

task automatic drive_next(bit fire);
  bit ptr_valid;
  logic [SSN_W-1:0] ptr;
  bit offer;
  int snoop_line;
  int ready_mshr;

  // Registers and mode change
  if (mode_change && sb_empty && rrb_empty()) begin
    mode_cur = mode_request;
    pending_cur = 0;
    mode_change = 0;
  end else if (mode_change) begin
    pending_cur = 1;
  end
  regs_mode_active <= mode_cur;
  regs_mode_pending <= pending_cur;
  regs_en_rrb <= en_rrb_cur;
  regs_en_clkgate <= en_gate_cur;

  // SQ head
  ptr   = max_pointer(ptr_valid);
  offer = 0;
  if (sq_q.size() > 0 && sq_q[0].kind != OP_OTHER && chance(p_cmt))
    offer = !pending_cur || (ptr_valid && !ssn_before(ptr, sq_q[0].ssn));
  sq_cmt_valid <= offer;
  if (sq_q.size() > 0) begin
    op_t op = sq_q[0];
    bit  hint = chance(p_hint);
    sq_cmt_fence <= op.kind == OP_FENCE;
    sq_cmt_dw_addr <= {pool[op.line], 3'(op.dword)};
    sq_cmt_mask <= op.mask;
    sq_cmt_data <= op.data;
    sq_cmt_ssn <= op.ssn;
    sq_cmt_hint_valid <= hint && (c_owned[op.line] || chance(50));
    sq_cmt_owned <= hint && c_owned[op.line];
    sq_cmt_way <= c_way[op.line];
    sq_oldest_any <= 1;
    sq_oldest_ssn <= op.ssn;
  end else begin
    sq_oldest_any <= 0;
    sq_oldest_ssn <= SSN_W'(pick(0, 255));
  end

  // An SQ head with nothing to offer shows fields that were never written
  if (!offer && x_idle) begin
    sq_cmt_dw_addr <= 'x;
    sq_cmt_mask <= 'x;
    sq_cmt_data <= 'x;
    sq_cmt_ssn <= 'x;
    sq_cmt_way <= 'x;
  end
  atom_line_q <= pool[pick(0, LINES-1)];

  // Store pipe
  dp_drn_ready_d0 <= chance(p_drn_ready);
  dp_drn_done_valid_d2 <= nx_done_valid;
  dp_drn_done_idx_d2 <= IDX_W'(nx_done_slot);
  dp_drn_done_ok_d2 <= nx_done_valid && nx_done_ok;
  dp_drn_done_lost_d2 <= nx_done_valid && nx_done_lost;

  // Snoops move from m1 to m2, where the line is lost
  nx_lost_valid = dp_snp_line_valid_m1;
  nx_lost_line  = line_id(dp_snp_line_m1);
  dp_snp_line_valid_m2 <= dp_snp_line_valid_m1;
  dp_snp_line_m2 <= dp_snp_line_m1;
  snoop_line = pick(0, lines_used - 1);
  if (chance(p_snoop) && !(fire && snoop_line == m_line[sb_drn_idx_d0])) begin
    dp_snp_line_valid_m1 <= 1;
    dp_snp_line_m1 <= pool[snoop_line];
  end else begin
    dp_snp_line_valid_m1 <= 0;
  end
  if (!nx_lost_valid && force_lost_line >= 0) begin
    if (c_owned[force_lost_line]) begin
      nx_lost_valid = 1;
      nx_lost_line  = force_lost_line;
    end
    force_lost_line = -1;
  end
  if (!nx_lost_valid && chance(p_evict)) begin
    int victim = pick(0, lines_used - 1);
    if (c_owned[victim]) begin
      nx_lost_valid = 1;
      nx_lost_line  = victim;
    end
  end

  // Fills and fill errors, one per cycle
  nx_fill_valid = 0;
  nx_err_valid = 0;
  ready_mshr = -1;
  for (int index = 0; index < MSHRS; index++)
    if (ms_valid[index] && ms_timer[index] == 0 && ready_mshr < 0 &&
          !(nx_lost_valid && nx_lost_line == ms_line[index]))
      ready_mshr = index;
  if (ready_mshr >= 0) begin
    ms_valid[ready_mshr] = 0;
    if (c_error[ms_line[ready_mshr]] || chance(p_err)) begin
      nx_err_valid = 1;
      nx_err_line  = ms_line[ready_mshr];
    end else begin
      nx_fill_valid = 1;
      nx_fill_line  = ms_line[ready_mshr];
      nx_fill_state = chance(p_fill_s) ? GRF_MESI_S : chance(50) ? GRF_MESI_E : GRF_MESI_M;
    end
  end else if (chance(p_spont)) begin
    int line = pick(0, lines_used - 1);
    if (!c_owned[line] && !c_blocked[line] && mshr_of(
            line
        ) < 0 && !(nx_lost_valid && nx_lost_line == line)) begin
      nx_fill_valid = 1;
      nx_fill_line  = line;
      nx_fill_state = chance(50) ? GRF_MESI_E : GRF_MESI_M;
    end
  end
  dp_lost_valid <= nx_lost_valid;
  dp_lost_line <= nx_lost_valid ? pool[nx_lost_line] : '0;
  dp_fill_valid <= nx_fill_valid;
  dp_fill_line <= nx_fill_valid ? pool[nx_fill_line] : '0;
  dp_fill_state <= nx_fill_valid ? nx_fill_state : 2'd0;
  dp_fill_way <= WAY_W'(pick(0, 7));
  mshr_err_valid <= nx_err_valid;
  mshr_err_line <= nx_err_valid ? pool[nx_err_line] : '0;

  // Probe port
  dp_prb_ready <= chance(p_prb_ready);
  dp_prb_res_valid <= pr3_valid;
  dp_prb_res_idx <= IDX_W'(pr3_slot);
  dp_prb_res_owned <= pr3_valid && pr3_kind == 0;
  dp_prb_res_mshr <= pr3_valid && pr3_kind == 1;
  dp_prb_res_retry <= pr3_valid && pr3_kind == 2;
  dp_prb_res_way <= pr3_way;

  // RRB
  rrb_group_full <= open_count >= GROUP;
  begin
    bit pending_now = 0;
    for (int index = 0; index < RRB_SIZE; index++)
    if (r_valid[index] && r_released[index] && r_parked[index]) pending_now = 1;
    rel_history = {rel_history[1:0], pending_now};
    rrb_rel_pending <= rel_history[rel_lag];
  end
  rrb_max_ptr <= ptr;
  rrb_max_ptr_valid <= ptr_valid;
  refuse_q <= chance(p_refuse);
  coh_resv_ok <= chance(p_resv);
  for (int index = 0; index < RRB_SIZE; index++) begin
    g_valid[index]  <= r_valid[index];
    g_line[index]   <= r_line[index];
    g_parked[index] <= r_parked[index];
  end

  // Address-rule query: near a stored line, or at either end
  if (q_force) begin
    lq_rrbq_valid <= 1;
    lq_rrbq_line  <= q_force_line;
    q_dir_in = 1;
    q_dir_in_ok = q_force_ok;
    q_force = 0;
  end else begin
    int choice = pick(0, 99);
    logic [LINE_W-1:0] line = pool[pick(0, lines_used-1)];
    for (int k = 0; k < ENTRIES; k++) if (m_live[k] && chance(30)) line = pool[m_line[k]];
    if (choice < 15) line = '1;
    else if (choice < 20) line = '0;
    else if (choice < 55) line = line + 1'b1;
    else if (choice < 70) line = line - 1'b1;
    lq_rrbq_valid <= chance(p_rrbq);
    lq_rrbq_line  <= line;
  end

  // Forwarding lookups
  for (int p = 0; p < 2; p++) begin
    f1_valid[p] = chance(p_fwd);
    f1_line[p]  = pick(0, lines_used - 1);
    for (int k = 0; k < ENTRIES; k++) if (m_live[k] && chance(50)) f1_line[p] = m_line[k];
    f1_dword[p] = pick(0, 7);
    f1_mask[p]  = 8'(rnd32());
    dp_fwd_valid_s1[p] <= f1_valid[p];
    dp_fwd_dw_addr_s1[p*GRF_DW_ADDR_W+:GRF_DW_ADDR_W] <= {pool[f1_line[p]], 3'(f1_dword[p])};
    dp_fwd_mask_s1[p*8+:8] <= f1_mask[p];
  end
endtask
