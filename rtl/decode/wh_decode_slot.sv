// wh_decode_slot: decoder of one instruction slot of the ID stage.
//
// Function: turns the fields of one fetch slot into a dec_uop_t. A compressed slot (is_rvc) is
//   expanded by wh_decode_rvc and decoded as its 32-bit equivalent; insn keeps the
//   parcel in bits 15:0 with bits 31:16 zero. Register valid bits are set for the
//   registers the instruction uses, never for x0 and always for an FP register (f0 is a
//   real register). An F or D instruction is illegal while mstatus.FS is Off; a DYN
//   rounding mode takes frm and is illegal when frm holds 5, 6 or 7, so fp_rm is never
//   DYN. A fetch exception is kept; an illegal or reserved encoding gets
//   EXC_ILLEGAL_INSN; an instruction with either executes nothing (FU_SYS, no register,
//   no serialize, no FP field). The MOP pointer is passed on with valid cleared while
//   grouping is disabled.
// Latency: combinational.
// Handshakes: none.
module wh_decode_slot (
  // Fetch slot fields (the slot's pc is not needed by the decoder)
  input  wh_isa_pkg::insn_t           insn_i,
  input  logic                        is_rvc_i,
  input  logic                        pred_taken_i,
  input  wh_core_pkg::ftq_idx_t       ftq_idx_i,
  input  wh_core_pkg::ftq_offset_t    ftq_offset_i,
  input  wh_core_pkg::early_exc_t     exc_i,
  input  wh_core_pkg::mop_ptr_t       mop_ptr_i,
  // Execute triggers that fired on the slot's pc, and its execute matches (wh_decode)
  input  wh_core_pkg::trig_action_e   trig_i,
  input  wh_core_pkg::trig_hit_t      trig_exec_i,
  // mwhctl.mop_group_en, mstatus.FS, frm
  input  logic                        group_en_i,
  input  wh_isa_pkg::fs_e             fs_i,
  input  logic                [2:0]   frm_i,
  // Decoded instruction
  output wh_core_pkg::dec_uop_t       uop_o
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_decode_pkg::*;

  insn_t rvc_insn;
  logic rvc_reserved;
  insn_t insn32;
  dec_fields_t fields;
  logic illegal32;

  wh_decode_rvc u_rvc (
      .parcel_i  (insn_i[15:0]),
      .insn_o    (rvc_insn),
      .reserved_o(rvc_reserved)
  );

  assign insn32 = is_rvc_i ? rvc_insn : insn_i;

  wh_decode_insn u_insn (
      .insn_i   (insn32),
      .fields_o (fields),
      .illegal_o(illegal32)
  );

  // FP state rules: F and D need FS on; a DYN rounding mode needs a valid frm
  logic fp_illegal;
  fp_rm_t fp_rm;

  always_comb begin : p_fp_state
    fp_illegal = fields.is_fp && (fs_i == FS_OFF);
    if (fields.rm_dyn && (frm_i > 3'd4)) begin
      fp_illegal = 1'b1;
    end
    fp_rm = fields.rm_dyn ? frm_i : fields.fp_rm;
  end

  // Exception of the slot: fetch exceptions have priority over illegal instructions
  early_exc_t exc;
  logic no_exec;

  always_comb begin : p_exception
    exc = exc_i;
    if (!exc_i.valid && (illegal32 || fp_illegal || (is_rvc_i && rvc_reserved))) begin
      exc = '{valid: 1'b1, code: EXC_ILLEGAL_INSN, second_parcel: 1'b0};
    end
    no_exec = exc.valid;
  end

  always_comb begin : p_uop
    uop_o.ftq_idx = ftq_idx_i;
    uop_o.ftq_offset = ftq_offset_i;
    uop_o.insn = is_rvc_i ? {16'b0, insn_i[15:0]} : insn_i;
    uop_o.is_rvc = is_rvc_i;
    uop_o.pred_taken = pred_taken_i;
    uop_o.exc = exc;
    uop_o.mop_ptr = mop_ptr_i;
    uop_o.mop_ptr.valid = mop_ptr_i.valid && group_en_i;
    uop_o.trig = trig_i;
    uop_o.trig_exec = trig_exec_i;
    if (no_exec) begin
      uop_o.fu = FU_SYS;
      uop_o.op = '0;
      uop_o.op32 = 1'b0;
      uop_o.mem_size = MEM_SIZE_B;
      uop_o.mem_unsigned = 1'b0;
      uop_o.src1_sel = SRC1_REG;
      uop_o.src2_sel = SRC2_REG;
      uop_o.imm = '0;
      uop_o.csr_imm = 1'b0;
      uop_o.rd = '0;
      uop_o.rs1 = '0;
      uop_o.rs2 = '0;
      uop_o.rd_valid = 1'b0;
      uop_o.rs1_valid = 1'b0;
      uop_o.rs2_valid = 1'b0;
      uop_o.rs3 = '0;
      uop_o.rs3_valid = 1'b0;
      uop_o.rd_fp = 1'b0;
      uop_o.rs1_fp = 1'b0;
      uop_o.rs2_fp = 1'b0;
      uop_o.fp_fmt = FP_FMT_S;
      uop_o.fp_rm = '0;
      uop_o.fp_dirty = 1'b0;
      uop_o.serialize = 1'b0;
    end else begin
      uop_o.fu = fields.fu;
      uop_o.op = fields.op;
      uop_o.op32 = fields.op32;
      uop_o.mem_size = fields.mem_size;
      uop_o.mem_unsigned = fields.mem_unsigned;
      uop_o.src1_sel = fields.src1_sel;
      uop_o.src2_sel = fields.src2_sel;
      uop_o.imm = fields.imm;
      uop_o.csr_imm = fields.csr_imm;
      uop_o.rd = insn32[11:7];
      uop_o.rs1 = insn32[19:15];
      uop_o.rs2 = insn32[24:20];
      uop_o.rs3 = insn32[31:27];
      uop_o.rd_valid = fields.rd_used && (fields.rd_fp || (insn32[11:7] != 5'd0));
      uop_o.rs1_valid = fields.rs1_used && (fields.rs1_fp || (insn32[19:15] != 5'd0));
      uop_o.rs2_valid = fields.rs2_used && (fields.rs2_fp || (insn32[24:20] != 5'd0));
      uop_o.rs3_valid = fields.rs3_used;
      uop_o.rd_fp = fields.rd_fp;
      uop_o.rs1_fp = fields.rs1_fp;
      uop_o.rs2_fp = fields.rs2_fp;
      uop_o.fp_fmt = fields.fp_fmt;
      uop_o.fp_rm = fp_rm;
      uop_o.fp_dirty = fields.fp_dirty;
      uop_o.serialize = fields.serialize;
    end
  end

endmodule
