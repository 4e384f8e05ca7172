// wh_model_fpu: F and D instructions of the reference model (static functions), after
// the F and D chapters of the unprivileged specification for RV64: decode of every F and
// D encoding with its reserved fields and rounding mode, and the result and flags of each
// operation on 64-bit register values. A binary32 operand that is not NaN-boxed reads as
// the canonical NaN (every operation but FSW and FMV.X.W, which move the low 32 bits);
// binary32 results are NaN-boxed and NaN results are the canonical NaN. Sign injection,
// FMIN/FMAX (the 2.2 F chapter: a quiet NaN operand loses to a number, -0 < +0, NV only
// for a signalling NaN), the compares (FEQ signals only for a signalling NaN, FLT and FLE
// for any NaN), FCLASS and the moves are written here; the rounding operations (FMA
// forms, FADD to FSQRT, every FCVT) call the DPI-C reference of the FP unit benches.
class wh_model_fpu;
  localparam bit [6:0] OPC_LOAD_FP = 7'h07;
  localparam bit [6:0] OPC_STORE_FP = 7'h27;
  localparam bit [6:0] OPC_MADD = 7'h43;
  localparam bit [6:0] OPC_MSUB = 7'h47;
  localparam bit [6:0] OPC_NMSUB = 7'h4B;
  localparam bit [6:0] OPC_NMADD = 7'h4F;
  localparam bit [6:0] OPC_OP_FP = 7'h53;
  localparam bit [31:0] CANON_S = 32'h7FC0_0000;
  localparam bit [63:0] CANON_D = 64'h7FF8_0000_0000_0000;
  // fflags bits
  localparam bit [4:0] FL_NV = 5'h10;
  // Rounding modes
  localparam bit [2:0] RM_DYN = 3'd7;
  localparam bit [2:0] RM_MAX = 3'd4;  // RMM; 5 and 6 are reserved, 7 is DYN

  // True for the major opcodes of F and D.
  static function bit is_fp_opcode(bit [6:0] opc);
    return opc inside {OPC_LOAD_FP, OPC_STORE_FP, OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD,
                       OPC_OP_FP};
  endfunction

  // ---------------------------------------------------------------------------
  // Values (each helper reads only the bits of its format)
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Value bits of a register in format dbl (binary32 zero-extended; not NaN-boxed: the
  // canonical NaN).
  static function bit [63:0] unbox(bit dbl, bit [63:0] r);
    if (dbl) return r;
    if (r[63:32] == 32'hFFFF_FFFF) return {32'd0, r[31:0]};
    return {32'd0, CANON_S};
  endfunction

  // Register value of a result in format dbl.
  static function bit [63:0] box(bit dbl, bit [63:0] v);
    return dbl ? v : {32'hFFFF_FFFF, v[31:0]};
  endfunction

  static function bit sign_of(bit dbl, bit [63:0] v);
    return dbl ? v[63] : v[31];
  endfunction

  static function bit [63:0] mag_of(bit dbl, bit [63:0] v);
    return dbl ? {1'b0, v[62:0]} : {33'd0, v[30:0]};
  endfunction

  static function bit is_nan(bit dbl, bit [63:0] v);
    return dbl ? (v[62:52] == '1 && v[51:0] != '0) : (v[30:23] == '1 && v[22:0] != '0);
  endfunction

  static function bit is_snan(bit dbl, bit [63:0] v);
    return is_nan(dbl, v) && !(dbl ? v[51] : v[22]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  static function bit [63:0] canon(bit dbl);
    return dbl ? CANON_D : {32'd0, CANON_S};
  endfunction

  // a < b for values that are not NaNs (-0 == +0).
  static function bit less(bit dbl, bit [63:0] a, bit [63:0] b);
    bit [63:0] ma;
    bit [63:0] mb;
    bit        sa;
    bit        sb;
    ma = mag_of(dbl, a);
    mb = mag_of(dbl, b);
    sa = sign_of(dbl, a);
    sb = sign_of(dbl, b);
    if (sa != sb) return sa && !(ma == '0 && mb == '0);
    if (!sa) return ma < mb;
    return ma > mb;
  endfunction

  // a == b for values that are not NaNs (-0 == +0).
  static function bit equal(bit dbl, bit [63:0] a, bit [63:0] b);
    if (mag_of(dbl, a) == '0 && mag_of(dbl, b) == '0) return 1'b1;
    return a == b;
  endfunction

  // FCLASS mask of a value.
  static function bit [9:0] classify(bit dbl, bit [63:0] v);
    bit        s;
    bit        e_ones;
    bit        e_zero;
    bit        m_zero;
    bit [9:0]  r;
    s = sign_of(dbl, v);
    e_ones = dbl ? (v[62:52] == '1) : (v[30:23] == '1);
    e_zero = dbl ? (v[62:52] == '0) : (v[30:23] == '0);
    m_zero = dbl ? (v[51:0] == '0) : (v[22:0] == '0);
    r = '0;
    if (e_ones && m_zero) r[s?0 : 7] = 1'b1;  // infinity
    else if (e_ones) r[is_snan(dbl, v)?8 : 9] = 1'b1;  // NaN
    else if (e_zero && m_zero) r[s?3 : 4] = 1'b1;  // zero
    else if (e_zero) r[s?2 : 5] = 1'b1;  // subnormal
    else r[s?1 : 6] = 1'b1;  // normal
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  // Rounding mode of field f3: DYN takes frm; returns 0 for a reserved result (5, 6, 7).
  static function bit resolve_rm(bit [2:0] f3, bit [2:0] frm, output bit [2:0] rm);
    rm = (f3 == RM_DYN) ? frm : f3;
    return rm <= RM_MAX;
  endfunction

  // Decodes insn (an F or D major opcode). Returns 0 for an illegal encoding: a reserved
  // fmt (H, Q) or width, a reserved rounding mode, an rs2 or funct3 value the instruction
  // does not define. mstatus.FS is checked by the caller.
  static function bit decode(bit [31:0] insn, bit [2:0] frm, output wh_fp_insn_t d);
    bit [6:0] opc;
    bit [2:0] f3;
    bit [4:0] f5;
    bit [1:0] fmt;
    bit [4:0] rs2;
    opc = insn[6:0];
    f3 = insn[14:12];
    f5 = insn[31:27];
    fmt = insn[26:25];
    rs2 = insn[24:20];
    d = '{op: FPO_LOAD, default: '0};
    d.rd = insn[11:7];
    d.rs1 = insn[19:15];
    d.rs2 = rs2;
    d.rs3 = insn[31:27];
    d.dbl = fmt[0];
    d.dirty = 1'b1;
    case (opc)
      OPC_LOAD_FP: begin
        if (f3 != 3'b010 && f3 != 3'b011) return 1'b0;
        d.op = FPO_LOAD;
        d.dbl = f3[0];
        d.size = f3[0] ? 8 : 4;
        d.imm = {{52{insn[31]}}, insn[31:20]};
        d.rs1_int = 1'b1;
        d.rd_fp = 1'b1;
        return 1'b1;
      end
      OPC_STORE_FP: begin
        if (f3 != 3'b010 && f3 != 3'b011) return 1'b0;
        d.op = FPO_STORE;
        d.dbl = f3[0];
        d.size = f3[0] ? 8 : 4;
        d.imm = {{52{insn[31]}}, insn[31:25], insn[11:7]};
        d.rs1_int = 1'b1;
        d.rs2_fp = 1'b1;
        d.dirty = 1'b0;
        return 1'b1;
      end
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        if (fmt[1]) return 1'b0;
        if (!resolve_rm(f3, frm, d.rm)) return 1'b0;
        case (opc)
          OPC_MADD: d.op = FPO_MADD;
          OPC_MSUB: d.op = FPO_MSUB;
          OPC_NMSUB: d.op = FPO_NMSUB;
          default: d.op = FPO_NMADD;
        endcase
        d.rs1_fp = 1'b1;
        d.rs2_fp = 1'b1;
        d.rs3_fp = 1'b1;
        d.rd_fp = 1'b1;
        return 1'b1;
      end
      OPC_OP_FP: begin
        if (fmt[1]) return 1'b0;
        return decode_op_fp(f5, f3, rs2, frm, d);
      end
      default: return 1'b0;
    endcase
  endfunction

  // OP-FP: funct5 f5, format already checked.
  static function bit decode_op_fp(bit [4:0] f5, bit [2:0] f3, bit [4:0] rs2, bit [2:0] frm,
                                   inout wh_fp_insn_t d);
    case (f5)
      5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
        if (!resolve_rm(f3, frm, d.rm)) return 1'b0;
        case (f5[1:0])
          2'b00: d.op = FPO_ADD;
          2'b01: d.op = FPO_SUB;
          2'b10: d.op = FPO_MUL;
          default: d.op = FPO_DIV;
        endcase
        d.rs1_fp = 1'b1;
        d.rs2_fp = 1'b1;
        d.rd_fp = 1'b1;
      end
      5'b01011: begin
        if (rs2 != 5'd0 || !resolve_rm(f3, frm, d.rm)) return 1'b0;
        d.op = FPO_SQRT;
        d.rs1_fp = 1'b1;
        d.rd_fp = 1'b1;
      end
      5'b00100: begin
        case (f3)
          3'b000: d.op = FPO_SGNJ;
          3'b001: d.op = FPO_SGNJN;
          3'b010: d.op = FPO_SGNJX;
          default: return 1'b0;
        endcase
        d.rs1_fp = 1'b1;
        d.rs2_fp = 1'b1;
        d.rd_fp = 1'b1;
      end
      5'b00101: begin
        if (f3 == 3'b000) d.op = FPO_MIN;
        else if (f3 == 3'b001) d.op = FPO_MAX;
        else return 1'b0;
        d.rs1_fp = 1'b1;
        d.rs2_fp = 1'b1;
        d.rd_fp = 1'b1;
      end
      5'b01000: begin
        // FCVT.S.D (fmt S, rs2 1) and FCVT.D.S (fmt D, rs2 0); dbl is the result format.
        if (rs2 != {4'd0, !d.dbl} || !resolve_rm(f3, frm, d.rm)) return 1'b0;
        d.op = FPO_CVT_F_F;
        d.rs1_fp = 1'b1;
        d.rd_fp = 1'b1;
      end
      5'b10100: begin
        case (f3)
          3'b010: d.op = FPO_EQ;
          3'b001: d.op = FPO_LT;
          3'b000: d.op = FPO_LE;
          default: return 1'b0;
        endcase
        d.rs1_fp = 1'b1;
        d.rs2_fp = 1'b1;
        d.rd_int = 1'b1;
      end
      5'b11000: begin
        if (rs2[4:2] != 3'd0 || !resolve_rm(f3, frm, d.rm)) return 1'b0;
        d.op = FPO_CVT_X_F;
        d.ifmt = rs2[1:0];
        d.rs1_fp = 1'b1;
        d.rd_int = 1'b1;
      end
      5'b11010: begin
        if (rs2[4:2] != 3'd0 || !resolve_rm(f3, frm, d.rm)) return 1'b0;
        d.op = FPO_CVT_F_X;
        d.ifmt = rs2[1:0];
        d.rs1_int = 1'b1;
        d.rd_fp = 1'b1;
      end
      5'b11100: begin
        if (rs2 != 5'd0) return 1'b0;
        if (f3 == 3'b000) d.op = FPO_MV_X_F;
        else if (f3 == 3'b001) d.op = FPO_CLASS;
        else return 1'b0;
        d.rs1_fp = 1'b1;
        d.rd_int = 1'b1;
        d.dirty = 1'b0;
      end
      5'b11110: begin
        if (rs2 != 5'd0 || f3 != 3'b000) return 1'b0;
        d.op = FPO_MV_F_X;
        d.rs1_int = 1'b1;
        d.rd_fp = 1'b1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Execution
  // ---------------------------------------------------------------------------
  // Result of a decoded operation (not a load or store) on FP register values a (rs1), b
  // (rs2), c (rs3) and x register value xa (rs1); flags are the fflags bits it raises.
  static function bit [63:0] compute(wh_fp_insn_t d, bit [63:0] a, bit [63:0] b, bit [63:0] c,
                                     bit [63:0] xa, output bit [4:0] flags);
    // The reference returns the flags in bits 4:0 of an int.
    /* verilator lint_off UNUSEDSIGNAL */
    int        fl;
    /* verilator lint_on UNUSEDSIGNAL */
    int        fmt;
    bit [63:0] r;
    fl = 0;
    fmt = d.dbl ? 1 : 0;
    case (d.op)
      FPO_MADD: r = fpref_fma(0, fmt, int'(d.rm), a, b, c, fl);
      FPO_MSUB: r = fpref_fma(1, fmt, int'(d.rm), a, b, c, fl);
      FPO_NMSUB: r = fpref_fma(2, fmt, int'(d.rm), a, b, c, fl);
      FPO_NMADD: r = fpref_fma(3, fmt, int'(d.rm), a, b, c, fl);
      FPO_ADD: r = fpref_fma(4, fmt, int'(d.rm), a, b, 64'd0, fl);
      FPO_SUB: r = fpref_fma(5, fmt, int'(d.rm), a, b, 64'd0, fl);
      FPO_MUL: r = fpref_fma(6, fmt, int'(d.rm), a, b, 64'd0, fl);
      FPO_DIV: r = fpref_divsqrt(0, fmt, int'(d.rm), a, b, fl);
      FPO_SQRT: r = fpref_divsqrt(1, fmt, int'(d.rm), a, 64'd0, fl);
      FPO_CVT_F_F: r = fpref_cvt(0, fmt, 0, int'(d.rm), a, fl);
      FPO_CVT_X_F: r = fpref_cvt(1, fmt, int'(d.ifmt), int'(d.rm), a, fl);
      FPO_CVT_F_X: r = fpref_cvt(2, fmt, int'(d.ifmt), int'(d.rm), xa, fl);
      FPO_SGNJ, FPO_SGNJN, FPO_SGNJX, FPO_MIN, FPO_MAX, FPO_EQ, FPO_LT, FPO_LE, FPO_CLASS,
          FPO_MV_X_F, FPO_MV_F_X:
      r = compute_misc(d, a, b, xa, fl);
      FPO_LOAD, FPO_STORE: r = 64'd0;  // executed by the hart
      default: r = 64'd0;
    endcase
    flags = 5'(fl);
    return r;
  endfunction

  // The operations without rounding.
  static function bit [63:0] compute_misc(wh_fp_insn_t d, bit [63:0] a, bit [63:0] b, bit [63:0] xa,
                                          inout int fl);
    bit [63:0] va;
    bit [63:0] vb;
    bit        s;
    bit        a_lt_b;
    va = unbox(d.dbl, a);
    vb = unbox(d.dbl, b);
    case (d.op)
      FPO_SGNJ, FPO_SGNJN, FPO_SGNJX: begin
        s = sign_of(d.dbl, vb);
        if (d.op == FPO_SGNJN) s = !s;
        if (d.op == FPO_SGNJX) s = s ^ sign_of(d.dbl, va);
        if (d.dbl) return {s, va[62:0]};
        return box(1'b0, {32'd0, s, va[30:0]});
      end
      FPO_MIN, FPO_MAX: begin
        if (is_snan(d.dbl, va) || is_snan(d.dbl, vb)) fl = int'(FL_NV);
        if (is_nan(d.dbl, va) && is_nan(d.dbl, vb)) return box(d.dbl, canon(d.dbl));
        if (is_nan(d.dbl, va)) return box(d.dbl, vb);
        if (is_nan(d.dbl, vb)) return box(d.dbl, va);
        // For these two, -0 is less than +0.
        a_lt_b = less(d.dbl, va, vb) || (mag_of(d.dbl, va) == '0 && mag_of(d.dbl, vb) == '0 &&
                                         sign_of(d.dbl, va) && !sign_of(d.dbl, vb));
        if (d.op == FPO_MIN) return box(d.dbl, a_lt_b ? va : vb);
        return box(d.dbl, a_lt_b ? vb : va);
      end
      FPO_EQ: begin
        if (is_snan(d.dbl, va) || is_snan(d.dbl, vb)) fl = int'(FL_NV);
        if (is_nan(d.dbl, va) || is_nan(d.dbl, vb)) return 64'd0;
        return {63'd0, equal(d.dbl, va, vb)};
      end
      FPO_LT, FPO_LE: begin
        if (is_nan(d.dbl, va) || is_nan(d.dbl, vb)) begin
          fl = int'(FL_NV);
          return 64'd0;
        end
        if (d.op == FPO_LT) return {63'd0, less(d.dbl, va, vb)};
        return {63'd0, less(d.dbl, va, vb) || equal(d.dbl, va, vb)};
      end
      FPO_CLASS: return {54'd0, classify(d.dbl, va)};
      // The moves transfer the bits: FMV.X.W takes the low 32 bits, boxed or not.
      FPO_MV_X_F: return d.dbl ? a : {{32{a[31]}}, a[31:0]};
      FPO_MV_F_X: return box(d.dbl, xa);
      // the rounding operations, loads and stores are not computed here
      FPO_LOAD, FPO_STORE, FPO_MADD, FPO_MSUB, FPO_NMSUB, FPO_NMADD, FPO_ADD, FPO_SUB, FPO_MUL,
          FPO_DIV, FPO_SQRT, FPO_CVT_F_F, FPO_CVT_X_F, FPO_CVT_F_X:
      return 64'd0;
      default: return 64'd0;
    endcase
  endfunction
endclass
