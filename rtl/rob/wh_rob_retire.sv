// wh_rob_retire: retire decision and head events of the commit stage (CM).
//
// Function: slot j of the window retires when it and every older slot are occupied, done,
//   without exception, ordering violation or serialization (a W-slot prefix); slot 0 is
//   further qualified by the head events: a single-step entry, a halt request or an
//   interrupt before an interruptible head; an execute trigger at the head (taken without
//   waiting for completion); an exception (a load or store trigger among them), an
//   ordering violation, ecall, ebreak, an illegal xRET or wfi at the head; the wait
//   conditions of wfi, fence and fence.i; and the event that follows a serializing head
//   that retires. At most one event a cycle, always at slot 0.
// Latency: combinational, from registers (window, count, CSR state, ROB state); the event
//   is registered by wh_rob and applied in the next cycle (X1).
// Handshakes: none.
module wh_rob_retire
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rob_pkg::*;
#(
  parameter int unsigned W = 4
) (
  // ROB state
  input  logic                run,           // running: no event pending, no flush
  input  logic        [W-1:0] occupied,      // slot j holds an entry (j < count)
  input  rob_static_t [W-1:0] win_static,
  input  rob_flags_t  [W-1:0] win_flags,
  input  logic                stepped,       // one instruction stepped, step entry due
  input  logic                head_offered,  // a head performed at the head was published
  input  logic                clean_req,     // fence.i: D-cache clean requested
  input  logic                clean_done,    // fence.i: D-cache clean finished
  // Architectural state from the CSR unit (registers)
  input  logic                irq_pending,
  input  logic        [  4:0] irq_cause,
  input  logic                debug_req,
  input  logic                debug_step,
  input  logic                wfi_wakeup,
  input  priv_e               priv,
  input  logic                debug_mode,
  input  logic                tsr,
  input  logic                tw,
  input  logic                ebreak_debug,
  // No instruction has retired since reset (a halt request then has cause 5)
  input  logic                reset_halt,
  // Store queue drained (LSU)
  input  logic                sq_empty,
  // Decision
  output logic        [W-1:0] retire,
  output rob_event_t          event_o,
  output logic                wfi_wait,
  output logic                clean_start,   // raise dcache_clean_req
  output logic                stepped_set,
  output logic                stepped_clear
);

  // ---------------------------------------------------------------------------
  // Slot conditions
  // ---------------------------------------------------------------------------
  logic [W-1:0] slot_exc;
  logic [W-1:0] slot_ser;
  logic [W-1:0] slot_plain;    // may retire in a prefix behind slot 0

  always_comb begin
    for (int unsigned j = 0; j < W; j++) begin
      slot_exc[j] = win_static[j].exc.valid || win_flags[j].exc ||
          win_static[j].trig != TRIG_NONE;
      slot_ser[j] = win_static[j].serialize || win_static[j].fu == FU_SYS ||
          win_static[j].fu == FU_CSR;
      slot_plain[j] = occupied[j] && win_flags[j].done && !slot_exc[j] &&
          !win_flags[j].ov && !slot_ser[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Head (slot 0) classification
  // ---------------------------------------------------------------------------
  fu_e h_fu;
  sys_op_e h_sys;
  early_exc_t h_exc;
  logic hf_done;
  logic hf_ov;
  exc_code_e hf_code;
  logic early;
  logic early_ecall;
  logic early_break;
  logic is_sys;
  logic is_ecall;
  logic is_ebreak;
  logic is_xret;
  logic is_wfi;
  logic is_fence;
  logic is_fence_i;
  logic xret_ok;
  logic wfi_ok;
  logic interruptible;
  logic take_step;
  logic take_halt;
  logic take_irq;
  logic async_take;

  assign h_fu = win_static[0].fu;
  assign h_sys = win_static[0].op.sys;
  assign h_exc = win_static[0].exc;
  assign hf_done = win_flags[0].done;
  assign hf_ov = win_flags[0].ov;
  assign hf_code = win_flags[0].exc_code;
  assign early = h_exc.valid;
  assign early_ecall = early && (h_exc.code == EXC_ECALL_U || h_exc.code == EXC_ECALL_S ||
      h_exc.code == EXC_ECALL_M);
  assign early_break = early && h_exc.code == EXC_BREAKPOINT;
  assign is_sys = h_fu == FU_SYS && !early;
  assign is_ecall = (is_sys && h_sys == SYS_ECALL) || early_ecall;
  assign is_ebreak = (is_sys && h_sys == SYS_EBREAK) || early_break;
  assign is_xret = is_sys && (h_sys == SYS_MRET || h_sys == SYS_SRET || h_sys == SYS_DRET);
  assign is_wfi = is_sys && h_sys == SYS_WFI;
  assign is_fence = is_sys && h_sys == SYS_FENCE;
  assign is_fence_i = is_sys && h_sys == SYS_FENCE_I;

  always_comb begin
    if (h_sys == SYS_MRET) begin
      xret_ok = priv == PRIV_M;
    end else if (h_sys == SYS_SRET) begin
      xret_ok = priv == PRIV_M || (priv == PRIV_S && !tsr);
    end else begin
      xret_ok = debug_mode;
    end
  end

  // TW = 1 makes wfi in S-mode illegal at once (the time limit is 0)
  assign wfi_ok = debug_mode || priv == PRIV_M || (priv == PRIV_S && !tw);

  // A head that may have started an access with side effects (CSR access, AMO, uncached
  // load or store, once published; D-cache clean) is not interrupted; it retires or
  // traps first. A wfi ends with its retirement, after which the interrupt is taken
  // (epc = pc + 4).
  assign interruptible = !(h_fu inside {FU_CSR, FU_AMO, FU_LOAD, FU_STORE} && head_offered) &&
      !is_wfi && !(is_fence_i && clean_req);

  assign take_step = debug_step && stepped;
  assign take_halt = debug_req && interruptible;
  assign take_irq = irq_pending && interruptible;
  assign async_take = run && occupied[0] && (take_step || take_halt || take_irq);

  // ---------------------------------------------------------------------------
  // Head decision
  // ---------------------------------------------------------------------------
  logic head_active;           // slot 0 is decided this cycle (no asynchronous event)
  logic ser_ready;             // the serializing head may retire now
  logic head_retire;

  assign head_active = run && occupied[0] && !async_take && hf_done;
  // An execute trigger is taken before the instruction executes: without waiting for its
  // completion (an instruction in flight is dropped by the flush)
  logic head_trig;
  assign head_trig = run && occupied[0] && !async_take && win_static[0].trig != TRIG_NONE;

  always_comb begin
    ser_ready = 1'b1;
    if (is_wfi) begin
      ser_ready = wfi_ok && (wfi_wakeup || debug_mode || debug_step);
    end else if (is_fence) begin
      ser_ready = sq_empty;
    end else if (is_fence_i) begin
      ser_ready = clean_done;
    end else if (is_xret) begin
      ser_ready = xret_ok;
    end else if (is_ecall || is_ebreak) begin
      ser_ready = 1'b0;
    end
  end

  assign head_retire = head_active && !slot_exc[0] && !hf_ov && (!slot_ser[0] || ser_ready);

  // ---------------------------------------------------------------------------
  // Retire prefix: slots behind a serializing head, or while stepping, do not retire
  // ---------------------------------------------------------------------------
  always_comb begin
    retire = '0;
    retire[0] = head_retire;
    for (int unsigned j = 1; j < W; j++) begin
      retire[j] = retire[j-1] && slot_plain[j] && !slot_ser[0] && !debug_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Event
  // ---------------------------------------------------------------------------
  function automatic logic [4:0] ecall_code(priv_e p);
    if (p == PRIV_U) begin
      return 5'(EXC_ECALL_U);
    end else if (p == PRIV_S) begin
      return 5'(EXC_ECALL_S);
    end
    return 5'(EXC_ECALL_M);
  endfunction

  always_comb begin
    event_o = '0;
    event_o.kind = EV_REFETCH;
    event_o.tval_sel = TVAL_ZERO;
    event_o.xret_op = h_sys;
    if (async_take) begin
      // Before the head: nothing retires
      event_o.valid = 1'b1;
      if (take_step || take_halt) begin
        event_o.kind = EV_DEBUG;
        if (take_step) begin
          event_o.cause = 5'(DBG_CAUSE_STEP);
        end else begin
          event_o.cause = reset_halt ? 5'(DBG_CAUSE_RESETHALT) : 5'(DBG_CAUSE_HALTREQ);
        end
      end else begin
        event_o.kind = EV_TRAP;
        event_o.irq = 1'b1;
        event_o.cause = irq_cause;
      end
    end else if (head_trig) begin
      // Execute trigger: before every other exception of the instruction
      event_o.valid = 1'b1;
      if (win_static[0].trig == TRIG_DEBUG) begin
        event_o.kind = EV_DEBUG;
        event_o.cause = 5'(DBG_CAUSE_TRIGGER);
      end else begin
        event_o.kind = EV_TRAP;
        event_o.cause = 5'(EXC_BREAKPOINT);
        event_o.tval_sel = TVAL_PC;
      end
    end else if (head_active && win_flags[0].exc && !early && hf_code == EXC_TRIGGER_DEBUG) begin
      // Load or store trigger with the debug-mode action
      event_o.valid = 1'b1;
      event_o.kind = EV_DEBUG;
      event_o.cause = 5'(DBG_CAUSE_TRIGGER);
    end else if (head_active && slot_exc[0] && !is_ecall && !is_ebreak) begin
      event_o.valid = 1'b1;
      event_o.kind = EV_TRAP;
      if (early) begin
        event_o.cause = 5'(h_exc.code);
        if (h_exc.code == EXC_INSN_ACCESS || h_exc.code == EXC_INSN_PAGE_FAULT) begin
          event_o.tval_sel = h_exc.second_parcel ? TVAL_PC_INC : TVAL_PC;
        end else if (h_exc.code == EXC_ILLEGAL_INSN) begin
          event_o.tval_sel = TVAL_INSN;
        end
      end else begin
        event_o.cause = 5'(hf_code);
        event_o.tval_sel = (hf_code == EXC_ILLEGAL_INSN) ? TVAL_INSN : TVAL_REG;
      end
    end else if (head_active && hf_ov) begin
      // Ordering violation: flush and refetch from the load
      event_o.valid = 1'b1;
      event_o.kind = EV_REFETCH;
      event_o.order_violation = 1'b1;
    end else if (head_active && is_ecall) begin
      event_o.valid = 1'b1;
      event_o.kind = EV_TRAP;
      event_o.cause = ecall_code(priv);
    end else if (head_active && is_ebreak) begin
      event_o.valid = 1'b1;
      if (ebreak_debug) begin
        event_o.kind = EV_DEBUG;
        event_o.cause = 5'(DBG_CAUSE_EBREAK);
      end else begin
        event_o.kind = EV_TRAP;
        event_o.cause = 5'(EXC_BREAKPOINT);
        event_o.tval_sel = TVAL_PC;
      end
    end else if (head_active && ((is_xret && !xret_ok) || (is_wfi && !wfi_ok))) begin
      event_o.valid = 1'b1;
      event_o.kind = EV_TRAP;
      event_o.cause = 5'(EXC_ILLEGAL_INSN);
      event_o.tval_sel = TVAL_INSN;
    end else if (head_retire && slot_ser[0]) begin
      // The serializing head retires; the event follows it at the next pc
      event_o.valid = 1'b1;
      event_o.use_next = 1'b1;
      if (is_xret) begin
        event_o.kind = EV_XRET;
      end else if (is_fence_i) begin
        event_o.kind = EV_REFETCH;
        event_o.fence_i = 1'b1;
      end else if (debug_step) begin
        event_o.kind = EV_DEBUG;
        event_o.cause = 5'(DBG_CAUSE_STEP);
      end else if (is_wfi && debug_req) begin
        event_o.kind = EV_DEBUG;
        event_o.cause = 5'(DBG_CAUSE_HALTREQ);
      end else if (is_wfi && irq_pending) begin
        event_o.kind = EV_TRAP;
        event_o.irq = 1'b1;
        event_o.cause = irq_cause;
      end else begin
        event_o.kind = EV_REFETCH;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wait states and single step
  // ---------------------------------------------------------------------------
  assign wfi_wait = run && occupied[0] && is_wfi && wfi_ok && !async_take && !head_trig;

  // fence.i: once the store queue has drained, ask the D-cache to write back every dirty
  // line; the fence.i retires after the clean is done
  assign clean_start = head_active && is_fence_i && !clean_req && !clean_done && sq_empty &&
      !head_trig;

  // While stepping, one instruction retires or traps (or an xRET or a fence.i refetch is
  // taken); the step entry is then taken before the next head. A debug entry ends it.
  assign stepped_set = debug_step && (head_retire ||
      (event_o.valid && event_o.kind == EV_TRAP && !event_o.irq));
  assign stepped_clear = !debug_step || (event_o.valid && event_o.kind == EV_DEBUG);

endmodule
