// Directed F and D test of the ROB (wh_rob), one configuration per build, with a reference
// of its own written from the ROB chapter ("Completion", "Retire rule", "Commit slots", "FP
// state at commit", "Events at commit", "Branch kill", "Commit trace", "Performance events
// of the ROB") and the chapter "F and D in the core". The bench dispatches F and D
// instructions (FMA, divide, compares with an integer rd, moves, FP loads and stores, RVC FP
// stores, f0 as rd), completes them on fp0, fp1, fdiv, load and store with exception flags in
// an order it chooses, and checks every cycle: the retire prefix (oldest first, at most W,
// stopped by an instruction not yet complete), each commit slot (index, rd with its class,
// pdst, stale_pdst, load and store), fflags_accrue as the OR of the flags of the slots that
// retire in that cycle only, fp_dirty from the decode bit of those slots, the trace record
// two cycles later (rd_fp, FP register data read from the FP file, PC, instruction), and
// fp_committed, insn_committed and pairs_committed one cycle later. Phases: flags over
// retire groups and a prefix stopped by an incomplete instruction; FS Dirty sources; FP
// loads and stores; flags of instructions removed by a branch kill; flags of younger
// instructions when an FP load traps (trap record and flush); FP pairs retiring as two
// instructions, and an interrupt taken between an FP pair's head and tail.
module tb_rob_fp_retire;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned N = CFG.rob_entries;
  localparam int unsigned NFTQ = CFG.ftq_entries;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam vaddr_t TRAP_VECTOR = 64'h0000_0000_8000_0100;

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

  // The two register files hold different values for one register number
  function automatic xlen_t int_value(preg_t p);
    return 64'h1111_0000_0000_0000 | 64'(p);
  endfunction

  function automatic xlen_t fp_value(preg_t p);
    return 64'hFFFF_FFFF_3F00_0000 | (64'(p) << 4);
  endfunction

  function automatic vaddr_t block_pc(ftq_idx_t i);
    return 64'h0000_0000_8000_0000 + 64'(i) * 64'h10;
  endfunction

  always_comb begin : p_stubs
    for (int j = 0; j < int'(W); j++) begin
      ftq.rd_block_pc[j] = block_pc(ftq.rd_idx[j]);
      ftq.rd_next_pc[j] = '0;
      prf.rd_data[j] = prf.rd_fp[j] ? fp_value(prf.rd_preg[j]) : int_value(prf.rd_preg[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  typedef struct {
    rob_entry_t e;
    int unsigned idx;
    int unsigned ready;      // first cycle in which it may retire (-1: not complete)
    bit exc;                 // completion reported an exception
    fflags_t flags;          // flags its completion carried
    bit fp_insn;             // an F or D instruction (ROB chapter's fp_committed rule)
    vaddr_t pc;
    int unsigned seq;
  } rec_t;

  typedef struct {
    bit valid;
    int unsigned n;
    rec_t r[4];
    bit trap;
    bit irq;
    logic [4:0] cause;
    vaddr_t epc;
    xlen_t tval;
  } trace_exp_t;

  localparam int unsigned NOT_DONE = 32'hFFFF_FFFF;

  rec_t rob[$];
  int unsigned tail_idx;
  int unsigned seq;
  int unsigned cyc;
  int unsigned errors;
  trace_exp_t tr_exp[int unsigned];      // by cycle
  int unsigned perf_fp_exp[int unsigned];
  int unsigned perf_n_exp[int unsigned];
  int unsigned perf_pairs_exp[int unsigned];
  int unsigned event_cycle;              // commit cycle of the last event
  bit event_seen;
  bit exp_trap;                          // a trap is expected in X1 of event_cycle
  bit exp_irq;
  logic [4:0] exp_cause;
  vaddr_t exp_epc;
  xlen_t exp_tval;
  int unsigned n_retired;
  int unsigned n_accrued;
  int unsigned n_dirty;
  bit never_flags[int unsigned];         // seq of instructions whose flags must never accrue

  // Bench-side traffic of the next cycle
  rob_entry_t disp_q[$][$];
  complete_t c_fp0;
  complete_t c_fp1;
  complete_t c_fdiv;
  complete_t c_load;
  complete_t c_store;
  complete_t c_bru;
  complete_t c_alu0;
  br_kill_t c_kill;
  bit irq_on;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("cycle %0d: ERROR: %s", cyc, msg);
  endfunction

  // F and D instruction of the ROB chapter's fp_committed rule, from the entry alone
  function automatic bit fp_insn_of(rob_entry_t e);
    if (e.fu inside {FU_FMA, FU_FDIV, FU_FMISC, FU_FCVT}) return 1;
    if (e.fu == FU_LOAD && e.rd_fp) return 1;
    if (e.fu == FU_STORE) begin
      if (!e.is_rvc) return e.insn[6:0] == 7'b0100111;
      return (e.insn[15:13] == 3'b101) && (e.insn[1:0] == 2'b00 || e.insn[1:0] == 2'b10);
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Instructions (ROB entries as rename writes them)
  // ---------------------------------------------------------------------------
  preg_t next_preg;

  function automatic rob_entry_t ent(fu_e fu, areg_t rd, bit rd_v, bit rd_fp, bit dirty);
    rob_entry_t e;
    e = '0;
    e.fu = fu;
    e.rd = rd;
    e.rd_valid = rd_v;
    e.rd_fp = rd_v && rd_fp;
    e.fp_dirty = dirty;
    if (rd_v) begin
      e.pdst = next_preg;
      e.stale_pdst = preg_t'(int'(next_preg) + 40);
      next_preg = preg_t'((int'(next_preg) + 3) % 40 + 1);
    end
    e.insn = 32'h0000_0053;  // OP-FP
    e.trig = TRIG_NONE;
    return e;
  endfunction

  function automatic rob_entry_t e_fma(fp_op_e op, areg_t fd);
    rob_entry_t e;
    e = ent(FU_FMA, fd, 1, 1, 1);
    e.op.fp = op;
    return e;
  endfunction

  function automatic rob_entry_t e_fdiv(areg_t fd);
    rob_entry_t e;
    e = ent(FU_FDIV, fd, 1, 1, 1);
    e.op.fp = FP_DIV;
    return e;
  endfunction

  // FEQ, FCVT.W.S: integer rd, may raise flags, so FS becomes Dirty
  function automatic rob_entry_t e_feq(areg_t xd);
    rob_entry_t e;
    e = ent(FU_FMISC, xd, xd != 0, 0, 1);
    e.op.fp = FP_EQ;
    return e;
  endfunction

  // FMV.X.W and FCLASS: integer rd, no FP state written
  function automatic rob_entry_t e_fmv_x_w(areg_t xd);
    rob_entry_t e;
    e = ent(FU_FMISC, xd, xd != 0, 0, 0);
    e.op.fp = FP_MV_X_F;
    return e;
  endfunction

  function automatic rob_entry_t e_fclass(areg_t xd);
    rob_entry_t e;
    e = ent(FU_FMISC, xd, xd != 0, 0, 0);
    e.op.fp = FP_CLASS;
    return e;
  endfunction

  function automatic rob_entry_t e_fmv_w_x(areg_t fd);
    rob_entry_t e;
    e = ent(FU_FMISC, fd, 1, 1, 1);
    e.op.fp = FP_MV_F_X;
    return e;
  endfunction

  function automatic rob_entry_t e_flw(areg_t fd, int unsigned lq);
    rob_entry_t e;
    e = ent(FU_LOAD, fd, 1, 1, 1);
    e.op.mem = MEM_LOAD;
    e.insn = 32'h0000_2007;  // LOAD-FP, W
    e.is_load = 1;
    e.lq_idx = lq_idx_t'(lq);
    return e;
  endfunction

  function automatic rob_entry_t e_fsw(int unsigned sq);
    rob_entry_t e;
    e = ent(FU_STORE, 0, 0, 0, 0);
    e.op.mem = MEM_STORE;
    e.insn = 32'h0000_2027;  // STORE-FP, W
    e.is_store = 1;
    e.sq_idx = sq_idx_t'(sq);
    return e;
  endfunction

  // C.FSD (quadrant 0, funct3 101) and C.SD (funct3 111, an integer store)
  function automatic rob_entry_t e_cstore(bit fp, int unsigned sq);
    rob_entry_t e;
    e = ent(FU_STORE, 0, 0, 0, 0);
    e.op.mem = MEM_STORE;
    e.is_rvc = 1;
    e.insn = fp ? 32'h0000_A404 : 32'h0000_E404;
    e.is_store = 1;
    e.sq_idx = sq_idx_t'(sq);
    return e;
  endfunction

  function automatic rob_entry_t e_sw(int unsigned sq);
    rob_entry_t e;
    e = ent(FU_STORE, 0, 0, 0, 0);
    e.op.mem = MEM_STORE;
    e.insn = 32'h0000_2023;  // STORE, W
    e.is_store = 1;
    e.sq_idx = sq_idx_t'(sq);
    return e;
  endfunction

  function automatic rob_entry_t e_add(areg_t xd);
    rob_entry_t e;
    e = ent(FU_ALU, xd, xd != 0, 0, 0);
    e.op.alu = ALU_ADD;
    e.insn = 32'h0000_0033;
    e.complete = 0;
    return e;
  endfunction

  function automatic rob_entry_t e_beq(br_tag_t t);
    rob_entry_t e;
    e = ent(FU_BRU, 0, 0, 0, 0);
    e.op.br = BR_BEQ;
    e.insn = 32'h0000_0063;
    e.is_branch = 1;
    e.br_tag = t;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle: drive at the falling edge, sample 0.3 ns later
  // ---------------------------------------------------------------------------
  function automatic int find(int unsigned s);
    foreach (rob[k]) if (rob[k].seq == s) return k;
    return -1;
  endfunction

  function automatic complete_t comp_of(int unsigned s, fflags_t f, bit exc = 0,
                                        exc_code_e code = EXC_LOAD_PAGE_FAULT, xlen_t tval = '0);
    complete_t c;
    int k;
    k = find(s);
    if (k < 0) $fatal(1, "bench: completion of an instruction not in the ROB");
    c = '0;
    c.valid = 1;
    c.rob_idx = rob_idx_t'(rob[k].idx);
    c.fflags = f;
    c.exc_valid = exc;
    c.exc_code = code;
    c.tval = tval;
    return c;
  endfunction

  // Marks the completion in the reference: it may retire from the next cycle
  function automatic void ref_complete(complete_t c, bit fp_source);
    foreach (rob[k]) begin
      if (rob[k].idx == int'(c.rob_idx)) begin
        rob[k].ready = cyc + 1;
        if (fp_source) rob[k].flags |= c.fflags;
        if (c.exc_valid) rob[k].exc = 1;
      end
    end
  endfunction

  // The phases call tick() for every cycle after the reset; the cycle itself, run_cycle, is
  // called from the one process p_cycle, so it and the checks it calls are compiled once (the
  // simulator inlines a task at each of its calls, and tick has many). tick returns when the
  // cycle's checks are done, 0.3 ns after the falling edge, as a task that ran them itself
  // would. The unit's inputs are driven with nonblocking assignments (built in variables
  // first): its combinational logic then reads only variables written in the NBA region and
  // is evaluated there alone, not also in the active region.
  bit tick_req;

  task automatic tick();
    tick_req = 1'b1;
    wait (!tick_req);
  endtask

  initial begin : p_cycle
    tick_req = 1'b0;
    forever begin
      wait (tick_req);
      run_cycle();
      tick_req = 1'b0;
    end
  end

  task automatic run_cycle();
    logic [W-1:0] a_valid;
    rob_entry_t [W-1:0] a_entry;
    int unsigned nret;
    int unsigned nexp;
    fflags_t acc;
    bit dirty;
    int unsigned nfp;
    int unsigned npairs;
    bit running;
    trace_exp_t te;
    @(negedge clk);
    cyc++;
    // Dispatch of the next group when the ROB has room
    a_valid = '0;
    a_entry = '0;
    if (disp_q.size() > 0 && !c_kill.valid && int'(alloc.free_count) >= disp_q[0].size()) begin
      rob_entry_t g[$];
      g = disp_q.pop_front();
      if (int'(alloc.tail[ROB_IDX_BITS-1:0]) != int'(tail_idx))
        fail($sformatf("ROB tail %0d, expected %0d", alloc.tail[ROB_IDX_BITS-1:0], tail_idx));
      foreach (g[s]) begin
        rec_t r;
        a_valid[s] = 1'b1;
        r.e = g[s];
        r.seq = seq;
        r.e.ftq_idx = ftq_idx_t'((seq / 4) % NFTQ);
        r.e.ftq_offset = ftq_offset_t'((seq % 4) * 2);
        a_entry[s] = r.e;
        r.idx = tail_idx;
        r.ready = r.e.complete ? cyc + 1 : NOT_DONE;
        r.exc = 0;
        r.flags = '0;
        r.fp_insn = fp_insn_of(r.e);
        r.pc = block_pc(r.e.ftq_idx) + 64'(r.e.ftq_offset) * 2;
        rob.push_back(r);
        seq++;
        tail_idx = (tail_idx + 1) % N;
      end
    end
    alloc.valid <= a_valid;
    alloc.entry <= a_entry;
    complete.alu0 <= c_alu0;
    complete.alu1 <= '0;
    complete.bru <= c_bru;
    complete.mdu <= '0;
    complete.load <= c_load;
    complete.store <= c_store;
    complete.lsu_head <= '0;
    complete.fp0 <= c_fp0;
    complete.fp1 <= c_fp1;
    complete.fdiv <= c_fdiv;
    branch.kill <= c_kill;
    trap.irq_pending <= irq_on;
    running = !(event_seen && cyc <= event_cycle + 2);
    // Completions in the two cycles after an event are ignored by the ROB
    if (running) begin
      if (c_fp0.valid) ref_complete(c_fp0, 1);
      if (c_fp1.valid) ref_complete(c_fp1, 1);
      if (c_fdiv.valid) ref_complete(c_fdiv, 1);
      if (c_load.valid) ref_complete(c_load, 0);
      if (c_store.valid) ref_complete(c_store, 0);
      if (c_bru.valid) ref_complete(c_bru, 0);
      if (c_alu0.valid) ref_complete(c_alu0, 0);
    end
    #0.3ns;
    // Reference retire prefix of this cycle
    nexp = 0;
    if (running) begin
      while (nexp < W && nexp < rob.size()) begin
        if (rob[nexp].ready == NOT_DONE || rob[nexp].ready > cyc) break;
        if (rob[nexp].exc) break;
        if (nexp == 0 && irq_on) break;
        nexp++;
      end
      if (rob.size() > 0 && irq_on) begin
        event_seen = 1;
        event_cycle = cyc;
        exp_trap = 1;
        exp_irq = 1;
        exp_cause = 5'd11;
        exp_epc = rob[0].pc;
        exp_tval = '0;
      end else if (rob.size() > 0 && rob[0].exc && rob[0].ready <= cyc) begin
        event_seen = 1;
        event_cycle = cyc;
        exp_trap = 1;
        exp_irq = 0;
        exp_cause = 5'(EXC_LOAD_PAGE_FAULT);
        exp_epc = rob[0].pc;
        exp_tval = 64'h0000_0040_0000_1000;
      end
    end
    // Commit slots against the reference
    nret = 0;
    acc = '0;
    dirty = 0;
    nfp = 0;
    npairs = 0;
    te = '{default: '0};
    for (int j = 0; j < int'(W); j++) begin
      commit_slot_t s;
      s = commit.slot[j];
      if (!s.valid) continue;
      if (j != int'(nret)) fail($sformatf("commit slot %0d valid after an invalid slot", j));
      if (nret >= rob.size()) begin
        fail("commit slot valid with no instruction left in the reference");
      end else begin
        rec_t r;
        r = rob[nret];
        if (int'(s.rob_idx) != int'(r.idx) || s.rd != r.e.rd || s.rd_valid != r.e.rd_valid ||
            s.rd_fp != r.e.rd_fp || (r.e.rd_valid && (s.pdst != r.e.pdst ||
            s.stale_pdst != r.e.stale_pdst)) || s.is_load != r.e.is_load ||
            s.is_store != r.e.is_store || (r.e.is_load && s.lq_idx != r.e.lq_idx) ||
            (r.e.is_store && s.sq_idx != r.e.sq_idx))
          fail($sformatf(
               {
                 "commit slot %0d: idx %0d rd %0d v %0b fp %0b pdst %0d stale %0d ",
                 "ld %0b st %0b, expected idx %0d rd %0d v %0b fp %0b pdst %0d ",
                 "stale %0d ld %0b st %0b"
               },
               j,
               s.rob_idx,
               s.rd,
               s.rd_valid,
               s.rd_fp,
               s.pdst,
               s.stale_pdst,
               s.is_load,
               s.is_store,
               r.idx,
               r.e.rd,
               r.e.rd_valid,
               r.e.rd_fp,
               r.e.pdst,
               r.e.stale_pdst,
               r.e.is_load,
               r.e.is_store
               ));
        acc |= r.flags;
        dirty |= r.e.fp_dirty;
        if (r.fp_insn) nfp++;
        if (r.e.pair_tail) npairs++;
        if (never_flags.exists(r.seq)) fail($sformatf("instruction %0d retired", r.seq));
        te.r[nret] = r;
      end
      nret++;
    end
    if (nret != nexp)
      fail($sformatf("%0d instructions retired, the reference retires %0d", nret, nexp));
    if (trap.fflags_accrue != acc)
      fail($sformatf(
           "fflags_accrue %05b, expected %05b (the flags of the %0d retiring)",
           trap.fflags_accrue,
           acc,
           nret
           ));
    if (trap.fp_dirty != dirty)
      fail($sformatf("fp_dirty %0b, expected %0b (%0d retiring)", trap.fp_dirty, dirty, nret));
    if (acc != 0) n_accrued++;
    if (dirty) n_dirty++;
    n_retired += nret;
    for (int k = 0; k < int'(nret) && rob.size() > 0; k++) void'(rob.pop_front());
    te.valid = (nret > 0);
    te.n = nret;
    perf_fp_exp[cyc+1] = nfp;
    perf_n_exp[cyc+1] = nret;
    perf_pairs_exp[cyc+1] = npairs;
    if (event_seen && event_cycle == cyc) begin
      te.trap = 1;
      te.irq = exp_irq;
      te.cause = exp_cause;
      te.epc = exp_epc;
      te.tval = exp_tval;
    end
    tr_exp[cyc+2] = te;
    check_trap_stage();
    check_trace();
    check_perf();
    // Kill: entries younger than the branch leave at the end of this cycle
    if (c_kill.valid) begin
      int k;
      k = -1;
      foreach (rob[i]) if (rob[i].idx == int'(c_kill.rob_idx)) k = i;
      if (k < 0) fail("bench: kill of a branch not in the ROB");
      while (rob.size() > k + 1) void'(rob.pop_back());
      tail_idx = (int'(c_kill.rob_idx) + 1) % N;
    end
    // Flush two cycles after the event: everything is dropped, pointers back to 0
    if (event_seen && cyc == event_cycle + 2) begin
      rob.delete();
      tail_idx = 0;
    end
    c_fp0 = '0;
    c_fp1 = '0;
    c_fdiv = '0;
    c_load = '0;
    c_store = '0;
    c_bru = '0;
    c_alu0 = '0;
    c_kill = '0;
  endtask

  function automatic void check_trap_stage();
    bit x1;
    bit fl;
    x1 = event_seen && (cyc == event_cycle + 1);
    fl = event_seen && (cyc == event_cycle + 2);
    if (trap.trap_valid != (x1 && exp_trap))
      fail($sformatf("trap_valid %0b, expected %0b", trap.trap_valid, x1 && exp_trap));
    if (x1 && trap.trap_valid) begin
      if (trap.trap_interrupt != exp_irq || trap.trap_cause != exp_cause ||
          trap.trap_epc != exp_epc || (!exp_irq && trap.trap_tval != exp_tval))
        fail($sformatf(
             "trap: interrupt %0b cause %0d epc %h tval %h, expected %0b %0d %h %h",
             trap.trap_interrupt,
             trap.trap_cause,
             trap.trap_epc,
             trap.trap_tval,
             exp_irq,
             exp_cause,
             exp_epc,
             exp_tval
             ));
      irq_on = 0;
    end
    if (flush.valid != fl) fail($sformatf("flush.valid %0b, expected %0b", flush.valid, fl));
    if (fl && (flush.kind != FLUSH_TRAP || flush.pc != TRAP_VECTOR))
      fail($sformatf("flush kind %0d pc %h", flush.kind, flush.pc));
  endfunction

  function automatic void check_trace();
    trace_exp_t te;
    te = '{default: '0};
    if (tr_exp.exists(cyc)) te = tr_exp[cyc];
    if (int'(trace.retire_count) != int'(te.n))
      fail($sformatf("trace retire_count %0d, expected %0d", trace.retire_count, te.n));
    for (int j = 0; j < int'(W); j++) begin
      bit v;
      v = (j < int'(te.n));
      if (trace.valid[j] != v)
        fail($sformatf("trace valid[%0d] %0b, expected %0b", j, trace.valid[j], v));
      if (v) begin
        rec_t r;
        xlen_t d;
        r = te.r[j];
        d = !r.e.rd_valid ? '0 : (r.e.rd_fp ? fp_value(r.e.pdst) : int_value(r.e.pdst));
        if (trace.rd_valid[j] != r.e.rd_valid || trace.rd_fp[j] != (r.e.rd_valid && r.e.rd_fp) ||
            (r.e.rd_valid && (trace.rd[j] != r.e.rd || trace.rd_data[j] != d)))
          fail($sformatf(
               "trace slot %0d: rd_valid %0b rd_fp %0b rd %0d data %h, expected %0b %0b %0d %h",
               j,
               trace.rd_valid[j],
               trace.rd_fp[j],
               trace.rd[j],
               trace.rd_data[j],
               r.e.rd_valid,
               r.e.rd_fp,
               r.e.rd,
               d
               ));
        if (trace.pc[j] != r.pc || trace.insn[j] != r.e.insn)
          fail($sformatf(
               "trace slot %0d: pc %h insn %h, expected %h %h",
               j,
               trace.pc[j],
               trace.insn[j],
               r.pc,
               r.e.insn
               ));
      end
    end
    if (trace.trap_valid != te.trap)
      fail($sformatf("trace trap_valid %0b, expected %0b", trace.trap_valid, te.trap));
    if (te.trap && (trace.trap_interrupt != te.irq || trace.trap_epc != te.epc ||
        trace.trap_cause != {te.irq, 58'd0, te.cause} || trace.trap_tval != te.tval))
      fail($sformatf(
           "trace trap: interrupt %0b cause %h epc %h tval %h",
           trace.trap_interrupt,
           trace.trap_cause,
           trace.trap_epc,
           trace.trap_tval
           ));
    tr_exp.delete(cyc);
  endfunction

  function automatic void check_perf();
    int unsigned f;
    int unsigned n;
    int unsigned p;
    f = perf_fp_exp.exists(cyc) ? perf_fp_exp[cyc] : 0;
    n = perf_n_exp.exists(cyc) ? perf_n_exp[cyc] : 0;
    p = perf_pairs_exp.exists(cyc) ? perf_pairs_exp[cyc] : 0;
    if (int'(perf.rob.fp_committed) != int'(f) || int'(perf.rob.insn_committed) != int'(n) ||
        int'(perf.rob.pairs_committed) != int'(p))
      fail($sformatf(
           "perf fp_committed %0d insn_committed %0d pairs_committed %0d, expected %0d %0d %0d",
           perf.rob.fp_committed,
           perf.rob.insn_committed,
           perf.rob.pairs_committed,
           f,
           n,
           p
           ));
    perf_fp_exp.delete(cyc);
    perf_n_exp.delete(cyc);
    perf_pairs_exp.delete(cyc);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------------
  // Dispatches a list of entries in groups of W; returns the sequence number of the first
  task automatic dispatch(rob_entry_t es[$], output int unsigned first);
    rob_entry_t g[$];
    first = seq;
    foreach (es[i]) begin
      g.push_back(es[i]);
      if (g.size() == W || i == es.size() - 1) begin
        disp_q.push_back(g);
        g.delete();
      end
    end
    while (disp_q.size() > 0) tick();
  endtask

  task automatic drain(string what);
    int unsigned t0;
    t0 = cyc;
    while (rob.size() > 0 && cyc - t0 < 200) tick();
    if (rob.size() > 0) fail($sformatf("%s: %0d instructions left", what, rob.size()));
    repeat (3) tick();
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic ph_flags();
    rob_entry_t es[$];
    int unsigned s0;
    // One group of four FP operations, completed out of order on three sources
    es = '{e_fma(FP_ADD, 1), e_fma(FP_MUL, 2), e_fdiv(3), e_feq(4)};
    dispatch(es, s0);
    c_fdiv = comp_of(s0 + 2, 5'b01000);  // DZ
    tick();
    c_fp1 = comp_of(s0 + 1, 5'b00101);   // OF, NX
    c_fp0 = comp_of(s0 + 3, 5'b10000);   // NV
    tick();
    c_fp0 = comp_of(s0 + 0, 5'b00001);  // NX
    tick();
    drain("flags");
    // A prefix stopped by an incomplete instruction: the younger flags wait for it
    es = '{e_fma(FP_ADD, 5), e_fma(FP_SUB, 6), e_fma(FP_MUL, 0), e_fma(FP_ADD, 7)};
    dispatch(es, s0);
    c_fp0 = comp_of(s0 + 0, 5'b10000);
    c_fp1 = comp_of(s0 + 2, 5'b00010);   // UF, behind the incomplete s0 + 1
    tick();
    c_fp1 = comp_of(s0 + 3, 5'b00100);
    repeat (3) tick();
    c_fp0 = comp_of(s0 + 1, 5'b00000);  // no flags
    tick();
    drain("prefix");
    // The head retires alone while younger instructions with flags, completed two cycles
    // earlier, wait behind an incomplete one
    es = '{e_fma(FP_ADD, 5), e_fma(FP_SUB, 6), e_fma(FP_MUL, 7), e_fma(FP_ADD, 8)};
    dispatch(es, s0);
    c_fp1 = comp_of(s0 + 2, 5'b00110);
    c_fp0 = comp_of(s0 + 3, 5'b00001);
    repeat (3) tick();
    c_fp0 = comp_of(s0 + 0, 5'b10000);
    repeat (3) tick();
    c_fp0 = comp_of(s0 + 1, 5'b01000);
    tick();
    drain("prefix");
  endtask

  task automatic ph_dirty();
    rob_entry_t es[$];
    int unsigned s0;
    // Each alone: FSW, FMV.X.W and FCLASS write no FP state; FEQ with no flag, FMV.W.X and
    // FLW do
    es = '{e_fsw(0)};
    dispatch(es, s0);
    c_store = comp_of(s0, '0);
    drain("FSW");
    es = '{e_fmv_x_w(8)};
    dispatch(es, s0);
    c_fp0 = comp_of(s0, '0);
    drain("FMV.X.W");
    es = '{e_fclass(9)};
    dispatch(es, s0);
    c_fp0 = comp_of(s0, '0);
    drain("FCLASS");
    es = '{e_feq(10)};
    dispatch(es, s0);
    c_fp0 = comp_of(s0, '0);
    drain("FEQ");
    es = '{e_fmv_w_x(11)};
    dispatch(es, s0);
    c_fp1 = comp_of(s0, '0);
    drain("FMV.W.X");
    es = '{e_flw(12, 0)};
    dispatch(es, s0);
    c_load = comp_of(s0, '0);
    drain("FLW");
  endtask

  task automatic ph_mem();
    rob_entry_t es[$];
    int unsigned s0;
    es = '{
        e_flw(0, 1),
        e_fsw(1),
        e_cstore(1, 2),
        e_cstore(0, 3),
        e_sw(0),
        e_flw(13, 2),
        e_add(14),
        e_fma(FP_ADD, 0)
    };
    dispatch(es, s0);
    c_load = comp_of(s0 + 5, '0);
    c_store = comp_of(s0 + 1, '0);
    tick();
    c_load = comp_of(s0 + 0, '0);
    c_store = comp_of(s0 + 2, '0);
    tick();
    c_store = comp_of(s0 + 3, '0);
    tick();
    c_store = comp_of(s0 + 4, '0);
    tick();
    c_fp0 = comp_of(s0 + 7, 5'b00001);
    c_alu0 = comp_of(s0 + 6, '0);  // the ADD completes on an integer source
    drain("FP loads and stores");
  endtask

  task automatic ph_kill();
    rob_entry_t es[$];
    int unsigned s0;
    es = '{e_fma(FP_ADD, 1), e_beq(0), e_fma(FP_MUL, 2), e_fdiv(3), e_fma(FP_ADD, 4)};
    dispatch(es, s0);
    never_flags[s0+2] = 1;
    never_flags[s0+3] = 1;
    never_flags[s0+4] = 1;
    c_fp0 = comp_of(s0, 5'b00001);
    c_fp1 = comp_of(s0 + 2, 5'b00100);
    c_fdiv = comp_of(s0 + 3, 5'b01000);
    tick();
    c_fp0 = comp_of(s0 + 4, 5'b10000);
    repeat (2) tick();
    // The branch resolves mispredicted: completion and kill in the same cycle
    c_bru = comp_of(s0 + 1, '0);
    c_kill = '{valid: 1'b1, br_tag: '0, rob_idx: rob_idx_t'(rob[find(s0 + 1)].idx)};
    tick();
    // The branch retires with the removed entries, flags still held, behind the tail
    repeat (4) tick();
    // New instructions after the kill take the entries after the branch
    es = '{e_fma(FP_SUB, 5), e_feq(6)};
    dispatch(es, s0);
    c_fp0 = comp_of(s0, 5'b00010);
    c_fp1 = comp_of(s0 + 1, 5'b00001);
    drain("kill");
  endtask

  task automatic ph_trap();
    rob_entry_t es[$];
    int unsigned s0;
    es = '{e_fma(FP_ADD, 1), e_flw(2, 3), e_fma(FP_MUL, 3), e_fdiv(4)};
    dispatch(es, s0);
    never_flags[s0+2] = 1;
    never_flags[s0+3] = 1;
    c_fp1 = comp_of(s0 + 2, 5'b00101);
    c_fdiv = comp_of(s0 + 3, 5'b01000);
    c_fp0 = comp_of(s0, 5'b00001);
    tick();
    c_load = comp_of(s0 + 1, '0, 1, EXC_LOAD_PAGE_FAULT, 64'h0000_0040_0000_1000);
    repeat (6) tick();
    if (!event_seen) fail("the FP load's page fault was not taken");
    drain("trap");
  endtask

  task automatic ph_pairs();
    rob_entry_t es[$];
    rob_entry_t h;
    rob_entry_t t;
    int unsigned s0;
    // A pair retiring as two instructions; the tail completes one cycle after the head
    h = e_fma(FP_ADD, 1);
    h.pair_head = 1;
    t = e_fma(FP_MUL, 2);
    t.pair_tail = 1;
    es = '{h, t};
    dispatch(es, s0);
    c_fp0 = comp_of(s0, 5'b00001);
    tick();
    c_fp0 = comp_of(s0 + 1, 5'b00100);
    drain("FP pair");
    // An interrupt between the head and the tail: the head retires, the tail is not
    // complete when the interrupt is taken, and its late completion accrues nothing
    h = e_fma(FP_MADD, 3);
    h.pair_head = 1;
    t = e_fma(FP_ADD, 4);
    t.pair_tail = 1;
    es = '{h, t};
    dispatch(es, s0);
    never_flags[s0+1] = 1;
    c_fp1 = comp_of(s0, 5'b00001);
    tick();
    tick();
    if (rob.size() != 1) fail("bench: the pair's head has not retired alone");
    irq_on = 1;
    trap.irq_cause <= 5'd11;
    tick();
    if (!(event_seen && event_cycle == cyc)) fail("the interrupt was not taken before the tail");
    c_fp1 = comp_of(s0 + 1, 5'b10000);
    drain("interrupt between an FP pair's head and tail");
  endtask

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin : p_main
    errors = 0;
    cyc = 0;
    seq = 0;
    tail_idx = 0;
    next_preg = 1;
    event_seen = 0;
    event_cycle = 0;
    exp_trap = 0;
    n_retired = 0;
    n_accrued = 0;
    n_dirty = 0;
    irq_on = 0;
    c_fp0 = '0;
    c_fp1 = '0;
    c_fdiv = '0;
    c_load = '0;
    c_store = '0;
    c_bru = '0;
    c_alu0 = '0;
    c_kill = '0;
    rst_n = 0;
    alloc.valid <= '0;
    alloc.entry <= '0;
    complete.alu0 <= '0;
    complete.alu1 <= '0;
    complete.bru <= '0;
    complete.mdu <= '0;
    complete.load <= '0;
    complete.store <= '0;
    complete.lsu_head <= '0;
    complete.fp0 <= '0;
    complete.fp1 <= '0;
    complete.fdiv <= '0;
    commit.sq_empty <= 1;
    branch.resolve <= '0;
    branch.kill <= '0;
    branch.kill_resolve <= '0;
    flush.icache_inval_done <= 1;
    flush.dcache_clean_done <= 0;
    trap.irq_pending <= 0;
    trap.irq_cause <= 5'd11;
    trap.debug_req <= 0;
    trap.debug_step <= 0;
    trap.wfi_wakeup <= 0;
    trap.target_pc <= TRAP_VECTOR;
    trap.target_priv <= PRIV_M;
    trap.priv <= PRIV_M;
    trap.debug_mode <= 0;
    trap.tsr <= 0;
    trap.tw <= 0;
    trap.ebreak_debug <= 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) tick();
    ph_flags();
    ph_dirty();
    ph_mem();
    ph_kill();
    ph_trap();
    ph_pairs();
    $display({"[%s] %0d instructions retired, %0d cycles with flags accrued, %0d with fp_dirty, ",
              "%0d errors"}, (CONFIG == 0) ? "vision-host" : "bringup-min", n_retired, n_accrued,
               n_dirty, errors);
    if (n_accrued == 0 || n_dirty == 0 || !event_seen) fail("a checked case never occurred");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
