// Directed memory-ordering test of the load-store unit (wh_lsu): ordering-violation
// detection and its record, the store-set predictor's hold and training, its enable and its
// periodic clear (scenarios in tb_lsu_order_harness), in both shipped configurations side by
// side on one clock, with the bound checker. Prints TEST PASSED when both harnesses have
// run every scenario; a cycle watchdog fails the test.
module tb_lsu_order;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic [1:0] done;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  tb_lsu_order_harness #(
      .CONFIG(0)
  ) u_vision_host (
      .clk (clk),
      .done(done[0])
  );

  tb_lsu_order_harness #(
      .CONFIG(1)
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
