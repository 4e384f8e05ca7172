// wh_issue: the scheduler. Unified issue queue with two-stage wakeup/select, eight ports.
//
// Function: DS writes single instructions and pairs (one entry each) with up to three
//   source tags (class and physical register); WK sets source ready bits from the cycle's
//   broadcasts (registered); SL grants the oldest ready entry of each port with an age
//   matrix; the granted payload is registered as the RF-stage issue register of the port
//   (wh_issue_if). Fixed-latency producers are broadcast by the scheduler (ALU, integer
//   pairs, FMISC and FCVT t+1, loads t+2 assuming a hit, multiplies t + MUL_LATENCY - 1,
//   CSR t+2, FMA t + FMA_LATENCY - 1, FP pairs t + 2 * FMA_LATENCY - 1); the dividers and
//   the LSU broadcast through wh_wakeup_if. Speculative load sets are tracked per source
//   and replayed on ld_resolve; entries leave only when their issue can no longer be
//   replayed. Integer pairs block their port (and P2 or P5 for a branch or store tail) in
//   the next cycle; P6 and P7 keep one result a cycle by result-slot reservations. Pairs
//   at the ROB head with a waiting tail are split; last-arriving tail operands reported.
// Latency: grant in t -> issue register (RF) in t+1; a broadcast in t lets a consumer be
//   granted in t+1; a DS write in t is selectable from t+1.
// Handshakes: dispatch writes at most free_count entries (free_count registered); the
//   divider is granted only with div_ready and not within 2 cycles of a divide grant, the
//   FP divide and square-root unit likewise with fdiv_ready.
module wh_issue #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  parameter int unsigned MUL_LATENCY = 3,
  parameter int unsigned FMA_LATENCY = 4
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Dispatch (DS)
  wh_iq_alloc_if.iq alloc_i,
  // Issue ports (RF) to execute
  wh_issue_if.iq issue_o,
  // Divider, FP divider and LSU wakeups, load resolution
  wh_wakeup_if.iq wakeup_i,
  // Branch resolution and kill
  wh_branch_if.sink branch_i,
  // Flush at commit
  wh_flush_if.sink flush_i,
  // Oldest ROB entry
  wh_commit_if.sink commit_i,
  // Last-arriving-operand feedback to the MOP detector
  wh_mop_feedback_if.issue feedback_o,
  // Performance events
  wh_perf_if.issue_src perf_o,
  // Feature enables (mwhctl)
  wh_csr_status_if.sink csr_status_i
);

  import wh_core_pkg::*;
  import wh_issue_pkg::*;

  localparam int unsigned N = CFG.iq_entries;
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned INDEX_BITS = $clog2(N);
  localparam int unsigned NUM_RD = IQ_SRCS * W + 1;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_issue: unsupported configuration record");
  end
  if (N < 2 || N > wh_cfg_pkg::MAX_IQ_ENTRIES || N < W) begin : g_check_entries
    $fatal(1, "wh_issue: iq_entries must be between max(2, decode_width) and 64");
  end
  if (MUL_LATENCY < 1 || MUL_LATENCY > 8) begin : g_check_mul
    $fatal(1, "wh_issue: MUL_LATENCY must be between 1 and 8");
  end
  if (FMA_LATENCY < 2 || FMA_LATENCY > 4) begin : g_check_fma
    $fatal(1, "wh_issue: FMA_LATENCY must be between 2 and 4");
  end
  if (LD_SPEC_SLOTS + 1 < LOAD_RESOLVE_DELAY) begin : g_check_slots
    $fatal(1, "wh_issue: a slot is reused LD_SPEC_SLOTS cycles later; need 4 or more");
  end

  // ---------------------------------------------------------------------------
  // Inputs of the cycle: load resolution, mask clears, kill, flush, ROB head
  // ---------------------------------------------------------------------------
  ld_spec_t resolved;
  ld_spec_t replayed;
  ld_spec_t replayed_q;
  ld_spec_t hits;
  ld_spec_t replay_clr;
  ld_sets_t ld_sets_v;
  br_mask_t cleared;
  br_mask_t kill_mask;
  logic flush;
  logic head_valid;
  rob_idx_t head_idx;

  always_comb begin : p_inputs
    ld_sets_v = ld_sets(wakeup_i.ld_resolve.valid, wakeup_i.ld_resolve.slot,
                        wakeup_i.ld_resolve.replay, replayed_q);
    resolved = ld_sets_v.resolved;
    replayed = ld_sets_v.replayed;
    hits = ld_sets_v.hits;
    // The broadcasts are not qualified by the replay of their cycle, so a source woken in
    // the replay cycle may hold the replayed slot: every set holding the slot replayed in
    // this or in the previous cycle is cleared (S + 5 and S + 6 for a load granted in S).
    // A load granted in S + 4 reuses the slot and broadcasts it first in S + 6: the sources
    // it wakes were not ready at the start of that cycle, and the clear takes only sources
    // ready at the start (in the tag ready table a broadcast wins over the clear), so the
    // old replay cannot clear them.
    replay_clr = ld_sets_v.replay_clr;
    cleared = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (branch_i.resolve[i].valid && !branch_i.resolve[i].mispredict) begin
        cleared[branch_i.resolve[i].br_tag] = 1'b1;
      end
    end
    // The kill bit is decoded once: every kill test (entries, dispatch slots, pending tail,
    // broadcast records) is then an AND-OR of a mask register with kill_mask.
    kill_mask = branch_i.kill.valid ? (br_mask_t'(1) << branch_i.kill.br_tag) : '0;
    flush = flush_i.valid;
    head_valid = commit_i.head_valid;
    head_idx = commit_i.head[ROB_IDX_BITS-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replayed_q <= '0;
    end else begin
      replayed_q <= replayed;
    end
  end

  // ---------------------------------------------------------------------------
  // Internal nets
  // ---------------------------------------------------------------------------
  wakeup_t [NUM_WAKE-1:0] wake;
  logic [NUM_WAKE-1:0] wake_ok;
  logic [N-1:0] entry_valid;
  logic [N-1:0] entry_pending;
  logic [N-1:0] entry_issued;
  logic [N-1:0] split_copy;
  entry_stat_t [N-1:0] stat;
  logic [N-1:0] wr_sel;
  logic [N-1:0] wr_en;
  entry_wr_t [N-1:0] wr_data;
  logic [W-1:0][N-1:0] wr_slot_onehot;
  logic [N-1:0] pend_sel;
  logic [N-1:0] pend_cpl;
  logic [N-1:0] pend_rel;
  pend_wr_t pend_data;
  logic alloc_valid[W];
  logic [INDEX_BITS-1:0] alloc_index[W];
  logic [W-1:0] clr_valid;
  logic [W-1:0] clr_fp;
  preg_t [W-1:0] clr_tag;
  preg_t [NUM_RD-1:0] rd_tag;
  logic [NUM_RD-1:0] rd_fp;
  logic [NUM_RD-1:0] rd_ready;
  ld_spec_t [NUM_RD-1:0] rd_spec;
  logic [1:0][NUM_RD-1:0] cls_rd_ready;
  ld_spec_t [1:0][NUM_RD-1:0] cls_rd_spec;
  ld_spec_t [N-1:0] entry_spec;
  logic [N-1:0] grant_port[NUM_PORTS];
  logic [N-1:0] grant_entry;
  logic [NUM_PORTS-1:0] capture_en;
  logic [3:0] grant_free_count;
  iss_ctrl_t [NUM_PORTS-1:0] iss_ctrl;
  ld_slot_t iss_ld_slot;
  wake_rec_t [NUM_PORTS-1:0] rec_start;
  exe_uop_t [NUM_PORTS-1:0] iss_uop;
  exe_uop_t [NUM_PAIR_PORTS-1:0] iss_tail;
  tail_link_t [NUM_PAIR_PORTS-1:0] iss_tail_link;

  // ---------------------------------------------------------------------------
  // DS: allocation and the tag ready table
  // ---------------------------------------------------------------------------
  wh_issue_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .disp_valid      (alloc_i.valid),
      .disp_entry      (alloc_i.entry),
      .pend_tail_valid (alloc_i.pend_tail_valid),
      .pend_tail_src   (alloc_i.pend_tail.tail_src),
      .pend_tail_fu    (alloc_i.pend_tail.tail.fu),
      .pend_tail_mask  (alloc_i.pend_tail.tail.br_mask),
      .pend_tail_rob_idx(alloc_i.pend_tail.tail.rob_idx),
      .pend_release    (alloc_i.pend_release),
      .free_count      (alloc_i.free_count),
      .entry_valid     (entry_valid),
      .entry_issued    (entry_issued),
      .entry_spec      (entry_spec),
      .entry_pending   (entry_pending),
      .grant_free_count(grant_free_count),
      .wake            (wake),
      .wake_ok         (wake_ok),
      .ld_resolve      (wakeup_i.ld_resolve),
      .replay_prev     (replayed_q),
      .cleared         (cleared),
      .kill_mask       (kill_mask),
      .flush           (flush),
      .rd_tag          (rd_tag),
      .rd_fp           (rd_fp),
      .rd_ready        (rd_ready),
      .rd_spec         (rd_spec),
      .wr_sel          (wr_sel),
      .wr_en           (wr_en),
      .wr_data         (wr_data),
      .wr_slot_onehot  (wr_slot_onehot),
      .pend_sel        (pend_sel),
      .pend_cpl        (pend_cpl),
      .pend_rel        (pend_rel),
      .pend_data       (pend_data),
      .alloc_valid     (alloc_valid),
      .alloc_index     (alloc_index),
      .clr_valid       (clr_valid),
      .clr_fp          (clr_fp),
      .clr_tag         (clr_tag)
  );

  // One tag ready table per register class (0 integer, 1 FP); a read takes the table of the
  // source's class.
  for (genvar c = 0; c < 2; c++) begin : g_class
    wh_issue_ready_table #(
        .CFG     (CFG),
        .NUM_RD  (NUM_RD),
        .NUM_CLR (W),
        .FP_CLASS(c == 1)
    ) u_ready_table (
        .clk       (clk),
        .rst_n     (rst_n),
        .wake      (wake),
        .wake_ok   (wake_ok),
        .clr_valid (clr_valid),
        .clr_fp    (clr_fp),
        .clr_tag   (clr_tag),
        .hits      (hits),
        .replay_clr(replay_clr),
        .flush     (flush),
        .rd_tag    (rd_tag),
        .rd_ready  (cls_rd_ready[c]),
        .rd_spec   (cls_rd_spec[c])
    );
  end

  always_comb begin : p_ready_class
    for (int unsigned r = 0; r < NUM_RD; r++) begin
      rd_ready[r] = cls_rd_ready[rd_fp[r]][r];
      rd_spec[r] = cls_rd_spec[rd_fp[r]][r];
    end
  end

  // ---------------------------------------------------------------------------
  // Entries (WK)
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < N; e++) begin : g_entry
    wh_issue_entry #(
        .CFG        (CFG),
        .FMA_LATENCY(FMA_LATENCY)
    ) u_entry (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_sel    (wr_sel[e]),
        .wr_en     (wr_en[e]),
        .wr        (wr_data[e]),
        .pend_sel  (pend_sel[e]),
        .pend_cpl  (pend_cpl[e]),
        .pend_rel  (pend_rel[e]),
        .pend      (pend_data),
        .wake      (wake),
        .wake_ok   (wake_ok),
        .resolved  (resolved),
        .hits      (hits),
        .replay_clr(replay_clr),
        .replay_prev(replayed_q),
        .cleared   (cleared),
        .kill_mask (kill_mask),
        .flush     (flush),
        .head_valid(head_valid),
        .head_idx  (head_idx),
        .stset_hold(wakeup_i.stset_hold[W-1:0]),
        .st_addr   (wakeup_i.st_addr),
        .grant     (grant_entry[e]),
        .valid     (entry_valid[e]),
        .pending   (entry_pending[e]),
        .issued    (entry_issued[e]),
        .split_copy(split_copy[e]),
        .stat      (stat[e])
    );
    assign entry_spec[e] = stat[e].spec;
  end

  // ---------------------------------------------------------------------------
  // SL: select, payload read, issue registers; broadcasts
  // ---------------------------------------------------------------------------
  wh_issue_select #(
      .CFG        (CFG),
      .MUL_LATENCY(MUL_LATENCY),
      .FMA_LATENCY(FMA_LATENCY)
  ) u_select (
      .clk             (clk),
      .rst_n           (rst_n),
      .stat            (stat),
      .alloc_valid     (alloc_valid),
      .alloc_index     (alloc_index),
      .div_ready       (issue_o.div_ready),
      .fdiv_ready      (issue_o.fdiv_ready),
      .load_spec_en    (csr_status_i.mwhctl.load_spec_en),
      .ld_resolve      (wakeup_i.ld_resolve),
      .replay_prev     (replayed_q),
      .cleared         (cleared),
      .kill_mask       (kill_mask),
      .flush           (flush),
      .grant_port      (grant_port),
      .grant_entry     (grant_entry),
      .capture_en      (capture_en),
      .grant_free_count(grant_free_count),
      .iss_ctrl        (iss_ctrl),
      .iss_ld_slot     (iss_ld_slot),
      .rec_start       (rec_start)
  );

  // The payload is written on the entry selects, before this cycle's kill and flush: a
  // dropped write or a split copy that does not split lands in an entry that is free or
  // freed in this cycle.
  wh_issue_payload #(
      .CFG(CFG)
  ) u_payload (
      .clk           (clk),
      .disp_entry    (alloc_i.entry),
      .wr_slot_onehot(wr_slot_onehot),
      .wr_en         (wr_sel),
      .pend_cpl      (pend_sel),
      .pend_tail_uop (alloc_i.pend_tail.tail),
      .pend_tail_link(alloc_i.pend_tail.tail_link),
      .split_now     (split_copy),
      .grant_port    (grant_port),
      .capture_en    (capture_en),
      .iss_uop       (iss_uop),
      .iss_tail      (iss_tail),
      .iss_tail_link (iss_tail_link)
  );

  wh_issue_wake #(
      .MUL_LATENCY(MUL_LATENCY),
      .FMA_LATENCY(FMA_LATENCY)
  ) u_wake (
      .clk        (clk),
      .rst_n      (rst_n),
      .rec_start  (rec_start),
      .div_wakeup (wakeup_i.div_wakeup),
      .lsu_wakeup (wakeup_i.lsu_wakeup),
      .fdiv_wakeup(wakeup_i.fdiv_wakeup),
      .resolved  (resolved),
      .replayed  (replayed),
      .cleared   (cleared),
      .kill_mask (kill_mask),
      .flush     (flush),
      .wake      (wake),
      .wake_ok   (wake_ok)
  );

  // ---------------------------------------------------------------------------
  // Issue ports (RF)
  // ---------------------------------------------------------------------------
  always_comb begin : p_issue_out
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      issue_o.valid[p] = iss_ctrl[p].valid;
      issue_o.uop[p] = iss_uop[p];
      issue_o.uop[p].br_mask = iss_ctrl[p].head_mask;
      issue_o.ld_spec[p] = iss_ctrl[p].spec;
    end
    // ALU lanes (P0, P1: pair ports 0 and 1) and FP ports (P6, P7: pair ports 2 and 3)
    for (int unsigned k = 0; k < NUM_ALU_LANES; k++) begin
      issue_o.is_pair[k] = iss_ctrl[k].valid && iss_ctrl[k].is_pair;
      issue_o.tail[k] = iss_tail[k];
      issue_o.tail[k].br_mask = iss_ctrl[k].tail_mask;
      issue_o.tail_link[k] = iss_tail_link[k];
    end
    for (int unsigned f = 0; f < NUM_PAIR_PORTS - NUM_ALU_LANES; f++) begin
      issue_o.fp_is_pair[f] = iss_ctrl[pair_port(NUM_ALU_LANES + f)].valid &&
          iss_ctrl[pair_port(NUM_ALU_LANES + f)].is_pair;
      issue_o.fp_tail[f] = iss_tail[NUM_ALU_LANES + f];
      issue_o.fp_tail[f].br_mask = iss_ctrl[pair_port(NUM_ALU_LANES + f)].tail_mask;
      issue_o.fp_tail_link[f] = iss_tail_link[NUM_ALU_LANES + f];
    end
    issue_o.ld_slot = iss_ld_slot;
  end

  // ---------------------------------------------------------------------------
  // Last-arriving-operand feedback: one report a cycle, the lowest pair port wins (P0, P1,
  // P6, P7); a report lost to another is a lost hint, never a wrong result.
  // ---------------------------------------------------------------------------
  logic [NUM_PAIR_PORTS-1:0] fb_port;

  always_comb begin : p_feedback
    for (int unsigned k = 0; k < NUM_PAIR_PORTS; k++) begin
      fb_port[k] = iss_ctrl[pair_port(k)].valid && iss_ctrl[pair_port(k)].feedback;
    end
    feedback_o.valid = fb_port != '0;
    feedback_o.ftq_idx = iss_uop[pair_port(NUM_PAIR_PORTS - 1)].ftq_idx;
    feedback_o.ftq_offset = iss_uop[pair_port(NUM_PAIR_PORTS - 1)].ftq_offset;
    for (int k = int'(NUM_PAIR_PORTS) - 2; k >= 0; k--) begin
      if (fb_port[k]) begin
        feedback_o.ftq_idx = iss_uop[pair_port(unsigned'(k))].ftq_idx;
        feedback_o.ftq_offset = iss_uop[pair_port(unsigned'(k))].ftq_offset;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Performance events, registered: the issue registers and ld_resolve of the
  // previous cycle
  // ---------------------------------------------------------------------------
  perf_issue_t perf_d;
  perf_issue_t perf_q;
  logic [3:0] issued_count;
  logic [1:0] fp_issued_count;
  logic split_any;

  always_comb begin : p_perf
    // Instructions: one per valid port, one more per pair (at most 8 + 4 = 12); FP
    // instructions: P6 and P7, a pair counting one.
    issued_count = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      issued_count += 4'(iss_ctrl[p].valid);
    end
    split_any = 1'b0;
    for (int unsigned k = 0; k < NUM_PAIR_PORTS; k++) begin
      issued_count += 4'(iss_ctrl[pair_port(k)].valid && iss_ctrl[pair_port(k)].is_pair);
      split_any |= iss_ctrl[pair_port(k)].valid && iss_ctrl[pair_port(k)].split;
    end
    fp_issued_count = 2'(iss_ctrl[PORT_FP0].valid) + 2'(iss_ctrl[PORT_FP1].valid);
    perf_d = '0;
    perf_d.issued = issued_count;
    perf_d.fp_issued = fp_issued_count;
    perf_d.pair_split = split_any;
    perf_d.pair_harmful_feedback = feedback_o.valid;
    if (wakeup_i.ld_resolve.valid && wakeup_i.ld_resolve.replay) begin
      case (wakeup_i.ld_resolve.cause)
        REPLAY_DCACHE_MISS: perf_d.replay_dcache_miss = 1'b1;
        REPLAY_BANK_CONFLICT: perf_d.replay_bank_conflict = 1'b1;
        REPLAY_DTLB_MISS: perf_d.replay_dtlb_miss = 1'b1;
        REPLAY_FORWARD_FAIL: perf_d.replay_forward_fail = 1'b1;
        REPLAY_NONE: ;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_d;
    end
  end

  assign perf_o.issue = perf_q;

endmodule
