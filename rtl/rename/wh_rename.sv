// wh_rename: register rename, macro-op formation and dispatch (RN1, RN2, DS).
//
// Function: renames decode_width instructions a cycle, integer registers onto
//   CFG.phys_regs and FP registers onto CFG.fp_phys_regs physical registers (per class a
//   map table, a committed map and a circular free list; one branch checkpoint per branch,
//   holding both maps, restored in one cycle on a kill), checks every MOP pointer against
//   the decoded instructions and converts the dependences of the integer and FP pairs it
//   forms to the MOP tag, and dispatches ROB, IQ (a pair is one entry; a pair across two
//   groups through the pending bit), LQ and SQ entries, binding each IQ entry to its port.
//   The three stages move as one pipeline with bubbles removed.
// Latency: a group taken from decode in cycle c is written into the ROB, IQ, LQ and SQ
//   in c+2 without a stall; a kill or flush in cycle r is repaired for a group taken in r+1.
// Handshakes: decode_i.ready is a register (the input skid buffer is empty): a group
//   accepted while RN1 cannot take it waits in the skid buffer, which RN1 takes first;
//   a group is dispatched whole when every published free count covers it (rename
//   chapter, "Dispatch").
module wh_rename #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Decoded groups (ID -> RN1)
  wh_decode_if.rename decode_i,
  // Dispatch (DS)
  wh_rob_alloc_if.dispatch rob_o,
  wh_iq_alloc_if.dispatch iq_o,
  wh_lsq_alloc_if.dispatch lsq_o,
  // FTQ PC reads for the store-set predictor's PC bits of the LSQ allocation (RN2)
  wh_ftq_read_if.reader ftq_o,
  // Branch resolution and kill, flush at commit, retirement
  wh_branch_if.sink branch_i,
  wh_flush_if.sink flush_i,
  wh_commit_if.sink commit_i,
  // Grouping enable (mwhctl)
  wh_csr_status_if.sink csr_status_i,
  // Performance events
  wh_perf_if.rename_src perf_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned NP = CFG.phys_regs;
  localparam int unsigned NPF = CFG.fp_phys_regs;
  localparam int unsigned NC = CFG.br_checkpoints;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_rename: unsupported configuration record");
  end
  if (W > MAX_W) begin : g_check_w
    $fatal(1, "wh_rename: decode_width above 4 is not supported");
  end
  if (CFG.iq_entries < 2 * W || CFG.lq_entries < 2 * W || CFG.sq_entries < 2 * W) begin
    : g_check_queues
    $fatal(1, "wh_rename: IQ, LQ and SQ must hold two groups (pending-pair rule)");
  end
  if (CFG.br_checkpoints < W) begin : g_check_ckpt
    $fatal(1, "wh_rename: a group of decode_width branches needs that many checkpoints");
  end

  // ---------------------------------------------------------------------------
  // Recovery and resolution
  // ---------------------------------------------------------------------------
  logic kill;
  logic flush;
  logic clear;
  br_tag_t kill_tag;
  br_mask_t cleared;

  assign kill = branch_i.kill.valid;
  assign kill_tag = branch_i.kill.br_tag;
  assign flush = flush_i.valid;
  assign clear = kill || flush;

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------
  logic take;
  logic rn2_adv;
  logic rn2_ok;
  logic rn2_free;
  logic ds_go;
  logic pend_confirm;
  logic release_pend;
  logic cand_claimed;
  pcls_e cand_tail_cls;
  logic fl_ok;
  logic ffl_ok;
  logic ck_ok;

  logic rn2_valid;
  logic [W-1:0] rn2_slot_valid;
  rn2_slot_t [W-1:0] rn2_slot;
  grp_cnt_t rn2_cnt;
  logic rn2_ptail_valid;

  logic ds_valid;

  localparam int unsigned FL_PTR_BITS = $clog2(1 << $clog2(NP - 32)) + 1;
  localparam int unsigned FFL_PTR_BITS = $clog2(1 << $clog2(NPF - 32)) + 1;
  logic [FL_PTR_BITS-1:0] fl_count;
  logic [FFL_PTR_BITS-1:0] fp_fl_count;

  assign fl_ok = (fl_count >= FL_PTR_BITS'(rn2_cnt.n_alloc));
  assign ffl_ok = (fp_fl_count >= FFL_PTR_BITS'(rn2_cnt.n_falloc));
  assign rn2_ok = fl_ok && ffl_ok && ck_ok;
  assign rn2_adv = rn2_valid && rn2_ok && (!ds_valid || ds_go) && !clear;
  assign rn2_free = !rn2_valid || rn2_adv;

  // ---------------------------------------------------------------------------
  // Input skid buffer: decode's ready is the registered "buffer empty", so that the
  // published free counts of the ROB, IQ, LQ and SQ reach only rename's registers in the
  // cycle (no path through rename into decode). A group that decode hands over in a cycle
  // in which RN1 cannot take it is held here and taken by RN1 before decode's next group;
  // RN1 therefore takes a group in every cycle in which it can, as without the buffer.
  // The buffer is dropped on a kill or flush, like decode's own content.
  // ---------------------------------------------------------------------------
  logic skid_valid_q;
  logic [W-1:0] skid_slot_valid_q;
  dec_uop_t [W-1:0] skid_uop_q;
  logic [W-1:0] in_valid;
  dec_uop_t [W-1:0] in_uop;
  logic skid_load;

  assign decode_i.ready = !skid_valid_q;
  assign in_valid = skid_valid_q ? skid_slot_valid_q : decode_i.valid;
  assign in_uop = skid_valid_q ? skid_uop_q : decode_i.uop;
  assign take = in_valid[0] && rn2_free && !clear;
  assign skid_load = !skid_valid_q && decode_i.valid[0] && !take && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (clear || take) begin
      skid_valid_q <= 1'b0;
    end else if (skid_load) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_slot_valid_q <= decode_i.valid;
      skid_uop_q <= decode_i.uop;
    end
  end

  // ---------------------------------------------------------------------------
  // RN1 and the RN2 registers
  // ---------------------------------------------------------------------------
  preg_t [31:1] map;
  preg_t [31:0] fmap;

  wh_rename_rn1 #(
      .W(W)
  ) u_rn1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .dec_valid     (in_valid),
      .dec_uop       (in_uop),
      .group_en      (csr_status_i.mwhctl.mop_group_en),
      .map           (map),
      .fmap          (fmap),
      .take          (take),
      .rn2_adv       (rn2_adv),
      .clear         (clear),
      .release_pend  (release_pend),
      .cand_claimed  (cand_claimed),
      .cand_tail_cls (cand_tail_cls),
      .rn2_valid     (rn2_valid),
      .rn2_slot_valid(rn2_slot_valid),
      .rn2_slot      (rn2_slot),
      .rn2_cnt       (rn2_cnt),
      .rn2_ptail_valid(rn2_ptail_valid)
  );

  // ---------------------------------------------------------------------------
  // RN2, the DS registers and the rename state
  // ---------------------------------------------------------------------------
  preg_t [W-1:0] fl_preg;
  preg_t [W-1:0] ffl_preg;
  br_mask_t ckpt_busy;
  logic [BR_TAG_BITS-1:0] ckpt_idx[W];
  preg_t [2*W-1:0] pt_rd_preg;
  logic [2*W-1:0] pt_rd_written;
  preg_t [2*W-1:0] pt_rd_wake;
  preg_t [3*W-1:0] fpt_rd_preg;
  logic [3*W-1:0] fpt_rd_written;
  preg_t [3*W-1:0] fpt_rd_wake;
  logic [W-1:0] wr_valid;
  logic [W-1:0] wr_fp;
  areg_t [W-1:0] wr_rd;
  preg_t [W-1:0] wr_preg;
  preg_t [W-1:0] wr_wake;
  cnt_t [W-1:0] alloc_upto;
  cnt_t [W-1:0] falloc_upto;
  logic [NC-1:0] ck_we;
  slot_t [NC-1:0] ck_slot;
  br_mask_t [NC-1:0] ck_mask;
  cnt_t ptr_rejected;

  ds_cnt_t ds_cnt;
  ds_cnt_t rn2_ds_cnt;
  logic [W-1:0] ds_rob_v;
  rob_entry_t [W-1:0] ds_rob;
  logic [W-1:0] ds_iq_v;
  iq_entry_t [W-1:0] ds_iq;
  pcls_e [W-1:0] ds_iq_cls;
  logic [W-1:0] ds_lsq_v;
  lsq_alloc_t [W-1:0] ds_lsq;
  logic ds_pend;
  slot_t ds_pend_iq;
  slot_t ds_pend_rob;
  logic ds_forced;
  iq_tail_t ds_ptail;
  cnt_t ds_n_pairs;
  cnt_t ds_n_fp_pairs;

  wh_rename_rn2 #(
      .CFG(CFG)
  ) u_rn2 (
      .clk           (clk),
      .rst_n         (rst_n),
      .rn2_slot_valid (rn2_slot_valid),
      .rn2_slot       (rn2_slot),
      .rn2_cnt        (rn2_ds_cnt),
      .rn2_ptail_valid(rn2_ptail_valid),
      .rn2_adv        (rn2_adv),
      .clear          (clear),
      .ds_go         (ds_go),
      .cand_claimed  (cand_claimed),
      .cand_tail_cls (cand_tail_cls),
      .pend_confirm  (pend_confirm),
      .fl_preg       (fl_preg),
      .ffl_preg      (ffl_preg),
      .ckpt_busy     (ckpt_busy),
      .ckpt_idx      (ckpt_idx),
      .cleared       (cleared),
      .pt_rd_preg    (pt_rd_preg),
      .pt_rd_written (pt_rd_written),
      .pt_rd_wake    (pt_rd_wake),
      .fpt_rd_preg   (fpt_rd_preg),
      .fpt_rd_written(fpt_rd_written),
      .fpt_rd_wake   (fpt_rd_wake),
      .ftq_rd_idx    (ftq_o.rd_idx),
      .ftq_rd_block_pc(ftq_o.rd_block_pc),
      .rob_tail      (rob_o.tail),
      .lq_tail       (lsq_o.lq_tail),
      .sq_tail       (lsq_o.sq_tail),
      .wr_valid      (wr_valid),
      .wr_fp         (wr_fp),
      .wr_rd         (wr_rd),
      .wr_preg       (wr_preg),
      .wr_wake       (wr_wake),
      .alloc_upto    (alloc_upto),
      .falloc_upto   (falloc_upto),
      .ck_we         (ck_we),
      .ck_slot       (ck_slot),
      .ck_mask       (ck_mask),
      .ptr_rejected  (ptr_rejected),
      .ds_valid      (ds_valid),
      .ds_cnt        (ds_cnt),
      .ds_rob_v      (ds_rob_v),
      .ds_rob        (ds_rob),
      .ds_iq_v       (ds_iq_v),
      .ds_iq         (ds_iq),
      .ds_iq_cls     (ds_iq_cls),
      .ds_lsq_v      (ds_lsq_v),
      .ds_lsq        (ds_lsq),
      .ds_pend       (ds_pend),
      .ds_pend_iq    (ds_pend_iq),
      .ds_pend_rob   (ds_pend_rob),
      .ds_forced     (ds_forced),
      .ds_ptail      (ds_ptail),
      .ds_n_pairs    (ds_n_pairs),
      .ds_n_fp_pairs (ds_n_fp_pairs)
  );

  assign rn2_ds_cnt = '{
          n_rob: rn2_cnt.n_rob,
          n_iq: rn2_cnt.n_iq,
          n_lq: rn2_cnt.n_lq,
          n_sq: rn2_cnt.n_sq
      };

  // Writes and retirements split by register class
  logic [W-1:0] wr_int;
  logic [W-1:0] wr_flt;
  logic [W-1:0] wr_en_int;
  logic [W-1:0] wr_en_flt;
  commit_slot_t [W-1:0] commit_int;
  commit_slot_t [W-1:0] commit_flt;

  always_comb begin : p_class_split
    for (int unsigned i = 0; i < W; i++) begin
      wr_int[i] = wr_valid[i] && !wr_fp[i];
      wr_flt[i] = wr_valid[i] && wr_fp[i];
      commit_int[i] = commit_i.slot[i];
      commit_int[i].rd_valid = commit_i.slot[i].rd_valid && !commit_i.slot[i].rd_fp;
      commit_flt[i] = commit_i.slot[i];
      commit_flt[i].rd_valid = commit_i.slot[i].rd_valid && commit_i.slot[i].rd_fp;
    end
    wr_en_int = rn2_adv ? wr_int : '0;
    wr_en_flt = rn2_adv ? wr_flt : '0;
  end

  wh_rename_map #(
      .W    (W),
      .NC   (NC),
      .CW   (W),
      .FIRST(1)
  ) u_map (
      .clk     (clk),
      .rst_n   (rst_n),
      .map     (map),
      .wr_en   (rn2_adv),
      .wr_valid(wr_int),
      .wr_rd   (wr_rd),
      .wr_preg (wr_preg),
      .ck_we   (ck_we),
      .ck_slot (ck_slot),
      .kill    (kill),
      .kill_tag(kill_tag),
      .flush   (flush),
      .commit  (commit_int)
  );

  wh_rename_map #(
      .W    (W),
      .NC   (NC),
      .CW   (W),
      .FIRST(0)
  ) u_fmap (
      .clk     (clk),
      .rst_n   (rst_n),
      .map     (fmap),
      .wr_en   (rn2_adv),
      .wr_valid(wr_flt),
      .wr_rd   (wr_rd),
      .wr_preg (wr_preg),
      .ck_we   (ck_we),
      .ck_slot (ck_slot),
      .kill    (kill),
      .kill_tag(kill_tag),
      .flush   (flush),
      .commit  (commit_flt)
  );

  wh_rename_freelist #(
      .NP(NP),
      .W (W),
      .NC(NC),
      .CW(W)
  ) u_freelist (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_preg   (fl_preg),
      .count     (fl_count),
      .alloc_en  (rn2_adv),
      .alloc_n   (rn2_cnt.n_alloc),
      .ck_we     (ck_we),
      .ck_slot   (ck_slot),
      .alloc_upto(alloc_upto),
      .kill      (kill),
      .kill_tag  (kill_tag),
      .flush     (flush),
      .commit    (commit_int)
  );

  wh_rename_freelist #(
      .NP(NPF),
      .W (W),
      .NC(NC),
      .CW(W)
  ) u_ffreelist (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_preg   (ffl_preg),
      .count     (fp_fl_count),
      .alloc_en  (rn2_adv),
      .alloc_n   (rn2_cnt.n_falloc),
      .ck_we     (ck_we),
      .ck_slot   (ck_slot),
      .alloc_upto(falloc_upto),
      .kill      (kill),
      .kill_tag  (kill_tag),
      .flush     (flush),
      .commit    (commit_flt)
  );

  wh_rename_ckpt #(
      .NC(NC),
      .W (W)
  ) u_ckpt (
      .clk     (clk),
      .rst_n   (rst_n),
      .busy    (ckpt_busy),
      .free_idx(ckpt_idx),
      .need    (rn2_cnt.n_br),
      .ok      (ck_ok),
      .alloc_en(rn2_adv),
      .ck_we   (ck_we),
      .ck_mask (ck_mask),
      .resolve (branch_i.resolve),
      .kill    (kill),
      .kill_tag(kill_tag),
      .flush   (flush),
      .cleared (cleared)
  );

  wh_rename_ptab #(
      .NP (NP),
      .W  (W),
      .NRD(2 * W),
      .CW (W)
  ) u_ptab (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_preg   (pt_rd_preg),
      .rd_written(pt_rd_written),
      .rd_wake   (pt_rd_wake),
      .wr_valid  (wr_en_int),
      .wr_preg   (wr_preg),
      .wr_wake   (wr_wake),
      .commit    (commit_int)
  );

  wh_rename_ptab #(
      .NP (NPF),
      .W  (W),
      .NRD(3 * W),
      .CW (W)
  ) u_fptab (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_preg   (fpt_rd_preg),
      .rd_written(fpt_rd_written),
      .rd_wake   (fpt_rd_wake),
      .wr_valid  (wr_en_flt),
      .wr_preg   (wr_preg),
      .wr_wake   (wr_wake),
      .commit    (commit_flt)
  );

  // ---------------------------------------------------------------------------
  // DS
  // ---------------------------------------------------------------------------
  wh_rename_ds #(
      .W(W)
  ) u_ds (
      .clk               (clk),
      .rst_n             (rst_n),
      .ds_valid          (ds_valid),
      .ds_cnt            (ds_cnt),
      .ds_rob_v          (ds_rob_v),
      .ds_rob            (ds_rob),
      .ds_iq_v           (ds_iq_v),
      .ds_iq             (ds_iq),
      .ds_iq_cls         (ds_iq_cls),
      .ds_lsq_v          (ds_lsq_v),
      .ds_lsq            (ds_lsq),
      .ds_pend           (ds_pend),
      .ds_pend_iq        (ds_pend_iq),
      .ds_pend_rob       (ds_pend_rob),
      .ds_forced         (ds_forced),
      .ds_ptail          (ds_ptail),
      .ds_n_pairs        (ds_n_pairs),
      .ds_n_fp_pairs     (ds_n_fp_pairs),
      .rn2_valid         (rn2_valid),
      .rn2_ok            (rn2_ok),
      .rn2_cnt           (rn2_ds_cnt),
      .rob_free          (rob_o.free_count),
      .iq_free           (iq_o.free_count),
      .lq_free           (lsq_o.lq_free_count),
      .sq_free           (lsq_o.sq_free_count),
      .kill              (kill),
      .flush             (flush),
      .cleared           (cleared),
      .go                (ds_go),
      .pend_confirm      (pend_confirm),
      .release_pend      (release_pend),
      .rob_valid         (rob_o.valid),
      .rob_entry         (rob_o.entry),
      .iq_valid          (iq_o.valid),
      .iq_entry          (iq_o.entry),
      .iq_pend_tail_valid(iq_o.pend_tail_valid),
      .iq_pend_tail      (iq_o.pend_tail),
      .iq_pend_release   (iq_o.pend_release),
      .lsq_valid         (lsq_o.valid),
      .lsq_entry         (lsq_o.entry),
      .rn2_ptr_rejected  (ptr_rejected),
      .stall_preg        (rn2_valid && !fl_ok),
      .stall_fp_preg     (rn2_valid && !ffl_ok),
      .stall_ckpt        (rn2_valid && !ck_ok),
      .perf              (perf_o.rename)
  );

endmodule
