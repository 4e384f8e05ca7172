// wh_tb_rv_asm: RV64IMAC instruction encoders for the bench (random instruction
// streams, the debug agent's ROM, the model's lockstep test program). Written from the
// base and C-extension encoding tables of the unprivileged ISA; no checking of operand
// ranges beyond truncation, so callers pass legal values. 16-bit encoders return the
// parcel in bits 15:0.
class wh_tb_rv_asm;
  // Major opcodes.
  localparam bit [6:0] OPC_LOAD = 7'h03;
  localparam bit [6:0] OPC_OP_IMM = 7'h13;
  localparam bit [6:0] OPC_AUIPC = 7'h17;
  localparam bit [6:0] OPC_STORE = 7'h23;
  localparam bit [6:0] OPC_OP = 7'h33;
  localparam bit [6:0] OPC_LUI = 7'h37;
  localparam bit [6:0] OPC_BRANCH = 7'h63;
  localparam bit [6:0] OPC_JALR = 7'h67;
  localparam bit [6:0] OPC_JAL = 7'h6F;
  localparam bit [6:0] OPC_SYSTEM = 7'h73;

  // Offset bits that the encoding implies to be zero must be zero.
  static function void need_zero(bit [2:0] low, string what);
    if (low != 3'd0) $fatal(1, "wh_tb_rv_asm: %s offset not aligned", what);
  endfunction

  // ---------------------------------------------------------------------------
  // 32-bit formats
  // ---------------------------------------------------------------------------
  static function bit [31:0] r_type(bit [6:0] opc, bit [2:0] f3, bit [6:0] f7, bit [4:0] rd,
                                    bit [4:0] rs1, bit [4:0] rs2);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] i_type(bit [6:0] opc, bit [2:0] f3, bit [4:0] rd, bit [4:0] rs1,
                                    bit [11:0] imm);
    return {imm, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] s_type(bit [6:0] opc, bit [2:0] f3, bit [4:0] rs1, bit [4:0] rs2,
                                    bit [11:0] imm);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  // Branch with a byte offset (even, -4096..4094).
  static function bit [31:0] b_type(bit [2:0] f3, bit [4:0] rs1, bit [4:0] rs2, bit [12:0] off);
    need_zero({2'd0, off[0]}, "branch");
    return {off[12], off[10:5], rs2, rs1, f3, off[4:1], off[11], OPC_BRANCH};
  endfunction

  static function bit [31:0] u_type(bit [6:0] opc, bit [4:0] rd, bit [19:0] imm);
    return {imm, rd, opc};
  endfunction

  static function bit [31:0] jal(bit [4:0] rd, bit [20:0] off);
    need_zero({2'd0, off[0]}, "jal");
    return {off[20], off[10:1], off[11], off[19:12], rd, OPC_JAL};
  endfunction

  static function bit [31:0] jalr(bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    return i_type(OPC_JALR, 3'd0, rd, rs1, imm);
  endfunction

  static function bit [31:0] lui(bit [4:0] rd, bit [19:0] imm);
    return u_type(OPC_LUI, rd, imm);
  endfunction

  static function bit [31:0] auipc(bit [4:0] rd, bit [19:0] imm);
    return u_type(OPC_AUIPC, rd, imm);
  endfunction

  static function bit [31:0] addi(bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    return i_type(OPC_OP_IMM, 3'd0, rd, rs1, imm);
  endfunction

  static function bit [31:0] add(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(OPC_OP, 3'd0, 7'd0, rd, rs1, rs2);
  endfunction

  static function bit [31:0] sll(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return r_type(OPC_OP, 3'd1, 7'd0, rd, rs1, rs2);
  endfunction

  static function bit [31:0] slli(bit [4:0] rd, bit [4:0] rs1, bit [5:0] shamt);
    return i_type(OPC_OP_IMM, 3'd1, rd, rs1, {6'd0, shamt});
  endfunction

  static function bit [31:0] andi(bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    return i_type(OPC_OP_IMM, 3'd7, rd, rs1, imm);
  endfunction

  // Loads: f3 0 lb, 1 lh, 2 lw, 3 ld, 4 lbu, 5 lhu, 6 lwu.
  static function bit [31:0] load(bit [2:0] f3, bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    return i_type(OPC_LOAD, f3, rd, rs1, imm);
  endfunction

  // Stores: f3 0 sb, 1 sh, 2 sw, 3 sd.
  static function bit [31:0] store(bit [2:0] f3, bit [4:0] rs1, bit [4:0] rs2, bit [11:0] imm);
    return s_type(OPC_STORE, f3, rs1, rs2, imm);
  endfunction

  // CSR instructions: f3 1 csrrw, 2 csrrs, 3 csrrc, 5..7 the immediate forms.
  static function bit [31:0] csr(bit [2:0] f3, bit [4:0] rd, bit [11:0] addr, bit [4:0] rs1);
    return i_type(OPC_SYSTEM, f3, rd, rs1, addr);
  endfunction

  static function bit [31:0] ecall();
    return 32'h0000_0073;
  endfunction

  static function bit [31:0] ebreak();
    return 32'h0010_0073;
  endfunction

  static function bit [31:0] mret();
    return 32'h3020_0073;
  endfunction

  static function bit [31:0] dret();
    return 32'h7B20_0073;
  endfunction

  static function bit [31:0] fence();
    return 32'h0FF0_000F;
  endfunction

  static function bit [31:0] fence_i();
    return 32'h0000_100F;
  endfunction

  static function bit [31:0] sret();
    return 32'h1020_0073;
  endfunction

  // sfence.vma rs1 (address, x0: all), rs2 (ASID, x0: all)
  static function bit [31:0] sfence_vma(bit [4:0] rs1, bit [4:0] rs2);
    return r_type(OPC_SYSTEM, 3'd0, 7'b0001001, 5'd0, rs1, rs2);
  endfunction

  // A extension: funct5 (00010 LR, 00011 SC, 00001 AMOSWAP, 00000 AMOADD, 00100 AMOXOR,
  // 01100 AMOAND, 01000 AMOOR, 10000 AMOMIN, 10100 AMOMAX, 11000 AMOMINU, 11100
  // AMOMAXU), f3 2 (.W) or 3 (.D), aq, rl; address in rs1.
  static function bit [31:0] amo(bit [4:0] f5, bit aq, bit rl, bit [2:0] f3, bit [4:0] rd,
                                 bit [4:0] rs1, bit [4:0] rs2);
    return r_type(7'h2F, f3, {f5, aq, rl}, rd, rs1, rs2);
  endfunction

  // ---------------------------------------------------------------------------
  // 16-bit (RVC) formats. Registers named rd'/rs1'/rs2' are x8..x15.
  // ---------------------------------------------------------------------------
  static function bit [2:0] creg(bit [4:0] r);
    if (r[4:3] != 2'b01) $fatal(1, "wh_tb_rv_asm: x%0d is not an RVC register (x8..x15)", r);
    return r[2:0];
  endfunction

  // CI: c.addi (f3 0), c.addiw (1), c.li (2) in quadrant 1; imm is 6 bits signed.
  static function bit [15:0] c_ci1(bit [2:0] f3, bit [4:0] rd, bit [5:0] imm);
    return {f3, imm[5], rd, imm[4:0], 2'b01};
  endfunction

  // c.lui: nzimm[17:12] (not 0), rd not x0 or x2.
  static function bit [15:0] c_lui(bit [4:0] rd, bit [5:0] imm);
    return {3'b011, imm[5], rd, imm[4:0], 2'b01};
  endfunction

  static function bit [15:0] c_slli(bit [4:0] rd, bit [5:0] shamt);
    return {3'b000, shamt[5], rd, shamt[4:0], 2'b10};
  endfunction

  // c.srli (kind 0), c.srai (1), c.andi (2); rd' in x8..x15.
  static function bit [15:0] c_cb_alu(bit [1:0] kind, bit [4:0] rd, bit [5:0] imm);
    return {3'b100, imm[5], kind, creg(rd), imm[4:0], 2'b01};
  endfunction

  // c.sub (0), c.xor (1), c.or (2), c.and (3); word forms c.subw (4), c.addw (5).
  static function bit [15:0] c_ca(bit [2:0] kind, bit [4:0] rd, bit [4:0] rs2);
    return {3'b100, kind[2], 2'b11, creg(rd), kind[1:0], creg(rs2), 2'b01};
  endfunction

  static function bit [15:0] c_mv(bit [4:0] rd, bit [4:0] rs2);
    return {4'b1000, rd, rs2, 2'b10};
  endfunction

  static function bit [15:0] c_add(bit [4:0] rd, bit [4:0] rs2);
    return {4'b1001, rd, rs2, 2'b10};
  endfunction

  static function bit [15:0] c_nop();
    return 16'h0001;
  endfunction

  static function bit [15:0] c_ebreak();
    return 16'h9002;
  endfunction

  // c.lw / c.sw: offset 0..124, multiple of 4.
  static function bit [15:0] c_lw(bit [4:0] rd, bit [4:0] rs1, bit [6:0] off);
    need_zero({1'b0, off[1:0]}, "c.lw");
    return {3'b010, off[5:3], creg(rs1), off[2], off[6], creg(rd), 2'b00};
  endfunction

  static function bit [15:0] c_sw(bit [4:0] rs1, bit [4:0] rs2, bit [6:0] off);
    need_zero({1'b0, off[1:0]}, "c.sw");
    return {3'b110, off[5:3], creg(rs1), off[2], off[6], creg(rs2), 2'b00};
  endfunction

  // c.ld / c.sd: offset 0..248, multiple of 8.
  static function bit [15:0] c_ld(bit [4:0] rd, bit [4:0] rs1, bit [7:0] off);
    need_zero(off[2:0], "c.ld");
    return {3'b011, off[5:3], creg(rs1), off[7:6], creg(rd), 2'b00};
  endfunction

  static function bit [15:0] c_sd(bit [4:0] rs1, bit [4:0] rs2, bit [7:0] off);
    need_zero(off[2:0], "c.sd");
    return {3'b111, off[5:3], creg(rs1), off[7:6], creg(rs2), 2'b00};
  endfunction

  // c.lwsp (offset 0..252, multiple of 4; rd not x0), c.ldsp (0..504, multiple of 8).
  static function bit [15:0] c_lwsp(bit [4:0] rd, bit [7:0] off);
    need_zero({1'b0, off[1:0]}, "c.lwsp");
    return {3'b010, off[5], rd, off[4:2], off[7:6], 2'b10};
  endfunction

  static function bit [15:0] c_ldsp(bit [4:0] rd, bit [8:0] off);
    need_zero(off[2:0], "c.ldsp");
    return {3'b011, off[5], rd, off[4:3], off[8:6], 2'b10};
  endfunction

  static function bit [15:0] c_swsp(bit [4:0] rs2, bit [7:0] off);
    need_zero({1'b0, off[1:0]}, "c.swsp");
    return {3'b110, off[5:2], off[7:6], rs2, 2'b10};
  endfunction

  static function bit [15:0] c_sdsp(bit [4:0] rs2, bit [8:0] off);
    need_zero(off[2:0], "c.sdsp");
    return {3'b111, off[5:3], off[8:6], rs2, 2'b10};
  endfunction

  // c.addi4spn: rd' = x2 + nzuimm (4..1020, multiple of 4).
  static function bit [15:0] c_addi4spn(bit [4:0] rd, bit [9:0] imm);
    need_zero({1'b0, imm[1:0]}, "c.addi4spn");
    return {3'b000, imm[5:4], imm[9:6], imm[2], imm[3], creg(rd), 2'b00};
  endfunction

  // c.beqz (bnez = 0) / c.bnez (bnez = 1): offset -256..254, even.
  static function bit [15:0] c_bz(bit bnez, bit [4:0] rs1, bit [8:0] off);
    need_zero({2'd0, off[0]}, "c.beqz/c.bnez");
    return {2'b11, bnez, off[8], off[4:3], creg(rs1), off[7:6], off[2:1], off[5], 2'b01};
  endfunction

  // c.jr rs1 (rs1 != x0)
  static function bit [15:0] c_jr(bit [4:0] rs1);
    return {4'b1000, rs1, 5'd0, 2'b10};
  endfunction

  // c.j: offset -2048..2046, even.
  static function bit [15:0] c_j(bit [11:0] off);
    need_zero({2'd0, off[0]}, "c.j");
    return {3'b101, off[11], off[4], off[9:8], off[10], off[6], off[7], off[3:1], off[5], 2'b01};
  endfunction
endclass
