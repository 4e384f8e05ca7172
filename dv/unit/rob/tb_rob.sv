// Unit test of wh_rob (reorder buffer, commit, trap stage, trace) against a cycle model
// written from the ROB chapter of the specification.
//
// The bench plays dispatch, execute and the LSU (random completion order and latency on
// the ten sources, FP operations with exception flags, FP loads and stores, exceptions with
// trap values, ordering violations, I/O and head-only accesses, branch kills), the FTQ, the
// integer and FP register files, the D-cache clean and I-cache
// invalidation handshakes, and a trap and CSR unit stub (privilege, interrupts, halt
// requests, single step, TSR/TW, ebreak to debug, redirect targets). Every cycle the
// model decides, from the state it has delivered to the ROB, which slots retire and which
// event is taken, and checks: every commit slot (order, index, destinations, freed
// register, load/store indices), head / head_valid, tail and free_count, the trap-stage
// event on wh_trap_if, the FP flags and FS dirty mark of the commit cycle, the flush two
// cycles after the commit cycle, the trace record (pcs, instructions, register class and
// read-back write data, trap fields), FTQ release, the fence.i clean request, wfi_wait and
// the performance events. Traffic runs in phases of fixed
// probabilities from a fixed seed; the test fails if the run did not reach each kind of
// event it is meant to cover.
module tb_rob;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rob_pkg::*;
  import tb_common_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned N = CFG.rob_entries;
  localparam int unsigned NFTQ = CFG.ftq_entries;
  localparam int unsigned NPREG = 128;
  localparam int unsigned TRAFFIC_CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 2500;
  localparam int unsigned WATCHDOG_CYCLES = 80000;
  localparam int unsigned STALL_LIMIT = 3000;
  localparam longint unsigned SEED = 64'h0B0B_5EED_0000_0006;
  localparam vaddr_t DM_HALT = 64'h0000_0000_0000_0800;
  localparam vaddr_t DM_EXC = 64'h0000_0000_0000_0808;


  // ---------------------------------------------------------------------------
  // DUT and interfaces
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  wh_rob_alloc_if #(.WIDTH(W)) alloc ();
  wh_complete_if complete ();
  wh_commit_if #(.WIDTH(W)) commit ();
  wh_branch_if branch ();
  wh_flush_if flush ();
  wh_ftq_read_if #(.N(W)) ftq ();
  wh_trap_if trap ();
  wh_trace_if #(.WIDTH(W)) trace ();
  wh_prf_read_if #(.N(W)) prf ();
  wh_perf_if perf ();

  wh_rob #(
      .CFG(CFG)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc),
      .complete(complete),
      .commit  (commit),
      .branch  (branch),
      .flush   (flush),
      .ftq     (ftq),
      .trap    (trap),
      .trace   (trace),
      .prf     (prf),
      .perf    (perf)
  );

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  typedef enum int {
    K_ALU,
    K_BRU,
    K_MUL,
    K_LOAD,
    K_STORE,
    K_AMO,
    K_CSR,
    K_SYS,
    K_FP
  } kind_e;

  typedef struct {
    int unsigned id;
    rob_idx_t idx;
    rob_ptr_t ptr;
    kind_e kind;
    rob_entry_t e;
    vaddr_t pc;
    int alloc_cycle;
    int done_cycle;        // -1 while not done as the ROB sees it
    int comp_at;           // earliest completion cycle
    int head_since;        // first cycle seen at the head (head-only accesses), -1
    bit io;                // I/O access performed at the head
    bit io_pre_sent;       // store: store-pipe completion with is_io sent
    bit exec_exc;          // completion will carry / carried an exception
    exc_code_e exec_code;
    xlen_t exec_tval;
    bit exc_seen;          // exception delivered
    bit ov;                // ordering violation delivered
    bit mispredict;        // branch: kill with its completion
    xlen_t data;
    bit fp_insn;           // an F or D instruction (registers chapter's retirement count)
    fflags_t fflags;       // flags its completion carries
    fflags_t fflags_seen;  // flags delivered to the ROB
  } inst_t;

  // Model event
  typedef struct {
    bit valid;
    ev_kind_e kind;
    bit irq;
    logic [4:0] cause;
    xlen_t tval;
    vaddr_t pc;            // epc, dpc or refetch pc
    bit fence_i;
    sys_op_e xret_op;
    bit ov;
    bit after_wfi;
  } mev_t;

  typedef struct {
    int unsigned n;
    vaddr_t pc[W];
    insn_t insn[W];
    bit rd_valid[W];
    bit rd_fp[W];
    areg_t rd[W];
    xlen_t data[W];
    priv_e priv;
    bit trap_valid;
    bit trap_irq;
    bit trap_debug;
    xlen_t trap_cause;
    xlen_t trap_tval;
    vaddr_t trap_epc;
    priv_e trap_priv;
  } trace_rec_t;

  longint unsigned rng;
  int cycle;
  inst_t q[$];                     // in flight, program order
  int unsigned next_id;
  rob_ptr_t m_tail;
  rob_state_e m_state;
  bit m_stepped;
  // A CSR, AMO, load or store head has been published (head_valid) and may have been
  // started at the head: from then on it is not interruptible. Before that, a pending
  // interrupt or halt request withholds it.
  bit m_head_offered;
  bit m_head_valid_now;
  bit m_head_csr_now;
  bit m_clean_req;
  bit m_clean_done;
  bit m_inval_wait;
  mev_t ev_pend;                   // event of the previous cycle (its X1 is now)
  mev_t ev_flush;                  // event whose flush is now
  trace_rec_t tr_pipe[$];          // expected trace records, oldest first
  xlen_t prf_value[NPREG];         // integer file
  xlen_t prf_fp_value[NPREG];      // FP file (the other file holds the inverse value)
  bit preg_busy[NPREG];
  int preg_free_at[NPREG];         // released after the trace read of its retirement
  vaddr_t ftq_pc[NFTQ];
  int unsigned ftq_head;
  int unsigned ftq_tail;
  int unsigned ftq_count;
  int unsigned cur_off;            // parcel offset in the current block (8 = none)
  bit stop_traffic;
  int last_progress;

  // Stub of the trap and CSR unit
  priv_e s_priv;
  priv_e s_saved_prv;
  bit s_dmode;
  bit s_tsr;
  bit s_tw;
  bit s_ebd;
  bit s_step_en;
  bit s_irq_on;
  logic [4:0] s_irq_cause;
  bit s_dreq_on;
  bit s_wfi_wake;
  bit s_sq_empty;
  priv_e s_xret_priv;
  vaddr_t s_xret_pc;
  int clean_timer;
  int inval_timer;

  // Phase knobs (percent)
  int unsigned p_disp;
  int unsigned p_comp;
  int unsigned p_early_exc;
  int unsigned p_exec_exc;
  int unsigned p_sys;
  int unsigned p_csr;
  int unsigned p_io;
  int unsigned p_mispredict;
  int unsigned p_ov;
  int unsigned p_irq;
  int unsigned p_dreq;
  int unsigned max_lat;
  int unsigned p_newblk;
  int unsigned p_fp;               // FP operations, and FP among loads and stores

  // Coverage counters
  int unsigned n_retired;
  int unsigned n_burst;            // cycles retiring W instructions
  int unsigned n_exc;
  int unsigned n_irq;
  int unsigned n_irq_after_wfi;
  int unsigned n_debug;
  int unsigned n_step;
  int unsigned n_trig;             // events of execute, load or store triggers
  int unsigned n_reset_halt;       // halt requests taken before the first retirement
  bit m_retired_any;               // an instruction has retired since reset
  int unsigned m_removed_prev;     // entries removed without retiring last cycle
  int unsigned m_dispatched_prev;  // entries dispatched last cycle
  bit m_recov_q;                   // recovery continues into this cycle (top-down slots)
  bit m_recovery_prev;             // last cycle was a recovery cycle
  bit m_head_mem_prev;             // last cycle's head was an incomplete load or store
  int unsigned n_xret;
  int unsigned n_refetch;
  int unsigned n_ov;
  int unsigned n_fence_i;
  int unsigned n_kill;
  int unsigned n_illegal_sys;
  int unsigned n_tval_reg;
  int unsigned n_pair_tail_split;  // a pair tail retired in a later cycle than its head
  int unsigned n_full;
  int unsigned n_fp_retired;       // F and D instructions retired
  int unsigned n_fp_accrue;        // commit cycles with FP flags
  int unsigned n_fp_lost;          // FP instructions with flags removed or trapped
  int unsigned n_fp_trace;         // FP register values read back for the trace

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit chance(int unsigned pct);
    return rng_chance(rng, pct);
  endfunction

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return rng_range(rng, lo, hi);
  endfunction

  function automatic bit is_done(inst_t x);
    return x.done_cycle >= 0 && x.done_cycle < cycle;
  endfunction

  function automatic bit is_ser(inst_t x);
    return x.e.serialize || x.e.fu == FU_SYS || x.e.fu == FU_CSR;
  endfunction

  function automatic bit head_only(inst_t x);
    return x.kind == K_CSR || x.kind == K_AMO || (x.io && x.kind == K_LOAD) ||
        (x.io && x.kind == K_STORE && x.io_pre_sent);
  endfunction

  function automatic vaddr_t next_pc(inst_t x);
    return x.pc + (x.e.is_rvc ? 64'd2 : 64'd4);
  endfunction

  function automatic xlen_t target_of(bit is_trap, bit irq, logic [4:0] cause, bit dbg);
    if (dbg) return DM_HALT;
    if (is_trap && s_dmode) return DM_EXC;
    return 64'h0000_0001_0000_0000 | (64'(cause) << 2) | (64'(irq) << 8);
  endfunction

  function automatic int unsigned ftq_dist(int unsigned from, int unsigned to);
    return (to >= from) ? to - from : to + NFTQ - from;
  endfunction

  task automatic fail(string msg);
    tb_fail($sformatf("cycle %0d: %s", cycle, msg));
  endtask

  // A pending-and-enabled interrupt or a halt request also wakes a wfi
  function automatic bit wfi_wake_now();
    return s_wfi_wake || s_irq_on || s_dreq_on;
  endfunction

  function automatic mev_t mev_none();
    mev_t e;
    e.valid = 1'b0;
    e.kind = EV_REFETCH;
    e.irq = 1'b0;
    e.cause = '0;
    e.tval = '0;
    e.pc = '0;
    e.fence_i = 1'b0;
    e.xret_op = SYS_FENCE;
    e.ov = 1'b0;
    e.after_wfi = 1'b0;
    return e;
  endfunction

  function automatic trace_rec_t rec_none();
    trace_rec_t r;
    r.n = 0;
    for (int unsigned j = 0; j < W; j++) begin
      r.pc[j] = '0;
      r.insn[j] = '0;
      r.rd_valid[j] = 1'b0;
      r.rd_fp[j] = 1'b0;
      r.rd[j] = '0;
      r.data[j] = '0;
    end
    r.priv = PRIV_M;
    r.trap_valid = 1'b0;
    r.trap_irq = 1'b0;
    r.trap_debug = 1'b0;
    r.trap_cause = '0;
    r.trap_tval = '0;
    r.trap_epc = '0;
    r.trap_priv = PRIV_M;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Model decision of the commit cycle (from the specification's retire rule and head
  // cases). Uses only what has been delivered to the ROB before this cycle.
  // ---------------------------------------------------------------------------
  function automatic void model_decide(output int unsigned nret, output mev_t ev,
                                       output bit clean_start, output bit wfi_wait_o,
                                       output bit stepped_set, output bit stepped_clear);
    inst_t h;
    bit occ0, done0, exc0, ser0, early, early_ecall, early_break, is_sys;
    bit is_ecall, is_ebreak, is_xret, is_wfi, is_fence, is_fence_i, xret_ok, wfi_ok;
    bit intr_ok, take_step, take_halt, take_irq, async_take, head_active, ser_ready;
    bit head_retire, debug_step;
    nret = 0;
    ev = mev_none();
    clean_start = 1'b0;
    wfi_wait_o = 1'b0;
    debug_step = s_step_en && !s_dmode;
    stepped_set = 1'b0;
    stepped_clear = !debug_step;
    if (m_state != ROB_RUN || q.size() == 0) return;
    h = q[0];
    occ0 = 1'b1;
    done0 = is_done(h);
    early = h.e.exc.valid;
    exc0 = early || (done0 && h.exc_seen);
    ser0 = is_ser(h);
    early_ecall = early && h.e.exc.code inside {EXC_ECALL_U, EXC_ECALL_S, EXC_ECALL_M};
    early_break = early && h.e.exc.code == EXC_BREAKPOINT;
    is_sys = h.e.fu == FU_SYS && !early;
    is_ecall = (is_sys && h.e.op.sys == SYS_ECALL) || early_ecall;
    is_ebreak = (is_sys && h.e.op.sys == SYS_EBREAK) || early_break;
    is_xret = is_sys && h.e.op.sys inside {SYS_MRET, SYS_SRET, SYS_DRET};
    is_wfi = is_sys && h.e.op.sys == SYS_WFI;
    is_fence = is_sys && h.e.op.sys == SYS_FENCE;
    is_fence_i = is_sys && h.e.op.sys == SYS_FENCE_I;
    case (h.e.op.sys)
      SYS_MRET: xret_ok = s_priv == PRIV_M;
      SYS_SRET: xret_ok = s_priv == PRIV_M || (s_priv == PRIV_S && !s_tsr);
      default:  xret_ok = s_dmode;
    endcase
    wfi_ok = s_dmode || s_priv == PRIV_M || (s_priv == PRIV_S && !s_tw);
    intr_ok = !(h.e.fu inside {FU_CSR, FU_AMO, FU_LOAD, FU_STORE} && m_head_offered) &&
        !is_wfi && !(is_fence_i && m_clean_req);
    take_step = debug_step && m_stepped;
    take_halt = (s_dreq_on && !s_dmode) && intr_ok;
    take_irq = (s_irq_on && !s_dmode && !debug_step) && intr_ok;
    async_take = occ0 && (take_step || take_halt || take_irq);
    head_active = !async_take && done0;
    ser_ready = 1'b1;
    if (is_wfi) ser_ready = wfi_ok && (wfi_wake_now() || s_dmode || debug_step);
    else if (is_fence) ser_ready = s_sq_empty;
    else if (is_fence_i) ser_ready = m_clean_done;
    else if (is_xret) ser_ready = xret_ok;
    else if (is_ecall || is_ebreak) ser_ready = 1'b0;
    head_retire = head_active && !exc0 && !h.ov && (!ser0 || ser_ready) && h.e.trig == TRIG_NONE;
    if (head_retire) begin
      nret = 1;
      if (!ser0 && !debug_step) begin
        for (int unsigned j = 1; j < W && j < q.size(); j++) begin
          inst_t x;
          x = q[j];
          if (!(is_done(
                  x
              ) && !x.e.exc.valid && !x.exc_seen && !x.ov && !is_ser(
                  x
              ) && x.e.trig == TRIG_NONE)) begin
            break;
          end
          nret = j + 1;
        end
      end
    end
    // Event
    if (async_take) begin
      ev.valid = 1'b1;
      ev.pc = h.pc;
      if (take_step || take_halt) begin
        ev.kind = EV_DEBUG;
        if (take_step) ev.cause = 5'(DBG_CAUSE_STEP);
        else ev.cause = m_retired_any ? 5'(DBG_CAUSE_HALTREQ) : 5'(DBG_CAUSE_RESETHALT);
      end else begin
        ev.kind = EV_TRAP;
        ev.irq = 1'b1;
        ev.cause = s_irq_cause;
      end
    end else if (occ0 && h.e.trig != TRIG_NONE) begin
      // Execute trigger: taken at the head, done or not, before its other exceptions
      ev.valid = 1'b1;
      ev.pc = h.pc;
      if (h.e.trig == TRIG_DEBUG) begin
        ev.kind = EV_DEBUG;
        ev.cause = 5'(DBG_CAUSE_TRIGGER);
      end else begin
        ev.kind = EV_TRAP;
        ev.cause = 5'(EXC_BREAKPOINT);
        ev.tval = h.pc;
      end
    end else if (head_active && !early && done0 && h.exc_seen &&
                 h.exec_code == EXC_TRIGGER_DEBUG) begin
      ev.valid = 1'b1;
      ev.pc = h.pc;
      ev.kind = EV_DEBUG;
      ev.cause = 5'(DBG_CAUSE_TRIGGER);
    end else if (head_active && exc0 && !is_ecall && !is_ebreak) begin
      ev.valid = 1'b1;
      ev.kind = EV_TRAP;
      ev.pc = h.pc;
      if (early) begin
        ev.cause = 5'(h.e.exc.code);
        if (h.e.exc.code inside {EXC_INSN_ACCESS, EXC_INSN_PAGE_FAULT}) begin
          ev.tval = h.e.exc.second_parcel ? h.pc + 64'd2 : h.pc;
        end else if (h.e.exc.code == EXC_ILLEGAL_INSN) begin
          ev.tval = 64'(h.e.insn);
        end
      end else begin
        ev.cause = 5'(h.exec_code);
        ev.tval = (h.exec_code == EXC_ILLEGAL_INSN) ? 64'(h.e.insn) : h.exec_tval;
      end
    end else if (head_active && h.ov) begin
      ev.valid = 1'b1;
      ev.kind = EV_REFETCH;
      ev.pc = h.pc;
      ev.ov = 1'b1;
    end else if (head_active && is_ecall) begin
      ev.valid = 1'b1;
      ev.kind = EV_TRAP;
      ev.pc = h.pc;
      ev.cause = (s_priv == PRIV_U) ? 5'd8 : (s_priv == PRIV_S) ? 5'd9 : 5'd11;
    end else if (head_active && is_ebreak) begin
      ev.valid = 1'b1;
      ev.pc = h.pc;
      if (s_ebd || s_dmode) begin
        ev.kind = EV_DEBUG;
        ev.cause = 5'(DBG_CAUSE_EBREAK);
      end else begin
        ev.kind = EV_TRAP;
        ev.cause = 5'(EXC_BREAKPOINT);
        ev.tval = h.pc;
      end
    end else if (head_active && ((is_xret && !xret_ok) || (is_wfi && !wfi_ok))) begin
      ev.valid = 1'b1;
      ev.kind = EV_TRAP;
      ev.pc = h.pc;
      ev.cause = 5'(EXC_ILLEGAL_INSN);
      ev.tval = 64'(h.e.insn);
    end else if (head_retire && ser0) begin
      ev.valid = 1'b1;
      ev.pc = next_pc(h);
      if (is_xret) begin
        ev.kind = EV_XRET;
        ev.xret_op = h.e.op.sys;
      end else if (is_fence_i) begin
        ev.kind = EV_REFETCH;
        ev.fence_i = 1'b1;
      end else if (debug_step) begin
        ev.kind = EV_DEBUG;
        ev.cause = 5'(DBG_CAUSE_STEP);
      end else if (is_wfi && s_dreq_on && !s_dmode) begin
        ev.kind = EV_DEBUG;
        ev.cause = 5'(DBG_CAUSE_HALTREQ);
      end else if (is_wfi && s_irq_on && !s_dmode) begin
        ev.kind = EV_TRAP;
        ev.irq = 1'b1;
        ev.cause = s_irq_cause;
        ev.after_wfi = 1'b1;
      end else begin
        ev.kind = EV_REFETCH;
      end
    end
    wfi_wait_o = is_wfi && wfi_ok && !async_take && !(occ0 && h.e.trig != TRIG_NONE);
    clean_start = head_active && is_fence_i && !m_clean_req && !m_clean_done && s_sq_empty &&
        h.e.trig == TRIG_NONE;
    stepped_set = debug_step && (head_retire || (ev.valid && ev.kind == EV_TRAP && !ev.irq));
    stepped_clear = !debug_step || (ev.valid && ev.kind == EV_DEBUG);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus: instruction generation
  // ---------------------------------------------------------------------------
  function automatic int alloc_preg();
    int start;
    start = int'(rnd(0, NPREG - 1));
    for (int k = 0; k < NPREG; k++) begin
      int r;
      r = (start + k) % NPREG;
      if (!preg_busy[r] && preg_free_at[r] <= cycle) begin
        preg_busy[r] = 1'b1;
        return r;
      end
    end
    return -1;
  endfunction

  function automatic inst_t gen_inst(rob_idx_t idx, bit prev_pair_head);
    inst_t x;
    int r;
    int unsigned pick;
    x.id = next_id;
    x.ptr = '0;
    x.pc = '0;
    x.alloc_cycle = cycle;
    x.io_pre_sent = 1'b0;
    x.exec_exc = 1'b0;
    x.exec_code = EXC_INSN_MISALIGNED;
    x.exec_tval = '0;
    x.exc_seen = 1'b0;
    x.ov = 1'b0;
    x.idx = idx;
    x.done_cycle = -1;
    x.head_since = -1;
    x.e = '0;
    x.fp_insn = 1'b0;
    x.fflags = '0;
    x.fflags_seen = '0;
    pick = rnd(0, 99);
    if (pick < p_sys) x.kind = K_SYS;
    else if (pick < p_sys + p_csr) x.kind = K_CSR;
    else if (chance(p_fp)) x.kind = K_FP;
    else begin
      unique case (rnd(
          0, 9
      ))
        0, 1, 2: x.kind = K_ALU;
        3: x.kind = K_BRU;
        4: x.kind = K_MUL;
        5, 6: x.kind = K_LOAD;
        7, 8: x.kind = K_STORE;
        default: x.kind = chance(30) ? K_AMO : K_ALU;
      endcase
    end
    x.e.insn = 32'(rng_next(rng));
    x.e.is_rvc = (x.kind inside {K_ALU, K_LOAD, K_STORE, K_BRU}) && chance(30);
    if (x.e.is_rvc) x.e.insn[31:16] = '0;
    // A 32-bit instruction has bits 1:0 = 11; an RVC parcel never does
    if (x.e.is_rvc && x.e.insn[1:0] == 2'b11) x.e.insn[1:0] = 2'b01;
    if (!x.e.is_rvc) x.e.insn[1:0] = 2'b11;
    unique case (x.kind)
      K_ALU: x.e.fu = FU_ALU;
      K_BRU: x.e.fu = FU_BRU;
      K_MUL: x.e.fu = chance(50) ? FU_MUL : FU_DIV;
      K_LOAD: x.e.fu = FU_LOAD;
      K_STORE: x.e.fu = FU_STORE;
      K_AMO: x.e.fu = FU_AMO;
      K_CSR: x.e.fu = FU_CSR;
      K_SYS: x.e.fu = FU_SYS;
      K_FP: begin
        unique case (rnd(
            0, 5
        ))
          0, 1, 2: x.e.fu = FU_FMA;
          3: x.e.fu = FU_FDIV;
          4: x.e.fu = FU_FMISC;
          default: x.e.fu = FU_FCVT;
        endcase
      end
    endcase
    if (x.kind == K_SYS) begin
      unique case (rnd(
          0, 11
      ))
        0, 1: x.e.op.sys = SYS_FENCE;
        2: x.e.op.sys = SYS_FENCE_I;
        3: x.e.op.sys = SYS_ECALL;
        4: x.e.op.sys = SYS_EBREAK;
        5, 6: x.e.op.sys = SYS_MRET;
        7: x.e.op.sys = SYS_SRET;
        8, 9: x.e.op.sys = SYS_DRET;
        default: x.e.op.sys = SYS_WFI;
      endcase
      x.e.serialize = 1'b1;
      x.e.complete = 1'b1;
    end else begin
      x.e.op = '0;
      x.e.serialize = x.kind == K_CSR;
      x.e.rd_valid = (x.kind != K_STORE) && chance(80);
      x.e.rd = x.e.rd_valid ? 5'(rnd(1, 31)) : '0;
    end
    // FP operations (most with an FP rd, some with an integer one: compares, FCLASS,
    // FMV.X, FCVT to integer), FP loads (an FP rd, f0 too) and FP stores. The encodings of
    // stores are those of the ISA, so that FSW / FSD / C.FSD / C.FSDSP are told apart.
    if (x.kind == K_FP) begin
      x.fp_insn = 1'b1;
      x.e.rd_fp = chance(75);
      x.e.rd_valid = x.e.rd_fp || chance(80);
      x.e.rd = x.e.rd_fp ? 5'(rnd(0, 31)) : (x.e.rd_valid ? 5'(rnd(1, 31)) : '0);
      x.e.fp_dirty = x.e.rd_fp || chance(60);
      x.e.op.fp = fp_op_e'(rnd(0, 22));
      if (chance(40)) x.fflags = fflags_t'(rnd(1, 31));
    end else if (x.kind == K_LOAD && chance(p_fp)) begin
      x.fp_insn = 1'b1;
      x.e.rd_fp = 1'b1;
      x.e.rd_valid = 1'b1;
      x.e.rd = 5'(rnd(0, 31));
      x.e.fp_dirty = 1'b1;
      if (!x.e.is_rvc) x.e.insn[6:0] = OPC_LOAD_FP;
      else x.e.insn[15:13] = 3'b001;
    end else if (x.kind == K_STORE) begin
      x.fp_insn = chance(p_fp);
      if (x.e.is_rvc) begin
        x.e.insn[15:13] = x.fp_insn ? 3'b101 : (chance(50) ? 3'b110 : 3'b111);
        x.e.insn[1:0] = chance(50) ? 2'b00 : 2'b10;
      end else begin
        x.e.insn[6:0] = x.fp_insn ? OPC_STORE_FP : OPC_STORE;
      end
    end
    if (x.e.rd_valid) begin
      r = alloc_preg();
      if (r < 0) begin
        x.e.rd_valid = 1'b0;
        x.e.rd_fp = 1'b0;
        x.e.rd = '0;
      end else begin
        x.e.pdst = preg_t'(r);
      end
    end
    if (!x.e.rd_valid) x.e.pdst = preg_t'(rnd(0, NPREG - 1));
    x.e.stale_pdst = preg_t'(rnd(0, NPREG - 1));
    x.e.is_load = x.kind inside {K_LOAD, K_AMO};
    x.e.is_store = x.kind inside {K_STORE, K_AMO};
    x.e.lq_idx = lq_idx_t'(rnd(0, 31));
    x.e.sq_idx = sq_idx_t'(rnd(0, 31));
    x.e.pair_head = x.kind == K_ALU && chance(30);
    x.e.pair_tail = prev_pair_head && (x.kind inside {K_ALU, K_STORE, K_BRU});
    // Early exception (fetch or decode)
    if (x.kind != K_SYS && chance(p_early_exc)) begin
      x.e.exc.valid = 1'b1;
      unique case (rnd(
          0, 4
      ))
        0: x.e.exc.code = EXC_INSN_PAGE_FAULT;
        1: x.e.exc.code = EXC_INSN_ACCESS;
        2: x.e.exc.code = EXC_ILLEGAL_INSN;
        3: x.e.exc.code = EXC_BREAKPOINT;
        default: x.e.exc.code = EXC_ECALL_M;
      endcase
      x.e.exc.second_parcel = !x.e.is_rvc && chance(50);
      x.e.complete = 1'b1;
    end
    // Execute trigger (decode found the PC in a trigger): the ROB takes it at the head
    if (chance(2)) x.e.trig = chance(50) ? TRIG_BREAK : TRIG_DEBUG;
    // Execution
    x.comp_at = cycle + int'(rnd(1, max_lat));
    if (x.kind == K_MUL && x.e.fu == FU_DIV) x.comp_at += int'(rnd(0, 60));
    x.io = (x.kind inside {K_LOAD, K_STORE}) && chance(p_io);
    x.mispredict = x.kind == K_BRU && chance(p_mispredict);
    if (x.kind inside {K_LOAD, K_STORE, K_AMO} && chance(p_exec_exc)) begin
      x.exec_exc = 1'b1;
      x.exec_tval = rng_next(rng);
      if (chance(15)) begin
        // Load or store trigger: breakpoint, or the internal code of a debug entry
        x.exec_code = chance(50) ? EXC_BREAKPOINT : EXC_TRIGGER_DEBUG;
      end else if (x.kind == K_LOAD) begin
        x.exec_code = chance(50) ?
            EXC_LOAD_PAGE_FAULT : (chance(50) ? EXC_LOAD_ACCESS : EXC_LOAD_MISALIGNED);
      end else begin
        x.exec_code = chance(50) ?
            EXC_STORE_PAGE_FAULT : (chance(50) ? EXC_STORE_ACCESS : EXC_STORE_MISALIGNED);
      end
    end
    if (x.kind == K_CSR && chance(25)) begin
      x.exec_exc = 1'b1;
      x.exec_code = EXC_ILLEGAL_INSN;
      x.exec_tval = rng_next(rng);
    end
    x.data = rng_next(rng);
    next_id++;
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: stimulus, sampling, model, checks
  // ---------------------------------------------------------------------------
  rob_entry_t [W-1:0] disp_entry;
  logic [W-1:0] disp_valid;
  complete_t c_alu0, c_alu1, c_bru, c_mdu, c_load, c_store, c_head, c_fp0, c_fp1, c_fdiv;
  br_kill_t c_kill;

  always_comb begin
    alloc.valid = disp_valid;
    alloc.entry = disp_entry;
    complete.alu0 = c_alu0;
    complete.alu1 = c_alu1;
    complete.bru = c_bru;
    complete.mdu = c_mdu;
    complete.load = c_load;
    complete.store = c_store;
    complete.lsu_head = c_head;
    complete.fp0 = c_fp0;
    complete.fp1 = c_fp1;
    complete.fdiv = c_fdiv;
    branch.resolve = '0;
    branch.kill = c_kill;
    branch.kill_resolve = '0;
    commit.sq_empty = s_sq_empty;
    for (int unsigned j = 0; j < W; j++) begin
      ftq.rd_block_pc[j] = ftq_pc[int'(ftq.rd_idx[j]) % NFTQ];
      ftq.rd_next_pc[j] = '0;
      prf.rd_data[j] = prf.rd_fp[j] ? prf_fp_value[prf.rd_preg[j]] : prf_value[prf.rd_preg[j]];
    end
    trap.irq_pending = s_irq_on && !s_dmode && !(s_step_en && !s_dmode);
    trap.irq_cause = s_irq_cause;
    trap.debug_req = s_dreq_on && !s_dmode;
    trap.debug_step = s_step_en && !s_dmode;
    // A pending-and-enabled interrupt or a halt request also wakes a wfi
    trap.wfi_wakeup = wfi_wake_now();
    trap.priv = s_priv;
    trap.debug_mode = s_dmode;
    trap.tsr = s_tsr;
    trap.tw = s_tw;
    trap.ebreak_debug = s_ebd || s_dmode;
    // Redirect target of the stub, combinational from the trap stage's event
    if (trap.trap_valid) begin
      trap.target_pc = target_of(1'b1, trap.trap_interrupt, trap.trap_cause, 1'b0);
      trap.target_priv = PRIV_M;
    end else if (trap.debug_entry) begin
      trap.target_pc = DM_HALT;
      trap.target_priv = PRIV_M;
    end else if (trap.xret_valid) begin
      trap.target_pc = s_xret_pc;
      trap.target_priv = (trap.xret_op == SYS_DRET) ? s_saved_prv : s_xret_priv;
    end else begin
      trap.target_pc = '0;
      trap.target_priv = PRIV_M;
    end
    flush.icache_inval_done = inval_timer == 0;
    flush.dcache_clean_done = clean_timer == 0;
  end

  // Completion helper
  function automatic complete_t mk_comp(inst_t x, bit with_exc, bit io_flag, bit ov);
    complete_t c;
    c = '0;
    c.valid = 1'b1;
    c.rob_idx = x.idx;
    c.exc_valid = with_exc;
    c.exc_code = with_exc ? x.exec_code : EXC_INSN_MISALIGNED;
    c.tval = with_exc ? x.exec_tval : rng_next(rng);
    c.order_violation = ov;
    c.is_io = io_flag;
    c.fflags = (x.kind == K_FP) ? x.fflags : '0;
    return c;
  endfunction

  // Chooses this cycle's dispatch, completions and kill (they reach the model at the end
  // of the cycle)
  int kill_pos;
  inst_t disp_list[$];

  task automatic drive_stimulus();
    bit src_busy[10];
    int unsigned k;
    bit head_ok;
    disp_valid = '0;
    disp_entry = '0;
    c_alu0 = '0;
    c_alu1 = '0;
    c_bru = '0;
    c_mdu = '0;
    c_load = '0;
    c_store = '0;
    c_head = '0;
    c_fp0 = '0;
    c_fp1 = '0;
    c_fdiv = '0;
    c_kill = '0;
    kill_pos = -1;
    disp_list = {};
    foreach (src_busy[i]) src_busy[i] = 1'b0;
    head_ok = commit.head_valid && q.size() > 0 && commit.head[ROB_IDX_BITS-1:0] == q[0].idx;
    if (head_ok && q[0].head_since < 0) q[0].head_since = cycle;
    // Kill: a ready mispredicted branch completes with the kill
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].kind == K_BRU && q[i].mispredict && q[i].done_cycle < 0 &&
          q[i].comp_at <= cycle && !q[i].e.exc.valid && chance(
              60
          )) begin
        kill_pos = i;
        c_bru = mk_comp(q[i], 1'b0, 1'b0, 1'b0);
        c_kill.valid = 1'b1;
        c_kill.rob_idx = q[i].idx;
        c_kill.br_tag = br_tag_t'(rnd(0, 15));
        src_busy[2] = 1'b1;
        break;
      end
    end
    // Completions, oldest ready first per source
    for (int i = 0; i < q.size(); i++) begin
      inst_t x;
      int s;
      x = q[i];
      if (kill_pos >= 0 && i >= kill_pos) break;
      if (x.done_cycle >= 0 || x.e.complete || x.comp_at > cycle || !chance(p_comp)) continue;
      if (head_only(x)) begin
        if (!(i == 0 && head_ok && x.head_since >= 0 && cycle - x.head_since >= 2)) continue;
      end
      unique case (x.kind)
        K_ALU: s = chance(50) ? 0 : 1;
        K_BRU: s = 2;
        K_MUL: s = 3;
        K_LOAD: s = x.io ? 6 : 4;
        K_STORE: s = (x.io && x.io_pre_sent) ? 6 : 5;
        K_AMO: s = 6;
        K_CSR: s = 0;
        K_FP: s = (x.e.fu == FU_FDIV) ? 9 : (chance(50) ? 7 : 8);
        default: s = 0;
      endcase
      if (src_busy[s]) continue;
      src_busy[s] = 1'b1;
      unique case (s)
        0: c_alu0 = mk_comp(x, x.exec_exc, 1'b0, 1'b0);
        1: c_alu1 = mk_comp(x, 1'b0, 1'b0, 1'b0);
        2: c_bru = mk_comp(x, 1'b0, 1'b0, 1'b0);
        3: c_mdu = mk_comp(x, 1'b0, 1'b0, 1'b0);
        4: c_load = mk_comp(x, x.exec_exc, 1'b0, 1'b0);
        7: c_fp0 = mk_comp(x, 1'b0, 1'b0, 1'b0);
        8: c_fp1 = mk_comp(x, 1'b0, 1'b0, 1'b0);
        9: c_fdiv = mk_comp(x, 1'b0, 1'b0, 1'b0);
        5: begin
          // An I/O store reports is_io first and completes at the head; an exception
          // completes it at once
          c_store = mk_comp(x, x.exec_exc, x.io, 1'b0);
          // Ordering violation found by this store on a younger completed load
          if (!src_busy[4] && chance(p_ov)) begin
            for (int j = i + 1; j < q.size(); j++) begin
              if (kill_pos >= 0 && j >= kill_pos) break;
              if (q[j].kind == K_LOAD && is_done(q[j]) && !q[j].exc_seen && !q[j].ov &&
                  !q[j].e.exc.valid) begin
                c_load = mk_comp(q[j], 1'b0, 1'b0, 1'b1);
                src_busy[4] = 1'b1;
                break;
              end
            end
          end
        end
        default: c_head = mk_comp(x, x.exec_exc, x.io, 1'b0);
      endcase
    end
    // Dispatch
    if (!stop_traffic && alloc.free_count != '0 && chance(p_disp) && kill_pos < 0) begin
      bit prev_head;
      rob_ptr_t t;
      prev_head = 1'b0;
      t = alloc.tail;
      k = rnd(1, W);
      if (k > int'(alloc.free_count)) k = int'(alloc.free_count);
      for (int unsigned s = 0; s < k; s++) begin
        inst_t x;
        // New FTQ block when needed and possible
        if (cur_off >= 8 || chance(p_newblk)) begin
          if (ftq_count >= NFTQ) break;
          ftq_pc[ftq_tail] = {rng_next(rng)[63:4], 4'b0000} & 64'h0000_00FF_FFFF_FFF0;
          ftq_tail = (ftq_tail + 1) % NFTQ;
          ftq_count++;
          cur_off = 0;
        end
        x = gen_inst(t[ROB_IDX_BITS-1:0], prev_head);
        x.ptr = t;
        prev_head = x.e.pair_head;
        x.e.ftq_idx = ftq_idx_t'((ftq_tail + NFTQ - 1) % NFTQ);
        x.e.ftq_offset = ftq_offset_t'(cur_off);
        x.pc = ftq_pc[x.e.ftq_idx] + 64'(2 * cur_off);
        cur_off += x.e.is_rvc ? 1 : 2;
        x.alloc_cycle = cycle;
        if (x.e.complete) x.done_cycle = cycle;
        disp_valid[s] = 1'b1;
        disp_entry[s] = x.e;
        disp_list.push_back(x);
        t = ptr_add(t, rob_count_t'(1), rob_count_t'(N));
      end
    end
    // Stub inputs of this cycle
    if (chance(2)) s_sq_empty = !s_sq_empty;
    if (!s_sq_empty && chance(20)) s_sq_empty = 1'b1;
    if (chance(5)) s_wfi_wake = !s_wfi_wake;
    // A wfi usually waits for the interrupt it was executed for
    if (q.size() > 0 && q[0].kind == K_SYS && q[0].e.op.sys == SYS_WFI) begin
      if (q[0].head_since == cycle && chance(50)) s_wfi_wake = 1'b0;
    end
    // Interrupts, more often while a wfi waits at the head (a timer firing)
    if (!s_irq_on && !stop_traffic && (chance(
            p_irq
        ) || (q.size() > 0 && q[0].kind == K_SYS && q[0].e.op.sys == SYS_WFI && chance(
            10
        )))) begin
      s_irq_on = 1'b1;
      s_irq_cause = chance(50) ? 5'(IRQ_M_TIMER) : (chance(50) ? 5'(IRQ_M_EXT) :
          5'(IRQ_BUS_ERR));
    end
    if (!s_dreq_on && !s_dmode && !stop_traffic && chance(p_dreq)) s_dreq_on = 1'b1;
    s_xret_priv = chance(40) ? PRIV_M : (chance(50) ? PRIV_S : PRIV_U);
    s_xret_pc = {rng_next(rng)[63:1], 1'b0} & 64'h0000_00FF_FFFF_FFFE;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle against the model decision
  // ---------------------------------------------------------------------------
  bit ftq_rel_exp;
  ftq_idx_t ftq_rel_idx_exp;
  logic [2:0] perf_nret_prev;
  logic [2:0] perf_fp_prev;

  task automatic check_outputs(int unsigned nret, bit wfi_wait_exp);
    bit head_valid_exp;
    // Commit slots
    for (int unsigned j = 0; j < W; j++) begin
      commit_slot_t s;
      s = commit.slot[j];
      if (s.valid != (j < nret)) begin
        fail($sformatf(
             "commit slot %0d valid %0d, model retires %0d (head id %0d %s)",
             j,
             s.valid,
             nret,
             q.size() > 0 ? q[0].id : 0,
             q.size() > 0 ? q[0].kind.name() : "none"
             ));
      end
      if (s.valid) begin
        inst_t x;
        x = q[j];
        if (s.rob_idx != x.idx || s.rd != x.e.rd || s.rd_valid != x.e.rd_valid ||
            s.rd_fp != x.e.rd_fp ||
            s.pdst != x.e.pdst || s.stale_pdst != x.e.stale_pdst ||
            s.is_load != x.e.is_load || s.is_store != x.e.is_store ||
            s.lq_idx != x.e.lq_idx || s.sq_idx != x.e.sq_idx || s.ftq_idx != x.e.ftq_idx) begin
          fail($sformatf("commit slot %0d fields differ from instruction %0d", j, x.id));
        end
      end
    end
    // FP state of the instructions retiring in this cycle
    begin
      fflags_t acc_exp;
      bit dirty_exp;
      acc_exp = '0;
      dirty_exp = 1'b0;
      for (int unsigned j = 0; j < nret; j++) begin
        acc_exp |= q[j].fflags_seen;
        dirty_exp |= q[j].e.fp_dirty;
      end
      if (trap.fflags_accrue !== acc_exp || trap.fp_dirty !== dirty_exp) begin
        fail($sformatf(
             "fflags_accrue %b fp_dirty %0d, model %b %0d",
             trap.fflags_accrue,
             trap.fp_dirty,
             acc_exp,
             dirty_exp
             ));
      end
      if (acc_exp != '0) n_fp_accrue++;
    end
    // Head, tail, free count, wait and handshake outputs
    m_head_csr_now = q.size() > 0 && q[0].e.fu inside {FU_CSR, FU_AMO, FU_LOAD, FU_STORE};
    head_valid_exp = m_state == ROB_RUN && q.size() > 0 && !(s_step_en && !s_dmode && m_stepped) &&
        !(m_head_csr_now && !m_head_offered && (trap.irq_pending || trap.debug_req)) &&
        q[0].e.trig == TRIG_NONE;
    m_head_valid_now = head_valid_exp;
    if (commit.head_valid !== head_valid_exp) fail("head_valid differs from the model");
    if (q.size() > 0 && commit.head != q[0].ptr) fail("head pointer differs");
    if (alloc.tail != m_tail) fail("published tail differs from the model");
    if (m_state == ROB_RUN && !m_inval_wait) begin
      if (int'(alloc.free_count) != int'(N) - q.size()) fail("free_count differs");
    end else if (alloc.free_count != '0) begin
      fail("free_count not 0 while an event or an invalidation is pending");
    end
    if (trap.wfi_wait !== (m_state == ROB_RUN && wfi_wait_exp)) fail("wfi_wait differs");
    if (flush.dcache_clean_req !== m_clean_req) fail("dcache_clean_req differs");
    // FTQ release of the previous cycle's retirement
    if (commit.ftq_release !== ftq_rel_exp) fail("ftq_release differs from the model");
    if (ftq_rel_exp) begin
      if (commit.ftq_release_idx != ftq_rel_idx_exp) fail("ftq_release_idx differs");
      foreach (q[i]) begin
        if (ftq_dist(
                ftq_head, int'(q[i].e.ftq_idx)
            ) < ftq_dist(
                ftq_head, int'(commit.ftq_release_idx)
            )) begin
          fail($sformatf(
               "FTQ release to %0d (head %0d tail %0d) frees block %0d of %0d (alloc %0d)",
               commit.ftq_release_idx,
               ftq_head,
               ftq_tail,
               q[i].e.ftq_idx,
               q[i].id,
               q[i].alloc_cycle
               ));
        end
      end
      ftq_count -= ftq_dist(ftq_head, int'(commit.ftq_release_idx));
      ftq_head = int'(commit.ftq_release_idx);
    end
    // Performance record of the previous cycle
    if (perf.rob.insn_committed != perf_nret_prev) fail("perf insn_committed differs");
    if (perf.rob.fp_committed != perf_fp_prev) fail("perf fp_committed differs");
    if (int'(perf.rob.dispatched) != m_dispatched_prev) fail("perf dispatched differs");
    if (int'(perf.rob.removed) != m_removed_prev) begin
      fail($sformatf("perf removed %0d, model %0d", perf.rob.removed, m_removed_prev));
    end
    if (perf.rob.recovery != m_recovery_prev) fail("perf recovery differs");
    if (perf.rob.head_mem_wait != m_head_mem_prev) fail("perf head_mem_wait differs");
    // Trap stage of the previous cycle's event
    if (ev_pend.valid) begin
      bit t_exp, x_exp, d_exp;
      t_exp = ev_pend.kind == EV_TRAP;
      x_exp = ev_pend.kind == EV_XRET;
      d_exp = ev_pend.kind == EV_DEBUG;
      if (trap.trap_valid !== t_exp || trap.xret_valid !== x_exp ||
          trap.debug_entry !== d_exp) begin
        fail($sformatf(
             "trap stage: trap %0d xret %0d debug %0d, model kind %s",
             trap.trap_valid,
             trap.xret_valid,
             trap.debug_entry,
             ev_pend.kind.name()
             ));
      end
      if (t_exp && (trap.trap_interrupt != ev_pend.irq || trap.trap_cause != ev_pend.cause ||
                    trap.trap_epc != ev_pend.pc ||
                    trap.trap_tval != (ev_pend.irq ? 64'd0 : ev_pend.tval))) begin
        fail($sformatf(
             "trap: irq %0d cause %0d epc %h tval %h, model %0d %0d %h %h",
             trap.trap_interrupt,
             trap.trap_cause,
             trap.trap_epc,
             trap.trap_tval,
             ev_pend.irq,
             ev_pend.cause,
             ev_pend.pc,
             ev_pend.tval
             ));
      end
      if (d_exp && (trap.debug_cause != dbg_cause_e'(ev_pend.cause[2:0]) ||
                    trap.debug_pc != ev_pend.pc)) begin
        fail($sformatf(
             "debug entry cause %0d pc %h, model %0d %h",
             trap.debug_cause,
             trap.debug_pc,
             ev_pend.cause,
             ev_pend.pc
             ));
      end
      if (x_exp && trap.xret_op != ev_pend.xret_op) fail("xret_op differs");
    end else if (trap.trap_valid || trap.xret_valid || trap.debug_entry) begin
      fail("trap-interface event without a model event");
    end
    // Flush of the event of two cycles ago
    if (ev_flush.valid) begin
      flush_kind_e k;
      unique case (ev_flush.kind)
        EV_TRAP: k = FLUSH_TRAP;
        EV_DEBUG: k = FLUSH_DEBUG;
        EV_XRET: k = FLUSH_XRET;
        default: k = FLUSH_REFETCH;
      endcase
      if (!flush.valid || flush.kind != k || flush.fence_i != ev_flush.fence_i) begin
        fail($sformatf(
             "flush valid %0d kind %s fence_i %0d, model %s %0d",
             flush.valid,
             flush.kind.name(),
             flush.fence_i,
             k.name(),
             ev_flush.fence_i
             ));
      end
      if (flush.pc != ev_flush.pc) fail($sformatf("flush pc %h, model %h", flush.pc, ev_flush.pc));
    end else if (flush.valid) begin
      fail("flush without a model event");
    end
    // Trace record of the commit cycle two cycles ago
    if (tr_pipe.size() >= 2) begin
      trace_rec_t r;
      r = tr_pipe.pop_front();
      if (trace.retire_count != 3'(r.n)) fail("trace retire count differs");
      for (int unsigned j = 0; j < W; j++) begin
        if (trace.valid[j] != (j < r.n)) fail("trace valid differs");
        if (j < r.n && (trace.pc[j] != r.pc[j] || trace.insn[j] != r.insn[j] ||
                        trace.rd_valid[j] != r.rd_valid[j] ||
                        trace.rd_fp[j] != (r.rd_valid[j] && r.rd_fp[j]) ||
                        (r.rd_valid[j] && (trace.rd[j] != r.rd[j] ||
                                           trace.rd_data[j] != r.data[j])))) begin
          fail($sformatf(
               "trace slot %0d: pc %h insn %h rd %0d data %h, model %h %h %0d %h",
               j,
               trace.pc[j],
               trace.insn[j],
               trace.rd[j],
               trace.rd_data[j],
               r.pc[j],
               r.insn[j],
               r.rd[j],
               r.data[j]
               ));
        end
      end
      if (r.n > 0 && trace.priv != r.priv) fail("trace priv differs");
      if (trace.trap_valid != r.trap_valid) fail("trace trap_valid differs");
      if (r.trap_valid && (trace.trap_interrupt != r.trap_irq ||
                           trace.trap_debug != r.trap_debug ||
                           trace.trap_cause != r.trap_cause ||
                           trace.trap_tval != r.trap_tval || trace.trap_epc != r.trap_epc ||
                           trace.trap_priv != r.trap_priv)) begin
        fail($sformatf(
             "trace trap: irq %0d dbg %0d cause %h tval %h epc %h priv %0d",
             trace.trap_interrupt,
             trace.trap_debug,
             trace.trap_cause,
             trace.trap_tval,
             trace.trap_epc,
             trace.trap_priv
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model update at the end of the cycle
  // ---------------------------------------------------------------------------
  task automatic update_model(int unsigned nret, mev_t ev, bit clean_start, bit st_set, bit st_clr);
    rob_state_e st;
    trace_rec_t rec;
    mev_t flushed;
    bit clean_done_next;
    bit inval_done_next;
    st = m_state;
    flushed = ev_flush;
    // Top-down record of this cycle: a recovery cycle refuses dispatch for a kill, an event
    // or the fence.i invalidation, or follows one without a dispatch since
    m_recovery_prev = !(st == ROB_RUN && kill_pos < 0 && !m_inval_wait) || m_recov_q;
    m_head_mem_prev = q.size() > 0 && (q[0].e.is_load || q[0].e.is_store) && !is_done(q[0]);
    if (st == ROB_FLUSH || nret > 0) m_head_offered = 1'b0;
    else if (m_head_valid_now && m_head_csr_now) m_head_offered = 1'b1;
    // Retirement and its trace record
    rec = rec_none();
    rec.n = nret;
    rec.priv = s_dmode ? PRIV_M : s_priv;
    if (nret == W) n_burst++;
    ftq_rel_exp = nret > 0;
    if (nret > 0) ftq_rel_idx_exp = q[nret-1].e.ftq_idx;
    perf_fp_prev = '0;
    for (int unsigned j = 0; j < nret; j++) begin
      inst_t x;
      x = q.pop_front();
      rec.pc[j] = x.pc;
      rec.insn[j] = x.e.insn;
      rec.rd_valid[j] = x.e.rd_valid;
      rec.rd_fp[j] = x.e.rd_fp;
      if (x.fp_insn) begin
        perf_fp_prev++;
        n_fp_retired++;
      end
      if (x.e.rd_valid && x.e.rd_fp) n_fp_trace++;
      rec.rd[j] = x.e.rd;
      rec.data[j] = x.data;
      if (x.e.rd_valid) begin
        preg_busy[x.e.pdst] = 1'b0;
        preg_free_at[x.e.pdst] = cycle + 4;
      end
      if (x.e.pair_tail && j == 0) n_pair_tail_split++;
      n_retired++;
      last_progress = cycle;
    end
    tr_pipe.push_back(rec);
    perf_nret_prev = 3'(nret);
    if (nret > 0) m_retired_any = 1'b1;
    m_removed_prev = 0;
    m_dispatched_prev = 0;
    // Trap stage of the previous event: the stub's target becomes the flush pc, the trace
    // record of its commit cycle gets the trap fields, the stub state changes
    ev_flush = mev_none();
    if (ev_pend.valid) begin
      mev_t e;
      e = ev_pend;
      if (e.kind != EV_REFETCH) e.pc = trap.target_pc;
      ev_flush = e;
      if (e.kind == EV_TRAP || e.kind == EV_DEBUG) begin
        trace_rec_t r;
        r = tr_pipe[tr_pipe.size()-2];
        r.trap_valid = 1'b1;
        r.trap_irq = ev_pend.irq;
        r.trap_debug = e.kind == EV_DEBUG || s_dmode;
        r.trap_cause = (e.kind == EV_DEBUG) ? 64'(ev_pend.cause[2:0]) :
            {ev_pend.irq, 58'd0, ev_pend.cause};
        r.trap_tval = (e.kind == EV_DEBUG || ev_pend.irq) ? 64'd0 : ev_pend.tval;
        r.trap_epc = ev_pend.pc;
        r.trap_priv = PRIV_M;
        tr_pipe[tr_pipe.size()-2] = r;
      end
      unique case (e.kind)
        EV_TRAP: begin
          if (ev_pend.irq) begin
            n_irq++;
            if (ev_pend.after_wfi) n_irq_after_wfi++;
            s_irq_on = 1'b0;
          end else begin
            n_exc++;
            if (ev_pend.cause == 5'(EXC_ILLEGAL_INSN)) n_illegal_sys++;
            if (ev_pend.cause == 5'(EXC_BREAKPOINT)) n_trig++;
          end
          if (!s_dmode) s_priv = PRIV_M;
        end
        EV_DEBUG: begin
          n_debug++;
          if (ev_pend.cause == 5'(DBG_CAUSE_STEP)) n_step++;
          if (ev_pend.cause == 5'(DBG_CAUSE_TRIGGER)) n_trig++;
          if (ev_pend.cause == 5'(DBG_CAUSE_RESETHALT)) n_reset_halt++;
          if (!s_dmode) begin
            s_saved_prv = s_priv;
            s_priv = PRIV_M;
            s_dmode = 1'b1;
            s_dreq_on = 1'b0;
          end
        end
        EV_XRET: begin
          n_xret++;
          if (ev_pend.xret_op == SYS_DRET) begin
            s_dmode = 1'b0;
            s_priv = s_saved_prv;
          end else begin
            s_priv = trap.target_priv;
          end
        end
        default: begin
          n_refetch++;
          if (ev_pend.ov) n_ov++;
          if (ev_pend.fence_i) n_fence_i++;
        end
      endcase
      last_progress = cycle;
    end
    ev_pend = (st == ROB_RUN) ? ev : mev_none();
    // Single step and fence.i handshakes, as the ROB keeps them
    if (st == ROB_RUN) begin
      if (st_clr) m_stepped = 1'b0;
      else if (st_set) m_stepped = 1'b1;
    end
    // The done inputs of the next cycle, from the timers that drive them (through the
    // bench's combinational block, which does not run inside this task: reading
    // flush.*_done here would give the old or the new value by simulator scheduling)
    if (clean_timer >= 0) clean_timer--;
    if (inval_timer >= 0) inval_timer--;
    clean_done_next = clean_timer == 0;
    inval_done_next = inval_timer == 0;
    if (st == ROB_FLUSH || (nret > 0 && m_clean_done)) begin
      m_clean_req = 1'b0;
      m_clean_done = 1'b0;
    end else if (m_clean_req && clean_done_next) begin
      m_clean_req = 1'b0;
      m_clean_done = 1'b1;
    end else if (clean_start) begin
      m_clean_req = 1'b1;
      clean_timer = int'(rnd(1, 12));
    end
    if (st == ROB_FLUSH && flushed.fence_i) begin
      m_inval_wait = !inval_done_next;
    end else if (inval_done_next) begin
      m_inval_wait = 1'b0;
    end
    // Completions of this cycle are seen from the next cycle
    apply_completions();
    if (st == ROB_FLUSH) begin
      // Everything in flight is dropped
      m_removed_prev = q.size();
      foreach (q[i]) begin
        if (q[i].e.rd_valid) preg_busy[q[i].e.pdst] = 1'b0;
        if (q[i].fflags_seen != '0) n_fp_lost++;
      end
      q = {};
      m_tail = '0;
      ftq_head = ftq_tail;
      ftq_count = 0;
      cur_off = 8;
      m_state = ROB_RUN;
      if (flushed.fence_i) inval_timer = int'(rnd(1, 6));
      // CSR writes are serializing: the stub's static bits change only here
      if (chance(20)) s_tsr = chance(50);
      if (chance(20)) s_tw = chance(50);
      if (chance(20)) s_ebd = chance(30);
      if (chance(10)) s_step_en = !stop_traffic && chance(30);
    end else begin
      m_state = (st == ROB_EVENT) ? ROB_FLUSH : (ev.valid ? ROB_EVENT : ROB_RUN);
      // A kill is applied only while the ROB runs; the group of its cycle is not sent
      if (kill_pos >= 0 && st == ROB_RUN) begin
        int kp;
        kp = kill_pos - int'(nret);
        n_kill++;
        while (q.size() > kp + 1) begin
          inst_t x;
          x = q.pop_back();
          m_removed_prev++;
          if (x.e.rd_valid) preg_busy[x.e.pdst] = 1'b0;
          if (x.fflags_seen != '0) n_fp_lost++;
        end
        m_tail = ptr_add(q[kp].ptr, rob_count_t'(1), rob_count_t'(N));
        // Blocks from the head to the branch's block stay (head == tail means full then)
        ftq_count = ftq_dist(ftq_head, int'(q[kp].e.ftq_idx)) + 1;
        ftq_tail = (int'(q[kp].e.ftq_idx) + 1) % NFTQ;
        cur_off = 8;
      end
      // Dispatch of this cycle (sent only while the ROB accepts)
      foreach (disp_list[i]) begin
        m_dispatched_prev++;
        q.push_back(disp_list[i]);
        m_tail = ptr_add(m_tail, rob_count_t'(1), rob_count_t'(N));
      end
      if (q.size() == N) n_full++;
    end
    m_recov_q = m_recovery_prev && m_dispatched_prev == 0;
    if (q.size() > N) fail("model holds more entries than the ROB");
  endtask

  // Completions of this cycle: the flags are seen by the ROB from the next cycle
  task automatic apply_completions();
    complete_t cs[10];
    cs = '{c_alu0, c_alu1, c_bru, c_mdu, c_load, c_store, c_head, c_fp0, c_fp1, c_fdiv};
    for (int s = 0; s < 10; s++) begin
      if (!cs[s].valid) continue;
      foreach (q[i]) begin
        if (q[i].idx == cs[s].rob_idx) begin
          if (cs[s].order_violation) begin
            q[i].ov = 1'b1;
          end else if (cs[s].is_io && !cs[s].exc_valid && s != 6) begin
            q[i].io_pre_sent = 1'b1;
            q[i].comp_at = cycle + 1;
          end else begin
            q[i].done_cycle = cycle;
            if (cs[s].exc_valid) begin
              q[i].exc_seen = 1'b1;
              if (s >= 4) n_tval_reg++;
            end
            q[i].fflags_seen = q[i].fflags_seen | cs[s].fflags;
            if (q[i].e.rd_valid && q[i].e.rd_fp) begin
              prf_fp_value[q[i].e.pdst] = q[i].data;
              prf_value[q[i].e.pdst] = ~q[i].data;
            end else if (q[i].e.rd_valid) begin
              prf_value[q[i].e.pdst] = q[i].data;
              prf_fp_value[q[i].e.pdst] = ~q[i].data;
            end
          end
          break;
        end
      end
    end
  endtask

  task automatic check_coverage();
    if (n_retired < 10000) fail($sformatf("only %0d instructions retired", n_retired));
    if (n_burst == 0) fail("no cycle retired W instructions");
    if (n_exc == 0 || n_irq == 0 || n_debug == 0 || n_xret == 0 || n_refetch == 0) begin
      fail("an event kind never happened");
    end
    if (n_ov == 0 || n_fence_i == 0 || n_kill == 0 || n_tval_reg == 0 || n_step == 0) begin
      fail("ordering violation, fence.i, kill, register tval or step never happened");
    end
    if (n_full == 0) fail("the ROB was never full");
    if (n_trig == 0) fail("no trigger was taken");
    if (n_irq_after_wfi == 0) fail("no interrupt was taken after a wfi");
    if (n_fp_retired == 0 || n_fp_accrue == 0 || n_fp_trace == 0) begin
      fail("no F or D instruction retired, accrued flags or wrote an FP register");
    end
    if (n_fp_lost == 0) fail("no FP instruction with flags was killed or flushed");
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES + 100) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  initial begin : p_main
    int unsigned phase;
    int unsigned nret;
    mev_t ev;
    bit clean_start;
    bit wfi_wait_exp;
    bit st_set;
    bit st_clr;
    rng = SEED;
    cycle = 0;
    rst_n = 1'b0;
    disp_valid = '0;
    disp_entry = '0;
    c_alu0 = '0;
    c_alu1 = '0;
    c_bru = '0;
    c_mdu = '0;
    c_load = '0;
    c_store = '0;
    c_head = '0;
    c_fp0 = '0;
    c_fp1 = '0;
    c_fdiv = '0;
    c_kill = '0;
    s_priv = PRIV_M;
    s_saved_prv = PRIV_M;
    s_dmode = 1'b0;
    s_tsr = 1'b0;
    s_tw = 1'b0;
    s_ebd = 1'b0;
    s_step_en = 1'b0;
    s_irq_on = 1'b0;
    s_irq_cause = 5'(IRQ_M_TIMER);
    s_dreq_on = 1'b0;
    s_wfi_wake = 1'b0;
    s_sq_empty = 1'b1;
    s_xret_priv = PRIV_M;
    s_xret_pc = '0;
    clean_timer = -1;
    inval_timer = -1;
    foreach (prf_value[i]) prf_value[i] = '0;
    foreach (prf_fp_value[i]) prf_fp_value[i] = '1;
    foreach (preg_busy[i]) preg_busy[i] = 1'b0;
    foreach (preg_free_at[i]) preg_free_at[i] = 0;
    foreach (ftq_pc[i]) ftq_pc[i] = '0;
    ftq_head = 0;
    ftq_tail = 0;
    ftq_count = 0;
    cur_off = 8;
    next_id = 0;
    m_tail = '0;
    m_state = ROB_RUN;
    m_stepped = 1'b0;
    m_head_offered = 1'b0;
    m_clean_req = 1'b0;
    m_clean_done = 1'b0;
    m_inval_wait = 1'b0;
    ev_pend = mev_none();
    ev_flush = mev_none();
    ftq_rel_exp = 1'b0;
    perf_nret_prev = 0;
    perf_fp_prev = 0;
    n_fp_retired = 0;
    n_fp_accrue = 0;
    n_fp_lost = 0;
    n_fp_trace = 0;
    m_retired_any = 1'b0;
    m_removed_prev = 0;
    m_dispatched_prev = 0;
    m_recov_q = 1'b0;
    m_recovery_prev = 1'b0;
    m_head_mem_prev = 1'b0;
    n_trig = 0;
    n_reset_halt = 0;
    stop_traffic = 1'b0;
    last_progress = 0;
    kill_pos = -1;
    repeat (5) @(posedge clk);
    #0.1ns rst_n = 1'b1;
    for (cycle = 0; cycle < int'(WATCHDOG_CYCLES); cycle++) begin
      @(posedge clk);
      #0.2ns;
      if (cycle % int'(PHASE_CYCLES) == 0) begin
        phase = cycle / PHASE_CYCLES;
        p_disp = rnd(30, 100);
        p_comp = rnd(20, 100);
        p_early_exc = (phase % 4 == 1) ? rnd(2, 10) : rnd(0, 2);
        p_exec_exc = (phase % 4 == 2) ? rnd(2, 10) : rnd(0, 2);
        p_sys = (phase % 3 == 0) ? rnd(2, 8) : rnd(0, 2);
        p_csr = rnd(0, 3);
        p_io = rnd(0, 10);
        p_mispredict = rnd(0, 20);
        p_ov = rnd(0, 10);
        p_irq = (phase % 5 == 3) ? 3 : rnd(0, 1);
        p_dreq = (phase % 6 == 4) ? 2 : 0;
        max_lat = (phase % 4 == 3) ? 80 : rnd(2, 20);
        p_newblk = rnd(5, 40);
        p_fp = (phase % 3 == 1) ? rnd(20, 50) : rnd(0, 15);
        if (phase == 0 || phase == 7) begin
          // Plain traffic: retire bursts, a full ROB behind a slow head
          p_early_exc = 0;
          p_exec_exc = 0;
          p_sys = 0;
          p_csr = 0;
          p_mispredict = 0;
          p_irq = 0;
          p_dreq = 0;
          p_ov = 0;
          p_io = 0;
          max_lat = (phase == 0) ? 3 : 200;
          p_newblk = 5;
          p_disp = 100;
          p_comp = 100;
        end
      end
      if (cycle >= int'(TRAFFIC_CYCLES)) stop_traffic = 1'b1;
      drive_stimulus();
      #0.2ns;
      model_decide(nret, ev, clean_start, wfi_wait_exp, st_set, st_clr);
      check_outputs(nret, wfi_wait_exp);
      update_model(nret, ev, clean_start, st_set, st_clr);
      if (stop_traffic && q.size() == 0 && m_state == ROB_RUN && !ev_pend.valid &&
          cycle > int'(TRAFFIC_CYCLES) + 40) begin
        break;
      end
      if (cycle - last_progress > int'(STALL_LIMIT)) begin
        fail($sformatf(
             "no retirement or event for %0d cycles (head id %0d kind %s)",
             STALL_LIMIT,
             q.size() > 0 ? q[0].id : 0,
             q.size() > 0 ? q[0].kind.name() : "none"
             ));
      end
    end
    if (cycle >= int'(WATCHDOG_CYCLES)) fail("traffic did not drain");
    $display("tb_rob CONFIG=%0d: %0d retired, %0d bursts, %0d exc, %0d irq (%0d after wfi)",
             CONFIG, n_retired, n_burst, n_exc, n_irq, n_irq_after_wfi);
    $display("  %0d debug (%0d step), %0d xret, %0d refetch, %0d ov, %0d fence.i, %0d kills",
             n_debug, n_step, n_xret, n_refetch, n_ov, n_fence_i, n_kill);
    $display("  %0d illegal, %0d register tvals, %0d pair tails alone, %0d full cycles",
             n_illegal_sys, n_tval_reg, n_pair_tail_split, n_full);
    $display("  %0d F/D retired, %0d cycles with flags, %0d with flags removed, %0d FP rd",
             n_fp_retired, n_fp_accrue, n_fp_lost, n_fp_trace);
    check_coverage();
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
