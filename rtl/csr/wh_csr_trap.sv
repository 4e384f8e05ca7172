// wh_csr_trap: trap entry, xRET and debug entry of the trap and CSR unit.
//
// Function: from the ROB's event of the trap stage (X1) and the CSR state, selects the
//   redirect target and the privilege entered, and forms the state update (trap_upd_t):
//   a trap in debug mode goes to DM_EXCEPTION_ADDR without a change; a trap below M whose
//   medeleg / mideleg bit is set enters S (sepc, scause, stval, SPIE, SIE, SPP), any other
//   enters M (mepc, mcause, mtval, MPIE, MIE, MPP); the vector is the xtvec base, plus
//   4 x cause for an interrupt in vec_mode mode. Debug entry writes dpc and dcsr.cause and
//   dcsr.prv and goes to DM_HALT_ADDR (ebreak in debug mode: no change). mret, sret and
//   dret return to mepc, sepc and dpc (their legality is checked by the ROB).
// Latency: combinational; wh_csr_file applies upd at the end of the cycle.
// Handshakes: at most one of trap_valid, xret_valid, debug_entry in a cycle.
module wh_csr_trap
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_csr_pkg::*;
#(
  parameter logic [63:0] DM_HALT_ADDR = 64'h0000_0000_0000_0800,
  parameter logic [63:0] DM_EXCEPTION_ADDR = 64'h0000_0000_0000_0808
) (
  // Event of the ROB (wh_trap_if)
  input  logic        trap_valid,
  input  logic        trap_interrupt,
  input  logic [ 4:0] trap_cause,
  input  xlen_t       trap_tval,
  input  vaddr_t      trap_epc,
  input  logic        xret_valid,
  input  sys_op_e     xret_op,
  input  logic        debug_entry,
  input  dbg_cause_e  debug_cause,
  input  vaddr_t      debug_pc,
  // CSR state
  input  priv_e       priv,
  input  logic        debug_mode,
  input  xlen_t       medeleg,
  input  xlen_t       mideleg,
  input  logic [63:2] mtvec_base,
  input  logic        mtvec_vectored,
  input  logic [63:2] stvec_base,
  input  logic        stvec_vectored,
  input  logic [63:1] mepc,
  input  logic [63:1] sepc,
  input  logic [63:1] dpc,
  input  priv_e       mpp,
  input  logic        spp,
  input  priv_e       dcsr_prv,
  // Result
  output vaddr_t      target_pc,
  output priv_e       target_priv,
  output trap_upd_t   upd
);

  logic delegated;
  logic [63:2] vec_base;
  logic vec_mode;
  logic [63:2] vec_target;

  // A trap is never taken from M into S
  assign delegated = priv != PRIV_M &&
      (trap_interrupt ? mideleg[{1'b0, trap_cause}] : medeleg[{1'b0, trap_cause}]);
  assign vec_base = delegated ? stvec_base : mtvec_base;
  assign vec_mode = delegated ? stvec_vectored : mtvec_vectored;
  // Vectored mode applies to interrupts only: base + 4 x cause (the base is 4-byte aligned)
  assign vec_target = (vec_mode && trap_interrupt) ? vec_base + 62'(trap_cause) : vec_base;

  always_comb begin
    upd = '0;
    upd.irq = trap_interrupt;
    upd.code = trap_cause;
    upd.epc = trap_epc;
    upd.tval = trap_tval;
    upd.dbg_cause = debug_cause;
    upd.dpc = debug_pc;
    target_pc = {vec_target, 2'b00};
    target_priv = PRIV_M;
    if (trap_valid) begin
      if (debug_mode) begin
        // An exception in debug mode changes no CSR
        target_pc = DM_EXCEPTION_ADDR;
      end else if (delegated) begin
        upd.to_s = 1'b1;
        target_priv = PRIV_S;
      end else begin
        upd.to_m = 1'b1;
      end
    end else if (debug_entry) begin
      target_pc = DM_HALT_ADDR;
      // ebreak in debug mode re-enters the halt code without writing dpc or dcsr
      upd.dbg_enter = !debug_mode;
    end else if (xret_valid) begin
      if (xret_op == SYS_MRET) begin
        upd.mret = 1'b1;
        target_pc = {mepc, 1'b0};
        target_priv = mpp;
      end else if (xret_op == SYS_SRET) begin
        upd.sret = 1'b1;
        target_pc = {sepc, 1'b0};
        target_priv = spp ? PRIV_S : PRIV_U;
      end else begin
        upd.dret = 1'b1;
        target_pc = {dpc, 1'b0};
        target_priv = dcsr_prv;
      end
    end
  end

endmodule
