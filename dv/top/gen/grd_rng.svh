// Seeded generator (splitmix64), identical on every simulator
class grd_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed;
  endfunction

  function bit [63:0] next64();
    bit [63:0] z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function bit [31:0] next32();
    bit [63:0] z;
    z = next64();
    return z[63:32];
  endfunction

  // Uniform integer in [lo, hi]
  function int range(int lo, int hi);
    bit [63:0] z;
    z = next64();
    return lo + int'(z % 64'(hi - lo + 1));
  endfunction

  // Uniform real in [0, 1)
  function real uniform();
    bit [63:0] z;
    z = next64();
    return real'(z >> 11) / 9007199254740992.0;
  endfunction

  function real gauss();
    real u1;
    real u2;
    u1 = uniform();
    u2 = uniform();
    if (u1 < 1.0e-300) u1 = 1.0e-300;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction
endclass
