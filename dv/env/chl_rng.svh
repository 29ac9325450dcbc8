// Seeded generator

class chl_rng;
  longint unsigned state;

  function new(longint unsigned seed = 1);
    reseed(seed);
  endfunction

  function void reseed(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    repeat (4) void'(next64());
  endfunction

  // Step xorshift64*
  function longint unsigned next64();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next32();
    longint unsigned value = next64();
    return value[63:32];
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next32() % unsigned'(high - low + 1));
  endfunction

  function real uniform();
    return (real'(next32()) + 0.5) / 4294967296.0;
  endfunction

  function bit chance(real probability);
    if (probability <= 0.0) return 0;
    return uniform() < probability;
  endfunction

  // Draw a normal deviate by Box-Muller
  function real gaussian();
    real u1 = uniform();
    real u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function logic [255:0] beat();
    logic [255:0] value;
    for (int i = 0; i < 4; i++) value[64*i+:64] = next64();
    return value;
  endfunction
endclass
