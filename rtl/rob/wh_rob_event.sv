// wh_rob_event: trap stage (X1) of a commit event and the flush register.
//
// Function: in X1 (the cycle after the commit cycle that chose the event) drives the event
//   to the CSR unit on wh_trap_if from the registered event and head pc: exception or
//   interrupt (trap_valid), xRET (xret_valid) or debug entry (debug_entry), with the trap
//   pc (head pc, or the next pc after a serializing head) and the trap value. The CSR
//   unit answers combinationally with target_pc / target_priv and updates its state at
//   the end of X1. The flush kind, pc and fence_i are registered at the end of X1.
// Latency: flush valid (driven by wh_rob from its state) in the cycle after X1, with the
//   fields registered here; the trace trap record is combinational in X1.
// Handshakes: none.
module wh_rob_event
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rob_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
  // Event of the commit cycle, valid in X1
  input  rob_event_t       ev,
  input  logic [63:4]      head_block_pc,
  input  ftq_offset_t      head_offset,
  input  logic             head_rvc,
  input  insn_t            head_insn,
  input  xlen_t            tval_reg,
  // CSR unit (wh_trap_if)
  output logic             trap_valid,
  output logic             trap_interrupt,
  output logic [      4:0] trap_cause,
  output xlen_t            trap_tval,
  output vaddr_t           trap_epc,
  output logic             xret_valid,
  output sys_op_e          xret_op,
  output logic             debug_entry,
  output dbg_cause_e       debug_cause,
  output vaddr_t           debug_pc,
  input  vaddr_t           target_pc,
  input  priv_e            target_priv,
  input  logic             debug_mode,
  // Flush fields for the next cycle
  output flush_kind_e      flush_kind,
  output vaddr_t           flush_pc,
  output logic             flush_fence_i,
  // Trace trap record of X1
  output trace_trap_t      trace_trap
);

  // The ordering-violation mark of the event is counted by wh_rob
  (* unused *) logic unused_ev_order_violation;
  assign unused_ev_order_violation = ev.order_violation;

  // ---------------------------------------------------------------------------
  // Pcs and trap value
  // ---------------------------------------------------------------------------
  vaddr_t pc0;
  vaddr_t pc_inc;
  vaddr_t epc;
  xlen_t tval;

  // The block base has bits 3:0 clear, so the pc needs no adder
  assign pc0 = {head_block_pc, head_offset, 1'b0};
  // One incrementer: the next pc (+2 for RVC, +4) or pc + 2 of a second-parcel fault
  assign pc_inc = pc0 + ((head_rvc || ev.tval_sel == TVAL_PC_INC) ? 64'd2 : 64'd4);
  assign epc = ev.use_next ? pc_inc : pc0;

  always_comb begin
    tval = '0;
    if (ev.tval_sel == TVAL_PC) begin
      tval = pc0;
    end else if (ev.tval_sel == TVAL_PC_INC) begin
      tval = pc_inc;
    end else if (ev.tval_sel == TVAL_INSN) begin
      tval = {32'd0, head_insn};
    end else if (ev.tval_sel == TVAL_REG) begin
      tval = tval_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // wh_trap_if
  // ---------------------------------------------------------------------------
  assign trap_valid = ev.valid && ev.kind == EV_TRAP;
  assign trap_interrupt = ev.irq;
  assign trap_cause = ev.cause;
  assign trap_tval = ev.irq ? '0 : tval;
  assign trap_epc = epc;
  assign xret_valid = ev.valid && ev.kind == EV_XRET;
  assign xret_op = ev.xret_op;
  assign debug_entry = ev.valid && ev.kind == EV_DEBUG;
  assign debug_cause = dbg_cause_e'(ev.cause[2:0]);
  assign debug_pc = epc;

  // ---------------------------------------------------------------------------
  // Flush register
  // ---------------------------------------------------------------------------
  flush_kind_e kind_d;

  always_comb begin
    unique case (ev.kind)
      EV_TRAP:    kind_d = FLUSH_TRAP;
      EV_DEBUG:   kind_d = FLUSH_DEBUG;
      EV_XRET:    kind_d = FLUSH_XRET;
      EV_REFETCH: kind_d = FLUSH_REFETCH;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_kind <= FLUSH_REFETCH;
      flush_fence_i <= 1'b0;
    end else if (ev.valid) begin
      flush_kind <= kind_d;
      flush_fence_i <= ev.fence_i;
    end
  end

  // Datapath register: read only with the flush
  always_ff @(posedge clk) begin
    if (ev.valid) begin
      flush_pc <= (ev.kind == EV_REFETCH) ? epc : target_pc;
    end
  end

  // ---------------------------------------------------------------------------
  // Trace trap record
  // ---------------------------------------------------------------------------
  always_comb begin
    trace_trap = '0;
    trace_trap.valid = ev.valid && (ev.kind == EV_TRAP || ev.kind == EV_DEBUG);
    trace_trap.irq = ev.irq;
    trace_trap.debug = ev.kind == EV_DEBUG || debug_mode;
    if (ev.kind == EV_DEBUG) begin
      trace_trap.cause = {61'd0, ev.cause[2:0]};
      trace_trap.tval = '0;
    end else begin
      trace_trap.cause = {ev.irq, 58'd0, ev.cause};
      trace_trap.tval = trap_tval;
    end
    trace_trap.epc = epc;
    trace_trap.priv = target_priv;
    if (!trace_trap.valid) begin
      trace_trap = '0;
    end
  end

endmodule
