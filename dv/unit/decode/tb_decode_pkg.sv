// tb_decode_pkg: decode table of the decode-unit benches, written from the RISC-V
// unprivileged manual (RV64I, M, A, F, D, Zicsr, Zifencei, the C listings) and the privileged
// manual (ECALL, EBREAK, MRET, SRET, WFI, SFENCE.VMA; DRET from the debug
// specification), and the output conventions of the decode chapter.
//
// 32-bit instructions are rows of mask/match values with their output fields (the style
// of the manual's opcode listings); an encoding that matches no row is illegal, and two
// matching rows are a table error. Compressed parcels are expanded by tb_rvc_expand,
// which computes each immediate's value from the manual's bit positions and assembles
// the 32-bit instruction from that value. expect_uop gives the dec_uop_t the decoder
// must produce for a fetch slot, given mstatus.FS and frm (F and D instructions are
// illegal with FS Off; a reserved static rm, or DYN with frm 5 to 7, is illegal; DYN takes
// frm). The random helpers step a caller-owned splitmix64 state so that stimulus depends
// only on the fixed seeds.
package tb_decode_pkg;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // ---------------------------------------------------------------------------
  // Random numbers and the verdict
  // ---------------------------------------------------------------------------
  function automatic longint unsigned rng_next(ref longint unsigned state);
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int unsigned rng_range(ref longint unsigned state, input int unsigned lo,
                                            input int unsigned hi);
    return lo + int'(rng_next(state) % (64'(hi) - 64'(lo) + 64'd1));
  endfunction

  function automatic bit rng_chance(ref longint unsigned state, input int unsigned pct);
    return (rng_next(state) % 100) < 64'(pct);
  endfunction

  function automatic void tb_fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1);
  endfunction

  // ---------------------------------------------------------------------------
  // 32-bit decode table
  // ---------------------------------------------------------------------------
  typedef enum {
    IMM_NONE,
    IMM_I,
    IMM_S,
    IMM_B,
    IMM_U,
    IMM_J,
    IMM_SHAMT6,
    IMM_SHAMT5,
    IMM_CSR
  } imm_kind_e;

  typedef struct {
    string name;
    bit [31:0] mask;
    bit [31:0] match;
    fu_e fu;
    bit [4:0] op;
    bit use_rd;
    bit use_rs1;
    bit use_rs2;
    imm_kind_e imm;
    src1_sel_e src1;
    src2_sel_e src2;
    bit op32;
    mem_size_e msize;
    bit munsigned;
    bit serialize;
    bit csr_imm;
    bit use_rs3;
    bit rd_fp;
    bit rs1_fp;
    bit rs2_fp;
    bit is_fp;    // F or D instruction
    bit has_rm;   // funct3 is a rounding mode
    bit fmt_d;    // fp_fmt D
    bit dirty;    // fp_dirty
  } row_t;

  row_t rows[$];

  // regs: letters d, 1, 2 for integer rd, rs1, rs2 and D, A, B, C for FP rd, rs1, rs2,
  // rs3; flags: w (W form), u (unsigned load), s (serialize), c (CSR immediate form),
  // f (F or D instruction), r (rm field), e (format D), y (fp_dirty)
  // The row of one instruction; a function of its arguments only, kept out of line: the
  // table is built in each inlined copy of lookup (Verilator inlines functions by default).
  function automatic row_t make_row(string name, bit [31:0] mask, bit [31:0] match, fu_e fu,
                                    bit [4:0] op, string regs, imm_kind_e imm, src1_sel_e src1,
                                    src2_sel_e src2, mem_size_e msize, string flags);
    /*verilator no_inline_task*/
    row_t r;
    r.name = name;
    r.mask = mask;
    r.match = match;
    r.fu = fu;
    r.op = op;
    r.use_rd = 0;
    r.use_rs1 = 0;
    r.use_rs2 = 0;
    r.use_rs3 = 0;
    r.rd_fp = 0;
    r.rs1_fp = 0;
    r.rs2_fp = 0;
    for (int i = 0; i < regs.len(); i++) begin
      if (regs[i] == "d") r.use_rd = 1;
      if (regs[i] == "1") r.use_rs1 = 1;
      if (regs[i] == "2") r.use_rs2 = 1;
      if (regs[i] == "D") {r.use_rd, r.rd_fp} = 2'b11;
      if (regs[i] == "A") {r.use_rs1, r.rs1_fp} = 2'b11;
      if (regs[i] == "B") {r.use_rs2, r.rs2_fp} = 2'b11;
      if (regs[i] == "C") r.use_rs3 = 1;
    end
    r.imm = imm;
    r.src1 = src1;
    r.src2 = src2;
    r.msize = msize;
    r.op32 = 0;
    r.munsigned = 0;
    r.serialize = 0;
    r.csr_imm = 0;
    r.is_fp = 0;
    r.has_rm = 0;
    r.fmt_d = 0;
    r.dirty = 0;
    for (int i = 0; i < flags.len(); i++) begin
      if (flags[i] == "w") r.op32 = 1;
      if (flags[i] == "u") r.munsigned = 1;
      if (flags[i] == "s") r.serialize = 1;
      if (flags[i] == "c") r.csr_imm = 1;
      if (flags[i] == "f") r.is_fp = 1;
      if (flags[i] == "r") r.has_rm = 1;
      if (flags[i] == "e") r.fmt_d = 1;
      if (flags[i] == "y") r.dirty = 1;
    end
    return r;
  endfunction

  function automatic void add(string name, bit [31:0] mask, bit [31:0] match, fu_e fu, bit [4:0] op,
                              string regs, imm_kind_e imm, src1_sel_e src1, src2_sel_e src2,
                              mem_size_e msize, string flags);
    rows.push_back(make_row(name, mask, match, fu, op, regs, imm, src1, src2, msize, flags));
  endfunction

  localparam bit [31:0] M_OPC = 32'h0000_007f;  // opcode
  localparam bit [31:0] M_F3 = 32'h0000_707f;  // opcode, funct3
  localparam bit [31:0] M_F7 = 32'hfe00_707f;  // opcode, funct3, funct7
  localparam bit [31:0] M_F6 = 32'hfc00_707f;  // opcode, funct3, imm[11:6]
  localparam bit [31:0] M_AMO = 32'hf800_707f;  // opcode, funct3, funct5
  localparam bit [31:0] M_LR = 32'hf9f0_707f;  // ... and rs2 = 0
  localparam bit [31:0] M_ALL = 32'hffff_ffff;
  localparam bit [31:0] M_R4 = 32'h0600_007f;  // opcode, fmt (rm free)
  localparam bit [31:0] M_FP7 = 32'hfe00_007f;  // opcode, funct7 (rm free)
  localparam bit [31:0] M_FP7R2 = 32'hfff0_007f;  // opcode, funct7, rs2 (rm free)
  localparam bit [31:0] M_FP7R2F3 = 32'hfff0_707f;  // opcode, funct7, rs2, funct3

  // F and D rows of one format (fmt S: suffix .s, funct7 bit 25 = 0; fmt D: .d, 1)
  function automatic void add_fp_format(bit d);
    string x;
    string e;
    bit [31:0] f;
    x = d ? ".d" : ".s";
    e = d ? "e" : "";
    f = d ? 32'h0200_0000 : 32'h0;
    add({"fmadd", x}, M_R4, 32'h43 | f, FU_FMA, FP_MADD, "DABC", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fry", e});
    add({"fmsub", x}, M_R4, 32'h47 | f, FU_FMA, FP_MSUB, "DABC", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fry", e});
    add({"fnmsub", x}, M_R4, 32'h4b | f, FU_FMA, FP_NMSUB, "DABC", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fry", e});
    add({"fnmadd", x}, M_R4, 32'h4f | f, FU_FMA, FP_NMADD, "DABC", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fry", e});
    add({"fadd", x}, M_FP7, 32'h0000_0053 | f, FU_FMA, FP_ADD, "DAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fry", e});
    add({"fsub", x}, M_FP7, 32'h0800_0053 | f, FU_FMA, FP_SUB, "DAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fry", e});
    add({"fmul", x}, M_FP7, 32'h1000_0053 | f, FU_FMA, FP_MUL, "DAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fry", e});
    add({"fdiv", x}, M_FP7, 32'h1800_0053 | f, FU_FDIV, FP_DIV, "DAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fry", e});
    add({"fsqrt", x}, M_FP7R2, 32'h5800_0053 | f, FU_FDIV, FP_SQRT, "DA", IMM_NONE, SRC1_REG,
        SRC2_REG, MEM_SIZE_B, {"fry", e});
    add({"fsgnj", x}, M_F7, 32'h2000_0053 | f, FU_FMISC, FP_SGNJ, "DAB", IMM_NONE, SRC1_REG,
        SRC2_REG, MEM_SIZE_B, {"fy", e});
    add({"fsgnjn", x}, M_F7, 32'h2000_1053 | f, FU_FMISC, FP_SGNJN, "DAB", IMM_NONE, SRC1_REG,
        SRC2_REG, MEM_SIZE_B, {"fy", e});
    add({"fsgnjx", x}, M_F7, 32'h2000_2053 | f, FU_FMISC, FP_SGNJX, "DAB", IMM_NONE, SRC1_REG,
        SRC2_REG, MEM_SIZE_B, {"fy", e});
    add({"fmin", x}, M_F7, 32'h2800_0053 | f, FU_FMISC, FP_MIN, "DAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fy", e});
    add({"fmax", x}, M_F7, 32'h2800_1053 | f, FU_FMISC, FP_MAX, "DAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fy", e});
    add({"feq", x}, M_F7, 32'ha000_2053 | f, FU_FMISC, FP_EQ, "dAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fy", e});
    add({"flt", x}, M_F7, 32'ha000_1053 | f, FU_FMISC, FP_LT, "dAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fy", e});
    add({"fle", x}, M_F7, 32'ha000_0053 | f, FU_FMISC, FP_LE, "dAB", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, {"fy", e});
    add({"fclass", x}, M_FP7R2F3, 32'he000_1053 | f, FU_FMISC, FP_CLASS, "dA", IMM_NONE, SRC1_REG,
        SRC2_REG, MEM_SIZE_B, {"f", e});
    add(d ? "fmv.x.d" : "fmv.x.w", M_FP7R2F3, 32'he000_0053 | f, FU_FMISC, FP_MV_X_F, "dA",
        IMM_NONE, SRC1_REG, SRC2_REG, MEM_SIZE_B, {"f", e});
    add(d ? "fmv.d.x" : "fmv.w.x", M_FP7R2F3, 32'hf000_0053 | f, FU_FMISC, FP_MV_F_X, "D1",
        IMM_NONE, SRC1_REG, SRC2_REG, MEM_SIZE_B, {"fy", e});
    // Conversions to and from W, WU, L, LU (rs2 = 0 .. 3)
    for (int k = 0; k < 4; k++) begin
      string it;
      it = (k == 0) ? "w" : (k == 1) ? "wu" : (k == 2) ? "l" : "lu";
      add({"fcvt.", it, x}, M_FP7R2, 32'hc000_0053 | f | (32'(k) << 20), FU_FCVT, FP_CVT_X_F, "dA",
          IMM_NONE, SRC1_REG, SRC2_REG, MEM_SIZE_B, {"fry", e});
      add({"fcvt", x, ".", it}, M_FP7R2, 32'hd000_0053 | f | (32'(k) << 20), FU_FCVT, FP_CVT_F_X,
          "D1", IMM_NONE, SRC1_REG, SRC2_REG, MEM_SIZE_B, {"fry", e});
    end
  endfunction

  function automatic void build_table();
    if (rows.size() != 0) return;
    // RV64I
    add("lui", M_OPC, 32'h37, FU_ALU, ALU_ADD, "d", IMM_U, SRC1_ZERO, SRC2_IMM, MEM_SIZE_B, "");
    add("auipc", M_OPC, 32'h17, FU_ALU, ALU_ADD, "d", IMM_U, SRC1_PC, SRC2_IMM, MEM_SIZE_B, "");
    add("jal", M_OPC, 32'h6f, FU_BRU, BR_JAL, "d", IMM_J, SRC1_PC, SRC2_IMM, MEM_SIZE_B, "");
    add("jalr", M_F3, 32'h67, FU_BRU, BR_JALR, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("beq", M_F3, 32'h0063, FU_BRU, BR_BEQ, "12", IMM_B, SRC1_REG, SRC2_REG, MEM_SIZE_B, "");
    add("bne", M_F3, 32'h1063, FU_BRU, BR_BNE, "12", IMM_B, SRC1_REG, SRC2_REG, MEM_SIZE_B, "");
    add("blt", M_F3, 32'h4063, FU_BRU, BR_BLT, "12", IMM_B, SRC1_REG, SRC2_REG, MEM_SIZE_B, "");
    add("bge", M_F3, 32'h5063, FU_BRU, BR_BGE, "12", IMM_B, SRC1_REG, SRC2_REG, MEM_SIZE_B, "");
    add("bltu", M_F3, 32'h6063, FU_BRU, BR_BLTU, "12", IMM_B, SRC1_REG, SRC2_REG, MEM_SIZE_B, "");
    add("bgeu", M_F3, 32'h7063, FU_BRU, BR_BGEU, "12", IMM_B, SRC1_REG, SRC2_REG, MEM_SIZE_B, "");
    add("lb", M_F3, 32'h0003, FU_LOAD, MEM_LOAD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("lh", M_F3, 32'h1003, FU_LOAD, MEM_LOAD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_H, "");
    add("lw", M_F3, 32'h2003, FU_LOAD, MEM_LOAD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_W, "");
    add("ld", M_F3, 32'h3003, FU_LOAD, MEM_LOAD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_D, "");
    add("lbu", M_F3, 32'h4003, FU_LOAD, MEM_LOAD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "u");
    add("lhu", M_F3, 32'h5003, FU_LOAD, MEM_LOAD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_H, "u");
    add("lwu", M_F3, 32'h6003, FU_LOAD, MEM_LOAD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_W, "u");
    add("sb", M_F3, 32'h0023, FU_STORE, MEM_STORE, "12", IMM_S, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("sh", M_F3, 32'h1023, FU_STORE, MEM_STORE, "12", IMM_S, SRC1_REG, SRC2_IMM, MEM_SIZE_H, "");
    add("sw", M_F3, 32'h2023, FU_STORE, MEM_STORE, "12", IMM_S, SRC1_REG, SRC2_IMM, MEM_SIZE_W, "");
    add("sd", M_F3, 32'h3023, FU_STORE, MEM_STORE, "12", IMM_S, SRC1_REG, SRC2_IMM, MEM_SIZE_D, "");
    add("addi", M_F3, 32'h0013, FU_ALU, ALU_ADD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("slti", M_F3, 32'h2013, FU_ALU, ALU_SLT, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("sltiu", M_F3, 32'h3013, FU_ALU, ALU_SLTU, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("xori", M_F3, 32'h4013, FU_ALU, ALU_XOR, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("ori", M_F3, 32'h6013, FU_ALU, ALU_OR, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("andi", M_F3, 32'h7013, FU_ALU, ALU_AND, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "");
    add("slli", M_F6, 32'h0000_1013, FU_ALU, ALU_SLL, "d1", IMM_SHAMT6, SRC1_REG, SRC2_IMM,
        MEM_SIZE_B, "");
    add("srli", M_F6, 32'h0000_5013, FU_ALU, ALU_SRL, "d1", IMM_SHAMT6, SRC1_REG, SRC2_IMM,
        MEM_SIZE_B, "");
    add("srai", M_F6, 32'h4000_5013, FU_ALU, ALU_SRA, "d1", IMM_SHAMT6, SRC1_REG, SRC2_IMM,
        MEM_SIZE_B, "");
    add("addiw", M_F3, 32'h001b, FU_ALU, ALU_ADD, "d1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_B, "w");
    add("slliw", M_F7, 32'h0000_101b, FU_ALU, ALU_SLL, "d1", IMM_SHAMT5, SRC1_REG, SRC2_IMM,
        MEM_SIZE_B, "w");
    add("srliw", M_F7, 32'h0000_501b, FU_ALU, ALU_SRL, "d1", IMM_SHAMT5, SRC1_REG, SRC2_IMM,
        MEM_SIZE_B, "w");
    add("sraiw", M_F7, 32'h4000_501b, FU_ALU, ALU_SRA, "d1", IMM_SHAMT5, SRC1_REG, SRC2_IMM,
        MEM_SIZE_B, "w");
    add("add", M_F7, 32'h0000_0033, FU_ALU, ALU_ADD, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("sub", M_F7, 32'h4000_0033, FU_ALU, ALU_SUB, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("sll", M_F7, 32'h0000_1033, FU_ALU, ALU_SLL, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("slt", M_F7, 32'h0000_2033, FU_ALU, ALU_SLT, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("sltu", M_F7, 32'h0000_3033, FU_ALU, ALU_SLTU, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("xor", M_F7, 32'h0000_4033, FU_ALU, ALU_XOR, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("srl", M_F7, 32'h0000_5033, FU_ALU, ALU_SRL, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("sra", M_F7, 32'h4000_5033, FU_ALU, ALU_SRA, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("or", M_F7, 32'h0000_6033, FU_ALU, ALU_OR, "d12", IMM_NONE, SRC1_REG, SRC2_REG, MEM_SIZE_B,
        "");
    add("and", M_F7, 32'h0000_7033, FU_ALU, ALU_AND, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("addw", M_F7, 32'h0000_003b, FU_ALU, ALU_ADD, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    add("subw", M_F7, 32'h4000_003b, FU_ALU, ALU_SUB, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    add("sllw", M_F7, 32'h0000_103b, FU_ALU, ALU_SLL, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    add("srlw", M_F7, 32'h0000_503b, FU_ALU, ALU_SRL, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    add("sraw", M_F7, 32'h4000_503b, FU_ALU, ALU_SRA, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    // M
    add("mul", M_F7, 32'h0200_0033, FU_MUL, MDU_MUL, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("mulh", M_F7, 32'h0200_1033, FU_MUL, MDU_MULH, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("mulhsu", M_F7, 32'h0200_2033, FU_MUL, MDU_MULHSU, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("mulhu", M_F7, 32'h0200_3033, FU_MUL, MDU_MULHU, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("div", M_F7, 32'h0200_4033, FU_DIV, MDU_DIV, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("divu", M_F7, 32'h0200_5033, FU_DIV, MDU_DIVU, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("rem", M_F7, 32'h0200_6033, FU_DIV, MDU_REM, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("remu", M_F7, 32'h0200_7033, FU_DIV, MDU_REMU, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "");
    add("mulw", M_F7, 32'h0200_003b, FU_MUL, MDU_MUL, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    add("divw", M_F7, 32'h0200_403b, FU_DIV, MDU_DIV, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    add("divuw", M_F7, 32'h0200_503b, FU_DIV, MDU_DIVU, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    add("remw", M_F7, 32'h0200_603b, FU_DIV, MDU_REM, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    add("remuw", M_F7, 32'h0200_703b, FU_DIV, MDU_REMU, "d12", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "w");
    // Zifencei and FENCE (every fm/pred/succ/rs1/rd value is a FENCE)
    add("fence", M_F3, 32'h000f, FU_SYS, SYS_FENCE, "", IMM_NONE, SRC1_REG, SRC2_REG, MEM_SIZE_B,
        "s");
    add("fence.i", M_F3, 32'h100f, FU_SYS, SYS_FENCE_I, "", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "s");
    // Privileged
    add("ecall", M_ALL, 32'h0000_0073, FU_SYS, SYS_ECALL, "", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "s");
    add("ebreak", M_ALL, 32'h0010_0073, FU_SYS, SYS_EBREAK, "", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "s");
    add("mret", M_ALL, 32'h3020_0073, FU_SYS, SYS_MRET, "", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "s");
    add("sret", M_ALL, 32'h1020_0073, FU_SYS, SYS_SRET, "", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "s");
    add("dret", M_ALL, 32'h7b20_0073, FU_SYS, SYS_DRET, "", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "s");
    add("wfi", M_ALL, 32'h1050_0073, FU_SYS, SYS_WFI, "", IMM_NONE, SRC1_REG, SRC2_REG, MEM_SIZE_B,
        "s");
    add("sfence.vma", 32'hfe00_7fff, 32'h1200_0073, FU_CSR, CSR_OP_SFENCE_VMA, "12", IMM_NONE,
        SRC1_REG, SRC2_REG, MEM_SIZE_B, "s");
    // Zicsr
    add("csrrw", M_F3, 32'h1073, FU_CSR, CSR_OP_RW, "d1", IMM_CSR, SRC1_REG, SRC2_IMM, MEM_SIZE_B,
        "s");
    add("csrrs", M_F3, 32'h2073, FU_CSR, CSR_OP_RS, "d1", IMM_CSR, SRC1_REG, SRC2_IMM, MEM_SIZE_B,
        "s");
    add("csrrc", M_F3, 32'h3073, FU_CSR, CSR_OP_RC, "d1", IMM_CSR, SRC1_REG, SRC2_IMM, MEM_SIZE_B,
        "s");
    add("csrrwi", M_F3, 32'h5073, FU_CSR, CSR_OP_RW, "d", IMM_CSR, SRC1_REG, SRC2_IMM, MEM_SIZE_B,
        "sc");
    add("csrrsi", M_F3, 32'h6073, FU_CSR, CSR_OP_RS, "d", IMM_CSR, SRC1_REG, SRC2_IMM, MEM_SIZE_B,
        "sc");
    add("csrrci", M_F3, 32'h7073, FU_CSR, CSR_OP_RC, "d", IMM_CSR, SRC1_REG, SRC2_IMM, MEM_SIZE_B,
        "sc");
    // F and D
    add("flw", M_F3, 32'h2007, FU_LOAD, MEM_LOAD, "D1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_W,
        "fy");
    add("fld", M_F3, 32'h3007, FU_LOAD, MEM_LOAD, "D1", IMM_I, SRC1_REG, SRC2_IMM, MEM_SIZE_D,
        "fye");
    add("fsw", M_F3, 32'h2027, FU_STORE, MEM_STORE, "1B", IMM_S, SRC1_REG, SRC2_IMM, MEM_SIZE_W,
        "f");
    add("fsd", M_F3, 32'h3027, FU_STORE, MEM_STORE, "1B", IMM_S, SRC1_REG, SRC2_IMM, MEM_SIZE_D,
        "fe");
    add_fp_format(0);
    add_fp_format(1);
    add("fcvt.s.d", M_FP7R2, 32'h4010_0053, FU_FCVT, FP_CVT_F_F, "DA", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "fry");
    add("fcvt.d.s", M_FP7R2, 32'h4200_0053, FU_FCVT, FP_CVT_F_F, "DA", IMM_NONE, SRC1_REG, SRC2_REG,
        MEM_SIZE_B, "frye");
    // A: word (funct3 010) and doubleword (011) forms
    for (int sz = 2; sz <= 3; sz++) begin
      bit [31:0] f3;
      mem_size_e ms;
      string sfx;
      f3 = 32'(sz) << 12;
      ms = (sz == 2) ? MEM_SIZE_W : MEM_SIZE_D;
      sfx = (sz == 2) ? ".w" : ".d";
      add({"lr", sfx}, M_LR, 32'h1000_002f | f3, FU_AMO, MEM_LR, "d1", IMM_NONE, SRC1_REG, SRC2_REG,
          ms, "s");
      add({"sc", sfx}, M_AMO, 32'h1800_002f | f3, FU_AMO, MEM_SC, "d12", IMM_NONE, SRC1_REG,
          SRC2_REG, ms, "s");
      add({"amoswap", sfx}, M_AMO, 32'h0800_002f | f3, FU_AMO, MEM_AMO_SWAP, "d12", IMM_NONE,
          SRC1_REG, SRC2_REG, ms, "s");
      add({"amoadd", sfx}, M_AMO, 32'h0000_002f | f3, FU_AMO, MEM_AMO_ADD, "d12", IMM_NONE,
          SRC1_REG, SRC2_REG, ms, "s");
      add({"amoxor", sfx}, M_AMO, 32'h2000_002f | f3, FU_AMO, MEM_AMO_XOR, "d12", IMM_NONE,
          SRC1_REG, SRC2_REG, ms, "s");
      add({"amoand", sfx}, M_AMO, 32'h6000_002f | f3, FU_AMO, MEM_AMO_AND, "d12", IMM_NONE,
          SRC1_REG, SRC2_REG, ms, "s");
      add({"amoor", sfx}, M_AMO, 32'h4000_002f | f3, FU_AMO, MEM_AMO_OR, "d12", IMM_NONE, SRC1_REG,
          SRC2_REG, ms, "s");
      add({"amomin", sfx}, M_AMO, 32'h8000_002f | f3, FU_AMO, MEM_AMO_MIN, "d12", IMM_NONE,
          SRC1_REG, SRC2_REG, ms, "s");
      add({"amomax", sfx}, M_AMO, 32'ha000_002f | f3, FU_AMO, MEM_AMO_MAX, "d12", IMM_NONE,
          SRC1_REG, SRC2_REG, ms, "s");
      add({"amominu", sfx}, M_AMO, 32'hc000_002f | f3, FU_AMO, MEM_AMO_MINU, "d12", IMM_NONE,
          SRC1_REG, SRC2_REG, ms, "s");
      add({"amomaxu", sfx}, M_AMO, 32'he000_002f | f3, FU_AMO, MEM_AMO_MAXU, "d12", IMM_NONE,
          SRC1_REG, SRC2_REG, ms, "s");
    end
  endfunction

  // Index of the row an instruction matches, or -1
  function automatic int lookup(bit [31:0] insn);
    int found;
    build_table();
    found = -1;
    foreach (rows[i]) begin
      if ((insn & rows[i].mask) == rows[i].match) begin
        if (found >= 0) begin
          tb_fail($sformatf(
                  "decode table: %08x matches %s and %s", insn, rows[found].name, rows[i].name));
        end
        found = i;
      end
    end
    return found;
  endfunction

  function automatic string row_name(int idx);
    return (idx < 0) ? "illegal" : rows[idx].name;
  endfunction

  function automatic bit [31:0] sext(bit [31:0] v, int unsigned bits);
    return (v[bits-1]) ? (v | ~((32'd1 << bits) - 1)) : (v & ((32'd1 << bits) - 1));
  endfunction

  function automatic bit [31:0] imm_value(bit [31:0] x, imm_kind_e kind);
    /*verilator no_inline_task*/
    case (kind)
      IMM_I: return sext(32'(x[31:20]), 12);
      IMM_S: return sext(32'({x[31:25], x[11:7]}), 12);
      IMM_B: return sext(32'({x[31], x[7], x[30:25], x[11:8], 1'b0}), 13);
      IMM_U: return {x[31:12], 12'b0};
      IMM_J: return sext(32'({x[31], x[19:12], x[20], x[30:21], 1'b0}), 21);
      IMM_SHAMT6: return 32'(x[25:20]);
      IMM_SHAMT5: return 32'(x[24:20]);
      IMM_CSR: return 32'(x[31:20]);
      default: return 32'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // RVC expansion (RV64C): 0 for a reserved code point
  // ---------------------------------------------------------------------------
  localparam bit [6:0] O_LOAD = 7'h03;
  localparam bit [6:0] O_OPIMM = 7'h13;
  localparam bit [6:0] O_OPIMM32 = 7'h1b;
  localparam bit [6:0] O_STORE = 7'h23;
  localparam bit [6:0] O_OP = 7'h33;
  localparam bit [6:0] O_LUI = 7'h37;
  localparam bit [6:0] O_OP32 = 7'h3b;
  localparam bit [6:0] O_BRANCH = 7'h63;
  localparam bit [6:0] O_JALR = 7'h67;
  localparam bit [6:0] O_JAL = 7'h6f;
  localparam bit [6:0] O_LOAD_FP = 7'h07;
  localparam bit [6:0] O_STORE_FP = 7'h27;

  function automatic bit [31:0] asm_i(bit [6:0] opc, int f3, int rd, int rs1, int imm);
    bit [31:0] v;
    v = 32'(imm);
    return {v[11:0], 5'(rs1), 3'(f3), 5'(rd), opc};
  endfunction

  function automatic bit [31:0] asm_s(int f3, int rs1, int rs2, int imm, bit [6:0] opc = O_STORE);
    bit [31:0] v;
    v = 32'(imm);
    return {v[11:5], 5'(rs2), 5'(rs1), 3'(f3), v[4:0], opc};
  endfunction

  function automatic bit [31:0] asm_b(int f3, int rs1, int rs2, int imm);
    bit [31:0] v;
    v = 32'(imm);
    return {v[12], v[10:5], 5'(rs2), 5'(rs1), 3'(f3), v[4:1], v[11], O_BRANCH};
  endfunction

  function automatic bit [31:0] asm_r(bit [6:0] opc, int f7, int f3, int rd, int rs1, int rs2);
    return {7'(f7), 5'(rs2), 5'(rs1), 3'(f3), 5'(rd), opc};
  endfunction

  function automatic bit [31:0] asm_j(int rd, int imm);
    bit [31:0] v;
    v = 32'(imm);
    return {v[20], v[10:1], v[11], v[19:12], 5'(rd), O_JAL};
  endfunction

  // Value of the parcel bits hi..lo placed at bit position at
  function automatic int fld(bit [15:0] p, int hi, int lo, int at);
    int v;
    v = 0;
    for (int b = lo; b <= hi; b++) v |= int'(p[b]) << (at + b - lo);
    return v;
  endfunction

  function automatic int sx(int v, int bits);
    return ((v & (1 << (bits - 1))) != 0) ? (v - (1 << bits)) : v;
  endfunction

  function automatic bit tb_rvc_expand(bit [15:0] p, output bit [31:0] x);
    /*verilator no_inline_task*/
    int rd, rs2, rdp, rs1p, imm;
    rd = int'(p[11:7]);
    rs2 = int'(p[6:2]);
    rdp = 8 + int'(p[4:2]);
    rs1p = 8 + int'(p[9:7]);
    x = 0;
    case ({
      p[1:0], p[15:13]
    })
      // Quadrant 0
      5'b00_000: begin  // C.ADDI4SPN
        imm = fld(p, 12, 11, 4) | fld(p, 10, 7, 6) | fld(p, 6, 6, 2) | fld(p, 5, 5, 3);
        if (imm == 0) return 0;
        x = asm_i(O_OPIMM, 0, rdp, 2, imm);
      end
      5'b00_001: x = asm_i(O_LOAD_FP, 3, rdp, rs1p, fld(p, 12, 10, 3) | fld(p, 6, 5, 6));  // C.FLD
      5'b00_101: x = asm_s(3, rs1p, rdp, fld(p, 12, 10, 3) | fld(p, 6, 5, 6), O_STORE_FP);  // C.FSD
      5'b00_010: x = asm_i(O_LOAD, 2, rdp, rs1p, fld(p, 12, 10, 3) | fld(p, 6, 6, 2) |
                           fld(p, 5, 5, 6));
      5'b00_011: x = asm_i(O_LOAD, 3, rdp, rs1p, fld(p, 12, 10, 3) | fld(p, 6, 5, 6));
      5'b00_110: x = asm_s(2, rs1p, rdp, fld(p, 12, 10, 3) | fld(p, 6, 6, 2) | fld(p, 5, 5, 6));
      5'b00_111: x = asm_s(3, rs1p, rdp, fld(p, 12, 10, 3) | fld(p, 6, 5, 6));
      // Quadrant 1
      5'b01_000: x = asm_i(O_OPIMM, 0, rd, rd, sx(fld(p, 12, 12, 5) | fld(p, 6, 2, 0), 6));
      5'b01_001: begin  // C.ADDIW
        if (rd == 0) return 0;
        x = asm_i(O_OPIMM32, 0, rd, rd, sx(fld(p, 12, 12, 5) | fld(p, 6, 2, 0), 6));
      end
      5'b01_010: x = asm_i(O_OPIMM, 0, rd, 0, sx(fld(p, 12, 12, 5) | fld(p, 6, 2, 0), 6));
      5'b01_011: begin
        if (rd == 2) begin  // C.ADDI16SP
          imm = fld(p, 12, 12, 9) | fld(p, 6, 6, 4) | fld(p, 5, 5, 6) | fld(p, 4, 3, 7) |
              fld(p, 2, 2, 5);
          if (imm == 0) return 0;
          x = asm_i(O_OPIMM, 0, 2, 2, sx(imm, 10));
        end else begin  // C.LUI
          imm = sx(fld(p, 12, 12, 5) | fld(p, 6, 2, 0), 6);
          if (imm == 0) return 0;
          x = {20'(imm), 5'(rd), O_LUI};
        end
      end
      5'b01_100: begin
        imm = fld(p, 12, 12, 5) | fld(p, 6, 2, 0);
        case (p[11:10])
          2'b00: x = asm_i(O_OPIMM, 5, rs1p, rs1p, imm);  // C.SRLI
          2'b01: x = asm_i(O_OPIMM, 5, rs1p, rs1p, imm | 'h400);  // C.SRAI
          2'b10: x = asm_i(O_OPIMM, 7, rs1p, rs1p, sx(imm, 6));  // C.ANDI
          default: begin
            case ({p[12], p[6:5]})
              3'b000: x = asm_r(O_OP, 'h20, 0, rs1p, rs1p, rdp);  // C.SUB
              3'b001: x = asm_r(O_OP, 0, 4, rs1p, rs1p, rdp);  // C.XOR
              3'b010: x = asm_r(O_OP, 0, 6, rs1p, rs1p, rdp);  // C.OR
              3'b011: x = asm_r(O_OP, 0, 7, rs1p, rs1p, rdp);  // C.AND
              3'b100: x = asm_r(O_OP32, 'h20, 0, rs1p, rs1p, rdp);  // C.SUBW
              3'b101: x = asm_r(O_OP32, 0, 0, rs1p, rs1p, rdp);  // C.ADDW
              default: return 0;
            endcase
          end
        endcase
      end
      5'b01_101: begin  // C.J
        imm = fld(p, 12, 12, 11) | fld(p, 11, 11, 4) | fld(p, 10, 9, 8) | fld(p, 8, 8, 10) |
            fld(p, 7, 7, 6) | fld(p, 6, 6, 7) | fld(p, 5, 3, 1) | fld(p, 2, 2, 5);
        x = asm_j(0, sx(imm, 12));
      end
      5'b01_110, 5'b01_111: begin  // C.BEQZ, C.BNEZ
        imm = fld(p, 12, 12, 8) | fld(p, 11, 10, 3) | fld(p, 6, 5, 6) | fld(p, 4, 3, 1) |
            fld(p, 2, 2, 5);
        x = asm_b(p[13] ? 1 : 0, rs1p, 0, sx(imm, 9));
      end
      // Quadrant 2
      5'b10_000: x = asm_i(O_OPIMM, 1, rd, rd, fld(p, 12, 12, 5) | fld(p, 6, 2, 0));
      5'b10_001: begin  // C.FLDSP (f0 is a valid destination)
        x = asm_i(O_LOAD_FP, 3, rd, 2, fld(p, 12, 12, 5) | fld(p, 6, 5, 3) | fld(p, 4, 2, 6));
      end
      5'b10_101: x = asm_s(3, 2, rs2, fld(p, 12, 10, 3) | fld(p, 9, 7, 6), O_STORE_FP);  // C.FSDSP
      5'b10_010: begin  // C.LWSP
        if (rd == 0) return 0;
        x = asm_i(O_LOAD, 2, rd, 2, fld(p, 12, 12, 5) | fld(p, 6, 4, 2) | fld(p, 3, 2, 6));
      end
      5'b10_011: begin  // C.LDSP
        if (rd == 0) return 0;
        x = asm_i(O_LOAD, 3, rd, 2, fld(p, 12, 12, 5) | fld(p, 6, 5, 3) | fld(p, 4, 2, 6));
      end
      5'b10_100: begin
        if (p[12] == 0 && rs2 == 0) begin  // C.JR
          if (rd == 0) return 0;
          x = asm_i(O_JALR, 0, 0, rd, 0);
        end else if (p[12] == 0) begin  // C.MV
          x = asm_r(O_OP, 0, 0, rd, 0, rs2);
        end else if (rs2 == 0 && rd == 0) begin  // C.EBREAK
          x = 32'h0010_0073;
        end else if (rs2 == 0) begin  // C.JALR
          x = asm_i(O_JALR, 0, 1, rd, 0);
        end else begin  // C.ADD
          x = asm_r(O_OP, 0, 0, rd, rd, rs2);
        end
      end
      5'b10_110: x = asm_s(2, 2, rs2, fld(p, 12, 9, 2) | fld(p, 8, 7, 6));  // C.SWSP
      5'b10_111: x = asm_s(3, 2, rs2, fld(p, 12, 10, 3) | fld(p, 9, 7, 6));  // C.SDSP
      // Quadrant 0 funct3 100, and quadrant 3
      default: return 0;
    endcase
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected decoder output for a fetch slot
  // ---------------------------------------------------------------------------
  function automatic dec_uop_t expect_uop(fetch_slot_t s, bit group_en, fs_e fs, bit [2:0] frm);
    dec_uop_t u;
    bit [31:0] x;
    bit ok;
    int r;
    u = '0;
    u.ftq_idx = s.ftq_idx;
    u.ftq_offset = s.ftq_offset;
    u.insn = s.is_rvc ? {16'b0, s.insn[15:0]} : s.insn;
    u.is_rvc = s.is_rvc;
    u.pred_taken = s.pred_taken;
    u.mop_ptr = s.mop_ptr;
    u.mop_ptr.valid = s.mop_ptr.valid && group_en;
    u.fu = FU_SYS;
    u.src1_sel = SRC1_REG;
    u.src2_sel = SRC2_REG;
    u.mem_size = MEM_SIZE_B;
    if (s.exc.valid) begin
      u.exc = s.exc;
      return u;
    end
    if (s.is_rvc) begin
      ok = tb_rvc_expand(s.insn[15:0], x);
    end else begin
      x = s.insn;
      ok = 1;
    end
    r = ok ? lookup(x) : -1;
    // State rules of F and D: FS Off, a reserved rm, DYN with a reserved frm
    if (r >= 0 && rows[r].is_fp && fs == FS_OFF) r = -1;
    if (r >= 0 && rows[r].has_rm && (x[14:12] == 3'd5 || x[14:12] == 3'd6)) r = -1;
    if (r >= 0 && rows[r].has_rm && x[14:12] == 3'd7 && frm > 3'd4) r = -1;
    if (r < 0) begin
      u.exc.valid = 1;
      u.exc.code = EXC_ILLEGAL_INSN;
      u.exc.second_parcel = 0;
      return u;
    end
    u.fu = rows[r].fu;
    u.op = uop_op_u'(rows[r].op);
    u.op32 = rows[r].op32;
    u.mem_size = rows[r].msize;
    u.mem_unsigned = rows[r].munsigned;
    u.src1_sel = rows[r].src1;
    u.src2_sel = rows[r].src2;
    u.imm = imm_value(x, rows[r].imm);
    u.csr_imm = rows[r].csr_imm;
    u.rd = x[11:7];
    u.rs1 = x[19:15];
    u.rs2 = x[24:20];
    u.rs3 = x[31:27];
    // An FP register is valid for register 0 too; x0 never is
    u.rd_valid = rows[r].use_rd && (rows[r].rd_fp || x[11:7] != 0);
    u.rs1_valid = rows[r].use_rs1 && (rows[r].rs1_fp || x[19:15] != 0);
    u.rs2_valid = rows[r].use_rs2 && (rows[r].rs2_fp || x[24:20] != 0);
    u.rs3_valid = rows[r].use_rs3;
    u.rd_fp = rows[r].rd_fp;
    u.rs1_fp = rows[r].rs1_fp;
    u.rs2_fp = rows[r].rs2_fp;
    u.fp_fmt = rows[r].fmt_d ? FP_FMT_D : FP_FMT_S;
    u.fp_rm = !rows[r].has_rm ? 3'd0 : (x[14:12] == 3'd7) ? frm : x[14:12];
    u.fp_dirty = rows[r].dirty;
    u.serialize = rows[r].serialize;
    return u;
  endfunction

endpackage
