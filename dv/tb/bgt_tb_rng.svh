// Testbench random source

class bgt_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    repeat (4) void'(next());
  endfunction

  // Draw with xorshift64*
  function longint unsigned next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int range(int low, int high);
    longint unsigned span;
    span = longint'(high) - longint'(low) + 1;
    return int'(longint'(low) + longint'(next() % span));
  endfunction

  function real uniform();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  function bit chance(real probability);
    return uniform() < probability;
  endfunction

  // Draw a standard normal value with Box-Muller
  function real gauss();
    real radius;
    real angle;
    radius = $sqrt(-2.0 * $ln(1.0 - uniform()));
    angle  = 6.283185307179586 * uniform();
    return radius * $cos(angle);
  endfunction

endclass
