#!/usr/bin/env python3
"""Writes the FPU bench's vector files, expected values from softfloatpy (Berkeley SoftFloat).

Regenerate (from the repository root; fixed seed, the output is reproducible):

  python3 dv/unit/fpu/gen_vectors.py            # writes dv/tests/cases/fpu_vectors/*.vec

Options --seed, --scale (vectors per case multiplied) and --out write other sets, for longer
runs outside the committed suite.

One line per operation, hexadecimal fields separated by spaces:

  op fmt dst_fmt int_unsigned rm op0 op1 op2 result flags kind

op, fmt, dst_fmt, rm and flags use the nj_fp_pkg encodings. Operand fields carry only the
bits the operation reads (an FP32 value in [31:0], an integer in [31:0], operands the
operation does not use as 0); the bench fills every other bit with random data. result is
the whole 64-bit result: FP32 in [31:0] with [63:32] zero, 2xFP32 lanes in [63:32] and
[31:0], integer results sign-extended from bit 31. kind is 1 for a division or square root
whose operands are all special (NaN, infinity, zero, negative root) in every lane, else 0;
the bench uses it to group latencies.

Reference rules. SoftFloat is built with its RISC-V specialization (canonical NaN results,
RISC-V integer saturation values) and after-rounding tininess; the generator checks both at
start. What SoftFloat has no function for follows the RISC-V F and D extensions (version
2.2) and is computed here: sign injection, fmin/fmax (both NaN: canonical NaN; one NaN: the
other operand; -0 < +0; NV only for a signalling NaN), fclass (the 10-bit mask). feq uses
the quiet comparison, flt and fle the signalling ones. For fcvt to an integer, NaN and
out-of-range results are forced to the RISC-V table (NaN and positive overflow: the largest
integer; negative overflow: the smallest, 0 unsigned) with NV alone, and compared with
SoftFloat's own answer. Every NaN result of an arithmetic or conversion operation is
forced to the canonical NaN.

The generator also classifies each rounded result from the exact value (Python fractions):
exact, below half an ulp, a tie, above half; normal, subnormal or overflow. It prints that
table and stops if an operation, format and rounding mode misses a rounding path it can
reach.
"""
import argparse
import os
import random
import sys
from fractions import Fraction

import softfloatpy as sf

SEED = 20261218
SCALE = 1
MAX_FILE = 1_000_000
OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                   "fpu_vectors")

# nj_fp_pkg encodings.
FMT_S, FMT_D, FMT_VS = 0, 1, 2
RMS = [0, 1, 2, 3, 4]  # RNE, RTZ, RDN, RUP, RMM
RM_NAME = ["rne", "rtz", "rdn", "rup", "rmm"]
SF_RM = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
         sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]
OPS = ["fmadd", "fmsub", "fnmsub", "fnmadd", "add", "sub", "mul", "div", "sqrt", "sgnj",
       "sgnjn", "sgnjx", "min", "max", "feq", "flt", "fle", "class", "f2f", "f2i", "i2f"]
OP = {n: i for i, n in enumerate(OPS)}
FMT_NAME = {FMT_S: "s", FMT_D: "d", FMT_VS: "vs"}


class Fmt:
    def __init__(self, ebits, mbits):
        self.ebits = ebits
        self.mbits = mbits
        self.p = mbits + 1
        self.width = 1 + ebits + mbits
        self.bias = (1 << (ebits - 1)) - 1
        self.emax = self.bias
        self.emin = 1 - self.bias
        self.emask = (1 << ebits) - 1
        self.mmask = (1 << mbits) - 1
        self.canon = (self.emask << mbits) | (1 << (mbits - 1))
        self.maxfin = Fraction((1 << self.p) - 1) * Fraction(2) ** (self.emax - self.mbits)

    def enc(self, sign, exp, mant):
        return (sign << (self.width - 1)) | (exp << self.mbits) | mant

    def dec(self, x):
        return (x >> (self.width - 1)) & 1, (x >> self.mbits) & self.emask, x & self.mmask

    def is_nan(self, x):
        _, e, m = self.dec(x)
        return e == self.emask and m != 0

    def is_snan(self, x):
        return self.is_nan(x) and not (x >> (self.mbits - 1)) & 1

    def is_inf(self, x):
        _, e, m = self.dec(x)
        return e == self.emask and m == 0

    def is_zero(self, x):
        return (x & ((1 << (self.width - 1)) - 1)) == 0

    def value(self, x):
        """Exact value of a finite encoding as a Fraction."""
        s, e, m = self.dec(x)
        if e == 0:
            v = Fraction(m) * Fraction(2) ** (self.emin - self.mbits)
        else:
            v = Fraction(m | (1 << self.mbits)) * Fraction(2) ** (e - self.bias - self.mbits)
        return -v if s else v

    def make(self, sign, m, s):
        """Encoding of (-1)^sign * m * 2^s if exactly representable, else None."""
        if m == 0:
            return self.enc(sign, 0, 0)
        length = m.bit_length()
        e = s + length - 1
        if e > self.emax:
            return None
        if e >= self.emin:
            if length > self.p:
                sh = length - self.p
                if m & ((1 << sh) - 1):
                    return None
                m >>= sh
                length = self.p
            return self.enc(sign, e + self.bias, (m << (self.p - length)) & self.mmask)
        sh = s - (self.emin - self.mbits)
        if sh < 0:
            if m & ((1 << -sh) - 1):
                return None
            k = m >> -sh
        else:
            k = m << sh
        if k >> self.mbits:
            return None
        return self.enc(sign, 0, k)


FS = Fmt(8, 23)
FD = Fmt(11, 52)
FMTS = {FMT_S: FS, FMT_D: FD}


