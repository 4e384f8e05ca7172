// wh_frontend: front end of the wh_core: branch prediction, fetch target queue, fetch,
// alignment and instruction buffer.
//
// Function: the BPU (wh_bpu) predicts one 16-byte fetch block a cycle into the FTQ
//   (wh_ftq); the fetch stages (wh_fetch) request each block from the L1 I-cache and the
//   MOP pointer table; the aligner (wh_aligner) cuts blocks into instructions, checks the
//   prediction and writes the instruction buffer (wh_ibuf), which feeds decode. The FTQ
//   serves the pc read ports of execute, commit and decode, trains the BPU from branch
//   resolution and restarts prediction and fetch on a kill, a flush or an IF2 fix.
// Latency: BP0, BP1 (FTQ write, IF0 bypass), IF1, IF2, then decode: a redirect seen in
//   cycle t gives the first instruction to decode in t+4 on an I-cache hit.
// Handshakes: see the interfaces; a kill (wh_branch_if) or a flush (wh_flush_if) restarts
//   the front end in the cycle it arrives; fence.i also waits for icache_inval_done.
module wh_frontend #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic                clk,
  input logic                rst_n,
  // Reset pc (static while out of reset)
  input wh_core_pkg::vaddr_t boot_addr,
  // L1 instruction cache and MOP pointer table
  wh_icache_if.fetch         icache_o,
  wh_mpt_if.frontend         mpt_o,
  // Instructions to decode
  wh_fetch_if.frontend       fetch_o,
  // PC read ports: execute (N = 3), commit (N = decode width), decode (N = 1)
  wh_ftq_read_if.ftq         ftq_exe_rd,
  wh_ftq_read_if.ftq         ftq_cm_rd,
  wh_ftq_read_if.ftq         ftq_dec_rd,
  // Branch resolution and kill
  wh_branch_if.sink          branch_i,
  // Flush from commit, fence.i
  wh_flush_if.sink           flush_i,
  // FTQ release from commit
  wh_commit_if.sink          commit_i,
  // mwhctl
  wh_csr_status_if.sink      csr_i,
  // Performance events
  wh_perf_if.frontend_src    perf_o
);

  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  localparam int unsigned IDX_BITS = $clog2(CFG.ftq_entries);
  localparam int unsigned PTR_BITS = IDX_BITS + 1;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_frontend: configuration record fails cfg_check");
  end

  br_resolve_t resolve[2];
  logic ftq_wr_valid;
  ftq_block_t ftq_wr_block;
  logic ftq_space;
  bp_redirect_t bp_redirect;
  fetch_redirect_t fetch_redirect;
  logic [PTR_BITS-1:0] redirect_ptr;
  logic btb_inv_valid;
  logic [$clog2(CFG.btb_entries / CFG.btb_ways)-1:0] btb_inv_set;
  logic [((CFG.btb_ways > 1) ? $clog2(CFG.btb_ways) : 1)-1:0] btb_inv_way;
  logic [PTR_BITS-1:0] ftq_tail;
  ftq_idx_t ftq_head_idx;
  logic [PTR_BITS-1:0] fetch_ptr;
  vaddr_t fetch_pc;
  ftq_pred_t fetch_pred;
  ftq_idx_t train_idx[2];
  vaddr_t train_pc[2];
  ftq_pred_t train_pred[2];
  logic fbq_valid;
  fbq_item_t fbq_item;
  logic fbq_ready;
  logic fix_now;
  logic fix_valid;
  ftq_idx_t fix_idx;
  logic [4:0] ibuf_free;
  logic [3:0] ibuf_wr_count;
  fetch_slot_t ibuf_wr_slot[FETCH_PARCELS];
  logic perf_btb_miss_taken;

  assign resolve[0] = branch_i.resolve[0];
  assign resolve[1] = branch_i.resolve[1];

  // ---------------------------------------------------------------------------
  // Fetch target queue
  // ---------------------------------------------------------------------------
  wh_ftq #(
      .CFG(CFG)
  ) u_ftq (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid_i      (ftq_wr_valid),
      .wr_block_i      (ftq_wr_block),
      .space_o         (ftq_space),
      .flush_valid_i   (flush_i.valid),
      .flush_pc_i      (flush_i.pc),
      .flush_fence_i_i (flush_i.fence_i),
      .kill_valid_i    (branch_i.kill.valid),
      .kill_resolve_i  (branch_i.kill_resolve),
      .fix_valid_i     (fix_valid),
      .fix_idx_i       (fix_idx),
      .release_valid_i (commit_i.ftq_release),
      .release_idx_i   (commit_i.ftq_release_idx),
      .bp_redirect_o   (bp_redirect),
      .fetch_redirect_o(fetch_redirect),
      .redirect_ptr_o  (redirect_ptr),
      .btb_inv_valid_o (btb_inv_valid),
      .btb_inv_set_o   (btb_inv_set),
      .btb_inv_way_o   (btb_inv_way),
      .tail_ptr_o      (ftq_tail),
      .head_idx_o      (ftq_head_idx),
      .fetch_ptr_i     (fetch_ptr),
      .fetch_pc_o      (fetch_pc),
      .fetch_pred_o    (fetch_pred),
      .train_idx_i     (train_idx),
      .train_pc_o      (train_pc),
      .train_pred_o    (train_pred),
      .exe_rd          (ftq_exe_rd),
      .cm_rd           (ftq_cm_rd),
      .dec_rd          (ftq_dec_rd)
  );

  // ---------------------------------------------------------------------------
  // Branch prediction
  // ---------------------------------------------------------------------------
  wh_bpu #(
      .CFG(CFG)
  ) u_bpu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .boot_addr            (boot_addr),
      .pred_en_i            (csr_i.mwhctl.branch_pred_en),
      .redirect_i           (bp_redirect),
      .ftq_space_i          (ftq_space),
      .ftq_wr_valid_o       (ftq_wr_valid),
      .ftq_wr_block_o       (ftq_wr_block),
      .resolve_i            (resolve),
      .kill_valid_i         (branch_i.kill.valid),
      .kill_resolve_i       (branch_i.kill_resolve),
      .ftq_head_idx_i       (ftq_head_idx),
      .train_rd_idx_o       (train_idx),
      .train_rd_pc_i        (train_pc),
      .train_rd_pred_i      (train_pred),
      .btb_inv_valid_i      (btb_inv_valid),
      .btb_inv_set_i        (btb_inv_set),
      .btb_inv_way_i        (btb_inv_way),
      .perf_btb_miss_taken_o(perf_btb_miss_taken)
  );

  // ---------------------------------------------------------------------------
  // Fetch (IF0, IF1), alignment (IF2), instruction buffer
  // ---------------------------------------------------------------------------
  wh_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .icache_o      (icache_o),
      .mpt_o         (mpt_o),
      .ftq_tail_i    (ftq_tail),
      .ftq_wr_valid_i(ftq_wr_valid),
      .ftq_wr_block_i(ftq_wr_block),
      .fetch_ptr_o   (fetch_ptr),
      .fetch_pc_i    (fetch_pc),
      .fetch_pred_i  (fetch_pred),
      .redirect_i      (fetch_redirect.valid),
      .redirect_fence_i(fetch_redirect.fence_i),
      .redirect_ptr_i(redirect_ptr),
      .inval_done_i  (flush_i.icache_inval_done),
      .fbq_valid_o   (fbq_valid),
      .fbq_item_o    (fbq_item),
      .fbq_ready_i   (fbq_ready),
      .fbq_flush_i   (fix_now)
  );

  wh_aligner u_aligner (
      .clk         (clk),
      .rst_n       (rst_n),
      .item_valid_i(fbq_valid),
      .item_i      (fbq_item),
      .item_ready_o(fbq_ready),
      .redirect_i      (fetch_redirect.valid),
      .redirect_clear_i(fetch_redirect.clear_all),
      .ibuf_free_i (ibuf_free),
      .wr_count_o  (ibuf_wr_count),
      .wr_slot_o   (ibuf_wr_slot),
      .fix_now_o   (fix_now),
      .fix_valid_o (fix_valid),
      .fix_idx_o   (fix_idx)
  );

  wh_ibuf #(
      .ENTRIES(CFG.ibuf_entries),
      .WIDTH  (CFG.decode_width)
  ) u_ibuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush_i   (fetch_redirect.valid && fetch_redirect.clear_all),
      .wr_count_i(ibuf_wr_count),
      .wr_slot_i (ibuf_wr_slot),
      .free_o    (ibuf_free),
      .fetch_o   (fetch_o)
  );

  // ---------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------
  assign perf_o.frontend.fetch_bubble = !(fetch_o.valid[0] && fetch_o.ready);
  assign perf_o.frontend.icache_miss = icache_o.perf_miss;
  assign perf_o.frontend.icache_prefetch = icache_o.perf_prefetch;
  assign perf_o.frontend.btb_miss_taken = perf_btb_miss_taken;
  // The aligner delivers a block as fall-through and redirects fetch from IF2
  assign perf_o.frontend.if2_redirect = fix_now;

endmodule
