// wh_clock_gate: glitch-free integrated clock gate.
//
// Function: the enable en || test_en is captured by a latch that is transparent while clk
//   is low and closed while clk is high; gclk is clk ANDed with the latched enable, so an
//   enable change can only take effect at the next rising edge and never cuts a high
//   phase short. test_en forces the clock on for scan.
// Latency: an enable set before the rising edge of cycle t passes that edge to gclk.
// Handshakes: none. en must be driven from flops clocked by the rising edge of clk.
// Technology: with WH_ASAP7 defined, the library's integrated clock gate cell is
//   instantiated (enable ENA, scan enable SE, latch on the low phase, output GCLK);
//   otherwise the behavioural latch model below is used. This latch is the only intended
//   latch in the design.
module wh_clock_gate (
  // Free-running clock
  input  logic clk,
  // Functional enable, from the rising edge of clk
  input  logic en,
  // Scan enable: clock always on
  input  logic test_en,
  // Gated clock
  output logic gclk
);

`ifdef WH_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic en_latched;

  // Transparent while clk is low, holds while clk is high
  always_latch begin
    if (!clk) begin
      en_latched = en || test_en;
    end
  end

  assign gclk = clk && en_latched;
`endif

endmodule
