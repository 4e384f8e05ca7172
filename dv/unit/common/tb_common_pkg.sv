// Shared helpers of the common-cell unit tests.
// The random functions step a caller-owned 64-bit state (splitmix64), so that
// every process draws the same stimulus on every run from its fixed seed,
// independent of the simulator's own random seeding. tb_fail prints the final
// failure line and ends the test with a non-zero exit code.
package tb_common_pkg;

  // Next 64-bit value of the splitmix64 sequence.
  function automatic longint unsigned rng_next(ref longint unsigned state);
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform value in [lo, hi] (hi >= lo).
  function automatic int unsigned rng_range(ref longint unsigned state, input int unsigned lo,
                                            input int unsigned hi);
    longint unsigned span;
    span = 64'(hi) - 64'(lo) + 64'd1;
    return lo + int'(rng_next(state) % span);
  endfunction

  // True with a probability of pct percent.
  function automatic bit rng_chance(ref longint unsigned state, input int unsigned pct);
    return (rng_next(state) % 100) < 64'(pct);
  endfunction

  function automatic void tb_fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1);
  endfunction

endpackage
