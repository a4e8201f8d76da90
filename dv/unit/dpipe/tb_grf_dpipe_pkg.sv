// ============================================================================
// tb_grf_dpipe_pkg.sv : cache model and helpers for the data pipe test
// ============================================================================

package tb_grf_dpipe_pkg;

  `include "grf_params.vh"
  `include "grf_defs.vh"

  typedef logic [GRF_LINE_W-1:0] line_data_t;
  typedef logic [GRF_LINE_ADDR_W-1:0] line_addr_t;

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------

  // xorshift64*, the same sequence in every simulator
  class rng_t;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int below(int limit);
      if (limit <= 1) return 0;
      return int'(next() % longint'(limit));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    function logic [63:0] word();
      return next();
    endfunction

    function line_data_t line();
      line_data_t value;
      for (int part = 0; part < GRF_LINE_W / 64; part++) value[part*64+:64] = next();
      return value;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Address helpers
  // --------------------------------------------------------------------------

  function automatic int set_of(line_addr_t line);
    return int'(line[GRF_SET_W-1:0]);
  endfunction

  function automatic logic [GRF_TAG_W-1:0] tag_of(line_addr_t line);
    return line[GRF_LINE_ADDR_W-1:GRF_SET_W];
  endfunction

  // Way-prediction hash: XOR fold of the tag bits into 8 bits
  function automatic logic [GRF_WPRED_W-1:0] fold(logic [GRF_TAG_W-1:0] tag);
    logic [GRF_WPRED_W-1:0] value = '0;
    for (int chunk = 0; chunk < GRF_TAG_W; chunk += GRF_WPRED_W) value ^= tag[chunk+:GRF_WPRED_W];
    return value;
  endfunction

  function automatic logic [7:0] size_bytes_mask(logic [1:0] size);
    case (size)
      GRF_SIZE_B: return 8'h01;
      GRF_SIZE_H: return 8'h03;
      GRF_SIZE_W: return 8'h0F;
      default: return 8'hFF;
    endcase
  endfunction

  function automatic bit crosses_dword(logic [2:0] offset, logic [1:0] size);
    return (int'(offset) + (1 << size)) > 8;
  endfunction

  // Aligned and extended load value of a dword
  function automatic logic [63:0] load_value(logic [63:0] dword, logic [2:0] offset,
                                             logic [1:0] size, bit is_signed);
    logic [63:0] shifted = dword >> (8 * offset);
    case (size)
      GRF_SIZE_B: return is_signed ? 64'(signed'(shifted[7:0])) : 64'(shifted[7:0]);
      GRF_SIZE_H: return is_signed ? 64'(signed'(shifted[15:0])) : 64'(shifted[15:0]);
      GRF_SIZE_W: return is_signed ? 64'(signed'(shifted[31:0])) : 64'(shifted[31:0]);
      default: return shifted;
    endcase
  endfunction

  // Tree PLRU of 8 ways: node n has children 2n+1 and 2n+2, a 0 bit sends the
  // victim to the lower half
  function automatic int plru_victim(logic [GRF_PLRU_W-1:0] bits);
    int node = 0;
    int way = 0;
    for (int level = 0; level < GRF_WAY_W; level++) begin
      way  = way * 2 + int'(bits[node]);
      node = 2 * node + 1 + int'(bits[node]);
    end
    return way;
  endfunction

  function automatic logic [GRF_PLRU_W-1:0] plru_touch(logic [GRF_PLRU_W-1:0] bits, int way);
    int node = 0;
    for (int level = 0; level < GRF_WAY_W; level++) begin
      int branch = (way >> (GRF_WAY_W - 1 - level)) & 1;
      bits[node] = ~branch[0];
      node = 2 * node + 1 + branch;
    end
    return bits;
  endfunction

  // Initial memory contents of a line, from its address
  function automatic line_data_t memory_pattern(line_addr_t line);
    line_data_t value;
    for (int part = 0; part < GRF_LINE_W / 64; part++) begin
      value[part*64+:64] = {line[31:0] ^ 32'hA5C3_0000, 24'(part * 16'h1357), 8'(part)} ^
          (64'(line) << 20);
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Cache model with history
  // --------------------------------------------------------------------------

  // Each snapshot holds a line's state from cycle 'from' until the next one
  typedef struct {
    longint from;
    logic [1:0]   state;
    int           way;
    line_data_t   data;
  } snap_t;

  class cache_model;
    logic [1:0] state[line_addr_t];
    int way_of[line_addr_t];
    line_data_t data[line_addr_t];
    line_addr_t owner[int][int];
    snap_t history[line_addr_t][$];

    function void clear();
      state.delete();
      way_of.delete();
      data.delete();
      owner.delete();
      history.delete();
    endfunction

    function bit present(line_addr_t line);
      return state.exists(line) && state[line] != GRF_MESI_I;
    endfunction

    function bit owned(line_addr_t line);
      return present(line) && (state[line] == GRF_MESI_E || state[line] == GRF_MESI_M);
    endfunction

    function logic [1:0] state_of(line_addr_t line);
      return present(line) ? state[line] : GRF_MESI_I;
    endfunction

    function bit way_taken(int set, int way);
      return owner.exists(set) && owner[set].exists(way) && present(owner[set][way]) &&
          way_of[owner[set][way]] == way;
    endfunction

    function logic [GRF_WAYS-1:0] valid_ways(int set);
      logic [GRF_WAYS-1:0] ways = '0;
      for (int way = 0; way < GRF_WAYS; way++) ways[way] = way_taken(set, way);
      return ways;
    endfunction

    function void snap(line_addr_t line, longint when);
      snap_t entry;
      entry.from  = when;
      entry.state = state_of(line);
      entry.way   = way_of.exists(line) ? way_of[line] : -1;
      entry.data  = data.exists(line) ? data[line] : 'x;
      history[line].push_back(entry);
      while (history[line].size() > 64) void'(history[line].pop_front());
    endfunction

    function void install(line_addr_t line, int way, logic [1:0] grant, line_data_t value,
                          longint when);
      state[line] = grant;
      way_of[line] = way;
      data[line] = value;
      owner[set_of(line)][way] = line;
      snap(line, when);
    endfunction

    function void set_state(line_addr_t line, logic [1:0] next, longint when);
      state[line] = next;
      snap(line, when);
    endfunction

    function void write(line_addr_t line, logic [63:0] byte_mask, line_data_t value, longint when);
      for (int index = 0; index < GRF_LINE_BYTES; index++) begin
        if (byte_mask[index]) data[line][index*8+:8] = value[index*8+:8];
      end
      state[line] = GRF_MESI_M;
      snap(line, when);
    endfunction

    // Snapshots that overlap cycles first..last
    function void window(line_addr_t line, longint first, longint last, ref snap_t found[$]);
      snap_t entry;
      found.delete();
      if (!history.exists(line)) begin
        entry.from  = 0;
        entry.state = GRF_MESI_I;
        entry.way   = -1;
        entry.data  = 'x;
        found.push_back(entry);
        return;
      end
      for (int index = 0; index < history[line].size(); index++) begin
        longint last_cycle = (index + 1 < history[line].size()) ?
            history[line][index+1].from - 1 : 64'h7FFF_FFFF_FFFF_FFFF;
        if (history[line][index].from <= last && last_cycle >= first) begin
          found.push_back(history[line][index]);
        end
      end
      if (history[line][0].from > first) begin
        entry.from  = 0;
        entry.state = GRF_MESI_I;
        entry.way   = -1;
        entry.data  = 'x;
        found.push_front(entry);
      end
    endfunction
  endclass

endpackage
