// wh_pmu: performance monitor of the wh_core (mcycle, minstret, mhpmcounter3..10).
//
// Function: registers every wh_perf_if record, the counting privilege, the branch kill, the
//   issue ports' ROB indices, the ROB head and the flush each cycle, and counts from the
//   registered copies: mcycle 1 a cycle, minstret the retired instructions, mhpmcounterN the
//   event its mhpmeventN selects (numbers in wh_pmu_pkg; top-down slots from wh_pmu_topdown,
//   misprediction restarts from wh_pmu_restart). No count while the mcountinhibit bit is
//   set, while stop_count is high (debug mode with dcsr.stopcount), or (mhpmcounterN) in a
//   mode whose MINH, SINH or UINH bit is set; stop_count and the mode are registered with
//   the records. A CSR write sets a counter and wins over that cycle's increment; the
//   writer (serializing: it retires alone after its write, then is flushed) is not counted
//   by the counter it writes: the next nonzero retire count of minstret and of events 2 and
//   81 is reduced by one, and the next flush record is not counted by event 67. An
//   increment of mhpmcounterN that carries out of bit 63 sets mhpmeventN.OF and, if OF was
//   clear, raises ovf_irq.
// Latency: events of cycle e are in the counters at the end of e+1 (e+2 for the units that
//   register their records); a write of cycle w is read back from w+1; ovf_irq one cycle
//   after the overflowing increment. CSR reads (wh_pmu_csr_if) are combinational.
// Handshakes: none.
module wh_pmu
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_pmu_pkg::*;
#(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  input  logic          clk,
  input  logic          rst_n,
  // Events of every unit
  wh_perf_if.pmu        perf,
  // Counter CSRs
  wh_pmu_csr_if.pmu     csr,
  // Branch kill, issue ports, ROB head and flush (misprediction restarts)
  wh_branch_if.sink     branch,
  wh_issue_if.mon       issue,
  wh_commit_if.sink     commit,
  wh_flush_if.sink      flush
);

  localparam int unsigned W = CFG.decode_width;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_pmu: configuration record rejected by cfg_check");
  end
  if (commit.WIDTH != W) begin : g_check_commit
    $fatal(1, "wh_pmu: the commit interface must have WIDTH = decode_width");
  end

  localparam logic [10:0] INHIBIT_WMASK = 11'h7FD;
  localparam csr_addr_t CSR_MHPMCOUNTER31 = 12'hB1F;
  localparam csr_addr_t CSR_HPMCOUNTER31 = 12'hC1F;
  localparam csr_addr_t CSR_MHPMEVENT31 = 12'h33F;

  // ---------------------------------------------------------------------------
  // Registered events, privilege, kill, issue ports and ROB head
  // ---------------------------------------------------------------------------
  perf_frontend_t fe_q;
  perf_decode_t de_q;
  perf_rename_t rn_q;
  perf_issue_t is_q;
  perf_execute_t ex_q;
  perf_lsu_t ls_q;
  perf_dcache_t dc_q;
  perf_mmu_t mm_q;
  perf_rob_t rb_q;
  priv_e priv_q;
  logic stop_q;             // stop_count of the cycle whose records are registered
  br_kill_t kill_q;
  logic [NUM_PORTS-1:0] iss_valid_q;
  rob_idx_t [NUM_PORTS-1:0] iss_idx_q;
  rob_idx_t head_q;
  logic [2:0] nret_q;
  logic flush_q;
  logic [2:0] nret;

  always_comb begin
    nret = '0;
    for (int unsigned j = 0; j < W; j++) begin
      nret = nret + 3'(commit.slot[j].valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fe_q <= '0;
      de_q <= '0;
      rn_q <= '0;
      is_q <= '0;
      ex_q <= '0;
      ls_q <= '0;
      dc_q <= '0;
      mm_q <= '0;
      rb_q <= '0;
      priv_q <= PRIV_M;
      stop_q <= 1'b0;
      kill_q <= '0;
      iss_valid_q <= '0;
      head_q <= '0;
      nret_q <= '0;
      flush_q <= 1'b0;
    end else begin
      fe_q <= perf.frontend;
      de_q <= perf.decode;
      rn_q <= perf.rename;
      is_q <= perf.issue;
      ex_q <= perf.execute;
      ls_q <= perf.lsu;
      dc_q <= perf.dcache;
      mm_q <= perf.mmu;
      rb_q <= perf.rob;
      priv_q <= csr.count_priv;
      stop_q <= csr.stop_count;
      kill_q <= branch.kill;
      iss_valid_q <= issue.valid;
      head_q <= commit.head[ROB_IDX_BITS-1:0];
      nret_q <= nret;
      flush_q <= flush.valid;
    end
  end

  // Datapath register, loaded with the port's valid and read only with iss_valid_q
  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (issue.valid[p]) begin
        iss_idx_q[p] <= issue.uop[p].rob_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events computed here: top-down slots, misprediction restarts
  // ---------------------------------------------------------------------------
  topdown_t td;
  restart_t rs;

  wh_pmu_topdown #(
      .W(W)
  ) u_topdown (
      .rob   (rb_q),
      .rename(rn_q),
      .td    (td)
  );

  wh_pmu_restart #(
      .N(CFG.rob_entries),
      .W(W)
  ) u_restart (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill_valid (kill_q.valid),
      .kill_idx   (kill_q.rob_idx),
      .issue_valid(iss_valid_q),
      .issue_idx  (iss_idx_q),
      .head       (head_q),
      .nret       (nret_q),
      .fetch_miss (fe_q.icache_miss || mm_q.itlb_miss),
      .flush      (flush_q),
      .done       (rs)
  );

  // ---------------------------------------------------------------------------
  // Event table (counts of the registered cycle)
  // ---------------------------------------------------------------------------
  event_count_t ev_cnt[NUM_EVENTS];
  logic rs_hit;
  logic rs_miss;
  logic rs_over;

  assign rs_hit = rs.valid && !rs.miss;
  assign rs_miss = rs.valid && rs.miss;
  assign rs_over = rs.cycles > event_count_t'(RESTART_TARGET);

  always_comb begin
    for (int unsigned e = 0; e < NUM_EVENTS; e++) begin
      ev_cnt[e] = '0;
    end
    ev_cnt[EV_CYCLES] = event_count_t'(1);
    ev_cnt[EV_INSN_RETIRED] = event_count_t'(rb_q.insn_committed);
    ev_cnt[EV_INSN_ISSUED] = event_count_t'(is_q.issued);
    ev_cnt[EV_FETCH_BUBBLE] = event_count_t'(fe_q.fetch_bubble);
    ev_cnt[EV_PAIRS_FORMED] = event_count_t'(rn_q.pairs_formed);
    ev_cnt[EV_PAIRS_RETIRED] = event_count_t'(rb_q.pairs_committed);
    ev_cnt[EV_REFUSE_CYCLE] = event_count_t'(de_q.refuse_cycle);
    ev_cnt[EV_REFUSE_STORE_LOAD] = event_count_t'(de_q.refuse_store_load);
    ev_cnt[EV_REFUSE_SERIALIZING] = event_count_t'(de_q.refuse_serializing);
    ev_cnt[EV_REFUSE_INDIRECT] = event_count_t'(de_q.refuse_indirect);
    ev_cnt[EV_REFUSE_TWO_TAKEN] = event_count_t'(de_q.refuse_two_taken);
    ev_cnt[EV_REFUSE_HARMFUL] = event_count_t'(de_q.refuse_harmful);
    ev_cnt[EV_POINTER_REJECTED] = event_count_t'(rn_q.pointers_rejected);
    ev_cnt[EV_MPT_POINTER_STALE] = event_count_t'(de_q.mpt_pointer_stale);
    ev_cnt[EV_PAIR_SPLIT] = event_count_t'(is_q.pair_split);
    ev_cnt[EV_PAIR_HARMFUL_FEEDBACK] = event_count_t'(is_q.pair_harmful_feedback);
    ev_cnt[EV_REPLAY_DCACHE_MISS] = event_count_t'(is_q.replay_dcache_miss);
    ev_cnt[EV_REPLAY_BANK_CONFLICT] = event_count_t'(is_q.replay_bank_conflict);
    ev_cnt[EV_REPLAY_DTLB_MISS] = event_count_t'(is_q.replay_dtlb_miss);
    ev_cnt[EV_REPLAY_FORWARD_FAIL] = event_count_t'(is_q.replay_forward_fail);
    ev_cnt[EV_REPLAY_SQUASHED] = event_count_t'(ex_q.replay_squashed);
    ev_cnt[EV_LOAD_WAIT_STORE] = event_count_t'(ls_q.load_wait_store);
    ev_cnt[EV_ICACHE_MISS] = event_count_t'(fe_q.icache_miss);
    ev_cnt[EV_ICACHE_PREFETCH] = event_count_t'(fe_q.icache_prefetch);
    ev_cnt[EV_DCACHE_MISS] = event_count_t'(dc_q.dcache_miss);
    ev_cnt[EV_DCACHE_SECONDARY_MISS] = event_count_t'(dc_q.secondary_miss);
    ev_cnt[EV_DCACHE_WRITEBACK] = event_count_t'(dc_q.dcache_writeback);
    ev_cnt[EV_MSHR_FULL] = event_count_t'(dc_q.mshr_full_cycle);
    ev_cnt[EV_DCACHE_BANK_CONFLICT] = event_count_t'(dc_q.bank_conflict);
    ev_cnt[EV_STORE_FORWARD] = event_count_t'(ls_q.store_forward);
    ev_cnt[EV_IO_ACCESS] = event_count_t'(ls_q.io_access);
    ev_cnt[EV_ORDER_VIOLATION] = event_count_t'(ls_q.order_violation);
    ev_cnt[EV_ITLB_MISS] = event_count_t'(mm_q.itlb_miss);
    ev_cnt[EV_DTLB_MISS] = event_count_t'(mm_q.dtlb_miss);
    ev_cnt[EV_ITLB_WALK] = event_count_t'(mm_q.itlb_walk);
    ev_cnt[EV_DTLB_WALK] = event_count_t'(mm_q.dtlb_walk);
    ev_cnt[EV_BR_RESOLVED] = event_count_t'(ex_q.br_resolved);
    ev_cnt[EV_BR_MISPREDICT] = event_count_t'(ex_q.br_mispredict);
    ev_cnt[EV_IF2_REDIRECT] = event_count_t'(fe_q.if2_redirect);
    ev_cnt[EV_BTB_MISS_TAKEN] = event_count_t'(fe_q.btb_miss_taken);
    ev_cnt[EV_STALL_ROB] = event_count_t'(rn_q.dispatch_stall_rob);
    ev_cnt[EV_STALL_IQ] = event_count_t'(rn_q.dispatch_stall_iq);
    ev_cnt[EV_STALL_LQ] = event_count_t'(rn_q.dispatch_stall_lq);
    ev_cnt[EV_STALL_SQ] = event_count_t'(rn_q.dispatch_stall_sq);
    ev_cnt[EV_STALL_PREG] = event_count_t'(rn_q.dispatch_stall_preg);
    ev_cnt[EV_STALL_CHECKPOINT] = event_count_t'(rn_q.dispatch_stall_checkpoint);
    ev_cnt[EV_ORDER_FLUSH] = event_count_t'(rb_q.order_violation_flush);
    ev_cnt[EV_EXCEPTION] = event_count_t'(rb_q.exception);
    ev_cnt[EV_INTERRUPT] = event_count_t'(rb_q.interrupt);
    ev_cnt[EV_FLUSH] = event_count_t'(rb_q.flush);
    ev_cnt[EV_LOADS_RETIRED] = event_count_t'(rb_q.loads_committed);
    ev_cnt[EV_STORES_RETIRED] = event_count_t'(rb_q.stores_committed);
    ev_cnt[EV_TD_SLOTS] = td.slots;
    ev_cnt[EV_TD_RETIRING] = td.retiring;
    ev_cnt[EV_TD_BAD_SPEC] = td.bad_spec;
    ev_cnt[EV_TD_FRONTEND] = td.frontend;
    ev_cnt[EV_TD_BACKEND_MEM] = td.backend_mem;
    ev_cnt[EV_TD_BACKEND_CORE] = td.backend_core;
    ev_cnt[EV_RESTART_HIT] = event_count_t'(rs_hit);
    ev_cnt[EV_RESTART_HIT_CYCLES] = rs_hit ? rs.cycles : '0;
    ev_cnt[EV_RESTART_HIT_OVER] = event_count_t'(rs_hit && rs_over);
    ev_cnt[EV_RESTART_MISS] = event_count_t'(rs_miss);
    ev_cnt[EV_RESTART_MISS_CYCLES] = rs_miss ? rs.cycles : '0;
    ev_cnt[EV_RESTART_MISS_OVER] = event_count_t'(rs_miss && rs_over);
    ev_cnt[EV_FP_ISSUED] = event_count_t'(is_q.fp_issued);
    ev_cnt[EV_FP_PAIRS_FORMED] = event_count_t'(rn_q.fp_pairs_formed);
    ev_cnt[EV_REFUSE_FP_SOURCES] = event_count_t'(de_q.refuse_fp_sources);
    ev_cnt[EV_STALL_FP_PREG] = event_count_t'(rn_q.dispatch_stall_fp_preg);
    ev_cnt[EV_FP_RETIRED] = event_count_t'(rb_q.fp_committed);
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  logic [10:0] inhibit_q;
  hpm_event_t event_q[NUM_HPM];
  logic skip_q;                 // minstret was written: its writer's retirement is not counted
  logic [NUM_HPM-1:0] hpm_skip_q;  // the same for each mhpmcounterN
  logic [NUM_HPM-1:0] hpm_flush_skip_q;  // mhpmcounterN was written: its writer's flush

  logic wr_inhibit;
  logic [NUM_HPM-1:0] wr_event;
  logic wr_mcycle;
  logic wr_minstret;
  logic [NUM_HPM-1:0] wr_hpm;
  logic [NUM_HPM-1:0] hpm_ovf;

  always_comb begin
    wr_inhibit = csr.wr_valid && csr.wr_addr == CSR_MCOUNTINHIBIT;
    wr_mcycle = csr.wr_valid && csr.wr_addr == CSR_MCYCLE;
    wr_minstret = csr.wr_valid && csr.wr_addr == CSR_MINSTRET;
    for (int unsigned k = 0; k < NUM_HPM; k++) begin
      wr_event[k] = csr.wr_valid && csr.wr_addr == CSR_MHPMEVENT3 + csr_addr_t'(k);
      wr_hpm[k] = csr.wr_valid && csr.wr_addr == CSR_MHPMCOUNTER3 + csr_addr_t'(k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inhibit_q <= '0;
      skip_q <= 1'b0;
      hpm_skip_q <= '0;
      hpm_flush_skip_q <= '0;
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        event_q[k] <= '{of: 1'b0, minh: 1'b0, sinh: 1'b0, uinh: 1'b0, num: EV_NONE};
      end
    end else begin
      if (wr_inhibit) begin
        inhibit_q <= csr.wr_data[10:0] & INHIBIT_WMASK;
      end
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        if (wr_event[k]) begin
          event_q[k].minh <= csr.wr_data[MHPMEVENT_MINH];
          event_q[k].sinh <= csr.wr_data[MHPMEVENT_SINH];
          event_q[k].uinh <= csr.wr_data[MHPMEVENT_UINH];
          event_q[k].num <= csr.wr_data[7:0];
        end
        // An overflow in the cycle of a write sets OF after the write
        if (hpm_ovf[k]) begin
          event_q[k].of <= 1'b1;
        end else if (wr_event[k]) begin
          event_q[k].of <= csr.wr_data[MHPMEVENT_OF];
        end
      end
      // The instruction that writes minstret retires after the write: its own retirement
      // is the next nonzero retire count
      if (wr_minstret) begin
        skip_q <= 1'b1;
      end else if (rb_q.insn_committed != '0) begin
        skip_q <= 1'b0;
      end
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        if (wr_hpm[k]) begin
          hpm_skip_q[k] <= 1'b1;
        end else if (rb_q.insn_committed != '0) begin
          hpm_skip_q[k] <= 1'b0;
        end
        // Its flush at commit follows its retirement: the next flush record
        if (wr_hpm[k]) begin
          hpm_flush_skip_q[k] <= 1'b1;
        end else if (rb_q.flush) begin
          hpm_flush_skip_q[k] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [63:0] mcycle;
  logic [63:0] minstret;
  logic [63:0] hpm[NUM_HPM];
  event_count_t instret_inc;
  logic [NUM_HPM-1:0] mode_inhibit;
  logic ovf_irq_q;

  logic [2:0] instret_count;
  logic [2:0] retired_less_one;  // the retire count without the writer of a counter

  assign retired_less_one = rb_q.insn_committed - 3'd1;
  assign instret_count = (skip_q && rb_q.insn_committed != '0) ? retired_less_one :
      rb_q.insn_committed;
  assign instret_inc = event_count_t'(instret_count);

  wh_pmu_counter u_mcycle (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(!inhibit_q[0] && !csr.stop_count),
      .inc     (event_count_t'(1)),
      .wr_en   (wr_mcycle),
      .wr_data (csr.wr_data),
      .value   (mcycle),
      .ovf     ()
  );

  wh_pmu_counter u_minstret (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(!inhibit_q[2] && !stop_q),
      .inc     (instret_inc),
      .wr_en   (wr_minstret),
      .wr_data (csr.wr_data),
      .value   (minstret),
      .ovf     ()
  );

  for (genvar k = 0; k < NUM_HPM; k++) begin : g_hpm
    event_count_t inc;
    logic retire_event;
    logic skip_writer;
    logic skip_flush;
    // Events 2 and 81 count retirements (td.retiring is the retire count): after a write
    // of this counter, its writer's retirement is the next nonzero count. Event 67 counts
    // flush records: its writer's flush is the next one.
    assign retire_event = (event_q[k].num == EV_INSN_RETIRED) ||
        (event_q[k].num == EV_TD_RETIRING);
    assign skip_writer = hpm_skip_q[k] && retire_event && (rb_q.insn_committed != '0);
    assign skip_flush = hpm_flush_skip_q[k] && (event_q[k].num == EV_FLUSH);
    always_comb begin
      if (skip_writer) begin
        inc = event_count_t'(retired_less_one);
      end else if (skip_flush) begin
        inc = '0;
      end else begin
        inc = ev_cnt[event_q[k].num];
      end
    end
    // Mode filter (Sscofpmf) by the privilege registered with the events
    assign mode_inhibit[k] = (priv_q == PRIV_M && event_q[k].minh) ||
        (priv_q == PRIV_S && event_q[k].sinh) || (priv_q == PRIV_U && event_q[k].uinh);

    wh_pmu_counter u_counter (
        .clk     (clk),
        .rst_n   (rst_n),
        .count_en(!inhibit_q[3+k] && !stop_q && !mode_inhibit[k]),
        .inc     (inc),
        .wr_en   (wr_hpm[k]),
        .wr_data (csr.wr_data),
        .value   (hpm[k]),
        .ovf     (hpm_ovf[k])
    );
  end

  // Local counter-overflow interrupt request: an overflow of a counter whose OF is clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovf_irq_q <= 1'b0;
    end else begin
      ovf_irq_q <= 1'b0;
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        if (hpm_ovf[k] && !event_q[k].of) begin
          ovf_irq_q <= 1'b1;
        end
      end
    end
  end

  assign csr.ovf_irq = ovf_irq_q;

  // ---------------------------------------------------------------------------
  // CSR read decode (machine counters, user aliases, inhibit, event selectors, scountovf)
  // ---------------------------------------------------------------------------
  always_comb begin
    csr_addr_t a;
    a = csr.rd_addr;
    csr.rd_hit = 1'b0;
    csr.rd_data = '0;
    if (a == CSR_MCYCLE || a == CSR_CYCLE) begin
      csr.rd_hit = 1'b1;
      csr.rd_data = mcycle;
    end else if (a == CSR_MINSTRET || a == CSR_INSTRET) begin
      csr.rd_hit = 1'b1;
      csr.rd_data = minstret;
    end else if ((a >= CSR_MHPMCOUNTER3 && a <= CSR_MHPMCOUNTER31) ||
                 (a >= CSR_HPMCOUNTER3 && a <= CSR_HPMCOUNTER31)) begin
      // mhpmcounter11 .. 31 and hpmcounter11 .. 31 read 0
      csr.rd_hit = 1'b1;
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        if (a[4:0] == 5'(3 + k)) begin
          csr.rd_data = hpm[k];
        end
      end
    end else if (a == CSR_MCOUNTINHIBIT) begin
      csr.rd_hit = 1'b1;
      csr.rd_data = {53'd0, inhibit_q};
    end else if (a >= CSR_MHPMEVENT3 && a <= CSR_MHPMEVENT31) begin
      // mhpmevent11 .. 31 read 0
      csr.rd_hit = 1'b1;
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        if (a[4:0] == 5'(3 + k)) begin
          csr.rd_data[MHPMEVENT_OF] = event_q[k].of;
          csr.rd_data[MHPMEVENT_MINH] = event_q[k].minh;
          csr.rd_data[MHPMEVENT_SINH] = event_q[k].sinh;
          csr.rd_data[MHPMEVENT_UINH] = event_q[k].uinh;
          csr.rd_data[7:0] = event_q[k].num;
        end
      end
    end else if (a == CSR_SCOUNTOVF) begin
      csr.rd_hit = 1'b1;
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        csr.rd_data[3+k] = event_q[k].of;
      end
    end
  end

  // Only the ROB indices of the issue ports and the head are used here
  (* unused *) logic unused_inputs;
  assign unused_inputs = ^{issue.uop, commit.head[ROB_IDX_BITS], commit.slot,
                           commit.ftq_release, commit.ftq_release_idx, commit.head_valid,
                           branch.resolve, branch.kill_resolve, kill_q.br_tag, flush.kind,
                           flush.pc, flush.fence_i, flush.icache_inval_done};

endmodule
