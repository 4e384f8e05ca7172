// wh_clock_gate_chk: assertions for wh_clock_gate (bound, black-box: cell ports plus a
// reset of the clk domain, since the cell has none).
//
// Checks: gclk is low just before each rising edge of clk (it never rises while clk is
//   low), and during each high phase of clk it equals en || test_en as sampled at the
//   rising edge that started the phase (the enable is latched, so a change of en during
//   the high phase has no effect until the next edge).
// Bind (rst_n is the reset of the clk domain, reached by its hierarchical name):
//   bind wh_clock_gate wh_clock_gate_chk u_chk (
//       .clk(clk), .rst_n(<domain reset, e.g. tb_top.rst_n>), .en(en),
//       .test_en(test_en), .gclk(gclk));
module wh_clock_gate_chk (
  // Free-running clock and the reset of its domain
  input logic clk,
  input logic rst_n,
  // Cell ports
  input logic en,
  input logic test_en,
  input logic gclk
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic enable_at_rise_q;  // en || test_en at the last rising edge of clk

  always_ff @(posedge clk) begin
    enable_at_rise_q <= en || test_en;
  end

  a_low_phase :
  assert property (@(posedge clk) disable iff (!chk_en) !gclk)
  else $error("wh_clock_gate_chk: gclk high while clk is low");

  a_high_phase :
  assert property (@(negedge clk) disable iff (!chk_en) gclk == enable_at_rise_q)
  else $error("wh_clock_gate_chk: gclk does not follow the enable latched at the edge");

endmodule
