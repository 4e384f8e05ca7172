// wh_prf_read_if: read ports of the physical register file for the commit trace.
//
// N combinational read ports: the register file returns in rd_data[i] the value of
// physical register rd_preg[i] in the same cycle (rd_preg comes from registers of the
// reader). A register written in WB of cycle w is read correctly in w+1 or later. The ROB
// reads the destinations of the instructions it retired in cycle c during c+1, for the
// trace write data; such a register cannot be reallocated before c+1. rd_fp[i] selects the
// FP register file for port i.
interface wh_prf_read_if #(
  parameter int unsigned N = 4
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  preg_t [N-1:0] rd_preg;
  logic [N-1:0] rd_fp;
  xlen_t [N-1:0] rd_data;

  modport reader(output rd_preg, rd_fp, input rd_data);
  modport prf(input rd_preg, rd_fp, output rd_data);
endinterface
