// wh_lsu: load-store unit. Load queue, store queue, load and store pipelines with
// store-to-load forwarding, in-order drain of committed stores, and the accesses performed
// at the ROB head (uncached loads and stores, LR, SC, AMOs) with the LR/SC reservation.
//
// Function: see the load-store unit chapter of the specification. Loads and stores share
//   one pipeline slot a cycle through TR (S+3: DTLB and D-cache requests, SQ search) and WB
//   (S+4: result, replay or wait); a load passes older stores whose address is unknown
//   unless the store-set predictor names one of them; a full overlap forwards from the
//   youngest older store, a partial overlap waits until that store has left the SQ;
//   replayed loads re-execute from the LQ. A store address written into the SQ is checked
//   against the LQ; the oldest younger overlapping load that has read a stale value gets an
//   ordering-violation record on complete.load, and the predictor is trained. FLW and FLD
//   write the FP file (ld_wb.fp, lsu_wakeup.fp; FLW NaN-boxed); FSW and FSD are stores.
// Latency: load result (ld_wb) in S+4 for a load granted in S (AG in S+2); ld_resolve in
//   S+5 (registered); lsu_wakeup one cycle after ld_wb for non-speculative register writes
//   (registered); completions one cycle after WB; store address visible to loads the cycle
//   after its WB; ordering-violation record in the cycle of the store's completion.
// Handshakes: wh_dcache_st_if and wh_dcache_head_if valid/ready; allocation within the
//   published free counts; everything else fixed timing.
module wh_lsu #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic                clk,
  input logic                rst_n,
  // Dispatch (DS): LQ and SQ allocation
  wh_lsq_alloc_if.lsu        alloc_i,
  // Load and store operands from execute, load results to the register file
  wh_lsu_issue_if.lsu        issue_i,
  // Data translation (S+3 request, S+4 response)
  wh_tlb_if.requester        dtlb_o,
  // D-cache: load pipeline, committed-store drain, head accesses
  wh_dcache_ld_if.lsu        dcache_ld_o,
  wh_dcache_st_if.lsu        dcache_st_o,
  wh_dcache_head_if.lsu      dcache_head_o,
  // Load resolution and non-speculative wakeup to the scheduler
  wh_wakeup_if.lsu           wakeup_o,
  // Completions to the ROB
  wh_complete_if.lsu         complete_o,
  // Retirement, ROB head, sq_empty
  wh_commit_if.lsu           commit_i,
  // Branch resolution and kill
  wh_branch_if.sink          branch_i,
  // Flush at commit
  wh_flush_if.sink           flush_i,
  // Feature enables (load-hit speculation, store-set predictor)
  wh_csr_status_if.sink      csr_status_i,
  // Performance events
  wh_perf_if.lsu_src         perf_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_lsu_pkg::*;

  localparam int unsigned NSQ = CFG.sq_entries;
  localparam int unsigned NLQ = CFG.lq_entries;
  localparam int unsigned TB = $clog2(CFG.ssit_entries);
  localparam int unsigned W = CFG.decode_width;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_lsu: unsupported configuration record");
  end
  if (LQ_IDX_BITS != QIDX_BITS || SQ_IDX_BITS != QIDX_BITS) begin : g_check_idx
    $fatal(1, "wh_lsu: queue index types must be %0d bits", QIDX_BITS);
  end

  // ---------------------------------------------------------------------------
  // Kill, mask clear, flush
  // ---------------------------------------------------------------------------
  logic     kill_valid;
  br_tag_t  kill_tag;
  br_mask_t mask_clear;
  logic     flush;

  assign kill_valid = branch_i.kill.valid;
  assign kill_tag   = branch_i.kill.br_tag;
  assign flush      = flush_i.valid;

  always_comb begin : p_mask_clear
    mask_clear = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (branch_i.resolve[i].valid && !branch_i.resolve[i].mispredict) begin
        mask_clear[branch_i.resolve[i].br_tag] = 1'b1;
      end
    end
  end

  // Dispatch allocates nothing in a cycle with a kill or a flush
  logic [W-1:0] alloc_valid;
  assign alloc_valid = (kill_valid || flush) ? '0 : alloc_i.valid;

  // ---------------------------------------------------------------------------
  // Internal nets
  // ---------------------------------------------------------------------------
  qidx_t lq_tail;
  qptr_t sq_head;
  qptr_t sq_commit;
  qptr_t sq_tail;
  qptr_t drain_ptr;
  logic [QIDX_BITS:0] lq_free;
  logic [QIDX_BITS:0] sq_free;
  logic sq_empty;
  logic [CFG.sq_entries-1:0] sq_killed;  // SQ entries a kill removes (to the store-set predictor)
  logic older_drained;

  // AG writes
  logic   lq_ag_valid;
  qidx_t  lq_ag_idx;
  vaddr_t lq_ag_vaddr;
  preg_t  lq_ag_pdst;
  logic   lq_ag_pdst_fp;
  logic   lq_ag_pdst_valid;
  logic   lq_ag_bumped;
  qptr_t  lq_ag_sq_ptr;
  logic   lq_ag_pred_valid;
  qidx_t  lq_ag_pred_idx;
  trig_hit_t lq_ag_trig_exec;
  trig_hit_t sq_ag_trig_exec;
  logic   sq_ag_valid;
  qidx_t  sq_ag_idx;
  vaddr_t sq_ag_vaddr;
  preg_t  sq_ag_pdst;
  logic   sq_ag_pdst_valid;
  xlen_t  sq_ag_data;
  logic   sq_ag_data_valid;
  logic   sq_ag_pending;
  logic   late_valid;
  qidx_t  late_idx;
  xlen_t  late_data;

  // Re-execution and pending translation
  logic      rx_valid;
  qidx_t     rx_idx;
  rob_idx_t  rx_rob_idx;
  br_mask_t  rx_br_mask;
  mem_size_e rx_size;
  logic      rx_unsigned;
  qptr_t     rx_sq_ptr;
  logic      rx_pred_valid;
  qidx_t     rx_pred_idx;
  trig_hit_t rx_trig_exec;
  logic      rx_grant;
  vaddr_t    lq_tr_vaddr;
  preg_t     lq_tr_pdst;
  logic      lq_tr_pdst_fp;
  logic      lq_tr_pdst_valid;
  logic      ps_valid;
  qidx_t     ps_idx;
  rob_idx_t  ps_rob_idx;
  br_mask_t  ps_br_mask;
  mem_size_e ps_size;
  mem_op_e   ps_mem_op;
  logic      ps_head_pass;
  trig_hit_t ps_trig_exec;
  logic      ps_grant;
  vaddr_t    sq_tr_vaddr;
  preg_t     sq_tr_pdst;
  logic      sq_tr_pdst_valid;

  // Search
  qptr_t     srch_sq_ptr;
  logic [PAGE_OFFSET_BITS-1:0] srch_addr;
  mem_size_e srch_size;
  logic      srch_pred_valid;
  qidx_t     srch_pred_idx;
  sq_fwd_t   srch_result;

  // SQ entry view
  logic [NSQ-1:0] e_valid;
  logic [NSQ-1:0] e_unknown;
  logic [NSQ-1:0] e_addr_valid;
  logic [NSQ-1:0] e_fault;
  logic [NSQ-1:0] e_io;
  logic [NSQ-1:0] e_no_write;
  logic [NSQ-1:0] e_plain;
  logic [NSQ-1:0] e_data_valid;
  dw_off_t        e_off  [NSQ];
  logic [7:0]     e_mask [NSQ];
  ppn_t           e_ppn  [NSQ];
  xlen_t          e_data [NSQ];

  // WB
  logic     wb_valid;
  wb_op_t   wb_op;
  logic     bump_valid;
  ld_slot_t bump_slot;
  br_mask_t bump_br_mask;
  lq_upd_t  lq_upd;
  sq_upd_t  sq_upd;

  // Drain and free
  logic     dr_needs_write;
  paddr_t   dr_paddr;
  xlen_t    dr_data;
  logic [7:0] dr_mask;
  logic     drain_accept;
  logic     sq_free_valid;
  qidx_t    sq_free_idx;

  // Head engine
  logic      lq_head_io_wait;
  rob_idx_t  lq_head_rob_idx;
  logic      lq_trigger;
  logic      sq_commit_io_store;
  rob_idx_t  sq_commit_rob_idx;
  xlen_t     sq_commit_data;
  logic      sq_trigger;
  logic      hw_can_capture;
  head_cap_t capture;
  logic      head_nocap;
  logic      hw_head_drained;
  qidx_t     hw_head_drained_idx;
  logic      hw_req;
  logic      hw_grant;
  logic      hw_done;
  xlen_t     hw_data;
  preg_t     hw_pdst;
  logic      hw_fp;
  rob_idx_t  hw_rob_idx;
  logic      hw_is_io;
  qidx_t     hw_lq_idx;
  complete_t comp_head_wb;
  complete_t comp_head_direct;

  logic perf_store_forward;
  logic perf_load_wait_store;

  // Store-set predictor and ordering check
  logic [W-1:0]  pred_wr;
  qidx_t         pred_lq_idx [W];
  logic [W-1:0]  pred_valid;
  qidx_t         pred_sq_idx [W];
  stset_hold_t [W-1:0] stset_hold;
  logic [2:0]    stset_hold_count;
  st_key_t       st_key;
  logic [TB-1:0] st_ssit_idx;
  logic [$clog2(NLQ)-1:0] lq_head;
  logic [NLQ-1:0] lq_valid;
  logic [NLQ-1:0] lq_killed;
  logic [NLQ-1:0] lq_has_data;
  logic [NLQ-1:0] lq_fwd;
  qptr_t         lq_fwd_ptr  [NLQ];
  qptr_t         lq_sq_ptr   [NLQ];
  ppn_t          lq_ppn      [NLQ];
  dw_off_t       lq_off      [NLQ];
  logic [7:0]    lq_mask     [NLQ];
  rob_idx_t      lq_rob_idx  [NLQ];
  logic [TB-1:0] lq_ssit_idx [NLQ];
  complete_t     ov_complete;
  complete_t     comp_load_wb;
  logic          train_valid;
  logic [TB-1:0] train_ld_idx;
  logic [TB-1:0] train_st_idx;
  logic          st_addr_written;

  // ---------------------------------------------------------------------------
  // Load queue
  // ---------------------------------------------------------------------------
  wh_lsu_lq #(
      .CFG(CFG)
  ) u_lq (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_entry     (alloc_i.entry),
      .sq_tail         (sq_tail),
      .lq_tail         (lq_tail),
      .free_count      (lq_free),
      .commit_slot     (commit_i.slot),
      .kill_valid      (kill_valid),
      .kill_tag        (kill_tag),
      .mask_clear      (mask_clear),
      .flush           (flush),
      .ag_valid        (lq_ag_valid),
      .ag_idx          (lq_ag_idx),
      .ag_vaddr        (lq_ag_vaddr),
      .ag_pdst         (lq_ag_pdst),
      .ag_pdst_fp      (lq_ag_pdst_fp),
      .ag_pdst_valid   (lq_ag_pdst_valid),
      .ag_bumped       (lq_ag_bumped),
      .ag_sq_ptr       (lq_ag_sq_ptr),
      .ag_pred_valid   (lq_ag_pred_valid),
      .ag_pred_idx     (lq_ag_pred_idx),
      .ag_trig_exec    (lq_ag_trig_exec),
      .rx_valid        (rx_valid),
      .rx_idx          (rx_idx),
      .rx_rob_idx      (rx_rob_idx),
      .rx_br_mask      (rx_br_mask),
      .rx_size         (rx_size),
      .rx_unsigned     (rx_unsigned),
      .rx_sq_ptr       (rx_sq_ptr),
      .rx_pred_valid   (rx_pred_valid),
      .rx_pred_idx     (rx_pred_idx),
      .rx_trig_exec    (rx_trig_exec),
      .rx_grant        (rx_grant),
      .tr_vaddr        (lq_tr_vaddr),
      .tr_pdst         (lq_tr_pdst),
      .tr_pdst_fp      (lq_tr_pdst_fp),
      .tr_pdst_valid   (lq_tr_pdst_valid),
      .pred_wr         (pred_wr),
      .pred_lq_idx     (pred_lq_idx),
      .pred_valid      (pred_valid),
      .pred_sq_idx     (pred_sq_idx),
      .wb_upd          (lq_upd),
      .refill_valid    (dcache_ld_o.refill_valid),
      .refill_mshr     (dcache_ld_o.refill_mshr),
      .walk_done       (dtlb_o.walk_done),
      .sq_free_valid   (sq_free_valid),
      .sq_free_idx     (sq_free_idx),
      .sq_unknown      (e_unknown),
      .head_io_wait    (lq_head_io_wait),
      .head_rob_idx    (lq_head_rob_idx),
      .head_trigger    (lq_trigger),
      .head            (lq_head),
      .e_valid         (lq_valid),
      .e_killed        (lq_killed),
      .e_has_data      (lq_has_data),
      .e_fwd           (lq_fwd),
      .e_fwd_ptr       (lq_fwd_ptr),
      .e_sq_ptr        (lq_sq_ptr),
      .e_ppn           (lq_ppn),
      .e_off           (lq_off),
      .e_mask          (lq_mask),
      .e_rob_idx       (lq_rob_idx),
      .e_ssit_idx      (lq_ssit_idx)
  );

  // ---------------------------------------------------------------------------
  // Store queue, forwarding search, drain
  // ---------------------------------------------------------------------------
  wh_lsu_sq #(
      .CFG(CFG)
  ) u_sq (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_entry     (alloc_i.entry),
      .sq_head         (sq_head),
      .sq_commit       (sq_commit),
      .sq_tail         (sq_tail),
      .free_count      (sq_free),
      .sq_empty        (sq_empty),
      .older_drained   (older_drained),
      .commit_slot     (commit_i.slot),
      .kill_valid      (kill_valid),
      .kill_tag        (kill_tag),
      .mask_clear      (mask_clear),
      .flush           (flush),
      .killed_o        (sq_killed),
      .ag_valid        (sq_ag_valid),
      .ag_idx          (sq_ag_idx),
      .ag_vaddr        (sq_ag_vaddr),
      .ag_pdst         (sq_ag_pdst),
      .ag_pdst_valid   (sq_ag_pdst_valid),
      .ag_data         (sq_ag_data),
      .ag_data_valid   (sq_ag_data_valid),
      .ag_pending      (sq_ag_pending),
      .ag_trig_exec    (sq_ag_trig_exec),
      .late_valid      (late_valid),
      .late_idx        (late_idx),
      .late_data       (late_data),
      .ps_valid        (ps_valid),
      .ps_idx          (ps_idx),
      .ps_rob_idx      (ps_rob_idx),
      .ps_br_mask      (ps_br_mask),
      .ps_size         (ps_size),
      .ps_mem_op       (ps_mem_op),
      .ps_head_pass    (ps_head_pass),
      .ps_trig_exec    (ps_trig_exec),
      .ps_grant        (ps_grant),
      .tr_vaddr        (sq_tr_vaddr),
      .tr_pdst         (sq_tr_pdst),
      .tr_pdst_valid   (sq_tr_pdst_valid),
      .wb_upd          (sq_upd),
      .wb_ssit_idx     (st_ssit_idx),
      .walk_done       (dtlb_o.walk_done),
      .rob_head_valid  (commit_i.head_valid),
      .rob_head_idx    (commit_i.head[ROB_IDX_BITS-1:0]),
      .commit_io_store (sq_commit_io_store),
      .commit_rob_idx  (sq_commit_rob_idx),
      .commit_data     (sq_commit_data),
      .head_trigger    (sq_trigger),
      .head_drained    (hw_head_drained),
      .head_drained_idx(hw_head_drained_idx),
      .drain_ptr       (drain_ptr),
      .dr_needs_write  (dr_needs_write),
      .dr_paddr        (dr_paddr),
      .dr_data         (dr_data),
      .dr_mask         (dr_mask),
      .drain_accept    (drain_accept),
      .drain_done      (dcache_st_o.done),
      .free_valid      (sq_free_valid),
      .free_idx        (sq_free_idx),
      .e_valid         (e_valid),
      .e_unknown       (e_unknown),
      .e_addr_valid    (e_addr_valid),
      .e_fault         (e_fault),
      .e_io            (e_io),
      .e_no_write      (e_no_write),
      .e_plain         (e_plain),
      .e_data_valid    (e_data_valid),
      .e_off           (e_off),
      .e_mask          (e_mask),
      .e_ppn           (e_ppn),
      .e_data          (e_data)
  );

  wh_lsu_sq_search #(
      .N(NSQ)
  ) u_search (
      .sq_head      (sq_head),
      .e_valid      (e_valid),
      .e_unknown    (e_unknown),
      .e_addr_valid (e_addr_valid),
      .e_fault      (e_fault),
      .e_io         (e_io),
      .e_no_write   (e_no_write),
      .e_plain      (e_plain),
      .e_data_valid (e_data_valid),
      .e_off        (e_off),
      .e_mask       (e_mask),
      .e_ppn        (e_ppn),
      .e_data       (e_data),
      .ld_sq_ptr    (srch_sq_ptr),
      .ld_addr      (srch_addr),
      .ld_size      (srch_size),
      .ld_pred_valid(srch_pred_valid),
      .ld_pred_idx  (srch_pred_idx),
      .result       (srch_result)
  );

  wh_lsu_drain #(
      .N(NSQ)
  ) u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .sq_commit     (sq_commit),
      .drain_ptr     (drain_ptr),
      .dr_needs_write(dr_needs_write),
      .dr_paddr      (dr_paddr),
      .dr_data       (dr_data),
      .dr_mask       (dr_mask),
      .req_valid     (dcache_st_o.req_valid),
      .req_ready     (dcache_st_o.req_ready),
      .req_paddr     (dcache_st_o.req_paddr),
      .req_data      (dcache_st_o.req_data),
      .req_mask      (dcache_st_o.req_mask),
      .accept        (drain_accept)
  );

  // ---------------------------------------------------------------------------
  // Pipeline: AG, slot arbiter, TR; WB
  // ---------------------------------------------------------------------------
  wh_lsu_pipe u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .ld_valid        (issue_i.ld_valid),
      .ld_uop          (issue_i.ld_uop),
      .ld_base         (issue_i.ld_base),
      .ld_slot         (issue_i.ld_slot),
      .st_valid        (issue_i.st_valid),
      .st_uop          (issue_i.st_uop),
      .st_base         (issue_i.st_base),
      .st_addr_computed(issue_i.st_addr_computed),
      .st_data_valid   (issue_i.st_data_valid),
      .st_data         (issue_i.st_data),
      .kill_valid      (kill_valid),
      .kill_tag        (kill_tag),
      .mask_clear      (mask_clear),
      .flush           (flush),
      .load_spec_en    (csr_status_i.mwhctl.load_spec_en),
      .head_valid      (commit_i.head_valid),
      .head_idx        (commit_i.head[ROB_IDX_BITS-1:0]),
      .store_set_en    (csr_status_i.mwhctl.store_set_en),
      .trig_cfg        (csr_status_i.trig),
      .lq_ag_valid     (lq_ag_valid),
      .lq_ag_idx       (lq_ag_idx),
      .lq_ag_vaddr     (lq_ag_vaddr),
      .lq_ag_pdst      (lq_ag_pdst),
      .lq_ag_pdst_fp   (lq_ag_pdst_fp),
      .lq_ag_pdst_valid(lq_ag_pdst_valid),
      .lq_ag_bumped    (lq_ag_bumped),
      .lq_ag_sq_ptr    (lq_ag_sq_ptr),
      .lq_ag_pred_valid(lq_ag_pred_valid),
      .lq_ag_pred_idx  (lq_ag_pred_idx),
      .lq_ag_trig_exec (lq_ag_trig_exec),
      .rx_valid        (rx_valid),
      .rx_idx          (rx_idx),
      .rx_rob_idx      (rx_rob_idx),
      .rx_br_mask      (rx_br_mask),
      .rx_size         (rx_size),
      .rx_unsigned     (rx_unsigned),
      .rx_sq_ptr       (rx_sq_ptr),
      .rx_pred_valid   (rx_pred_valid),
      .rx_pred_idx     (rx_pred_idx),
      .rx_trig_exec    (rx_trig_exec),
      .rx_grant        (rx_grant),
      .lq_tr_vaddr     (lq_tr_vaddr),
      .lq_tr_pdst      (lq_tr_pdst),
      .lq_tr_pdst_fp   (lq_tr_pdst_fp),
      .lq_tr_pdst_valid(lq_tr_pdst_valid),
      .sq_ag_valid     (sq_ag_valid),
      .sq_ag_idx       (sq_ag_idx),
      .sq_ag_vaddr     (sq_ag_vaddr),
      .sq_ag_pdst      (sq_ag_pdst),
      .sq_ag_pdst_valid(sq_ag_pdst_valid),
      .sq_ag_data      (sq_ag_data),
      .sq_ag_data_valid(sq_ag_data_valid),
      .sq_ag_pending   (sq_ag_pending),
      .sq_ag_trig_exec (sq_ag_trig_exec),
      .late_valid      (late_valid),
      .late_idx        (late_idx),
      .late_data       (late_data),
      .ps_valid        (ps_valid),
      .ps_idx          (ps_idx),
      .ps_rob_idx      (ps_rob_idx),
      .ps_br_mask      (ps_br_mask),
      .ps_size         (ps_size),
      .ps_mem_op       (ps_mem_op),
      .ps_head_pass    (ps_head_pass),
      .ps_trig_exec    (ps_trig_exec),
      .ps_grant        (ps_grant),
      .sq_tr_vaddr     (sq_tr_vaddr),
      .sq_tr_pdst      (sq_tr_pdst),
      .sq_tr_pdst_valid(sq_tr_pdst_valid),
      .hw_req          (hw_req),
      .hw_pdst         (hw_pdst),
      .hw_fp           (hw_fp),
      .hw_rob_idx      (hw_rob_idx),
      .hw_is_io        (hw_is_io),
      .hw_lq_idx       (hw_lq_idx),
      .hw_grant        (hw_grant),
      .srch_sq_ptr     (srch_sq_ptr),
      .srch_addr       (srch_addr),
      .srch_size       (srch_size),
      .srch_pred_valid (srch_pred_valid),
      .srch_pred_idx   (srch_pred_idx),
      .srch_result     (srch_result),
      .tlb_req_valid   (dtlb_o.req_valid),
      .tlb_req_vaddr   (dtlb_o.req_vaddr),
      .tlb_req_access  (dtlb_o.req_access),
      .tlb_req_nonspec (dtlb_o.req_nonspec),
      .dc_req_valid    (dcache_ld_o.req_valid),
      .dc_req_vaddr    (dcache_ld_o.req_vaddr),
      .dc_req_size     (dcache_ld_o.req_size),
      .wb_valid        (wb_valid),
      .wb_op           (wb_op),
      .bump_valid      (bump_valid),
      .bump_slot       (bump_slot),
      .bump_br_mask    (bump_br_mask)
  );

  wh_lsu_wb #(
      .NSQ(NSQ)
  ) u_wb (
      .clk               (clk),
      .rst_n             (rst_n),
      .wb_valid          (wb_valid),
      .wb_op             (wb_op),
      .bump_valid        (bump_valid),
      .bump_slot         (bump_slot),
      .store_set_en      (csr_status_i.mwhctl.store_set_en),
      .bump_br_mask      (bump_br_mask),
      .kill_valid        (kill_valid),
      .kill_tag          (kill_tag),
      .mask_clear        (mask_clear),
      .flush             (flush),
      .head_valid        (commit_i.head_valid),
      .head_idx          (commit_i.head[ROB_IDX_BITS-1:0]),
      .tlb_resp_valid    (dtlb_o.resp_valid),
      .tlb_resp_miss     (dtlb_o.resp_miss),
      .tlb_resp_paddr    (dtlb_o.resp_paddr),
      .tlb_resp_io       (dtlb_o.resp_io),
      .tlb_resp_exc_valid(dtlb_o.resp_exc_valid),
      .tlb_resp_exc_code (dtlb_o.resp_exc_code),
      .tlb_resp_dirty_wait(dtlb_o.resp_dirty_wait),
      .tlb_req_kill      (dtlb_o.req_kill),
      .dc_s4_paddr       (dcache_ld_o.s4_paddr),
      .dc_s4_kill        (dcache_ld_o.s4_kill),
      .dc_resp_valid     (dcache_ld_o.resp_valid),
      .dc_resp_hit       (dcache_ld_o.resp_hit),
      .dc_resp_data      (dcache_ld_o.resp_data),
      .dc_resp_miss      (dcache_ld_o.resp_miss),
      .dc_resp_mshr      (dcache_ld_o.resp_mshr),
      .dc_resp_replay    (dcache_ld_o.resp_replay),
      .dc_resp_cause     (dcache_ld_o.resp_cause),
      .dc_resp_err       (dcache_ld_o.resp_err),
      .sq_head           (sq_head),
      .sq_valid          (e_valid),
      .hw_can_capture    (hw_can_capture),
      .hw_data           (hw_data),
      .capture           (capture),
      .head_nocap        (head_nocap),
      .hw_done           (hw_done),
      .lq_upd            (lq_upd),
      .sq_upd            (sq_upd),
      .st_key            (st_key),
      .ld_wb             (issue_i.ld_wb),
      .ld_resolve        (wakeup_o.ld_resolve),
      .lsu_wakeup        (wakeup_o.lsu_wakeup),
      .comp_load         (comp_load_wb),
      .comp_store        (complete_o.store),
      .comp_head         (comp_head_wb),
      .perf_store_forward(perf_store_forward),
      .perf_load_wait_store(perf_load_wait_store)
  );

  // ---------------------------------------------------------------------------
  // Ordering check and store-set predictor
  // ---------------------------------------------------------------------------
  wh_lsu_order #(
      .NLQ(NLQ),
      .TB (TB)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .lq_killed   (lq_killed),
      .flush       (flush),
      .st_key      (st_key),
      .st_ssit_idx (st_ssit_idx),
      .lq_head     (lq_head),
      .lq_valid    (lq_valid),
      .lq_has_data (lq_has_data),
      .lq_fwd      (lq_fwd),
      .lq_fwd_ptr  (lq_fwd_ptr),
      .lq_sq_ptr   (lq_sq_ptr),
      .lq_ppn      (lq_ppn),
      .lq_off      (lq_off),
      .lq_mask     (lq_mask),
      .lq_rob_idx  (lq_rob_idx),
      .lq_ssit_idx (lq_ssit_idx),
      .sq_head     (sq_head),
      .ov_complete (ov_complete),
      .train_valid (train_valid),
      .train_ld_idx(train_ld_idx),
      .train_st_idx(train_st_idx)
  );

  assign st_addr_written = sq_upd.valid &&
      (sq_upd.kind == SQ_UPD_ADDR || sq_upd.kind == SQ_UPD_FAULT);

  wh_lsu_ssp #(
      .CFG(CFG)
  ) u_ssp (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_entry  (alloc_i.entry),
      .kill_valid   (kill_valid),
      .sq_killed    (sq_killed),
      .flush        (flush),
      .store_set_en (csr_status_i.mwhctl.store_set_en),
      .st_addr_valid(st_addr_written),
      .st_addr_idx  (sq_upd.idx),
      .pred_wr      (pred_wr),
      .pred_lq_idx  (pred_lq_idx),
      .pred_valid   (pred_valid),
      .pred_sq_idx  (pred_sq_idx),
      .train_valid  (train_valid),
      .train_ld_idx (train_ld_idx),
      .train_st_idx (train_st_idx),
      .hold         (stset_hold),
      .hold_count   (stset_hold_count)
  );

  // Store-set holds and store address writes to the scheduler (slots from W on unused)
  always_comb begin : p_stset_wakeup
    wakeup_o.stset_hold = '0;
    for (int unsigned k = 0; k < W; k++) begin
      wakeup_o.stset_hold[k] = stset_hold[k];
    end
    wakeup_o.st_addr.valid = st_addr_written;
    wakeup_o.st_addr.sq_idx = sq_idx_t'(sq_upd.idx);
  end

  // The record of an ordering violation comes in the cycle after a store's WB, when the WB
  // stage sends no load completion
  always_comb begin : p_comp_load
    complete_o.load = ov_complete.valid ? ov_complete : comp_load_wb;
  end

  // ---------------------------------------------------------------------------
  // Head engine
  // ---------------------------------------------------------------------------
  wh_lsu_head u_head (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .flush_kind    (flush_i.kind),
      .head_valid    (commit_i.head_valid),
      .head_idx      (commit_i.head[ROB_IDX_BITS-1:0]),
      .lq_io_wait    (lq_head_io_wait),
      .lq_rob_idx    (lq_head_rob_idx),
      .lq_trigger    (lq_trigger),
      .sq_io_store   (sq_commit_io_store),
      .sq_rob_idx    (sq_commit_rob_idx),
      .sq_trigger    (sq_trigger),
      .can_capture   (hw_can_capture),
      .capture       (capture),
      .wb_head_nocap (head_nocap),
      .older_drained (older_drained),
      .sq_wdata      (sq_commit_data),
      .sq_drained    (hw_head_drained),
      .sq_drained_idx(hw_head_drained_idx),
      .req_valid     (dcache_head_o.req_valid),
      .req_ready     (dcache_head_o.req_ready),
      .req_op        (dcache_head_o.req_op),
      .req_size      (dcache_head_o.req_size),
      .req_paddr     (dcache_head_o.req_paddr),
      .req_wdata     (dcache_head_o.req_wdata),
      .req_io        (dcache_head_o.req_io),
      .resp_valid    (dcache_head_o.resp_valid),
      .resp_rdata    (dcache_head_o.resp_rdata),
      .resp_err      (dcache_head_o.resp_err),
      .evict_valid   (dcache_head_o.evict_valid),
      .evict_line    (dcache_head_o.evict_line),
      .wb_req        (hw_req),
      .wb_grant      (hw_grant),
      .wb_done       (hw_done),
      .wb_data       (hw_data),
      .wb_pdst       (hw_pdst),
      .wb_fp         (hw_fp),
      .wb_rob_idx    (hw_rob_idx),
      .wb_is_io      (hw_is_io),
      .wb_lq_idx     (hw_lq_idx),
      .complete      (comp_head_direct)
  );

  // The two lsu_head sources never complete in the same cycle (one head access at a time)
  always_comb begin : p_comp_head
    complete_o.lsu_head = comp_head_direct.valid ? comp_head_direct : comp_head_wb;
    if (flush) begin
      complete_o.lsu_head.valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Published counts, sq_empty, performance events
  // ---------------------------------------------------------------------------
  assign alloc_i.lq_tail       = lq_tail;
  assign alloc_i.sq_tail       = sq_tail.idx;
  assign alloc_i.lq_free_count = lq_free;
  assign alloc_i.sq_free_count = sq_free;
  assign commit_i.sq_empty     = sq_empty;

  // perf_store_forward is a register of wh_lsu_wb (one cycle after the forwarding load)
  always_comb begin : p_perf
    perf_o.lsu                 = '0;
    perf_o.lsu.store_forward   = perf_store_forward;
    // Loads held by the predictor: holds sent to the scheduler, and loads that issued before
    // their hold arrived and wait in the LQ (TR stage)
    perf_o.lsu.load_wait_store = stset_hold_count + 3'(perf_load_wait_store);
    perf_o.lsu.order_violation = ov_complete.valid;
    perf_o.lsu.io_access       = dcache_head_o.req_valid && dcache_head_o.req_ready &&
        dcache_head_o.req_io;
  end

endmodule
