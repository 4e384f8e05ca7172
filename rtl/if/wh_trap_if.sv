// wh_trap_if: commit (ROB) to the trap and CSR unit.
//
// Every cycle the CSR unit tells the ROB whether an interrupt should be taken before the
// next instruction (irq_pending, irq_cause; already filtered by enables, delegation and
// privilege) and whether debug entry is requested (debug_req). At commit the ROB raises
// at most one event a cycle, after the instructions retired in that cycle:
//   trap_valid: exception (cause, tval, epc) or interrupt (trap_interrupt, epc = next pc);
//   xret_valid: MRET / SRET / DRET retiring (xret_op);
//   debug_entry: enter debug mode (debug_cause, dpc);
// The CSR unit updates the trap CSRs and privilege in that cycle and returns, in the
// same cycle, the redirect target (target_pc: the trap vector, xepc or dpc, or the debug
// halt address) and, for an exception, whether it traps to M, S or debug (target_priv).
// wfi_wait: the head is a WFI; the ROB retires it once wfi_wakeup is high.
// retire_count feeds minstret. ecall's cause is computed here from the privilege level.
// tsr and tw (mstatus) and ebreak_debug (ebreak enters debug mode at the current privilege,
// or debug mode) let the ROB check sret, wfi and ebreak at the head; sq_empty is the LSU's
// sq_empty forwarded by the ROB, used for the debug halted status. fflags_accrue is the OR of
// the FP exception flags of the instructions retired this cycle (ORed into fflags);
// fp_dirty is set when one of them writes FP state (mstatus.FS becomes Dirty).
interface wh_trap_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // CSR unit to ROB
  logic irq_pending;
  logic [4:0] irq_cause;
  logic debug_req;
  logic debug_step;           // dcsr.step: enter debug after the next retirement
  logic wfi_wakeup;
  vaddr_t target_pc;
  priv_e target_priv;
  priv_e priv;                // current privilege (for ecall and xRET checks)
  logic debug_mode;
  logic tsr;
  logic tw;
  logic ebreak_debug;
  // ROB to CSR unit
  logic trap_valid;
  logic trap_interrupt;
  logic [4:0] trap_cause;
  xlen_t trap_tval;
  vaddr_t trap_epc;
  logic xret_valid;
  sys_op_e xret_op;
  logic debug_entry;
  dbg_cause_e debug_cause;
  vaddr_t debug_pc;
  logic wfi_wait;
  logic [2:0] retire_count;
  logic sq_empty;
  fflags_t fflags_accrue;
  logic fp_dirty;

  modport rob(
      input irq_pending, irq_cause, debug_req, debug_step, wfi_wakeup, target_pc,
      input target_priv, priv, debug_mode, tsr, tw, ebreak_debug,
      output trap_valid, trap_interrupt, trap_cause, trap_tval, trap_epc,
      output xret_valid, xret_op, debug_entry, debug_cause, debug_pc, wfi_wait,
      output retire_count, sq_empty, fflags_accrue, fp_dirty
  );
  modport csr(
      output irq_pending, irq_cause, debug_req, debug_step, wfi_wakeup, target_pc,
      output target_priv, priv, debug_mode, tsr, tw, ebreak_debug,
      input trap_valid, trap_interrupt, trap_cause, trap_tval, trap_epc,
      input xret_valid, xret_op, debug_entry, debug_cause, debug_pc, wfi_wait,
      input retire_count, sq_empty, fflags_accrue, fp_dirty
  );
endinterface