def to_sf(f, x):
    if f is FS:
        return sf.Float32.from_bytes(x.to_bytes(4, "big"))
    return sf.Float64.from_bytes(x.to_bytes(8, "big"))


def from_sf(v):
    return int.from_bytes(v.to_bytes(), "big")


def call(rm, fn, *args):
    sf.set_rounding_mode(SF_RM[rm])
    sf.set_exception_flags(0)
    r = fn(*args)
    return r, int(sf.get_exception_flags())


# -----------------------------------------------------------------------------------------
# Operand generators
# -----------------------------------------------------------------------------------------
R = random.Random(SEED)


def rbit():
    return R.getrandbits(1)


def rnd_mant(f):
    r = R.random()
    if r < 0.55:
        return R.getrandbits(f.mbits)
    if r < 0.65:
        return f.mmask ^ R.getrandbits(R.randint(1, 4))  # ones with a few low zeros
    if r < 0.75:
        return R.getrandbits(R.randint(1, 4))  # low bits only
    if r < 0.88:
        # few significant bits at the top (short significand)
        n = R.randint(1, f.mbits // 2)
        return (R.getrandbits(n) << (f.mbits - n)) & f.mmask
    if r < 0.94:
        return 0
    return f.mmask


def rnd_normal(f, elo, ehi, sign=None):
    e = min(max(R.randint(elo, ehi), f.emin), f.emax)
    return f.enc(rbit() if sign is None else sign, e + f.bias, rnd_mant(f))


def rnd_sub(f, sign=None):
    n = R.randint(1, f.mbits)
    m = R.getrandbits(n) | (1 << (n - 1))
    return f.enc(rbit() if sign is None else sign, 0, m)


def qnan(f):
    return f.enc(rbit(), f.emask, (1 << (f.mbits - 1)) | R.getrandbits(f.mbits - 1))


def snan(f):
    m = R.getrandbits(f.mbits - 1) or 1
    return f.enc(rbit(), f.emask, m)


def rnd_special(f):
    c = R.randint(0, 11)
    s = rbit()
    if c == 0:
        return f.enc(s, 0, 0)
    if c == 1:
        return f.enc(s, f.emask, 0)
    if c == 2:
        return qnan(f)
    if c == 3:
        return snan(f)
    if c == 4:
        return f.enc(s, 0, 1)  # smallest subnormal
    if c == 5:
        return f.enc(s, 0, f.mmask)  # largest subnormal
    if c == 6:
        return f.enc(s, 1, 0)  # smallest normal
    if c == 7:
        return f.enc(s, f.emask - 1, f.mmask)  # largest finite
    if c == 8:
        return f.enc(s, f.bias, 0)  # 1.0
    if c == 9:
        return f.enc(s, f.emask, 1 << (f.mbits - 1))  # canonical NaN with a sign
    if c == 10:
        return rnd_sub(f)
    return f.enc(s, f.emask - 1, R.getrandbits(f.mbits))


def rnd_value(f):
    r = R.random()
    if r < 0.10:
        return rnd_special(f)
    if r < 0.18:
        return rnd_sub(f)
    if r < 0.26:
        return rnd_normal(f, f.emin, f.emin + f.p + 2)
    if r < 0.32:
        return rnd_normal(f, f.emax - f.p - 2, f.emax)
    if r < 0.70:
        return rnd_normal(f, -30, 30)
    return rnd_normal(f, f.emin, f.emax)


def exp_of(f, x):
    _, e, _ = f.dec(x)
    return (e if e else 1) - f.bias


def short_odd(nbits):
    if nbits <= 1:
        return 1
    return R.getrandbits(nbits - 1) | (1 << (nbits - 1)) | 1


def tie_product(f, e_target):
    """a, b with short odd significands whose exact product has p + 1 bits (a tie at
    a normal result) or a few more (near ties), product exponent near e_target."""
    extra = R.choice([1, 1, 1, 2, 3])
    while True:
        n1 = R.randint(2, f.p - 1)
        m1 = short_odd(n1)
        lo = -(-(1 << (f.p + extra - 1)) // m1)
        hi = ((1 << (f.p + extra)) - 1) // m1
        if lo > hi or hi >= (1 << f.p):
            continue
        m2 = R.randint(lo, hi) | 1
        if m2 > hi or m2 >= (1 << f.p):
            continue
        break
    ea = R.randint(-20, 20)
    eb = e_target - ea
    a = f.make(rbit(), m1, ea - m1.bit_length() + 1)
    b = f.make(rbit(), m2, eb - m2.bit_length() + 1)
    if a is None or b is None:
        return tie_product(f, e_target)
    return a, b


def near_value(f, x, ulps):
    """x moved by a few units in the last place (same sign, finite)."""
    s, e, m = f.dec(x)
    mag = (e << f.mbits) | m
    mag = max(0, min(mag + ulps, ((f.emask - 1) << f.mbits) | f.mmask))
    return (s << (f.width - 1)) | mag


def product_rtz(f, a, b):
    r, _ = call(1, sf.f32_mul if f is FS else sf.f64_mul, to_sf(f, a), to_sf(f, b))
    return from_sf(r)


def neg(f, x):
    return x ^ (1 << (f.width - 1))


def boundary_pair(f, target_e):
    """Operands whose exact product lies just below 2^(target_e + 1) by less than an ulp,
    or a few ulps off: the overflow threshold for target_e = emax, the smallest normal
    (tininess after rounding) for target_e = emin - 1.
    a = 2 - (2j - 1 + k) ulp and b = 1 + j ulp give 2^p - k - tiny ulps."""
    j = R.randint(1, 3)
    k = R.choice([0, 0, 0, 1, 2, -1]) if j > 1 else R.choice([0, 0, 1, 2])
    eb = R.randint(1, 8) if target_e > 0 else -R.randint(1, 8)
    ea = target_e - eb
    a = f.enc(rbit(), ea + f.bias, f.mmask - (2 * j - 1 + k))
    b = f.enc(rbit(), eb + f.bias, j)
    return a, b


def boundary_div(f):
    """A quotient just below the smallest normal: (B - 1) / B = 1 - 1/B with B > 2^(p-1)
    is within a subnormal ulp of 2^emin when scaled there. (A quotient of two p-bit
    significands cannot lie within an ulp below a power of two unless it is exact, so
    the overflow threshold is approached with the overflow kind instead.)"""
    eb = R.randint(0, 10)
    mb = max(R.getrandbits(f.mbits), 3)
    b = f.enc(rbit(), eb + f.bias, mb)
    a = f.enc(rbit(), f.emin + eb + f.bias, mb - R.choice([1, 1, 1, 2]))
    return a, b


def gen_mul_pair(f, kind):
    if kind == "boundary":
        return boundary_pair(f, f.emax if rbit() else f.emin - 1)
    if kind == "rand":
        return rnd_value(f), rnd_value(f)
    if kind == "moderate":
        return rnd_normal(f, -40, 40), rnd_normal(f, -40, 40)
    if kind == "tie":
        return tie_product(f, R.randint(-30, 30))
    if kind == "overflow":
        et = R.randint(f.emax - 2, f.emax + 1)
        ea = R.randint(et - f.emax, f.emax)
        return rnd_normal(f, ea, ea), rnd_normal(f, et - ea, et - ea)
    if kind == "underflow":
        r = R.random()
        if r < 0.4:
            return tie_product(f, R.randint(f.emin - f.p - 2, f.emin + 1))
        if r < 0.6:
            return rnd_sub(f), rnd_normal(f, -3, f.p + 3)
        et = R.randint(f.emin - f.p - 3, f.emin + 2)
        ea = R.randint(max(f.emin, et - f.emax), min(f.emax, et - f.emin))
        return rnd_normal(f, ea, ea), rnd_normal(f, et - ea, et - ea)
    a, b = rnd_value(f), rnd_value(f)
    if rbit():
        a = rnd_special(f)
    else:
        b = rnd_special(f)
    return a, b


def gen_add_pair(f, kind):
    """Operands of op0 + op1 (the caller applies the subtraction's sign)."""
    if kind == "boundary":
        # the largest finite value, or a few ulps below, plus a fraction of its ulp
        s = rbit()
        a = f.enc(s, f.emask - 1, f.mmask ^ R.getrandbits(2))
        num, den = R.choice([(1, 2), (1, 4), (3, 4), (1, 1), (3, 2), (1, 64)])
        b = f.make(s, num, f.emax - f.mbits - {1: 0, 2: 1, 4: 2, 64: 6}[den])
        return a, b
    if kind == "rand":
        return rnd_value(f), rnd_value(f)
    if kind == "moderate":
        a = rnd_normal(f, -40, 40)
        d = R.choice([0, 0, 1, -1, 2, -2]) if rbit() else R.randint(-f.p - 4, f.p + 4)
        ea = exp_of(f, a)
        return a, rnd_normal(f, ea + d, ea + d)
    if kind == "cancel":
        a = rnd_normal(f, -40, 40)
        b = near_value(f, neg(f, a), R.randint(-3, 3))
        if R.random() < 0.3:
            b = neg(f, a)  # exact zero
        return a, b
    if kind == "tie":
        # a full-precision value and half an ulp of it (or 3/2, 1/4, 3/4 ulp, or just off)
        a = rnd_normal(f, -30, 30)
        a = (a & ~f.mmask) | R.getrandbits(f.mbits) | 1 << R.randint(0, 1)
        ea = exp_of(f, a)
        ulp_e = ea - f.mbits
        num, den = R.choice([(1, 2), (1, 2), (3, 2), (1, 4), (3, 4), (5, 8)])
        shift = {2: 1, 4: 2, 8: 3}[den]
        b = f.make(rbit(), num, ulp_e - shift)
        return a, b
    if kind == "overflow":
        s = rbit()
        return rnd_normal(f, f.emax, f.emax, s), rnd_normal(f, f.emax - 2, f.emax, s)
    if kind == "underflow":
        r = R.random()
        if r < 0.5:
            return rnd_sub(f), rnd_sub(f)
        a = rnd_normal(f, f.emin, f.emin + 2)
        return a, near_value(f, neg(f, a), R.randint(-40, 40))
    a, b = rnd_value(f), rnd_value(f)
    if rbit():
        a = rnd_special(f)
    else:
        b = rnd_special(f)
    return a, b


def gen_fma3(f, op, kind):
    # the sign of the addend that the operation adds to the product (+1) or subtracts (-1)
    sub_c = op in ("fmsub", "fnmadd")
    neg_p = op in ("fnmsub", "fnmadd")
    if kind in ("rand", "special"):
        a, b = gen_mul_pair(f, kind)
        c = rnd_value(f) if kind == "rand" or rbit() else rnd_special(f)
        if kind == "special" and R.random() < 0.25:
            # infinity times zero, with a NaN or an infinity as addend
            a = f.enc(rbit(), f.emask, 0)
            b = f.enc(rbit(), 0, 0)
            if rbit():
                a, b = b, a
            c = R.choice([qnan(f), snan(f), f.enc(rbit(), f.emask, 0), rnd_value(f)])
        return a, b, c
    if kind == "moderate":
        a, b = gen_mul_pair(f, "moderate")
        ep = exp_of(f, a) + exp_of(f, b)
        d = R.randint(-f.p - 6, f.p + 6) if rbit() else R.randint(-3 * f.p, 3 * f.p)
        return a, b, rnd_normal(f, ep + d, ep + d)
    if kind == "cancel":
        a, b = gen_mul_pair(f, "moderate" if rbit() else "tie")
        pr = product_rtz(f, a, b)
        if f.is_inf(pr) or f.is_zero(pr):
            return a, b, rnd_value(f)
        # the effective sum is (+/-)p (+/-)c; pick c so that it cancels the product
        eff = pr ^ (neg_p << (f.width - 1))
        c = neg(f, eff) if not sub_c else eff
        if R.random() < 0.7:
            c = near_value(f, c, R.randint(-4, 4))
        return a, b, c
    if kind == "tie":
        a, b = tie_product(f, R.randint(-30, 30))
        r = R.random()
        ep = exp_of(f, a) + exp_of(f, b)
        if r < 0.4:
            c = f.enc(rbit(), 0, 0)
        elif r < 0.7:
            c = rnd_normal(f, ep - 3 * f.p, ep - f.p - 3)  # sticky below the tie
        else:
            m = short_odd(R.randint(1, 6))
            c = f.make(rbit(), m, ep - R.randint(0, f.p - 8)) or f.enc(0, 0, 0)
        return a, b, c
    if kind == "boundary":
        a, b = gen_mul_pair(f, "boundary")
        ep = exp_of(f, a) + exp_of(f, b)
        r = R.random()
        if r < 0.5:
            c = f.enc(rbit(), 0, 0)
        elif r < 0.8:
            c = rnd_normal(f, ep - 2 * f.p, ep - f.p) if ep - 2 * f.p >= f.emin else rnd_sub(f)
        else:
            c = f.enc(rbit(), 1, R.getrandbits(2))  # about the smallest normal
        return a, b, c
    if kind == "overflow":
        a, b = gen_mul_pair(f, "overflow")
        c = rnd_normal(f, f.emax - f.p, f.emax) if rbit() else rnd_value(f)
        return a, b, c
    # underflow
    a, b = gen_mul_pair(f, "underflow")
    r = R.random()
    if r < 0.3:
        c = f.enc(rbit(), 0, 0)
    elif r < 0.6:
        c = rnd_sub(f)
    else:
        pr = product_rtz(f, a, b)
        eff = pr ^ (neg_p << (f.width - 1))
        c = neg(f, eff) if not sub_c else eff
        c = near_value(f, c, R.randint(-2 ** (f.mbits // 2), 2 ** (f.mbits // 2)))
    return a, b, c


def gen_div_pair(f, kind):
    if kind == "boundary":
        return boundary_div(f)
    if kind == "rand":
        return rnd_value(f), rnd_value(f)
    if kind == "moderate":
        return rnd_normal(f, -40, 40), rnd_normal(f, -40, 40)
    if kind == "exact":
        # a = b * short, so the quotient is exact (or, in the subnormal range, a tie)
        b = rnd_normal(f, -20, 20)
        m = short_odd(R.randint(1, 8))
        q = f.make(rbit(), m, R.randint(-10, 10))
        pr, _ = call(0, sf.f32_mul if f is FS else sf.f64_mul, to_sf(f, b), to_sf(f, q))
        return from_sf(pr), b
    if kind == "overflow":
        et = R.randint(f.emax - 1, f.emax + 2)
        ea = R.randint(max(f.emin, et + f.emin), f.emax)
        return rnd_normal(f, ea, ea), rnd_normal(f, ea - et, ea - et)
    if kind in ("underflow", "tie"):
        r = 0.0 if kind == "tie" else R.random()
        if r < 0.5:
            # a subnormal or small value divided by a power of two: ties at the
            # subnormal rounding point when the bits shifted out are 10..0
            k = R.randint(1, 4)
            a = rnd_sub(f) if rbit() else rnd_normal(f, f.emin, f.emin + 3)
            if kind == "tie" or rbit():
                a = (a & ~((1 << k) - 1)) | (1 << (k - 1))
            return a, f.enc(rbit(), f.bias + k, 0)
        et = R.randint(f.emin - f.p - 3, f.emin + 1)
        ea = R.randint(max(f.emin, et + f.emin), min(f.emax, et + f.emax))
        return rnd_normal(f, ea, ea), rnd_normal(f, ea - et, ea - et)
    return gen_mul_pair(f, "special")


def gen_sqrt(f, kind):
    if kind == "rand":
        return rnd_value(f)
    if kind == "moderate":
        return rnd_normal(f, f.emin, f.emax, 0)
    if kind in ("exact", "tie", "boundary"):
        m = short_odd(R.randint(1, f.p // 2))
        return f.make(0, m * m, 2 * R.randint(-40, 40)) or f.enc(0, f.bias, 0)
    if kind == "underflow":
        return rnd_sub(f, 0) if rbit() else rnd_normal(f, f.emin, f.emin + 3, 0)
    if kind == "overflow":
        return rnd_normal(f, f.emax - 2, f.emax, 0)
    return rnd_special(f) if rbit() else rnd_normal(f, -20, 20, 1)


# -----------------------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------------------
class Stats:
    def __init__(self):
        self.count = {}
        self.cov = {}

    def add(self, key, cls):
        self.count[key] = self.count.get(key, 0) + 1
        if cls:
            c = self.cov.setdefault(key, {})
            for k in cls:
                c[k] = c.get(k, 0) + 1


STATS = Stats()


def round_class(f, v, int_target=False):
    """Rounding situation of exact value v rounded to format f (or to an integer)."""
    if v == 0:
        return ("exact", "zero")
    a = abs(v)
    if int_target:
        q = Fraction(1)
        rng = "int"
    else:
        e = a.numerator.bit_length() - a.denominator.bit_length()
        if Fraction(2) ** e > a:
            e -= 1
        if e > f.emax:
            return ("ovf",)
        rng = "norm" if e >= f.emin else "sub"
        e = max(e, f.emin)
        q = Fraction(2) ** (e - f.mbits)
    r = a / q
    fr = r - (r.numerator // r.denominator)
    pos = "exact" if fr == 0 else "lt" if fr < Fraction(1, 2) else "half" if fr == Fraction(1, 2) \
        else "gt"
    out = (pos, rng)
    ip = r.numerator // r.denominator
    if fr and rng == "sub" and ip == (1 << f.mbits) - 1:
        out = out + ("tiny_bnd",)  # below the smallest normal by less than an ulp
    if fr and rng == "norm" and e == f.emax and ip == (1 << f.p) - 1:
        out = out + ("ovf_bnd",)  # above the largest finite by less than an ulp
    if rng == "sub" and fr:
        out = out + ("sub_inexact",)
    return out


def canon(f, x):
    return f.canon if f.is_nan(x) else x


def fp_arith(f, op, a, b, c, rm):
    """One lane of an FMA, divide or square-root operation: (result, flags, exact class)."""
    S = f is FS
    A, B, C = to_sf(f, a), to_sf(f, b), to_sf(f, c)
    nA, nC = to_sf(f, neg(f, a)), to_sf(f, neg(f, c))
    mul_add = sf.f32_mul_add if S else sf.f64_mul_add
    if op == "fmadd":
        r, fl = call(rm, mul_add, A, B, C)
    elif op == "fmsub":
        r, fl = call(rm, mul_add, A, B, nC)
    elif op == "fnmsub":
        r, fl = call(rm, mul_add, nA, B, C)
    elif op == "fnmadd":
        r, fl = call(rm, mul_add, nA, B, nC)
    elif op == "add":
        r, fl = call(rm, sf.f32_add if S else sf.f64_add, A, B)
    elif op == "sub":
        r, fl = call(rm, sf.f32_sub if S else sf.f64_sub, A, B)
    elif op == "mul":
        r, fl = call(rm, sf.f32_mul if S else sf.f64_mul, A, B)
    elif op == "div":
        r, fl = call(rm, sf.f32_div if S else sf.f64_div, A, B)
    else:
        r, fl = call(rm, sf.f32_sqrt if S else sf.f64_sqrt, A)
    res = canon(f, from_sf(r))
    # exact value for the coverage table
    cls = None
    ops_in = {"fmadd": (a, b, c), "fmsub": (a, b, c), "fnmsub": (a, b, c), "fnmadd": (a, b, c),
              "add": (a, b), "sub": (a, b), "mul": (a, b), "div": (a, b), "sqrt": (a,)}[op]
    if all(not (f.is_nan(x) or f.is_inf(x)) for x in ops_in):
        va, vb, vc = f.value(a), f.value(b), f.value(c)
        v = None
        if op == "fmadd":
            v = va * vb + vc
        elif op == "fmsub":
            v = va * vb - vc
        elif op == "fnmsub":
            v = -va * vb + vc
        elif op == "fnmadd":
            v = -va * vb - vc
        elif op == "add":
            v = va + vb
        elif op == "sub":
            v = va - vb
        elif op == "mul":
            v = va * vb
        elif op == "div" and vb != 0:
            v = va / vb
        if v is not None:
            cls = round_class(f, v)
    return res, fl, cls


def special_divsqrt(f, op, a, b):
    xs = (a, b) if op == "div" else (a,)
    if any(f.is_nan(x) or f.is_inf(x) or f.is_zero(x) for x in xs):
        return True
    return op == "sqrt" and (a >> (f.width - 1)) == 1


def classify(f, x):
    s, e, m = f.dec(x)
    if e == f.emask:
        if m == 0:
            return 0 if s else 7
        return 8 if f.is_snan(x) else 9
    if e == 0:
        if m == 0:
            return 3 if s else 4
        return 2 if s else 5
    return 1 if s else 6


def fp_lt_total(f, a, b):
    """a < b for non-NaN operands, with -0 < +0."""
    va, vb = f.value(a), f.value(b)
    if va == vb:
        return (a >> (f.width - 1)) > (b >> (f.width - 1))
    return va < vb


def noncomp(f, op, a, b):
    sb = 1 << (f.width - 1)
    if op == "sgnj":
        return (a & ~sb) | (b & sb), 0
    if op == "sgnjn":
        return (a & ~sb) | (~b & sb), 0
    if op == "sgnjx":
        return a ^ (b & sb), 0
    if op in ("min", "max"):
        fl = 16 if f.is_snan(a) or f.is_snan(b) else 0
        if f.is_nan(a) and f.is_nan(b):
            return f.canon, fl
        if f.is_nan(a):
            return b, fl
        if f.is_nan(b):
            return a, fl
        lt = fp_lt_total(f, a, b)
        if op == "min":
            return (a if lt else b), fl
        return (b if lt else a), fl
    raise ValueError(op)


def sext32(x):
    x &= 0xFFFFFFFF
    return x | (0xFFFFFFFF00000000 if x >> 31 else 0)


def compare(f, op, a, b, rm):
    S = f is FS
    fn = {"feq": sf.f32_eq if S else sf.f64_eq, "flt": sf.f32_lt if S else sf.f64_lt,
          "fle": sf.f32_le if S else sf.f64_le}[op]
    r, fl = call(rm, fn, to_sf(f, a), to_sf(f, b))
    return int(bool(r)), fl


def f2i(f, a, uns, rm):
    S = f is FS
    if uns:
        fn = sf.f32_to_ui32 if S else sf.f64_to_ui32
    else:
        fn = sf.f32_to_i32 if S else sf.f64_to_i32
    sf.set_exception_flags(0)
    r = fn(to_sf(f, a), SF_RM[rm], True)
    fl = int(sf.get_exception_flags())
    got = r.to_int() & 0xFFFFFFFF
    # RISC-V table for invalid conversions
    hi = 0xFFFFFFFF if uns else 0x7FFFFFFF
    lo = 0 if uns else 0x80000000
    cls = None
    want = None
    if f.is_nan(a):
        want = hi
    elif f.is_inf(a):
        want = lo if a >> (f.width - 1) else hi
    else:
        v = f.value(a)
        cls = round_class(f, v, int_target=True)
        # the value rounded to an integer in this mode
        fl_v = v.numerator // v.denominator
        fr = v - fl_v
        if fr == 0:
            iv = fl_v
        elif rm == 1:
            iv = fl_v if v > 0 else fl_v + 1
        elif rm == 2:
            iv = fl_v
        elif rm == 3:
            iv = fl_v + 1
        elif fr != Fraction(1, 2):
            iv = fl_v + (1 if fr > Fraction(1, 2) else 0)
        elif rm == 0:
            iv = fl_v + (fl_v & 1)
        else:
            iv = fl_v + (1 if v > 0 else 0)
        imin, imax = (0, 2 ** 32 - 1) if uns else (-2 ** 31, 2 ** 31 - 1)
        if iv > imax:
            want = hi
        elif iv < imin:
            want = lo
        else:
            if (iv & 0xFFFFFFFF) != got or fl != (1 if fr else 0):
                raise SystemExit(f"f2i reference disagreement: {a:#x} rm {rm} uns {uns}")
    if want is not None:
        if got != want or fl != 16:
            print(f"note: SoftFloat f2i {a:#x} gave {got:#x}/{fl}, RISC-V table {want:#x}/16")
        got, fl = want, 16
    return sext32(got), fl, cls


def i2f(f, x, uns, rm):
    S = f is FS
    if uns:
        fn = sf.ui32_to_f32 if S else sf.ui32_to_f64
        arg = sf.UInt32.from_int(x)
        v = Fraction(x)
    else:
        fn = sf.i32_to_f32 if S else sf.i32_to_f64
        sx = x - (1 << 32) if x >> 31 else x
        arg = sf.Int32.from_int(sx)
        v = Fraction(sx)
    r, fl = call(rm, fn, arg)
    return from_sf(r), fl, round_class(f, v)


def f2f(src, dst, a, rm):
    fn = sf.f32_to_f64 if src is FS else sf.f64_to_f32
    r, fl = call(rm, fn, to_sf(src, a))
    cls = None
    if not (src.is_nan(a) or src.is_inf(a)):
        cls = round_class(dst, src.value(a))
    return canon(dst, from_sf(r)), fl, cls


# -----------------------------------------------------------------------------------------
# Vector lines
# -----------------------------------------------------------------------------------------
def line(op, fmt, dst, uns, rm, a, b, c, res, fl, kind=0):
    return f"{OP[op]:x} {fmt:x} {dst:x} {uns:x} {rm:x} {a:x} {b:x} {c:x} {res:x} {fl:x} {kind:x}\n"


FMA_OPS = ["fmadd", "fmsub", "fnmsub", "fnmadd", "add", "sub", "mul"]
FMA_KINDS = ["rand", "moderate", "cancel", "tie", "overflow", "underflow", "special",
             "boundary"]
MUL_KINDS = ["rand", "moderate", "tie", "overflow", "underflow", "special", "boundary"]
DIV_KINDS = ["rand", "moderate", "exact", "overflow", "underflow", "tie", "special",
             "boundary"]


def arith_operands(f, op, kind):
    if op in ("fmadd", "fmsub", "fnmsub", "fnmadd"):
        return gen_fma3(f, op, kind)
    if op in ("add", "sub"):
        a, b = gen_add_pair(f, kind)
        if op == "sub":
            b = neg(f, b)
        return a, b, 0
    if op == "mul":
        a, b = gen_mul_pair(f, "moderate" if kind == "cancel" else kind)
        return a, b, 0
    if op == "div":
        a, b = gen_div_pair(f, kind)
        return a, b, 0
    return gen_sqrt(f, kind), 0, 0


def arith_vectors(fmt, ops, kinds_of, n_per):
    n_per *= SCALE
    out = []
    for op in ops:
        kinds = kinds_of(op)
        for rm in RMS:
            for i in range(n_per):
                kind = kinds[i % len(kinds)]
                if fmt == FMT_VS:
                    lanes = []
                    for ln in range(2):
                        k = kind if ln == 0 or rbit() else R.choice(kinds)
                        lanes.append(arith_operands(FS, op, k))
                    res = [fp_arith(FS, op, *ops3, rm) for ops3 in lanes]
                    a = lanes[1][0] << 32 | lanes[0][0]
                    b = lanes[1][1] << 32 | lanes[0][1]
                    c = lanes[1][2] << 32 | lanes[0][2]
                    r = res[1][0] << 32 | res[0][0]
                    fl = res[0][1] | res[1][1]
                    for x in res:
                        STATS.add((op, "vs", rm), x[2])
                    spec = op in ("div", "sqrt") and all(
                        special_divsqrt(FS, op, l[0], l[1]) for l in lanes)
                else:
                    f = FMTS[fmt]
                    a, b, c = arith_operands(f, op, kind)
                    r, fl, cls = fp_arith(f, op, a, b, c, rm)
                    STATS.add((op, FMT_NAME[fmt], rm), cls)
                    spec = op in ("div", "sqrt") and special_divsqrt(f, op, a, b)
                out.append(line(op, fmt, fmt, 0, rm, a, b, c, r, fl, int(spec)))
    return out


def pair_for_compare(f):
    r = R.random()
    a = rnd_value(f)
    if r < 0.25:
        return a, a
    if r < 0.35:
        return a, neg(f, a)
    if r < 0.5:
        if f.is_nan(a) or f.is_inf(a):
            return a, rnd_value(f)
        return a, near_value(f, a, R.randint(-2, 2))
    if r < 0.6:
        return f.enc(rbit(), 0, 0), f.enc(rbit(), 0, 0)
    if r < 0.7:
        return R.choice([qnan(f), snan(f)]), R.choice([qnan(f), snan(f), rnd_value(f)])
    return a, rnd_value(f)


def noncomp_vectors(fmt, n_per, with_cmp):
    n_per *= SCALE
    out = []
    ops = ["sgnj", "sgnjn", "sgnjx", "min", "max"]
    if with_cmp:
        ops += ["feq", "flt", "fle", "class"]
    for op in ops:
        for i in range(n_per):
            rm = R.choice(RMS)
            if fmt == FMT_VS:
                pr = [pair_for_compare(FS) for _ in range(2)]
                rs = [noncomp(FS, op, *p) for p in pr]
                a = pr[1][0] << 32 | pr[0][0]
                b = pr[1][1] << 32 | pr[0][1]
                r = rs[1][0] << 32 | rs[0][0]
                fl = rs[0][1] | rs[1][1]
                STATS.add((op, "vs", "-"), None)
                out.append(line(op, fmt, fmt, 0, rm, a, b, 0, r, fl))
                continue
            f = FMTS[fmt]
            a, b = pair_for_compare(f)
            if op == "class":
                if i < 40:
                    # every class at least four times, both signs
                    cl = i % 10
                    a = [f.enc(1, f.emask, 0), rnd_normal(f, f.emin, f.emax, 1), rnd_sub(f, 1),
                         f.enc(1, 0, 0), f.enc(0, 0, 0), rnd_sub(f, 0),
                         rnd_normal(f, f.emin, f.emax, 0), f.enc(0, f.emask, 0), snan(f),
                         qnan(f)][cl]
                r, fl, b = 1 << classify(f, a), 0, 0
            elif op in ("feq", "flt", "fle"):
                r, fl = compare(f, op, a, b, rm)
            else:
                r, fl = noncomp(f, op, a, b)
            STATS.add((op, FMT_NAME[fmt], "-"), None)
            out.append(line(op, fmt, fmt, 0, rm, a, b, 0, r, fl))
    return out


def f2i_operand(f, uns):
    r = R.random()
    if r < 0.1:
        return rnd_special(f)
    if r < 0.2:
        return rnd_value(f)
    # near integers, halves and the range limits
    base = R.choice([0, 0, 1, 2, 3, 10, 2 ** 15, 2 ** 23, 2 ** 24, 2 ** 30, 2 ** 31,
                     2 ** 31 - 1, 2 ** 32, 2 ** 32 - 1, R.getrandbits(R.randint(1, 33))])
    frac = R.choice([Fraction(0), Fraction(1, 2), Fraction(1, 4), Fraction(3, 4),
                     Fraction(-1, 2), Fraction(-1, 4), Fraction(R.getrandbits(20), 2 ** 20)])
    v = Fraction(base) + frac
    if R.random() < (0.25 if uns else 0.5):
        v = -v
    d = FD.make(0 if v >= 0 else 1, abs(v.numerator), -(v.denominator.bit_length() - 1))
    if d is None:
        d = FD.enc(0, FD.bias, 0)
    if f is FD:
        return d
    r, _ = call(R.choice(RMS), sf.f64_to_f32, to_sf(FD, d))
    return from_sf(r)


def i2f_operand(f):
    r = R.random()
    if r < 0.1:
        return R.choice([0, 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x80000001, 0xFFFFFF80])
    n = R.randint(1, 32)
    x = R.getrandbits(n) | (1 << (n - 1))
    if r < 0.5 and n > f.p:
        # ties and near ties at the rounding point
        k = n - f.p
        x = (x >> k) << k
        x |= R.choice([1 << (k - 1), (1 << (k - 1)) + 1, (1 << (k - 1)) - 1 if k > 1 else 0])
    if R.random() < 0.4:
        x = (-x) & 0xFFFFFFFF
    return x & 0xFFFFFFFF


def f2f_operand_d():
    r = R.random()
    if r < 0.1:
        # within an FP32 ulp below the smallest FP32 normal or above the largest finite
        e = FS.emin - 1 if rbit() else FS.emax
        top = ((1 << FS.mbits) - 1) << (FD.mbits - FS.mbits)
        return FD.enc(rbit(), e + FD.bias, top | R.getrandbits(FD.mbits - FS.mbits))
    r = R.random()
    if r < 0.12:
        return rnd_special(FD)
    if r < 0.3:
        return rnd_normal(FD, FS.emin - FS.p - 3, FS.emin + 1)  # FP32 subnormal range
    if r < 0.45:
        return rnd_normal(FD, FS.emax - 1, FS.emax + 1)  # FP32 overflow boundary
    if r < 0.6:
        # ties: 30 low fraction bits 100..0 (the FP32 round bit alone) or near it
        x = rnd_normal(FD, -30, 30)
        t = R.choice([1 << 28, (1 << 28) + 1, (1 << 28) - 1, 0])
        return (x & ~((1 << 29) - 1)) | t
    if r < 0.7:
        return rnd_value(FD)
    return rnd_normal(FD, FS.emin, FS.emax)


def conv_vectors(fmt, n_per, with_f2f):
    n_per *= SCALE
    out = []
    f = FMTS[fmt]
    for uns in (0, 1):
        for rm in RMS:
            for _ in range(n_per):
                a = f2i_operand(f, uns)
                r, fl, cls = f2i(f, a, uns, rm)
                STATS.add(("f2i" + "u" * uns, FMT_NAME[fmt], rm), cls)
                out.append(line("f2i", fmt, fmt, uns, rm, a, 0, 0, r, fl))
            for _ in range(n_per):
                x = i2f_operand(f)
                r, fl, cls = i2f(f, x, uns, rm)
                STATS.add(("i2f" + "u" * uns, FMT_NAME[fmt], rm), cls)
                out.append(line("i2f", fmt, fmt, uns, rm, x, 0, 0, r, fl))
    if with_f2f:
        for rm in RMS:
            for _ in range(n_per):
                a = rnd_value(FS)
                r, fl, cls = f2f(FS, FD, a, rm)
                STATS.add(("f2f_s2d", "s", rm), cls)
                out.append(line("f2f", FMT_S, FMT_D, 0, rm, a, 0, 0, r, fl))
            for _ in range(2 * n_per):
                a = f2f_operand_d()
                r, fl, cls = f2f(FD, FS, a, rm)
                STATS.add(("f2f_d2s", "d", rm), cls)
                out.append(line("f2f", FMT_D, FMT_S, 0, rm, a, 0, 0, r, fl))
    return out


def self_check():
    """SoftFloat's specialization must be RISC-V's."""
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    r, fl = call(0, sf.f32_add, to_sf(FS, 0x7F800001), to_sf(FS, 0x3F800000))
    assert from_sf(r) == FS.canon and fl == 16, "SoftFloat is not the RISC-V specialization"
    r, fl = call(0, sf.f64_to_f32, to_sf(FD, 0x7FF8000000000123))
    assert from_sf(r) == FS.canon and fl == 0


def write(name, lines):
    R.shuffle(lines)
    path = os.path.join(OUT, name)
    with open(path, "w") as f:
        f.writelines(lines)
    size = os.path.getsize(path)
    print(f"{name}: {len(lines)} vectors, {size} bytes")
    if MAX_FILE and size > MAX_FILE:
        raise SystemExit(f"{name} exceeds 1 MB")


FULL = ["exact", "lt", "half", "gt", "sub_inexact", "ovf", "tiny_bnd", "ovf_bnd"]
# a sum of two representable values below the normal range is exact
ADD = ["exact", "lt", "half", "gt", "ovf", "ovf_bnd"]
NEED = {"fmadd": FULL, "fmsub": FULL, "fnmsub": FULL, "fnmadd": FULL,
        "mul": FULL, "f2f_d2s": FULL, "div": FULL[:7], "add": ADD,
        "sub": ADD, "sqrt": [], "f2f_s2d": ["exact"]}


def coverage_report():
    missing = []
    print("\ncoverage of rounding paths (exact/lt/half/gt = position of the exact value "
          "relative to the rounding point; sub = inexact subnormal result; ovf = overflow;\n"
          "tiny_bnd, ovf_bnd: within an ulp below the smallest normal or above the largest "
          "finite)")
    for key in sorted(STATS.count, key=lambda k: (k[0], k[1], str(k[2]))):
        c = STATS.cov.get(key, {})
        op, fmt, rm = key
        rmn = RM_NAME[rm] if isinstance(rm, int) else rm
        print(f"  {op:8s} {fmt:2s} {rmn:3s} n={STATS.count[key]:5d} exact={c.get('exact', 0):4d} "
              f"lt={c.get('lt', 0):4d} half={c.get('half', 0):4d} gt={c.get('gt', 0):4d} "
              f"sub={c.get('sub_inexact', 0):4d} ovf={c.get('ovf', 0):4d} "
              f"tiny_bnd={c.get('tiny_bnd', 0):3d} ovf_bnd={c.get('ovf_bnd', 0):3d}")
        if rm == "-":
            continue
        need = NEED.get(op, ["exact", "lt", "half", "gt"])
        if op.startswith("i2f") and fmt == "d":
            need = ["exact"]
        for n in need:
            if not c.get(n):
                missing.append(f"{op} {fmt} {rmn}: no {n}")
    if missing:
        print("\n".join(missing))
        raise SystemExit("rounding paths missing")


def main():
    global OUT, SCALE, MAX_FILE
    ap = argparse.ArgumentParser(description="FPU bench vectors from softfloatpy")
    ap.add_argument("--seed", type=int, default=SEED)
    ap.add_argument("--scale", type=int, default=1)
    ap.add_argument("--out", default=OUT)
    args = ap.parse_args()
    R.seed(args.seed)
    OUT = args.out
    SCALE = args.scale
    if args.scale != 1:
        MAX_FILE = None
    self_check()
    os.makedirs(OUT, exist_ok=True)
    fma_kinds = lambda op: MUL_KINDS if op == "mul" else FMA_KINDS
    div_kinds = lambda op: DIV_KINDS
    for fmt, n in ((FMT_S, 280), (FMT_D, 240), (FMT_VS, 200)):
        write(f"fma_{FMT_NAME[fmt]}.vec", arith_vectors(fmt, FMA_OPS, fma_kinds, n))
    for fmt, n in ((FMT_S, 150), (FMT_D, 100), (FMT_VS, 100)):
        write(f"divsqrt_{FMT_NAME[fmt]}.vec", arith_vectors(fmt, ["div", "sqrt"], div_kinds, n))
    write("noncomp_s.vec", noncomp_vectors(FMT_S, 500, True))
    write("noncomp_d.vec", noncomp_vectors(FMT_D, 500, True))
    write("noncomp_vs.vec", noncomp_vectors(FMT_VS, 500, False))
    write("conv_s.vec", conv_vectors(FMT_S, 250, False))
    write("conv_d.vec", conv_vectors(FMT_D, 200, True))
    coverage_report()
    total = sum(STATS.count.values())
    print(f"\n{total} lane results in all")


if __name__ == "__main__":
    sys.exit(main())
