// wh_model: checking API of the reference model, used by the top-level scoreboard
// (lockstep with the commit trace) and by the standalone harness wh_model_run.
// Lockstep use, per trace cycle in program order:
//   step_check(rec, err) for each retired slot: the model executes its next
//     instruction and compares pc, instruction, privilege, the destination (its class,
//     x or f, and number) and the write data (all 64 bits of an FP register);
//   take_trap(trap, err) for a trap record: an exception must be what the model's
//     next instruction raises (cause, tval, epc, target mode); an interrupt is taken
//     at this point after checking that it is pending and enabled; a debug entry is
//     checked against dcsr and taken.
// set_irq() must be called with the interrupt input levels every core cycle (or at
// each change), set_time() with the bench's mtime. An empty error string is a match.
// After a mismatch the model's state is not defined; the scoreboard stops there.
class wh_model;
  wh_model_hart hart;
  // Retired instructions an interrupt may stay pending (at stable input levels) and
  // enabled before the core must have taken it.
  int unsigned  irq_take_limit = 512;
  longint unsigned n_retired;
  longint unsigned n_traps;
  protected int unsigned irq_pending_count;

  function new();
    hart = new();
    n_retired = 0;
    n_traps = 0;
    irq_pending_count = 0;
  endfunction

  function void reset(bit [63:0] boot_addr, bit [63:0] hart_id);
    hart.reset(boot_addr, hart_id);
    n_retired = 0;
    n_traps = 0;
    irq_pending_count = 0;
  endfunction

  // Loads a program image (objcopy -O verilog). Returns bytes loaded or -1.
  function int load_hex(string path, output string error);
    return hart.mem.load_hex(path, error);
  endfunction

  function void set_irq(bit m_ext, bit s_ext, bit m_timer, bit m_soft);
    hart.csr.set_irq(m_ext, s_ext, m_timer, m_soft);
  endfunction

  function void set_time(bit [63:0] mtime);
    hart.csr.mtime = mtime;
    hart.csr.mtime_valid = 1'b1;
  endfunction

  function void set_debug_addresses(bit [63:0] halt_addr, bit [63:0] exception_addr);
    hart.dm_halt_addr = halt_addr;
    hart.dm_exception_addr = exception_addr;
  endfunction

  // Physical range answering with a bus error (the AXI agent's error injection).
  function void add_access_fault_region(bit [63:0] base, bit [63:0] size);
    hart.mmu.add_access_fault_region(base, size);
  endfunction

  // The next access of a physical range answers with a bus error, once (a transient
  // error the AXI agent has just injected on a read of that range).
  function void add_access_fault_once(bit [63:0] base, bit [63:0] size);
    hart.mmu.add_access_fault_once(base, size);
  endfunction

  // Direct memory access for the bench (initial images, the debug module's code in
  // the I/O region, checks at the end of a test). Not a program access: no
  // translation, no finisher, no reservation effect.
  function void write_mem(bit [63:0] paddr, bit [63:0] data, int unsigned size);
    hart.mem.write(paddr, data, size);
  endfunction

  function bit [63:0] read_mem(bit [63:0] paddr, int unsigned size);
    return hart.mem.read(paddr, size);
  endfunction

  function bit finished();
    return hart.is_finished();
  endfunction

  function bit finish_pass();
    return hart.finished_with_pass();
  endfunction

  function bit [15:0] finish_code();
    return hart.get_finish_code();
  endfunction

  function bit [63:0] get_pc();
    return hart.pc;
  endfunction

  function bit [63:0] get_xreg(bit [4:0] i);
    return hart.x[i];
  endfunction

  function bit [63:0] get_freg(bit [4:0] i);
    return hart.f[i];
  endfunction

  function bit [1:0] get_priv();
    return hart.csr.priv;
  endfunction

  static function string exc_string(wh_exc_t e, bit [63:0] epc);
    if (e.debug_trigger) return $sformatf("a trigger's debug entry at 0x%016h", epc);
    if (e.debug_ebreak) return $sformatf("an ebreak debug entry at 0x%016h", epc);
    if (e.unknown) return $sformatf("an exception at 0x%016h (I/O fetch, bits unknown)", epc);
    return $sformatf("exception cause 0x%0h tval 0x%016h at 0x%016h", e.cause, e.tval, epc);
  endfunction

  // ---------------------------------------------------------------------------
  // Lockstep checking
  // ---------------------------------------------------------------------------
  function wh_commit_rec step_check(wh_commit_rec core_rec, output string error);
    wh_commit_rec m;
    wh_exc_t      e;
    error = "";
    hart.lockstep = 1'b1;
    hart.hint = core_rec;
    hart.notes.delete();
    hart.execute(m, e);
    hart.hint = null;
    if (e.exc || e.debug_ebreak || e.debug_trigger) begin
      error = $sformatf("core retired [%s] but the model raises %s", core_rec.to_log_line(),
                        exc_string(e, m.pc));
      if (e.debug_trigger) hart.enter_debug(DCAUSE_TRIGGER);
      else if (e.debug_ebreak) hart.enter_debug(DCAUSE_EBREAK);
      else if (!e.unknown) hart.take_trap(1'b0, e.cause, e.tval);
      return m;
    end
    if (core_rec.pc != m.pc) add(error, $sformatf("pc 0x%016h, model 0x%016h", core_rec.pc, m.pc));
    if (core_rec.insn != m.insn) begin
      add(error, $sformatf("insn 0x%08h, model 0x%08h", core_rec.insn, m.insn));
    end
    if (core_rec.priv != m.priv)
      add(error, $sformatf("priv %0d, model %0d", core_rec.priv, m.priv));
    if (core_rec.rd_valid != m.rd_valid) begin
      add(error, $sformatf(
          "rd_valid %0d, model %0d (%s)",
          core_rec.rd_valid,
          m.rd_valid,
          m.rd_valid ? m.rd_desc() : core_rec.rd_desc()
          ));
    end else if (m.rd_valid) begin
      if (core_rec.rd_fp != m.rd_fp || core_rec.rd != m.rd) begin
        add(error, $sformatf("rd %s, model %s", core_rec.rd_desc(), m.rd_desc()));
      end
      if (core_rec.rd_data != m.rd_data) begin
        add(error, $sformatf(
            "rd data of %s 0x%016h, model 0x%016h", m.rd_desc(), core_rec.rd_data, m.rd_data));
      end
    end
    foreach (hart.notes[i]) add(error, hart.notes[i]);
    if (error != "")
      error = {
        error, $sformatf(" [core: %s] [model: %s]", core_rec.to_log_line(), m.to_log_line())
      };
    n_retired++;
    check_irq_latency(error);
    return m;
  endfunction

  protected static function void add(inout string error, input string s);
    if (error == "") error = s;
    else error = {error, "; ", s};
  endfunction

  // An interrupt that stays pending and enabled must be taken within irq_take_limit
  // retired instructions. The bus-error interrupt is excluded (its pending state is
  // the core's).
  protected function void check_irq_latency(inout string error);
    bit [63:0] t;
    t = hart.csr.irq_takeable(hart.csr.mip_value(hart.csr.irq_levels_all()));
    t[IRQ_MBEI] = 1'b0;
    if (t == 64'd0) begin
      irq_pending_count = 0;
      return;
    end
    irq_pending_count++;
    if (irq_pending_count > irq_take_limit) begin
      add(error, $sformatf(
          "interrupts 0x%0h pending and enabled for %0d instructions, not taken",
          t,
          irq_pending_count
          ));
      irq_pending_count = 0;
    end
  endfunction

  function wh_trap_rec take_trap(wh_trap_rec core_trap, output string error);
    wh_trap_rec m;
    error = "";
    hart.lockstep = 1'b1;
    hart.hint = null;
    if (core_trap.debug && hart.csr.debug_mode) m = check_debug_mode_trap(core_trap, error);
    else if (core_trap.debug) m = check_debug_entry(core_trap, error);
    else if (core_trap.interrupt) m = check_interrupt(core_trap, error);
    else m = check_exception(core_trap, error);
    if (error != "") begin
      error = {error, $sformatf(" [core: %s] [model: %s]", core_trap.to_string(), m.to_string())};
    end
    n_traps++;
    return m;
  endfunction

  protected function wh_trap_rec check_exception(wh_trap_rec core_trap, inout string error);
    wh_trap_rec   m;
    wh_commit_rec r;
    wh_exc_t      e;
    bit [63:0]    epc;
    m = new();
    epc = hart.pc;
    m.epc = epc;
    if (hart.csr.debug_mode) add(error, "a trap in debug mode is reported without the debug flag");
    m.priv = hart.csr.debug_mode ? PRV_M : hart.csr.trap_target(1'b0, core_trap.cause);
    hart.execute(r, e);
    if (e.debug_trigger) begin
      add(error, "core raises an exception but a trigger of the model enters debug mode");
      m.debug = 1'b1;
      m.cause = {61'd0, DCAUSE_TRIGGER};
      hart.enter_debug(DCAUSE_TRIGGER);
      return m;
    end
    if (!e.exc && !e.debug_ebreak) begin
      add(error, $sformatf("core raises an exception but the model retires [%s]", r.to_log_line()));
      return m;
    end
    if (e.debug_ebreak) begin
      add(error, "core raises an exception but the model enters debug mode on ebreak");
      m.debug = 1'b1;
      m.cause = {61'd0, DCAUSE_EBREAK};
      hart.enter_debug(DCAUSE_EBREAK);
      return m;
    end
    if (e.unknown) begin
      // Code fetched from the I/O region without its bits: the core's cause stands.
      e.cause = core_trap.cause;
      e.tval = core_trap.tval;
    end
    m.cause = e.cause;
    m.tval = e.tval;
    m.priv = hart.csr.debug_mode ? PRV_M : hart.csr.trap_target(1'b0, e.cause);
    compare_trap(core_trap, m, error);
    hart.take_trap(1'b0, e.cause, e.tval);
    return m;
  endfunction

  protected static function void compare_trap(wh_trap_rec c, wh_trap_rec m, inout string error);
    if (c.interrupt != m.interrupt) begin
      add(error, $sformatf("interrupt flag %0d, model %0d", c.interrupt, m.interrupt));
    end
    if (c.cause != m.cause) add(error, $sformatf("cause 0x%0h, model 0x%0h", c.cause, m.cause));
    if (c.tval != m.tval) add(error, $sformatf("tval 0x%016h, model 0x%016h", c.tval, m.tval));
    if (c.epc != m.epc) add(error, $sformatf("epc 0x%016h, model 0x%016h", c.epc, m.epc));
    if (c.priv != m.priv) add(error, $sformatf("trap priv %0d, model %0d", c.priv, m.priv));
  endfunction

  // The core takes an interrupt here: it must be pending (an input level seen within
  // the synchronizer history, a software-set bit, or the bus-error interrupt, whose
  // pending state is the core's) and enabled in the current mode.
  protected function wh_trap_rec check_interrupt(wh_trap_rec core_trap, inout string error);
    wh_trap_rec m;
    bit [63:0]  code;
    bit [63:0]  pend;
    bit [63:0]  one;
    m = new();
    code = {1'b0, core_trap.cause[62:0]};
    m.interrupt = 1'b1;
    m.cause = core_trap.cause;
    m.epc = hart.pc;
    m.tval = 64'd0;
    m.priv = hart.csr.trap_target(1'b1, code);
    if (!core_trap.cause[63]) add(error, "interrupt record with mcause bit 63 clear");
    if (code > 64'd63 ||
        !(int'(code) inside {IRQ_SSI, IRQ_MSI, IRQ_STI, IRQ_MTI, IRQ_SEI, IRQ_MEI, IRQ_LCOFI,
                             IRQ_MBEI})) begin
      add(error, $sformatf("interrupt %0d is not implemented", code));
      return m;
    end
    // LCOFIP is set by counter overflows, which the model does not predict: the core's
    // interrupt 13 is taken as the hardware's setting of the bit.
    if (int'(code) == IRQ_LCOFI) hart.csr.mip_sw[IRQ_LCOFI] = 1'b1;
    pend = hart.csr.mip_value(hart.csr.irq_levels_any());
    if (!pend[code[5:0]] && int'(code) != IRQ_MBEI) begin
      add(error, $sformatf("interrupt %0d taken but not pending (mip 0x%0h)", code, pend));
    end
    one = 64'd1 << code[5:0];
    if (hart.csr.irq_takeable(one) == 64'd0) begin
      add(error, $sformatf(
          "interrupt %0d taken but not enabled: priv %0d mstatus 0x%016h",
          code,
          hart.csr.priv,
          hart.csr.mstatus
          ));
      add(error, $sformatf(
          "mie 0x%0h mideleg 0x%0h debug mode %0d dcsr 0x%0h",
          hart.csr.mie,
          hart.csr.mideleg,
          hart.csr.debug_mode,
          hart.csr.dcsr
          ));
    end
    compare_trap(core_trap, m, error);
    if (int'(code) == IRQ_MBEI) hart.csr.mwhbuserr[0] = 1'b1;
    hart.take_trap(1'b1, code, 64'd0);
    irq_pending_count = 0;
    return m;
  endfunction

  // Debug-mode entry from normal execution. The record's cause is the dcsr.cause
  // value; 0 lets the model infer it (an ebreak that dcsr sends to debug mode, else
  // step if dcsr.step is set, else halt request).
  protected function wh_trap_rec check_debug_entry(wh_trap_rec core_trap, inout string error);
    wh_trap_rec m;
    bit [2:0]   dcause;
    bit         is_ebreak;
    m = new();
    m.debug = 1'b1;
    m.epc = hart.pc;
    m.priv = PRV_M;
    is_ebreak = hart.next_is_ebreak() && hart.csr.ebreak_enters_debug();
    dcause = core_trap.cause[2:0];
    if (dcause == 3'd0) begin
      if (is_ebreak) dcause = DCAUSE_EBREAK;
      else if (hart.csr.dcsr[wh_model_csr::DCSR_STEP]) dcause = DCAUSE_STEP;
      else dcause = DCAUSE_HALTREQ;
      m.cause = 64'd0;
    end else begin
      m.cause = {61'd0, dcause};
    end
    if (core_trap.cause > 64'd7) add(error, "debug entry cause is not a dcsr.cause value");
    case (dcause)
      DCAUSE_EBREAK: begin
        if (!is_ebreak) begin
          add(error, {
              "debug entry by ebreak, but the next instruction is not an ebreak",
              " that dcsr.ebreakm/s/u sends to debug mode"
              });
        end
      end
      DCAUSE_STEP: begin
        if (!hart.csr.dcsr[wh_model_csr::DCSR_STEP]) begin
          add(error, "debug entry by single step with dcsr.step clear");
        end
      end
      DCAUSE_HALTREQ: ;
      DCAUSE_RESETHALT: begin
        // A halt request taken before any instruction has retired since reset.
        if (n_retired != 0) begin
          add(error, $sformatf(
              "debug entry cause 5 (reset halt) after %0d retired instructions", n_retired));
        end
      end
      DCAUSE_TRIGGER: begin
        // The next instruction must fire an action-1 trigger before it does anything.
        wh_commit_rec r;
        wh_exc_t      e;
        hart.execute(r, e);
        if (!e.debug_trigger) begin
          add(error, {
              "debug entry by a trigger, but no trigger with action 1 fires on",
              " the next instruction"
              });
        end
      end
      default: begin
        add(error, $sformatf("debug entry cause %0d is not a cause the core produces", dcause));
      end
    endcase
    compare_trap(core_trap, m, error);
    hart.enter_debug(dcause);
    return m;
  endfunction

  // A trap of debug-module code: an exception goes to the debug exception address and
  // an ebreak back to the halt address, without writing any CSR. Code in the I/O
  // region whose bits the model does not have is taken on trust: a cause of 3
  // (breakpoint) or 1 (the dcsr.cause of ebreak) counts as an ebreak.
  protected function wh_trap_rec check_debug_mode_trap(wh_trap_rec core_trap, inout string error);
    wh_trap_rec   m;
    wh_commit_rec r;
    wh_exc_t      e;
    m = new();
    m.debug = 1'b1;
    m.epc = hart.pc;
    m.priv = PRV_M;
    m.cause = core_trap.cause;
    m.tval = core_trap.tval;
    hart.execute(r, e);
    if (!e.exc && !e.debug_ebreak) begin
      add(error, $sformatf("core traps in debug mode but the model retires [%s]", r.to_log_line()));
      return m;
    end
    if (e.unknown) begin
      e.debug_ebreak = (core_trap.cause == 64'd3 || core_trap.cause == 64'd1);
      e.cause = core_trap.cause;
    end
    if (e.debug_ebreak) begin
      hart.enter_debug(DCAUSE_EBREAK);
    end else begin
      m.cause = e.cause;
      m.tval = e.tval;
      if (core_trap.cause != m.cause) begin
        add(error, $sformatf("cause 0x%0h, model 0x%0h", core_trap.cause, m.cause));
      end
      hart.take_trap(1'b0, e.cause, e.tval);
    end
    if (core_trap.epc != m.epc) begin
      add(error, $sformatf("epc 0x%016h, model 0x%016h", core_trap.epc, m.epc));
    end
    if (core_trap.priv != PRV_M) add(error, $sformatf("trap priv %0d, model 3", core_trap.priv));
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Standalone execution
  // ---------------------------------------------------------------------------
  // Executes the next instruction, or takes the highest-priority pending and enabled
  // interrupt. Exactly one of rec and trap is returned non-null.
  function void step(output wh_commit_rec rec, output wh_trap_rec trap);
    wh_commit_rec r;
    wh_exc_t      e;
    int           irq;
    rec = null;
    trap = null;
    hart.lockstep = 1'b0;
    hart.hint = null;
    irq = hart.csr.select_irq();
    if (irq >= 0) begin
      trap = new();
      trap.interrupt = 1'b1;
      trap.cause = {1'b1, 63'(irq)};
      trap.epc = hart.pc;
      trap.priv = hart.csr.trap_target(1'b1, 64'(irq));
      hart.take_trap(1'b1, 64'(irq), 64'd0);
      n_traps++;
      return;
    end
    hart.execute(r, e);
    if (e.debug_ebreak || e.debug_trigger) begin
      trap = new();
      trap.debug = 1'b1;
      trap.cause = {61'd0, e.debug_trigger ? DCAUSE_TRIGGER : DCAUSE_EBREAK};
      trap.epc = r.pc;
      trap.priv = PRV_M;
      hart.enter_debug(e.debug_trigger ? DCAUSE_TRIGGER : DCAUSE_EBREAK);
      n_traps++;
      return;
    end
    if (e.exc) begin
      trap = new();
      trap.debug = hart.csr.debug_mode;
      trap.cause = e.cause;
      trap.tval = e.tval;
      trap.epc = r.pc;
      trap.priv = hart.csr.debug_mode ? PRV_M : hart.csr.trap_target(1'b0, e.cause);
      hart.take_trap(1'b0, e.cause, e.tval);
      n_traps++;
      return;
    end
    rec = r;
    n_retired++;
  endfunction
endclass
