"""Exact IEEE 754-2008 binary32/binary64 arithmetic as the RISC-V F and D extensions
define it, for the expected values of the FP test programs (gen_fp_cases.py).

Every operation works on exact rationals (fractions.Fraction) and rounds once, in
the five rounding modes; tininess is detected after rounding, as the F extension
specifies; NaN results are the canonical NaN; a binary32 operand that is not
NaN-boxed (upper 32 bits not all ones) reads as the canonical NaN. Each function
returns (result bits, flags), flags being the fflags bits NV DZ OF UF NX.
This is an implementation independent of the core and of QEMU.
"""

from fractions import Fraction

NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1
RNE, RTZ, RDN, RUP, RMM = 0, 1, 2, 3, 4
RM_NAMES = {RNE: "rne", RTZ: "rtz", RDN: "rdn", RUP: "rup", RMM: "rmm"}


class Fmt:
    def __init__(self, ebits, mbits, width):
        self.ebits = ebits
        self.mbits = mbits
        self.width = width
        self.bias = (1 << (ebits - 1)) - 1
        self.emax_biased = (1 << ebits) - 1
        self.emin = 1 - self.bias
        self.qnan = ((self.emax_biased << mbits) | (1 << (mbits - 1)))

    def box(self, bits):
        """Register value of a result (binary32 NaN-boxed)."""
        if self.width == 32:
            return 0xFFFFFFFF00000000 | bits
        return bits

    def unbox(self, reg):
        """Operand bits of a 64-bit register value."""
        if self.width == 32:
            if reg >> 32 != 0xFFFFFFFF:
                return self.qnan
            return reg & 0xFFFFFFFF
        return reg


S = Fmt(8, 23, 32)
D = Fmt(11, 52, 64)


def decode(bits, f):
    """('nan', is_signaling, sign) | ('inf', sign) | ('num', sign, Fraction >= 0)."""
    sign = bits >> (f.width - 1)
    exp = (bits >> f.mbits) & f.emax_biased
    man = bits & ((1 << f.mbits) - 1)
    if exp == f.emax_biased:
        if man == 0:
            return ("inf", sign)
        return ("nan", not (man >> (f.mbits - 1)) & 1, sign)
    if exp == 0:
        return ("num", sign, Fraction(man, 1) * Fraction(2) ** (f.emin - f.mbits))
    return ("num", sign, Fraction(man | (1 << f.mbits)) * Fraction(2) ** (exp - f.bias - f.mbits))


def ilog2(v):
    """floor(log2(v)) of a positive Fraction."""
    e = v.numerator.bit_length() - v.denominator.bit_length()
    if Fraction(2) ** e > v:
        e -= 1
    if Fraction(2) ** (e + 1) <= v:
        e += 1
    return e


def round_int(v, sign, rm):
    """Round the magnitude v >= 0 to an integer; returns (n, inexact)."""
    n = v.numerator // v.denominator
    rem = v - n
    if rem == 0:
        return n, False
    half = Fraction(1, 2)
    if rm == RNE:
        up = rem > half or (rem == half and n & 1)
    elif rm == RTZ:
        up = False
    elif rm == RDN:
        up = sign == 1
    elif rm == RUP:
        up = sign == 0
    else:
        up = rem >= half
    return n + (1 if up else 0), True


def pack(sign, v, f, rm):
    """Round sign * v (v >= 0 exact) to format f; returns (bits, flags)."""
    s = sign << (f.width - 1)
    if v == 0:
        return s, 0
    e = ilog2(v)
    flags = 0
    # Tininess after rounding: round to mbits + 1 bits with an unbounded exponent.
    n_u, _ = round_int(v / Fraction(2) ** (e - f.mbits), sign, rm)
    e_u = e + 1 if n_u == 1 << (f.mbits + 1) else e
    tiny = e_u < f.emin
    q = max(e, f.emin) - f.mbits
    n, inexact = round_int(v / Fraction(2) ** q, sign, rm)
    if n == 1 << (f.mbits + 1):
        n >>= 1
        q += 1
    if inexact:
        flags |= NX
        if tiny:
            flags |= UF
    if n >= 1 << f.mbits:
        biased = q + f.mbits + f.bias
        if biased >= f.emax_biased:
            flags |= OF | NX
            to_inf = rm in (RNE, RMM) or (rm == RUP and sign == 0) or (rm == RDN and sign == 1)
            if to_inf:
                return s | (f.emax_biased << f.mbits), flags
            return s | ((f.emax_biased - 1) << f.mbits) | ((1 << f.mbits) - 1), flags
        return s | (biased << f.mbits) | (n & ((1 << f.mbits) - 1)), flags
    return s | n, flags


