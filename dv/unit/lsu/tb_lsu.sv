// Unit test of the load-store unit (wh_lsu) in both shipped configurations, side by side
// on one clock: one tb_lsu_harness per configuration (vision-host and bringup-min), each
// with the bound checker, a DTLB stand-in and a D-cache stand-in, random traffic from a
// fixed seed (SEED; each configuration derives its own streams), loads and stores with
// overlaps of every size against a program-order memory model, kills, flushes, traps and a
// reset under traffic. Prints TEST PASSED when both harnesses have finished and checked
// their final memory image; a cycle watchdog fails the test.
module tb_lsu #(
  parameter int unsigned SEED = 1,
  parameter int unsigned N_COMMIT = 4000
);

  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  logic clk;
  logic [1:0] done;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  tb_lsu_harness #(
      .CONFIG  (0),
      .SEED    (SEED),
      .N_COMMIT(N_COMMIT)
  ) u_vision_host (
      .clk (clk),
      .done(done[0])
  );

  tb_lsu_harness #(
      .CONFIG  (1),
      .SEED    (SEED),
      .N_COMMIT(N_COMMIT)
  ) u_bringup_min (
      .clk (clk),
      .done(done[1])
  );

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog, %0d cycles without both configurations finishing",
             WATCHDOG_CYCLES);
    $fatal(1);
  end

  initial begin : p_verdict
    wait (done == 2'b11);
    @(posedge clk);
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
