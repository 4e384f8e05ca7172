// wh_tb_rand_cfg: the randomized settings of a random-stream test that are not the
// instruction stream itself: the memory agent's back-pressure, latency jitter,
// completion order and error lines (stress), the interrupt agent's interval, the
// debug agent's halt requests, and the point of a reset under traffic. One
// randomize() call per test; the switches are set by the test before it.
class wh_tb_rand_cfg;
  bit               stress;
  bit               irq;
  bit               debug;
  bit               reset_test;

  rand int unsigned bp_ar;
  rand int unsigned bp_aw;
  rand int unsigned bp_w;
  rand int unsigned gap_r;
  rand int unsigned gap_b;
  rand int unsigned jitter;
  rand int unsigned interleave;
  rand bit          ooo;
  rand int unsigned n_err_lines;      // 64-byte lines of the error area that answer errors
  rand bit          err_slverr;       // else DECERR
  rand int unsigned irq_interval;
  rand int unsigned n_halts;
  rand int unsigned halt_interval;
  rand int unsigned reset_after;      // retired instructions before the reset

  constraint c_stress {
    if (stress) {
      bp_ar inside {[10 : 60]};
      bp_aw inside {[10 : 60]};
      bp_w inside {[10 : 60]};
      gap_r inside {[5 : 50]};
      gap_b inside {[5 : 50]};
      jitter inside {[1 : 200]};
      interleave inside {[10 : 50]};
      ooo == 1;
      n_err_lines inside {[4 : 16]};
    } else {
      bp_ar == 0;
      bp_aw == 0;
      bp_w == 0;
      gap_r == 0;
      gap_b == 0;
      jitter == 0;
      interleave == 0;
      ooo == 0;
      n_err_lines == 0;
    }
  }
  // Each of the four lines is raised again 1..irq_interval cycles after its handler
  // acknowledged it; a handler takes about 150 cycles (its acknowledge is an uncached
  // store that retires after its write response), so shorter intervals leave the
  // program no cycles between interrupts.
  constraint c_irq {irq_interval inside {[2000 : 8000]};}
  constraint c_debug {
    if (debug) {n_halts inside {[2 : 6]};} else {n_halts == 0;}
    halt_interval inside {[500 : 5000]};
  }
  constraint c_reset {reset_after inside {[50 : 1500]};}

  function void print();
    $display("tb: random settings: back-pressure AR %0d%% AW %0d%% W %0d%% R %0d%% B %0d%%,",
             bp_ar, bp_aw, bp_w, gap_r, gap_b);
    $display("tb:   jitter %0d, out of order %0d, interleave %0d%%, error lines %0d (%s)", jitter,
             ooo, interleave, n_err_lines, err_slverr ? "SLVERR" : "DECERR");
    $display("tb:   interrupts %0d (interval up to %0d), halt requests %0d, reset after %0d", irq,
             irq_interval, n_halts, reset_after);
  endfunction
endclass