def inf_bits(sign, f):
    return (sign << (f.width - 1)) | (f.emax_biased << f.mbits)


def nan_flags(*ops):
    return NV if any(o[0] == "nan" and o[1] for o in ops) else 0


def value(o):
    return -o[2] if o[1] else o[2]


def exact_zero(sign_a, sign_b, rm):
    """Sign of an exact zero sum of two terms of the given signs."""
    if sign_a == sign_b:
        return sign_a
    return 1 if rm == RDN else 0


def add(a, b, f, rm, sub=False):
    x, y = decode(f.unbox(a), f), decode(f.unbox(b), f)
    if sub:
        y = (y[0], y[1], 1 - y[2]) if y[0] == "nan" else ((y[0], 1 - y[1]) + y[2:])
    if x[0] == "nan" or y[0] == "nan":
        return f.qnan, nan_flags(x, y)
    if x[0] == "inf" and y[0] == "inf":
        if x[1] != y[1]:
            return f.qnan, NV
        return inf_bits(x[1], f), 0
    if x[0] == "inf" or y[0] == "inf":
        return inf_bits((x if x[0] == "inf" else y)[1], f), 0
    r = value(x) + value(y)
    if r == 0:
        return pack(exact_zero(x[1], y[1], rm), Fraction(0), f, rm)
    return pack(1 if r < 0 else 0, abs(r), f, rm)


def mul(a, b, f, rm):
    x, y = decode(f.unbox(a), f), decode(f.unbox(b), f)
    if x[0] == "nan" or y[0] == "nan":
        return f.qnan, nan_flags(x, y)
    sign = x[1] ^ y[1]
    if x[0] == "inf" or y[0] == "inf":
        other = y if x[0] == "inf" else x
        if other[0] == "num" and other[2] == 0:
            return f.qnan, NV
        return inf_bits(sign, f), 0
    return pack(sign, x[2] * y[2], f, rm)


def div(a, b, f, rm):
    x, y = decode(f.unbox(a), f), decode(f.unbox(b), f)
    if x[0] == "nan" or y[0] == "nan":
        return f.qnan, nan_flags(x, y)
    sign = x[1] ^ y[1]
    if x[0] == "inf":
        if y[0] == "inf":
            return f.qnan, NV
        return inf_bits(sign, f), 0
    if y[0] == "inf":
        return sign << (f.width - 1), 0
    if y[2] == 0:
        if x[2] == 0:
            return f.qnan, NV
        return inf_bits(sign, f), DZ
    return pack(sign, x[2] / y[2], f, rm)


