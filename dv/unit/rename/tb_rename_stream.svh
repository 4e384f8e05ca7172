// tb_rename_stream: random decoded instructions for the rename bench, in blocks of 16,
// with MOP pointers. A pointer is first set the way a detector would (the nearest later
// instruction within 7 that reads the head's destination, with the count of predicted-
// taken transfers between) and then, at random, corrupted (other offset, other ctrl bit,
// pointers on instructions that are no head, harmful marks), so that formation sees valid,
// stale and aliased pointers. The instruction word carries the instruction's sequence
// number, which identifies it in the dispatched entries. A share of the instructions are
// F and D instructions (FMA with two or three sources, divide, moves and conversions
// between the classes, compares, FP loads and stores), whose registers are drawn from a
// small set of FP registers (f0 included) with the same bias towards the last FP
// destination, so that FP chains, FP pairs and registers x<i> and f<i> of one number meet.
class tb_rename_stream;

  int unsigned next_seq;
  int unsigned pair_bias;     // 0..100: share of dependent ALU chains and pair tails
  int unsigned branch_pct;    // share of FU_BRU instructions
  int unsigned sys_pct;       // share of CSR, AMO and system instructions and exceptions
  bit only_alu_dst;           // directed phases: ALU instructions with a destination only
  bit only_branches;          // directed phases: conditional branches only
  int unsigned pattern_pct;   // share of blocks built as head, instructions between, tail
  int unsigned fp_pct;        // share of F and D instructions
  areg_t last_frd;            // last FP destination of the block being built
  dec_uop_t q[$];

  function new();
    next_seq = 1;
    pair_bias = 30;
    branch_pct = 12;
    sys_pct = 6;
    only_alu_dst = 0;
    only_branches = 0;
    pattern_pct = 0;
    fp_pct = 0;
    last_frd = 0;
  endfunction

  function areg_t pick_freg();
    int unsigned r;
    r = $urandom_range(99);
    if (r < pair_bias) return last_frd;
    if (r < 80) return areg_t'($urandom_range(6, 0));
    return areg_t'($urandom_range(31));
  endfunction

  // An instruction of the integer stream (no F or D instruction)
  function dec_uop_t make_int(areg_t last_rd);
    dec_uop_t u;
    int unsigned keep;
    keep = fp_pct;
    fp_pct = 0;
    u = make(last_rd);
    fp_pct = keep;
    return u;
  endfunction

  // An F or D instruction with the fields decode gives it
  function void make_fp(ref dec_uop_t u, input areg_t last_rd);
    u.fp_fmt = uop_fp_fmt_e'($urandom_range(1));
    u.fp_rm = fp_rm_t'($urandom_range(4));
    u.fp_dirty = 1;
    u.src1_sel = SRC1_REG;
    u.src2_sel = SRC2_REG;
    case ($urandom_range(
        15
    ))
      0, 1, 2, 3, 4: begin  // FADD, FSUB, FMUL
        u.fu = FU_FMA;
        u.op.fp = fp_op_e'($urandom_range(6, 4));
        u.rd_fp = 1;
        u.rd_valid = 1;
        u.rd = pick_freg();
        u.rs1_valid = 1;
        u.rs1_fp = 1;
        u.rs1 = pick_freg();
        u.rs2_valid = 1;
        u.rs2_fp = 1;
        u.rs2 = pick_freg();
      end
      5, 6, 7: begin  // FMADD .. FNMADD
        u.fu = FU_FMA;
        u.op.fp = fp_op_e'($urandom_range(3));
        u.rd_fp = 1;
        u.rd_valid = 1;
        u.rd = pick_freg();
        u.rs1_valid = 1;
        u.rs1_fp = 1;
        u.rs1 = pick_freg();
        u.rs2_valid = 1;
        u.rs2_fp = 1;
        u.rs2 = pick_freg();
        u.rs3_valid = 1;
        u.rs3 = pick_freg();
      end
      8: begin  // FDIV, FSQRT
        u.fu = FU_FDIV;
        u.op.fp = ($urandom_range(1) != 0) ? FP_DIV : FP_SQRT;
        u.rd_fp = 1;
        u.rd_valid = 1;
        u.rd = pick_freg();
        u.rs1_valid = 1;
        u.rs1_fp = 1;
        u.rs1 = pick_freg();
        u.rs2_valid = (u.op.fp == FP_DIV);
        u.rs2_fp = 1;
        u.rs2 = pick_freg();
      end
      9: begin  // FEQ, FLT, FLE, FMIN, FSGNJ: integer or FP result
        u.fu = FU_FMISC;
        u.op.fp = fp_op_e'($urandom_range(16, 9));
        u.rd_fp = (u.op.fp < FP_EQ);
        u.rd_valid = 1;
        u.rd = u.rd_fp ? pick_freg() : pick_reg(last_rd);
        u.rs1_valid = 1;
        u.rs1_fp = 1;
        u.rs1 = pick_freg();
        u.rs2_valid = 1;
        u.rs2_fp = 1;
        u.rs2 = pick_freg();
        u.fp_dirty = u.rd_fp || (u.op.fp != FP_CLASS);
      end
      10: begin  // FMV.X.W/D, FCLASS: FP source, integer result
        u.fu = FU_FMISC;
        u.op.fp = ($urandom_range(1) != 0) ? FP_MV_X_F : FP_CLASS;
        u.rd_valid = 1;
        u.rd = pick_reg(last_rd);
        u.rs1_valid = 1;
        u.rs1_fp = 1;
        u.rs1 = pick_freg();
        u.fp_dirty = 0;
      end
      11: begin  // FMV.W/D.X, FCVT from integer: integer source, FP result
        u.fu = ($urandom_range(1) != 0) ? FU_FMISC : FU_FCVT;
        u.op.fp = (u.fu == FU_FMISC) ? FP_MV_F_X : FP_CVT_F_X;
        u.rd_fp = 1;
        u.rd_valid = 1;
        u.rd = pick_freg();
        u.rs1_valid = 1;
        u.rs1 = pick_reg(last_rd);
      end
      12: begin  // FCVT to integer or between the formats
        u.fu = FU_FCVT;
        u.op.fp = ($urandom_range(1) != 0) ? FP_CVT_X_F : FP_CVT_F_F;
        u.rd_fp = (u.op.fp == FP_CVT_F_F);
        u.rd_valid = 1;
        u.rd = u.rd_fp ? pick_freg() : pick_reg(last_rd);
        u.rs1_valid = 1;
        u.rs1_fp = 1;
        u.rs1 = pick_freg();
      end
      13, 14: begin  // FLW, FLD
        u.fu = FU_LOAD;
        u.op.mem = MEM_LOAD;
        u.rd_fp = 1;
        u.rd_valid = 1;
        u.rd = pick_freg();
        u.rs1_valid = 1;
        u.rs1 = pick_reg(last_rd);
      end
      default: begin  // FSW, FSD
        u.fu = FU_STORE;
        u.op.mem = MEM_STORE;
        u.rs1_valid = 1;
        u.rs1 = pick_reg(last_rd);
        u.rs2_valid = 1;
        u.rs2_fp = 1;
        u.rs2 = pick_freg();
        u.fp_dirty = 0;
      end
    endcase
  endfunction

  function areg_t pick_reg(areg_t last_rd);
    int unsigned r;
    r = $urandom_range(99);
    if ((r < pair_bias) && (last_rd != 0)) return last_rd;
    if (r < 75) return areg_t'($urandom_range(6, 1));
    if (r < 80) return 5'd0;
    return areg_t'($urandom_range(31));
  endfunction

  function dec_uop_t make(areg_t last_rd);
    dec_uop_t u;
    int unsigned r;
    u = '0;
    u.insn = next_seq;
    next_seq++;
    u.ftq_idx = ftq_idx_t'($urandom);
    u.ftq_offset = ftq_offset_t'($urandom);
    u.is_rvc = $urandom_range(1);
    u.imm = $urandom;
    u.op32 = $urandom_range(1);
    u.mem_size = mem_size_e'($urandom_range(3));
    u.mem_unsigned = $urandom_range(1);
    u.src1_sel = SRC1_REG;
    u.src2_sel = src2_sel_e'($urandom_range(1));
    u.csr_imm = 0;
    r = $urandom_range(99);
    if (only_branches) r = 200;
    if (only_alu_dst) r = 300;
    if ((r < 100) && ($urandom_range(99) < fp_pct)) begin
      make_fp(u, last_rd);
    end else if (r < sys_pct) begin
      case ($urandom_range(
          3
      ))
        0: begin
          u.fu = FU_CSR;
          u.op.csr = csr_op_e'($urandom_range(3));
          u.serialize = 1;
          u.rd_valid = 1;
          u.rd = pick_reg(last_rd);
          u.rs1_valid = $urandom_range(1);
          u.rs1 = pick_reg(last_rd);
        end
        1: begin
          u.fu = FU_AMO;
          u.op.mem = mem_op_e'($urandom_range(12, 2));
          u.rd_valid = 1;
          u.rd = pick_reg(last_rd);
          u.rs1_valid = 1;
          u.rs1 = pick_reg(last_rd);
          u.rs2_valid = $urandom_range(1);
          u.rs2 = pick_reg(last_rd);
        end
        2: begin
          u.fu = FU_SYS;
          u.op.sys = sys_op_e'($urandom_range(7));
          u.serialize = 1;
        end
        default: begin
          u.fu = fu_e'($urandom_range(5));
          u.rd_valid = $urandom_range(1);
          u.rd = pick_reg(last_rd);
          u.rs1_valid = $urandom_range(1);
          u.rs1 = pick_reg(last_rd);
          u.exc.valid = 1;
          u.exc.code = exc_code_e'(2);
        end
      endcase
    end else if ((r < sys_pct + branch_pct) || (r == 200)) begin
      u.fu = FU_BRU;
      case ($urandom_range(
          9
      ))
        0: begin
          u.op.br = BR_JAL;
          u.rd_valid = $urandom_range(1);
          u.rd = 5'd1;
          u.src1_sel = SRC1_PC;
          u.pred_taken = ($urandom_range(9) != 0);
        end
        1: begin
          u.op.br = BR_JALR;
          u.rd_valid = $urandom_range(1);
          u.rd = 5'd1;
          u.rs1_valid = 1;
          u.rs1 = pick_reg(last_rd);
          u.pred_taken = ($urandom_range(9) != 0);
        end
        default: begin
          u.op.br = br_op_e'($urandom_range(5));
          u.rs1_valid = 1;
          u.rs1 = pick_reg(last_rd);
          u.rs2_valid = $urandom_range(3) != 0;
          u.rs2 = pick_reg(last_rd);
          u.pred_taken = ($urandom_range(2) == 0);
        end
      endcase
      if (only_branches) begin
        u.op.br = BR_BEQ;
        u.rd_valid = 0;
        u.pred_taken = 0;
      end
    end else begin
      int unsigned k;
      k = $urandom_range(99);
      if ((k < 55 + pair_bias / 3) || (r == 300)) u.fu = FU_ALU;
      else if (k < 72) u.fu = FU_LOAD;
      else if (k < 88) u.fu = FU_STORE;
      else if (k < 96) u.fu = FU_MUL;
      else u.fu = FU_DIV;
      case (u.fu)
        FU_ALU: begin
          u.op.alu = alu_op_e'($urandom_range(9));
          u.rd_valid = 1;
          u.rd = pick_reg(last_rd);
          if ($urandom_range(9) == 0) begin
            u.src1_sel = ($urandom_range(1) != 0) ? SRC1_PC : SRC1_ZERO;  // AUIPC, LUI
          end else begin
            u.rs1_valid = 1;
            u.rs1 = pick_reg(last_rd);
            u.rs2_valid = (u.src2_sel == SRC2_REG);
            u.rs2 = pick_reg(last_rd);
          end
        end
        FU_LOAD: begin
          u.op.mem = MEM_LOAD;
          u.rd_valid = 1;
          u.rd = pick_reg(last_rd);
          u.rs1_valid = 1;
          u.rs1 = pick_reg(last_rd);
        end
        FU_STORE: begin
          u.op.mem = MEM_STORE;
          u.rs1_valid = 1;
          u.rs1 = pick_reg(last_rd);
          u.rs2_valid = 1;
          u.rs2 = pick_reg(last_rd);
        end
        default: begin
          u.op.mdu = mdu_op_e'((u.fu == FU_DIV) ? $urandom_range(7, 4) : $urandom_range(3));
          u.rd_valid = 1;
          u.rd = pick_reg(last_rd);
          u.rs1_valid = 1;
          u.rs1 = pick_reg(last_rd);
          u.rs2_valid = 1;
          u.rs2 = pick_reg(last_rd);
        end
      endcase
      if (only_alu_dst && (u.rd == 0)) u.rd = 5'd3;
    end
    // Decode clears the valid bits of x0 operands and destinations (f0 is a register)
    if ((u.rd == 0) && !u.rd_fp) u.rd_valid = 0;
    if ((u.rs1 == 0) && !u.rs1_fp) u.rs1_valid = 0;
    if ((u.rs2 == 0) && !u.rs2_fp) u.rs2_valid = 0;
    if (!u.rd_valid) u.rd = ($urandom_range(3) == 0) ? areg_t'($urandom) : 5'd0;
    return u;
  endfunction

  // Detector-like pointers for a block, then corruption
  function void pointers(ref dec_uop_t b[$]);
    foreach (b[i]) begin
      b[i].mop_ptr = '0;
      if (tb_rename_rules::head_cand(b[i])) begin
        for (int j = i + 1; (j < b.size()) && (j <= i + 7); j++) begin
          bit l1;
          bit l2;
          int own;
          if (tb_rename_rules::reads(b[j], tb_rename_rules::rd_key(b[i]))) begin
            if (tb_rename_rules::tail_cand(
                    b[i], b[j], l1, l2, own
                ) && ($urandom_range(
                    9
                ) < 8)) begin
              int n_taken;
              n_taken = 0;
              for (int m = i + 1; m < j; m++) if (b[m].pred_taken) n_taken++;
              b[i].mop_ptr.valid = 1;
              b[i].mop_ptr.offset = 3'(j - i);
              b[i].mop_ptr.ctrl = (n_taken != 0);
            end
            break;
          end
          if (tb_rename_rules::writes(b[j], tb_rename_rules::rd_key(b[i]))) break;
        end
      end
      case ($urandom_range(
          19
      ))
        0: begin
          b[i].mop_ptr.valid = 1;
          b[i].mop_ptr.offset = 3'($urandom);
        end
        1: b[i].mop_ptr.ctrl = ~b[i].mop_ptr.ctrl;
        2: begin
          b[i].mop_ptr.offset = 3'($urandom);
        end
        3: begin
          if ($urandom_range(3) == 0) begin
            b[i].mop_ptr.valid = 0;
            b[i].mop_ptr.harmful = 1;
          end
        end
        default: ;
      endcase
    end
  endfunction

  // A head, 0 to 6 instructions between and a tail, with the head's pointer at the tail:
  // the instructions between are drawn so that each formation rule is met or broken
  // (a write of the head's destination, a consumer, a store and a later load, a
  // serializing instruction, a JALR, taken transfers, a write of the tail's own source).
  function void pattern(ref dec_uop_t b[$]);
    dec_uop_t h;
    dec_uop_t t;
    areg_t r;
    areg_t o;
    int unsigned k;
    int unsigned n_taken;
    r = areg_t'($urandom_range(7, 1));
    o = areg_t'($urandom_range(15, 8));
    h = make_int(0);
    h.fu = FU_ALU;
    h.op.alu = ALU_ADD;
    h.exc = '0;
    h.rd_valid = 1;
    h.rd = r;
    h.rs1_valid = 1;
    h.rs1 = areg_t'($urandom_range(31, 16));
    h.rs2_valid = 0;
    h.rs2 = 0;
    h.pred_taken = 0;
    h.serialize = 0;
    b.push_back(h);
    k = $urandom_range(6);
    n_taken = 0;
    for (int unsigned m = 0; m < k; m++) begin
      dec_uop_t u;
      u = make_int(0);
      u.exc = '0;
      u.serialize = 0;
      u.pred_taken = 0;
      u.fu = FU_ALU;
      u.op.alu = ALU_XOR;
      u.rd_valid = 1;
      u.rd = areg_t'($urandom_range(31, 16));
      u.rs1_valid = 1;
      u.rs1 = areg_t'($urandom_range(31, 16));
      u.rs2_valid = 0;
      u.rs2 = 0;
      case ($urandom_range(
          15
      ))
        0: u.rd = r;                       // breaks the link
        1, 2: u.rs1 = r;                   // consumer of the head
        3: u.rd = o;                       // writes the tail's own source
        4: begin                           // store
          u.fu = FU_STORE;
          u.op.mem = MEM_STORE;
          u.rd_valid = 0;
          u.rd = 0;
          u.rs2_valid = 1;
          u.rs2 = areg_t'($urandom_range(31, 16));
        end
        5: begin                           // load
          u.fu = FU_LOAD;
          u.op.mem = MEM_LOAD;
        end
        6: begin                           // serializing
          u.fu = ($urandom_range(1) != 0) ? FU_CSR : FU_AMO;
          u.serialize = (u.fu == FU_CSR);
        end
        7: begin                           // indirect jump
          u.fu = FU_BRU;
          u.op.br = BR_JALR;
          u.rd_valid = 0;
          u.rd = 0;
          u.pred_taken = 1;
        end
        8, 9: begin                        // conditional branch, taken or not
          u.fu = FU_BRU;
          u.op.br = BR_BNE;
          u.rd_valid = 0;
          u.rd = 0;
          u.rs2_valid = 1;
          u.rs2 = areg_t'($urandom_range(31, 16));
          u.pred_taken = $urandom_range(1);
        end
        10: begin                          // direct jump, taken
          u.fu = FU_BRU;
          u.op.br = BR_JAL;
          u.rd_valid = 0;
          u.rd = 0;
          u.rs1_valid = 0;
          u.rs1 = 0;
          u.pred_taken = 1;
        end
        11: u.pred_taken = ($urandom_range(3) == 0);  // a taken mark on a non-transfer
        default: ;
      endcase
      if (u.pred_taken) n_taken++;
      b.push_back(u);
    end
    t = make_int(0);
    t.exc = '0;
    t.serialize = 0;
    t.pred_taken = 0;
    t.rd_valid = 1;
    t.rd = areg_t'($urandom_range(31, 16));
    t.rs1_valid = 1;
    t.rs1 = r;
    t.rs2_valid = 1;
    t.rs2 = ($urandom_range(4) == 0) ? r : o;
    case ($urandom_range(
        3
    ))
      0: begin
        t.fu = FU_STORE;
        t.op.mem = MEM_STORE;
        t.rd_valid = 0;
        t.rd = 0;
      end
      1: begin
        t.fu = FU_BRU;
        t.op.br = BR_BLT;
        t.rd_valid = 0;
        t.rd = 0;
      end
      default: begin
        t.fu = FU_ALU;
        t.op.alu = ALU_SUB;
        if ($urandom_range(1) != 0) begin
          t.rs1 = o;
          t.rs2 = r;
        end
      end
    endcase
    if ($urandom_range(9) == 0) t.exc.valid = 1;
    b.push_back(t);
    h.mop_ptr = '0;
    h.mop_ptr.valid = 1;
    h.mop_ptr.offset = 3'(k + 1);
    h.mop_ptr.ctrl = ($urandom_range(4) == 0) ? ($urandom_range(1) != 0) : (n_taken != 0);
    b[b.size()-k-2].mop_ptr = h.mop_ptr;
  endfunction

  // The FP form of the pattern: an FMA head (two or three sources), 0 to 6 instructions
  // between (FP writes and reads of the head's register, the integer register of the same
  // number, a write of the tail's own source, stores and loads, serializing instructions,
  // transfers) and an FMA tail whose operands a, b, c take the head's result or own
  // registers, one, two or none of them, so that the source-field rule is met or broken.
  function void pattern_fp(ref dec_uop_t b[$]);
    dec_uop_t h;
    dec_uop_t t;
    areg_t r;
    areg_t o;
    int unsigned k;
    int unsigned n_taken;
    r = areg_t'($urandom_range(7, 0));
    o = areg_t'($urandom_range(15, 8));
    h = make(0);
    h.exc = '0;
    make_fp(h, 0);
    h.fu = FU_FMA;
    h.op.fp = FP_ADD;
    h.rd_fp = 1;
    h.rd_valid = 1;
    h.rd = r;
    h.rs1_valid = 1;
    h.rs1_fp = 1;
    h.rs1 = areg_t'($urandom_range(31, 16));
    h.rs2_valid = 1;
    h.rs2_fp = 1;
    h.rs2 = areg_t'($urandom_range(31, 16));
    h.rs3_valid = ($urandom_range(3) == 0);
    h.rs3 = areg_t'($urandom_range(31, 16));
    if (h.rs3_valid) h.op.fp = FP_MADD;
    h.pred_taken = 0;
    h.serialize = 0;
    b.push_back(h);
    k = $urandom_range(6);
    n_taken = 0;
    for (int unsigned m = 0; m < k; m++) begin
      dec_uop_t u;
      u = make(0);
      u.exc = '0;
      u.serialize = 0;
      u.pred_taken = 0;
      make_fp(u, 0);
      u.fu = FU_FMA;
      u.op.fp = FP_MUL;
      u.rd_fp = 1;
      u.rd_valid = 1;
      u.rd = areg_t'($urandom_range(31, 16));
      u.rs1_valid = 1;
      u.rs1_fp = 1;
      u.rs1 = areg_t'($urandom_range(31, 16));
      u.rs2_valid = 1;
      u.rs2_fp = 1;
      u.rs2 = areg_t'($urandom_range(31, 16));
      u.rs3_valid = 0;
      case ($urandom_range(
          13
      ))
        0: u.rd = r;                       // breaks the link
        1: u.rs2 = r;                      // consumer of the head
        2: u.rd = o;                       // writes the tail's own source
        3: begin                           // integer ALU on x<r>: neither writes nor reads f<r>
          u = make_int(0);
          u.exc = '0;
          u.serialize = 0;
          u.pred_taken = 0;
          u.fu = FU_ALU;
          u.op.alu = ALU_ADD;
          u.rd_valid = (r != 0);
          u.rd = r;
          u.rs1_valid = (r != 0);
          u.rs1 = r;
          u.rs2_valid = 0;
          u.rs2 = 0;
        end
        4: begin                           // FP store of the head's result
          u.fu = FU_STORE;
          u.op.mem = MEM_STORE;
          u.rd_valid = 0;
          u.rd_fp = 0;
          u.rd = 0;
          u.rs1_fp = 0;
          u.rs1 = areg_t'($urandom_range(31, 16));
          u.rs2 = r;
        end
        5: begin                           // FP load
          u.fu = FU_LOAD;
          u.op.mem = MEM_LOAD;
          u.rs1_fp = 0;
          u.rs2_valid = 0;
          u.rs2_fp = 0;
          u.rs2 = 0;
        end
        6: begin                           // serializing
          u = make_int(0);
          u.exc = '0;
          u.fu = FU_CSR;
          u.serialize = 1;
          u.pred_taken = 0;
        end
        7: begin                           // FP compare writing x<o>: not f<o>
          u.fu = FU_FMISC;
          u.op.fp = FP_LT;
          u.rd_fp = 0;
          u.rd = o;
        end
        8, 9: begin                        // conditional branch, taken or not
          u = make_int(0);
          u.exc = '0;
          u.serialize = 0;
          u.fu = FU_BRU;
          u.op.br = BR_BNE;
          u.rd_valid = 0;
          u.rd = 0;
          u.rs1_valid = 1;
          u.rs1 = areg_t'($urandom_range(31, 16));
          u.rs2_valid = 0;
          u.rs2 = 0;
          u.pred_taken = $urandom_range(1);
        end
        default: ;
      endcase
      if (u.pred_taken) n_taken++;
      b.push_back(u);
    end
    t = make(0);
    t.exc = '0;
    make_fp(t, 0);
    t.fu = FU_FMA;
    t.op.fp = FP_SUB;
    t.serialize = 0;
    t.pred_taken = 0;
    t.rd_fp = 1;
    t.rd_valid = 1;
    t.rd = areg_t'($urandom_range(31, 16));
    t.rs1_valid = 1;
    t.rs1_fp = 1;
    t.rs1 = r;
    t.rs2_valid = 1;
    t.rs2_fp = 1;
    t.rs2 = ($urandom_range(4) == 0) ? r : o;
    t.rs3_valid = ($urandom_range(2) == 0);
    t.rs3 = ($urandom_range(2) == 0) ? r : ($urandom_range(1) != 0) ? o : 5'd15 - o + 5'd8;
    if (t.rs3_valid) t.op.fp = FP_NMSUB;
    if ($urandom_range(3) == 0) begin
      t.rs1 = t.rs2;
      t.rs2 = r;
    end
    if ($urandom_range(15) == 0) t.fu = FU_FMISC;  // not an FMA: never a tail
    if ($urandom_range(9) == 0) t.exc.valid = 1;
    b.push_back(t);
    h.mop_ptr = '0;
    h.mop_ptr.valid = 1;
    h.mop_ptr.offset = 3'(k + 1);
    h.mop_ptr.ctrl = ($urandom_range(4) == 0) ? ($urandom_range(1) != 0) : (n_taken != 0);
    b[b.size()-k-2].mop_ptr = h.mop_ptr;
  endfunction

  function void refill();
    dec_uop_t b[$];
    areg_t last_rd;
    if (($urandom_range(99) < pattern_pct) && ($urandom_range(99) < fp_pct)) begin
      pattern_fp(b);
      foreach (b[i]) q.push_back(b[i]);
      return;
    end
    if ($urandom_range(99) < pattern_pct) begin
      pattern(b);
      foreach (b[i]) q.push_back(b[i]);
      return;
    end
    last_rd = 0;
    last_frd = areg_t'($urandom_range(6, 0));
    for (int i = 0; i < 16; i++) begin
      dec_uop_t u;
      u = make(last_rd);
      if (u.rd_valid && !u.rd_fp) last_rd = u.rd;
      if (u.rd_valid && u.rd_fp) last_frd = u.rd;
      b.push_back(u);
    end
    pointers(b);
    foreach (b[i]) q.push_back(b[i]);
  endfunction

  function dec_uop_t pop();
    if (q.size() == 0) refill();
    return q.pop_front();
  endfunction

  function dec_uop_t peek(int unsigned k);
    while (q.size() <= k) refill();
    return q[k];
  endfunction

  function void clear();
    q.delete();
  endfunction

endclass
