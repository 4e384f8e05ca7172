// wh_tb_debug_if: halt request and debug status of wh_core (core clock side). The
// debug agent drives debug_req 1 ps after a core clock edge and samples the status
// just before the edge.
interface wh_tb_debug_if (
  input logic clk
);
  logic debug_req;
  logic debug_mode;
  logic debug_halted;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output debug_req;
    input debug_mode, debug_halted;
  endclocking
endinterface
