// wh_pmu: performance monitor of the wh_core (mcycle, minstret, mhpmcounter3..10).
//
// Function: registers every wh_perf_if record each cycle and counts from the registered
//   records: mcycle 1 a cycle, minstret the retired instructions, mhpmcounterN the event
//   its mhpmeventN selects (numbers in wh_pmu_pkg). A counter does not count while its
//   mcountinhibit bit is set or while stop_count is high (debug mode with
//   dcsr.stopcount). A CSR write sets a counter and wins over that cycle's increment.
//   After a write to minstret the next nonzero retire count is reduced by one: the
//   writing instruction is serializing and retires alone after its write, and it is not
//   counted.
// Latency: events of cycle e are in the counters at the end of e+1; a write of cycle w is
//   read back from w+1. CSR reads (wh_pmu_csr_if) are combinational.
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
  wh_pmu_csr_if.pmu     csr
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_pmu: configuration record rejected by cfg_check");
  end

  localparam logic [10:0] INHIBIT_WMASK = 11'h7FD;
  localparam csr_addr_t CSR_MHPMCOUNTER31 = 12'hB1F;
  localparam csr_addr_t CSR_HPMCOUNTER31 = 12'hC1F;
  localparam csr_addr_t CSR_MHPMEVENT31 = 12'h33F;

  // ---------------------------------------------------------------------------
  // Registered events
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
    end
  end

  // ---------------------------------------------------------------------------
  // Event table (counts of the registered cycle)
  // ---------------------------------------------------------------------------
  event_count_t ev_cnt[NUM_EVENTS];

  always_comb begin
    for (int unsigned e = 0; e < NUM_EVENTS; e++) begin
      ev_cnt[e] = '0;
    end
    ev_cnt[EV_CYCLES] = 3'd1;
    ev_cnt[EV_INSN_RETIRED] = rb_q.insn_committed;
    ev_cnt[EV_INSN_ISSUED] = is_q.issued;
    ev_cnt[EV_FETCH_BUBBLE] = 3'(fe_q.fetch_bubble);
    ev_cnt[EV_PAIRS_FORMED] = rn_q.pairs_formed;
    ev_cnt[EV_PAIRS_RETIRED] = 3'(rb_q.pairs_committed);
    ev_cnt[EV_REFUSE_CYCLE] = 3'(de_q.refuse_cycle);
    ev_cnt[EV_REFUSE_STORE_LOAD] = 3'(de_q.refuse_store_load);
    ev_cnt[EV_REFUSE_SERIALIZING] = 3'(de_q.refuse_serializing);
    ev_cnt[EV_REFUSE_INDIRECT] = 3'(de_q.refuse_indirect);
    ev_cnt[EV_REFUSE_TWO_TAKEN] = 3'(de_q.refuse_two_taken);
    ev_cnt[EV_REFUSE_HARMFUL] = 3'(de_q.refuse_harmful);
    ev_cnt[EV_POINTER_REJECTED] = rn_q.pointers_rejected;
    ev_cnt[EV_MPT_POINTER_STALE] = 3'(de_q.mpt_pointer_stale);
    ev_cnt[EV_PAIR_SPLIT] = 3'(is_q.pair_split);
    ev_cnt[EV_PAIR_HARMFUL_FEEDBACK] = 3'(is_q.pair_harmful_feedback);
    ev_cnt[EV_REPLAY_DCACHE_MISS] = 3'(is_q.replay_dcache_miss);
    ev_cnt[EV_REPLAY_BANK_CONFLICT] = 3'(is_q.replay_bank_conflict);
    ev_cnt[EV_REPLAY_DTLB_MISS] = 3'(is_q.replay_dtlb_miss);
    ev_cnt[EV_REPLAY_FORWARD_FAIL] = 3'(is_q.replay_forward_fail);
    ev_cnt[EV_LOAD_WAIT_STORE] = ls_q.load_wait_store;
    ev_cnt[EV_ICACHE_MISS] = 3'(fe_q.icache_miss);
    ev_cnt[EV_ICACHE_PREFETCH] = 3'(fe_q.icache_prefetch);
    ev_cnt[EV_DCACHE_MISS] = 3'(dc_q.dcache_miss);
    ev_cnt[EV_DCACHE_WRITEBACK] = 3'(dc_q.dcache_writeback);
    ev_cnt[EV_MSHR_FULL] = 3'(dc_q.mshr_full_cycle);
    ev_cnt[EV_DCACHE_BANK_CONFLICT] = 3'(dc_q.bank_conflict);
    ev_cnt[EV_STORE_FORWARD] = 3'(ls_q.store_forward);
    ev_cnt[EV_ORDER_VIOLATION] = 3'(ls_q.order_violation);
    ev_cnt[EV_ITLB_MISS] = 3'(mm_q.itlb_miss);
    ev_cnt[EV_DTLB_MISS] = 3'(mm_q.dtlb_miss);
    ev_cnt[EV_ITLB_WALK] = 3'(mm_q.itlb_walk);
    ev_cnt[EV_DTLB_WALK] = 3'(mm_q.dtlb_walk);
    ev_cnt[EV_BR_RESOLVED] = 3'(ex_q.br_resolved);
    ev_cnt[EV_BR_MISPREDICT] = 3'(ex_q.br_mispredict);
    ev_cnt[EV_BTB_MISS_TAKEN] = 3'(fe_q.btb_miss_taken);
    ev_cnt[EV_STALL_ROB] = 3'(rn_q.dispatch_stall_rob);
    ev_cnt[EV_STALL_IQ] = 3'(rn_q.dispatch_stall_iq);
    ev_cnt[EV_STALL_LQ] = 3'(rn_q.dispatch_stall_lsq);
    ev_cnt[EV_STALL_PREG] = 3'(rn_q.dispatch_stall_preg);
    ev_cnt[EV_STALL_CHECKPOINT] = 3'(rn_q.dispatch_stall_checkpoint);
    ev_cnt[EV_ORDER_FLUSH] = 3'(rb_q.order_violation_flush);
    ev_cnt[EV_EXCEPTION] = 3'(rb_q.exception);
    ev_cnt[EV_INTERRUPT] = 3'(rb_q.interrupt);
    ev_cnt[EV_FLUSH] = 3'(rb_q.flush);
    ev_cnt[EV_LOADS_RETIRED] = rb_q.loads_committed;
    ev_cnt[EV_STORES_RETIRED] = rb_q.stores_committed;
    // Numbers of the registers chapter whose source is not yet in wh_perf_if
    ev_cnt[EV_REPLAY_SQUASHED] = '0;
    ev_cnt[EV_DCACHE_SECONDARY_MISS] = '0;
    ev_cnt[EV_IO_ACCESS] = '0;
    ev_cnt[EV_IF2_REDIRECT] = '0;
    ev_cnt[EV_STALL_SQ] = '0;
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  logic [10:0] inhibit_q;
  event_num_t event_q[NUM_HPM];
  logic skip_q;

  logic wr_inhibit;
  logic [NUM_HPM-1:0] wr_event;
  logic wr_mcycle;
  logic wr_minstret;
  logic [NUM_HPM-1:0] wr_hpm;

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
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        event_q[k] <= EV_NONE;
      end
    end else begin
      if (wr_inhibit) begin
        inhibit_q <= csr.wr_data[10:0] & INHIBIT_WMASK;
      end
      for (int unsigned k = 0; k < NUM_HPM; k++) begin
        if (wr_event[k]) begin
          event_q[k] <= csr.wr_data[7:0];
        end
      end
      // The instruction that writes minstret retires after the write: its own retirement
      // is the next nonzero retire count
      if (wr_minstret) begin
        skip_q <= 1'b1;
      end else if (rb_q.insn_committed != '0) begin
        skip_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [63:0] mcycle;
  logic [63:0] minstret;
  logic [63:0] hpm[NUM_HPM];
  logic [2:0] instret_inc;

  assign instret_inc = (skip_q && rb_q.insn_committed != '0) ? rb_q.insn_committed - 3'd1 :
      rb_q.insn_committed;

  wh_pmu_counter u_mcycle (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(!inhibit_q[0] && !csr.stop_count),
      .inc     (3'd1),
      .wr_en   (wr_mcycle),
      .wr_data (csr.wr_data),
      .value   (mcycle)
  );

  wh_pmu_counter u_minstret (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(!inhibit_q[2] && !csr.stop_count),
      .inc     (instret_inc),
      .wr_en   (wr_minstret),
      .wr_data (csr.wr_data),
      .value   (minstret)
  );

  for (genvar k = 0; k < NUM_HPM; k++) begin : g_hpm
    event_count_t inc;
    assign inc = ev_cnt[event_q[k]];

    wh_pmu_counter u_counter (
        .clk     (clk),
        .rst_n   (rst_n),
        .count_en(!inhibit_q[3+k] && !csr.stop_count),
        .inc     (inc),
        .wr_en   (wr_hpm[k]),
        .wr_data (csr.wr_data),
        .value   (hpm[k])
    );
  end

  // ---------------------------------------------------------------------------
  // CSR read decode (machine counters, user aliases, inhibit, event selectors)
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
          csr.rd_data = {56'd0, event_q[k]};
        end
      end
    end
  end

endmodule
