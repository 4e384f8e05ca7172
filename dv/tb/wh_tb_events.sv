// wh_tb_events: totals of the core's performance-event records over a run, read from the
// performance interface inside wh_core (the records the performance monitor counts).
// report() prints one line per unit; the totals start when core reset is released and
// cover the whole run, so they explain where the cycles of a test went (mispredicts,
// replays, misses, dispatch stalls) next to the program's own counter measurement.
// It also measures the misprediction restart: from a branch's resolution (EX, cycle r;
// the kill is seen in r+1) to the select cycle of the first instruction dispatched after
// the kill (the issue record is seen one cycle after select), against the requirement
// of at most 14 cycles; a new kill or a flush at commit abandons a restart not yet ended.
// The bound applies to restarts whose correct-path fetch hits in the L1 I-cache and the
// ITLB (architecture, decisions after the first integration): a restart during which a
// fetch request of the correct path misses (the I-cache answers with a miss: the line or
// its translation is not there, also while a refill or walk for it is already under way)
// is counted and reported apart, and so is a restart over the target that older
// instructions held up: its correct-path instructions dispatched before the first select
// all waited for a source register or for the ROB head, or dispatch stalled on a ROB,
// issue queue, load/store queue, register or checkpoint resource that older instructions
// held. That measurement is an independent cross-check of the core's restart counters:
// over all classes, the restarts the performance monitor reports (its wh_pmu_restart
// record) must agree in number, in total cycles and in those over the target. Top-down
// identity: every cycle, the monitor's top-down slot counts summed since its reset plus
// the instructions in the ROB must equal W slots a cycle (the registers chapter,
// "Top-down slots"), and its retiring slots must equal the retire counts of the commit
// trace (same lag); check() returns the first violation.
// The records also feed the covergroups of wh_tb_cov_events. F and D: totals of the FP
// event records (FP pairs formed, FP instructions issued on P6 and P7, F and D
// instructions retired, FP pairs refused for their sources, dispatch stalls for an FP
// register), and the cover point c_fp_pair_formed (an FP pair dispatched as one entry).
module wh_tb_events #(
  parameter int unsigned W = 4
) (
  input logic                       clk,
  input logic                       rst_n,
  input wh_core_pkg::perf_frontend_t frontend,
  input wh_core_pkg::perf_decode_t   decode,
  input wh_core_pkg::perf_rename_t   rename,
  input wh_core_pkg::perf_issue_t    issue,
  input wh_core_pkg::perf_execute_t  execute,
  input wh_core_pkg::perf_lsu_t      lsu,
  input wh_core_pkg::perf_dcache_t   dcache,
  input wh_core_pkg::perf_mmu_t      mmu,
  input wh_core_pkg::perf_rob_t      rob,
  // Kill, dispatch into the issue queue and issue, for the misprediction restart
  input wh_core_pkg::br_kill_t       kill,
  // The I-cache answers a live fetch request with a miss (line or translation absent)
  input logic                        fetch_miss,
  input logic [W-1:0]                iq_valid,
  input wh_core_pkg::iq_entry_t [W-1:0] iq_entry,
  input logic [W-1:0]                rob_valid,
  input wh_core_pkg::rob_entry_t [W-1:0] rob_entry,
  input logic [wh_core_pkg::NUM_PORTS-1:0] iss_valid,
  input wh_core_pkg::exe_uop_t [wh_core_pkg::NUM_PORTS-1:0] iss_uop,
  // Flush at commit (abandons a restart)
  input logic                        flush,
  // The performance monitor's reset and records (top-down slots, restarts), the ROB
  // occupancy and the commit trace's retire count
  input logic                        pmu_rst_n,
  input wh_pmu_pkg::topdown_t        td,
  input wh_pmu_pkg::restart_t        rs,
  input logic [wh_core_pkg::ROB_IDX_BITS:0] rob_count,
  input logic [2:0]                  trace_retire_count,
  // Commit trace: retired instructions and trap records (independent event figures)
  input logic [3:0]                  trace_valid,
  input logic [3:0][31:0]            trace_insn,
  input logic                        trace_trap_valid,
  input logic                        trace_trap_interrupt,
  input logic                        trace_trap_debug
);
  localparam int unsigned RESTART_TARGET = 14;

  // Covergroups over the same records (pairing, replay, ordering, MMU)
  wh_tb_pkg::wh_tb_cov_events cov;
  initial cov = new();

  always @(posedge clk) begin
    if (rst_n) begin
      cov.sample({
                 rob.pairs_committed != 0,
                 execute.br_mispredict,
                 mmu.dtlb_walk,
                 mmu.itlb_walk,
                 lsu.load_wait_store != 0,
                 lsu.store_forward,
                 rob.order_violation_flush,
                 lsu.order_violation,
                 issue.replay_forward_fail,
                 issue.replay_dtlb_miss,
                 issue.replay_bank_conflict,
                 issue.replay_dcache_miss,
                 decode.mpt_pointer_stale,
                 rename.pointers_rejected != 0,
                 issue.pair_harmful_feedback,
                 issue.pair_split,
                 rename.pairs_formed > 1,
                 rename.pairs_formed != 0
                 });
    end
  end
  localparam int unsigned NROB = 2 ** wh_core_pkg::ROB_IDX_BITS;

  longint unsigned cycles;
  longint unsigned fetch_bubble, icache_miss, icache_prefetch, btb_miss_taken;
  longint unsigned refuse_cycle, refuse_store_load, refuse_serializing, refuse_indirect;
  longint unsigned refuse_two_taken, refuse_harmful, mpt_pointer_stale;
  longint unsigned pairs_formed, pointers_rejected;
  longint unsigned stall_rob, stall_iq, stall_lsq, stall_preg, stall_checkpoint;
  longint unsigned pair_split, pair_harmful, issued;
  longint unsigned replay_miss, replay_bank, replay_dtlb, replay_forward;
  longint unsigned br_resolved, br_mispredict;
  longint unsigned order_violation, store_forward, load_wait_store;
  longint unsigned dcache_miss, dcache_writeback, mshr_full, bank_conflict;
  longint unsigned itlb_miss, dtlb_miss, itlb_walk, dtlb_walk;
  longint unsigned committed, pairs_committed, exceptions, interrupts, flushes;
  longint unsigned loads_committed, stores_committed;
  // Misprediction restart
  bit              after_kill[NROB];
  bit              restart_wait;
  longint unsigned kill_cycle;
  longint unsigned restarts, restart_sum, restart_min, restart_max, restart_over;
  // The monitor's restart records and top-down sums
  longint unsigned hw_restarts[2], hw_restart_sum[2], hw_restart_over[2];
  longint unsigned td_cycles, td_slots, td_retiring, td_bad, td_fe, td_mem, td_core;
  longint unsigned trace_retired;
  logic [wh_core_pkg::ROB_IDX_BITS:0] rob_count_q;
  // Event figures from the commit trace, against the ROB's event records (events 2, 68,
  // 69, 65 and 66 of the registers chapter); the records lag the trace by one cycle less
  longint unsigned tr_insns, tr_loads, tr_stores, tr_exc, tr_exc_dbg, tr_irq;
  longint unsigned ev_insns, ev_loads, ev_stores, ev_exc, ev_irq;
  wh_core_pkg::perf_rob_t rob_q;
  string td_error = "";
  longint unsigned td_checks = 0;
  longint unsigned td_empty_checks = 0;
  bit              restart_fetch_miss;
  bit              restart_ready_ds;
  bit              restart_stalled;
  bit              restart_done;
  longint unsigned restarts_flushed;
  longint unsigned restart_lat;
  longint unsigned miss_restarts, miss_restart_sum, miss_restart_max, miss_restart_over;
  longint unsigned wait_restarts, wait_restart_sum, wait_restart_max;

  // An issue-queue entry whose sources are all available when it is dispatched
  function automatic bit entry_ready(wh_core_pkg::iq_entry_t e);
    if (e.at_head_only) return 1'b0;
    for (int unsigned k = 0; k < wh_core_pkg::IQ_SRCS; k++) begin
      if (e.src[k].valid && !e.src[k].ready) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_wait <= 1'b0;
      restarts <= 0;
      restart_sum <= 0;
      restart_min <= '1;
      restart_max <= 0;
      restart_over <= 0;
      restart_fetch_miss <= 1'b0;
      restart_ready_ds <= 1'b0;
      restart_stalled <= 1'b0;
      restarts_flushed <= 0;
      miss_restarts <= 0;
      miss_restart_sum <= 0;
      miss_restart_max <= 0;
      miss_restart_over <= 0;
      wait_restarts <= 0;
      wait_restart_sum <= 0;
      wait_restart_max <= 0;
    end else if (flush) begin
      // A flush at commit abandons the restart, also one that a kill of the flush cycle
      // (a resolution in the trap stage) would begin
      restart_wait <= 1'b0;
    end else if (kill.valid) begin
      // A new kill restarts the measurement (the older one's correct path is killed too)
      foreach (after_kill[i]) after_kill[i] <= 1'b0;
      restart_wait <= 1'b1;
      restart_fetch_miss <= 1'b0;
      restart_ready_ds <= 1'b0;
      restart_stalled <= 1'b0;
      kill_cycle <= cycles;
    end else if (restart_wait && rob.flush) begin
      // A flush from commit (an older instruction's event) drops the correct path too:
      // that restart is not measured
      restart_wait <= 1'b0;
      restarts_flushed <= restarts_flushed + 1;
    end else if (restart_wait) begin
      if (fetch_miss) restart_fetch_miss <= 1'b1;
      if (rename.dispatch_stall_rob || rename.dispatch_stall_iq || rename.dispatch_stall_lq ||
          rename.dispatch_stall_sq ||
          rename.dispatch_stall_preg || rename.dispatch_stall_checkpoint) begin
        restart_stalled <= 1'b1;
      end
      for (int unsigned k = 0; k < W; k++) begin
        if (iq_valid[k]) after_kill[iq_entry[k].head.rob_idx] <= 1'b1;
        if (iq_valid[k] && entry_ready(iq_entry[k])) restart_ready_ds <= 1'b1;
      end
      // Issue record in cycle c: selected in c-1; resolution in kill_cycle-1 (the restart
      // ends at the first issue, as the registers chapter defines it)
      restart_done = 1'b0;
      restart_lat = 0;
      for (int unsigned p = 0; p < wh_core_pkg::NUM_PORTS; p++) begin
        if (iss_valid[p] && after_kill[iss_uop[p].rob_idx]) begin
          restart_done = 1'b1;
          restart_lat = cycles - kill_cycle;
        end
      end
      if (restart_done) begin
        restart_wait <= 1'b0;
        if (restart_fetch_miss || fetch_miss) begin
          miss_restarts <= miss_restarts + 1;
          miss_restart_sum <= miss_restart_sum + restart_lat;
          if (restart_lat > miss_restart_max) miss_restart_max <= restart_lat;
          if (restart_lat > RESTART_TARGET) miss_restart_over <= miss_restart_over + 1;
        end else if ((!restart_ready_ds || restart_stalled) && restart_lat > RESTART_TARGET) begin
          wait_restarts <= wait_restarts + 1;
          wait_restart_sum <= wait_restart_sum + restart_lat;
          if (restart_lat > wait_restart_max) wait_restart_max <= restart_lat;
        end else begin
          restarts <= restarts + 1;
          restart_sum <= restart_sum + restart_lat;
          if (restart_lat < restart_min) restart_min <= restart_lat;
          if (restart_lat > restart_max) restart_max <= restart_lat;
          if (restart_lat > RESTART_TARGET) restart_over <= restart_over + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles <= 0;
      {fetch_bubble, icache_miss, icache_prefetch, btb_miss_taken} <= '0;
      {refuse_cycle, refuse_store_load, refuse_serializing, refuse_indirect} <= '0;
      {refuse_two_taken, refuse_harmful, mpt_pointer_stale} <= '0;
      {pairs_formed, pointers_rejected} <= '0;
      {stall_rob, stall_iq, stall_lsq, stall_preg, stall_checkpoint} <= '0;
      {pair_split, pair_harmful, issued} <= '0;
      {replay_miss, replay_bank, replay_dtlb, replay_forward} <= '0;
      {br_resolved, br_mispredict} <= '0;
      {order_violation, store_forward, load_wait_store} <= '0;
      {dcache_miss, dcache_writeback, mshr_full, bank_conflict} <= '0;
      {itlb_miss, dtlb_miss, itlb_walk, dtlb_walk} <= '0;
      {committed, pairs_committed, exceptions, interrupts, flushes} <= '0;
      {loads_committed, stores_committed} <= '0;
    end else begin
      cycles <= cycles + 1;
      fetch_bubble <= fetch_bubble + 64'(frontend.fetch_bubble);
      icache_miss <= icache_miss + 64'(frontend.icache_miss);
      icache_prefetch <= icache_prefetch + 64'(frontend.icache_prefetch);
      btb_miss_taken <= btb_miss_taken + 64'(frontend.btb_miss_taken);
      refuse_cycle <= refuse_cycle + 64'(decode.refuse_cycle);
      refuse_store_load <= refuse_store_load + 64'(decode.refuse_store_load);
      refuse_serializing <= refuse_serializing + 64'(decode.refuse_serializing);
      refuse_indirect <= refuse_indirect + 64'(decode.refuse_indirect);
      refuse_two_taken <= refuse_two_taken + 64'(decode.refuse_two_taken);
      refuse_harmful <= refuse_harmful + 64'(decode.refuse_harmful);
      mpt_pointer_stale <= mpt_pointer_stale + 64'(decode.mpt_pointer_stale);
      pairs_formed <= pairs_formed + 64'(rename.pairs_formed);
      pointers_rejected <= pointers_rejected + 64'(rename.pointers_rejected);
      stall_rob <= stall_rob + 64'(rename.dispatch_stall_rob);
      stall_iq <= stall_iq + 64'(rename.dispatch_stall_iq);
      stall_lsq <= stall_lsq + 64'(rename.dispatch_stall_lq) + 64'(rename.dispatch_stall_sq);
      stall_preg <= stall_preg + 64'(rename.dispatch_stall_preg);
      stall_checkpoint <= stall_checkpoint + 64'(rename.dispatch_stall_checkpoint);
      pair_split <= pair_split + 64'(issue.pair_split);
      pair_harmful <= pair_harmful + 64'(issue.pair_harmful_feedback);
      issued <= issued + 64'(issue.issued);
      replay_miss <= replay_miss + 64'(issue.replay_dcache_miss);
      replay_bank <= replay_bank + 64'(issue.replay_bank_conflict);
      replay_dtlb <= replay_dtlb + 64'(issue.replay_dtlb_miss);
      replay_forward <= replay_forward + 64'(issue.replay_forward_fail);
      br_resolved <= br_resolved + 64'(execute.br_resolved);
      br_mispredict <= br_mispredict + 64'(execute.br_mispredict);
      order_violation <= order_violation + 64'(lsu.order_violation);
      store_forward <= store_forward + 64'(lsu.store_forward);
      load_wait_store <= load_wait_store + 64'(lsu.load_wait_store);
      dcache_miss <= dcache_miss + 64'(dcache.dcache_miss);
      dcache_writeback <= dcache_writeback + 64'(dcache.dcache_writeback);
      mshr_full <= mshr_full + 64'(dcache.mshr_full_cycle);
      bank_conflict <= bank_conflict + 64'(dcache.bank_conflict);
      itlb_miss <= itlb_miss + 64'(mmu.itlb_miss);
      dtlb_miss <= dtlb_miss + 64'(mmu.dtlb_miss);
      itlb_walk <= itlb_walk + 64'(mmu.itlb_walk);
      dtlb_walk <= dtlb_walk + 64'(mmu.dtlb_walk);
      committed <= committed + 64'(rob.insn_committed);
      pairs_committed <= pairs_committed + 64'(rob.pairs_committed);
      exceptions <= exceptions + 64'(rob.exception);
      interrupts <= interrupts + 64'(rob.interrupt);
      flushes <= flushes + 64'(rob.flush);
      loads_committed <= loads_committed + 64'(rob.loads_committed);
      stores_committed <= stores_committed + 64'(rob.stores_committed);
    end
  end

  // F and D event totals and cover point
  longint unsigned fp_pairs_formed, fp_issued, fp_committed, refuse_fp_sources, stall_fp_preg;
  initial wh_tb_cover_pkg::declare("c_fp_pair_formed");
  always @(posedge clk) begin
    if (!rst_n) begin
      {fp_pairs_formed, fp_issued, fp_committed, refuse_fp_sources, stall_fp_preg} <= '0;
    end else begin
      fp_pairs_formed <= fp_pairs_formed + 64'(rename.fp_pairs_formed);
      fp_issued <= fp_issued + 64'(issue.fp_issued);
      fp_committed <= fp_committed + 64'(rob.fp_committed);
      refuse_fp_sources <= refuse_fp_sources + 64'(decode.refuse_fp_sources);
      stall_fp_preg <= stall_fp_preg + 64'(rename.dispatch_stall_fp_preg);
      if (rename.fp_pairs_formed != '0) begin
        wh_tb_cover_pkg::hit("c_fp_pair_formed", 64'(rename.fp_pairs_formed));
      end
    end
  end

  // Restart records and top-down slots of the monitor, counted from its own reset
  // (restart records from the reset of the bench's own measurement, so that both cover
  // the same run; the top-down sums from the monitor's reset; a violation is kept across
  // resets)
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (hw_restarts[i]) begin
        hw_restarts[i] <= 0;
        hw_restart_sum[i] <= 0;
        hw_restart_over[i] <= 0;
      end
    end else if (rs.valid) begin
      hw_restarts[rs.miss] <= hw_restarts[rs.miss] + 1;
      hw_restart_sum[rs.miss] <= hw_restart_sum[rs.miss] + 64'(rs.cycles);
      if (rs.cycles > 16'(RESTART_TARGET)) begin
        hw_restart_over[rs.miss] <= hw_restart_over[rs.miss] + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!pmu_rst_n) begin
      {td_cycles, td_slots, td_retiring, td_bad, td_fe, td_mem, td_core} <= '0;
      {trace_retired} <= '0;
      rob_count_q <= '0;
    end else begin : topdown
      longint unsigned sum;
      longint unsigned retiring;
      td_cycles <= td_cycles + 1;
      td_slots <= td_slots + 64'(td.slots);
      retiring = td_retiring + 64'(td.retiring);
      td_retiring <= retiring;
      td_bad <= td_bad + 64'(td.bad_spec);
      td_fe <= td_fe + 64'(td.frontend);
      td_mem <= td_mem + 64'(td.backend_mem);
      td_core <= td_core + 64'(td.backend_core);
      trace_retired <= trace_retired + 64'(trace_retire_count);
      rob_count_q <= rob_count;
      // The counts of this cycle describe the cycle two earlier; the ROB then held the
      // instructions of the previous cycle's count
      sum = retiring + td_bad + 64'(td.bad_spec) + td_fe + 64'(td.frontend) + td_mem +
          64'(td.backend_mem) + td_core + 64'(td.backend_core) + 64'(rob_count_q);
      td_checks <= td_checks + 1;
      if (rob_count_q == 0) td_empty_checks <= td_empty_checks + 1;
      if (td_error == "" && sum != 64'(W) * (td_cycles + 1)) begin
        td_error <= $sformatf(
            {
              "top-down slots: after %0d cycles the classes and the %0d",
              " instructions in the ROB add up to %0d, not W x cycles = %0d"
            },
            td_cycles + 1,
            rob_count_q,
            sum,
            64'(W) * (td_cycles + 1)
        );
      end
      if (td_error == "" && td.slots != 16'(W)) begin
        td_error <= $sformatf("top-down slots: %0d slots in a cycle, not W = %0d", td.slots, W);
      end
      if (td_error == "" && retiring != trace_retired + 64'(trace_retire_count)) begin
        td_error <= $sformatf(
            {
              "top-down slots: %0d retiring slots after %0d cycles, the",
              " commit trace retired %0d"
            },
            retiring,
            td_cycles + 1,
            trace_retired + 64'(trace_retire_count)
        );
      end
    end
  end

  // Loads and stores as the ROB counts them: the LOAD and LOAD-FP opcodes and the
  // compressed loads (C.FLD and C.FLDSP among them); the STORE, STORE-FP and AMO opcodes
  // (LR, SC and AMOs take a store-queue entry) and the compressed stores (C.FSD and
  // C.FSDSP among them)
  function automatic bit is_load_insn(logic [31:0] i);
    if (i[1:0] == 2'b11) return i[6:0] == 7'h03 || i[6:0] == 7'h07;
    return (i[1:0] == 2'b00 && i[15:13] inside {3'b001, 3'b010, 3'b011}) ||
        (i[1:0] == 2'b10 && i[15:13] == 3'b001) ||
        (i[1:0] == 2'b10 && i[15:13] inside {3'b010, 3'b011} && i[11:7] != 5'd0);
  endfunction

  function automatic bit is_store_insn(logic [31:0] i);
    if (i[1:0] == 2'b11) return i[6:0] == 7'h23 || i[6:0] == 7'h2F || i[6:0] == 7'h27;
    return (i[1:0] == 2'b00 && i[15:13] inside {3'b101, 3'b110, 3'b111}) ||
        (i[1:0] == 2'b10 && i[15:13] inside {3'b101, 3'b110, 3'b111});
  endfunction

  always @(posedge clk) begin
    if (!pmu_rst_n) begin
      {tr_insns, tr_loads, tr_stores, tr_exc, tr_exc_dbg, tr_irq} <= '0;
      {ev_insns, ev_loads, ev_stores, ev_exc, ev_irq} <= '0;
      rob_q <= '0;
    end else begin : trace_events
      int unsigned n;
      int unsigned l;
      int unsigned s;
      n = 0;
      l = 0;
      s = 0;
      for (int k = 0; k < 4; k++) begin
        if (trace_valid[k]) begin
          n++;
          if (is_load_insn(trace_insn[k])) l++;
          if (is_store_insn(trace_insn[k])) s++;
        end
      end
      tr_insns <= tr_insns + 64'(n);
      tr_loads <= tr_loads + 64'(l);
      tr_stores <= tr_stores + 64'(s);
      if (trace_trap_valid && trace_trap_interrupt) tr_irq <= tr_irq + 1;
      if (trace_trap_valid && !trace_trap_interrupt && !trace_trap_debug) tr_exc <= tr_exc + 1;
      if (trace_trap_valid && trace_trap_debug) tr_exc_dbg <= tr_exc_dbg + 1;
      // Retirement records one cycle later, so that they line up with the trace
      rob_q <= rob;
      ev_insns <= ev_insns + 64'(rob_q.insn_committed);
      ev_loads <= ev_loads + 64'(rob_q.loads_committed);
      ev_stores <= ev_stores + 64'(rob_q.stores_committed);
      ev_exc <= ev_exc + 64'(rob.exception);
      ev_irq <= ev_irq + 64'(rob.interrupt);
    end
  end

  // First violation of the checks above, or of the restart cross-check; empty if none.
  function automatic string check();
    if (td_error != "") return td_error;
    if (ev_insns != tr_insns || ev_loads != tr_loads || ev_stores != tr_stores ||
        ev_irq != tr_irq || ev_exc < tr_exc || ev_exc > tr_exc + tr_exc_dbg) begin
      return $sformatf(
          {
            "events against the commit trace: retired %0d/%0d, loads %0d/%0d,",
            " stores %0d/%0d, interrupts %0d/%0d, exceptions %0d (trace %0d,",
            " %0d more in debug mode)"
          },
          ev_insns,
          tr_insns,
          ev_loads,
          tr_loads,
          ev_stores,
          tr_stores,
          ev_irq,
          tr_irq,
          ev_exc,
          tr_exc,
          tr_exc_dbg
      );
    end
    if (td_checks == 0) return "top-down slots: never checked";
    if (hw_restarts[0] + hw_restarts[1] != restarts + wait_restarts + miss_restarts) begin
      return $sformatf(
          "restart counters: the monitor ended %0d restarts, the bench measured %0d",
          hw_restarts[0] + hw_restarts[1],
          restarts + wait_restarts + miss_restarts
      );
    end
    if (hw_restart_sum[0] + hw_restart_sum[1] !=
        restart_sum + wait_restart_sum + miss_restart_sum) begin
      return $sformatf(
          "restart counters: %0d cycles in the monitor, %0d measured by the bench",
          hw_restart_sum[0] + hw_restart_sum[1],
          restart_sum + wait_restart_sum + miss_restart_sum
      );
    end
    if (hw_restart_over[0] + hw_restart_over[1] !=
        restart_over + wait_restarts + miss_restart_over) begin
      return $sformatf(
          "restart counters: %0d over %0d cycles in the monitor, %0d by the bench",
          hw_restart_over[0] + hw_restart_over[1],
          RESTART_TARGET,
          restart_over + wait_restarts + miss_restart_over
      );
    end
    return "";
  endfunction

  function automatic void report();
    cov.report();
    $display("tb: events: %0d cycles, %0d committed (%0d loads, %0d stores), %0d issued", cycles,
             committed, loads_committed, stores_committed, issued);
    $display("tb: events: front end: %0d fetch bubbles, %0d I-cache misses, %0d prefetches",
             fetch_bubble, icache_miss, icache_prefetch);
    $display("tb: events: branches: %0d resolved, %0d mispredicted, %0d taken BTB misses",
             br_resolved, br_mispredict, btb_miss_taken);
    $display("tb: events: pairs: %0d formed, %0d committed, %0d split, %0d harmful", pairs_formed,
             pairs_committed, pair_split, pair_harmful);
    $display("%s", $sformatf({"tb: events: F and D: %0d FP pairs formed, %0d FP issued, %0d",
                              " retired, %0d FP pairs refused for their sources, %0d FP",
                              " register stalls"}, fp_pairs_formed, fp_issued, fp_committed,
                               refuse_fp_sources, stall_fp_preg));
    $display("tb: events: refusals: cycle %0d, store/load %0d, serializing %0d, %s %0d",
             refuse_cycle, refuse_store_load, refuse_serializing, "indirect", refuse_indirect);
    $display("tb: events: refusals: two taken %0d, harmful %0d; stale %0d, rejected %0d",
             refuse_two_taken, refuse_harmful, mpt_pointer_stale, pointers_rejected);
    $display("tb: events: dispatch stalls: ROB %0d, IQ %0d, LSQ %0d, preg %0d, ckpt %0d",
             stall_rob, stall_iq, stall_lsq, stall_preg, stall_checkpoint);
    $display("tb: events: replays: miss %0d, bank %0d, DTLB %0d, forward %0d", replay_miss,
             replay_bank, replay_dtlb, replay_forward);
    $display("tb: events: LSU: %0d forwards, %0d ordering violations, %0d store-set waits",
             store_forward, order_violation, load_wait_store);
    $display("tb: events: D-cache: %0d misses, %0d write-backs, %0d MSHR-full cycles, %s %0d",
             dcache_miss, dcache_writeback, mshr_full, "bank conflicts", bank_conflict);
    $display("tb: events: MMU: ITLB %0d misses %0d walks, DTLB %0d misses %0d walks", itlb_miss,
             itlb_walk, dtlb_miss, dtlb_walk);
    $display("tb: events: traps: %0d exceptions, %0d interrupts, %0d flushes", exceptions,
             interrupts, flushes);
    $display("%s", $sformatf({"tb: events: against the commit trace: %0d retired, %0d loads,",
                              " %0d stores, %0d interrupts, %0d exceptions (events 2, 68, 69,",
                              " 66, 65)"}, tr_insns, tr_loads, tr_stores, tr_irq, tr_exc));
    $display("%s", $sformatf({"tb: events: top-down slots (monitor, whole run): %0d slots,",
                              " retiring %0d, bad speculation %0d, front end %0d, memory %0d,",
                              " core %0d; identity checked %0d cycles (%0d with an empty ROB)"},
                               td_slots, td_retiring, td_bad, td_fe, td_mem, td_core, td_checks,
                               td_empty_checks));
    for (int m = 0; m < 2; m++) begin
      if (hw_restarts[m] > 0) begin
        $display("%s", $sformatf({"tb: events: restart counters (monitor, whole run), fetch %s:",
                                  " %0d restarts, mean %0.1f cycles, %0d over %0d"},
                                   (m != 0) ? "missed" : "hit", hw_restarts[m],
                                   real'(hw_restart_sum[m]) / real'(hw_restarts[m]),
                                   hw_restart_over[m], RESTART_TARGET));
      end
    end
    if (restarts > 0) begin
      $display("%s", $sformatf({"tb: PERF mispredict restart: %0d kills with I-cache and ITLB",
                                " hits measured, resolution to first correct-path select min %0d",
                                " mean %0.1f max %0d cycles; %0d over the %0d-cycle target"},
                                 restarts, restart_min, real'(restart_sum) / real'(restarts),
                                 restart_max, restart_over, RESTART_TARGET));
    end
    if (restarts_flushed > 0) begin
      $display("tb: PERF mispredict restart cut short by a flush from commit (not measured): %0d",
               restarts_flushed);
    end
    if (wait_restarts > 0) begin
      $display("%s", $sformatf({"tb: PERF mispredict restart over the target held up by older",
                                " instructions (operands, ROB head or dispatch resources): %0d",
                                " kills, mean %0.1f max %0d cycles"}, wait_restarts,
                                 real'(wait_restart_sum) / real'(wait_restarts), wait_restart_max));
    end
    if (miss_restarts > 0) begin
      $display("%s", $sformatf({"tb: PERF mispredict restart with a correct-path I-cache or",
                                " ITLB miss (not bound by the target): %0d kills, mean %0.1f",
                                " max %0d cycles"}, miss_restarts,
                                 real'(miss_restart_sum) / real'(miss_restarts), miss_restart_max));
    end
  endfunction
endmodule
