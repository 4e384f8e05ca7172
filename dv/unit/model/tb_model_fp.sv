// tb_model_fp: unit test of the reference model's F and D support against vectors
// computed by hand from the F and D chapters of the unprivileged specification (IEEE
// 754-2008 rounding in the five modes, flags, NaN-boxing, canonical NaNs, FMIN/FMAX of F
// 2.2, compare signalling, FCLASS, conversion saturation) and the privileged
// specification (mstatus.FS and SD, sstatus, misa, fcsr access).
// Operation vectors: each instruction is executed alone by a fresh model at 0x8000_0000
// with rs1 = 11 (f11 and x11 hold the first operand), rs2 = f12, rs3 = f13 and rd = 14,
// mstatus.FS Initial and fflags clear; the check is the destination (class, number, 64
// bits), the accrued flags, FS (Dirty, or Initial for FCLASS and FMV.X.*), or an
// illegal-instruction trap with the instruction as tval that leaves fflags and FS alone.
// Sequences: FP loads and stores (NaN-boxing of FLW, FSW of an unboxed register, a
// misaligned FLD, FS after a store), the four RVC forms, the FP CSRs (fcsr layout,
// reserved bits, FS Dirty on a write, SD in mstatus and sstatus, flag accrual), misa,
// and traps while FS is Off. The DPI-C reference's own self-test runs first.
// Untimed; each model run is one or a few steps.
module tb_model_fp;
  import wh_model_pkg::*;

  // Self-test of the DPI-C reference (hand-computed vectors): the number of mismatches.
  import "DPI-C" function int fpref_selftest();

  localparam bit [63:0] CODE = 64'h8000_0000;
  localparam bit [63:0] DATA = 64'h8000_1000;
  localparam bit [6:0] OP_FP = 7'h53;
  localparam bit [2:0] RNE = 3'd0;
  localparam bit [2:0] RTZ = 3'd1;
  localparam bit [2:0] RDN = 3'd2;
  localparam bit [2:0] RUP = 3'd3;
  localparam bit [2:0] RMM = 3'd4;
  localparam bit [2:0] DYN = 3'd7;
  localparam bit [1:0] FS_INITIAL = 2'd1;
  localparam bit [1:0] FS_CLEAN = 2'd2;
  localparam bit [1:0] FS_DIRTY = 2'd3;
  localparam bit [4:0] NX = 5'h01;
  localparam bit [4:0] UF = 5'h02;
  localparam bit [4:0] OF = 5'h04;
  localparam bit [4:0] DZ = 5'h08;
  localparam bit [4:0] NV = 5'h10;
  // Binary64 constants
  localparam bit [63:0] D_1 = 64'h3FF0_0000_0000_0000;
  localparam bit [63:0] D_M1 = 64'hBFF0_0000_0000_0000;
  localparam bit [63:0] D_2 = 64'h4000_0000_0000_0000;
  localparam bit [63:0] D_QNAN = 64'h7FF8_0000_0000_0000;
  localparam bit [63:0] D_SNAN = 64'h7FF0_0000_0000_0001;
  localparam bit [63:0] D_INF = 64'h7FF0_0000_0000_0000;
  localparam bit [63:0] D_NZERO = 64'h8000_0000_0000_0000;
  localparam bit [63:0] S_QNAN = 64'hFFFF_FFFF_7FC0_0000;

  typedef struct {
    string     name;
    bit [31:0] insn;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] c;
    bit [2:0]  frm;
    bit        illegal;
    bit        fp;       // FP destination (else x14)
    bit [63:0] res;
    bit [4:0]  flags;
  } vec_t;

  vec_t vecs[$];
  int   n_fail;
  int   n_pass;

  // NaN-boxed binary32 register value.
  function automatic bit [63:0] s(bit [31:0] v);
    return {32'hFFFF_FFFF, v};
  endfunction

  // OP-FP with rs1 11, rs2 field r2, rd 14.
  function automatic bit [31:0] opf(bit [4:0] f5, bit dbl, bit [4:0] r2, bit [2:0] f3);
    return {f5, 1'b0, dbl, r2, 5'd11, f3, 5'd14, OP_FP};
  endfunction

  // Two-operand OP-FP with rs2 12.
  function automatic bit [31:0] op2(bit [4:0] f5, bit dbl, bit [2:0] f3);
    return opf(f5, dbl, 5'd12, f3);
  endfunction

  // R4 form (rs3 13).
  function automatic bit [31:0] r4(bit [6:0] opc, bit dbl, bit [2:0] rm);
    return {5'd13, 1'b0, dbl, 5'd12, 5'd11, rm, 5'd14, opc};
  endfunction

  function automatic void add(string name, bit [31:0] insn, bit [63:0] a, bit [63:0] b,
                              bit [63:0] c, bit [2:0] frm, bit illegal, bit fp, bit [63:0] res,
                              bit [4:0] flags);
    vec_t v;
    v.name = name;
    v.insn = insn;
    v.a = a;
    v.b = b;
    v.c = c;
    v.frm = frm;
    v.illegal = illegal;
    v.fp = fp;
    v.res = res;
    v.flags = flags;
    vecs.push_back(v);
  endfunction

  // FP result, integer result, illegal.
  function automatic void af(string name, bit [31:0] insn, bit [63:0] a, bit [63:0] b, bit [63:0] c,
                             bit [2:0] frm, bit [63:0] res, bit [4:0] flags);
    add(name, insn, a, b, c, frm, 1'b0, 1'b1, res, flags);
  endfunction

  function automatic void ai(string name, bit [31:0] insn, bit [63:0] a, bit [63:0] b,
                             bit [2:0] frm, bit [63:0] res, bit [4:0] flags);
    add(name, insn, a, b, 64'd0, frm, 1'b0, 1'b0, res, flags);
  endfunction

  // The same with binary32 operands and result, NaN-boxed here.
  function automatic void afs(string name, bit [31:0] insn, bit [31:0] a, bit [31:0] b,
                              bit [31:0] c, bit [2:0] frm, bit [31:0] res, bit [4:0] flags);
    af(name, insn, s(a), s(b), s(c), frm, s(res), flags);
  endfunction

  function automatic void ais(string name, bit [31:0] insn, bit [31:0] a, bit [31:0] b,
                              bit [2:0] frm, bit [63:0] res, bit [4:0] flags);
    ai(name, insn, s(a), s(b), frm, res, flags);
  endfunction

  function automatic void ax(string name, bit [31:0] insn, bit [2:0] frm);
    add(name, insn, s(32'h3F80_0000), s(32'h3F80_0000), s(32'h3F80_0000), frm, 1'b1, 1'b0, 64'd0,
        5'd0);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Operation vectors
  // ---------------------------------------------------------------------------
  function automatic void build_vectors();
    // FADD, FSUB: 1 + 2^-24 lies halfway between 1 and 1 + 2^-23.
    afs("fadd.s 1+2", op2(5'h00, 0, RNE), 32'h3F80_0000, 32'h4000_0000, 0, 0, 32'h4040_0000, 0);
    afs("fadd.s tie RNE", op2(5'h00, 0, RNE), 32'h3F80_0000, 32'h3380_0000, 0, 0, 32'h3F80_0000,
        NX);
    afs("fadd.s tie RTZ", op2(5'h00, 0, RTZ), 32'h3F80_0000, 32'h3380_0000, 0, 0, 32'h3F80_0000,
        NX);
    afs("fadd.s tie RDN", op2(5'h00, 0, RDN), 32'h3F80_0000, 32'h3380_0000, 0, 0, 32'h3F80_0000,
        NX);
    afs("fadd.s tie RUP", op2(5'h00, 0, RUP), 32'h3F80_0000, 32'h3380_0000, 0, 0, 32'h3F80_0001,
        NX);
    afs("fadd.s tie RMM", op2(5'h00, 0, RMM), 32'h3F80_0000, 32'h3380_0000, 0, 0, 32'h3F80_0001,
        NX);
    afs("fadd.s tie DYN frm=RUP", op2(5'h00, 0, DYN), 32'h3F80_0000, 32'h3380_0000, 0, RUP,
        32'h3F80_0001, NX);
    afs("fsub.s -1-2^-24 RDN", op2(5'h01, 0, RDN), 32'hBF80_0000, 32'h3380_0000, 0, 0,
        32'hBF80_0001, NX);
    af("fsub.d 1-1 RNE", op2(5'h01, 1, RNE), D_1, D_1, 0, 0, 64'd0, 0);
    af("fsub.d 1-1 RDN", op2(5'h01, 1, RDN), D_1, D_1, 0, 0, D_NZERO, 0);
    af("fadd.d inf-inf", op2(5'h00, 1, RNE), D_INF, 64'hFFF0_0000_0000_0000, 0, 0, D_QNAN, NV);
    af("fadd.d 1+2^-53 RMM", op2(5'h00, 1, RMM), D_1, 64'h3CA0_0000_0000_0000, 0, 0,
       64'h3FF0_0000_0000_0001, NX);
    afs("fadd.s qNaN+1", op2(5'h00, 0, RNE), 32'h7FC0_0001, 32'h3F80_0000, 0, 0, 32'h7FC0_0000, 0);
    afs("fadd.s sNaN+1", op2(5'h00, 0, RNE), 32'h7F80_0001, 32'h3F80_0000, 0, 0, 32'h7FC0_0000, NV);
    af("fadd.s rs1 not boxed", op2(5'h00, 0, RNE), 64'h0000_0000_3F80_0000, s(32'h3F80_0000), 0, 0,
       S_QNAN, 0);
    // FMUL: overflow and underflow.
    afs("fmul.s max*2 RNE", op2(5'h02, 0, RNE), 32'h7F7F_FFFF, 32'h4000_0000, 0, 0, 32'h7F80_0000,
        OF | NX);
    afs("fmul.s max*2 RTZ", op2(5'h02, 0, RTZ), 32'h7F7F_FFFF, 32'h4000_0000, 0, 0, 32'h7F7F_FFFF,
        OF | NX);
    afs("fmul.s -max*2 RUP", op2(5'h02, 0, RUP), 32'hFF7F_FFFF, 32'h4000_0000, 0, 0, 32'hFF7F_FFFF,
        OF | NX);
    afs("fmul.s -max*2 RDN", op2(5'h02, 0, RDN), 32'hFF7F_FFFF, 32'h4000_0000, 0, 0, 32'hFF80_0000,
        OF | NX);
    afs("fmul.s min normal*0.5 exact", op2(5'h02, 0, RNE), 32'h0080_0000, 32'h3F00_0000, 0, 0,
        32'h0040_0000, 0);
    afs("fmul.s min subnormal*0.5 RNE", op2(5'h02, 0, RNE), 32'h0000_0001, 32'h3F00_0000, 0, 0,
        32'h0000_0000, UF | NX);
    afs("fmul.s min subnormal*0.5 RMM", op2(5'h02, 0, RMM), 32'h0000_0001, 32'h3F00_0000, 0, 0,
        32'h0000_0001, UF | NX);
    afs("fmul.s min subnormal*0.5 RUP", op2(5'h02, 0, RUP), 32'h0000_0001, 32'h3F00_0000, 0, 0,
        32'h0000_0001, UF | NX);
    af("fmul.d -1*+0", op2(5'h02, 1, RNE), D_M1, 64'd0, 0, 0, D_NZERO, 0);
    af("fmul.d inf*0", op2(5'h02, 1, RNE), D_INF, 64'd0, 0, 0, D_QNAN, NV);
    // FDIV, FSQRT
    afs("fdiv.s 1/0", op2(5'h03, 0, RNE), 32'h3F80_0000, 32'h0000_0000, 0, 0, 32'h7F80_0000, DZ);
    afs("fdiv.s -1/+0", op2(5'h03, 0, RNE), 32'hBF80_0000, 32'h0000_0000, 0, 0, 32'hFF80_0000, DZ);
    af("fdiv.d 0/0", op2(5'h03, 1, RNE), 64'd0, 64'd0, 0, 0, D_QNAN, NV);
    afs("fdiv.s 1/3 RNE", op2(5'h03, 0, RNE), 32'h3F80_0000, 32'h4040_0000, 0, 0, 32'h3EAA_AAAB,
        NX);
    afs("fdiv.s 1/3 RTZ", op2(5'h03, 0, RTZ), 32'h3F80_0000, 32'h4040_0000, 0, 0, 32'h3EAA_AAAA,
        NX);
    af("fdiv.d 1/3 RUP", op2(5'h03, 1, RUP), D_1, 64'h4008_0000_0000_0000, 0, 0,
       64'h3FD5_5555_5555_5556, NX);
    af("fdiv.d 1/3 RDN", op2(5'h03, 1, RDN), D_1, 64'h4008_0000_0000_0000, 0, 0,
       64'h3FD5_5555_5555_5555, NX);
    afs("fsqrt.s 4", opf(5'h0B, 0, 5'd0, RNE), 32'h4080_0000, 0, 0, 0, 32'h4000_0000, 0);
    afs("fsqrt.s -1", opf(5'h0B, 0, 5'd0, RNE), 32'hBF80_0000, 0, 0, 0, 32'h7FC0_0000, NV);
    af("fsqrt.d -0", opf(5'h0B, 1, 5'd0, RNE), D_NZERO, 0, 0, 0, D_NZERO, 0);
    af("fsqrt.d 2 RNE", opf(5'h0B, 1, 5'd0, RNE), D_2, 0, 0, 0, 64'h3FF6_A09E_667F_3BCD, NX);
    afs("fsqrt.s 2 RUP", opf(5'h0B, 0, 5'd0, RUP), 32'h4000_0000, 0, 0, 0, 32'h3FB5_04F4, NX);
    // R4 forms: 1 * 2 and 3.
    afs("fmadd.s 1*2+3", r4(7'h43, 0, RNE), 32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 0,
        32'h40A0_0000, 0);
    afs("fmsub.s 1*2-3", r4(7'h47, 0, RNE), 32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 0,
        32'hBF80_0000, 0);
    afs("fnmsub.s -(1*2)+3", r4(7'h4B, 0, RNE), 32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 0,
        32'h3F80_0000, 0);
    afs("fnmadd.s -(1*2)-3", r4(7'h4F, 0, RNE), 32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 0,
        32'hC0A0_0000, 0);
    af("fmadd.d inf*0+qNaN", r4(7'h43, 1, RNE), D_INF, 64'd0, 64'h7FF8_0000_0000_0123, 0, D_QNAN,
       NV);
    af("fmadd.d 1*1-1 RDN", r4(7'h43, 1, RDN), D_1, D_1, D_M1, 0, D_NZERO, 0);
    // (2^-24) * (1 + 2^-23) + 1 lies above the midpoint: not a tie
    afs("fmadd.s above half RMM", r4(7'h43, 0, RMM), 32'h3380_0000, 32'h3F80_0001, 32'h3F80_0000, 0,
        32'h3F80_0001, NX);
    afs("fmadd.s above half RTZ", r4(7'h43, 0, RTZ), 32'h3380_0000, 32'h3F80_0001, 32'h3F80_0000, 0,
        32'h3F80_0000, NX);
    // Sign injection (operands not NaN-boxed read as the canonical NaN)
    af("fsgnj.s 1,-0", op2(5'h04, 0, 3'd0), s(32'h3F80_0000), s(32'h8000_0000), 0, 0, s(
       32'hBF80_0000), 0);
    af("fsgnjn.d 1,1", op2(5'h04, 1, 3'd1), D_1, D_1, 0, 0, D_M1, 0);
    af("fsgnjx.s -1,-1", op2(5'h04, 0, 3'd2), s(32'hBF80_0000), s(32'hBF80_0000), 0, 0, s(
       32'h3F80_0000), 0);
    afs("fsgnj.s sNaN payload kept", op2(5'h04, 0, 3'd0), 32'h7F80_0001, 32'h8000_0000, 0, 0,
        32'hFF80_0001, 0);
    af("fsgnjn.s rs1 not boxed", op2(5'h04, 0, 3'd1), 64'h1234_5678_3F80_0000, s(32'h3F80_0000), 0,
       0, s(32'hFFC0_0000), 0);
    af("fsgnj.s rs2 not boxed", op2(5'h04, 0, 3'd0), s(32'h3F80_0000), 64'h0000_0000_BF80_0000, 0,
       0, s(32'h3F80_0000), 0);
    // FMIN, FMAX
    af("fmin.s -0,+0", op2(5'h05, 0, 3'd0), s(32'h0000_0000), s(32'h8000_0000), 0, 0, s(
       32'h8000_0000), 0);
    af("fmax.s -0,+0", op2(5'h05, 0, 3'd1), s(32'h8000_0000), s(32'h0000_0000), 0, 0, s(
       32'h0000_0000), 0);
    af("fmin.s qNaN,1", op2(5'h05, 0, 3'd0), s(32'h7FC0_0000), s(32'h3F80_0000), 0, 0, s(
       32'h3F80_0000), 0);
    af("fmax.s 1,sNaN", op2(5'h05, 0, 3'd1), s(32'h3F80_0000), s(32'h7F80_0001), 0, 0, s(
       32'h3F80_0000), NV);
    af("fmin.d qNaN,qNaN", op2(5'h05, 1, 3'd0), 64'h7FF8_0000_0000_0001, 64'hFFF8_0000_0000_0000, 0,
       0, D_QNAN, 0);
    af("fmax.d sNaN,qNaN", op2(5'h05, 1, 3'd1), D_SNAN, D_QNAN, 0, 0, D_QNAN, NV);
    af("fmin.d -1,2", op2(5'h05, 1, 3'd0), D_M1, D_2, 0, 0, D_M1, 0);
    af("fmax.d -1,2", op2(5'h05, 1, 3'd1), D_M1, D_2, 0, 0, D_2, 0);
    af("fmax.s -2,-1", op2(5'h05, 0, 3'd1), s(32'hC000_0000), s(32'hBF80_0000), 0, 0, s(
       32'hBF80_0000), 0);
    af("fmin.s not boxed,2", op2(5'h05, 0, 3'd0), 64'h3F80_0000, s(32'h4000_0000), 0, 0, s(
       32'h4000_0000), 0);
    // Compares
    ai("feq.s qNaN,1", op2(5'h14, 0, 3'd2), s(32'h7FC0_0000), s(32'h3F80_0000), 0, 0, 0);
    ai("feq.s sNaN,1", op2(5'h14, 0, 3'd2), s(32'h7F80_0001), s(32'h3F80_0000), 0, 0, NV);
    ai("feq.s -0,+0", op2(5'h14, 0, 3'd2), s(32'h8000_0000), s(32'h0000_0000), 0, 1, 0);
    ai("feq.d 1,1", op2(5'h14, 1, 3'd2), D_1, D_1, 0, 1, 0);
    ai("flt.s qNaN,1", op2(5'h14, 0, 3'd1), s(32'h7FC0_0000), s(32'h3F80_0000), 0, 0, NV);
    ai("flt.s 1,2", op2(5'h14, 0, 3'd1), s(32'h3F80_0000), s(32'h4000_0000), 0, 1, 0);
    ai("flt.d -0,+0", op2(5'h14, 1, 3'd1), D_NZERO, 64'd0, 0, 0, 0);
    ai("fle.d -0,+0", op2(5'h14, 1, 3'd0), D_NZERO, 64'd0, 0, 1, 0);
    ai("fle.d 2,1", op2(5'h14, 1, 3'd0), D_2, D_1, 0, 0, 0);
    ai("fle.s 1,qNaN", op2(5'h14, 0, 3'd0), s(32'h3F80_0000), s(32'h7FC0_0000), 0, 0, NV);
    ai("flt.d -2,-1", op2(5'h14, 1, 3'd1), 64'hC000_0000_0000_0000, D_M1, 0, 1, 0);
    // FCLASS
    ais("fclass.s -inf", opf(5'h1C, 0, 5'd0, 3'd1), 32'hFF80_0000, 0, 0, 64'h001, 0);
    ais("fclass.s -normal", opf(5'h1C, 0, 5'd0, 3'd1), 32'hBF80_0000, 0, 0, 64'h002, 0);
    ai("fclass.d -subnormal", opf(5'h1C, 1, 5'd0, 3'd1), 64'h8000_0000_0000_0001, 0, 0, 64'h004, 0);
    ai("fclass.d -0", opf(5'h1C, 1, 5'd0, 3'd1), D_NZERO, 0, 0, 64'h008, 0);
    ais("fclass.s +0", opf(5'h1C, 0, 5'd0, 3'd1), 32'h0000_0000, 0, 0, 64'h010, 0);
    ais("fclass.s +subnormal", opf(5'h1C, 0, 5'd0, 3'd1), 32'h007F_FFFF, 0, 0, 64'h020, 0);
    ai("fclass.d +normal", opf(5'h1C, 1, 5'd0, 3'd1), D_1, 0, 0, 64'h040, 0);
    ai("fclass.d +inf", opf(5'h1C, 1, 5'd0, 3'd1), D_INF, 0, 0, 64'h080, 0);
    ais("fclass.s sNaN", opf(5'h1C, 0, 5'd0, 3'd1), 32'hFF80_0001, 0, 0, 64'h100, 0);
    ai("fclass.d qNaN", opf(5'h1C, 1, 5'd0, 3'd1), D_QNAN, 0, 0, 64'h200, 0);
    ai("fclass.s not boxed", opf(5'h1C, 0, 5'd0, 3'd1), 64'hFFFF_FFFE_0000_0000, 0, 0, 64'h200, 0);
    // Moves
    ais("fmv.x.w negative", opf(5'h1C, 0, 5'd0, 3'd0), 32'hBF80_0000, 0, 0, 64'hFFFF_FFFF_BF80_0000,
        0);
    ai("fmv.x.w not boxed", opf(5'h1C, 0, 5'd0, 3'd0), 64'h1234_5678_3F80_0000, 0, 0,
       64'h0000_0000_3F80_0000, 0);
    ai("fmv.x.d", opf(5'h1C, 1, 5'd0, 3'd0), D_SNAN, 0, 0, D_SNAN, 0);
    af("fmv.w.x", opf(5'h1E, 0, 5'd0, 3'd0), 64'h0123_4567_89AB_CDEF, 0, 0, 0, s(32'h89AB_CDEF), 0);
    af("fmv.d.x", opf(5'h1E, 1, 5'd0, 3'd0), 64'h0123_4567_89AB_CDEF, 0, 0, 0,
       64'h0123_4567_89AB_CDEF, 0);
    // FP to integer (rs2: 0 W, 1 WU, 2 L, 3 LU)
    ais("fcvt.w.s 2^31", opf(5'h18, 0, 5'd0, RNE), 32'h4F00_0000, 0, 0, 64'h7FFF_FFFF, NV);
    ais("fcvt.w.s -2^31", opf(5'h18, 0, 5'd0, RNE), 32'hCF00_0000, 0, 0, 64'hFFFF_FFFF_8000_0000,
        0);
    ais("fcvt.w.s -inf", opf(5'h18, 0, 5'd0, RNE), 32'hFF80_0000, 0, 0, 64'hFFFF_FFFF_8000_0000,
        NV);
    ais("fcvt.w.s qNaN", opf(5'h18, 0, 5'd0, RNE), 32'hFFC0_0000, 0, 0, 64'h7FFF_FFFF, NV);
    ai("fcvt.w.s not boxed", opf(5'h18, 0, 5'd0, RNE), 64'h3F80_0000, 0, 0, 64'h7FFF_FFFF, NV);
    ais("fcvt.w.s 1.5 RDN", opf(5'h18, 0, 5'd0, RDN), 32'h3FC0_0000, 0, 0, 64'd1, NX);
    ais("fcvt.w.s 1.5 RUP", opf(5'h18, 0, 5'd0, RUP), 32'h3FC0_0000, 0, 0, 64'd2, NX);
    ais("fcvt.w.s -2.5 RNE", opf(5'h18, 0, 5'd0, RNE), 32'hC020_0000, 0, 0, -64'sd2, NX);
    ais("fcvt.w.s -2.5 RMM", opf(5'h18, 0, 5'd0, RMM), 32'hC020_0000, 0, 0, -64'sd3, NX);
    ais("fcvt.w.s -2.5 RTZ", opf(5'h18, 0, 5'd0, RTZ), 32'hC020_0000, 0, 0, -64'sd2, NX);
    ais("fcvt.w.s -2.5 DYN frm=RDN", opf(5'h18, 0, 5'd0, DYN), 32'hC020_0000, 0, RDN, -64'sd3, NX);
    ais("fcvt.wu.s 2^31", opf(5'h18, 0, 5'd1, RNE), 32'h4F00_0000, 0, 0, 64'hFFFF_FFFF_8000_0000,
        0);
    ais("fcvt.wu.s -1", opf(5'h18, 0, 5'd1, RNE), 32'hBF80_0000, 0, 0, 64'd0, NV);
    ais("fcvt.wu.s -0.5 RTZ", opf(5'h18, 0, 5'd1, RTZ), 32'hBF00_0000, 0, 0, 64'd0, NX);
    ais("fcvt.wu.s -0.5 RDN", opf(5'h18, 0, 5'd1, RDN), 32'hBF00_0000, 0, 0, 64'd0, NV);
    ai("fcvt.wu.d 2^32", opf(5'h18, 1, 5'd1, RNE), 64'h41F0_0000_0000_0000, 0, 0,
       64'hFFFF_FFFF_FFFF_FFFF, NV);
    ai("fcvt.l.d 2^63", opf(5'h18, 1, 5'd2, RNE), 64'h43E0_0000_0000_0000, 0, 0,
       64'h7FFF_FFFF_FFFF_FFFF, NV);
    ai("fcvt.l.d -2^63", opf(5'h18, 1, 5'd2, RNE), 64'hC3E0_0000_0000_0000, 0, 0,
       64'h8000_0000_0000_0000, 0);
    ai("fcvt.l.d 2.5 RNE", opf(5'h18, 1, 5'd2, RNE), 64'h4004_0000_0000_0000, 0, 0, 64'd2, NX);
    ai("fcvt.l.d 2.5 RMM", opf(5'h18, 1, 5'd2, RMM), 64'h4004_0000_0000_0000, 0, 0, 64'd3, NX);
    ai("fcvt.lu.d -1", opf(5'h18, 1, 5'd3, RNE), D_M1, 0, 0, 64'd0, NV);
    ai("fcvt.lu.d qNaN", opf(5'h18, 1, 5'd3, RNE), D_QNAN, 0, 0, 64'hFFFF_FFFF_FFFF_FFFF, NV);
    ai("fcvt.lu.d 2^63", opf(5'h18, 1, 5'd3, RNE), 64'h43E0_0000_0000_0000, 0, 0,
       64'h8000_0000_0000_0000, 0);
    ais("fcvt.lu.s 2^64", opf(5'h18, 0, 5'd3, RNE), 32'h5F80_0000, 0, 0, 64'hFFFF_FFFF_FFFF_FFFF,
        NV);
    ai("fcvt.lu.d -0", opf(5'h18, 1, 5'd3, RNE), D_NZERO, 0, 0, 64'd0, 0);
    // Integer to FP
    af("fcvt.s.w -1", opf(5'h1A, 0, 5'd0, RNE), 64'h0000_0000_FFFF_FFFF, 0, 0, 0, s(32'hBF80_0000),
       0);
    af("fcvt.s.wu 0x...00000001", opf(5'h1A, 0, 5'd1, RNE), 64'h1234_5678_0000_0001, 0, 0, 0, s(
       32'h3F80_0000), 0);
    af("fcvt.d.wu 2^32-1", opf(5'h1A, 1, 5'd1, RNE), 64'hFFFF_FFFF_FFFF_FFFF, 0, 0, 0,
       64'h41EF_FFFF_FFE0_0000, 0);
    af("fcvt.s.l 2^24+1 RNE", opf(5'h1A, 0, 5'd2, RNE), 64'h0100_0001, 0, 0, 0, s(32'h4B80_0000),
       NX);
    af("fcvt.s.l 2^24+1 RMM", opf(5'h1A, 0, 5'd2, RMM), 64'h0100_0001, 0, 0, 0, s(32'h4B80_0001),
       NX);
    af("fcvt.s.l -(2^24+1) RDN", opf(5'h1A, 0, 5'd2, RDN), -64'sh0100_0001, 0, 0, 0, s(32'hCB80_0001
       ), NX);
    af("fcvt.d.l 2^53+1 RNE", opf(5'h1A, 1, 5'd2, RNE), 64'h0020_0000_0000_0001, 0, 0, 0,
       64'h4340_0000_0000_0000, NX);
    af("fcvt.d.l 2^53+1 RUP", opf(5'h1A, 1, 5'd2, RUP), 64'h0020_0000_0000_0001, 0, 0, 0,
       64'h4340_0000_0000_0001, NX);
    af("fcvt.s.lu 2^64-1 RNE", opf(5'h1A, 0, 5'd3, RNE), 64'hFFFF_FFFF_FFFF_FFFF, 0, 0, 0, s(
       32'h5F80_0000), NX);
    af("fcvt.s.lu 2^64-1 RTZ", opf(5'h1A, 0, 5'd3, RTZ), 64'hFFFF_FFFF_FFFF_FFFF, 0, 0, 0, s(
       32'h5F7F_FFFF), NX);
    // Between the formats (rs2 is the source format)
    af("fcvt.s.d 1+2^-24 RNE", opf(5'h08, 0, 5'd1, RNE), 64'h3FF0_0000_1000_0000, 0, 0, 0, s(
       32'h3F80_0000), NX);
    af("fcvt.s.d 1+2^-24 RMM", opf(5'h08, 0, 5'd1, RMM), 64'h3FF0_0000_1000_0000, 0, 0, 0, s(
       32'h3F80_0001), NX);
    af("fcvt.s.d 2^200", opf(5'h08, 0, 5'd1, RNE), 64'h4C70_0000_0000_0000, 0, 0, 0, s(32'h7F80_0000
       ), OF | NX);
    af("fcvt.s.d 2^200 RTZ", opf(5'h08, 0, 5'd1, RTZ), 64'h4C70_0000_0000_0000, 0, 0, 0, s(
       32'h7F7F_FFFF), OF | NX);
    af("fcvt.s.d sNaN", opf(5'h08, 0, 5'd1, RNE), D_SNAN, 0, 0, 0, S_QNAN, NV);
    af("fcvt.s.d 2^-149 exact", opf(5'h08, 0, 5'd1, RNE), 64'h36A0_0000_0000_0000, 0, 0, 0, s(
       32'h0000_0001), 0);
    af("fcvt.d.s 1.5", opf(5'h08, 1, 5'd0, RNE), s(32'h3FC0_0000), 0, 0, 0, 64'h3FF8_0000_0000_0000,
       0);
    af("fcvt.d.s sNaN", opf(5'h08, 1, 5'd0, RNE), s(32'h7F80_0001), 0, 0, 0, D_QNAN, NV);
    af("fcvt.d.s not boxed", opf(5'h08, 1, 5'd0, RNE), 64'h3F80_0000, 0, 0, 0, D_QNAN, 0);
    af("fcvt.d.s min subnormal", opf(5'h08, 1, 5'd0, RNE), s(32'h0000_0001), 0, 0, 0,
       64'h36A0_0000_0000_0000, 0);
    // Reserved rounding modes (static 5 and 6, DYN with frm 5, 6, 7), also where the
    // result cannot depend on the mode (FCVT.D.S)
    ax("fadd.s rm 5", op2(5'h00, 0, 3'd5), 0);
    ax("fadd.s rm 6", op2(5'h00, 0, 3'd6), 0);
    ax("fmul.d DYN frm 5", op2(5'h02, 1, DYN), 3'd5);
    ax("fdiv.s DYN frm 6", op2(5'h03, 0, DYN), 3'd6);
    ax("fsqrt.d DYN frm 7", opf(5'h0B, 1, 5'd0, DYN), 3'd7);
    ax("fmadd.s rm 5", r4(7'h43, 0, 3'd5), 0);
    ax("fcvt.d.s rm 5", opf(5'h08, 1, 5'd0, 3'd5), 0);
    ax("fcvt.w.s DYN frm 7", opf(5'h18, 0, 5'd0, DYN), 3'd7);
    ax("fcvt.s.w rm 6", opf(5'h1A, 0, 5'd0, 3'd6), 0);
    // Reserved formats and fields
    ax("fadd.h (fmt 2)", {5'h00, 2'b10, 5'd12, 5'd11, RNE, 5'd14, OP_FP}, 0);
    ax("fadd.q (fmt 3)", {5'h00, 2'b11, 5'd12, 5'd11, RNE, 5'd14, OP_FP}, 0);
    ax("fmadd fmt 2", {5'd13, 2'b10, 5'd12, 5'd11, RNE, 5'd14, 7'h43}, 0);
    ax("fsqrt.s rs2 1", opf(5'h0B, 0, 5'd1, RNE), 0);
    ax("fsgnj.s funct3 3", op2(5'h04, 0, 3'd3), 0);
    ax("fmin.s funct3 2", op2(5'h05, 0, 3'd2), 0);
    ax("feq.s funct3 3", op2(5'h14, 0, 3'd3), 0);
    ax("fcvt.s.s (fcvt rs2 0, fmt S)", opf(5'h08, 0, 5'd0, RNE), 0);
    ax("fcvt.d.d (fcvt rs2 1, fmt D)", opf(5'h08, 1, 5'd1, RNE), 0);
    ax("fcvt.s.h (fcvt rs2 2)", opf(5'h08, 0, 5'd2, RNE), 0);
    ax("fcvt.w.s rs2 4", opf(5'h18, 0, 5'd4, RNE), 0);
    ax("fcvt.d.w rs2 8", opf(5'h1A, 1, 5'd8, RNE), 0);
    ax("fmv.x.w funct3 2", opf(5'h1C, 0, 5'd0, 3'd2), 0);
    ax("fclass.d rs2 1", opf(5'h1C, 1, 5'd1, 3'd1), 0);
    ax("fmv.w.x funct3 1", opf(5'h1E, 0, 5'd0, 3'd1), 0);
    ax("fmv.d.x rs2 1", opf(5'h1E, 1, 5'd1, 3'd0), 0);
    ax("OP-FP funct5 0x06", op2(5'h06, 0, RNE), 0);
    ax("flh (LOAD-FP width 1)", {12'd0, 5'd11, 3'd1, 5'd14, 7'h07}, 0);
    ax("flq (LOAD-FP width 4)", {12'd0, 5'd11, 3'd4, 5'd14, 7'h07}, 0);
    ax("fsh (STORE-FP width 1)", {7'd0, 5'd12, 5'd11, 3'd1, 5'd0, 7'h27}, 0);
  endfunction

  // A model at CODE with mstatus.FS = fs, fflags clear, frm, and the operands of v.
  function automatic wh_model new_model(bit [1:0] fs, bit [2:0] frm);
    wh_model m;
    m = new();
    m.reset(CODE, 0);
    m.hart.csr.mstatus[14:13] = fs;
    m.hart.csr.frm = frm;
    for (int i = 0; i < 32; i++) begin
      m.hart.f[i] = 64'h0;
      m.hart.f_known[i] = 1'b1;
      m.hart.x_known[i] = 1'b1;
    end
    return m;
  endfunction

  function automatic void run_vector(vec_t v);
    wh_model      m;
    wh_commit_rec rec;
    wh_trap_rec   trap;
    bit           dirty;
    string        id;
    m = new_model(FS_INITIAL, v.frm);
    m.hart.f[11] = v.a;
    m.hart.x[11] = v.a;
    m.hart.f[12] = v.b;
    m.hart.f[13] = v.c;
    m.write_mem(CODE, 64'(v.insn), 4);
    m.step(rec, trap);
    id = $sformatf("%s (0x%08h)", v.name, v.insn);
    if (v.illegal) begin
      check(
          trap != null && !trap.interrupt && trap.cause == EXC_ILLEGAL &&
                trap.tval == 64'(v.insn) && trap.epc == CODE,
          {id, ": illegal-instruction trap with the instruction as tval"});
      check(m.hart.csr.fflags == 5'd0 && m.hart.csr.mstatus[14:13] == FS_INITIAL, {
            id, ": the trap leaves fflags and FS unchanged"});
      return;
    end
    if (rec == null) begin
      check(1'b0, $sformatf("%s: trap cause %0d instead of retirement", id, trap.cause));
      return;
    end
    check(rec.rd_valid && rec.rd == 5'd14 && rec.rd_fp == v.fp, $sformatf(
          "%s: destination %s, expected %s14",
          id,
          rec.rd_valid ? rec.rd_name() : "none",
          v.fp ? "f" : "x"
          ));
    check(rec.rd_data == v.res, $sformatf(
          "%s: result 0x%016h, expected 0x%016h", id, rec.rd_data, v.res));
    check(m.hart.csr.fflags == v.flags, $sformatf(
          "%s: fflags 0x%02h, expected 0x%02h", id, m.hart.csr.fflags, v.flags));
    // FCLASS, FMV.X.W and FMV.X.D (OP-FP funct5 11100) leave FS alone.
    dirty = v.insn[31:27] != 5'h1C;
    check(m.hart.csr.mstatus[14:13] == (dirty ? FS_DIRTY : FS_INITIAL), $sformatf(
          "%s: FS %0d after retirement", id, m.hart.csr.mstatus[14:13]));
  endfunction

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  // Executes insn (ilen 2 or 4) at the model's pc.
  function automatic void exec(wh_model m, bit [31:0] insn, int ilen, output wh_commit_rec rec,
                               output wh_trap_rec trap);
    m.write_mem(m.get_pc(), 64'(insn), ilen);
    m.step(rec, trap);
  endfunction

  function automatic bit retired(wh_commit_rec rec, wh_trap_rec trap, string what);
    check(rec != null, {what, ": retires"});
    if (rec == null && trap != null) $display("  (trap cause %0d)", trap.cause);
    return rec != null;
  endfunction

  function automatic bit [31:0] csrrw(bit [4:0] rd, bit [11:0] a, bit [4:0] rs1);
    return {a, rs1, 3'b001, rd, 7'h73};
  endfunction

  function automatic bit [31:0] csrrs(bit [4:0] rd, bit [11:0] a, bit [4:0] rs1);
    return {a, rs1, 3'b010, rd, 7'h73};
  endfunction

  // FLW/FLD/FSW/FSD with base x5.
  function automatic bit [31:0] fload(bit dbl, bit [4:0] rd, bit [11:0] off);
    return {off, 5'd5, 2'b01, dbl, rd, 7'h07};
  endfunction

  function automatic bit [31:0] fstore(bit dbl, bit [4:0] rs2, bit [11:0] off);
    return {off[11:5], rs2, 5'd5, 2'b01, dbl, off[4:0], 7'h27};
  endfunction

  function automatic void seq_memory();
    wh_model      m;
    wh_commit_rec rec;
    wh_trap_rec   trap;
    m = new_model(FS_CLEAN, 0);
    m.hart.x[5] = DATA;
    m.write_mem(DATA, 64'h1122_3344_BF80_0000, 8);
    m.write_mem(DATA + 8, 64'h7FF0_0000_0000_0001, 8);
    m.hart.f[7] = 64'h1234_5678_9ABC_DEF0;
    // FSW of a register that is not NaN-boxed stores its low 32 bits; FS stays Clean.
    exec(m, fstore(0, 5'd7, 12'd16), 4, rec, trap);
    if (retired(rec, trap, "fsw")) begin
      check(rec.mem_valid && rec.mem_write && rec.mem_size == 4 && m.read_mem(DATA + 16, 8
            ) == 64'h0000_0000_9ABC_DEF0, $sformatf(
            "fsw stores the low 32 bits (0x%016h)", m.read_mem(DATA + 16, 8)));
      check(!rec.rd_valid, "fsw writes no register");
      check(m.hart.csr.mstatus[14:13] == FS_CLEAN, "fsw leaves FS Clean");
    end
    exec(m, fstore(1, 5'd7, 12'd24), 4, rec, trap);
    if (retired(rec, trap, "fsd")) begin
      check(m.read_mem(DATA + 24, 8) == 64'h1234_5678_9ABC_DEF0, "fsd stores 64 bits");
      check(m.hart.csr.mstatus[14:13] == FS_CLEAN, "fsd leaves FS Clean");
    end
    // FLW NaN-boxes; FS becomes Dirty.
    exec(m, fload(0, 5'd0, 12'd0), 4, rec, trap);
    if (retired(rec, trap, "flw f0")) begin
      check(rec.rd_valid && rec.rd_fp && rec.rd == 5'd0 && rec.rd_data == s(32'hBF80_0000),
            $sformatf("flw f0 writes f0 NaN-boxed: %s", rec.to_log_line()));
      check(m.hart.csr.mstatus[14:13] == FS_DIRTY, "flw sets FS Dirty");
      check(m.hart.csr.read(CSR_MSTATUS, 0) >> 63 == 64'd1, "mstatus.SD with FS Dirty");
      check(m.hart.csr.read(CSR_SSTATUS, 0) >> 63 == 64'd1, "sstatus.SD with FS Dirty");
    end
    // FLD of a signalling NaN moves the bits and raises no flag.
    exec(m, fload(1, 5'd9, 12'd8), 4, rec, trap);
    if (retired(rec, trap, "fld")) begin
      check(rec.rd_data == D_SNAN && m.hart.csr.fflags == 5'd0, "fld of an sNaN: bits, no flag");
    end
    // Misaligned FLD: load address misaligned, f9 unchanged.
    exec(m, fload(1, 5'd9, 12'd4), 4, rec, trap);
    check(
        trap != null && trap.cause == EXC_LOAD_MISALIGNED && trap.tval == DATA + 4 &&
              m.hart.f[9] == D_SNAN,
        "misaligned fld raises cause 4 and writes nothing");
    // Misaligned FSW: store address misaligned.
    exec(m, fstore(0, 5'd7, 12'd2), 4, rec, trap);
    check(trap != null && trap.cause == EXC_STORE_MISALIGNED && trap.tval == DATA + 2,
          "misaligned fsw raises cause 6");
  endfunction

  // C.FLD f8, 8(x9); C.FSD f9, 16(x9); C.FLDSP f0, 24(sp); C.FSDSP f10, 32(sp).
  function automatic void seq_rvc();
    wh_model      m;
    wh_commit_rec rec;
    wh_trap_rec   trap;
    m = new_model(FS_INITIAL, 0);
    m.hart.x[9] = DATA;
    m.hart.x[2] = DATA + 64'h100;
    m.write_mem(DATA + 8, 64'h4000_0000_0000_0001, 8);
    m.write_mem(DATA + 64'h118, 64'hC000_0000_0000_0002, 8);
    m.hart.f[9] = 64'h0102_0304_0506_0708;
    m.hart.f[10] = 64'h1112_1314_1516_1718;
    // C.FLD: 001 uimm[5:3] rs1' uimm[7:6] rd' 00
    exec(m, {16'd0, 3'b001, 3'b001, 3'b001, 2'b00, 3'b000, 2'b00}, 2, rec, trap);
    if (retired(rec, trap, "c.fld")) begin
      check(
          rec.rd_fp && rec.rd == 5'd8 && rec.rd_data == 64'h4000_0000_0000_0001 &&
                m.get_pc() == CODE + 2,
          $sformatf("c.fld: %s", rec.to_log_line()));
    end
    // C.FSD: 101 uimm[5:3] rs1' uimm[7:6] rs2' 00
    exec(m, {16'd0, 3'b101, 3'b010, 3'b001, 2'b00, 3'b001, 2'b00}, 2, rec, trap);
    if (retired(rec, trap, "c.fsd")) begin
      check(m.read_mem(DATA + 16, 8) == 64'h0102_0304_0506_0708, "c.fsd stores f9");
    end
    // C.FLDSP: 001 uimm[5] rd uimm[4:3|8:6] 10; rd = f0 is legal
    exec(m, {16'd0, 3'b001, 1'b0, 5'd0, 2'b11, 3'b000, 2'b10}, 2, rec, trap);
    if (retired(rec, trap, "c.fldsp f0")) begin
      check(rec.rd_fp && rec.rd == 5'd0 && rec.rd_data == 64'hC000_0000_0000_0002, $sformatf(
            "c.fldsp f0: %s", rec.to_log_line()));
    end
    // C.FSDSP: 101 uimm[5:3|8:6] rs2 10
    exec(m, {16'd0, 3'b101, 3'b100, 3'b000, 5'd10, 2'b10}, 2, rec, trap);
    if (retired(rec, trap, "c.fsdsp")) begin
      check(m.read_mem(DATA + 64'h120, 8) == 64'h1112_1314_1516_1718, "c.fsdsp stores f10");
    end
    // With FS Off the RVC forms are illegal, tval the 16-bit parcel.
    m.hart.csr.mstatus[14:13] = 2'd0;
    exec(m, {16'd0, 3'b001, 3'b001, 3'b001, 2'b00, 3'b000, 2'b00}, 2, rec, trap);
    check(trap != null && trap.cause == EXC_ILLEGAL && trap.tval == 64'h2480,
          "c.fld with FS Off: illegal, tval the parcel");
  endfunction

  function automatic void seq_csr();
    wh_model      m;
    wh_commit_rec rec;
    wh_trap_rec   trap;
    bit [63:0]    v;
    m = new_model(2'd0, 0);
    // misa: F (5) and D (3) with A, C, I, M, S, U.
    v = m.hart.csr.read(CSR_MISA, 0);
    check(v == 64'h8000_0000_0014_112D, $sformatf("misa 0x%016h", v));
    // FS is Off after reset.
    m.reset(CODE, 0);
    check(m.hart.csr.mstatus[14:13] == 2'd0, "mstatus.FS is Off after reset");
    for (int i = 0; i < 32; i++) m.hart.x_known[i] = 1'b1;
    // fflags, frm and fcsr accesses are illegal with FS Off, reads too.
    exec(m, csrrs(5'd10, CSR_FFLAGS, 5'd0), 4, rec, trap);
    check(trap != null && trap.cause == EXC_ILLEGAL, "csrr fflags with FS Off is illegal");
    exec(m, csrrw(5'd0, CSR_FRM, 5'd0), 4, rec, trap);
    check(trap != null && trap.cause == EXC_ILLEGAL, "csrw frm with FS Off is illegal");
    exec(m, csrrs(5'd10, CSR_FCSR, 5'd0), 4, rec, trap);
    check(trap != null && trap.cause == EXC_ILLEGAL, "csrr fcsr with FS Off is illegal");
    exec(m, fload(0, 5'd1, 12'd0), 4, rec, trap);
    check(trap != null && trap.cause == EXC_ILLEGAL, "flw with FS Off is illegal");
    exec(m, fstore(1, 5'd1, 12'd0), 4, rec, trap);
    check(trap != null && trap.cause == EXC_ILLEGAL, "fsd with FS Off is illegal");
    exec(m, opf(5'h1C, 0, 5'd0, 3'd1), 4, rec, trap);
    check(trap != null && trap.cause == EXC_ILLEGAL, "fclass.s with FS Off is illegal");
    // Enable through sstatus: FS = Clean (0x4000).
    m.hart.x[6] = 64'h4000;
    m.hart.pc = CODE;
    exec(m, csrrs(5'd0, CSR_SSTATUS, 5'd6), 4, rec, trap);
    check(rec != null && m.hart.csr.mstatus[14:13] == FS_CLEAN, "sstatus writes FS");
    v = m.hart.csr.read(CSR_MSTATUS, 0);
    check(v[63] == 1'b0 && v[14:13] == FS_CLEAN, "mstatus.SD clear with FS Clean");
    // A read of fcsr leaves FS Clean.
    exec(m, csrrs(5'd10, CSR_FCSR, 5'd0), 4, rec, trap);
    if (retired(rec, trap, "csrr fcsr")) begin
      check(rec.rd_data == 64'd0 && m.hart.csr.mstatus[14:13] == FS_CLEAN,
            "csrr fcsr reads 0 and leaves FS Clean");
    end
    // fcsr write: bits 31:8 ignored, frm = 7, fflags = 0x1F; FS becomes Dirty.
    m.hart.x[6] = 64'hFFFF_FFFF;
    exec(m, csrrw(5'd10, CSR_FCSR, 5'd6), 4, rec, trap);
    if (retired(rec, trap, "csrrw fcsr")) begin
      check(m.hart.csr.read(CSR_FCSR, 0) == 64'hFF && m.hart.csr.read(CSR_FRM, 0
            ) == 64'h7 && m.hart.csr.read(CSR_FFLAGS, 0) == 64'h1F, "fcsr = {frm, fflags}, 8 bits");
      check(m.hart.csr.mstatus[14:13] == FS_DIRTY, "a write of fcsr sets FS Dirty");
    end
    // frm write from FS Clean: Dirty.
    m.hart.csr.mstatus[14:13] = FS_CLEAN;
    m.hart.x[6] = 64'h2A;  // frm takes bits 2:0: RDN
    exec(m, csrrw(5'd0, CSR_FRM, 5'd6), 4, rec, trap);
    if (retired(rec, trap, "csrw frm")) begin
      check(m.hart.csr.read(CSR_FRM, 0) == 64'd2 && m.hart.csr.read(CSR_FCSR, 0) == 64'h5F,
            $sformatf("frm takes bits 2:0 (fcsr 0x%0h)", m.hart.csr.read(CSR_FCSR, 0)));
      check(m.hart.csr.mstatus[14:13] == FS_DIRTY, "a write of frm sets FS Dirty");
    end
    // Flags accrue: clear fflags, then 1/3 (NX) and 1/0 (DZ).
    exec(m, csrrw(5'd0, CSR_FFLAGS, 5'd0), 4, rec, trap);
    m.hart.f[11] = s(32'h3F80_0000);
    m.hart.f[12] = s(32'h4040_0000);
    exec(m, op2(5'h03, 0, RNE), 4, rec, trap);
    m.hart.f[12] = s(32'h0000_0000);
    exec(m, op2(5'h03, 0, RNE), 4, rec, trap);
    check(m.hart.csr.read(CSR_FFLAGS, 0) == 64'h09, $sformatf(
          "flags accrue NX then DZ: 0x%0h", m.hart.csr.read(CSR_FFLAGS, 0)));
    // DYN with frm = RDN (written above): 1/3 rounds down.
    m.hart.f[12] = s(32'h4040_0000);
    exec(m, op2(5'h03, 0, DYN), 4, rec, trap);
    check(rec != null && rec.rd_data == s(32'h3EAA_AAAA), "fdiv.s DYN uses frm");
    // The trace record of fflags: csrr a0, fflags reads the accrued flags.
    exec(m, csrrs(5'd10, CSR_FFLAGS, 5'd0), 4, rec, trap);
    check(rec != null && rec.rd_data == 64'h09, "csrr fflags reads the accrued flags");
  endfunction

  // Lockstep: an FP result the "core" reports differently must be reported, with the
  // register's class and number; a correct one must not.
  function automatic void seq_lockstep();
    wh_model      m;
    wh_commit_rec rec;
    string        err;
    m = new_model(FS_INITIAL, 0);
    m.hart.f[11] = s(32'h3F80_0000);
    m.hart.f[12] = s(32'h4000_0000);
    m.write_mem(CODE, 64'(op2(5'h00, 0, RNE)), 4);
    m.write_mem(CODE + 4, 64'(op2(5'h00, 0, RNE)), 4);
    m.write_mem(CODE + 8, 64'(op2(5'h00, 0, RNE)), 4);
    rec = new();
    rec.pc = CODE;
    rec.insn = op2(5'h00, 0, RNE);
    rec.priv = 3;
    rec.rd_valid = 1;
    rec.rd_fp = 1;
    rec.rd = 14;
    rec.rd_data = s(32'h4040_0000);
    void'(m.step_check(rec, err));
    check(err == "", {"lockstep fadd.s accepted: ", err});
    rec.pc = CODE + 4;
    rec.rd_data = 64'h0000_0000_4040_0000;
    void'(m.step_check(rec, err));
    check(err != "" && contains(err, "FP register f14"), {
          "lockstep fadd.s unboxed result reported with f14: ", err});
    $display("tb: reported: %s", err);
    m = new_model(FS_INITIAL, 0);
    m.hart.f[11] = s(32'h3F80_0000);
    m.hart.f[12] = s(32'h4000_0000);
    m.write_mem(CODE, 64'(op2(5'h00, 0, RNE)), 4);
    rec.pc = CODE;
    rec.rd_fp = 0;
    rec.rd_data = s(32'h4040_0000);
    void'(m.step_check(rec, err));
    check(err != "" && contains(err, "integer register x14") && contains(err, "FP register f14"), {
          "lockstep fadd.s reported as an x write: ", err});
    $display("tb: reported: %s", err);
  endfunction

  function automatic bit contains(string str, string sub);
    for (int i = 0; i + sub.len() <= str.len(); i++) begin
      if (str.substr(i, i + sub.len() - 1) == sub) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    int ref_fails;
    n_fail = 0;
    n_pass = 0;
    ref_fails = fpref_selftest();
    check(ref_fails == 0, $sformatf("DPI-C reference self-test: %0d mismatches", ref_fails));
    build_vectors();
    foreach (vecs[i]) run_vector(vecs[i]);
    $display("tb: %0d operation vectors run", vecs.size());
    seq_memory();
    seq_rvc();
    seq_csr();
    seq_lockstep();
    $display("tb: %0d checks passed, %0d failed", n_pass, n_fail);
    if (n_fail == 0) begin
      wh_tb_verdict_pkg::test_passed();
      $finish;
    end else begin
      $display("TEST FAILED: %0d checks failed", n_fail);
      $fatal(1);
    end
  end
endmodule
