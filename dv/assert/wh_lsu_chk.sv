// wh_lsu_chk: assertions for wh_lsu (bound; interface signals and a few internal nets).
//
// Checks: allocation slots packed, LQ/SQ indices consecutive from the published tails and
//   within the free counts; commit slots consecutive from the LQ head and the SQ commit
//   pointer, committed loads done; free counts within N; sq_empty only with no committed
//   entry left; drain and head requests stable until taken (a head request may be
//   withdrawn only after a flush), one head access outstanding, responses and done pulses
//   only when outstanding; the late-data rule of st_data_valid; an ld_resolve replay
//   (registered) only after a cycle without a speculative ld_wb, lsu_wakeup (registered)
//   only after the ld_wb of the same register; no result, resolution or completion after
//   a flush; head captures only when the head engine can
//   take them, LR/SC/AMO only at the ROB head; one-hot slot grant, forwarding select,
//   re-execution select, done target and ordering-check select; an ordering-violation
//   record only in the cycle after a store address write, never with a WB load completion,
//   for a load in LQ_DONE, and never with store_set_en = 0 causing a store-set wait. FP
//   accesses: allocated as plain word or doubleword loads and stores (never AMOs); a load's
//   register class at issue that of its allocation; ld_wb.fp only for a load; FLW results
//   NaN-boxed on every write path; lsu_wakeup with the class of the write it follows.
// Bound into every wh_lsu by the bind at the end of this file.
module wh_lsu_chk #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  // Derived sizes, not to be overridden
  localparam int unsigned W = CFG.decode_width,
  localparam int unsigned NLQ = CFG.lq_entries,
  localparam int unsigned NSQ = CFG.sq_entries
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Allocation
  input logic [W-1:0] alloc_valid,
  input wh_core_pkg::lsq_alloc_t [W-1:0] alloc_entry,
  input wh_core_pkg::lq_idx_t lq_tail,
  input wh_core_pkg::sq_idx_t sq_tail,
  input logic [wh_core_pkg::LQ_IDX_BITS:0] lq_free_count,
  input logic [wh_core_pkg::SQ_IDX_BITS:0] sq_free_count,
  // Commit
  input wh_core_pkg::commit_slot_t [W-1:0] commit_slot,
  input logic sq_empty,
  // Kill and flush
  input logic kill_valid,
  input logic flush,
  // Issue and results
  input logic ld_valid,
  input wh_core_pkg::exe_uop_t ld_uop,
  input logic st_valid,
  input logic st_data_valid,
  input wh_core_pkg::reg_write_t ld_wb,
  input wh_core_pkg::ld_resolve_t ld_resolve,
  input wh_core_pkg::wakeup_t lsu_wakeup,
  input wh_core_pkg::complete_t comp_load,
  input wh_core_pkg::complete_t comp_store,
  input wh_core_pkg::complete_t comp_head,
  // Drain port
  input logic st_req_valid,
  input logic st_req_ready,
  input wh_core_pkg::paddr_t st_req_paddr,
  input wh_isa_pkg::xlen_t st_req_data,
  input logic [7:0] st_req_mask,
  input logic st_done,
  // Head port
  input logic hd_req_valid,
  input logic hd_req_ready,
  input wh_core_pkg::mem_op_e hd_req_op,
  input wh_core_pkg::paddr_t hd_req_paddr,
  input wh_isa_pkg::xlen_t hd_req_wdata,
  input logic hd_resp_valid,
  // ROB head
  input logic head_valid,
  input wh_core_pkg::rob_ptr_t head,
  // Internal
  input wh_lsu_pkg::qptr_t lq_head,
  input wh_lsu_pkg::lq_state_e lq_state[NLQ],
  input wh_lsu_pkg::qptr_t sq_head,
  input wh_lsu_pkg::qptr_t sq_commit,
  input wh_lsu_pkg::head_cap_t capture,
  input logic can_capture,
  input logic [3:0] slot_grant,
  input logic [NSQ-1:0] fwd_onehot,
  input logic [NLQ-1:0] rx_onehot,
  input logic [NSQ-1:0] done_hit,
  // Ordering check and store-set predictor
  input logic store_set_en,
  input logic st_key_valid,
  input wh_core_pkg::complete_t ov_complete,
  input wh_core_pkg::complete_t comp_load_wb,
  input logic [NLQ-1:0] ov_select,
  input wh_lsu_pkg::lq_upd_t lq_upd,
  input logic perf_order_violation,
  input logic perf_load_wait_store,
  // Op in WB and the head engine's captured access (FP register class, NaN-boxing)
  input wh_lsu_pkg::wb_op_t wb_op,
  input logic wb_ld_exc,
  input wh_lsu_pkg::head_cap_t head_cap
);

  import wh_core_pkg::*;
  import wh_lsu_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic [NLQ-1:0] lq_done_mask;
  always_comb begin : p_done_mask
    for (int unsigned e = 0; e < NLQ; e++) lq_done_mask[e] = (lq_state[e] == LQ_DONE);
  end

  function automatic logic [QIDX_BITS-1:0] idx_add(logic [QIDX_BITS-1:0] idx, int unsigned k,
                                                   int unsigned n);
    int unsigned s;
    s = int'(idx) + k;
    if (s >= n) s -= n;
    return QIDX_BITS'(s);
  endfunction

  // ---------------------------------------------------------------------------
  // Allocation: packed, consecutive indices, within the free counts
  // ---------------------------------------------------------------------------
  logic alloc_go;
  logic alloc_ok;
  int unsigned n_ld;
  int unsigned n_st;

  assign alloc_go = (alloc_valid != '0) && !kill_valid && !flush;

  always_comb begin : p_alloc_check
    alloc_ok = 1'b1;
    n_ld = 0;
    n_st = 0;
    for (int unsigned k = 0; k < W; k++) begin
      if (k > 0 && alloc_valid[k] && !alloc_valid[k-1]) alloc_ok = 1'b0;
      if (alloc_valid[k] && alloc_entry[k].is_load) begin
        if (alloc_entry[k].lq_idx != idx_add(lq_tail, n_ld, NLQ)) alloc_ok = 1'b0;
        n_ld++;
      end
      if (alloc_valid[k] && alloc_entry[k].is_store) begin
        if (alloc_entry[k].sq_idx != idx_add(sq_tail, n_st, NSQ)) alloc_ok = 1'b0;
        n_st++;
      end
    end
    if (n_ld > int'(lq_free_count) || n_st > int'(sq_free_count)) alloc_ok = 1'b0;
  end

  a_alloc :
  assert property (@(posedge clk) disable iff (!chk_en) alloc_go |-> alloc_ok)
  else $error("wh_lsu_chk: allocation not packed, not consecutive or beyond the free count");

  // FP accesses: FLW, FLD, FSW, FSD only (words and doublewords, never AMOs)
  logic fp_alloc_ok;

  always_comb begin : p_fp_alloc_check
    fp_alloc_ok = 1'b1;
    for (int unsigned k = 0; k < W; k++) begin
      if (alloc_valid[k] && alloc_entry[k].fp) begin
        if (alloc_entry[k].is_amo || alloc_entry[k].is_load == alloc_entry[k].is_store ||
            !(alloc_entry[k].mem_size inside {MEM_SIZE_W, MEM_SIZE_D}) ||
            alloc_entry[k].mem_op != (alloc_entry[k].is_load ? MEM_LOAD : MEM_STORE)) begin
          fp_alloc_ok = 1'b0;
        end
      end
    end
  end

  a_fp_alloc :
  assert property (@(posedge clk) disable iff (!chk_en) alloc_go |-> fp_alloc_ok)
  else $error("wh_lsu_chk: an FP access allocated as an AMO or with a size other than W or D");

  // Register class of each LQ entry as allocated, for the load's issue
  logic [NLQ-1:0] lq_fp_q;

  always_ff @(posedge clk) begin : p_lq_fp
    if (alloc_go) begin
      for (int unsigned k = 0; k < W; k++) begin
        if (alloc_valid[k] && alloc_entry[k].is_load) begin
          lq_fp_q[alloc_entry[k].lq_idx[$clog2(NLQ)-1:0]] <= alloc_entry[k].fp;
        end
      end
    end
  end

  logic ld_alloc_fp;
  assign ld_alloc_fp = lq_fp_q[ld_uop.lq_idx[$clog2(NLQ)-1:0]];

  a_fp_class :
  assert property (@(posedge clk) disable iff (!chk_en)
      ld_valid && ld_uop.pdst_valid |-> ld_uop.pdst_fp == ld_alloc_fp)
  else $error("wh_lsu_chk: a load issued with a register class other than its allocation's");

  a_free_counts :
  assert property (@(posedge clk) disable iff (!chk_en)
      (int'(lq_free_count) <= NLQ) && (int'(sq_free_count) <= NSQ))
  else $error("wh_lsu_chk: free count above the queue size");

  // ---------------------------------------------------------------------------
  // Commit: consecutive from the LQ head and the SQ commit pointer; loads done
  // ---------------------------------------------------------------------------
  logic commit_ok;

  always_comb begin : p_commit_check
    int unsigned c_ld;
    int unsigned c_st;
    commit_ok = 1'b1;
    c_ld = 0;
    c_st = 0;
    for (int unsigned i = 0; i < W; i++) begin
      if (commit_slot[i].valid && commit_slot[i].is_load) begin
        if (commit_slot[i].lq_idx != idx_add(lq_head.idx, c_ld, NLQ)) commit_ok = 1'b0;
        if (lq_state[commit_slot[i].lq_idx[$clog2(
                NLQ
            )-1:0]] != LQ_DONE && lq_state[commit_slot[i].lq_idx[$clog2(
                NLQ
            )-1:0]] != LQ_HEAD) begin
          commit_ok = 1'b0;
        end
        c_ld++;
      end
      if (commit_slot[i].valid && commit_slot[i].is_store) begin
        if (commit_slot[i].sq_idx != idx_add(sq_commit.idx, c_st, NSQ)) commit_ok = 1'b0;
        c_st++;
      end
    end
  end

  a_commit :
  assert property (@(posedge clk) disable iff (!chk_en) commit_ok)
  else $error("wh_lsu_chk: commit not in queue order, or a load retires before it is done");

  a_sq_empty :
  assert property (@(posedge clk) disable iff (!chk_en) sq_empty |-> (sq_head == sq_commit))
  else $error("wh_lsu_chk: sq_empty with committed stores left");

  // ---------------------------------------------------------------------------
  // Drain and head handshakes
  // ---------------------------------------------------------------------------
  a_st_stable :
  assert property (@(posedge clk) disable iff (!chk_en)
      st_req_valid && !st_req_ready |=>
      st_req_valid && $stable(
      st_req_paddr
  ) && $stable(
      st_req_data
  ) && $stable(
      st_req_mask
  ))
  else $error("wh_lsu_chk: drain request changed before it was taken");

  a_hd_stable :
  assert property (@(posedge clk) disable iff (!chk_en)
      hd_req_valid && !hd_req_ready && !flush |=>
      hd_req_valid && $stable(
      hd_req_op
  ) && $stable(
      hd_req_paddr
  ) && $stable(
      hd_req_wdata
  ))
  else $error("wh_lsu_chk: head request changed before it was taken");

  logic hd_outstanding_q;
  int unsigned st_outstanding_q;

  always_ff @(posedge clk) begin : p_track
    if (!rst_n) begin
      hd_outstanding_q <= 1'b0;
      st_outstanding_q <= 0;
    end else begin
      if (hd_req_valid && hd_req_ready) hd_outstanding_q <= 1'b1;
      else if (hd_resp_valid) hd_outstanding_q <= 1'b0;
      st_outstanding_q <= st_outstanding_q + ((st_req_valid && st_req_ready) ? 1 : 0) -
          (st_done ? 1 : 0);
    end
  end

  a_hd_one :
  assert property (@(posedge clk) disable iff (!chk_en) hd_outstanding_q |-> !hd_req_valid)
  else $error("wh_lsu_chk: second head request while one is outstanding");

  a_hd_resp :
  assert property (@(posedge clk) disable iff (!chk_en) hd_resp_valid |-> hd_outstanding_q)
  else $error("wh_lsu_chk: head response without a request");

  a_st_done :
  assert property (@(posedge clk) disable iff (!chk_en)
      st_done |-> (st_outstanding_q > 0) || (st_req_valid && st_req_ready))
  else $error("wh_lsu_chk: drain done without an outstanding store");

  // ---------------------------------------------------------------------------
  // Issue rules
  // ---------------------------------------------------------------------------
  a_late_data :
  assert property (@(posedge clk) disable iff (!chk_en)
      st_valid && !st_data_valid && !flush |=> st_data_valid && !st_valid)
  else $error("wh_lsu_chk: late store data not in the next cycle, or a store with it");

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // ld_resolve and lsu_wakeup are registered: they belong to the op of the previous
  // cycle's WB and its ld_wb
  logic prev_wb_q;
  wh_core_pkg::preg_t prev_wb_pdst_q;
  logic prev_wb_fp_q;

  always_ff @(posedge clk) begin
    prev_wb_q <= rst_n && ld_wb.valid;
    prev_wb_pdst_q <= ld_wb.pdst;
    prev_wb_fp_q <= ld_wb.fp;
  end

  a_replay_no_wb :
  assert property (@(posedge clk) disable iff (!chk_en)
      ld_resolve.valid && ld_resolve.replay |-> !prev_wb_q || lsu_wakeup.valid)
  else $error("wh_lsu_chk: a replayed load writes its register");

  a_wakeup_wb :
  assert property (@(posedge clk) disable iff (!chk_en)
      lsu_wakeup.valid |-> prev_wb_q && (prev_wb_pdst_q == lsu_wakeup.tag) &&
      (prev_wb_fp_q == lsu_wakeup.fp) && (lsu_wakeup.ld_spec == '0))
  else $error("wh_lsu_chk: lsu_wakeup without the previous cycle's write of its tag");

  // Only loads write the FP file: a load of the pipeline, or an uncached load written back
  // by the head engine (head_pass marks it); SC, LR and AMOs write integer registers
  a_fp_wb_load :
  assert property (@(posedge clk) disable iff (!chk_en)
      ld_wb.valid && ld_wb.fp |-> (wb_op.op.kind == OP_LOAD) ||
      (wb_op.op.kind == OP_HEADWB && wb_op.op.head_pass))
  else $error("wh_lsu_chk: an FP register write that is not a load's");

  // FLW NaN-boxed on the pipeline's path (cache, forwarding) and the head engine's path; a
  // load that faults writes zero (its instruction traps, so no value is seen)
  logic flw_wb;
  assign flw_wb = ld_wb.valid && ld_wb.fp &&
      (((wb_op.op.kind == OP_LOAD) && (wb_op.op.size == MEM_SIZE_W) && !wb_ld_exc) ||
       ((wb_op.op.kind == OP_HEADWB) && (head_cap.size == MEM_SIZE_W)));

  a_nan_box :
  assert property (@(posedge clk) disable iff (!chk_en) flw_wb |-> (ld_wb.data[63:32] == '1))
  else $error("wh_lsu_chk: FLW result not NaN-boxed");

  a_quiet_after_flush :
  assert property (@(posedge clk) disable iff (!chk_en)
      flush |=> !ld_wb.valid && !ld_resolve.valid && !lsu_wakeup.valid && !comp_load.valid &&
      !comp_store.valid && !comp_head.valid)
  else $error("wh_lsu_chk: a result, resolution or completion after a flush");

  a_capture :
  assert property (@(posedge clk) disable iff (!chk_en) capture.valid |-> can_capture)
  else $error("wh_lsu_chk: head capture while the head engine is busy");

  a_capture_head :
  assert property (@(posedge clk) disable iff (!chk_en)
      capture.valid && (capture.kind == HK_LR || capture.kind == HK_SC ||
      capture.kind == HK_AMO) |->
      head_valid && (head[ROB_IDX_BITS-1:0] == capture.rob_idx))
  else $error("wh_lsu_chk: LR, SC or AMO captured while not the ROB head");

  // ---------------------------------------------------------------------------
  // One-hot selects
  // ---------------------------------------------------------------------------
  a_slot_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(slot_grant))
  else $error("wh_lsu_chk: S+3 slot granted twice");

  a_fwd_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(fwd_onehot))
  else $error("wh_lsu_chk: forwarding select not one-hot");

  a_rx_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(rx_onehot))
  else $error("wh_lsu_chk: re-execution select not one-hot");

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(done_hit))
  else $error("wh_lsu_chk: drain done applied to more than one entry");

  a_ov_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(ov_select))
  else $error("wh_lsu_chk: ordering-check select not one-hot");

  // ---------------------------------------------------------------------------
  // Ordering check and store-set predictor
  // ---------------------------------------------------------------------------
  // The record uses complete.load in the cycle after the store's WB, when the WB stage
  // (which held the store) sends no load completion
  a_ov_port :
  assert property (@(posedge clk) disable iff (!chk_en) ov_complete.valid |-> !comp_load_wb.valid)
  else $error("wh_lsu_chk: ordering-violation record and a load completion in one cycle");

  a_ov_after_store :
  assert property (@(posedge clk) disable iff (!chk_en) ov_complete.valid |-> $past(st_key_valid))
  else $error("wh_lsu_chk: ordering-violation record without a store address write before");

  // Only a load that has produced its value is marked (its completion has been sent)
  a_ov_done :
  assert property (@(posedge clk) disable iff (!chk_en)
      ov_complete.valid |-> ((ov_select & lq_done_mask) != '0))
  else $error("wh_lsu_chk: ordering-violation record for a load that is not done");

  a_ov_perf :
  assert property (@(posedge clk) disable iff (!chk_en) perf_order_violation == ov_complete.valid)
  else $error("wh_lsu_chk: order_violation event differs from the records sent");

  // With the predictor disabled no load waits on a prediction
  a_stset_off :
  assert property (@(posedge clk) disable iff (!chk_en)
      lq_upd.valid && lq_upd.state == LQ_WAIT && lq_upd.cause == WAIT_STSET |-> store_set_en)
  else $error("wh_lsu_chk: a load waits on the store-set predictor while it is disabled");

  a_stset_perf :
  assert property (@(posedge clk) disable iff (!chk_en) perf_load_wait_store |-> $past(
      lq_upd.valid && lq_upd.state == LQ_WAIT && lq_upd.cause == WAIT_STSET
  ))
  else $error("wh_lsu_chk: load_wait_store event without a store-set wait");

endmodule

bind wh_lsu wh_lsu_chk #(
    .CFG(CFG)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_i.valid),
    .alloc_entry  (alloc_i.entry),
    .lq_tail      (alloc_i.lq_tail),
    .sq_tail      (alloc_i.sq_tail),
    .lq_free_count(alloc_i.lq_free_count),
    .sq_free_count(alloc_i.sq_free_count),
    .commit_slot  (commit_i.slot),
    .sq_empty     (commit_i.sq_empty),
    .kill_valid   (branch_i.kill.valid),
    .flush        (flush_i.valid),
    .ld_valid     (issue_i.ld_valid),
    .ld_uop       (issue_i.ld_uop),
    .st_valid     (issue_i.st_valid),
    .st_data_valid(issue_i.st_data_valid),
    .ld_wb        (issue_i.ld_wb),
    .ld_resolve   (wakeup_o.ld_resolve),
    .lsu_wakeup   (wakeup_o.lsu_wakeup),
    .comp_load    (complete_o.load),
    .comp_store   (complete_o.store),
    .comp_head    (complete_o.lsu_head),
    .st_req_valid (dcache_st_o.req_valid),
    .st_req_ready (dcache_st_o.req_ready),
    .st_req_paddr (dcache_st_o.req_paddr),
    .st_req_data  (dcache_st_o.req_data),
    .st_req_mask  (dcache_st_o.req_mask),
    .st_done      (dcache_st_o.done),
    .hd_req_valid (dcache_head_o.req_valid),
    .hd_req_ready (dcache_head_o.req_ready),
    .hd_req_op    (dcache_head_o.req_op),
    .hd_req_paddr (dcache_head_o.req_paddr),
    .hd_req_wdata (dcache_head_o.req_wdata),
    .hd_resp_valid(dcache_head_o.resp_valid),
    .head_valid   (commit_i.head_valid),
    .head         (commit_i.head),
    .lq_head      (u_lq.head_q),
    .lq_state     (u_lq.state_q),
    .sq_head      (sq_head),
    .sq_commit    (sq_commit),
    .capture      (capture),
    .can_capture  (hw_can_capture),
    .slot_grant   ({u_pipe.g_r, u_pipe.g_t, u_pipe.g_h, u_pipe.g_l}),
    .fwd_onehot   (u_search.sel_onehot),
    .rx_onehot    (u_lq.rx_onehot),
    .done_hit     (u_sq.done_hit),
    .store_set_en (csr_status_i.mwhctl.store_set_en),
    .st_key_valid (st_key.valid),
    .ov_complete  (ov_complete),
    .comp_load_wb (comp_load_wb),
    .ov_select    (u_order.sel_q),
    .lq_upd       (lq_upd),
    .perf_order_violation(perf_o.lsu.order_violation),
    .perf_load_wait_store(perf_load_wait_store),
    .wb_op        (wb_op),
    .wb_ld_exc    (u_wb.ld_exc),
    .head_cap     (u_head.cap_q)
);
