// wh_tb_mtime_if: the mtime input of wh_core, driven on the system clock 1 ps after
// its rising edge.
interface wh_tb_mtime_if (
  input logic clk
);
  logic [63:0] mtime;

  clocking cb @(posedge clk);
    default output #1;
    output mtime;
  endclocking
endinterface
