// wh_decode: decode unit (ID stage, MOP detector, MOP pointer table).
//
// Function: W = CFG.decode_width decoders (RV64IMAFDC, Zicsr, Zifencei, privileged, RVC
//   expansion, illegal-instruction detection, FP rounding-mode resolution) into the ID
//   output register that drives
//   wh_decode_if; a copy of every group that transfers to rename feeds the MOP detector,
//   whose decisions train the MPT (wh_decode_mop_train). The MPT is read by the front
//   end (wh_mpt_if) and marked by the scheduler's last-arriving-operand feedback.
// Latency: ID is one stage: a group taken from wh_fetch_if in cycle t is on
//   wh_decode_if from t+1. Training reaches the MPT several cycles after the stream
//   (see the decode chapter); MPT reads take IF0 to IF1.
// Handshakes: fetch_i.ready is high when the output register is empty or taken
//   (decode_o.ready); groups move whole. A branch kill or a flush drops the ID content;
//   with the MPT invalidation on fence.i. Grouping disabled (mwhctl bit 0) stops the
//   detector, the training and the MPT reads and writes. The WIDTH of wh_fetch_if and
//   wh_decode_if must be CFG.decode_width (checked by wh_decode_chk).
module wh_decode #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and reset
  input  logic                clk,
  input  logic                rst_n,
  // Instruction buffer (IF2) to decode
  wh_fetch_if.decode          fetch_i,
  // Decode to rename (RN1)
  wh_decode_if.decode         decode_o,
  // MOP pointer table read by the front end (IF0/IF1)
  wh_mpt_if.mpt               mpt_i,
  // Last-arriving-operand feedback from the scheduler
  wh_mop_feedback_if.decode   feedback_i,
  // FTQ read port (N = 1): block address of a feedback report
  wh_ftq_read_if.reader       ftq_o,
  // Flush from commit (and fence.i), branch kill
  wh_flush_if.sink            flush_i,
  wh_branch_if.sink           branch_i,
  // mwhctl.mop_group_en, mstatus.FS, frm, execute triggers
  wh_csr_status_if.sink       csr_status_i,
  // Performance events
  wh_perf_if.decode_src       perf_o
);
  import wh_core_pkg::*;
  import wh_decode_pkg::*;

  localparam int unsigned W = CFG.decode_width;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_decode: configuration record fails cfg_check");
  end

  // ---------------------------------------------------------------------------
  // Breaks
  // ---------------------------------------------------------------------------
  logic group_en;
  logic id_drop;  // kill or flush: drop the ID content
  logic mop_brk;  // break of the detector's stream
  logic fence_i;

  assign group_en = csr_status_i.mwhctl.mop_group_en;
  assign id_drop = branch_i.kill.valid || flush_i.valid;
  assign mop_brk = id_drop || !group_en;
  assign fence_i = flush_i.valid && flush_i.fence_i;

  // ---------------------------------------------------------------------------
  // Decoders and the ID output register
  // ---------------------------------------------------------------------------
  dec_uop_t [W-1:0] dec_uop;
  logic [W-1:0] out_valid_q;
  dec_uop_t [W-1:0] out_uop_q;
  blk_addr_t [W-1:0] out_blk_q;
  logic take;
  logic xfer;

  // Execute triggers: the PC of each slot against the trigger configuration. The action
  // rides with the instruction to the ROB, which takes it at the head; the instruction
  // stays a candidate for pairing (an early exception would not), so each instruction of
  // a pair is matched as itself. The execute matches also ride with a load or store to
  // the LSU, which completes a chain of an execute and a load or store trigger. The
  // compares end in the ID output register (no valid or ready depends on them).
  trig_hit_t [W-1:0] slot_exec_hit;
  trig_action_e [W-1:0] slot_trig;

  always_comb begin : p_trig
    for (int unsigned s = 0; s < W; s++) begin
      slot_exec_hit[s] = trig_exec_hits(csr_status_i.trig,
                                        trig_compare(csr_status_i.trig, fetch_i.slot[s].pc));
      slot_trig[s] = trig_action(csr_status_i.trig,
                                 trig_fire_exec(csr_status_i.trig, slot_exec_hit[s]));
    end
  end

  for (genvar s = 0; s < W; s++) begin : g_slot
    wh_decode_slot u_slot (
        .insn_i      (fetch_i.slot[s].insn),
        .is_rvc_i    (fetch_i.slot[s].is_rvc),
        .pred_taken_i(fetch_i.slot[s].pred_taken),
        .ftq_idx_i   (fetch_i.slot[s].ftq_idx),
        .ftq_offset_i(fetch_i.slot[s].ftq_offset),
        .exc_i       (fetch_i.slot[s].exc),
        .mop_ptr_i   (fetch_i.slot[s].mop_ptr),
        .trig_i      (slot_trig[s]),
        .trig_exec_i (slot_exec_hit[s]),
        .group_en_i  (group_en),
        .fs_i        (csr_status_i.fs),
        .frm_i       (csr_status_i.frm),
        .uop_o       (dec_uop[s])
    );
  end

  assign fetch_i.ready = decode_o.ready || (out_valid_q == '0);
  assign take = fetch_i.ready && fetch_i.valid[0] && !id_drop;
  assign xfer = out_valid_q[0] && decode_o.ready && !id_drop;

  always_ff @(posedge clk) begin : p_out_valid
    if (!rst_n) begin
      out_valid_q <= '0;
    end else if (id_drop) begin
      out_valid_q <= '0;
    end else if (take) begin
      out_valid_q <= fetch_i.valid;
    end else if (fetch_i.ready) begin
      out_valid_q <= '0;
    end
  end

  always_ff @(posedge clk) begin : p_out_payload
    if (take) begin
      for (int unsigned s = 0; s < W; s++) begin
        out_uop_q[s] <= dec_uop[s];
        out_blk_q[s] <= fetch_i.slot[s].pc[63:4];
      end
    end
  end

  assign decode_o.valid = out_valid_q;
  assign decode_o.uop = out_uop_q;

  // ---------------------------------------------------------------------------
  // MOP detector, training and pointer table
  // ---------------------------------------------------------------------------
  logic [W-1:0] mop_in_valid;
  mop_attr_t [W-1:0] mop_attr;
  logic [W-1:0] mop_dec_valid;
  mop_dec_t [W-1:0] mop_dec;
  logic mpt_wr_valid;
  mpt_wr_t mpt_wr;
  perf_decode_t perf;

  assign mop_in_valid = (xfer && group_en) ? out_valid_q : '0;

  // Attributes of the transferred instructions for the detector (decode chapter,
  // "Instruction attributes"); an instruction with an exception is no candidate. Register
  // numbers carry their class: x5 and f5 are different registers.
  always_comb begin : p_mop_attr
    logic ok;
    logic cond_branch;
    logic fma;
    for (int unsigned s = 0; s < W; s++) begin
      ok = !out_uop_q[s].exc.valid;
      cond_branch = (out_uop_q[s].op.br == BR_BEQ) || (out_uop_q[s].op.br == BR_BNE) ||
          (out_uop_q[s].op.br == BR_BLT) || (out_uop_q[s].op.br == BR_BGE) ||
          (out_uop_q[s].op.br == BR_BLTU) || (out_uop_q[s].op.br == BR_BGEU);
      fma = ok && (out_uop_q[s].fu == FU_FMA);
      mop_attr[s].head_cand = (ok && (out_uop_q[s].fu == FU_ALU) && out_uop_q[s].rd_valid) ||
          (fma && out_uop_q[s].rd_valid);
      mop_attr[s].tail_alu = ok && (out_uop_q[s].fu == FU_ALU);
      // FP stores are never tails
      mop_attr[s].tail_store = ok && (out_uop_q[s].fu == FU_STORE) && !out_uop_q[s].rs2_fp;
      mop_attr[s].tail_branch = ok && (out_uop_q[s].fu == FU_BRU) && cond_branch;
      mop_attr[s].tail_fma = fma;
      mop_attr[s].is_store = (out_uop_q[s].fu == FU_STORE);
      mop_attr[s].is_load = (out_uop_q[s].fu == FU_LOAD);
      mop_attr[s].is_serial = out_uop_q[s].serialize || out_uop_q[s].exc.valid;
      mop_attr[s].is_indirect = (out_uop_q[s].fu == FU_BRU) && (out_uop_q[s].op.br == BR_JALR);
      mop_attr[s].taken = out_uop_q[s].pred_taken;
      mop_attr[s].harmful = out_uop_q[s].mop_ptr.harmful;
      mop_attr[s].wr = out_uop_q[s].rd_valid;
      mop_attr[s].rd_fp = out_uop_q[s].rd_fp;
      mop_attr[s].rd = out_uop_q[s].rd;
      mop_attr[s].rs1_v = out_uop_q[s].rs1_valid;
      mop_attr[s].rs1_fp = out_uop_q[s].rs1_fp;
      mop_attr[s].rs1 = out_uop_q[s].rs1;
      mop_attr[s].rs2_v = out_uop_q[s].rs2_valid;
      mop_attr[s].rs2_fp = out_uop_q[s].rs2_fp;
      mop_attr[s].rs2 = out_uop_q[s].rs2;
      mop_attr[s].rs3_v = out_uop_q[s].rs3_valid;
      mop_attr[s].rs3 = out_uop_q[s].rs3;
      mop_attr[s].eq12 = (out_uop_q[s].rs1 == out_uop_q[s].rs2);
      mop_attr[s].eq13 = (out_uop_q[s].rs1 == out_uop_q[s].rs3);
      mop_attr[s].eq23 = (out_uop_q[s].rs2 == out_uop_q[s].rs3);
      mop_attr[s].blk = out_blk_q[s];
      mop_attr[s].ftq_idx = out_uop_q[s].ftq_idx;
      mop_attr[s].pos = out_uop_q[s].ftq_offset;
      mop_attr[s].old_ptr.valid = out_uop_q[s].mop_ptr.valid;
      mop_attr[s].old_ptr.offset = out_uop_q[s].mop_ptr.offset;
      mop_attr[s].old_ptr.ctrl = out_uop_q[s].mop_ptr.ctrl;
    end
  end

  wh_decode_mop_detect #(
      .W(W)
  ) u_detect (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mop_in_valid),
      .in_attr_i  (mop_attr),
      .brk_i      (mop_brk),
      .dec_valid_o(mop_dec_valid),
      .dec_o      (mop_dec)
  );

  wh_decode_mop_train #(
      .W(W)
  ) u_train (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_valid_i  (mop_dec_valid),
      .dec_i        (mop_dec),
      .brk_i        (mop_brk),
      .queue_clear_i(fence_i || !group_en),
      .wr_valid_o   (mpt_wr_valid),
      .wr_o         (mpt_wr),
      .perf_o       (perf)
  );

  wh_mpt #(
      .CFG(CFG)
  ) u_mpt (
      .clk       (clk),
      .rst_n     (rst_n),
      .group_en_i(group_en),
      .inval_i   (fence_i),
      .mpt_i     (mpt_i),
      .feedback_i(feedback_i),
      .ftq_o     (ftq_o),
      .wr_valid_i(mpt_wr_valid),
      .wr_i      (mpt_wr)
  );

  assign perf_o.decode = perf;

endmodule
