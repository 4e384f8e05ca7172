// wh_chk_pkg: bench-level state of the bound checkers' reset guards (wh_chk_reset_guard).
// bench_reset_done is set by a bench once its first reset sequence has been released
// (bench_reset_released()). A guard whose own reset input was never low at a clock edge
// starts its checker's properties then: this serves cells whose reset port the RTL ties
// high (the scheduler payload's flop arrays), whose guard cannot see the unit's reset. A
// bench that holds such a cell calls bench_reset_released(); in any other bench the flag
// stays low and changes nothing.
package wh_chk_pkg;

  bit bench_reset_done = 1'b0;

  function automatic void bench_reset_released();
    bench_reset_done = 1'b1;
  endfunction

endpackage
