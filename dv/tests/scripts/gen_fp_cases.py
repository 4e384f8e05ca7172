#!/usr/bin/env python3
"""Generate the FP test programs fp_arith_s.S, fp_arith_d.S, fp_round.S, fp_nan.S and
fp_flags.S of dv/tests/cases from the case lists below, with the expected results and
flags of each case computed by fp_ieee.py (exact arithmetic, independent of the core
and of QEMU). The generated files are committed; run
    python3 dv/tests/scripts/gen_fp_cases.py dv/tests/cases
after changing a case list or fp_ieee.py. Each case loads its operands, clears fflags,
runs one instruction and checks the destination (all 64 bits: a binary32 result
NaN-boxed) and fflags (macros of wh_fp_test.h). Registers rotate through f0..f31 so
that every FP register is a source and a destination. A DYN case writes frm first.
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fp_ieee as ie  # noqa: E402

S, D = ie.S, ie.D


class Raw:
    """An operand register value used as given (a binary32 operand not NaN-boxed)."""

    def __init__(self, v):
        self.v = v


def reg_value(v, f):
    if isinstance(v, Raw):
        return v.v
    return f.box(v) if f is S and v < (1 << 32) else v


# binary32 values
S1, S2, S3, SH, SM1 = 0x3F800000, 0x40000000, 0x40400000, 0x3F000000, 0xBF800000
S15, SM15, S25, SM25 = 0x3FC00000, 0xBFC00000, 0x40200000, 0xC0200000
S01, SMAX, SMINN, SMINS, SMAXS = 0x3DCCCCCD, 0x7F7FFFFF, 0x00800000, 0x00000001, 0x007FFFFF
SINF, SNINF, SQNAN, SSNAN, SPZ, SNZ = 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0, 0x80000000
SQNANP, SNSNAN = 0x7FC12345, 0xFF812345
S2P31, SM2P31, S2P32, S2P63, S2P64, S3E9 = 0x4F000000, 0xCF000000, 0x4F800000, 0x5F000000, \
    0x5F800000, 0x4F32D05E
SMH, S7, S10, SM3 = 0xBF000000, 0x40E00000, 0x41200000, 0xC0400000
# binary64 values
D1, D2, D3, DH, DM1 = 0x3FF0000000000000, 0x4000000000000000, 0x4008000000000000, \
    0x3FE0000000000000, 0xBFF0000000000000
D15, DM15, D25, DM25 = 0x3FF8000000000000, 0xBFF8000000000000, 0x4004000000000000, \
    0xC004000000000000
D01, DMAX, DMINN, DMINS = 0x3FB999999999999A, 0x7FEFFFFFFFFFFFFF, 0x0010000000000000, 1
DINF, DNINF, DQNAN, DSNAN = 0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000000, \
    0x7FF0000000000001
DPZ, DNZ, DQNANP = 0, 0x8000000000000000, 0x7FF8000000012345
D2P31, DM2P31, D2P32, D2P63, D2P64, D3E9 = 0x41E0000000000000, 0xC1E0000000000000, \
    0x41F0000000000000, 0x43E0000000000000, 0x43F0000000000000, 0x41E65A0BC0000000
DMH, D7, D10, DM3 = 0xBFE0000000000000, 0x401C000000000000, 0x4024000000000000, \
    0xC008000000000000
D_SMAX_UP = 0x47EFFFFFF0000000  # above the binary32 range after rounding
D_S_TIE = 0x3FF0000010000000  # 1 + 2^-24: a tie between two binary32 values
D_S_SUB = 0x3690000000000000  # 2^-150: half the smallest binary32 subnormal, a tie

# Operations: mnemonic -> (operand kinds, result kind, model function (regs, rm))
# kinds: 's' binary32 FP, 'd' binary64 FP, 'x' integer register
def _ops():
    o = {}
    for sfx, f in (("s", S), ("d", D)):
        k = sfx
        o["fadd." + sfx] = (k + k, k, True, lambda a, b, rm, f=f: ie.add(a, b, f, rm))
        o["fsub." + sfx] = (k + k, k, True, lambda a, b, rm, f=f: ie.add(a, b, f, rm, sub=True))
        o["fmul." + sfx] = (k + k, k, True, lambda a, b, rm, f=f: ie.mul(a, b, f, rm))
        o["fdiv." + sfx] = (k + k, k, True, lambda a, b, rm, f=f: ie.div(a, b, f, rm))
        o["fsqrt." + sfx] = (k, k, True, lambda a, rm, f=f: ie.sqrt(a, f, rm))
        o["fmadd." + sfx] = (k * 3, k, True, lambda a, b, c, rm, f=f: ie.fma(a, b, c, f, rm))
        o["fmsub." + sfx] = (k * 3, k, True,
                             lambda a, b, c, rm, f=f: ie.fma(a, b, c, f, rm, neg_c=True))
        o["fnmsub." + sfx] = (k * 3, k, True,
                              lambda a, b, c, rm, f=f: ie.fma(a, b, c, f, rm, neg_prod=True))
        o["fnmadd." + sfx] = (k * 3, k, True,
                              lambda a, b, c, rm, f=f: ie.fma(a, b, c, f, rm, True, True))
        o["fmin." + sfx] = (k + k, k, False, lambda a, b, rm, f=f: ie.minmax(a, b, f, False))
        o["fmax." + sfx] = (k + k, k, False, lambda a, b, rm, f=f: ie.minmax(a, b, f, True))
        o["fsgnj." + sfx] = (k + k, k, False, lambda a, b, rm, f=f: ie.sgnj(a, b, f, "j"))
        o["fsgnjn." + sfx] = (k + k, k, False, lambda a, b, rm, f=f: ie.sgnj(a, b, f, "n"))
        o["fsgnjx." + sfx] = (k + k, k, False, lambda a, b, rm, f=f: ie.sgnj(a, b, f, "x"))
        o["feq." + sfx] = (k + k, "x", False, lambda a, b, rm, f=f: ie.compare(a, b, f, "eq"))
        o["flt." + sfx] = (k + k, "x", False, lambda a, b, rm, f=f: ie.compare(a, b, f, "lt"))
        o["fle." + sfx] = (k + k, "x", False, lambda a, b, rm, f=f: ie.compare(a, b, f, "le"))
        o["fclass." + sfx] = (k, "x", False, lambda a, rm, f=f: (ie.fclass(a, f), 0))
        for ik in ("w", "wu", "l", "lu"):
            o["fcvt.%s.%s" % (ik, sfx)] = (k, "x", True,
                                           lambda a, rm, f=f, ik=ik: ie.cvt_to_int(a, f, ik, rm))
            # FCVT.D.W and FCVT.D.WU are exact: the assembler takes no rm for them
            o["fcvt.%s.%s" % (sfx, ik)] = ("x", k, not (sfx == "d" and ik in ("w", "wu")),
                                           lambda a, rm, f=f, ik=ik: ie.cvt_from_int(a, f, ik, rm))
    o["fcvt.s.d"] = ("d", "s", True, lambda a, rm: ie.cvt_fmt(a, D, S, rm))
    o["fcvt.d.s"] = ("s", "d", False, lambda a, rm: ie.cvt_fmt(a, S, D, rm))
    o["fmv.x.w"] = ("s", "x", False, lambda a, rm: (ie.to_xlen(a & 0xFFFFFFFF, 32), 0))
    o["fmv.w.x"] = ("x", "s", False, lambda a, rm: (a & 0xFFFFFFFF, 0))
    o["fmv.x.d"] = ("d", "x", False, lambda a, rm: (a, 0))
    o["fmv.d.x"] = ("x", "d", False, lambda a, rm: (a, 0))
    return o


OPS = _ops()
FMT = {"s": S, "d": D}


class Gen:
    def __init__(self, title, header):
        self.lines = []
        self.title = title
        self.header = header
        self.reg = 1
        self.n = 0

    def next_fregs(self, count):
        regs = []
        for _ in range(count):
            regs.append("f%d" % self.reg)
            self.reg = (self.reg + 5) % 32
        return regs

    def raw(self, text):
        self.lines.extend(text.strip("\n").split("\n"))

    def case(self, mn, rm, *args, dyn=False, expect=None):
        """One instruction; rm: ie.RNE.. or None (instruction without rm); dyn: the
        instruction uses DYN with frm = rm. expect: optional (res, flags) that the
        model must give too (a closed-form check of the model itself)."""
        kinds, rkind, has_rm, fn = OPS[mn]
        vals = []
        for kind, a in zip(kinds, args):
            vals.append(a if kind == "x" else reg_value(a, FMT[kind]))
        res, flags = fn(*vals, rm if rm is not None else ie.RNE)
        if rkind in ("s", "d"):
            res = FMT[rkind].box(res)
        if expect is not None:
            want = (reg_value(expect[0], FMT[rkind]) if rkind != "x" else expect[0], expect[1])
            if (res, flags) != want:
                raise SystemExit("model disagrees with the closed form: %s %s -> %x %x, want "
                                 "%x %x" % (mn, [hex(v) for v in vals], res, flags, *want))
        self.n += 1
        fregs = self.next_fregs(len(kinds) + 1)
        out = []
        srcs = []
        xsrc = ["a1", "a2", "a3"]
        for i, (kind, v) in enumerate(zip(kinds, vals)):
            if kind == "x":
                out.append("  li %s, 0x%x" % (xsrc[i], v))
                srcs.append(xsrc[i])
            else:
                out.append("  FP_LOAD %s, 0x%x" % (fregs[i], v))
                srcs.append(fregs[i])
        if dyn:
            out.append("  csrwi frm, %d" % rm)
        out.append("  csrwi fflags, 0")
        dst = "t1" if rkind == "x" else fregs[-1]
        ops = [dst] + srcs
        if has_rm and rm is not None:
            ops.append("dyn" if dyn else ie.RM_NAMES[rm])
        out.append("  %s %s" % (mn, ", ".join(ops)))
        if rkind == "x":
            out.append("  FP_CHECK_X t1, 0x%x, 0x%x" % (res, flags))
        else:
            out.append("  FP_CHECK_F %s, 0x%x, 0x%x" % (dst, res, flags))
        self.lines.append("  # %s %s%s" % (mn, " ".join("0x%x" % v for v in vals),
                                            (" dyn frm=%d" % rm) if dyn else
                                            (" " + ie.RM_NAMES[rm] if rm is not None
                                             and has_rm else "")))
        self.lines.extend(out)
        return res, flags

    def text(self):
        head = ["/*", " * %s" % self.title]
        head += [" * " + h if h else " *" for h in self.header]
        head += [" *", " * Generated by dv/tests/scripts/gen_fp_cases.py (expected values from",
                 " * fp_ieee.py); do not edit by hand.", " */",
                 '#include "wh_test.h"', '#include "wh_fp_test.h"', "", "  .text",
                 "  .globl main", "main:"]
        return "\n".join(head + self.lines + ["  WH_PASS", ""])


def arith(sfx):
    f = FMT[sfx]
    if sfx == "s":
        one, two, three, half, m1 = S1, S2, S3, SH, SM1
        v15, vm15, v25, vm25, v01 = S15, SM15, S25, SM25, S01
        vmax, vminn, vmins, inf, ninf = SMAX, SMINN, SMINS, SINF, SNINF
        qnan, snan, pz, nz, qnanp = SQNAN, SSNAN, SPZ, SNZ, SQNANP
        p31, m31, p32, p63, p64, e9 = S2P31, SM2P31, S2P32, S2P63, S2P64, S3E9
        mh, seven, ten, m3 = SMH, S7, S10, SM3
        maxs = SMAXS
    else:
        one, two, three, half, m1 = D1, D2, D3, DH, DM1
        v15, vm15, v25, vm25, v01 = D15, DM15, D25, DM25, D01
        vmax, vminn, vmins, inf, ninf = DMAX, DMINN, DMINS, DINF, DNINF
        qnan, snan, pz, nz, qnanp = DQNAN, DSNAN, DPZ, DNZ, DQNANP
        p31, m31, p32, p63, p64, e9 = D2P31, DM2P31, D2P32, D2P63, D2P64, D3E9
        mh, seven, ten, m3 = DMH, D7, D10, DM3
        maxs = 0x000FFFFFFFFFFFFF
    name = {"s": "F", "d": "D"}[sfx]
    g = Gen("%s extension: every %s instruction with checked results and flags" % (
        name, "single-precision" if sfx == "s" else "double-precision"), [
        "Arithmetic (add, sub, mul, div, sqrt, the four fused multiply-add forms) on",
        "normal, subnormal, zero, infinite and NaN operands, with overflow, underflow,",
        "division by zero and invalid cases; min/max (-0 < +0, one or two NaNs); sign",
        "injection; compares (FEQ quiet, FLT/FLE signaling); FCLASS for all ten classes;",
        "conversions to and from W, WU, L, LU (saturation, NaN, the W forms",
        "sign-extended) %s; moves in both directions; loads and stores." % (
            "and between S and D" if sfx == "d" else "")])
    r = ie.RNE
    c = g.case
    # Arithmetic
    c("fadd." + sfx, r, one, two, expect=(three, 0))
    c("fadd." + sfx, r, one, v01)
    c("fadd." + sfx, r, one, m1, expect=(pz, 0))
    c("fadd." + sfx, ie.RDN, one, m1, expect=(nz, 0))
    c("fadd." + sfx, r, nz, nz, expect=(nz, 0))
    c("fadd." + sfx, r, vmax, vmax, expect=(inf, ie.OF | ie.NX))
    c("fadd." + sfx, r, inf, ninf, expect=(qnan, ie.NV))
    c("fadd." + sfx, r, inf, one, expect=(inf, 0))
    c("fadd." + sfx, r, qnanp, one, expect=(qnan, 0))
    c("fadd." + sfx, r, snan, one, expect=(qnan, ie.NV))
    c("fadd." + sfx, r, vmins, vmins)
    c("fadd." + sfx, r, maxs, vmins, expect=(vminn, 0))
    c("fsub." + sfx, r, three, one, expect=(two, 0))
    c("fsub." + sfx, r, one, one, expect=(pz, 0))
    c("fsub." + sfx, ie.RDN, one, one, expect=(nz, 0))
    c("fsub." + sfx, r, inf, inf, expect=(qnan, ie.NV))
    c("fsub." + sfx, r, v01, three)
    c("fsub." + sfx, r, vminn, vmins, expect=(maxs, 0))
    c("fmul." + sfx, r, v15, v25)
    c("fmul." + sfx, r, vm15, two, expect=(m3, 0))
    c("fmul." + sfx, r, inf, pz, expect=(qnan, ie.NV))
    c("fmul." + sfx, r, vmax, two, expect=(inf, ie.OF | ie.NX))
    c("fmul." + sfx, r, vminn, half, expect=(vminn >> 1, 0))
    c("fmul." + sfx, r, vminn | 1, half)
    c("fmul." + sfx, r, vmins, half, expect=(pz, ie.UF | ie.NX))
    c("fmul." + sfx, r, nz, three, expect=(nz, 0))
    c("fmul." + sfx, r, v01, v01)
    c("fdiv." + sfx, r, one, three)
    c("fdiv." + sfx, r, seven, two)
    c("fdiv." + sfx, r, one, pz, expect=(inf, ie.DZ))
    c("fdiv." + sfx, r, m1, pz, expect=(ninf, ie.DZ))
    c("fdiv." + sfx, r, pz, pz, expect=(qnan, ie.NV))
    c("fdiv." + sfx, r, inf, inf, expect=(qnan, ie.NV))
    c("fdiv." + sfx, r, one, inf, expect=(pz, 0))
    c("fdiv." + sfx, r, vmax, half, expect=(inf, ie.OF | ie.NX))
    c("fdiv." + sfx, r, vminn, three)
    c("fdiv." + sfx, r, ten, vm25)
    c("fsqrt." + sfx, r, two)
    c("fsqrt." + sfx, r, 0x40800000 if sfx == "s" else 0x4010000000000000, expect=(two, 0))
    c("fsqrt." + sfx, r, m1, expect=(qnan, ie.NV))
    c("fsqrt." + sfx, r, nz, expect=(nz, 0))
    c("fsqrt." + sfx, r, inf, expect=(inf, 0))
    c("fsqrt." + sfx, r, ninf, expect=(qnan, ie.NV))
    c("fsqrt." + sfx, r, snan, expect=(qnan, ie.NV))
    c("fsqrt." + sfx, r, vmins)
    c("fsqrt." + sfx, r, v01)
    for mn in ("fmadd.", "fmsub.", "fnmsub.", "fnmadd."):
        c(mn + sfx, r, two, three, one)
        c(mn + sfx, r, v01, ten, m1)
        c(mn + sfx, r, v15, v15, v25)
        c(mn + sfx, r, inf, pz, qnan, expect=(qnan, ie.NV))
        c(mn + sfx, r, vmax, two, vmax)
        c(mn + sfx, r, one, one, m1)
    c("fmadd." + sfx, r, inf, one, ninf, expect=(qnan, ie.NV))
    c("fmadd." + sfx, r, snan, one, one, expect=(qnan, ie.NV))
    c("fmadd." + sfx, r, vminn, half, pz)
    # One rounding: a * b + c exact where a separate multiply would round
    c("fmadd." + sfx, r, v01, ten, m1)
    # Min/max
    for mn in ("fmin.", "fmax."):
        c(mn + sfx, None, one, two)
        c(mn + sfx, None, two, m1)
        c(mn + sfx, None, nz, pz)
        c(mn + sfx, None, pz, nz)
        c(mn + sfx, None, qnan, one, expect=(one, 0))
        c(mn + sfx, None, one, snan, expect=(one, ie.NV))
        c(mn + sfx, None, qnanp, qnan, expect=(qnan, 0))
        c(mn + sfx, None, snan, snan, expect=(qnan, ie.NV))
        c(mn + sfx, None, ninf, inf)
    # Sign injection
    for mn in ("fsgnj.", "fsgnjn.", "fsgnjx."):
        c(mn + sfx, None, v25, m1)
        c(mn + sfx, None, vm25, one)
        c(mn + sfx, None, vm25, m1)
        c(mn + sfx, None, qnanp, nz)
    # Compares
    for mn in ("feq.", "flt.", "fle."):
        c(mn + sfx, None, one, one)
        c(mn + sfx, None, one, two)
        c(mn + sfx, None, two, one)
        c(mn + sfx, None, nz, pz)
        c(mn + sfx, None, qnan, one)
        c(mn + sfx, None, one, snan)
        c(mn + sfx, None, ninf, inf)
    # Classes
    for v in (ninf, m1, (1 << (f.width - 1)) | 1, nz, pz, vmins, one, inf, snan, qnan):
        c("fclass." + sfx, None, v)
    # Conversions to integers (RTZ as C's casts and RNE)
    for ik in ("w", "wu", "l", "lu"):
        mn = "fcvt.%s.%s" % (ik, sfx)
        for v in (v15, vm15, v25, e9, m1, mh, p31, m31, p32, p63, p64, inf, ninf, qnan, nz):
            c(mn, ie.RTZ, v)
        c(mn, ie.RNE, v25)
        c(mn, ie.RNE, vm15)
    for ik in ("w", "wu", "l", "lu"):
        mn = "fcvt.%s.%s" % (sfx, ik)
        for v in (0, 1, 0xFFFFFFFFFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x1234567800000003,
                  0x00000000FFFFFFFF, 0x7FFFFFFFFFFFFFFF, 0x8000000000000000, 0x01000001):
            c(mn, ie.RNE, v)
    if sfx == "s":
        c("fmv.x.w", None, v25)
        c("fmv.x.w", None, vm25)
        c("fmv.x.w", None, Raw(0x123456783F800000))
        c("fmv.w.x", None, 0x12345678C0200000)
        c("fmv.w.x", None, 0x7F800001)
    else:
        c("fmv.x.d", None, vm25)
        c("fmv.x.d", None, DSNAN)
        c("fmv.d.x", None, 0xFFFFFFFF3F800000)
        c("fmv.d.x", None, DM25)
        for v in (D01, D_SMAX_UP, D_S_TIE, DMINN, DSNAN, DQNANP, DNINF, DNZ, D_S_SUB):
            c("fcvt.s.d", ie.RNE, v)
        c("fcvt.s.d", ie.RTZ, D_SMAX_UP)
        for v in (S01, SMINS, SSNAN, SQNANP, SNINF, SNZ, SMAX, Raw(0x3F800000)):
            c("fcvt.d.s", None, v)
    mem(g, sfx)
    return g


def mem(g, sfx):
    """FP loads and stores against integer stores and loads of the same data."""
    if sfx == "s":
        g.raw("""
  # FLW NaN-boxes; FSW stores the low 32 bits (also of a value that is not boxed).
  la s0, fp_data
  flw f5, 0(s0)
  FP_CHECK_F f5, 0xffffffff40490fdb, 0
  flw f6, 4(s0)
  FP_CHECK_F f6, 0xffffffffc0000000, 0
  fsw f5, 8(s0)
  lwu t1, 8(s0)
  WH_EXPECT t1, 0x40490fdb
  FP_LOAD f7, 0x12345678c0a00000
  fsw f7, 12(s0)
  lw t1, 12(s0)
  WH_EXPECT t1, 0xffffffffc0a00000
  flw f8, 12(s0)
  FP_CHECK_F f8, 0xffffffffc0a00000, 0
  la s1, fp_data + 16
  flw f9, -4(s1)
  FP_CHECK_F f9, 0xffffffffc0a00000, 0
