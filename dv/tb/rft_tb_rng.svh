// Seeded random source, identical in every simulator

class rft_tb_rng;
  longint unsigned state;
  bit              have_spare;
  real             spare;

  function new(longint unsigned seed);
    state      = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
    have_spare = 0;
    spare      = 0.0;
  endfunction

  // splitmix64
  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned below(int unsigned limit);
    longint unsigned z;
    z = next64();
    return int'((z >> 32) % longint'(limit));
  endfunction

  function bit coin();
    longint unsigned z;
    z = next64();
    return z[63];
  endfunction

  // uniform in [0, 1)
  function real uniform();
    longint unsigned z;
    z = next64() >> 11;
    return real'(z) / 9007199254740992.0;
  endfunction

  // zero-mean, unit-variance normal by Box-Muller
  function real gauss();
    real u1, u2, radius;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    u1 = 1.0 - uniform();
    u2 = uniform();
    radius = $sqrt(-2.0 * $ln(u1));
    spare = radius * $sin(6.283185307179586 * u2);
    have_spare = 1;
    return radius * $cos(6.283185307179586 * u2);
  endfunction

  // a normal value that depends only on the seed and the index, so that a
  // run can be repeated sample for sample whatever came before it
  function real gauss_at(longint unsigned index);
    rft_tb_rng draw = new(state ^ (index * 64'hD6E8_FEB8_6659_FD93));
    return draw.gauss();
  endfunction
endclass
