// ============================================================================
// tb_rand.svh
// Seeded random source for the testbench
// ============================================================================

// Every component draws from its own generator, so that a change in one
// component's draws leaves the others' sequences alone. The generator is
// xorshift64*, which gives the same run in every simulator.
class tb_rand;

  longint unsigned state;

  function new(longint unsigned seed, longint unsigned salt);
    state = (seed * 64'h9E37_79B9_7F4A_7C15) ^ (salt * 64'hBF58_476D_1CE4_E5B9) ^ 64'h94D0_49BB_1331_11EB;
    if (state == 0) state = 64'd1;
    repeat (4) void'(next());
  endfunction

  function longint unsigned next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Integer in [0, n)
  function int below(int n);
    longint unsigned value;
    if (n <= 1) return 0;
    value = next() >> 16;
    return int'(value % longint'(n));
  endfunction

  // Integer in [low, high]
  function int range(int low, int high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  // True with probability num / den
  function bit chance(int num, int den);
    if (num <= 0) return 1'b0;
    if (num >= den) return 1'b1;
    return below(den) < num;
  endfunction

  // Index drawn with the given weights
  function int weighted(int weights[]);
    int total;
    int pick;
    total = 0;
    foreach (weights[i]) total += weights[i];
    if (total <= 0) return 0;
    pick = below(total);
    foreach (weights[i]) begin
      if (pick < weights[i]) return i;
      pick -= weights[i];
    end
    return 0;
  endfunction

endclass
