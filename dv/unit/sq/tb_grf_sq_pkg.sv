// ============================================================================
// tb_grf_sq_pkg.sv : reference model types and rules for the SQ test
// ============================================================================

package tb_grf_sq_pkg;

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam int N = GRF_SQ_ENTRIES;
  localparam int SSN_WINDOW = GRF_SSN_WINDOW;

  // --------------------------------------------------------------------------
  // Model entry, one per store-type op in program order
  // --------------------------------------------------------------------------

  typedef struct {
    int unsigned uid;
    int          idx;
    logic [2:0]  op;
    logic [7:0]  rob;
    logic [7:0]  ssn;
    logic [3:0]  amo_op;
    logic        aq;
    logic        rl;
    logic        marker;
    logic        pred_o;        // fence with O in its predecessor set
    logic        issued;
    logic [43:0] addr;
    logic [1:0]  size;
    logic [7:0]  mask;
    logic [63:0] data;          // as the core gave it, low bits
    logic        device;
    logic [1:0]  exc;
    logic        has_data;
    logic        committed;
    logic        taken;
    logic        done;
    logic        hint_hit;
    logic [2:0]  hint_way;
    logic        hint_owned;
    logic        lkp_need;
    logic        lkp_inflight;
  } entry_t;

  typedef struct {
    logic        valid;
    logic [7:0]  mask;
    logic [63:0] data;
    logic        partial;
    logic        nodata;
    int          wait_idx;
    logic [7:0]  ssn;
  } fwd_t;

  // --------------------------------------------------------------------------
  // Random numbers, the same on every simulator
  // --------------------------------------------------------------------------

  int unsigned rng_state = 32'h1234_5678;

  function automatic void rng_seed(int unsigned seed);
    rng_state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(), rnd()};
  endfunction

  // --------------------------------------------------------------------------
  // Access rules from the interface specification
  // --------------------------------------------------------------------------

  function automatic int size_bytes(logic [1:0] size);
    return 1 << size;
  endfunction

  function automatic logic [7:0] byte_mask(logic [43:0] addr, logic [1:0] size);
    logic [15:0] wide = ((16'd1 << size_bytes(size)) - 16'd1) << addr[2:0];
    return wide[7:0];
  endfunction

  function automatic bit is_atomic(logic [2:0] op);
    return op == GRF_SOP_AMO || op == GRF_SOP_LR || op == GRF_SOP_SC;
  endfunction

  function automatic logic [1:0] access_exc(logic [2:0] op, logic [43:0] addr, logic [1:0] size,
                                            logic device);
    int offset = int'(addr[2:0]);
    int bytes = size_bytes(size);
    if (offset + bytes > 8) return GRF_EXC_MISALIGN;
    if (is_atomic(op) && (size < GRF_SIZE_W || (offset % bytes) != 0)) return GRF_EXC_MISALIGN;
    if (is_atomic(op) && device) return GRF_EXC_ACCESS;
    return GRF_EXC_NONE;
  endfunction

  // SSN a is at or before b within the window
  function automatic bit ssn_at_or_before(logic [7:0] a, logic [7:0] b);
    logic [7:0] diff = b - a;
    return int'(diff) < SSN_WINDOW;
  endfunction

  function automatic bit plain_store(entry_t e);
    return e.op == GRF_SOP_STORE && e.issued && !e.device && e.exc == GRF_EXC_NONE;
  endfunction

  // Stores that can supply bytes to a cacheable load
  function automatic bit writes_cache(entry_t e);
    return e.issued && e.exc == GRF_EXC_NONE &&
        ((e.op == GRF_SOP_STORE && !e.device) || e.op == GRF_SOP_AMO || e.op == GRF_SOP_SC);
  endfunction

  // --------------------------------------------------------------------------
  // Forwarding outcome: youngest older store per byte
  // --------------------------------------------------------------------------

  function automatic fwd_t forward(entry_t sq[$], logic [40:0] dw_addr, logic [7:0] load_mask,
                                   logic [7:0] ptr);
    fwd_t result;
    int source[8];
    int youngest = -1;
    int oldest_source = -1;
    logic [7:0] covered = '0;
    bit atomic_source = 0;
    bit nodata_source = 0;
    int nodata_pos = -1;

    result = '{default: '0};
    result.valid = 1;
    for (int b = 0; b < 8; b++) source[b] = -1;

    foreach (sq[position]) begin
      entry_t e = sq[position];
      if (!writes_cache(e)) continue;
      if (e.addr[43:3] != dw_addr) continue;
      if (!ssn_at_or_before(e.ssn, ptr)) continue;
      if ((e.mask & load_mask) == 0) continue;
      youngest = position;
      for (int b = 0; b < 8; b++) begin
        if (e.mask[b] && load_mask[b]) source[b] = position;
      end
    end

    for (int b = 0; b < 8; b++) begin
      if (source[b] >= 0) begin
        entry_t e = sq[source[b]];
        logic [63:0] lanes = e.data << (8 * int'(e.addr[2:0]));
        covered[b] = 1'b1;
        result.data[b*8+:8] = lanes[b*8+:8];
        if (e.op != GRF_SOP_STORE) atomic_source = 1;
        if (!e.has_data) begin
          nodata_source = 1;
          if (nodata_pos < 0 || source[b] < nodata_pos) nodata_pos = source[b];
        end
      end
    end

    // The SSN given back is that of the oldest store supplying a byte
    for (int b = 0; b < 8; b++) begin
      if (source[b] >= 0 && (oldest_source < 0 || source[b] < oldest_source))
        oldest_source = source[b];
    end
    if (oldest_source >= 0) result.ssn = sq[oldest_source].ssn;
    result.partial = (covered != 0) && ((covered != load_mask) || atomic_source);
    result.nodata = !result.partial && nodata_source;
    result.mask = (result.partial || result.nodata) ? 8'h00 : covered;
    if (result.partial) result.wait_idx = sq[youngest].idx;
    else if (result.nodata) result.wait_idx = sq[nodata_pos].idx;
    else result.wait_idx = -1;
    return result;
  endfunction

endpackage
