// wh_rename_rn2: RN2 of the rename pipeline, the DS registers and the last-group registers.
//
// Function: allocates the group's physical registers (integer or FP free list at the
//   head, by the class of rd) and checkpoints (lowest free), resolves every source to its
//   physical register, wake tag and ready bit (wh_rename_src), gives the ROB, LQ
//   and SQ indices, and builds the ROB entries, the compacted IQ entries (a pair is one;
//   a confirmed pending tail goes to the pending completion record instead) and the
//   compacted LSQ entries, with the PC bits of each load and store that the store-set
//   predictor hashes (read from the FTQ with the slot's FTQ index). Drives the map,
//   wake-tag, checkpoint and free-list writes when the group leaves RN2. DS registers hold
//   the group until it is written.
// Latency: a group leaving RN2 in cycle c is in the DS registers in c+1.
// Handshakes: leave = rn2_adv (stage control); the DS registers are emptied by a kill or
//   flush or when the DS group is written without a new one.
module wh_rename_rn2 #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned W = CFG.decode_width,
  localparam int unsigned NC = CFG.br_checkpoints
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // RN2 registers
  input logic [W-1:0] rn2_slot_valid,
  input wh_rename_pkg::rn2_slot_t [W-1:0] rn2_slot,
  input wh_rename_pkg::ds_cnt_t rn2_cnt,
  input logic rn2_ptail_valid,
  // Stage control
  input logic rn2_adv,
  input logic clear,
  input logic ds_go,
  input logic cand_claimed,
  input wh_rename_pkg::pcls_e cand_tail_cls,
  input logic pend_confirm,
  // Free lists (integer, FP), checkpoints, physical register tables (integer, FP)
  input wh_core_pkg::preg_t [W-1:0] fl_preg,
  input wh_core_pkg::preg_t [W-1:0] ffl_preg,
  input wh_core_pkg::br_mask_t ckpt_busy,
  input logic [wh_core_pkg::BR_TAG_BITS-1:0] ckpt_idx[W],
  input wh_core_pkg::br_mask_t cleared,
  output wh_core_pkg::preg_t [2*W-1:0] pt_rd_preg,
  input logic [2*W-1:0] pt_rd_written,
  input wh_core_pkg::preg_t [2*W-1:0] pt_rd_wake,
  output wh_core_pkg::preg_t [3*W-1:0] fpt_rd_preg,
  input logic [3*W-1:0] fpt_rd_written,
  input wh_core_pkg::preg_t [3*W-1:0] fpt_rd_wake,
  // FTQ PC reads, one per slot (block start address of the slot's FTQ entry)
  output wh_core_pkg::ftq_idx_t [W-1:0] ftq_rd_idx,
  input wh_core_pkg::vaddr_t [W-1:0] ftq_rd_block_pc,
  // Published tails
  input wh_core_pkg::rob_ptr_t rob_tail,
  input wh_core_pkg::lq_idx_t lq_tail,
  input wh_core_pkg::sq_idx_t sq_tail,
  // Writes when the group leaves RN2 (wr_fp: the slot's destination is an FP register)
  output logic [W-1:0] wr_valid,
  output logic [W-1:0] wr_fp,
  output wh_isa_pkg::areg_t [W-1:0] wr_rd,
  output wh_core_pkg::preg_t [W-1:0] wr_preg,
  output wh_core_pkg::preg_t [W-1:0] wr_wake,
  output wh_rename_pkg::cnt_t [W-1:0] alloc_upto,
  output wh_rename_pkg::cnt_t [W-1:0] falloc_upto,
  output logic [NC-1:0] ck_we,
  output wh_rename_pkg::slot_t [NC-1:0] ck_slot,
  output wh_core_pkg::br_mask_t [NC-1:0] ck_mask,
  output wh_rename_pkg::cnt_t ptr_rejected,
  // DS registers
  output logic ds_valid,
  output wh_rename_pkg::ds_cnt_t ds_cnt,
  output logic [W-1:0] ds_rob_v,
  output wh_core_pkg::rob_entry_t [W-1:0] ds_rob,
  output logic [W-1:0] ds_iq_v,
  output wh_core_pkg::iq_entry_t [W-1:0] ds_iq,
  output wh_rename_pkg::pcls_e [W-1:0] ds_iq_cls,
  output logic [W-1:0] ds_lsq_v,
  output wh_core_pkg::lsq_alloc_t [W-1:0] ds_lsq,
  output logic ds_pend,
  output wh_rename_pkg::slot_t ds_pend_iq,
  output wh_rename_pkg::slot_t ds_pend_rob,
  output logic ds_forced,
  output wh_core_pkg::iq_tail_t ds_ptail,
  output wh_rename_pkg::cnt_t ds_n_pairs,
  output wh_rename_pkg::cnt_t ds_n_fp_pairs
);

  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (W < 1 || W > MAX_W) begin : g_check_w
    $fatal(1, "wh_rename_rn2: decode_width must be between 1 and 4");
  end

  localparam int unsigned ROB_N = CFG.rob_entries;
  localparam int unsigned LQ_N = CFG.lq_entries;
  localparam int unsigned SQ_N = CFG.sq_entries;

  // ---------------------------------------------------------------------------
  // Index arithmetic (the increments are below the queue sizes: one wrap at most)
  // ---------------------------------------------------------------------------
  function automatic rob_ptr_t rob_add(rob_ptr_t p, logic [3:0] k);
    logic [ROB_IDX_BITS:0] s;
    rob_ptr_t r;
    s = {1'b0, p[ROB_IDX_BITS-1:0]} + (ROB_IDX_BITS + 1)'(k);
    r = p;
    if (s >= (ROB_IDX_BITS + 1)'(ROB_N)) begin
      r[ROB_IDX_BITS-1:0] = ROB_IDX_BITS'(s - (ROB_IDX_BITS + 1)'(ROB_N));
      r[ROB_IDX_BITS] = ~p[ROB_IDX_BITS];
    end else begin
      r[ROB_IDX_BITS-1:0] = s[ROB_IDX_BITS-1:0];
    end
    return r;
  endfunction

  function automatic lq_idx_t lq_add(lq_idx_t p, logic [3:0] k);
    logic [LQ_IDX_BITS:0] s;
    s = {1'b0, p} + (LQ_IDX_BITS + 1)'(k);
    if (s >= (LQ_IDX_BITS + 1)'(LQ_N)) s = s - (LQ_IDX_BITS + 1)'(LQ_N);
    return s[LQ_IDX_BITS-1:0];
  endfunction

  function automatic sq_idx_t sq_add(sq_idx_t p, logic [3:0] k);
    logic [SQ_IDX_BITS:0] s;
    s = {1'b0, p} + (SQ_IDX_BITS + 1)'(k);
    if (s >= (SQ_IDX_BITS + 1)'(SQ_N)) s = s - (SQ_IDX_BITS + 1)'(SQ_N);
    return s[SQ_IDX_BITS-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Allocation, masks, indices
  // ---------------------------------------------------------------------------
  preg_t [W-1:0] new_preg;
  br_tag_t [W-1:0] br_tag;
  br_mask_t [W-1:0] br_mask;
  rob_ptr_t [W-1:0] rob_ptr;
  lq_idx_t [W-1:0] lq_idx;
  sq_idx_t [W-1:0] sq_idx;
  logic conv;
  logic cand_kept;

  assign conv = rn2_ptail_valid && pend_confirm;

  always_comb begin : p_alloc
    br_mask_t grp_bits;
    rob_ptr_t rob_base;
    lq_idx_t lq_base;
    sq_idx_t sq_base;
    rob_base = rob_add(rob_tail, ds_valid ? 4'(ds_cnt.n_rob) : 4'd0);
    lq_base = lq_add(lq_tail, ds_valid ? 4'(ds_cnt.n_lq) : 4'd0);
    sq_base = sq_add(sq_tail, ds_valid ? 4'(ds_cnt.n_sq) : 4'd0);
    grp_bits = '0;
    for (int unsigned i = 0; i < W; i++) begin
      new_preg[i] = '0;
      for (int unsigned k = 0; k < W; k++) begin
        if (rn2_slot[i].alloc && (rn2_slot[i].dst_off == slot_t'(k))) begin
          new_preg[i] = rn2_slot[i].uop.rd_fp ? ffl_preg[k] : fl_preg[k];
        end
      end
      br_tag[i] = '0;
      for (int unsigned k = 0; k < W; k++) begin
        if (rn2_slot[i].is_br && (rn2_slot[i].br_rank == slot_t'(k))) br_tag[i] = ckpt_idx[k];
      end
      br_mask[i] = (ckpt_busy | grp_bits) & ~cleared;
      if (rn2_slot[i].is_br) grp_bits[br_tag[i]] = 1'b1;
      rob_ptr[i] = rob_add(rob_base, 4'(i));
      lq_idx[i] = lq_add(lq_base, 4'(rn2_slot[i].ld_off));
      sq_idx[i] = sq_add(sq_base, 4'(rn2_slot[i].sq_off));
    end
  end

  // Registers of each class allocated by the slots up to and including slot i (the free-list
  // heads of a checkpoint taken by slot i)
  always_comb begin : p_alloc_upto
    cnt_t n_int;
    cnt_t n_fp;
    n_int = '0;
    n_fp = '0;
    for (int unsigned i = 0; i < W; i++) begin
      if (rn2_slot[i].alloc && !rn2_slot[i].uop.rd_fp) n_int++;
      if (rn2_slot[i].alloc && rn2_slot[i].uop.rd_fp) n_fp++;
      alloc_upto[i] = n_int;
      falloc_upto[i] = n_fp;
    end
  end

  // Checkpoint writes: checkpoint e is taken by the branch slot whose br_tag is e
  always_comb begin : p_ck_writes
    for (int unsigned e = 0; e < NC; e++) begin
      ck_we[e] = 1'b0;
      ck_slot[e] = '0;
      ck_mask[e] = '0;
      for (int unsigned i = 0; i < W; i++) begin
        if (rn2_slot_valid[i] && rn2_slot[i].is_br && (br_tag[i] == br_tag_t'(e))) begin
          ck_we[e] = rn2_adv;
          ck_slot[e] = slot_t'(i);
          ck_mask[e] = br_mask[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wake tags and sources
  // ---------------------------------------------------------------------------
  preg_t [W-1:0] self_wake;
  iq_src_t [W-1:0] src1;
  iq_src_t [W-1:0] src2;
  iq_src_t [W-1:0] src3;
  preg_t [W-1:0] prs1;
  preg_t [W-1:0] prs2;
  preg_t [W-1:0] prs3;
  preg_t [W-1:0] stale;

  wh_rename_src #(
      .W(W)
  ) u_src (
      .clk           (clk),
      .rn2_slot      (rn2_slot),
      .rn2_adv       (rn2_adv),
      .conv          (conv),
      .new_preg      (new_preg),
      .wr_valid      (wr_valid),
      .pt_rd_preg    (pt_rd_preg),
      .pt_rd_written (pt_rd_written),
      .pt_rd_wake    (pt_rd_wake),
      .fpt_rd_preg   (fpt_rd_preg),
      .fpt_rd_written(fpt_rd_written),
      .fpt_rd_wake   (fpt_rd_wake),
      .self_wake     (self_wake),
      .src1          (src1),
      .src2          (src2),
      .src3          (src3),
      .prs1          (prs1),
      .prs2          (prs2),
      .prs3          (prs3),
      .stale         (stale)
  );

  // ---------------------------------------------------------------------------
  // Per-slot records
  // ---------------------------------------------------------------------------
  exe_uop_t [W-1:0] exe;
  iq_src_t [W-1:0] own_src;
  rob_entry_t [W-1:0] rob_e;
  lsq_alloc_t [W-1:0] lsq_e;

  assign cand_kept = cand_claimed;

  for (genvar i = 0; i < W; i++) begin : g_ftq_rd
    assign ftq_rd_idx[i] = rn2_slot[i].uop.ftq_idx;
  end

  always_comb begin : p_records
    for (int unsigned i = 0; i < W; i++) begin
      exe[i] = '0;
      exe[i].fu = rn2_slot[i].uop.fu;
      exe[i].op = rn2_slot[i].uop.op;
      exe[i].op32 = rn2_slot[i].uop.op32;
      exe[i].mem_size = rn2_slot[i].uop.mem_size;
      exe[i].mem_unsigned = rn2_slot[i].uop.mem_unsigned;
      exe[i].src1_sel = rn2_slot[i].uop.src1_sel;
      exe[i].src2_sel = rn2_slot[i].uop.src2_sel;
      exe[i].imm = rn2_slot[i].uop.imm;
      exe[i].csr_imm = rn2_slot[i].uop.csr_imm;
      exe[i].rs1 = rn2_slot[i].uop.rs1;
      exe[i].rs2 = rn2_slot[i].uop.rs2;
      exe[i].prs1 = prs1[i];
      exe[i].prs2 = prs2[i];
      exe[i].prs1_valid = rn2_slot[i].rs1_v;
      exe[i].prs2_valid = rn2_slot[i].rs2_v;
      exe[i].prs3 = prs3[i];
      exe[i].prs3_valid = rn2_slot[i].rs3_v;
      exe[i].prs1_fp = rn2_slot[i].rs1_v && rn2_slot[i].uop.rs1_fp;
      exe[i].prs2_fp = rn2_slot[i].rs2_v && rn2_slot[i].uop.rs2_fp;
      exe[i].pdst = new_preg[i];
      exe[i].pdst_valid = rn2_slot[i].alloc;
      exe[i].pdst_fp = rn2_slot[i].alloc && rn2_slot[i].uop.rd_fp;
      exe[i].fp_fmt = rn2_slot[i].uop.fp_fmt;
      exe[i].fp_rm = rn2_slot[i].uop.fp_rm;
      exe[i].rob_idx = rob_ptr[i][ROB_IDX_BITS-1:0];
      exe[i].br_mask = br_mask[i];
      exe[i].br_tag = br_tag[i];
      exe[i].lq_idx = lq_idx[i];
      exe[i].sq_idx = sq_idx[i];
      exe[i].ftq_idx = rn2_slot[i].uop.ftq_idx;
      exe[i].ftq_offset = rn2_slot[i].uop.ftq_offset;
      exe[i].is_rvc = rn2_slot[i].uop.is_rvc;
      exe[i].pred_taken = rn2_slot[i].uop.pred_taken;
      case (rn2_slot[i].own)
        OWN_RS1: own_src[i] = src1[i];
        OWN_RS2: own_src[i] = src2[i];
        OWN_RS3: own_src[i] = src3[i];
        OWN_NONE: own_src[i] = '{valid: 1'b0, fp: 1'b0, tag: '0, ready: 1'b1};
        default: own_src[i] = '{valid: 1'b0, fp: 1'b0, tag: '0, ready: 1'b1};
      endcase
      rob_e[i] = '0;
      rob_e[i].ftq_idx = rn2_slot[i].uop.ftq_idx;
      rob_e[i].ftq_offset = rn2_slot[i].uop.ftq_offset;
      rob_e[i].insn = rn2_slot[i].uop.insn;
      rob_e[i].is_rvc = rn2_slot[i].uop.is_rvc;
      rob_e[i].fu = rn2_slot[i].uop.fu;
      rob_e[i].op = rn2_slot[i].uop.op;
      rob_e[i].rd = rn2_slot[i].uop.rd;
      rob_e[i].rd_valid = rn2_slot[i].alloc;
      rob_e[i].rd_fp = rn2_slot[i].alloc && rn2_slot[i].uop.rd_fp;
      rob_e[i].fp_dirty = rn2_slot[i].uop.fp_dirty;
      rob_e[i].pdst = new_preg[i];
      rob_e[i].stale_pdst = stale[i];
      rob_e[i].serialize = rn2_slot[i].uop.serialize;
      rob_e[i].is_branch = rn2_slot[i].is_br;
      rob_e[i].br_tag = br_tag[i];
      rob_e[i].is_load = rn2_slot[i].is_load;
      rob_e[i].is_store = rn2_slot[i].is_squser;
      rob_e[i].lq_idx = lq_idx[i];
      rob_e[i].sq_idx = sq_idx[i];
      rob_e[i].exc = rn2_slot[i].uop.exc;
      rob_e[i].trig = rn2_slot[i].uop.trig;
      rob_e[i].complete = rn2_slot[i].rob_only;
      rob_e[i].pair_head = (rn2_slot[i].role == ROLE_HEAD) ||
          ((rn2_slot[i].role == ROLE_CAND) && cand_kept);
      rob_e[i].pair_tail = (rn2_slot[i].role == ROLE_TAIL) ||
          ((rn2_slot[i].role == ROLE_PTAIL) && conv);
      lsq_e[i] = '0;
      lsq_e[i].is_load = rn2_slot[i].is_load;
      lsq_e[i].is_store = rn2_slot[i].is_squser;
      lsq_e[i].is_amo = (rn2_slot[i].uop.fu == FU_AMO);
      // FP load (FP destination) or FP store (FP data)
      lsq_e[i].fp = (rn2_slot[i].is_load && rn2_slot[i].uop.rd_fp) ||
          ((rn2_slot[i].uop.fu == FU_STORE) && rn2_slot[i].rs2_v && rn2_slot[i].uop.rs2_fp);
      lsq_e[i].mem_op = rn2_slot[i].uop.op.mem;
      lsq_e[i].mem_size = rn2_slot[i].uop.mem_size;
      lsq_e[i].mem_unsigned = rn2_slot[i].uop.mem_unsigned;
      lsq_e[i].rob_idx = rob_ptr[i][ROB_IDX_BITS-1:0];
      lsq_e[i].br_mask = br_mask[i];
      lsq_e[i].lq_idx = lq_idx[i];
      lsq_e[i].sq_idx = sq_idx[i];
      lsq_e[i].trig_exec = rn2_slot[i].uop.trig_exec;
      // PC = block start + 2 * parcel offset; the block is 16-byte aligned, so the offset
      // gives PC bits 3:1 and the block start the bits above.
      lsq_e[i].ssp_pc = ssp_pc_t'({ftq_rd_block_pc[i][SSP_PC_BITS:FTQ_OFFSET_BITS + 1],
                                  rn2_slot[i].uop.ftq_offset});
    end
  end

  // Port class of a single instruction: FMA operations alternate between P6 and P7; an
  // FP operation with an integer source (FMV.W.X, FMV.D.X, FCVT from integer) and the
  // divide and square root are on P7, every other FP operation on P6. FP loads and
  // stores use the load and store ports.
  function automatic pcls_e single_cls(fu_e fu, fp_op_e fop);
    case (fu)
      FU_BRU: return PCLS_P2;
      FU_MUL, FU_DIV: return PCLS_P3;
      FU_LOAD: return PCLS_P4;
      FU_STORE, FU_AMO: return PCLS_P5;
      FU_CSR: return PCLS_P0;
      FU_ALU, FU_SYS: return PCLS_ALT;
      FU_FMA: return PCLS_FALT;
      FU_FDIV: return PCLS_P7;
      FU_FMISC: return (fop == FP_MV_F_X) ? PCLS_P7 : PCLS_P6;
      FU_FCVT: return (fop == FP_CVT_F_X) ? PCLS_P7 : PCLS_P6;
      default: return PCLS_ALT;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // IQ entries (compacted) and the pending completion record
  // ---------------------------------------------------------------------------
  logic [W-1:0] iq_need;
  iq_entry_t [W-1:0] iq_e;
  pcls_e [W-1:0] iq_c;
  iq_entry_t [W-1:0] nx_iq;
  pcls_e [W-1:0] nx_iq_cls;
  logic [W-1:0] nx_iq_v;
  slot_t nx_pend_iq;
  iq_tail_t nx_ptail;
  cnt_t nx_pairs;
  cnt_t nx_fp_pairs;
  // Source field 2 of the pending head in DS when it is an R4 FMA: its completion repeats
  // it as the tail's source, since the head's rs3 holds the field the completion writes.
  iq_src_t ds_pend_src2;
  logic ds_pend_r4;
  iq_src_t nx_pend_src2;
  logic nx_pend_r4;
  localparam iq_src_t SRC_NONE = '{valid: 1'b0, fp: 1'b0, tag: '0, ready: 1'b1};

  always_comb begin : p_iq_entries
    for (int unsigned i = 0; i < W; i++) begin
      role_e rl;
      rl = rn2_slot[i].role;
      iq_need[i] = rn2_slot_valid[i] && !rn2_slot[i].rob_only && (rl != ROLE_TAIL) &&
          !((rl == ROLE_PTAIL) && conv);
      iq_e[i] = '0;
      iq_e[i].port = PORT_ALU0;
      iq_e[i].src[0] = src1[i];
      iq_e[i].src[1] = src2[i];
      // Field 2: the rs3 of an R4 FMA (single or pair head), else a pair tail's own source
      iq_e[i].src[2] = rn2_slot[i].rs3_v ? src3[i] : SRC_NONE;
      iq_e[i].dst_tag = new_preg[i];
      iq_e[i].dst_valid = rn2_slot[i].alloc;
      iq_e[i].dst_fp = rn2_slot[i].alloc && rn2_slot[i].uop.rd_fp;
      iq_e[i].at_head_only = (rn2_slot[i].uop.fu == FU_CSR) || (rn2_slot[i].uop.fu == FU_AMO);
      iq_e[i].head = exe[i];
      iq_c[i] = single_cls(rn2_slot[i].uop.fu, rn2_slot[i].uop.op.fp);
      if (rl == ROLE_HEAD) begin
        iq_e[i].is_pair = 1'b1;
        iq_c[i] = rn2_slot[i].tail_cls;
        for (int unsigned k = 0; k < W; k++) begin
          if (rn2_slot[i].partner == slot_t'(k)) begin
            if (!rn2_slot[i].rs3_v) iq_e[i].src[2] = own_src[k];
            iq_e[i].tail = exe[k];
            iq_e[i].tail_link = rn2_slot[k].link;
          end
        end
      end else if ((rl == ROLE_CAND) && cand_kept) begin
        iq_e[i].pending = 1'b1;
        iq_c[i] = cand_tail_cls;
      end
    end
  end

  always_comb begin : p_iq_compact
    cnt_t q;
    q = '0;
    nx_iq = '0;
    nx_iq_cls = '{default: PCLS_ALT};
    nx_iq_v = '0;
    nx_pend_iq = '0;
    nx_pairs = '0;
    nx_fp_pairs = '0;
    for (int unsigned i = 0; i < W; i++) begin
      if (iq_need[i]) begin
        for (int unsigned k = 0; k < W; k++) begin
          if (q == cnt_t'(k)) begin
            nx_iq[k] = iq_e[i];
            nx_iq_cls[k] = iq_c[i];
            nx_iq_v[k] = 1'b1;
          end
        end
        if (rn2_slot[i].role == ROLE_CAND) nx_pend_iq = slot_t'(q);
        if (rn2_slot[i].role == ROLE_HEAD) nx_pairs++;
        if ((rn2_slot[i].role == ROLE_HEAD) && rn2_slot[i].uop.rd_fp) nx_fp_pairs++;
        q++;
      end
    end
    nx_ptail = '0;
    for (int unsigned i = 0; i < W; i++) begin
      if ((rn2_slot[i].role == ROLE_PTAIL) && conv) begin
        nx_ptail.tail_src = ds_pend_r4 ? ds_pend_src2 : own_src[i];
        nx_ptail.tail = exe[i];
        nx_ptail.tail_link = rn2_slot[i].link;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LSQ entries (compacted)
  // ---------------------------------------------------------------------------
  lsq_alloc_t [W-1:0] nx_lsq;
  logic [W-1:0] nx_lsq_v;

  always_comb begin : p_lsq_compact
    cnt_t q;
    q = '0;
    nx_lsq = '0;
    nx_lsq_v = '0;
    for (int unsigned i = 0; i < W; i++) begin
      if (rn2_slot[i].is_load || rn2_slot[i].is_squser) begin
        for (int unsigned k = 0; k < W; k++) begin
          if (q == cnt_t'(k)) begin
            nx_lsq[k] = lsq_e[i];
            nx_lsq_v[k] = 1'b1;
          end
        end
        q++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Map, wake-tag table and counts for the group that leaves
  // ---------------------------------------------------------------------------
  logic cand_present;
  slot_t cand_slot;

  always_comb begin : p_writes
    cnt_t rej;
    rej = '0;
    cand_present = 1'b0;
    cand_slot = '0;
    nx_pend_src2 = SRC_NONE;
    nx_pend_r4 = 1'b0;
    for (int unsigned i = 0; i < W; i++) begin
      wr_valid[i] = rn2_slot_valid[i] && rn2_slot[i].alloc;
      wr_fp[i] = rn2_slot[i].uop.rd_fp;
      wr_rd[i] = rn2_slot[i].uop.rd;
      wr_preg[i] = new_preg[i];
      wr_wake[i] = self_wake[i];
      if (rn2_slot[i].role == ROLE_CAND) begin
        cand_present = 1'b1;
        cand_slot = slot_t'(i);
        nx_pend_src2 = src3[i];
        nx_pend_r4 = rn2_slot[i].rs3_v;
      end
      if (rn2_slot[i].ptr_used && (rn2_slot[i].role != ROLE_HEAD) &&
          !((rn2_slot[i].role == ROLE_CAND) && cand_kept)) begin
        rej++;
      end
    end
    ptr_rejected = rn2_adv ? rej : '0;
  end

  ds_cnt_t nx_cnt;

  always_comb begin : p_ds_cnt
    nx_cnt.n_rob = rn2_cnt.n_rob;
    nx_cnt.n_iq = rn2_cnt.n_iq;
    nx_cnt.n_lq = rn2_cnt.n_lq;
    nx_cnt.n_sq = rn2_cnt.n_sq;
    if (rn2_ptail_valid && !conv) nx_cnt.n_iq = rn2_cnt.n_iq + cnt_t'(1);
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // DS control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ds_valid <= 1'b0;
      ds_pend <= 1'b0;
      ds_forced <= 1'b0;
    end else if (clear) begin
      ds_valid <= 1'b0;
      ds_pend <= 1'b0;
      ds_forced <= 1'b0;
    end else if (rn2_adv) begin
      ds_valid <= 1'b1;
      ds_pend <= cand_present && cand_kept;
      ds_forced <= conv;
    end else if (ds_go) begin
      ds_valid <= 1'b0;
      ds_pend <= 1'b0;
      ds_forced <= 1'b0;
    end
  end

  // Remove resolved bits from every branch mask held in DS
  function automatic exe_uop_t clr_exe(exe_uop_t e, br_mask_t c);
    exe_uop_t r;
    r = e;
    r.br_mask = e.br_mask & ~c;
    return r;
  endfunction

  // DS datapath: loaded when the group leaves RN2; while it waits, resolved mask bits are
  // removed.
  always_ff @(posedge clk) begin
    if (rn2_adv) begin
      ds_cnt <= nx_cnt;
      ds_rob_v <= rn2_slot_valid;
      ds_rob <= rob_e;
      ds_iq_v <= nx_iq_v;
      ds_iq <= nx_iq;
      ds_iq_cls <= nx_iq_cls;
      ds_lsq_v <= nx_lsq_v;
      ds_lsq <= nx_lsq;
      ds_pend_iq <= nx_pend_iq;
      ds_pend_rob <= cand_slot;
      ds_ptail <= nx_ptail;
      ds_n_pairs <= nx_pairs;
      ds_n_fp_pairs <= nx_fp_pairs;
      ds_pend_src2 <= nx_pend_src2;
      ds_pend_r4 <= nx_pend_r4;
    end else if (ds_valid) begin
      for (int unsigned k = 0; k < W; k++) begin
        ds_iq[k].head <= clr_exe(ds_iq[k].head, cleared);
        ds_iq[k].tail <= clr_exe(ds_iq[k].tail, cleared);
        ds_lsq[k].br_mask <= ds_lsq[k].br_mask & ~cleared;
      end
      ds_ptail.tail <= clr_exe(ds_ptail.tail, cleared);
    end
  end

endmodule
