// Unit test of the rename unit (wh_rename) in both shipped configurations, side by side on
// one clock. Each harness (tb_rename_harness) drives the unit through its interfaces with
// random decoded groups of integer and F and D instructions carrying valid, stale and
// corrupted MOP pointers, random
// retirement, branch resolutions, kills and flushes, back-pressure from the ROB, IQ, LQ and
// SQ, grouping enabled and disabled, and a reset under traffic; it checks every dispatched
// entry against a model of the rename chapter (program-order producers, free registers,
// branch masks, indices, wake tags and ready bits, the formation rules, the pending-pair
// protocol, port alternation, performance events), runs directed phases (throughput and
// latency without back-pressure, register exhaustion, checkpoint exhaustion) and ends each
// phase with a drain after which the free list, the checkpoints and the map must be back
// to the committed state. The bound checker wh_rename_chk is on. Fixed seeds.
module tb_rename;

  timeunit 1ns; timeprecision 1ps;


  bind wh_prio_enc_multi wh_prio_enc_multi_chk #(
      .N(N),
      .K(K)
  ) u_chk (
      .clk   (wh_rename_ckpt.clk),
      .rst_n (wh_rename_ckpt.rst_n),
      .in    (in),
      .valid (valid),
      .index (index),
      .onehot(onehot)
  );

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic [1:0] done;
  int unsigned errors[2];

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  tb_rename_harness #(
      .CONFIG(0),
      .SEED  (32'h5EED_4E01)
  ) u_vision_host (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_rename_harness #(
      .CONFIG(1),
      .SEED  (32'h5EED_4E02)
  ) u_bringup_min (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles (done %b)", WATCHDOG_CYCLES, done);
    $fatal(1, "watchdog");
  end

  initial begin : p_end
    wait (done == 2'b11);
    @(posedge clk);
    if (errors[0] + errors[1] != 0) begin
      $display("TEST FAILED: %0d errors (vision-host %0d, bringup-min %0d)", errors[0] + errors[1],
               errors[0], errors[1]);
      $fatal(1, "errors");
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
