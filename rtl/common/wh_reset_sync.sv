// wh_reset_sync: reset synchronizer, asynchronous assertion and synchronous release.
//
// Function: rst_sync_n goes low as soon as rst_async_n goes low (no clock needed) and goes
//   high after STAGES rising edges of clk with rst_async_n high. The release edge is
//   therefore synchronous to clk and every flop of the domain leaves reset in one cycle.
//   In scan mode (test_en high) rst_sync_n follows rst_async_n directly, so that the
//   tester controls the reset of the domain.
// Latency: assertion combinational (through the flop reset); release STAGES clk cycles.
// Handshakes: none.
// This is the only cell with asynchronously reset flops: the domain logic behind it uses
//   rst_sync_n as a synchronous reset.
module wh_reset_sync #(
  parameter int unsigned STAGES = 2
) (
  // Destination clock
  input  logic clk,
  // Reset from the SoC, asserted asynchronously
  input  logic rst_async_n,
  // Scan mode: bypass the synchronizer
  input  logic test_en,
  // Reset for the clk domain, released synchronously
  output logic rst_sync_n
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (STAGES < 2) begin : g_check_stages
    $fatal(1, "wh_reset_sync: STAGES must be at least 2");
  end

  // ---------------------------------------------------------------------------
  // Release chain: ones shift in from stage 0 once rst_async_n is high
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] release_q;

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[STAGES-2:0], 1'b1};
    end
  end

  // The scan bypass is a plain multiplexer; the synthesis constraints mark test_en as a
  // static mode signal.
  assign rst_sync_n = test_en ? rst_async_n : release_q[STAGES-1];

endmodule
