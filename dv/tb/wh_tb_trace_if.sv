// wh_tb_trace_if: the commit trace port of wh_core (core clock) with room for four
// slots; a two-slot configuration leaves slots 2 and 3 zero. cb samples every field
// just before the rising edge. rst_n is the core reset as the bench drives it. In the
// bench-only replay check a driver writes the fields directly instead of the core.
interface wh_tb_trace_if (
  input logic clk
);
  logic             rst_n;
  logic [3:0]       valid;
  logic [2:0]       retire_count;
  logic [3:0][63:0] pc;
  logic [3:0][31:0] insn;
  logic [3:0]       rd_valid;
  logic [3:0]       rd_fp;
  logic [3:0][4:0]  rd;
  logic [3:0][63:0] rd_data;
  logic [1:0]       priv;
  logic             trap_valid;
  logic             trap_interrupt;
  logic             trap_debug;
  logic [63:0]      trap_cause;
  logic [63:0]      trap_tval;
  logic [63:0]      trap_epc;
  logic [1:0]       trap_priv;

  clocking cb @(posedge clk);
    default input #1step;
    input rst_n, valid, retire_count, pc, insn, rd_valid, rd_fp, rd, rd_data, priv;
    input trap_valid, trap_interrupt, trap_debug, trap_cause, trap_tval, trap_epc, trap_priv;
  endclocking
endinterface
