// wh_tb_rng: private random sequence of one bench component (splitmix64). Each agent
// owns one, seeded from the test's fixed seed and its own salt, so that its stimulus
// does not depend on the order in which the simulator runs the other components.
class wh_tb_rng;
  protected longint unsigned state;

  function new(longint unsigned seed, longint unsigned salt);
    state = seed ^ (salt * 64'h9E37_79B9_7F4A_7C15);
    void'(next());
  endfunction

  function longint unsigned next();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform in [lo, hi] (hi >= lo).
  function longint unsigned range(longint unsigned lo, longint unsigned hi);
    return lo + next() % (hi - lo + 64'd1);
  endfunction

  // True with a probability of pct percent (0 never, 100 always).
  function bit chance(int unsigned pct);
    return (next() % 100) < 64'(pct);
  endfunction
endclass
