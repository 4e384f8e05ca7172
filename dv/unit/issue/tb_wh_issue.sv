// Unit test of the scheduler (wh_issue) in both shipped configurations: vision-host with
// a 3-stage multiplier and a 4-stage FMA pipe, bringup-min with a 4-stage multiplier and a
// 3-stage FMA pipe, side by side on one clock.
// Each harness (tb_issue_harness) compares every cycle of the DUT with a cycle-exact
// model of the scheduler chapter's rules, checks a scoreboard of data availability and
// exactly-once execution, runs directed phases (ungrouped and grouped dependent chains,
// load to use, the deadlock breaker, divider back-pressure) and random phases (pairs,
// pending pairs, kills, flushes, load replays, speculation on and off, dispatch
// back-pressure, reset under traffic), then FP traffic on P4 to P7 (directed FMA, FP pair,
// integer/FP and FP load chains, the FP deadlock breaker, FP divides, P6's result slots;
// random FP mixes with kills, flushes and replays), with the bound checkers on. Fixed seeds.
module tb_wh_issue;


  bind wh_age_matrix wh_age_matrix_chk #(
      .N      (N),
      .ALLOC_W(ALLOC_W),
      .NUM_SEL(NUM_SEL)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_index (alloc_index),
      .req         (req),
      .grant_onehot(grant_onehot)
  );

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic [1:0] done;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  tb_issue_harness #(
      .CONFIG     (0),
      .MUL_LATENCY(3),
      .FMA_LATENCY(4),
      .SEED       (64'h5EED_0155_0E00_0001)
  ) u_vision_host (
      .clk (clk),
      .done(done[0])
  );

  tb_issue_harness #(
      .CONFIG     (1),
      .MUL_LATENCY(4),
      .FMA_LATENCY(3),
      .SEED       (64'h5EED_0155_0E00_0002)
  ) u_bringup_min (
      .clk (clk),
      .done(done[1])
  );

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog: not finished after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  // The payload's flop arrays get no reset (the RTL ties their rst_n high): their checkers
  // start once both harnesses have been reset (wh_chk_pkg)
  initial begin : p_first_reset
    wait (u_vision_host.rst_n === 1'b0 && u_bringup_min.rst_n === 1'b0);
    wait (u_vision_host.rst_n === 1'b1 && u_bringup_min.rst_n === 1'b1);
    wh_chk_pkg::bench_reset_released();
  end

  initial begin : p_verdict
    wait (done === 2'b11);
    @(posedge clk);
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
