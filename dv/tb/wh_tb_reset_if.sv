// wh_tb_reset_if: the two reset inputs of wh_core, driven by the environment at
// arbitrary instants (asynchronous assertion; the core releases them synchronously
// inside), and the two clocks to count edges by.
interface wh_tb_reset_if (
  input logic core_clk,
  input logic sys_clk
);
  // High before time zero, so that the environment's first assertion at time zero is a
  // falling edge that the reset synchronizers see (a reset low from the start would not
  // clear them before the first clock edge in simulation).
  logic core_rst_n = 1'b1;
  logic sys_rst_n = 1'b1;
endinterface
