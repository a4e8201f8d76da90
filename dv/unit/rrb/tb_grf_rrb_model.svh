// ============================================================================
// tb_grf_rrb_model.svh : cycle model of the request reorder buffer
// ============================================================================

typedef struct {
  bit              valid;
  bit              rel;
  bit              store;
  bit              open;
  bit              home;
  bit              uniq;
  bit              repl;
  bit [LINE_W-1:0] line;
  bit [WAY_W-1:0]  way;
  bit [SSN_W-1:0]  ptr;
  bit [SNP_W-1:0]  snp_id;
  bit [MSHR_W-1:0] mshr;
  int              age;
} model_entry_t;

typedef struct {
  bit [1:0]        mode_active;
  bit              mode_pending;
  bit              en_rrb;
  bit              en_clkgate;
  bit              sb_valid;
  bit [LINE_W-1:0] sb_line;
  bit [WAY_W-1:0]  sb_way;
  bit [SSN_W-1:0]  sb_ptr;
  bit              boundary;
  bit              lq_valid;
  bit              lq_held;
  bit [LINE_W-1:0] lq_line;
  bit [WAY_W-1:0]  lq_way;
  bit [SSN_W-1:0]  lq_ptr;
  bit [SSN_W-1:0]  oldest;
  bit              any;
  bit              flush;
  bit [SSN_W-1:0]  flush_ssn;
  bit              m1_valid;
  bit [LINE_W-1:0] m1_line;
  bit              m1_unique;
  bit              m2_valid;
  bit [LINE_W-1:0] m2_line;
  bit              park_valid;
  bit [IDX_W-1:0]  park_idx;
  bit [SNP_W-1:0]  park_id;
  bit              park_unique;
  bit              rel_ready;
  bit              res_valid;
  bit              res_rel;
  bit [SET_W-1:0]  q_set;
  bit              vicq_valid;
  bit              rp_valid;
  bit [IDX_W-1:0]  rp_idx;
  bit [MSHR_W-1:0] rp_mshr;
  bit [SSN_W-1:0]  rp_ptr;
  bit              wd_valid;
  bit [MSHR_W-1:0] wd_idx;
} model_in_t;

typedef struct {
  bit              sb_grant;
  bit              lq_grant;
  bit              snp_park;
  bit [IDX_W-1:0]  snp_idx;
  bit              rel_valid;
  bit [IDX_W-1:0]  rel_idx;
  bit [LINE_W-1:0] rel_line;
  bit [WAY_W-1:0]  rel_way;
  bit [SNP_W-1:0]  rel_snp_id;
  bit              rel_unique;
  bit [3:0]        rel_age;
  bit [WAYS-1:0]   pin_mask;
  bit [SSN_W-1:0]  pin_ptr[WAYS];
  bit [IDX_W-1:0]  pin_idx[WAYS];
  bit [WAYS-1:0]   pin_busy;
  bit              repl_valid;
  bit [MSHR_W-1:0] repl_mshr;
  bit              empty;
  bit              full;
  bit [SSN_W-1:0]  max_ptr;
  bit              max_valid;
  bit              group_full;
  bit              rel_pending;
  bit              ev_park;
  bit              ev_full;
  bit              clk_gated;
} model_out_t;

// One request as the model decides it
typedef struct {
  bit              valid;
  bit [LINE_W-1:0] line;
  bit [WAY_W-1:0]  way;
  bit [SSN_W-1:0]  ptr;
  bit [SSN_W-1:0]  oldest_ptr;  // pointer of the older op of a same-line pair
  bit              store;
  bit              grant;
  int              hit;     // entry index, or -1
  int              slot;    // new entry, or -1
  bit              fwd;
  bit              joined;
  string           why;     // reason of a refusal
} model_req_t;

function automatic bit ssn_before(bit [SSN_W-1:0] earlier, bit [SSN_W-1:0] later);
  bit [SSN_W-1:0] distance = later - earlier;
  return distance != 0 && !distance[SSN_W-1];
endfunction

function automatic bit [SSN_W-1:0] ssn_later(bit [SSN_W-1:0] first, bit [SSN_W-1:0] second);
  return ssn_before(first, second) ? second : first;
endfunction

