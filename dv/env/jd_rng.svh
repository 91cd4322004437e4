// Seeded random source

class jd_rng;
  local longint unsigned state;
  local bit have_spare;
  local real spare;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    have_spare = 0;
    repeat (4) void'(next64());
  endfunction

  // Step xorshift64*
  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned n);
    longint unsigned r;
    if (n == 0) return 0;
    r = next64() >> 16;
    return int'(r % longint'(n));
  endfunction

  function int range(int lo, int hi);
    return lo + int'(below(int'(hi - lo + 1)));
  endfunction

  function real uniform();
    return real'(next64() >> 11) / 9007199254740992.0;
  endfunction

  function bit chance(real p);
    return uniform() < p;
  endfunction

  // Draw a unit normal by Box-Muller
  function real gauss();
    real u1, u2, r;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    do u1 = uniform(); while (u1 <= 0.0);
    u2 = uniform();
    r = $sqrt(-2.0 * $ln(u1));
    spare = r * $sin(6.283185307179586 * u2);
    have_spare = 1;
    return r * $cos(6.283185307179586 * u2);
  endfunction
endclass
