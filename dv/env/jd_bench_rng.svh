// Unit testbench random source

// The top-level environment keeps jd_rng, which is seeded and scaled differently, so that the unit
// benches keep the stimulus of their fixed seeds.
class jd_bench_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678_9ABC_DEF1;
    if (state == 0) state = 1;
  endfunction

  // Step xorshift64*
  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned limit);
    return int'(next64() % longint'(limit));
  endfunction

  // Uniform integer from low to high
  function longint span(longint low, longint high);
    return low + longint'(next64() % longint'(high - low + 1));
  endfunction

  function int range(int low, int high);
    return int'(span(longint'(low), longint'(high)));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function real uniform();
    return real'(next64() >> 11) / 9007199254740992.0;
  endfunction

  function real gauss();
    real u1 = uniform();
    real u2 = uniform();
    if (u1 < 1.0e-300) u1 = 1.0e-300;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function logic [511:0] noise();
    logic [511:0] bits;
    for (int k = 0; k < 8; k++) bits[64*k+:64] = next64();
    return bits;
  endfunction
endclass