""")
        data = ["fp_data:", "  .word 0x40490fdb, 0xc0000000, 0, 0"]
    else:
        g.raw("""
  # FLD and FSD move all 64 bits; a binary32 value NaN-boxed is stored as it is.
  la s0, fp_data
  fld f5, 0(s0)
  FP_CHECK_F f5, 0x400921fb54442d18, 0
  fld f6, 8(s0)
  FP_CHECK_F f6, 0x7ff0000000000001, 0
  fsd f6, 16(s0)
  ld t1, 16(s0)
  WH_EXPECT t1, 0x7ff0000000000001
  FP_LOAD f7, 0xffffffff3f800000
  fsd f7, 24(s0)
  ld t1, 24(s0)
  WH_EXPECT t1, 0xffffffff3f800000
  flw f8, 24(s0)
  FP_CHECK_F f8, 0xffffffff3f800000, 0
  la s1, fp_data + 32
  fld f9, -8(s1)
  FP_CHECK_F f9, 0xffffffff3f800000, 0
""")
        data = ["fp_data:", "  .dword 0x400921fb54442d18, 0x7ff0000000000001, 0, 0"]
    g.data = data


def rounding():
    g = Gen("Rounding modes: each of RNE, RTZ, RDN, RUP, RMM, static and DYN (frm)", [
        "On inputs whose results differ between the modes (positive and negative,",
        "ties and non-ties, overflow to the largest finite number or to infinity,",
        "conversions to and from integers and between the formats), for add, sub,",
        "mul, div, sqrt, fused multiply-add and the conversions, in both formats. Each",
        "input is checked in every mode with the mode in the instruction, then again",
        "with DYN and frm holding the mode; frm is read back after each write."])
    inputs = [
        ("fadd.s", (S1, 0x33C00000)),            # 1 + 1.5 ulp/2: not a tie
        ("fadd.s", (S1, 0x33800000)),            # 1 + 2^-24: a tie
        ("fadd.s", (SM1, 0xB3800000)),           # negative tie
        ("fadd.s", (SMAX, 0x73800000)),          # overflow boundary
        ("fsub.s", (S1, 0x33C00000)),
        ("fmul.s", (S01, S3)),
        ("fmul.s", (0xBDCCCCCD, S3)),
        ("fmul.s", (SMAX, S2)),                  # overflow: inf or largest finite
        ("fmul.s", (0x00800001, SH)),            # subnormal result, tie
        ("fdiv.s", (S1, S3)),
        ("fdiv.s", (SM1, S3)),
        ("fdiv.s", (S2, S3)),
        ("fsqrt.s", (S2,)),
        ("fsqrt.s", (S3,)),
        ("fmadd.s", (S01, S3, SM1)),
        ("fmadd.s", (S1, S1, 0x33800000)),
        ("fnmadd.s", (S01, S7, SM1)),
        ("fcvt.w.s", (S25,)),
        ("fcvt.w.s", (SM25,)),
        ("fcvt.w.s", (0x3FE00000,)),             # 1.75
        ("fcvt.wu.s", (0x3F400000,)),            # 0.75
        ("fcvt.l.s", (0xC0300000,)),             # -2.75
        ("fcvt.lu.s", (S15,)),
        ("fcvt.s.w", (0x01000001,)),             # 2^24 + 1: a tie
        ("fcvt.s.w", (0xFEFFFFFD,)),             # -(2^24 + 3)
        ("fcvt.s.l", (0x7FFFFFFFFFFFFFFF,)),
        ("fcvt.s.lu", (0xFFFFFFFFFFFFFFFF,)),
        ("fcvt.s.wu", (0xFFFFFFFF,)),
        ("fcvt.s.d", (D01,)),
        ("fcvt.s.d", (0xBFB999999999999A,)),
        ("fcvt.s.d", (D_S_TIE,)),
        ("fcvt.s.d", (D_SMAX_UP,)),
        ("fadd.d", (D1, 0x3CA8000000000000)),    # 1 + 1.5 * 2^-53
        ("fadd.d", (D1, 0x3CA0000000000000)),    # tie
        ("fadd.d", (DM1, 0xBCA0000000000000)),
        ("fsub.d", (D1, 0x3CA8000000000000)),
        ("fmul.d", (D01, D3)),
        ("fmul.d", (0xBFB999999999999A, D3)),
        ("fmul.d", (DMAX, D2)),
        ("fdiv.d", (D1, D3)),
        ("fdiv.d", (DM1, D3)),
        ("fsqrt.d", (D2,)),
        ("fmadd.d", (D01, D3, DM1)),
        ("fmsub.d", (D01, D7, D1)),
        ("fcvt.w.d", (D25,)),
        ("fcvt.w.d", (DM25,)),
        ("fcvt.l.d", (0xC006000000000000,)),    # -2.75
        ("fcvt.lu.d", (D15,)),
        ("fcvt.d.l", (0x7FFFFFFFFFFFFFFF,)),
        ("fcvt.d.l", (0x8000000000000001,)),
        ("fcvt.d.lu", (0xFFFFFFFFFFFFFFFF,)),
        ("fcvt.d.l", (0x0020000000000001,)),    # 2^53 + 1: a tie
    ]
    modes = (ie.RNE, ie.RTZ, ie.RDN, ie.RUP, ie.RMM)
    for mn, args in inputs:
        results = set()
        for m in modes:
            results.add(g.case(mn, m, *args))
        if len(results) < 2:
            raise SystemExit("rounding case %s %s gives one result in every mode" % (
                mn, [hex(a) for a in args]))
        for m in modes:
            g.case(mn, m, *args, dyn=True)
            g.raw("  csrr t1, frm\n  WH_EXPECT t1, %d" % m)
    g.raw("  csrwi frm, 0")
    return g


def nan_boxing():
    g = Gen("NaN-boxing and canonical NaNs", [
        "A binary32 operand whose upper 32 bits are not all ones reads as the canonical",
        "NaN (arithmetic, compares, FCLASS, sign injection, FCVT.D.S); FMV.X.W and FSW",
        "take the low 32 bits as they are; binary32 results, FLW and FMV.W.X are",
        "NaN-boxed; binary64 operations read a NaN-boxed binary32 value as a NaN. Every",
        "NaN result is the canonical NaN of its format, whatever the NaN payloads of",
        "the operands (quiet or signaling, either sign), and FCVT.S.D does not keep a",
        "payload."])
    c = g.case
    r = ie.RNE
    nb = [Raw(0x000000003F800000), Raw(0x7FFFFFFF40000000), Raw(0xFFFFFFFE3F800000),
          Raw(0x00000000FF800000)]
    for v in nb:
        c("fadd.s", r, v, S1)
        c("fmul.s", r, S2, v)
        c("fsgnj.s", None, v, SM1)
        c("fsgnjx.s", None, S1, v)
        c("feq.s", None, v, v)
        c("flt.s", None, v, S1)
        c("fclass.s", None, v)
        c("fcvt.d.s", None, v)
        c("fmv.x.w", None, v)
        c("fmin.s", None, v, S3)
        c("fmax.s", None, S3, v)
        c("fcvt.w.s", ie.RTZ, v)
        c("fmadd.s", r, S1, S1, v)
        c("fsqrt.s", r, v)
    for v in (0xFFFFFFFF3F800000, 0xFFFFFFFF7FC00000, 0xFFFFFFFF7F800001):
        c("fadd.d", r, v, D1)
        c("fclass.d", None, v)
        c("fmv.x.d", None, v)
        c("feq.d", None, v, v)
    for a, b in ((SQNANP, S1), (SNSNAN, S1), (S1, 0xFFC00001), (SNSNAN, SQNANP)):
        c("fadd.s", r, a, b)
        c("fmul.s", r, a, b)
        c("fdiv.s", r, a, b)
        c("fmin.s", None, a, b)
    for a, b in ((DQNANP, D1), (0xFFF0000000000123, D1), (D1, 0xFFF8000000000001)):
        c("fadd.d", r, a, b)
        c("fsub.d", r, a, b)
        c("fmax.d", None, a, b)
    for v in (DQNANP, 0xFFF0000000012345, 0xFFF8000000000000):
        c("fcvt.s.d", r, v)
    for v in (SQNANP, SNSNAN):
        c("fcvt.d.s", None, v)
        c("fsqrt.s", r, v)
    c("fsub.s", r, SINF, SINF)
    c("fdiv.s", r, SPZ, SNZ)
    c("fsqrt.d", r, DM1)
    c("fmul.d", r, DNINF, DPZ)
    c("fmv.w.x", None, 0x00000000FFC00001)
    c("fmv.w.x", None, 0xFFFFFFFF00000000)
    g.raw("""
  # FLW boxes what it loads, whatever the register held before.
  la s0, nan_data
  FP_LOAD f10, 0x123456789abcdef0
  flw f10, 0(s0)
  FP_CHECK_F f10, 0xffffffff7f800001, 0
  FP_LOAD f11, 0x000000003f800000
  fsw f11, 4(s0)
  lwu t1, 4(s0)
  WH_EXPECT t1, 0x3f800000
