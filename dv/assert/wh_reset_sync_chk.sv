// wh_reset_sync_chk: assertions for wh_reset_sync (bound, black-box: cell ports only).
//
// Checks: with test_en low, rst_sync_n is low at every clock edge at which rst_async_n is
//   low (asynchronous assertion seen at the clock); after rst_async_n rises it stays low
//   for STAGES edges and is high at the next; once high it stays high unless rst_async_n
//   went low. With test_en high, rst_sync_n equals rst_async_n. A pulse of rst_async_n
//   between two clock edges is invisible to sampling, so the checker counts the falls of
//   rst_async_n as events and the release properties treat a new fall as a new reset.
// Reset guard: this cell has no rst_n. The release properties are disabled while
//   rst_async_n is low or test_en is high, and until the first clock edge at which
//   rst_async_n is low (wh_chk_reset_guard: the flops start from random values); the
//   assertion and bypass properties are the checks of the reset itself and are disabled
//   only outside their mode.
// Bind:
//   bind wh_reset_sync wh_reset_sync_chk #(.STAGES(STAGES)) u_chk (
//       .clk(clk), .rst_async_n(rst_async_n), .test_en(test_en), .rst_sync_n(rst_sync_n));
module wh_reset_sync_chk #(
  parameter int unsigned STAGES = 2
) (
  // Cell ports
  input logic clk,
  input logic rst_async_n,
  input logic test_en,
  input logic rst_sync_n
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_async_n),
      .chk_en(chk_en)
  );

  // Falls of rst_async_n, counted as events, and the count at the last rising edge of clk:
  // a difference shows an assertion since that edge, however short
  int unsigned async_falls;
  int unsigned async_falls_at_edge_q;
  logic async_low_seen;

  initial begin
    async_falls = 0;
  end

  always @(negedge rst_async_n) begin
    async_falls <= async_falls + 1;
  end

  always_ff @(posedge clk) begin
    async_falls_at_edge_q <= async_falls;
  end

  assign async_low_seen = (async_falls != async_falls_at_edge_q);

  a_assert :
  assert property (@(posedge clk) disable iff (test_en) !rst_async_n |-> !rst_sync_n)
  else $error("wh_reset_sync_chk: output not in reset while the input is");

  a_release :
  assert property (@(posedge clk) disable iff (!chk_en || test_en || async_low_seen) $rose(
      rst_async_n
  ) |-> !rst_sync_n [* STAGES] ##1 rst_sync_n)
  else $error("wh_reset_sync_chk: release not after STAGES clock edges");

  a_stay_released :
  assert property (@(posedge clk) disable iff (!chk_en || test_en)
      rst_sync_n |=> rst_sync_n || async_low_seen)
  else $error("wh_reset_sync_chk: output re-entered reset without an input reset");

  a_bypass :
  assert property (@(posedge clk) disable iff (!test_en) rst_sync_n == rst_async_n)
  else $error("wh_reset_sync_chk: scan bypass does not follow the input");

endmodule
