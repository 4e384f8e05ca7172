// wh_decode_insn: decoder of one 32-bit RV64IMAFD, Zicsr, Zifencei or privileged
// instruction.
//
// Function: the operation fields of dec_uop_t (functional-unit class, operation,
//   operand selects, immediate, memory size, W form, CSR immediate form, serialize, FP
//   format, static rounding mode, FP dirty) and which of the rd, rs1, rs2 and rs3 fields
//   the instruction uses and in which register class, after the decode table of the
//   decode chapter. illegal_o is set for every encoding that the table does not list
//   (reserved function fields, reserved FP formats and static rounding modes, other major
//   opcodes, bits 1:0 not 11); the fields are then those of an instruction that executes
//   nothing. Rules on state (mstatus.FS, frm for a DYN rounding mode, privilege) are
//   applied by wh_decode_slot from is_fp and rm_dyn.
// Latency: combinational.
// Handshakes: none.
module wh_decode_insn (
  // Instruction
  input  wh_isa_pkg::insn_t           insn_i,
  // Decoded fields
  output wh_decode_pkg::dec_fields_t  fields_o,
  output logic                        illegal_o
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_decode_pkg::*;

  // ---------------------------------------------------------------------------
  // Instruction fields and immediates
  // ---------------------------------------------------------------------------
  opcode_e opcode;  // may hold a value that is not an enumerator (illegal opcodes)
  logic [2:0] funct3;
  logic [6:0] funct7;
  amo_funct5_e funct5;
  areg_t rd;
  areg_t rs2;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;

  always_comb begin : p_fields
    opcode = opcode_e'(insn_i[6:0]);
    funct3 = insn_i[14:12];
    funct7 = insn_i[31:25];
    funct5 = amo_funct5_e'(insn_i[31:27]);
    rd = insn_i[11:7];
    rs2 = insn_i[24:20];
    imm_i = {{20{insn_i[31]}}, insn_i[31:20]};
    imm_s = {{20{insn_i[31]}}, insn_i[31:25], insn_i[11:7]};
    imm_b = {{19{insn_i[31]}}, insn_i[31], insn_i[7], insn_i[30:25], insn_i[11:8], 1'b0};
    imm_u = {insn_i[31:12], 12'b0};
    imm_j = {{11{insn_i[31]}}, insn_i[31], insn_i[19:12], insn_i[20], insn_i[30:21], 1'b0};
  end

  // Fields of an instruction that executes nothing
  localparam dec_fields_t NO_OP_FIELDS = '{
      fu: FU_SYS,
      op: '0,
      op32: 1'b0,
      mem_size: MEM_SIZE_B,
      mem_unsigned: 1'b0,
      src1_sel: SRC1_REG,
      src2_sel: SRC2_REG,
      imm: '0,
      csr_imm: 1'b0,
      rd_used: 1'b0,
      rs1_used: 1'b0,
      rs2_used: 1'b0,
      rs3_used: 1'b0,
      rd_fp: 1'b0,
      rs1_fp: 1'b0,
      rs2_fp: 1'b0,
      is_fp: 1'b0,
      rm_dyn: 1'b0,
      fp_fmt: FP_FMT_S,
      fp_rm: '0,
      fp_dirty: 1'b0,
      serialize: 1'b0
  };

  // ---------------------------------------------------------------------------
  // Integer computational instructions: OP-IMM, OP-IMM-32, OP, OP-32
  // ---------------------------------------------------------------------------
  alu_op_e op_imm_alu;
  logic op_imm_legal;
  alu_op_e op_imm32_alu;
  logic op_imm32_legal;
  logic [31:0] op_imm_imm;
  logic [31:0] op_imm32_imm;

  always_comb begin : p_op_imm
    op_imm_alu = ALU_ADD;
    op_imm_legal = 1'b1;
    op_imm_imm = imm_i;
    case (funct3)
      3'b000: op_imm_alu = ALU_ADD;
      3'b010: op_imm_alu = ALU_SLT;
      3'b011: op_imm_alu = ALU_SLTU;
      3'b100: op_imm_alu = ALU_XOR;
      3'b110: op_imm_alu = ALU_OR;
      3'b111: op_imm_alu = ALU_AND;
      3'b001: begin
        op_imm_alu = ALU_SLL;
        op_imm_legal = (insn_i[31:26] == 6'b000000);
        op_imm_imm = {26'b0, insn_i[25:20]};
      end
      default: begin  // 101
        op_imm_alu = insn_i[30] ? ALU_SRA : ALU_SRL;
        op_imm_legal = (insn_i[31:26] == 6'b000000) || (insn_i[31:26] == 6'b010000);
        op_imm_imm = {26'b0, insn_i[25:20]};
      end
    endcase
  end

  always_comb begin : p_op_imm32
    op_imm32_alu = ALU_ADD;
    op_imm32_legal = 1'b0;
    op_imm32_imm = imm_i;
    case (funct3)
      3'b000: op_imm32_legal = 1'b1;
      3'b001: begin
        op_imm32_alu = ALU_SLL;
        op_imm32_legal = (funct7 == 7'b0000000);
        op_imm32_imm = {27'b0, insn_i[24:20]};
      end
      3'b101: begin
        op_imm32_alu = insn_i[30] ? ALU_SRA : ALU_SRL;
        op_imm32_legal = (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
        op_imm32_imm = {27'b0, insn_i[24:20]};
      end
      default: op_imm32_legal = 1'b0;
    endcase
  end

  // OP and OP-32: fu, operation and legality from funct7 and funct3
  fu_e op_fu;
  uop_op_u op_op;
  logic op_legal;
  fu_e op32_fu;
  uop_op_u op32_op;
  logic op32_legal;

  always_comb begin : p_op
    op_fu = FU_ALU;
    op_op = '0;
    op_legal = 1'b1;
    case (funct7)
      7'b0000000: begin
        case (funct3)
          3'b000: op_op.alu = ALU_ADD;
          3'b001: op_op.alu = ALU_SLL;
          3'b010: op_op.alu = ALU_SLT;
          3'b011: op_op.alu = ALU_SLTU;
          3'b100: op_op.alu = ALU_XOR;
          3'b101: op_op.alu = ALU_SRL;
          3'b110: op_op.alu = ALU_OR;
          default: op_op.alu = ALU_AND;
        endcase
      end
      7'b0100000: begin
        op_op.alu = (funct3 == 3'b000) ? ALU_SUB : ALU_SRA;
        op_legal = (funct3 == 3'b000) || (funct3 == 3'b101);
      end
      7'b0000001: begin
        op_fu = funct3[2] ? FU_DIV : FU_MUL;
        case (funct3)
          3'b000: op_op.mdu = MDU_MUL;
          3'b001: op_op.mdu = MDU_MULH;
          3'b010: op_op.mdu = MDU_MULHSU;
          3'b011: op_op.mdu = MDU_MULHU;
          3'b100: op_op.mdu = MDU_DIV;
          3'b101: op_op.mdu = MDU_DIVU;
          3'b110: op_op.mdu = MDU_REM;
          default: op_op.mdu = MDU_REMU;
        endcase
      end
      default: op_legal = 1'b0;
    endcase
  end

  always_comb begin : p_op32
    op32_fu = FU_ALU;
    op32_op = '0;
    op32_legal = 1'b0;
    case (funct7)
      7'b0000000: begin
        op32_legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
        case (funct3)
          3'b001: op32_op.alu = ALU_SLL;
          3'b101: op32_op.alu = ALU_SRL;
          default: op32_op.alu = ALU_ADD;
        endcase
      end
      7'b0100000: begin
        op32_legal = (funct3 == 3'b000) || (funct3 == 3'b101);
        op32_op.alu = (funct3 == 3'b000) ? ALU_SUB : ALU_SRA;
      end
      7'b0000001: begin
        op32_fu = funct3[2] ? FU_DIV : FU_MUL;
        op32_legal = (funct3 == 3'b000) || funct3[2];
        case (funct3)
          3'b100: op32_op.mdu = MDU_DIV;
          3'b101: op32_op.mdu = MDU_DIVU;
          3'b110: op32_op.mdu = MDU_REM;
          3'b111: op32_op.mdu = MDU_REMU;
          default: op32_op.mdu = MDU_MUL;
        endcase
      end
      default: op32_legal = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Atomics
  // ---------------------------------------------------------------------------
  mem_op_e amo_op;
  logic amo_legal;

  always_comb begin : p_amo
    amo_op = MEM_AMO_ADD;
    amo_legal = (funct3 == 3'b010) || (funct3 == 3'b011);
    case (funct5)
      AMO5_ADD: amo_op = MEM_AMO_ADD;
      AMO5_SWAP: amo_op = MEM_AMO_SWAP;
      AMO5_LR: begin
        amo_op = MEM_LR;
        amo_legal = amo_legal && (rs2 == 5'd0);
      end
      AMO5_SC: amo_op = MEM_SC;
      AMO5_XOR: amo_op = MEM_AMO_XOR;
      AMO5_OR: amo_op = MEM_AMO_OR;
      AMO5_AND: amo_op = MEM_AMO_AND;
      AMO5_MIN: amo_op = MEM_AMO_MIN;
      AMO5_MAX: amo_op = MEM_AMO_MAX;
      AMO5_MINU: amo_op = MEM_AMO_MINU;
      AMO5_MAXU: amo_op = MEM_AMO_MAXU;
      default: amo_legal = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // SYSTEM with funct3 = 000: exact encodings
  // ---------------------------------------------------------------------------
  logic priv_legal;
  logic priv_sfence;
  sys_op_e priv_op;

  always_comb begin : p_priv
    priv_legal = 1'b1;
    priv_sfence = 1'b0;
    priv_op = SYS_ECALL;
    if (insn_i == INSN_ECALL) begin
      priv_op = SYS_ECALL;
    end else if (insn_i == INSN_EBREAK) begin
      priv_op = SYS_EBREAK;
    end else if (insn_i == INSN_MRET) begin
      priv_op = SYS_MRET;
    end else if (insn_i == INSN_SRET) begin
      priv_op = SYS_SRET;
    end else if (insn_i == INSN_DRET) begin
      priv_op = SYS_DRET;
    end else if (insn_i == INSN_WFI) begin
      priv_op = SYS_WFI;
    end else if ((funct7 == F7_SFENCE_VMA) && (rd == 5'd0) && (funct3 == F3_PRIV)) begin
      priv_sfence = 1'b1;
    end else begin
      priv_legal = 1'b0;
    end
  end


  // ---------------------------------------------------------------------------
  // F and D: OP-FP, the R4 forms (FMADD .. FNMADD), LOAD-FP, STORE-FP
  // ---------------------------------------------------------------------------
  localparam logic [4:0] F5_FADD = 5'b00000;
  localparam logic [4:0] F5_FSUB = 5'b00001;
  localparam logic [4:0] F5_FMUL = 5'b00010;
  localparam logic [4:0] F5_FDIV = 5'b00011;
  localparam logic [4:0] F5_FSGNJ = 5'b00100;
  localparam logic [4:0] F5_FMINMAX = 5'b00101;
  localparam logic [4:0] F5_FCVT_FF = 5'b01000;
  localparam logic [4:0] F5_FSQRT = 5'b01011;
  localparam logic [4:0] F5_FCMP = 5'b10100;
  localparam logic [4:0] F5_FCVT_XF = 5'b11000;
  localparam logic [4:0] F5_FCVT_FX = 5'b11010;
  localparam logic [4:0] F5_FMV_XF = 5'b11100;
  localparam logic [4:0] F5_FMV_FX = 5'b11110;

  logic [4:0] fp_funct5;
  logic [1:0] fp_fmt_field;
  logic fmt_ok;  // fmt S or D (10 is H, 11 is Q: not implemented)
  logic rm_ok;  // the rm field is not a reserved value (5, 6)

  assign fp_funct5 = insn_i[31:27];
  assign fp_fmt_field = insn_i[26:25];
  assign fmt_ok = !fp_fmt_field[1];
  assign rm_ok = (funct3 != 3'd5) && (funct3 != 3'd6);

  // OP-FP by funct5. fp_uses_rm: funct3 is a rounding mode (checked against the reserved
  // values); otherwise it is a function field. fp_two_src: rs2 is an FP source.
  dec_fields_t op_fp_f;
  logic op_fp_legal;

  always_comb begin : p_op_fp
    logic fp_uses_rm;
    logic fp_two_src;
    logic fn_legal;
    op_fp_f = NO_OP_FIELDS;
    op_fp_f.is_fp = 1'b1;
    op_fp_f.fp_fmt = uop_fp_fmt_e'({1'b0, fp_fmt_field[0]});
    op_fp_f.fp_dirty = 1'b1;
    op_fp_f.rd_used = 1'b1;
    op_fp_f.rs1_used = 1'b1;
    op_fp_f.rd_fp = 1'b1;
    op_fp_f.rs1_fp = 1'b1;
    fp_uses_rm = 1'b0;
    fp_two_src = 1'b0;
    fn_legal = 1'b1;
    case (fp_funct5)
      F5_FADD, F5_FSUB, F5_FMUL, F5_FDIV: begin
        op_fp_f.fu = (fp_funct5 == F5_FDIV) ? FU_FDIV : FU_FMA;
        case (fp_funct5[1:0])
          2'b00: op_fp_f.op.fp = FP_ADD;
          2'b01: op_fp_f.op.fp = FP_SUB;
          2'b10: op_fp_f.op.fp = FP_MUL;
          default: op_fp_f.op.fp = FP_DIV;
        endcase
        fp_uses_rm = 1'b1;
        fp_two_src = 1'b1;
      end
      F5_FSQRT: begin
        op_fp_f.fu = FU_FDIV;
        op_fp_f.op.fp = FP_SQRT;
        fp_uses_rm = 1'b1;
        fn_legal = (rs2 == 5'd0);
      end
      F5_FSGNJ: begin
        op_fp_f.fu = FU_FMISC;
        case (funct3)
          3'b000: op_fp_f.op.fp = FP_SGNJ;
          3'b001: op_fp_f.op.fp = FP_SGNJN;
          default: op_fp_f.op.fp = FP_SGNJX;
        endcase
        fp_two_src = 1'b1;
        fn_legal = (funct3 <= 3'b010);
      end
      F5_FMINMAX: begin
        op_fp_f.fu = FU_FMISC;
        op_fp_f.op.fp = funct3[0] ? FP_MAX : FP_MIN;
        fp_two_src = 1'b1;
        fn_legal = (funct3[2:1] == 2'b00);
      end
      F5_FCVT_FF: begin
        // FCVT.S.D (fmt S, rs2 = 1) and FCVT.D.S (fmt D, rs2 = 0); fmt is the result's
        op_fp_f.fu = FU_FCVT;
        op_fp_f.op.fp = FP_CVT_F_F;
        fp_uses_rm = 1'b1;
        fn_legal = (rs2 == {4'b0000, !fp_fmt_field[0]});
      end
      F5_FCMP: begin
        op_fp_f.fu = FU_FMISC;
        case (funct3)
          3'b010: op_fp_f.op.fp = FP_EQ;
          3'b001: op_fp_f.op.fp = FP_LT;
          default: op_fp_f.op.fp = FP_LE;
        endcase
        op_fp_f.rd_fp = 1'b0;
        fp_two_src = 1'b1;
        fn_legal = (funct3 <= 3'b010);
      end
      F5_FCVT_XF, F5_FCVT_FX: begin
        // The integer format W, WU, L, LU is rs2[1:0]
        op_fp_f.fu = FU_FCVT;
        op_fp_f.op.fp = (fp_funct5 == F5_FCVT_XF) ? FP_CVT_X_F : FP_CVT_F_X;
        op_fp_f.rd_fp = (fp_funct5 == F5_FCVT_FX);
        op_fp_f.rs1_fp = (fp_funct5 == F5_FCVT_XF);
        fp_uses_rm = 1'b1;
        fn_legal = (rs2[4:2] == 3'b000);
      end
      F5_FMV_XF: begin
        // FMV.X.W / FMV.X.D (funct3 000) and FCLASS (001): integer result, no flag
        op_fp_f.fu = FU_FMISC;
        op_fp_f.op.fp = funct3[0] ? FP_CLASS : FP_MV_X_F;
        op_fp_f.rd_fp = 1'b0;
        op_fp_f.fp_dirty = 1'b0;
        fn_legal = (funct3[2:1] == 2'b00) && (rs2 == 5'd0);
      end
      F5_FMV_FX: begin
        op_fp_f.fu = FU_FMISC;
        op_fp_f.op.fp = FP_MV_F_X;
        op_fp_f.rs1_fp = 1'b0;
        fn_legal = (funct3 == 3'b000) && (rs2 == 5'd0);
      end
      default: fn_legal = 1'b0;
    endcase
    op_fp_f.rs2_used = fp_two_src;
    op_fp_f.rs2_fp = fp_two_src;
    if (fp_uses_rm) begin
      op_fp_f.rm_dyn = (funct3 == RM_FIELD_DYN);
      op_fp_f.fp_rm = funct3;
    end
    op_fp_legal = fmt_ok && fn_legal && (rm_ok || !fp_uses_rm);
  end

  // R4 forms: rd = +-(rs1 * rs2) +- rs3, one rounding
  dec_fields_t r4_f;

  always_comb begin : p_r4
    r4_f = NO_OP_FIELDS;
    r4_f.fu = FU_FMA;
    // Opcode bits 3:2 tell the four R4 opcodes (MADD, MSUB, NMSUB, NMADD) apart
    case (insn_i[3:2])
      2'b00: r4_f.op.fp = FP_MADD;
      2'b01: r4_f.op.fp = FP_MSUB;
      2'b10: r4_f.op.fp = FP_NMSUB;
      default: r4_f.op.fp = FP_NMADD;
    endcase
    r4_f.rd_used = 1'b1;
    r4_f.rs1_used = 1'b1;
    r4_f.rs2_used = 1'b1;
    r4_f.rs3_used = 1'b1;
    r4_f.rd_fp = 1'b1;
    r4_f.rs1_fp = 1'b1;
    r4_f.rs2_fp = 1'b1;
    r4_f.is_fp = 1'b1;
    r4_f.rm_dyn = (funct3 == RM_FIELD_DYN);
    r4_f.fp_fmt = uop_fp_fmt_e'({1'b0, fp_fmt_field[0]});
    r4_f.fp_rm = funct3;
    r4_f.fp_dirty = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Major opcode
  // ---------------------------------------------------------------------------
  dec_fields_t f;
  logic legal;

  always_comb begin : p_decode
    f = NO_OP_FIELDS;
    legal = 1'b1;
    case (opcode)
      OPC_LUI: begin
        f.fu = FU_ALU;
        f.op.alu = ALU_ADD;
        f.src1_sel = SRC1_ZERO;
        f.src2_sel = SRC2_IMM;
        f.imm = imm_u;
        f.rd_used = 1'b1;
      end
      OPC_AUIPC: begin
        f.fu = FU_ALU;
        f.op.alu = ALU_ADD;
        f.src1_sel = SRC1_PC;
        f.src2_sel = SRC2_IMM;
        f.imm = imm_u;
        f.rd_used = 1'b1;
      end
      OPC_OP_IMM: begin
        f.fu = FU_ALU;
        f.op.alu = op_imm_alu;
        f.src2_sel = SRC2_IMM;
        f.imm = op_imm_imm;
        f.rd_used = 1'b1;
        f.rs1_used = 1'b1;
        legal = op_imm_legal;
      end
      OPC_OP_IMM32: begin
        f.fu = FU_ALU;
        f.op.alu = op_imm32_alu;
        f.op32 = 1'b1;
        f.src2_sel = SRC2_IMM;
        f.imm = op_imm32_imm;
        f.rd_used = 1'b1;
        f.rs1_used = 1'b1;
        legal = op_imm32_legal;
      end
      OPC_OP: begin
        f.fu = op_fu;
        f.op = op_op;
        f.rd_used = 1'b1;
        f.rs1_used = 1'b1;
        f.rs2_used = 1'b1;
        legal = op_legal;
      end
      OPC_OP32: begin
        f.fu = op32_fu;
        f.op = op32_op;
        f.op32 = 1'b1;
        f.rd_used = 1'b1;
        f.rs1_used = 1'b1;
        f.rs2_used = 1'b1;
        legal = op32_legal;
      end
      OPC_JAL: begin
        f.fu = FU_BRU;
        f.op.br = BR_JAL;
        f.src1_sel = SRC1_PC;
        f.src2_sel = SRC2_IMM;
        f.imm = imm_j;
        f.rd_used = 1'b1;
      end
      OPC_JALR: begin
        f.fu = FU_BRU;
        f.op.br = BR_JALR;
        f.src2_sel = SRC2_IMM;
        f.imm = imm_i;
        f.rd_used = 1'b1;
        f.rs1_used = 1'b1;
        legal = (funct3 == 3'b000);
      end
      OPC_BRANCH: begin
        f.fu = FU_BRU;
        f.imm = imm_b;
        f.rs1_used = 1'b1;
        f.rs2_used = 1'b1;
        case (funct3)
          F3_BEQ: f.op.br = BR_BEQ;
          F3_BNE: f.op.br = BR_BNE;
          F3_BLT: f.op.br = BR_BLT;
          F3_BGE: f.op.br = BR_BGE;
          F3_BLTU: f.op.br = BR_BLTU;
          F3_BGEU: f.op.br = BR_BGEU;
          default: legal = 1'b0;
        endcase
      end
      OPC_LOAD: begin
        f.fu = FU_LOAD;
        f.op.mem = MEM_LOAD;
        f.src2_sel = SRC2_IMM;
        f.imm = imm_i;
        f.mem_size = mem_size_e'(funct3[1:0]);
        f.mem_unsigned = funct3[2];
        f.rd_used = 1'b1;
        f.rs1_used = 1'b1;
        legal = (funct3 != 3'b111);
      end
      OPC_STORE: begin
        f.fu = FU_STORE;
        f.op.mem = MEM_STORE;
        f.src2_sel = SRC2_IMM;
        f.imm = imm_s;
        f.mem_size = mem_size_e'(funct3[1:0]);
        f.rs1_used = 1'b1;
        f.rs2_used = 1'b1;
        legal = !funct3[2];
      end
      OPC_AMO: begin
        f.fu = FU_AMO;
        f.op.mem = amo_op;
        f.mem_size = mem_size_e'(funct3[1:0]);
        f.rd_used = 1'b1;
        f.rs1_used = 1'b1;
        f.rs2_used = (amo_op != MEM_LR);
        f.serialize = 1'b1;
        legal = amo_legal;
      end
      OPC_MISC_MEM: begin
        f.fu = FU_SYS;
        f.op.sys = funct3[0] ? SYS_FENCE_I : SYS_FENCE;
        f.serialize = 1'b1;
        legal = (funct3[2:1] == 2'b00);
      end
      OPC_SYSTEM: begin
        f.serialize = 1'b1;
        if (funct3 == F3_PRIV) begin
          legal = priv_legal;
          if (priv_sfence) begin
            f.fu = FU_CSR;
            f.op.csr = CSR_OP_SFENCE_VMA;
            f.rs1_used = 1'b1;
            f.rs2_used = 1'b1;
          end else begin
            f.fu = FU_SYS;
            f.op.sys = priv_op;
          end
        end else begin
          f.fu = FU_CSR;
          f.src2_sel = SRC2_IMM;
          f.imm = {20'b0, insn_i[31:20]};
          f.csr_imm = funct3[2];
          f.rd_used = 1'b1;
          f.rs1_used = !funct3[2];
          case (funct3[1:0])
            2'b01: f.op.csr = CSR_OP_RW;
            2'b10: f.op.csr = CSR_OP_RS;
            2'b11: f.op.csr = CSR_OP_RC;
            default: legal = 1'b0;  // funct3 = 100
          endcase
        end
      end
      OPC_LOAD_FP: begin
        // FLW, FLD (the other widths are vector loads: not implemented)
        f.fu = FU_LOAD;
        f.op.mem = MEM_LOAD;
        f.src2_sel = SRC2_IMM;
        f.imm = imm_i;
        f.mem_size = mem_size_e'(funct3[1:0]);
        f.rd_used = 1'b1;
        f.rs1_used = 1'b1;
        f.rd_fp = 1'b1;
        f.is_fp = 1'b1;
        f.fp_fmt = funct3[0] ? FP_FMT_D : FP_FMT_S;
        f.fp_dirty = 1'b1;
        legal = (funct3 == 3'b010) || (funct3 == 3'b011);
      end
      OPC_STORE_FP: begin
        // FSW, FSD: integer base in rs1, FP data in rs2
        f.fu = FU_STORE;
        f.op.mem = MEM_STORE;
        f.src2_sel = SRC2_IMM;
        f.imm = imm_s;
        f.mem_size = mem_size_e'(funct3[1:0]);
        f.rs1_used = 1'b1;
        f.rs2_used = 1'b1;
        f.rs2_fp = 1'b1;
        f.is_fp = 1'b1;
        f.fp_fmt = funct3[0] ? FP_FMT_D : FP_FMT_S;
        legal = (funct3 == 3'b010) || (funct3 == 3'b011);
      end
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        f = r4_f;
        legal = fmt_ok && rm_ok;
      end
      OPC_OP_FP: begin
        f = op_fp_f;
        legal = op_fp_legal;
      end
      default: legal = 1'b0;
    endcase
  end

  assign fields_o = legal ? f : NO_OP_FIELDS;
  assign illegal_o = !legal;

endmodule