""")
    g.data = ["nan_data:", "  .word 0x7f800001, 0"]
    return g


def flags():
    g = Gen("Exception flags: each of NV, DZ, OF, UF, NX raised and accrued", [
        "Each flag raised alone (and OF and UF with NX, as the standard requires for an",
        "inexact overflow or underflow), by a single and a double operation; then all",
        "five accrued by a sequence of operations with fflags read after each (the bits",
        "stay set: fflags is an OR); flags of independent operations in flight",
        "together, read by one fflags read; an exact operation leaves fflags unchanged;",
        "fflags, frm and fcsr by every CSR form (fcsr = frm << 5 | fflags, reads of",
        "bits above 7 zero); FSFLAGS, FRFLAGS, FSRM, FRRM, FSCSR, FRCSR."])
    c = g.case
    r = ie.RNE
    c("fsqrt.s", r, SM1, expect=(SQNAN, ie.NV))
    c("fdiv.s", r, S1, SPZ, expect=(SINF, ie.DZ))
    c("fmul.s", r, SMAX, S2, expect=(SINF, ie.OF | ie.NX))
    c("fmul.s", r, 0x00800001, SH, expect=(0x00400000, ie.UF | ie.NX))
    c("fdiv.s", r, S1, S3)
    c("fadd.s", r, SMINS, SMINS, expect=(2, 0))   # exact subnormal: no UF
    c("fcvt.w.s", ie.RTZ, S15, expect=(1, ie.NX))
    c("flt.s", None, SQNAN, S1, expect=(0, ie.NV))
    c("feq.s", None, SQNAN, S1, expect=(0, 0))
    c("fsqrt.d", r, DM1, expect=(DQNAN, ie.NV))
    c("fdiv.d", r, DM1, DPZ, expect=(DNINF, ie.DZ))
    c("fadd.d", r, DMAX, DMAX, expect=(DINF, ie.OF | ie.NX))
    c("fmul.d", r, DMINN, D01)
    c("fmul.d", r, DMINN, DH, expect=(0x0008000000000000, 0))  # exact subnormal
    c("fdiv.d", r, D1, D3)
    c("fcvt.s.d", r, 0x3690000000000001)
    c("fcvt.s.d", r, D_SMAX_UP, expect=(SINF, ie.OF | ie.NX))
    c("fcvt.wu.d", ie.RTZ, DM1, expect=(0, ie.NV))
    # Accrual: no clearing between the operations
    steps = [
        ("fdiv.s f1, f2, f3", S1, S3, ie.NX),
        ("fdiv.s f4, f2, f5", S1, SPZ, ie.DZ),
        ("fmul.s f6, f7, f8", SMAX, S2, ie.OF | ie.NX),
        ("fmul.s f9, f10, f11", 0x00800001, SH, ie.UF | ie.NX),
        ("fsqrt.s f12, f13", SM1, None, ie.NV),
    ]
    g.raw("""
  # Accrual of all five flags, one operation at a time.
  FP_LOAD f2, 0xffffffff3f800000
  FP_LOAD f3, 0xffffffff40400000
  FP_LOAD f5, 0xffffffff00000000
  FP_LOAD f7, 0xffffffff7f7fffff
  FP_LOAD f8, 0xffffffff40000000
  FP_LOAD f10, 0xffffffff00800001
  FP_LOAD f11, 0xffffffff3f000000
  FP_LOAD f13, 0xffffffffbf800000
  csrwi fflags, 0""")
    acc = 0
    for insn, _, _, fl in steps:
        acc |= fl
        g.raw("  %s\n  csrr t2, fflags\n  WH_EXPECT t2, 0x%x" % (insn, acc))
    g.raw("""
  # An exact operation and a move leave the accrued flags.
  fadd.s f14, f2, f2
  fmv.x.w t1, f14
  fsgnj.s f15, f14, f13
  csrr t2, fflags
  WH_EXPECT t2, 0x1f
  # Independent operations in flight together, one read.
  csrwi fflags, 0
  fdiv.s f16, f2, f3
  fdiv.s f17, f2, f5
  fmul.s f18, f7, f8
  fsqrt.s f19, f13
  csrr t2, fflags
  WH_EXPECT t2, 0x1d
  csrwi fflags, 0
  fmul.s f20, f10, f11
  fadd.s f21, f2, f2
  fadd.s f22, f21, f2
  csrr t2, fflags
  WH_EXPECT t2, 0x3
  # The CSR forms: fcsr = frm << 5 | fflags; bits above 7 read zero.
  li t0, -1
  csrw fcsr, t0
  csrr t1, fcsr
  WH_EXPECT t1, 0xff
  csrr t1, fflags
  WH_EXPECT t1, 0x1f
  csrr t1, frm
  WH_EXPECT t1, 7
  csrwi frm, 3
  csrr t1, fcsr
  WH_EXPECT t1, 0x7f
  csrrci t1, fflags, 0x15
  WH_EXPECT t1, 0x1f
  csrr t1, fcsr
  WH_EXPECT t1, 0x6a
  csrrsi t1, fflags, 0x4
  WH_EXPECT t1, 0x0a
  li t0, 0x21
  csrrw t1, fcsr, t0
  WH_EXPECT t1, 0x6e
  frrm t1
  WH_EXPECT t1, 1
  frflags t1
  WH_EXPECT t1, 1
  li t0, 0x1e
  fsflags t1, t0
  WH_EXPECT t1, 1
  li t0, 4
  fsrm t1, t0
  WH_EXPECT t1, 1
  frcsr t1
  WH_EXPECT t1, 0x9e
  fscsr t1, zero
  WH_EXPECT t1, 0x9e
  csrr t1, fcsr
  WH_EXPECT t1, 0
  li t0, 0x3ff
  csrw fflags, t0
  csrr t1, fcsr
  WH_EXPECT t1, 0x1f
  li t0, 0xfa
  csrw frm, t0
  csrr t1, fcsr
  WH_EXPECT t1, 0x5f
  csrw fcsr, zero
""")
    g.data = []
    return g


def write(g, path):
    text = g.text()
    if getattr(g, "data", None):
        text += "\n  .data\n  .balign 8\n" + "\n".join(g.data) + "\n"
    with open(path, "w", encoding="ascii") as handle:
        handle.write(text)


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "dv/tests/cases"
    write(arith("s"), os.path.join(out, "fp_arith_s.S"))
    write(arith("d"), os.path.join(out, "fp_arith_d.S"))
    write(rounding(), os.path.join(out, "fp_round.S"))
    write(nan_boxing(), os.path.join(out, "fp_nan.S"))
    write(flags(), os.path.join(out, "fp_flags.S"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
