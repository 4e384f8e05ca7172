// wh_lsu_wb: WB stage (S+4) of the LSU's memory pipeline.
//
// Function: for the op in WB, with the DTLB response and the D-cache response of this
//   cycle: a load finishes (cache data, forwarded data after the page-number check, or a
//   fault that writes zero) or replays with a cause and a wait condition for the LQ (the
//   store named by the store-set predictor has no address; or the store whose address was
//   written in the previous cycle, which the load's SQ search could not see, overlaps it;
//   a store-set wait only while store_set_en is set in this cycle);
//   an uncached load at the ROB head is handed to the head engine; a store's translation
//   result is written into the SQ (address, I/O mark, fault, walk wait) and given to the
//   ordering check (a store to a page with D clear that is not yet the ROB head waits for
//   the head: dirty wait); LR, SC, AMOs and an uncached store at the ROB head are handed
//   to the head engine; a head write-back drives the register write. Drives s4_paddr and
//   s4_kill, the DTLB req_kill, ld_wb (FP file for FLW and FLD, FLW NaN-boxed), and
//   registers the load resolution (speculative and bumped loads), lsu_wakeup (every other
//   register write, with its register class) and the completions.
// Latency: ld_wb and the queue updates in S+4; ld_resolve and lsu_wakeup registered (S+5,
//   not gated again); completions and the forwarding event registered (S+5), gated by the
//   kill and flush of that cycle.
// Handshakes: none.
module wh_lsu_wb #(
  parameter int unsigned NSQ = 24
) (
  // Clock and synchronous reset
  input  logic                          clk,
  input  logic                          rst_n,
  // Op in WB and the bumped-load record
  input  logic                          wb_valid,
  input  wh_lsu_pkg::wb_op_t            wb_op,
  input  logic                          bump_valid,
  input  wh_lsu_pkg::ld_slot_t          bump_slot,
  // Store-set predictor enable (mwhctl), of this cycle
  input  logic                          store_set_en,
  input  wh_core_pkg::br_mask_t         bump_br_mask,
  // Kill, mask clear, flush, ROB head
  input  logic                          kill_valid,
  input  wh_core_pkg::br_tag_t          kill_tag,
  input  wh_core_pkg::br_mask_t         mask_clear,
  input  logic                          flush,
  input  logic                          head_valid,
  input  wh_core_pkg::rob_idx_t         head_idx,
  // DTLB response
  input  logic                          tlb_resp_valid,
  input  logic                          tlb_resp_miss,
  input  wh_core_pkg::paddr_t           tlb_resp_paddr,
  input  logic                          tlb_resp_io,
  input  logic                          tlb_resp_exc_valid,
  input  wh_isa_pkg::exc_code_e         tlb_resp_exc_code,
  input  logic                          tlb_resp_dirty_wait,
  output logic                          tlb_req_kill,
  // D-cache load port, S+4
  output wh_core_pkg::paddr_t           dc_s4_paddr,
  output logic                          dc_s4_kill,
  input  logic                          dc_resp_valid,
  input  logic                          dc_resp_hit,
  input  wh_isa_pkg::xlen_t             dc_resp_data,
  input  logic                          dc_resp_miss,
  input  wh_core_pkg::mshr_idx_t        dc_resp_mshr,
  input  logic                          dc_resp_replay,
  input  wh_core_pkg::replay_cause_e    dc_resp_cause,
  input  logic                          dc_resp_err,
  // SQ state for the forwarding-failure wait
  input  wh_lsu_pkg::qptr_t             sq_head,
  input  logic              [NSQ-1:0]   sq_valid,
  // Head engine
  input  logic                          hw_can_capture,
  input  wh_isa_pkg::xlen_t             hw_data,
  output wh_lsu_pkg::head_cap_t         capture,
  output logic                          head_nocap,
  output logic                          hw_done,
  // Queue updates
  output wh_lsu_pkg::lq_upd_t           lq_upd,
  output wh_lsu_pkg::sq_upd_t           sq_upd,
  // Store address written in this cycle, for the ordering check
  output wh_lsu_pkg::st_key_t           st_key,
  // Results
  output wh_core_pkg::reg_write_t       ld_wb,
  output wh_core_pkg::ld_resolve_t      ld_resolve,
  output wh_core_pkg::wakeup_t          lsu_wakeup,
  output wh_core_pkg::complete_t        comp_load,
  output wh_core_pkg::complete_t        comp_store,
  output wh_core_pkg::complete_t        comp_head,
  output logic                          perf_store_forward,
  output logic                          perf_load_wait_store
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_lsu_pkg::*;

  localparam int unsigned SB = $clog2(NSQ);

  function automatic logic killed_by(br_mask_t mask, logic kv, br_tag_t tag);
    return kv && mask[tag];
  endfunction

  lsu_op_t op;
  logic    live;
  logic    is_ld;
  logic    is_st;
  logic    is_hw;
  logic    at_head;
  logic    tlb_used;

  assign op       = wb_op.op;
  assign live     = wb_valid && !flush && !killed_by(op.br_mask, kill_valid, kill_tag);
  assign is_ld    = (op.kind == OP_LOAD);
  assign is_st    = (op.kind == OP_STORE);
  assign is_hw    = (op.kind == OP_HEADWB);
  assign at_head  = head_valid && (head_idx == op.rob_idx);
  assign tlb_used = (is_ld || is_st) && !wb_op.misaligned;

  // An access whose trigger fired was looked up in the DTLB but is made by no one: its
  // miss starts no page walk
  assign tlb_req_kill = wb_valid && tlb_used && (!live || wb_op.trig != TRIG_NONE);
  assign dc_s4_paddr  = tlb_resp_paddr;

  // ---------------------------------------------------------------------------
  // Load result
  // ---------------------------------------------------------------------------
  logic          fwd_ok;
  logic          fwd_blocked;
  logic          late_conflict;
  logic          stset_wait;
  logic          prev_valid_q;
  qptr_t         prev_ptr_q;
  dw_off_t       prev_off_q;
  logic [7:0]    prev_mask_q;
  logic [7:0]    op_mask;
  logic          ld_finish;
  logic          ld_exc;
  exc_code_e     ld_code;
  logic          ld_io_wait;
  logic          ld_capture;
  replay_cause_e ld_cause;
  lq_state_e     ld_state;
  lq_wait_e      ld_wait;
  qidx_t         ld_wait_idx;

  // The predictor's wait was found in TR; a write of mwhctl that disables the predictor
  // may take effect between TR and WB, and from then on no load waits on it
  assign stset_wait = wb_op.fwd.stset_wait && store_set_en;

  assign fwd_ok = wb_op.fwd.covers && (wb_op.fwd.ppn == tlb_resp_paddr[PADDR_BITS-1:12]);
  // The store the load could not forward from is still older than the load
  assign fwd_blocked = sq_valid[wb_op.fwd.idx[SB-1:0]] &&
      qidx_in_range(wb_op.fwd.idx, sq_head, op.sq_ptr);

  // The store address written in the previous cycle was not visible to this load's SQ
  // search (TR in that cycle): an overlapping load replays rather than keep a value that
  // the store may replace. Page offset and bytes only (no page compare), so that s4_kill
  // depends on flops.
  assign op_mask       = byte_mask(op.size, op.vaddr[2:0]);
  assign late_conflict = prev_valid_q && qptr_lt_n(prev_ptr_q, op.sq_ptr) &&
      (prev_off_q == op.vaddr[PAGE_OFFSET_BITS-1:3]) && ((prev_mask_q & op_mask) != '0);

  // s4_kill depends on flops and the DTLB response only (no page compare)
  assign dc_s4_kill    = wb_valid && wb_op.dc_req &&
      (!live || !tlb_resp_valid || tlb_resp_miss || tlb_resp_exc_valid || tlb_resp_io ||
       wb_op.fwd.sel || stset_wait || late_conflict || wb_op.trig != TRIG_NONE);

  always_comb begin : p_load_result
    ld_finish   = 1'b0;
    ld_exc      = 1'b0;
    ld_code     = EXC_LOAD_ACCESS;
    ld_io_wait  = 1'b0;
    ld_capture  = 1'b0;
    ld_cause    = REPLAY_BANK_CONFLICT;
    ld_state    = LQ_READY;
    ld_wait     = WAIT_REFILL;
    ld_wait_idx = '0;
    if (wb_op.trig != TRIG_NONE) begin
      // A load trigger: before any access (breakpoint, or the internal debug-entry code)
      ld_finish = 1'b1;
      ld_exc    = 1'b1;
      ld_code   = (wb_op.trig == TRIG_DEBUG) ? EXC_TRIGGER_DEBUG : EXC_BREAKPOINT;
    end else if (wb_op.misaligned) begin
      ld_finish = 1'b1;
      ld_exc    = 1'b1;
      ld_code   = EXC_LOAD_MISALIGNED;
    end else if (!tlb_resp_valid) begin
      // The DTLB answers every request; without an answer the load tries again
      ld_cause = REPLAY_BANK_CONFLICT;
    end else if (tlb_resp_miss) begin
      ld_cause = REPLAY_DTLB_MISS;
      ld_state = LQ_WAIT;
      ld_wait  = WAIT_WALK;
    end else if (tlb_resp_exc_valid) begin
      ld_finish = 1'b1;
      ld_exc    = 1'b1;
      ld_code   = tlb_resp_exc_code;
    end else if (tlb_resp_io) begin
      ld_cause = REPLAY_DCACHE_MISS;
      if (at_head && hw_can_capture) begin
        ld_capture = 1'b1;
        ld_state   = LQ_HEAD;
      end else begin
        ld_io_wait = 1'b1;
        ld_state   = LQ_WAIT;
        ld_wait    = WAIT_IOHEAD;
      end
    end else if (stset_wait) begin
      ld_cause    = REPLAY_FORWARD_FAIL;
      ld_state    = LQ_WAIT;
      ld_wait     = WAIT_STSET;
      ld_wait_idx = op.pred_idx;
    end else if (late_conflict) begin
      ld_cause = REPLAY_FORWARD_FAIL;
    end else if (wb_op.fwd.sel) begin
      if (fwd_ok) begin
        ld_finish = 1'b1;
      end else begin
        ld_cause    = REPLAY_FORWARD_FAIL;
        ld_state    = fwd_blocked ? LQ_WAIT : LQ_READY;
        ld_wait     = WAIT_SQFREE;
        ld_wait_idx = wb_op.fwd.idx;
      end
    end else if (!dc_resp_valid) begin
      ld_cause = REPLAY_BANK_CONFLICT;
    end else if (dc_resp_replay) begin
      if (dc_resp_cause == REPLAY_DCACHE_MISS) begin
        ld_cause = REPLAY_DCACHE_MISS;
        ld_state = LQ_WAIT;
        ld_wait  = WAIT_MSHR;
      end
    end else if (dc_resp_err) begin
      ld_finish = 1'b1;
      ld_exc    = 1'b1;
      ld_code   = EXC_LOAD_ACCESS;
    end else if (dc_resp_miss) begin
      ld_cause    = REPLAY_DCACHE_MISS;
      ld_state    = LQ_WAIT;
      ld_wait     = WAIT_REFILL;
      ld_wait_idx = QIDX_BITS'(dc_resp_mshr);
    end else if (dc_resp_hit) begin
      ld_finish = 1'b1;
    end
    if (ld_finish) begin
      ld_state = LQ_DONE;
    end
  end

  // Data: the forwarding select is a flop from TR; faults write zero
  xlen_t ld_raw;
  xlen_t ld_value;

  assign ld_raw   = wb_op.fwd.sel ? wb_op.fwd.data : dc_resp_data;
  // FLW is NaN-boxed after the alignment, whether the word came from the cache or was
  // forwarded from a store (an integer SW included)
  assign ld_value = ld_exc ? '0 :
      load_extract(ld_raw, op.vaddr[2:0], op.size, op.is_unsigned, op.fp);

  assign lq_upd.valid    = live && is_ld;
  assign lq_upd.idx      = op.lq_idx;
  assign lq_upd.state    = ld_state;
  assign lq_upd.cause    = ld_wait;
  assign lq_upd.wait_idx = ld_wait_idx;
  assign lq_upd.has_data = ld_finish && !ld_exc;
  assign lq_upd.fwd      = wb_op.fwd.sel;
  assign lq_upd.ppn      = tlb_resp_paddr[PADDR_BITS-1:12];
  assign lq_upd.off      = op.vaddr[PAGE_OFFSET_BITS-1:3];
  assign lq_upd.mask     = op_mask;

  // The forwarding source is older than the load: its wrap bit follows from the load's
  // first younger SQ position
  always_comb begin : p_fwd_ptr
    lq_upd.fwd_ptr.idx  = wb_op.fwd.idx;
    lq_upd.fwd_ptr.wrap = (wb_op.fwd.idx < op.sq_ptr.idx) ? op.sq_ptr.wrap : !op.sq_ptr.wrap;
  end

  // ---------------------------------------------------------------------------
  // Store result (stores, LR, SC, AMOs)
  // ---------------------------------------------------------------------------
  logic      st_amo;
  logic      st_lr;
  logic      st_exc;
  exc_code_e st_code;
  logic      st_complete;
  logic      st_is_io;
  logic      st_capture;
  sq_upd_e   st_upd;

  assign st_amo = is_amo_op(op.mem_op);
  assign st_lr  = (op.mem_op == MEM_LR);

  always_comb begin : p_store_result
    st_exc      = 1'b0;
    st_code     = EXC_STORE_ACCESS;
    st_complete = 1'b0;
    st_is_io    = 1'b0;
    st_capture  = 1'b0;
    st_upd      = SQ_UPD_ADDR;
    if (wb_op.trig != TRIG_NONE) begin
      // A store, LR, SC or AMO trigger: before any access
      st_upd      = SQ_UPD_FAULT;
      st_exc      = 1'b1;
      st_code     = (wb_op.trig == TRIG_DEBUG) ? EXC_TRIGGER_DEBUG : EXC_BREAKPOINT;
      st_complete = 1'b1;
    end else if (wb_op.misaligned) begin
      st_upd      = SQ_UPD_FAULT;
      st_exc      = 1'b1;
      st_code     = st_lr ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      st_complete = 1'b1;
    end else if (!tlb_resp_valid) begin
      st_upd = SQ_UPD_RETRY;
    end else if (tlb_resp_miss) begin
      st_upd = SQ_UPD_WALK;
    end else if (tlb_resp_dirty_wait) begin
      // D may be set only for a store that can no longer be squashed: the SQ translates it
      // again when it is the ROB head
      st_upd = SQ_UPD_DWAIT;
    end else if (tlb_resp_exc_valid) begin
      st_upd      = SQ_UPD_FAULT;
      st_exc      = 1'b1;
      st_code     = tlb_resp_exc_code;
      st_complete = 1'b1;
    end else if (st_amo && tlb_resp_io) begin
      // LR, SC and AMOs are not performed in the I/O region
      st_upd      = SQ_UPD_FAULT;
      st_exc      = 1'b1;
      st_code     = st_lr ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      st_complete = 1'b1;
    end else if (st_amo) begin
      st_capture = hw_can_capture;
    end else if (tlb_resp_io) begin
      if (at_head && hw_can_capture) begin
        st_capture = 1'b1;
      end else begin
        st_is_io    = 1'b1;
        st_complete = !op.head_pass;
      end
    end else begin
      st_complete = 1'b1;
    end
  end

  assign sq_upd.valid = live && is_st;
  assign sq_upd.idx   = op.sq_idx;
  assign sq_upd.kind  = st_upd;
  assign sq_upd.ppn   = tlb_resp_paddr[PADDR_BITS-1:12];
  assign sq_upd.io    = tlb_resp_io;

  // A store, SC or AMO that writes a cacheable address: the key of the ordering check (LR
  // writes nothing; I/O stores cannot overlap a cacheable load; a fault writes nothing)
  assign st_key.valid = live && is_st && (st_upd == SQ_UPD_ADDR) && !tlb_resp_io && !st_lr;
  assign st_key.ptr   = qptr_of(op.sq_idx, sq_head);
  assign st_key.ppn   = tlb_resp_paddr[PADDR_BITS-1:12];
  assign st_key.off   = op.vaddr[PAGE_OFFSET_BITS-1:3];
  assign st_key.mask  = op_mask;

  always_ff @(posedge clk) begin : p_prev_key_ctrl
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= st_key.valid;
    end
  end

  always_ff @(posedge clk) begin : p_prev_key_data
    if (st_key.valid) begin
      prev_ptr_q  <= st_key.ptr;
      prev_off_q  <= st_key.off;
      prev_mask_q <= st_key.mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Head engine hand-over
  // ---------------------------------------------------------------------------
  always_comb begin : p_capture
    capture.valid       = live && ((is_ld && ld_capture) || (is_st && st_capture));
    capture.paddr       = tlb_resp_paddr;
    capture.vaddr       = op.vaddr;
    capture.size        = op.size;
    capture.is_unsigned = op.is_unsigned;
    capture.mem_op      = op.mem_op;
    capture.pdst        = op.pdst;
    capture.pdst_valid  = op.pdst_valid;
    capture.fp          = op.fp;
    capture.rob_idx     = op.rob_idx;
    capture.lq_idx      = op.lq_idx;
    capture.sq_idx      = op.sq_idx;
    if (is_ld) begin
      capture.kind = HK_IO_LOAD;
    end else if (!st_amo) begin
      capture.kind = HK_IO_STORE;
    end else if (st_lr) begin
      capture.kind = HK_LR;
    end else if (op.mem_op == MEM_SC) begin
      capture.kind = HK_SC;
    end else begin
      capture.kind = HK_AMO;
    end
  end

  assign head_nocap = live && (is_ld || is_st) && at_head && !capture.valid;
  assign hw_done    = live && is_hw;

  // ---------------------------------------------------------------------------
  // Register write, wakeup, load resolution
  // ---------------------------------------------------------------------------
  logic bump_live;
  assign bump_live = bump_valid && !flush && !killed_by(bump_br_mask, kill_valid, kill_tag);

  assign ld_wb.valid = live && op.pdst_valid && ((is_ld && ld_finish) || is_hw);
  assign ld_wb.pdst  = op.pdst;
  assign ld_wb.fp    = op.fp;
  assign ld_wb.data  = is_hw ? hw_data : ld_value;

  // The non-speculative wakeup is registered for the same reason as the resolution below
  // (its valid depends on the hit): it is sent in the cycle after ld_wb, when the value is
  // in execute's R_LOAD, and the consumer executes three cycles after the wakeup.
  logic  wakeup_q;
  preg_t wakeup_tag_q;
  logic  wakeup_fp_q;

  always_ff @(posedge clk) begin : p_wakeup_ctrl
    if (!rst_n) begin
      wakeup_q <= 1'b0;
    end else begin
      wakeup_q <= ld_wb.valid && (is_hw || !op.spec);
    end
  end

  always_ff @(posedge clk) begin : p_wakeup_data
    if (ld_wb.valid) begin
      wakeup_tag_q <= op.pdst;
      wakeup_fp_q  <= op.fp;
    end
  end

  assign lsu_wakeup.valid   = wakeup_q;
  assign lsu_wakeup.tag     = wakeup_tag_q;
  assign lsu_wakeup.fp      = wakeup_fp_q;
  assign lsu_wakeup.ld_spec = '0;

  // The resolution is decided here (S+4) and sent from a register in S+5: the hit comes
  // from the D-cache's tag compare late in S+4, and the scheduler and execute apply the
  // resolution to every entry and stage, which leaves no room for it in the same cycle.
  ld_resolve_t resolve_d;
  ld_resolve_t resolve_q;

  always_comb begin : p_resolve
    resolve_d = '0;
    if (live && is_ld && op.spec) begin
      resolve_d.valid  = 1'b1;
      resolve_d.slot   = op.slot;
      resolve_d.replay = !ld_finish;
      resolve_d.cause  = ld_finish ? REPLAY_NONE : ld_cause;
    end else if (bump_live) begin
      resolve_d.valid  = 1'b1;
      resolve_d.slot   = bump_slot;
      resolve_d.replay = 1'b1;
      resolve_d.cause  = REPLAY_BANK_CONFLICT;
    end
  end

  always_ff @(posedge clk) begin : p_resolve_ctrl
    if (!rst_n) begin
      resolve_q.valid <= 1'b0;
    end else begin
      resolve_q.valid <= resolve_d.valid;
    end
  end

  always_ff @(posedge clk) begin : p_resolve_data
    if (resolve_d.valid) begin
      resolve_q.slot   <= resolve_d.slot;
      resolve_q.replay <= resolve_d.replay;
      resolve_q.cause  <= resolve_d.cause;
    end
  end

  assign ld_resolve = resolve_q;

  // ---------------------------------------------------------------------------
  // Completions (registered with the op's mask; dropped by the next cycle's kill/flush)
  // ---------------------------------------------------------------------------
  complete_t cl_d;
  complete_t cs_d;
  complete_t ch_d;
  complete_t cl_q;
  complete_t cs_q;
  complete_t ch_q;
  logic      cl_valid_q;
  logic      cs_valid_q;
  logic      ch_valid_q;
  br_mask_t  comp_mask_q;
  logic      fwd_event_q;
  logic      stset_event_q;

  always_comb begin : p_comp_next
    cl_d                 = '0;
    cl_d.valid           = live && is_ld && (ld_finish || ld_io_wait);
    cl_d.rob_idx         = op.rob_idx;
    cl_d.exc_valid       = ld_exc;
    cl_d.exc_code        = ld_code;
    cl_d.tval            = op.vaddr;
    cl_d.is_io           = ld_io_wait;
    cs_d                 = '0;
    cs_d.valid           = live && is_st && st_complete;
    cs_d.rob_idx         = op.rob_idx;
    cs_d.exc_valid       = st_exc;
    cs_d.exc_code        = st_code;
    cs_d.tval            = op.vaddr;
    cs_d.is_io           = st_is_io;
    ch_d                 = '0;
    ch_d.valid           = hw_done;
    ch_d.rob_idx         = op.rob_idx;
    ch_d.is_io           = op.head_pass;
  end

  always_ff @(posedge clk) begin : p_comp_ctrl
    if (!rst_n) begin
      cl_valid_q  <= 1'b0;
      cs_valid_q  <= 1'b0;
      ch_valid_q  <= 1'b0;
      fwd_event_q <= 1'b0;
      stset_event_q <= 1'b0;
    end else begin
      cl_valid_q  <= cl_d.valid;
      cs_valid_q  <= cs_d.valid;
      ch_valid_q  <= ch_d.valid;
      fwd_event_q <= live && is_ld && ld_finish && wb_op.fwd.sel;
      stset_event_q <= live && is_ld && (ld_state == LQ_WAIT) && (ld_wait == WAIT_STSET);
    end
  end

  always_ff @(posedge clk) begin : p_comp_data
    if (live) begin
      cl_q        <= cl_d;
      cs_q        <= cs_d;
      ch_q        <= ch_d;
      comp_mask_q <= op.br_mask & ~mask_clear;
    end
  end

  logic comp_live;
  assign comp_live = !flush && !killed_by(comp_mask_q, kill_valid, kill_tag);

  always_comb begin : p_comp_out
    comp_load        = cl_q;
    comp_load.valid  = cl_valid_q && comp_live;
    comp_store       = cs_q;
    comp_store.valid = cs_valid_q && comp_live;
    comp_head        = ch_q;
    comp_head.valid  = ch_valid_q && !flush;
  end

  assign perf_store_forward   = fwd_event_q;
  assign perf_load_wait_store = stset_event_q;

endmodule
