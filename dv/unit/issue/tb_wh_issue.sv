// Unit test of the scheduler (wh_issue) in both shipped configurations: vision-host with
// a 3-stage multiplier and bringup-min with a 4-stage one, side by side on one clock.
// Each harness (tb_issue_harness) compares every cycle of the DUT with a cycle-exact
// model of the scheduler chapter's rules, checks a scoreboard of data availability and
// exactly-once execution, runs directed phases (ungrouped and grouped dependent chains,
// load to use, the deadlock breaker, divider back-pressure) and random phases (pairs,
// pending pairs, kills, flushes, load replays, speculation on and off, dispatch
// back-pressure, reset under traffic), with the bound checkers on. Fixed seeds.
module tb_wh_issue;

  bind wh_issue wh_issue_chk #(
      .N(CFG.iq_entries),
      .W(CFG.decode_width)
  ) u_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .disp_valid     (alloc_i.valid),
      .disp_entry     (alloc_i.entry),
      .pend_tail_valid(alloc_i.pend_tail_valid),
      .pend_release   (alloc_i.pend_release),
      .free_count     (alloc_i.free_count),
      .iss_valid      (issue_o.valid),
      .iss_uop        (issue_o.uop),
      .iss_ld_spec    (issue_o.ld_spec),
      .iss_is_pair    (issue_o.is_pair),
      .iss_tail       (issue_o.tail),
      .div_ready      (issue_o.div_ready),
      .kill           (branch_i.kill),
      .flush          (flush_i.valid),
      .ld_resolve     (wakeup_i.ld_resolve),
      .head           (commit_i.head),
      .head_valid     (commit_i.head_valid),
      .feedback_valid (feedback_o.valid),
      .grant_port     (grant_port),
      .grant_entry    (grant_entry),
      .entry_valid    (entry_valid),
      .entry_pending  (entry_pending)
  );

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
      .SEED       (64'h5EED_0155_0E00_0001)
  ) u_vision_host (
      .clk (clk),
      .done(done[0])
  );

  tb_issue_harness #(
      .CONFIG     (1),
      .MUL_LATENCY(4),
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

  initial begin : p_verdict
    wait (done === 2'b11);
    @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
