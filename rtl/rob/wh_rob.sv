// wh_rob: reorder buffer and commit of the wh_core.
//
// Function: CFG.rob_entries entries allocated in program order at DS (up to W =
//   decode_width a cycle); completion from the ten sources of wh_complete_if (the FP ones
//   with exception flags); in-order retirement of up to W instructions a cycle at CM (a
//   prefix of "done, no exception, not serializing") with the OR of their FP flags and FS
//   dirty mark to the CSR unit; exceptions, interrupts, debug entry, xRET, ordering
//   violations and serializing instructions handled at the head with a flush; branch kill
//   by ROB index; FTQ pc reads and release; commit trace.
// Latency: an entry written in DS cycle d can retire in d+1. Commit slots are
//   combinational in the commit cycle c; an event chosen in c is applied to the CSR unit
//   in c+1 (X1) and the flush is valid in c+2; the trace record of c is on the port in c+2.
// Handshakes: dispatch writes at most free_count entries; completions have no
//   back-pressure; dcache_clean_req is held until dcache_clean_done (fence.i).
module wh_rob
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rob_pkg::*;
#(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  input  logic             clk,
  input  logic             rst_n,
  // Dispatch (DS)
  wh_rob_alloc_if.rob      alloc,
  // Completion (WB)
  wh_complete_if.rob       complete,
  // Retirement to rename, LSU, FTQ, scheduler
  wh_commit_if.rob         commit,
  // Branch kill
  wh_branch_if.sink        branch,
  // Flush at commit
  wh_flush_if.rob          flush,
  // FTQ pc read ports (N = W)
  wh_ftq_read_if.reader    ftq,
  // Trap and CSR unit
  wh_trap_if.rob           trap,
  // Commit trace port
  wh_trace_if.rob          trace,
  // Register-file read-back for the trace (N = W)
  wh_prf_read_if.reader    prf,
  // Performance events
  wh_perf_if.rob_src       perf
);

  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned N = CFG.rob_entries;
  localparam int unsigned LW = $clog2(W);
  localparam int unsigned NUM_SRC = 10;
  localparam int unsigned SRC_LSU_HEAD = 6;
  localparam int unsigned SRC_FP_FIRST = 7;  // fp0, fp1, fdiv: the sources with FP flags

  typedef rob_count_t count_t;
  localparam count_t NC = count_t'(N);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_rob: configuration record rejected by cfg_check");
  end
  if (N % W != 0 || N / W < 2) begin : g_check_banks
    $fatal(1, "wh_rob: rob_entries must be a multiple of decode_width, 2 rows at least");
  end
  if (alloc.WIDTH != W || commit.WIDTH != W || trace.WIDTH != W) begin : g_check_width
    $fatal(1, "wh_rob: alloc, commit and trace interfaces must have WIDTH = decode_width");
  end
  if (ftq.N != W || prf.N != W) begin : g_check_ports
    $fatal(1, "wh_rob: the FTQ and register-file read interfaces must have N = decode_width");
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  rob_state_e state_q;
  flush_kind_e flush_kind_q;
  vaddr_t flush_pc_q;
  logic flush_fence_i_q;
  logic run;
  logic flushing;

  assign run = state_q == ROB_RUN;
  assign flushing = state_q == ROB_FLUSH;

  // Pointers
  rob_ptr_t head_q;
  rob_ptr_t tail_q;
  count_t count_q;
  count_t free_q;
  rob_ptr_t head_plus[W+1];
  rob_ptr_t tail_plus[W+1];
  logic [W-1:0] occupied;

  always_comb begin
    for (int unsigned k = 0; k <= W; k++) begin
      head_plus[k] = ptr_add(head_q, count_t'(k), NC);
      tail_plus[k] = ptr_add(tail_q, count_t'(k), NC);
    end
    for (int unsigned j = 0; j < W; j++) begin
      occupied[j] = count_q > count_t'(j);
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation (DS)
  // ---------------------------------------------------------------------------
  logic kill_valid;
  logic inval_wait_q;
  logic alloc_ok;
  logic [W-1:0] alloc_we;
  rob_idx_t [W-1:0] alloc_idx;
  logic [2:0] nalloc;           // 0 .. W

  assign kill_valid = branch.kill.valid && run;
  // A group dispatched in the cycle of a kill is younger than the branch: dropped
  assign alloc_ok = run && !kill_valid && !inval_wait_q;

  always_comb begin
    nalloc = '0;
    for (int unsigned s = 0; s < W; s++) begin
      alloc_we[s] = alloc_ok && alloc.valid[s];
      alloc_idx[s] = tail_plus[s][ROB_IDX_BITS-1:0];
      nalloc = nalloc + 3'(alloc_we[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage and window
  // ---------------------------------------------------------------------------
  complete_t comp[NUM_SRC];
  logic comp_head_src[NUM_SRC];
  logic comp_fp_src[NUM_SRC];
  rob_static_t [W-1:0] win_static;
  rob_flags_t [W-1:0] win_flags;
  logic [W-1:0] retire;

  assign comp[0] = complete.alu0;
  assign comp[1] = complete.alu1;
  assign comp[2] = complete.bru;
  assign comp[3] = complete.mdu;
  assign comp[4] = complete.load;
  assign comp[5] = complete.store;
  assign comp[6] = complete.lsu_head;
  assign comp[7] = complete.fp0;
  assign comp[8] = complete.fp1;
  assign comp[9] = complete.fdiv;

  always_comb begin
    for (int unsigned c = 0; c < NUM_SRC; c++) begin
      comp_head_src[c] = c == SRC_LSU_HEAD;
      comp_fp_src[c] = c >= SRC_FP_FIRST;
    end
  end

  wh_rob_store #(
      .N      (N),
      .W      (W),
      .NUM_SRC(NUM_SRC)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_we     (alloc_we),
      .alloc_idx    (alloc_idx),
      .alloc_entry  (alloc.entry),
      .comp         (comp),
      .comp_head_src(comp_head_src),
      .comp_fp_src  (comp_fp_src),
      .head_low     (head_q[LW-1:0]),
      .retire       (retire),
      .rows_reset   (flushing),
      .win_static   (win_static),
      .win_flags    (win_flags)
  );

  // ---------------------------------------------------------------------------
  // Retire decision (CM)
  // ---------------------------------------------------------------------------
  rob_event_t ev;
  logic wfi_wait;
  logic clean_start;
  logic stepped_set;
  logic stepped_clear;
  logic stepped_q;
  logic clean_req_q;
  logic clean_done_q;
  logic [2:0] nret;             // 0 .. W
  logic head_side;              // the head may be performed at the head (CSR, AMO, I/O)
  logic head_offered_q;         // that head has been published (head_valid)
  logic head_hold;              // withhold that head so that an interrupt is taken
  logic retired_any_q;          // an instruction has retired since reset

  // A halt request taken before the first retirement after reset is a reset halt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retired_any_q <= 1'b0;
    end else if (retire[0]) begin
      retired_any_q <= 1'b1;
    end
  end

  wh_rob_retire #(
      .W(W)
  ) u_retire (
      .run          (run),
      .occupied     (occupied),
      .win_static   (win_static),
      .win_flags    (win_flags),
      .stepped      (stepped_q),
      .head_offered (head_offered_q),
      .clean_req    (clean_req_q),
      .clean_done   (clean_done_q),
      .irq_pending  (trap.irq_pending),
      .irq_cause    (trap.irq_cause),
      .debug_req    (trap.debug_req),
      .debug_step   (trap.debug_step),
      .wfi_wakeup   (trap.wfi_wakeup),
      .priv         (trap.priv),
      .debug_mode   (trap.debug_mode),
      .tsr          (trap.tsr),
      .tw           (trap.tw),
      .ebreak_debug (trap.ebreak_debug),
      .reset_halt   (!retired_any_q),
      .sq_empty     (commit.sq_empty),
      .retire       (retire),
      .event_o      (ev),
      .wfi_wait     (wfi_wait),
      .clean_start  (clean_start),
      .stepped_set  (stepped_set),
      .stepped_clear(stepped_clear)
  );

  always_comb begin
    nret = '0;
    for (int unsigned j = 0; j < W; j++) begin
      nret = nret + 3'(retire[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer update
  // ---------------------------------------------------------------------------
  rob_ptr_t kill_ptr;
  count_t kill_dist;       // entries from the head to the killed branch, inclusive

  always_comb begin
    kill_ptr[ROB_IDX_BITS-1:0] = branch.kill.rob_idx;
    kill_ptr[ROB_IDX_BITS] = (branch.kill.rob_idx >= head_q[ROB_IDX_BITS-1:0]) ?
        head_q[ROB_IDX_BITS] : ~head_q[ROB_IDX_BITS];
    kill_dist = idx_dist(head_q[ROB_IDX_BITS-1:0], branch.kill.rob_idx, NC) + count_t'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      free_q <= NC;
    end else if (flushing) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      free_q <= NC;
    end else begin
      head_q <= head_plus[nret[LW:0]];
      if (kill_valid) begin
        tail_q <= ptr_add(kill_ptr, count_t'(1), NC);
        count_q <= kill_dist - count_t'(nret);
        free_q <= NC - kill_dist + count_t'(nret);
      end else begin
        tail_q <= tail_plus[nalloc[LW:0]];
        count_q <= count_q + count_t'(nalloc) - count_t'(nret);
        free_q <= free_q + count_t'(nret) - count_t'(nalloc);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit state, single step, fence.i handshakes
  // ---------------------------------------------------------------------------
  rob_event_t ev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ROB_RUN;
      ev_q <= '0;
    end else begin
      unique case (state_q)
        ROB_RUN:   state_q <= ev.valid ? ROB_EVENT : ROB_RUN;
        ROB_EVENT: state_q <= ROB_FLUSH;
        ROB_FLUSH: state_q <= ROB_RUN;
      endcase
      ev_q <= run ? ev : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepped_q <= 1'b0;
      clean_req_q <= 1'b0;
      clean_done_q <= 1'b0;
      inval_wait_q <= 1'b0;
    end else begin
      if (run) begin
        if (stepped_clear) begin
          stepped_q <= 1'b0;
        end else if (stepped_set) begin
          stepped_q <= 1'b1;
        end
      end
      // fence.i: request the D-cache clean, hold it until done, retire afterwards
      if (flushing || (retire[0] && clean_done_q)) begin
        clean_req_q <= 1'b0;
        clean_done_q <= 1'b0;
      end else if (clean_req_q && flush.dcache_clean_done) begin
        clean_req_q <= 1'b0;
        clean_done_q <= 1'b1;
      end else if (clean_start) begin
        clean_req_q <= 1'b1;
      end
      // After a fence.i flush no entry is accepted until the I-cache is invalidated
      if (flushing && flush_fence_i_q) begin
        inval_wait_q <= !flush.icache_inval_done;
      end else if (flush.icache_inval_done) begin
        inval_wait_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit-stage registers (retired slots and head pc for X1 and the trace)
  // ---------------------------------------------------------------------------
  logic [W-1:0] cm_valid_q;
  logic [2:0] cm_count_q;
  logic [W-1:0][63:4] cm_block_pc_q;
  ftq_offset_t [W-1:0] cm_offset_q;
  logic cm_rvc_q;             // slot 0 only (next pc of an event)
  insn_t [W-1:0] cm_insn_q;
  areg_t [W-1:0] cm_rd_q;
  logic [W-1:0] cm_rd_valid_q;
  logic [W-1:0] cm_rd_fp_q;
  preg_t [W-1:0] cm_pdst_q;
  priv_e cm_priv_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cm_valid_q <= '0;
      cm_count_q <= '0;
      cm_priv_q <= PRIV_M;
    end else begin
      cm_valid_q <= retire;
      cm_count_q <= nret;
      cm_priv_q <= trap.debug_mode ? PRIV_M : trap.priv;
    end
  end

  // Datapath registers, captured while running (slot 0 also gives the event's pc)
  always_ff @(posedge clk) begin
    if (run) begin
      for (int unsigned j = 0; j < W; j++) begin
        cm_block_pc_q[j] <= ftq.rd_block_pc[j][63:4];
        cm_offset_q[j] <= win_static[j].ftq_offset;
        cm_insn_q[j] <= win_static[j].insn;
        cm_rd_q[j] <= win_static[j].rd;
        cm_rd_valid_q[j] <= win_static[j].rd_valid;
        cm_rd_fp_q[j] <= win_static[j].rd_fp;
        cm_pdst_q[j] <= win_static[j].pdst;
      end
      cm_rvc_q <= win_static[0].is_rvc;
    end
  end

  // ---------------------------------------------------------------------------
  // Trap value and trap stage (X1)
  // ---------------------------------------------------------------------------
  complete_t tv_comp[3];
  xlen_t tval_reg;
  trace_trap_t trace_trap_x1;

  assign tv_comp[0] = complete.load;
  assign tv_comp[1] = complete.store;
  assign tv_comp[2] = complete.lsu_head;

  wh_rob_tval #(
      .N      (N),
      .NUM_SRC(3)
  ) u_tval (
      .clk       (clk),
      .rst_n     (rst_n),
      .comp      (tv_comp),
      .head_idx  (head_q[ROB_IDX_BITS-1:0]),
      .kill_valid(kill_valid),
      .kill_idx  (branch.kill.rob_idx),
      .clear     (flushing),
      .tval      (tval_reg)
  );

  wh_rob_event u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .ev            (ev_q),
      .head_block_pc (cm_block_pc_q[0]),
      .head_offset   (cm_offset_q[0]),
      .head_rvc      (cm_rvc_q),
      .head_insn     (cm_insn_q[0]),
      .tval_reg      (tval_reg),
      .trap_valid    (trap.trap_valid),
      .trap_interrupt(trap.trap_interrupt),
      .trap_cause    (trap.trap_cause),
      .trap_tval     (trap.trap_tval),
      .trap_epc      (trap.trap_epc),
      .xret_valid    (trap.xret_valid),
      .xret_op       (trap.xret_op),
      .debug_entry   (trap.debug_entry),
      .debug_cause   (trap.debug_cause),
      .debug_pc      (trap.debug_pc),
      .target_pc     (trap.target_pc),
      .target_priv   (trap.target_priv),
      .debug_mode    (trap.debug_mode),
      .flush_kind    (flush_kind_q),
      .flush_pc      (flush_pc_q),
      .flush_fence_i (flush_fence_i_q),
      .trace_trap    (trace_trap_x1)
  );

  assign flush.valid = flushing;
  assign flush.kind = flush_kind_q;
  assign flush.pc = flush_pc_q;
  assign flush.fence_i = flushing && flush_fence_i_q;

  // ---------------------------------------------------------------------------
  // Outputs to dispatch, commit consumers, FTQ and CSR unit
  // ---------------------------------------------------------------------------
  logic ftq_release_q;
  ftq_idx_t ftq_release_idx_q;
  logic [2:0] retire_count_q;

  assign alloc.tail = tail_q;
  // Nothing is accepted in the trap stage and the flush cycle of an event, nor before the
  // I-cache invalidation of a fence.i is done
  assign alloc.free_count = (run && !inval_wait_q) ? free_q : '0;

  always_comb begin
    for (int unsigned j = 0; j < W; j++) begin
      commit.slot[j].valid = retire[j];
      commit.slot[j].rob_idx = head_plus[j][ROB_IDX_BITS-1:0];
      commit.slot[j].rd = win_static[j].rd;
      commit.slot[j].rd_valid = win_static[j].rd_valid;
      commit.slot[j].rd_fp = win_static[j].rd_fp;
      commit.slot[j].pdst = win_static[j].pdst;
      commit.slot[j].stale_pdst = win_static[j].stale_pdst;
      commit.slot[j].is_load = win_static[j].is_load;
      commit.slot[j].is_store = win_static[j].is_store;
      commit.slot[j].lq_idx = win_static[j].lq_idx;
      commit.slot[j].sq_idx = win_static[j].sq_idx;
      commit.slot[j].ftq_idx = win_static[j].ftq_idx;
      ftq.rd_idx[j] = win_static[j].ftq_idx;
    end
  end

  assign commit.head = head_q;
  // CSR accesses, AMOs and I/O loads and stores are performed once their unit sees them
  // at the published head, so such a head is not interruptible once published. An
  // interrupt must not wait behind them indefinitely: the privileged architecture
  // requires that an interrupt enabled by a CSR write is taken before the next
  // instruction, and a stream of loads or stores would otherwise never leave an
  // interruptible head. While an interrupt or a halt request is pending, a new head of
  // these kinds is withheld in its first cycle and the event is taken before it (the
  // same cycle's decision in wh_rob_retire); a cacheable load or store has not changed
  // anything yet and is executed again after the handler.
  assign head_side = count_q != '0 &&
      win_static[0].fu inside {FU_CSR, FU_AMO, FU_LOAD, FU_STORE};
  assign head_hold = head_side && !head_offered_q && (trap.irq_pending || trap.debug_req);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_offered_q <= 1'b0;
    end else if (flushing || retire[0]) begin
      head_offered_q <= 1'b0;
    end else if (commit.head_valid && head_side) begin
      head_offered_q <= 1'b1;
    end
  end

  // A head whose execute trigger fired is never published: it makes no access, its trap
  // or debug entry is taken at the head
  assign commit.head_valid = run && count_q != '0 && !(trap.debug_step && stepped_q) &&
      !head_hold && win_static[0].trig == TRIG_NONE;
  assign commit.ftq_release = ftq_release_q;
  assign commit.ftq_release_idx = ftq_release_idx_q;
  assign flush.dcache_clean_req = clean_req_q;

  // The FTQ frees the blocks older than the last retired instruction's block
  ftq_idx_t last_ftq_idx;

  always_comb begin
    last_ftq_idx = win_static[0].ftq_idx;
    for (int unsigned j = 1; j < W; j++) begin
      if (retire[j]) begin
        last_ftq_idx = win_static[j].ftq_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ftq_release_q <= 1'b0;
      retire_count_q <= '0;
    end else begin
      ftq_release_q <= retire[0];
      retire_count_q <= nret;
    end
  end

  // Datapath register, read only with ftq_release
  always_ff @(posedge clk) begin
    if (retire[0]) begin
      ftq_release_idx_q <= last_ftq_idx;
    end
  end

  assign trap.wfi_wait = wfi_wait;
  assign trap.retire_count = retire_count_q;
  assign trap.sq_empty = commit.sq_empty;

  // FP state at retirement, combinational in the commit cycle: the CSR unit ORs the flags
  // into fflags and sets mstatus.FS to Dirty at the end of it, before any younger CSR
  // instruction can read them (it reaches the head and lane 0 later). Only retiring
  // slots count: an instruction that traps, is killed or is flushed accrues nothing.
  fflags_t fflags_accrue;
  logic fp_dirty_any;

  always_comb begin
    fflags_accrue = '0;
    fp_dirty_any = 1'b0;
    for (int unsigned j = 0; j < W; j++) begin
      if (retire[j]) begin
        fflags_accrue = fflags_accrue | win_flags[j].fflags;
        fp_dirty_any = fp_dirty_any | win_static[j].fp_dirty;
      end
    end
  end

  assign trap.fflags_accrue = fflags_accrue;
  assign trap.fp_dirty = fp_dirty_any;

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------
  trace_trap_t tr_trap;

  wh_rob_trace #(
      .W(W)
  ) u_trace (
      .clk            (clk),
      .rst_n          (rst_n),
      .cm_valid       (cm_valid_q),
      .cm_count       (cm_count_q),
      .cm_block_pc    (cm_block_pc_q),
      .cm_offset      (cm_offset_q),
      .cm_insn        (cm_insn_q),
      .cm_rd          (cm_rd_q),
      .cm_rd_valid    (cm_rd_valid_q),
      .cm_rd_fp       (cm_rd_fp_q),
      .cm_pdst        (cm_pdst_q),
      .cm_priv        (cm_priv_q),
      .trap           (trace_trap_x1),
      .rf_preg        (prf.rd_preg),
      .rf_fp          (prf.rd_fp),
      .rf_data        (prf.rd_data),
      .tr_valid       (trace.valid),
      .tr_retire_count(trace.retire_count),
      .tr_pc          (trace.pc),
      .tr_insn        (trace.insn),
      .tr_rd_valid    (trace.rd_valid),
      .tr_rd_fp       (trace.rd_fp),
      .tr_rd          (trace.rd),
      .tr_rd_data     (trace.rd_data),
      .tr_priv        (trace.priv),
      .tr_trap        (tr_trap)
  );

  assign trace.trap_valid = tr_trap.valid;
  assign trace.trap_interrupt = tr_trap.irq;
  assign trace.trap_debug = tr_trap.debug;
  assign trace.trap_cause = tr_trap.cause;
  assign trace.trap_tval = tr_trap.tval;
  assign trace.trap_epc = tr_trap.epc;
  assign trace.trap_priv = tr_trap.priv;

  // ---------------------------------------------------------------------------
  // Performance events (registered)
  // ---------------------------------------------------------------------------
  perf_rob_t perf_d;
  perf_rob_t perf_q;
  logic recovery;
  logic recovery_q;

  // Top-down accounting: a cycle in which the ROB refuses dispatch because of a kill or a
  // commit event, and every following cycle up to the first one that dispatch writes, is a
  // recovery cycle (its empty dispatch slots count as bad speculation)
  assign recovery = !alloc_ok || recovery_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recovery_q <= 1'b0;
    end else begin
      recovery_q <= recovery && nalloc == '0;
    end
  end

  always_comb begin
    perf_d = '0;
    perf_d.insn_committed = nret;
    for (int unsigned j = 0; j < W; j++) begin
      if (retire[j]) begin
        perf_d.pairs_committed = perf_d.pairs_committed + 2'(win_static[j].pair_tail);
        perf_d.loads_committed = perf_d.loads_committed + 3'(win_static[j].is_load);
        perf_d.stores_committed = perf_d.stores_committed + 3'(win_static[j].is_store);
        perf_d.fp_committed = perf_d.fp_committed + 3'(win_static[j].fp_insn);
      end
    end
    perf_d.exception = trap.trap_valid && !ev_q.irq;
    perf_d.interrupt = trap.trap_valid && ev_q.irq;
    perf_d.flush = flushing;
    perf_d.order_violation_flush = ev_q.valid && ev_q.order_violation;
    perf_d.dispatched = nalloc;
    // Entries removed without retiring: those younger than a killed branch (the group of
    // the kill cycle is not written), every entry in the flush cycle
    if (flushing) begin
      perf_d.removed = count_q;
    end else if (kill_valid) begin
      perf_d.removed = count_q - kill_dist;
    end
    perf_d.recovery = recovery;
    perf_d.head_mem_wait = count_q != '0 && (win_static[0].is_load || win_static[0].is_store) &&
        !win_flags[0].done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_d;
    end
  end

  assign perf.rob = perf_q;

endmodule
