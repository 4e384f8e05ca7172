// wh_trace_if: commit trace, driven every cycle by the ROB and wired to the top-level
// trace ports (see the integration chapter for the field meanings).
interface wh_trace_if #(
  parameter int unsigned WIDTH = 4
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  logic [WIDTH-1:0] valid;
  logic [2:0] retire_count;
  vaddr_t [WIDTH-1:0] pc;
  insn_t [WIDTH-1:0] insn;
  logic [WIDTH-1:0] rd_valid;
  logic [WIDTH-1:0] rd_fp;    // rd is an FP register
  areg_t [WIDTH-1:0] rd;
  xlen_t [WIDTH-1:0] rd_data;
  priv_e priv;
  logic trap_valid;
  logic trap_interrupt;
  logic trap_debug;
  xlen_t trap_cause;
  xlen_t trap_tval;
  vaddr_t trap_epc;
  priv_e trap_priv;

  modport rob(
      output valid, retire_count, pc, insn, rd_valid, rd_fp, rd, rd_data, priv,
      output trap_valid, trap_interrupt, trap_debug, trap_cause, trap_tval,
      output trap_epc, trap_priv
  );
  modport sink(
      input valid, retire_count, pc, insn, rd_valid, rd_fp, rd, rd_data, priv,
      input trap_valid, trap_interrupt, trap_debug, trap_cause, trap_tval,
      input trap_epc, trap_priv
  );
endinterface