def isqrt(n):
    if n == 0:
        return 0
    r = 1 << ((n.bit_length() + 1) // 2)
    while True:
        s = (r + n // r) // 2
        if s >= r:
            return r
        r = s


def sqrt(a, f, rm):
    x = decode(f.unbox(a), f)
    if x[0] == "nan":
        return f.qnan, nan_flags(x)
    if x[0] == "inf":
        return (f.qnan, NV) if x[1] else (inf_bits(0, f), 0)
    if x[2] == 0:
        return x[1] << (f.width - 1), 0
    if x[1]:
        return f.qnan, NV
    k = 1200  # x * 2^(2k) has more than 106 integer bits for every binary64 x
    scaled = x[2] * Fraction(2) ** (2 * k)
    n = scaled.numerator // scaled.denominator
    s = isqrt(n)
    if Fraction(s * s) == scaled:
        r = Fraction(s, 1 << k)
    else:
        # strictly between s and s + 1 (scaled): any value inside rounds the same
        r = Fraction(2 * s + 1, 1 << (k + 1))
    return pack(0, r, f, rm)


def fma(a, b, c, f, rm, neg_prod=False, neg_c=False):
    """(-1)^neg_prod * a * b + (-1)^neg_c * c, one rounding (FMADD, FMSUB, FNMSUB,
    FNMADD negate the product and the addend before the addition)."""
    x, y, z = decode(f.unbox(a), f), decode(f.unbox(b), f), decode(f.unbox(c), f)
    inf_zero = ((x[0] == "inf" and y[0] == "num" and y[2] == 0) or
                (y[0] == "inf" and x[0] == "num" and x[2] == 0))
    if x[0] == "nan" or y[0] == "nan" or z[0] == "nan":
        return f.qnan, nan_flags(x, y, z) | (NV if inf_zero else 0)
    if inf_zero:
        return f.qnan, NV
    psign = x[1] ^ y[1] ^ (1 if neg_prod else 0)
    csign = z[1] ^ (1 if neg_c else 0)
    if x[0] == "inf" or y[0] == "inf":
        if z[0] == "inf" and z[1] ^ (1 if neg_c else 0) != psign:
            return f.qnan, NV
        return inf_bits(psign, f), 0
    if z[0] == "inf":
        return inf_bits(csign, f), 0
    p = x[2] * y[2] * (-1 if psign else 1)
    cv = z[2] * (-1 if csign else 1)
    r = p + cv
    if r == 0:
        return pack(exact_zero(psign, csign, rm), Fraction(0), f, rm)
    return pack(1 if r < 0 else 0, abs(r), f, rm)


def minmax(a, b, f, is_max):
    x, y = decode(f.unbox(a), f), decode(f.unbox(b), f)
    fl = nan_flags(x, y)
    ab, bb = f.unbox(a), f.unbox(b)
    if x[0] == "nan" and y[0] == "nan":
        return f.qnan, fl
    if x[0] == "nan":
        return bb, fl
    if y[0] == "nan":
        return ab, fl
    va = value(x) if x[0] == "num" else (Fraction(-1) if x[1] else Fraction(1)) * 10 ** 400
    vb = value(y) if y[0] == "num" else (Fraction(-1) if y[1] else Fraction(1)) * 10 ** 400
    if va == vb:
        # -0 is less than +0
        if is_max:
            return (ab if x[1] == 0 else bb), fl
        return (ab if x[1] == 1 else bb), fl
    if is_max:
        return (ab if va > vb else bb), fl
    return (ab if va < vb else bb), fl


def compare(a, b, f, kind):
    """kind: 'eq' (quiet), 'lt', 'le' (signaling); returns (0 or 1, flags)."""
    x, y = decode(f.unbox(a), f), decode(f.unbox(b), f)
    if x[0] == "nan" or y[0] == "nan":
        if kind == "eq":
            return 0, nan_flags(x, y)
        return 0, NV
    big = Fraction(10) ** 400
    va = value(x) if x[0] == "num" else (-big if x[1] else big)
    vb = value(y) if y[0] == "num" else (-big if y[1] else big)
    if kind == "eq":
        return int(va == vb), 0
    if kind == "lt":
        return int(va < vb), 0
    return int(va <= vb), 0


def fclass(a, f):
    x = decode(f.unbox(a), f)
    if x[0] == "inf":
        return (1 << 0) if x[1] else (1 << 7)
    if x[0] == "nan":
        return (1 << 8) if x[1] else (1 << 9)
    exp = (f.unbox(a) >> f.mbits) & f.emax_biased
    if x[2] == 0:
        return (1 << 3) if x[1] else (1 << 4)
    if exp == 0:
        return (1 << 2) if x[1] else (1 << 5)
    return (1 << 1) if x[1] else (1 << 6)


def sgnj(a, b, f, kind):
    ab, bb = f.unbox(a), f.unbox(b)
    top = 1 << (f.width - 1)
    if kind == "j":
        sign = bb & top
    elif kind == "n":
        sign = (bb & top) ^ top
    else:
        sign = (ab ^ bb) & top
    return (ab & (top - 1)) | sign, 0


INT_RANGES = {
    "w": (-(1 << 31), (1 << 31) - 1, 32),
    "wu": (0, (1 << 32) - 1, 32),
    "l": (-(1 << 63), (1 << 63) - 1, 64),
    "lu": (0, (1 << 64) - 1, 64),
}


def to_xlen(v, width):
    """Register value of a width-bit integer result (W forms sign-extended)."""
    v &= (1 << width) - 1
    if width == 32 and v >> 31:
        v |= 0xFFFFFFFF00000000
    return v


def cvt_to_int(a, f, kind, rm):
    lo, hi, width = INT_RANGES[kind]
    x = decode(f.unbox(a), f)
    if x[0] == "nan":
        return to_xlen(hi, width), NV
    if x[0] == "inf":
        return to_xlen(lo if x[1] else hi, width), NV
    n, inexact = round_int(x[2], x[1], rm)
    v = -n if x[1] else n
    if v < lo:
        return to_xlen(lo, width), NV
    if v > hi:
        return to_xlen(hi, width), NV
    return to_xlen(v, width), NX if inexact else 0


def cvt_from_int(reg, f, kind, rm):
    lo, hi, width = INT_RANGES[kind]
    v = reg & ((1 << width) - 1)
    if kind in ("w", "l") and v >> (width - 1):
        v -= 1 << width
    if v == 0:
        return 0, 0
    return pack(1 if v < 0 else 0, Fraction(abs(v)), f, rm)


def cvt_fmt(a, src, dst, rm):
    x = decode(src.unbox(a), src)
    if x[0] == "nan":
        return dst.qnan, nan_flags(x)
    if x[0] == "inf":
        return inf_bits(x[1], dst), 0
    return pack(x[1], x[2], dst, rm)
