// wh_chk_reset_guard: the reset guard of a bound checker. The unit's flops, its
// synchronized reset and the checker's own flops start from random values, so a unit's
// reset may start released before the unit was ever reset; a checker's properties start
// at the first reset seen on its clock.
//
// chk_en is low until the first rising edge of clk at which rst_n is low, and equals
// rst_n from that edge on. A checker disables its properties with disable iff (!chk_en):
// after the first reset they are disabled exactly while rst_n is low, as by rst_n alone.
// A cell whose reset port the RTL ties high has no reset to see: its guard also opens
// when the bench declares its first reset released (wh_chk_pkg::bench_reset_done).
// Latency: combinational from rst_n once the first reset has been seen.
// A guard that saw neither left its checker's properties unchecked: its final block ends
// the run with $fatal (non-zero exit status), so the run fails.
module wh_chk_reset_guard (
  // Clock and reset of the checker's domain
  input  logic clk,
  input  logic rst_n,
  // High while the checker's properties are checked
  output logic chk_en
);

  logic reset_seen_q;  // rst_n was low at a rising edge of clk

  // Bench code: the one flop that must start known, at zero
  initial reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign chk_en = (reset_seen_q || wh_chk_pkg::bench_reset_done) && rst_n;

  final begin
    if (!reset_seen_q && !wh_chk_pkg::bench_reset_done) begin
      $fatal(1, "wh_chk_reset_guard: %m: no reset seen on the clock; the checker checked nothing");
    end
  end

endmodule