class rrb_model;

  model_entry_t               entry           [ENTRIES];
  int                         group_count;
  bit                         bound_valid;
  bit           [  SSN_W-1:0] bound_ptr;
  int                         due;
  bit                         repl_out_valid;
  bit           [ MSHR_W-1:0] repl_out_mshr;
  bit                         tree_valid;
  bit           [  SSN_W-1:0] tree_ptr;
  bit                         granted_valid;
  bit           [  SSN_W-1:0] granted_ptr;
  bit                         merged_valid;
  bit           [  SSN_W-1:0] merged_ptr;
  bit                         ev_park;
  bit                         ev_full;
  int                         idle;

  // Decisions of the current cycle, used by step()
  model_req_t                 req_a;
  model_req_t                 req_b;
  bit                         same_line;
  bit                         refuse_full;
  bit                         refused;
  int                         home_pick;
  bit                         rp_accept;
  int                         repl_pick;
  bit           [ENTRIES-1:0] withdrawn;
  bit                         handed;

  int                         covered[string];

  function new();
    reset();
  endfunction

  function void note(string what, bit happened = 1);
    if (happened) covered[what] = covered.exists(what) ? covered[what] + 1 : 1;
  endfunction

  function void reset();
    foreach (entry[index]) begin
      entry[index] = '{default: 0};
    end
    group_count    = 0;
    bound_valid    = 0;
    bound_ptr      = 0;
    due            = 0;
    repl_out_valid = 0;
    repl_out_mshr  = 0;
    tree_valid     = 0;
    tree_ptr       = 0;
    granted_valid  = 0;
    granted_ptr    = 0;
    merged_valid   = 0;
    merged_ptr     = 0;
    ev_park        = 0;
    ev_full        = 0;
    idle           = 0;
  endfunction

  function bit satisfied(bit [SSN_W-1:0] ptr, model_in_t in);
    return !in.any || ssn_before(ptr, in.oldest);
  endfunction

  function int count_valid();
    int total = 0;
    foreach (entry[index]) total += entry[index].valid;
    return total;
  endfunction

  function bit rel_pending();
    foreach (entry[index]) begin
      if (entry[index].valid && entry[index].rel && (entry[index].home || entry[index].repl)) begin
        return 1;
      end
    end
    return due != 0 || repl_out_valid;
  endfunction

  function int find_line(bit [LINE_W-1:0] line);
    foreach (entry[index]) begin
      if (entry[index].valid && entry[index].line == line) return index;
    end
    return -1;
  endfunction

  function int pins_in_set(bit [SET_W-1:0] set);
    int total = 0;
    foreach (entry[index]) begin
      total += entry[index].valid && entry[index].line[SET_W-1:0] == set;
    end
    return total;
  endfunction

  // Free entries from the lowest, skipping one already taken
  function int free_slot(int taken);
    foreach (entry[index]) begin
      if (!entry[index].valid && index != taken) return index;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  function void decide(ref model_req_t req, input model_in_t in, input bit mode_ok,
                       input int taken_slot, input int extra_pins_set, input int extra_joins);
    bit busy;
    bit victim;
    bit bound_ok;
    req.grant = 0;
    req.hit = -1;
    req.slot = -1;
    req.fwd = 0;
    req.joined = 0;
    req.why = "";
    if (!req.valid) return;
    victim = in.vicq_valid && req.line[SET_W-1:0] == in.q_set;
    busy = (!req.store && in.flush) || victim;
    bound_ok = !bound_valid || ssn_before(bound_ptr, req.oldest_ptr);
    req.hit = find_line(req.line);
    req.why = "refused: mode";
    if (!mode_ok) return;
    req.why = "refused: group full";
    if (group_count >= GROUP) return;
    req.why = "refused: older than the boundary";
    if (!bound_ok) return;
    req.why = victim ? "refused: victim query" : "refused: flush";
    if (busy) return;
    if (req.hit >= 0) begin
      model_entry_t hit = entry[req.hit];
      bit parking = (in.park_valid && in.park_idx == req.hit) ||
                    (in.rp_valid && in.rp_idx == req.hit);
      req.why = "refused: entry released or parked";
      if (hit.rel || hit.home || hit.repl || parking) return;
      req.fwd = ssn_before(hit.ptr, req.ptr);
      req.joined = req.fwd && !hit.open;
      req.why = "refused: no room to join";
      if (req.joined && group_count + extra_joins >= GROUP) return;
      req.why = req.joined ? "merge joins the group" : req.fwd ? "merge moves pointer" : "merge keeps pointer";
      req.grant = 1;
    end else begin
      int pins = pins_in_set(req.line[SET_W-1:0]) + extra_pins_set;
      req.slot = free_slot(taken_slot);
      req.joined = 1;
      req.why = "refused: no free entry";
      if (req.slot < 0) return;
      req.why = "refused: pin limit";
      if (pins >= MAX_PINNED) return;
      req.why = "refused: no room to join";
      if (group_count + extra_joins >= GROUP) return;
      req.why   = "new entry";
      req.grant = 1;
    end
  endfunction

  function void requests(model_in_t in, ref model_out_t out);
    bit mode_ok = in.mode_active == 2'd2 && !in.mode_pending && in.en_rrb;
    bit [SSN_W-1:0] sb_ptr = in.sb_ptr;
    bit [SSN_W-1:0] lq_ptr = in.lq_ptr;
    int a_slot;
    int extra_pins;
    // A load is not taken in a flush cycle, alone or with the SB
    same_line   = in.sb_valid && in.lq_valid && !in.flush && in.sb_line == in.lq_line;

    req_a.valid = in.sb_valid;
    req_a.line  = in.sb_line;
    req_a.way   = in.sb_way;
    req_a.ptr   = same_line ? ssn_later(sb_ptr, lq_ptr) : sb_ptr;
    req_a.oldest_ptr = (same_line && ssn_before(lq_ptr, sb_ptr)) ? lq_ptr : sb_ptr;
    req_a.store = 1;
    req_b.valid = in.lq_valid && !same_line;
    req_b.line  = in.lq_line;
    req_b.way   = in.lq_way;
    req_b.ptr   = lq_ptr;
    req_b.oldest_ptr = lq_ptr;
    req_b.store = 0;

    decide(req_a, in, mode_ok, -1, 0, 0);
    a_slot = (req_a.grant && req_a.hit < 0) ? req_a.slot : -1;
    extra_pins = (a_slot >= 0 && req_a.line[SET_W-1:0] == req_b.line[SET_W-1:0]) ? 1 : 0;
    decide(req_b, in, mode_ok, a_slot, extra_pins, req_a.grant && req_a.joined);

    out.sb_grant = req_a.grant;
    out.lq_grant = same_line ? req_a.grant : req_b.grant;

    refuse_full  = 0;
    if (mode_ok && group_count < GROUP) begin
      if (req_a.valid && req_a.hit < 0 && free_slot(-1) < 0) refuse_full = 1;
      if (req_b.valid && req_b.hit < 0 && free_slot(a_slot) < 0) refuse_full = 1;
    end

    // RRB_FULL: any refusal of either port, and a boundary
    refused = (req_a.valid && !req_a.grant) || (in.lq_valid && !in.flush && !out.lq_grant) ||
              (in.lq_held && !in.flush) || in.boundary;
  endfunction

  // --------------------------------------------------------------------------
  // Pin query
  // --------------------------------------------------------------------------

  function void pins(model_in_t in, ref model_out_t out);
    out.pin_mask = 0;
    out.pin_busy = 0;
    for (int way = 0; way < WAYS; way++) begin
      out.pin_ptr[way] = 0;
      out.pin_idx[way] = 0;
    end
    foreach (entry[index]) begin
      if (entry[index].valid && entry[index].line[SET_W-1:0] == in.q_set) begin
        int way = entry[index].way;
        out.pin_mask[way] = 1;
        out.pin_ptr[way] = entry[index].ptr;
        out.pin_idx[way] = index;
        out.pin_busy[way] = entry[index].rel || entry[index].repl ||
                            (in.rp_valid && in.rp_idx == index);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Outputs of the cycle
  // --------------------------------------------------------------------------

  function model_out_t comb(model_in_t in);
    model_out_t out;
    bit [SSN_W-1:0] youngest;
    int best_age;
    out = '{default: 0};
    requests(in, out);
    pins(in, out);

    // Snoop match
    foreach (entry[index]) begin
      if (entry[index].valid && !entry[index].rel && entry[index].line == in.m1_line &&
          (in.m1_unique || entry[index].store)) begin
        out.snp_park = in.m1_valid;
        out.snp_idx  = index;
      end
    end

    // Oldest release first, ties to the lowest entry
    home_pick = -1;
    best_age  = -1;
    foreach (entry[index]) begin
      if (entry[index].valid && entry[index].rel && entry[index].home && entry[index].age > best_age) begin
        home_pick = index;
        best_age  = entry[index].age;
      end
    end
    if (home_pick >= 0) begin
      out.rel_valid  = 1;
      out.rel_idx    = home_pick;
      out.rel_line   = entry[home_pick].line;
      out.rel_way    = entry[home_pick].way;
      out.rel_snp_id = entry[home_pick].snp_id;
      out.rel_unique = entry[home_pick].uniq;
      out.rel_age    = entry[home_pick].age > 15 ? 15 : entry[home_pick].age;
    end
    handed = out.rel_valid && in.rel_ready;

    // Replacement slots
    rp_accept = 0;
    if (in.rp_valid) begin
      model_entry_t target = entry[in.rp_idx];
      rp_accept = target.valid && !target.rel && !target.repl && target.ptr == in.rp_ptr;
    end
    withdrawn = 0;
    foreach (entry[index]) begin
      withdrawn[index] = in.wd_valid && entry[index].valid && entry[index].repl &&
                         entry[index].mshr == in.wd_idx;
    end
    repl_pick = -1;
    if (!(in.rp_valid && !rp_accept)) begin
      foreach (entry[index]) begin
        if (repl_pick < 0 && entry[index].valid && entry[index].rel && entry[index].repl &&
            !withdrawn[index]) begin
          repl_pick = index;
        end
      end
    end
    out.repl_valid = repl_out_valid;
    out.repl_mshr = repl_out_mshr;

    // Status
    out.empty = count_valid() == 0;
    out.full = count_valid() == ENTRIES;
    out.max_valid = !out.empty;
    youngest = (granted_valid && (!merged_valid || ssn_before(merged_ptr, granted_ptr))) ?
        granted_ptr : merged_ptr;
    out.max_ptr = youngest;
    out.group_full = group_count >= GROUP;
    out.rel_pending = rel_pending();
    out.ev_park = ev_park;
    out.ev_full = ev_full;
    out.clk_gated = in.en_clkgate && !cam_write(in) && idle == IDLE_CYCLES;
    return out;
  endfunction

  function bit cam_write(model_in_t in);
    return in.sb_valid || in.lq_valid || in.flush || in.park_valid || in.rp_valid;
  endfunction

  // --------------------------------------------------------------------------
  // Clock edge
  // --------------------------------------------------------------------------

  function void step(model_in_t in);
    model_entry_t next[ENTRIES];
    bit any_open;
    bit reopen;
    int joins;
    bit next_tree_valid;
    bit [SSN_W-1:0] next_tree_ptr;

    // Youngest pointer of the entries before this edge
    next_tree_valid = 0;
    next_tree_ptr   = 0;
    foreach (entry[index]) begin
      if (entry[index].valid) begin
        next_tree_ptr = next_tree_valid ? ssn_later(next_tree_ptr, entry[index].ptr) :
            entry[index].ptr;
        next_tree_valid = 1;
      end
    end

    any_open = 0;
    foreach (entry[index]) any_open |= entry[index].valid && entry[index].open;
    reopen = group_count >= GROUP && !any_open && !rel_pending();

    if (req_a.valid) note({"SB ", req_a.why});
    if (req_b.valid) note({"LQ ", req_b.why});
    note("same-line pair granted", same_line && req_a.grant);
    note("snoop parked", in.park_valid);
    note("released snoop handed out", handed);
    note("hand-out waits for ready", home_pick >= 0 && !in.rel_ready);
    note("replacement parked", in.rp_valid && rp_accept);
    note("replacement sent back", in.rp_valid && !rp_accept);
    note("replacement withdrawn", withdrawn != 0);
    note("stale withdrawal ignored", in.wd_valid && withdrawn == 0);
    note("boundary", in.boundary);
    note("group reopened", reopen);
    note("refused for lack of an entry", refuse_full);
    note("refused with the group full", refused && group_count >= GROUP && !in.boundary);
    note("all entries in use", count_valid() == ENTRIES);
    note("release waits past 7 cycles", home_pick >= 0 && entry[home_pick].age > 7);
    foreach (entry[index]) begin
      note("pointer clamped by a flush", entry[index].valid && in.flush && ssn_before(
           in.flush_ssn, entry[index].ptr));
      note("several released together", entry[index].valid && !entry[index].rel && satisfied(
           entry[index].ptr, in
           ) && index > 0 && entry[index-1].valid && !entry[index-1].rel && satisfied(
           entry[index-1].ptr, in));
    end
    note("payload clock gated", in.en_clkgate && !cam_write(in) && idle == IDLE_CYCLES);

    foreach (entry[index]) begin
      model_entry_t now = entry[index];
      model_entry_t upd = now;
      bit moved = (req_a.grant && req_a.hit == index && req_a.fwd) ||
                  (req_b.grant && req_b.hit == index && req_b.fwd);
      bit home_done = !now.home || (handed && home_pick == index);
      bit repl_done = !now.repl || withdrawn[index] || repl_pick == index;
      bit free = now.valid && now.rel && home_done && repl_done;
      bit releasing = now.valid && !now.rel && satisfied(now.ptr, in) && !moved;

      if (free) begin
        upd.valid = 0;
        upd.rel   = 0;
        upd.open  = 0;
      end else if (releasing) begin
        upd.rel = 1;
      end
      if (releasing) begin
        upd.age = 2;
      end else if (now.rel && now.age < 31) begin
        upd.age = now.age + 1;
      end
      if (in.boundary) upd.open = 0;

      // Pointer clamp on a flush
      if (in.flush && ssn_before(in.flush_ssn, now.ptr)) upd.ptr = in.flush_ssn;

      // Merges
      if (req_a.grant && req_a.hit == index) begin
        if (req_a.fwd) upd.ptr = req_a.ptr;
        upd.store = 1;
        if (req_a.joined) upd.open = 1;
      end
      if (req_b.grant && req_b.hit == index) begin
        if (req_b.fwd) upd.ptr = req_b.ptr;
        if (req_b.joined) upd.open = 1;
      end

      // Parking and hand-out
      if (in.park_valid && in.park_idx == index) begin
        upd.home   = 1;
        upd.snp_id = in.park_id;
        upd.uniq   = in.park_unique;
      end else if (handed && home_pick == index) begin
        upd.home = 0;
      end
      if (in.rp_valid && rp_accept && in.rp_idx == index) begin
        upd.repl = 1;
        upd.mshr = in.rp_mshr;
      end else if (withdrawn[index] || repl_pick == index) begin
        upd.repl = 0;
      end
      next[index] = upd;
    end

    // New entries
    if (req_a.grant && req_a.hit < 0) begin
      next[req_a.slot] = '{
          valid: 1,
          line: req_a.line,
          way: req_a.way,
          ptr: req_a.ptr,
          store: 1,
          open: 1,
          default: 0
      };
    end
    if (req_b.grant && req_b.hit < 0) begin
      next[req_b.slot] = '{
          valid: 1,
          line: req_b.line,
          way: req_b.way,
          ptr: req_b.ptr,
          store: 0,
          open: 1,
          default: 0
      };
    end

    // Groups
    joins = (req_a.grant && req_a.joined) + (req_b.grant && req_b.joined);
    group_count = (in.boundary || reopen ? 0 : group_count) + joins;
    if (in.boundary) begin
      bound_valid = 1;
      bound_ptr   = in.sb_ptr;
    end else if (bound_valid && satisfied(bound_ptr + 1'b1, in)) begin
      bound_valid = 0;
    end

    // Answers still due and the replacement output
    due += handed;
    due -= in.res_valid && in.res_rel;
    if (in.rp_valid && !rp_accept) begin
      repl_out_valid = 1;
      repl_out_mshr  = in.rp_mshr;
    end else if (repl_pick >= 0) begin
      repl_out_valid = 1;
      repl_out_mshr  = entry[repl_pick].mshr;
    end else begin
      repl_out_valid = 0;
    end

    // Youngest pointer: the entries, merged a cycle later with that cycle's grants
    merged_ptr = (granted_valid && (!tree_valid || ssn_before(tree_ptr, granted_ptr))) ?
        granted_ptr : tree_ptr;
    merged_valid = tree_valid || granted_valid;
    tree_valid = next_tree_valid;
    tree_ptr = next_tree_ptr;
    granted_valid = (req_a.grant && (req_a.hit < 0 || req_a.fwd)) ||
                    (req_b.grant && (req_b.hit < 0 || req_b.fwd));
    if (req_a.grant && (req_a.hit < 0 || req_a.fwd) && req_b.grant && (req_b.hit < 0 || req_b.fwd)) begin
      granted_ptr = ssn_later(req_a.ptr, req_b.ptr);
    end else if (req_b.grant && (req_b.hit < 0 || req_b.fwd)) begin
      granted_ptr = req_b.ptr;
    end else if (granted_valid) begin
      granted_ptr = req_a.ptr;
    end

    ev_park = in.park_valid;
    ev_full = refused;
    if (cam_write(in)) idle = 0;
    else if (idle < IDLE_CYCLES) idle++;

    entry = next;
  endfunction

endclass
