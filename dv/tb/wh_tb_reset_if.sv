// wh_tb_reset_if: the two reset inputs of wh_core, driven by the environment at
// arbitrary instants (asynchronous assertion; the core releases them synchronously
// inside), and the two clocks to count edges by.
interface wh_tb_reset_if (
  input logic core_clk,
  input logic sys_clk
);
  logic core_rst_n;
  logic sys_rst_n;
endinterface
