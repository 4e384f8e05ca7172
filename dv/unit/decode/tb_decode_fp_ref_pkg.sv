// tb_decode_fp_ref_pkg: an F and D decode reference for the decode-unit FP bench, written
// from the RISC-V unprivileged manual (chapters "F Standard Extension", "D Standard
// Extension", "C Standard Extension", section "RVC Instruction Set Listings"), the FS rules
// of the privileged manual (section "Extension Context Status in mstatus Register") and the
// decode chapter (sections "Decoder output", "Decode table (32-bit)", "Illegal
// instructions", "Rounding mode", "RVC expansion") and the chapter "F and D in the core"
// (section "FP issue ports").
//
// It decodes field by field (major opcode, funct5, fmt, rs2, funct3 / rm), not from a
// table of masks. Its scope: the FP major opcodes (LOAD-FP, STORE-FP, MADD, MSUB, NMSUB,
// NMADD, OP-FP); the major opcodes that are not implemented (custom-0..3, OP-V, 1110111,
// the 48-bit and longer prefixes) and words whose bits 1:0 are not 11, which are illegal;
// LD and SD (funct3 011 of LOAD and STORE), which are what C.LD, C.SD, C.LDSP and C.SDSP
// expand to in the RV32 C.FLW, C.FSW, C.FLWSP and C.FSWSP slots. ref_expand_c expands the
// eight quadrant 0 and 2 parcels of funct3 001, 011, 101 and 111. ref_uop gives the whole
// dec_uop_t expected for a fetch slot in this scope, given mstatus.FS, frm and the
// grouping enable, and the issue port class of the instruction; in_scope tells the bench
// whether a word is in that scope.
package tb_decode_fp_ref_pkg;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // Issue port class of an instruction (chapter "F and D in the core", "FP issue ports")
  typedef enum {
    RP_NONE,    // illegal: issued nowhere
    RP_LOAD,    // P4
    RP_STORE,   // P5 (address and, for FP stores, data from the FP file)
    RP_FP0,     // P6 only
    RP_FP1,     // P7 only
    RP_FP_ANY   // P6 or P7, bound at dispatch (the FMA operations)
  } ref_port_e;

  // One decoded instruction of the scope
  typedef struct {
    bit legal;
    string name;          // instruction name, or the reason it is illegal
    bit is_fd;            // an F or D instruction (illegal while FS is Off)
    fu_e fu;
    logic [4:0] op;
    bit rd_x;             // integer rd
    bit rd_f;             // FP rd
    bit rs1_x;
    bit rs1_f;
    bit rs2_x;
    bit rs2_f;
    bit rs3_f;
    bit has_rm;           // funct3 is a rounding mode
    bit fmt_d;
    bit dirty;
    mem_size_e msize;
    bit imm_i;            // I-immediate
    bit imm_s;            // S-immediate
    ref_port_e port;
  } ref_desc_t;

  localparam bit [6:0] FOPC_LOAD = 7'b0000011;
  localparam bit [6:0] FOPC_LOAD_FP = 7'b0000111;
  localparam bit [6:0] FOPC_STORE = 7'b0100011;
  localparam bit [6:0] FOPC_STORE_FP = 7'b0100111;
  localparam bit [6:0] FOPC_MADD = 7'b1000011;
  localparam bit [6:0] FOPC_MSUB = 7'b1000111;
  localparam bit [6:0] FOPC_NMSUB = 7'b1001011;
  localparam bit [6:0] FOPC_NMADD = 7'b1001111;
  localparam bit [6:0] FOPC_OP_FP = 7'b1010011;

  // Major opcodes that the decode chapter does not list (custom-0..3, OP-V, the reserved
  // 1110111, the 48-bit, 64-bit and longer encodings): always illegal
  function automatic bit unlisted_opcode(bit [6:0] opc);
    return opc inside {7'b0001011, 7'b0101011, 7'b1011011, 7'b1111011, 7'b1010111, 7'b1110111,
                       7'b0011111, 7'b1011111, 7'b0111111, 7'b1111111};
  endfunction

  function automatic bit in_scope(bit [31:0] x);
    if (x[1:0] != 2'b11) return 1'b1;
    if (unlisted_opcode(x[6:0])) return 1'b1;
    if (x[6:0] inside {FOPC_LOAD_FP, FOPC_STORE_FP, FOPC_MADD, FOPC_MSUB, FOPC_NMSUB, FOPC_NMADD,
                       FOPC_OP_FP}) begin
      return 1'b1;
    end
    if (x[6:0] == FOPC_LOAD && x[14:12] == 3'b011) return 1'b1;
    if (x[6:0] == FOPC_STORE && x[14:12] == 3'b011) return 1'b1;
    return 1'b0;
  endfunction

  function automatic ref_desc_t blank(string why);
    ref_desc_t d;
    d.legal = 1'b0;
    d.name = why;
    d.is_fd = 1'b0;
    d.fu = FU_SYS;
    d.op = '0;
    {d.rd_x, d.rd_f, d.rs1_x, d.rs1_f, d.rs2_x, d.rs2_f, d.rs3_f} = '0;
    d.has_rm = 1'b0;
    d.fmt_d = 1'b0;
    d.dirty = 1'b0;
    d.msize = MEM_SIZE_B;
    d.imm_i = 1'b0;
    d.imm_s = 1'b0;
    d.port = RP_NONE;
    return d;
  endfunction

  // An FP arithmetic or conversion instruction of OP-FP or the R4 forms
  function automatic ref_desc_t fp_insn(string name, fu_e fu, fp_op_e op, bit fmt_d, string regs,
                                        bit has_rm, bit dirty, ref_port_e port);
    ref_desc_t d;
    d = blank("");
    d.legal = 1'b1;
    d.name = name;
    d.is_fd = 1'b1;
    d.fu = fu;
    d.op = 5'(op);
    d.fmt_d = fmt_d;
    d.has_rm = has_rm;
    d.dirty = dirty;
    d.port = port;
    // regs: one letter a register: x / f for rd, then rs1, then rs2 ('-' unused), then rs3
    d.rd_x = regs[0] == "x";
    d.rd_f = regs[0] == "f";
    d.rs1_x = regs[1] == "x";
    d.rs1_f = regs[1] == "f";
    d.rs2_f = regs.len() > 2 && regs[2] == "f";
    d.rs3_f = regs.len() > 3 && regs[3] == "f";
    return d;
  endfunction

  function automatic string fmt_name(bit d);
    return d ? ".d" : ".s";
  endfunction

  function automatic string int_name(bit [1:0] k);
    case (k)
      2'd0: return "w";
      2'd1: return "wu";
      2'd2: return "l";
      default: return "lu";
    endcase
  endfunction

  // OP-FP (fmt already checked to be S or D)
  function automatic ref_desc_t dec_op_fp(bit [31:0] x);
    bit [4:0] f5;
    bit d;
    bit [4:0] r2;
    bit [2:0] f3;
    string s;
    f5 = x[31:27];
    d = x[25];
    r2 = x[24:20];
    f3 = x[14:12];
    s = fmt_name(d);
    case (f5)
      5'b00000: return fp_insn({"fadd", s}, FU_FMA, FP_ADD, d, "fff", 1, 1, RP_FP_ANY);
      5'b00001: return fp_insn({"fsub", s}, FU_FMA, FP_SUB, d, "fff", 1, 1, RP_FP_ANY);
      5'b00010: return fp_insn({"fmul", s}, FU_FMA, FP_MUL, d, "fff", 1, 1, RP_FP_ANY);
      5'b00011: return fp_insn({"fdiv", s}, FU_FDIV, FP_DIV, d, "fff", 1, 1, RP_FP1);
      5'b01011: begin
        if (r2 != 0) return blank("fsqrt rs2 not 0");
        return fp_insn({"fsqrt", s}, FU_FDIV, FP_SQRT, d, "ff", 1, 1, RP_FP1);
      end
      5'b00100: begin
        case (f3)
          3'd0: return fp_insn({"fsgnj", s}, FU_FMISC, FP_SGNJ, d, "fff", 0, 1, RP_FP0);
          3'd1: return fp_insn({"fsgnjn", s}, FU_FMISC, FP_SGNJN, d, "fff", 0, 1, RP_FP0);
          3'd2: return fp_insn({"fsgnjx", s}, FU_FMISC, FP_SGNJX, d, "fff", 0, 1, RP_FP0);
          default: return blank("fsgnj funct3");
        endcase
      end
      5'b00101: begin
        case (f3)
          3'd0: return fp_insn({"fmin", s}, FU_FMISC, FP_MIN, d, "fff", 0, 1, RP_FP0);
          3'd1: return fp_insn({"fmax", s}, FU_FMISC, FP_MAX, d, "fff", 0, 1, RP_FP0);
          default: return blank("fmin/fmax funct3");
        endcase
      end
      5'b10100: begin
        // Compares write an integer register; they raise NV, so they set FS Dirty
        case (f3)
          3'd2: return fp_insn({"feq", s}, FU_FMISC, FP_EQ, d, "xff", 0, 1, RP_FP0);
          3'd1: return fp_insn({"flt", s}, FU_FMISC, FP_LT, d, "xff", 0, 1, RP_FP0);
          3'd0: return fp_insn({"fle", s}, FU_FMISC, FP_LE, d, "xff", 0, 1, RP_FP0);
          default: return blank("compare funct3");
        endcase
      end
      5'b11100: begin
        if (r2 != 0) return blank("fmv.x/fclass rs2 not 0");
        case (f3)
          3'd0: begin
            return fp_insn(d ? "fmv.x.d" : "fmv.x.w", FU_FMISC, FP_MV_X_F, d, "xf", 0, 0, RP_FP0);
          end
          3'd1: return fp_insn({"fclass", s}, FU_FMISC, FP_CLASS, d, "xf", 0, 0, RP_FP0);
          default: return blank("fmv.x/fclass funct3");
        endcase
      end
      5'b11110: begin
        if (r2 != 0) return blank("fmv.f.x rs2 not 0");
        if (f3 != 0) return blank("fmv.f.x funct3");
        return fp_insn(d ? "fmv.d.x" : "fmv.w.x", FU_FMISC, FP_MV_F_X, d, "fx", 0, 1, RP_FP1);
      end
      5'b11000: begin
        if (r2 > 3) return blank("fcvt.int.fp rs2");
        return fp_insn({"fcvt.", int_name(r2[1:0]), s}, FU_FCVT, FP_CVT_X_F, d, "xf", 1, 1, RP_FP0);
      end
      5'b11010: begin
        if (r2 > 3) return blank("fcvt.fp.int rs2");
        return fp_insn({"fcvt", s, ".", int_name(r2[1:0])}, FU_FCVT, FP_CVT_F_X, d, "fx", 1, 1,
                       RP_FP1);
      end
      5'b01000: begin
        // The result's format is fmt; rs2 names the source format, which must be the other one
        if (!d && r2 == 5'd1) begin
          return fp_insn("fcvt.s.d", FU_FCVT, FP_CVT_F_F, 0, "ff", 1, 1, RP_FP0);
        end
        if (d && r2 == 5'd0) begin
          return fp_insn("fcvt.d.s", FU_FCVT, FP_CVT_F_F, 1, "ff", 1, 1, RP_FP0);
        end
        return blank("fcvt.fp.fp rs2");
      end
      default: return blank("op-fp funct5");
    endcase
  endfunction

  function automatic ref_desc_t mem_insn(string name, bit store, bit fp, bit dbl);
    ref_desc_t d;
    d = blank("");
    d.legal = 1'b1;
    d.name = name;
    d.is_fd = fp;
    d.fu = store ? FU_STORE : FU_LOAD;
    d.op = store ? 5'(MEM_STORE) : 5'(MEM_LOAD);
    d.rs1_x = 1'b1;
    d.rd_x = !store && !fp;
    d.rd_f = !store && fp;
    d.rs2_x = store && !fp;
    d.rs2_f = store && fp;
    d.msize = dbl ? MEM_SIZE_D : MEM_SIZE_W;
    d.fmt_d = fp && dbl;
    // FP loads write an FP register; FP stores change no FP state
    d.dirty = fp && !store;
    d.imm_i = !store;
    d.imm_s = store;
    d.port = store ? RP_STORE : RP_LOAD;
    return d;
  endfunction

  // Structural decode of a 32-bit word of the scope (FS and frm not applied)
  function automatic ref_desc_t ref_desc(bit [31:0] x);
    bit [6:0] opc;
    bit [2:0] f3;
    ref_desc_t d;
    opc = x[6:0];
    f3 = x[14:12];
    if (x[1:0] != 2'b11) return blank("bits 1:0 not 11");
    if (unlisted_opcode(opc)) return blank("unlisted major opcode");
    case (opc)
      FOPC_LOAD: return mem_insn("ld", 0, 0, 1);
      FOPC_STORE: return mem_insn("sd", 1, 0, 1);
      FOPC_LOAD_FP: begin
        if (f3 == 3'b010) return mem_insn("flw", 0, 1, 0);
        if (f3 == 3'b011) return mem_insn("fld", 0, 1, 1);
        return blank("load-fp width");
      end
      FOPC_STORE_FP: begin
        if (f3 == 3'b010) return mem_insn("fsw", 1, 1, 0);
        if (f3 == 3'b011) return mem_insn("fsd", 1, 1, 1);
        return blank("store-fp width");
      end
      FOPC_MADD, FOPC_MSUB, FOPC_NMSUB, FOPC_NMADD: begin
        fp_op_e o;
        string n;
        if (x[26]) return blank("fmt H or Q");
        case (opc)
          FOPC_MADD: begin
            o = FP_MADD;
            n = "fmadd";
          end
          FOPC_MSUB: begin
            o = FP_MSUB;
            n = "fmsub";
          end
          FOPC_NMSUB: begin
            o = FP_NMSUB;
            n = "fnmsub";
          end
          default: begin
            o = FP_NMADD;
            n = "fnmadd";
          end
        endcase
        d = fp_insn({n, fmt_name(x[25])}, FU_FMA, o, x[25], "ffff", 1, 1, RP_FP_ANY);
        return d;
      end
      FOPC_OP_FP: begin
        if (x[26]) return blank("fmt H or Q");
        return dec_op_fp(x);
      end
      default: begin
        tb_common_pkg::tb_fail($sformatf("FP decode reference: %08x is outside its scope", x));
        return blank("");
      end
    endcase
  endfunction

  // Full decode: the structure, then the state rules (FS Off, reserved rm, DYN with a
  // reserved frm)
  function automatic ref_desc_t ref_decode(bit [31:0] x, fs_e fs, bit [2:0] frm);
    ref_desc_t d;
    d = ref_desc(x);
    if (!d.legal) return d;
    if (d.is_fd && fs == FS_OFF) return blank("FS Off");
    if (d.has_rm && (x[14:12] == 3'd5 || x[14:12] == 3'd6)) return blank("rm 5 or 6");
    if (d.has_rm && x[14:12] == 3'd7 && frm > 3'd4) return blank("DYN with frm 5 to 7");
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // RVC: the parcels of quadrants 0 and 2 with funct3 001, 011, 101, 111 (the FP slots of
  // RV32C and RV64C). 0 for a reserved code point.
  // ---------------------------------------------------------------------------
  function automatic bit c_scope(bit [15:0] p);
    return (p[1:0] == 2'b00 || p[1:0] == 2'b10) && p[13] == 1'b1;
  endfunction

  function automatic bit [31:0] enc_i(bit [6:0] opc, bit [2:0] f3, bit [4:0] rd, bit [4:0] rs1,
                                      bit [11:0] imm);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function automatic bit [31:0] enc_s(bit [6:0] opc, bit [2:0] f3, bit [4:0] rs1, bit [4:0] rs2,
                                      bit [11:0] imm);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  function automatic bit ref_expand_c(bit [15:0] p, output bit [31:0] x);
    bit [11:0] u8;   // C.FLD, C.FSD, C.LD, C.SD: uimm[5:3] = 12:10, uimm[7:6] = 6:5
    bit [11:0] ul;   // C.FLDSP, C.LDSP: uimm[5] = 12, uimm[4:3] = 6:5, uimm[8:6] = 4:2
    bit [11:0] us;   // C.FSDSP, C.SDSP: uimm[5:3] = 12:10, uimm[8:6] = 9:7
    bit [4:0] rp_lo;  // rd' / rs2' = 8 + bits 4:2
    bit [4:0] rp_hi;  // rs1' = 8 + bits 9:7
    u8 = {4'd0, p[6:5], p[12:10], 3'd0};
    ul = {3'd0, p[4:2], p[12], p[6:5], 3'd0};
    us = {3'd0, p[9:7], p[12:10], 3'd0};
    rp_lo = {2'b01, p[4:2]};
    rp_hi = {2'b01, p[9:7]};
    x = '0;
    case ({
      p[1:0], p[15:13]
    })
      5'b00_001: x = enc_i(FOPC_LOAD_FP, 3'b011, rp_lo, rp_hi, u8);  // C.FLD
      5'b00_011: x = enc_i(FOPC_LOAD, 3'b011, rp_lo, rp_hi, u8);  // C.LD (RV32: C.FLW)
      5'b00_101: x = enc_s(FOPC_STORE_FP, 3'b011, rp_hi, rp_lo, u8);  // C.FSD
      5'b00_111: x = enc_s(FOPC_STORE, 3'b011, rp_hi, rp_lo, u8);  // C.SD (RV32: C.FSW)
      5'b10_001: x = enc_i(FOPC_LOAD_FP, 3'b011, p[11:7], 5'd2, ul);  // C.FLDSP (f0 too)
      5'b10_011: begin  // C.LDSP (RV32: C.FLWSP); rd = x0 is reserved
        if (p[11:7] == 5'd0) return 1'b0;
        x = enc_i(FOPC_LOAD, 3'b011, p[11:7], 5'd2, ul);
      end
      5'b10_101: x = enc_s(FOPC_STORE_FP, 3'b011, 5'd2, p[6:2], us);  // C.FSDSP
      5'b10_111: x = enc_s(FOPC_STORE, 3'b011, 5'd2, p[6:2], us);  // C.SDSP (RV32: C.FSWSP)
      default: begin
        tb_common_pkg::tb_fail($sformatf("FP decode reference: parcel %04x is outside its scope", p
                               ));
      end
    endcase
    return 1'b1;
  endfunction

  function automatic string c_name(bit [15:0] p);
    case ({
      p[1:0], p[15:13]
    })
      5'b00_001: return "c.fld";
      5'b00_011: return "c.ld";
      5'b00_101: return "c.fsd";
      5'b00_111: return "c.sd";
      5'b10_001: return "c.fldsp";
      5'b10_011: return "c.ldsp";
      5'b10_101: return "c.fsdsp";
      default: return "c.sdsp";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Expected decoder output for a fetch slot of the scope
  // ---------------------------------------------------------------------------
  function automatic dec_uop_t ref_uop(fetch_slot_t s, bit group_en, fs_e fs, bit [2:0] frm,
                                       output ref_desc_t d);
    dec_uop_t u;
    bit [31:0] x;
    bit ok;
    u = '0;
    u.ftq_idx = s.ftq_idx;
    u.ftq_offset = s.ftq_offset;
    u.insn = s.is_rvc ? {16'd0, s.insn[15:0]} : s.insn;
    u.is_rvc = s.is_rvc;
    u.pred_taken = s.pred_taken;
    u.mop_ptr = s.mop_ptr;
    u.mop_ptr.valid = s.mop_ptr.valid && group_en;
    u.trig = TRIG_NONE;
    u.trig_exec = '0;
    u.fu = FU_SYS;
    u.src1_sel = SRC1_REG;
    u.src2_sel = SRC2_REG;
    u.mem_size = MEM_SIZE_B;
    u.fp_fmt = FP_FMT_S;
    if (s.exc.valid) begin
      d = blank("fetch exception");
      u.exc = s.exc;
      return u;
    end
    if (s.is_rvc) begin
      ok = ref_expand_c(s.insn[15:0], x);
    end else begin
      ok = 1'b1;
      x = s.insn;
    end
    if (!ok) begin
      d = blank("reserved RVC");
    end else begin
      d = ref_decode(x, fs, frm);
    end
    if (!d.legal) begin
      u.exc.valid = 1'b1;
      u.exc.code = EXC_ILLEGAL_INSN;
      u.exc.second_parcel = 1'b0;
      return u;
    end
    u.fu = d.fu;
    u.op = uop_op_u'(d.op);
    u.mem_size = d.msize;
    u.src2_sel = (d.imm_i || d.imm_s) ? SRC2_IMM : SRC2_REG;
    if (d.imm_i) u.imm = {{20{x[31]}}, x[31:20]};
    if (d.imm_s) u.imm = {{20{x[31]}}, x[31:25], x[11:7]};
    u.rd = x[11:7];
    u.rs1 = x[19:15];
    u.rs2 = x[24:20];
    u.rs3 = x[31:27];
    // f0 is an ordinary register; x0 is never valid
    u.rd_valid = d.rd_f || (d.rd_x && x[11:7] != 5'd0);
    u.rs1_valid = d.rs1_f || (d.rs1_x && x[19:15] != 5'd0);
    u.rs2_valid = d.rs2_f || (d.rs2_x && x[24:20] != 5'd0);
    u.rs3_valid = d.rs3_f;
    u.rd_fp = d.rd_f;
    u.rs1_fp = d.rs1_f;
    u.rs2_fp = d.rs2_f;
    u.fp_fmt = d.fmt_d ? FP_FMT_D : FP_FMT_S;
    u.fp_rm = !d.has_rm ? 3'd0 : (x[14:12] == 3'd7) ? frm : x[14:12];
    u.fp_dirty = d.dirty;
    return u;
  endfunction

  // Issue port class implied by a decoded uop's fu and op, by the port table of the chapter
  // "F and D in the core" (for the uops of this scope)
  function automatic ref_port_e port_of_uop(dec_uop_t u);
    if (u.exc.valid) return RP_NONE;
    case (u.fu)
      FU_LOAD: return RP_LOAD;
      FU_STORE: return RP_STORE;
      FU_FMA: return RP_FP_ANY;
      FU_FDIV: return RP_FP1;
      FU_FMISC: return (u.op.fp == FP_MV_F_X) ? RP_FP1 : RP_FP0;
      FU_FCVT: return (u.op.fp == FP_CVT_F_X) ? RP_FP1 : RP_FP0;
      default: return RP_NONE;
    endcase
  endfunction

endpackage
