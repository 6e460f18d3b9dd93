#!/usr/bin/env python3
"""Writes the FP subsystem bench's programs with expected results (softfloatpy).

  python3 gen.py <out-dir> [--flen 64|32]      (dv/run.py calls it with the build folder)

For each seed in SEEDS a file prog_<seed>.txt: a random program of offloads as the integer
core would send them (instruction word, op_a, int_result), with RAW and WAW dependencies
through recently written registers, FP loads and stores, FP CSR accesses in every form,
NaN-boxing cases, stream phases (nj_ssr set; ft0.. read streams, the last stream written),
FREP loops (outer and inner, staggered), and aborts in the middle of traffic (software
write of nj_fpstat, a stream element with err, an FP load error, the debug abort level).
The expected values come from an instruction-level model written here from the RISC-V F and
D extensions, the FP subsystem chapter and the custom instruction chapter; every arithmetic
result and flag is computed by softfloatpy (Berkeley SoftFloat), all five rounding modes.
Six directed programs: prog_dot.txt (the dot product of the performance target),
prog_ldu.txt (FP loads, each followed at once by an addition of its destination, for the
load-to-use latency), prog_frep_cut.txt (debug aborts while an FREP body is being
captured, in the first or the second loop record, with every captured count: the rest of
the body is offloaded after the abort and discarded, what follows executes),
prog_frep_req.txt (the same aborts, and aborts that find an frep waiting in the queue,
followed by the core's abort request cutting that body short: the request and the body
words before it are discarded, the rest of the body offloaded after the request executes
as ordinary instructions), prog_s1_busy.txt (write-stream destinations ready in S0 behind
an operation that waits in S1 for the divider) and prog_stagger.txt (FREP staggering of
every body format, with the issue trace's words).

Lines (hexadecimal numbers):
  I instr op_a int_result   offload        G maxgap   random gap before offloads
  Q                         wait for fpss_idle_o and every credit back
  D n                       wait n cycles, then raise dbg_abort_i for one cycle
  B v                       bus_err_o must be v (after Q)
  S rd data discard         sync response, in order (data ignored when discard)
  F rd data                 FP register write (write trace), in order per register
  M waddr data err          TCDM word before the run (err: uncorrectable)
  E waddr data              TCDM word after the run
  R stream phase data err hold   read stream element (hold: presented only after P)
  P stream                  release the held element of a stream
  X stream data             write stream element, in order
  W instr                   issue trace word, in order (when a program has W lines, every
                            issued instruction has one)
  C n                       FP loads and stores completed (caq_pop_o pulses) after the last
                            reset
  Z n phase                 after n cycles, reset under traffic; the expectations written
                            before this line are dropped, the stream phase becomes phase
"""
import argparse
import os
import random

import softfloatpy as sf

SEEDS = [1, 2, 3, 4, 5, 6, 7, 8]
NO_STREAMS = {7, 8}  # programs without stream phases or stream aborts
RESETS = {5, 6, 8}  # programs with a reset in the middle of traffic
BASE = 0x1000_0000
RM = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
      sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]
NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1
CSR_FFLAGS, CSR_FRM, CSR_FCSR, CSR_SSR, CSR_FPSTAT = 0x001, 0x002, 0x003, 0x7C0, 0x7C1


class Fmt:
    def __init__(self, e, m):
        self.e, self.m, self.w = e, m, 1 + e + m
        self.emask = (1 << e) - 1
        self.canon = (self.emask << m) | (1 << (m - 1))
        self.bias = (1 << (e - 1)) - 1

    def sign(self, x):
        return x >> (self.w - 1)

    def exp(self, x):
        return (x >> self.m) & self.emask

    def man(self, x):
        return x & ((1 << self.m) - 1)

    def nan(self, x):
        return self.exp(x) == self.emask and self.man(x) != 0

    def snan(self, x):
        return self.nan(x) and not (x >> (self.m - 1)) & 1

    def zero(self, x):
        return x & ((1 << (self.w - 1)) - 1) == 0

    def sf(self, x):
        if self.w == 32:
            return sf.Float32.from_bytes(x.to_bytes(4, "big"))
        return sf.Float64.from_bytes(x.to_bytes(8, "big"))


FS, FD = Fmt(8, 23), Fmt(11, 52)


def bits(v):
    return int.from_bytes(v.to_bytes(), "big")


def call(rm, fn, *args):
    sf.set_rounding_mode(RM[rm])
    sf.set_exception_flags(0)
    r = fn(*args)
    return r, int(sf.get_exception_flags())


class Gen:
    def __init__(self, seed, flen):
        self.r = random.Random(seed * 7919 + flen)
        self.flen = flen
        self.nstr = 3 if flen == 64 else 2
        self.repbuf = 16 if flen == 64 else 4
        self.out = []
        self.regs = [self.rand_val(FD if flen == 64 else FS) for _ in range(32)]
        self.kind = ["x"] * 32  # unknown at start: the bench does not preset the RF
        self.written = [False] * 32
        self.recent = []
        self.frm = 0
        self.fflags = 0
        self.ssr = 0
        self.aborted = 0
        self.cause = 0
        self.phase = 0
        self.mem = {}
        self.mem_err = set()
        self.caq = 0
        self.rs_q = [[] for _ in range(self.nstr)]  # elements still to pop in this phase
        self.discarding = False
        self.ird = 0
        self.streams = True
        self.seg = 0
        self.stored = set()
        self.unknown = set()
        self.issue_words = False  # W lines: the issue trace's words (directed programs)
        self.in_frep = False

    def int_rd(self, zero_ok=True):
        # integer destinations rotate, so integer results in flight never share a tag
        if zero_ok and self.r.random() < 0.1:
            return 0
        self.ird = self.ird % 31 + 1
        return self.ird

    # ------------------------------------------------------------------ values
    def rand_val(self, f):
        r = self.r.random()
        s = self.r.getrandbits(1)
        if r < 0.6:
            e = max(1, min(f.emask - 1, f.bias + self.r.randint(-12, 12)))
            return (s << (f.w - 1)) | (e << f.m) | self.r.getrandbits(f.m)
        if r < 0.68:
            e = self.r.choice([1, 2, f.emask - 2, f.emask - 1])
            return (s << (f.w - 1)) | (e << f.m) | self.r.getrandbits(f.m)
        if r < 0.76:
            return (s << (f.w - 1)) | (self.r.getrandbits(f.m) or 1)
        if r < 0.84:
            return s << (f.w - 1)
        if r < 0.9:
            return (s << (f.w - 1)) | (f.emask << f.m)
        if r < 0.95:
            return (s << (f.w - 1)) | (f.emask << f.m) | (1 << (f.m - 1)) | self.r.getrandbits(
                f.m - 1)
        return (s << (f.w - 1)) | (f.emask << f.m) | (self.r.getrandbits(f.m - 1) or 1)

    def box(self, v):
        return (0xFFFF_FFFF << 32) | v if self.flen == 64 else v

    def unbox(self, v):
        if self.flen == 32:
            return v
        return v & 0xFFFF_FFFF if v >> 32 == 0xFFFF_FFFF else FS.canon

    # ------------------------------------------------------------------ output
    def emit(self, s):
        self.out.append(s)

    def offload(self, instr, op_a=0, int_result=0):
        self.emit(f"I {instr:08x} {op_a & 0xFFFFFFFF:08x} {int_result}")
        if self.issue_words and not self.in_frep:
            self.emit(f"W {instr:08x}")

    def sync(self, rd, data):
        if rd:
            self.emit(f"S {rd:x} {data & 0xFFFFFFFF:08x} 0")

    def wr_reg(self, rd, v, kind):
        if self.ssr and rd < self.nstr:
            self.emit(f"X {rd:x} {v:016x}")
            return
        self.regs[rd] = v
        self.kind[rd] = kind
        self.written[rd] = True
        self.emit(f"F {rd:x} {v:016x}")
        self.recent = ([rd] + [x for x in self.recent if x != rd])[:4]

    def src(self, reg, f):
        """Value of a source register for format f; pops a stream when enabled."""
        if self.ssr and reg < self.nstr:
            v = self.rs_q[reg].pop(0)
        else:
            v = self.regs[reg]
        if f is FS:
            return self.unbox(v)
        return v

    # ------------------------------------------------------------------ register choice
    def pick_dst(self):
        lo = self.nstr if self.ssr else 0
        if self.recent and self.r.random() < 0.3:
            c = [x for x in self.recent if x >= lo]
            if c:
                return self.r.choice(c)
        return self.r.randint(lo, 31)

    def pick_src(self, f, allow_stream=True):
        lo = self.nstr if self.ssr else 0
        want = "s" if f is FS else "d"
        if self.flen == 32:
            want = "s"
        if self.recent and self.r.random() < 0.5:
            c = [x for x in self.recent if x >= lo and (self.kind[x] == want or
                                                         self.r.random() < 0.1)]
            if c:
                return self.r.choice(c)
        c = [x for x in range(lo, 32) if self.kind[x] == want and x >= (
            self.nstr if self.ssr else 0)]
        if c and self.r.random() < 0.92:
            return self.r.choice(c)
        c = [x for x in range(lo, 32) if self.written[x] and x >= (self.nstr if self.ssr else 0)]
        return self.r.choice(c) if c else 31

    def rm(self):
        if self.r.random() < 0.3:
            return 7
        return self.r.randint(0, 4)

    def res_rm(self, rm):
        return self.frm if rm == 7 else rm

    # ------------------------------------------------------------------ encodings
    @staticmethod
    def op_fp(funct7, rs2, rs1, rm, rd):
        return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | 0x53

    @staticmethod
    def r4(opc, rs3, fmt, rs2, rs1, rm, rd):
        return (rs3 << 27) | (fmt << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | opc

    # ------------------------------------------------------------------ instructions
    def canon(self, f, v):
        return f.canon if f.nan(v) else v

    def result(self, f, rd, v):
        v = self.canon(f, v)
        self.wr_reg(rd, self.box(v) if f is FS else v, "s" if f is FS else "d")

    def fmt(self):
        return FS if self.flen == 32 or self.r.random() < 0.5 else FD

    def arith(self, f=None, ops=None, rd=None, srcs=None, rm=None):
        f = f or self.fmt()
        fb = 0 if f is FS else 1
        op = self.r.choice(ops or ["add", "sub", "mul", "add", "mul", "fmadd", "fmsub",
                                   "fnmsub", "fnmadd", "fmadd", "div", "sqrt"])
        if op in ("div", "sqrt") and self.r.random() < 0.6 and ops is None:
            op = "fmadd"
        rm = self.rm() if rm is None else rm
        rd = self.pick_dst() if rd is None else rd
        n = 3 if op.startswith("f") else (1 if op == "sqrt" else 2)
        rs = srcs or [self.pick_src(f) for _ in range(n)]
        rs = (rs + [0, 0])[:3]
        if op in ("add", "sub", "mul", "div"):
            f5 = {"add": 0, "sub": 1, "mul": 2, "div": 3}[op]
            ins = self.op_fp((f5 << 2) | fb, rs[1], rs[0], rm, rd)
        elif op == "sqrt":
            ins = self.op_fp((0b01011 << 2) | fb, 0, rs[0], rm, rd)
        else:
            opc = {"fmadd": 0x43, "fmsub": 0x47, "fnmsub": 0x4B, "fnmadd": 0x4F}[op]
            ins = self.r4(opc, rs[2], fb, rs[1], rs[0], rm, rd)
        self.offload(ins)
        if self.discarding:
            return ins
        a = self.src(rs[0], f)
        b = self.src(rs[1], f) if n >= 2 else 0
        c = self.src(rs[2], f) if n >= 3 else 0
        A, B, C = f.sf(a), f.sf(b), f.sf(c)
        rmode = self.res_rm(rm)
        p = "f32_" if f is FS else "f64_"
        g = getattr(sf, p + "mul_add")
        if op == "add":
            v, fl = call(rmode, getattr(sf, p + "add"), A, B)
        elif op == "sub":
            v, fl = call(rmode, getattr(sf, p + "sub"), A, B)
        elif op == "mul":
            v, fl = call(rmode, getattr(sf, p + "mul"), A, B)
        elif op == "div":
            v, fl = call(rmode, getattr(sf, p + "div"), A, B)
        elif op == "sqrt":
            v, fl = call(rmode, getattr(sf, p + "sqrt"), A)
        else:
            sgn = 1 << (f.w - 1)
            na = f.sf(a ^ sgn)
            nc = f.sf(c ^ sgn)
            if op == "fmadd":
                v, fl = call(rmode, g, A, B, C)
            elif op == "fmsub":
                v, fl = call(rmode, g, A, B, nc)
            elif op == "fnmsub":
                v, fl = call(rmode, g, na, B, C)
            else:
                v, fl = call(rmode, g, na, B, nc)
        self.fflags |= fl
        self.result(f, rd, bits(v))
        return ins

    def noncomp(self):
        f = self.fmt()
        fb = 0 if f is FS else 1
        op = self.r.choice(["sgnj", "sgnjn", "sgnjx", "min", "max"])
        rd = self.pick_dst()
        rs = [self.pick_src(f), self.pick_src(f)]
        f5, rmf = {"sgnj": (4, 0), "sgnjn": (4, 1), "sgnjx": (4, 2), "min": (5, 0),
                   "max": (5, 1)}[op]
        self.offload(self.op_fp((f5 << 2) | fb, rs[1], rs[0], rmf, rd))
        if self.discarding:
            return
        a, b = self.src(rs[0], f), self.src(rs[1], f)
        sg = 1 << (f.w - 1)
        mag = a & (sg - 1)
        if op == "sgnj":
            v = mag | (b & sg)
        elif op == "sgnjn":
            v = mag | ((b & sg) ^ sg)
        elif op == "sgnjx":
            v = a ^ (b & sg)
        else:
            fl = NV if f.snan(a) or f.snan(b) else 0
            self.fflags |= fl
            if f.nan(a) and f.nan(b):
                v = f.canon
            elif f.nan(a):
                v = b
            elif f.nan(b):
                v = a
            elif f.zero(a) and f.zero(b):
                neg = a if f.sign(a) else b
                pos = b if f.sign(a) else a
                v = neg if op == "min" else pos
            else:
                lt = getattr(sf, ("f32_" if f is FS else "f64_") + "lt_quiet")(f.sf(a), f.sf(b))
                v = (a if lt else b) if op == "min" else (b if lt else a)
        self.wr_reg(rd, self.box(v) if f is FS else v, "s" if f is FS else "d")

    def compare(self):
        f = self.fmt()
        fb = 0 if f is FS else 1
        op = self.r.choice(["feq", "flt", "fle", "class"])
        rd = self.int_rd()
        rs = [self.pick_src(f, False), self.pick_src(f, False)]
        if op == "class":
            ins = self.op_fp((0b11100 << 2) | fb, 0, rs[0], 1, rd)
        else:
            ins = self.op_fp((0b10100 << 2) | fb, rs[1], rs[0], {"feq": 2, "flt": 1, "fle": 0}[op],
                             rd)
        self.offload(ins, 0, 1 if rd else 0)
        if self.discarding:
            if rd:
                self.emit(f"S {rd:x} 0 1")
            return
        a, b = self.src(rs[0], f), self.src(rs[1], f)
        if op == "class":
            if f.nan(a):
                v = 1 << (8 if f.snan(a) else 9)
            else:
                s, e, m = f.sign(a), f.exp(a), f.man(a)
                if e == f.emask:
                    k = 0
                elif e == 0 and m == 0:
                    k = 3
                elif e == 0:
                    k = 2
                else:
                    k = 1
                v = 1 << ((k) if s else (7 - k))
        else:
            p = "f32_" if f is FS else "f64_"
            fn = {"feq": "eq", "flt": "lt", "fle": "le"}[op]
            r, fl = call(0, getattr(sf, p + fn), f.sf(a), f.sf(b))
            v = 1 if r else 0
            self.fflags |= fl
        self.sync(rd, v)

    def fmv_x_w(self):
        rd = self.int_rd(False)
        rs = self.pick_src(FS)
        if self.ssr and self.r.random() < 0.3 and self.rs_q[0]:
            rs = 0
        self.offload(self.op_fp(0b1110000, 0, rs, 0, rd), 0, 1)
        if self.discarding:
            self.emit(f"S {rd:x} 0 1")
            return
        v = self.rs_q[rs].pop(0) if self.ssr and rs < self.nstr else self.regs[rs]
        self.sync(rd, v & 0xFFFF_FFFF)

    def fmv_w_x(self):
        rd = self.pick_dst()
        if self.ssr and self.r.random() < 0.3:
            rd = self.nstr - 1
        x = self.r.getrandbits(32) if self.r.random() < 0.5 else self.rand_val(FS)
        self.offload(self.op_fp(0b1111000, 0, self.r.randint(1, 31), 0, rd), x, 0)
        if not self.discarding:
            self.wr_reg(rd, self.box(x), "s")

    def cvt_to_int(self):
        f = self.fmt()
        fb = 0 if f is FS else 1
        uns = self.r.getrandbits(1)
        rd = self.int_rd()
        rs = self.pick_src(f, False)
        rm = self.rm()
        self.offload(self.op_fp((0b11000 << 2) | fb, uns, rs, rm, rd), 0, 1 if rd else 0)
        if self.discarding:
            if rd:
                self.emit(f"S {rd:x} 0 1")
            return
        a = self.src(rs, f)
        if f.nan(a):
            v, fl = (0xFFFF_FFFF if uns else 0x7FFF_FFFF), NV
        else:
            p = "f32_" if f is FS else "f64_"
            fn = getattr(sf, p + ("to_ui32" if uns else "to_i32"))
            r, fl = call(self.res_rm(rm), fn, f.sf(a), RM[self.res_rm(rm)], True)
            v = r.to_int() & 0xFFFF_FFFF
            if fl & NV:
                fl = NV
                if f.sign(a):
                    v = 0 if uns else 0x8000_0000
                else:
                    v = 0xFFFF_FFFF if uns else 0x7FFF_FFFF
        self.fflags |= fl
        self.sync(rd, v)

    def cvt_from_int(self):
        f = self.fmt()
        fb = 0 if f is FS else 1
        uns = self.r.getrandbits(1)
        rd = self.pick_dst()
        rm = self.rm()
        x = self.r.choice([self.r.getrandbits(32), self.r.getrandbits(8), (-self.r.getrandbits(
            20)) & 0xFFFF_FFFF, 0x8000_0000, 0xFFFF_FFFF, 0])
        self.offload(self.op_fp((0b11010 << 2) | fb, uns, self.r.randint(1, 31), rm, rd), x, 0)
        if self.discarding:
            return
        p = "f32" if f is FS else "f64"
        if uns:
            r, fl = call(self.res_rm(rm), getattr(sf, "ui32_to_" + p), sf.UInt32.from_int(x))
        else:
            sx = x - (1 << 32) if x >> 31 else x
            r, fl = call(self.res_rm(rm), getattr(sf, "i32_to_" + p), sf.Int32.from_int(sx))
        self.fflags |= fl
        self.result(f, rd, bits(r))

    def cvt_ff(self):
        if self.flen == 32:
            return self.arith()
        to_s = self.r.getrandbits(1)
        rd = self.pick_dst()
        rm = self.rm()
        if to_s:
            rs = self.pick_src(FD)
            self.offload(self.op_fp(0b0100000, 1, rs, rm, rd))
            if self.discarding:
                return
            r, fl = call(self.res_rm(rm), sf.f64_to_f32, FD.sf(self.src(rs, FD)))
            self.fflags |= fl
            self.result(FS, rd, bits(r))
        else:
            rs = self.pick_src(FS)
            self.offload(self.op_fp(0b0100001, 0, rs, rm, rd))
            if self.discarding:
                return
            r, fl = call(self.res_rm(rm), sf.f32_to_f64, FS.sf(self.src(rs, FS)))
            self.fflags |= fl
            self.result(FD, rd, bits(r))

    # memory
    def new_addr(self):
        w = self.r.randint(0x100, 0x17F)
        return w

    def load(self, err=False, rd=None):
        d = self.flen == 64 and self.r.random() < 0.6
        w = self.r.randint(0x100, 0x17F)
        while w in self.unknown:
            w = self.r.randint(0x100, 0x17F)
        half = 0 if d else self.r.getrandbits(1)
        if err:
            w = 0x1F0 + self.r.randint(0, 7)
            self.mem_err.add(w)
        if w not in self.mem and not err:
            self.mem[w] = (self.rand_val(FD) if self.r.random() < 0.5 else
                           (self.rand_val(FS) << 32) | self.rand_val(FS))
            self.emit(f"M {w:x} {self.mem[w]:016x} 0")
        if err:
            self.emit(f"M {w:x} 0 1")
        rd = self.pick_dst() if rd is None else rd
        addr = BASE + w * 8 + half * 4
        self.offload((addr & 0 and 0) | (rd << 7) | ((3 if d else 2) << 12) | 0x07 |
                     (self.r.randint(1, 31) << 15) | (self.r.getrandbits(12) << 20), addr, 0)
        if self.discarding:
            return
        self.caq += 1  # an error response also completes the load
        if err:
            return
        v = self.mem[w] if d else (self.mem[w] >> (32 * half)) & 0xFFFF_FFFF
        # loads always use the register file
        self.regs[rd] = v if d else self.box(v)
        self.kind[rd] = "d" if d else "s"
        self.written[rd] = True
        self.emit(f"F {rd:x} {self.regs[rd]:016x}")
        self.recent = ([rd] + [x for x in self.recent if x != rd])[:4]

    def store(self):
        d = self.flen == 64 and self.r.random() < 0.6
        w = self.r.randint(0x100, 0x17F)
        while w in self.unknown:
            w = self.r.randint(0x100, 0x17F)
        half = 0 if d else self.r.getrandbits(1)
        c = [x for x in range(32) if self.written[x]]
        rs = self.r.choice(c) if c else None
        if rs is None:
            return
        addr = BASE + w * 8 + half * 4
        imm = self.r.getrandbits(12)
        ins = ((imm >> 5) << 25) | (rs << 20) | (self.r.randint(1, 31) << 15) | (
            (3 if d else 2) << 12) | ((imm & 31) << 7) | 0x27
        if w not in self.mem:
            self.mem[w] = self.r.getrandbits(64)
            self.emit(f"M {w:x} {self.mem[w]:016x} 0")
        self.offload(ins, addr, 0)
        if self.discarding:
            return
        self.caq += 1
        self.stored.add(w)
        self.unknown.discard(w)
        v = self.regs[rs]
        if d:
            self.mem[w] = v
        else:
            lo = v & 0xFFFF_FFFF
            if half:
                self.mem[w] = (self.mem[w] & 0xFFFF_FFFF) | (lo << 32)
            else:
                self.mem[w] = (self.mem[w] & ~0xFFFF_FFFF) | lo

    # CSRs
    def csr(self, num=None, f3=None, val=None, rd=None, rs1=None):
        num = num if num is not None else self.r.choice([CSR_FFLAGS, CSR_FFLAGS, CSR_FRM,
                                                          CSR_FCSR])
        if f3 is None:
            f3 = self.r.choice([1, 2, 3, 5, 6, 7]) if num == CSR_FFLAGS else self.r.choice(
                [1, 5, 2])
        imm = f3 >= 5
        if rd is None:
            rd = self.int_rd()
        if rs1 is None:
            rs1 = self.r.randint(0, 31) if f3 not in (2,) else 0
            if num in (CSR_FRM, CSR_FCSR) and f3 == 2:
                rs1 = 0
        if val is None:
            if num == CSR_FRM:
                val = self.r.randint(0, 4)
            elif num == CSR_FCSR:
                val = (self.r.randint(0, 4) << 5) | self.r.getrandbits(5)
            else:
                val = self.r.getrandbits(5)
        op_a = rs1 if imm else (val if rs1 else 0)
        if num in (CSR_FRM, CSR_FCSR) and f3 in (1, 5) and imm:
            op_a = rs1 = (self.r.randint(0, 4) if num == CSR_FRM else self.r.getrandbits(5))
        ins = (num << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | 0x73
        self.offload(ins, op_a, 1 if rd else 0)
        if self.discarding:
            if rd:
                self.emit(f"S {rd:x} 0 1")
            return
        old = {CSR_FFLAGS: self.fflags, CSR_FRM: self.frm,
               CSR_FCSR: (self.frm << 5) | self.fflags, CSR_SSR: self.ssr,
               CSR_FPSTAT: (self.cause << 2) | (self.aborted << 1)}[num]
        self.sync(rd, old)
        op = f3 & 3
        write = op == 1 or rs1 != 0
        if not write:
            return
        new = op_a if op == 1 else (old | op_a if op == 2 else old & ~op_a)
        if num == CSR_FFLAGS:
            self.fflags = new & 31
        elif num == CSR_FRM:
            self.frm = new & 7
        elif num == CSR_FCSR:
            self.frm = (new >> 5) & 7
            self.fflags = new & 31
        elif num == CSR_SSR:
            if self.ssr and not new & 1:
                self.flush()
            self.ssr = new & 1
        assert self.frm <= 4

    def flush(self):
        self.rs_q = [[] for _ in range(self.nstr)]
        self.phase += 1

    # streams
    def rand_normal(self, f):
        e = f.bias + self.r.randint(-4, 4)
        return (self.r.getrandbits(1) << (f.w - 1)) | (e << f.m) | self.r.getrandbits(f.m)

    def stream_elems(self, s, n, f, err_at=None, hold=False, normal=False):
        for i in range(n):
            if normal:
                v = self.box(self.rand_normal(FS)) if f is FS else self.rand_normal(FD)
                self.rs_q[s].append(v)
                self.emit(f"R {s:x} {self.phase:x} {v:016x} 0 0")
                continue
            v = self.box(self.rand_val(FS)) if f is FS else self.rand_val(FD)
            if f is FS and self.flen == 64 and self.r.random() < 0.05:
                v = self.rand_val(FD)  # improperly boxed: reads as the canonical NaN
            self.rs_q[s].append(v)
            self.emit(f"R {s:x} {self.phase:x} {v:016x} {1 if i == err_at else 0} "
                      f"{1 if hold and i == 0 else 0}")

    def stream_phase(self):
        f = self.fmt()
        nread = self.nstr - 1
        self.csr(CSR_SSR, 5, rd=0, rs1=1)
        for s in range(nread):
            self.stream_elems(s, 48, f)
        body = self.r.randint(6, 14)
        for _ in range(body):
            k = self.r.random()
            need = 3 if k < 0.5 else 2
            if any(len(self.rs_q[s]) < need for s in range(nread)):
                break
            if k < 0.4:
                self.arith(f, ["fmadd", "fmsub", "fnmadd"], srcs=[0, nread - 1 if nread > 1 else 0,
                                                                 self.pick_src(f, False)],
                           rd=self.r.choice([self.nstr - 1, self.pick_dst()]))
            elif k < 0.6:
                self.arith(f, ["add", "mul", "sub"], srcs=[0, 0], rd=self.nstr - 1)
            elif k < 0.7:
                self.fmv_x_w()
            elif k < 0.8:
                self.fmv_w_x()
            elif k < 0.9:
                # loads and stores use the register file even for stream registers
                self.load(rd=self.r.randint(0, self.nstr - 1))
            else:
                self.arith(f, ["add"], srcs=[self.r.randint(0, nread - 1), self.pick_src(f, False)])
        if self.r.random() < 0.5 and len(self.rs_q[0]) >= 8:
            self.frep_streams(f)
        self.csr(CSR_SSR, 5, rd=self.r.choice([0, 5]), rs1=0)

    def frep_streams(self, f):
        # dot product: frep.o over fmadd rd, ft0, ft1, rd with rd staggered
        nread = self.nstr - 1
        iters = self.r.randint(1, 3)
        acc = 8
        n = min(4, self.repbuf)
        for k in range(n):
            if self.kind[acc + k] not in ("s" if f is FS else "d",):
                self.cvt_from_int_to(f, acc + k)
        s1 = nread - 1 if nread > 1 else 0
        needed = iters * n * (2 if s1 == 0 else 1)
        if len(self.rs_q[0]) < needed or len(self.rs_q[s1]) < needed:
            return
        body = [self.r4(0x43, acc, 0 if f is FS else 1, s1, 0, self.rm(), acc)]
        self.frep(0, iters - 1, body, smsk=0b1001, scnt=n - 1, reps=n * iters)

    def cvt_from_int_to(self, f, rd, x=None):
        fb = 0 if f is FS else 1
        x = self.r.getrandbits(10) if x is None else x
        self.offload(self.op_fp((0b11010 << 2) | fb, 0, 5, 0, rd), x, 0)
        r, fl = call(0, getattr(sf, "i32_to_" + ("f32" if f is FS else "f64")),
                     sf.Int32.from_int(x))
        self.result(f, rd, bits(r))

    @staticmethod
    def stagger_fields(w):
        """Fields of a body instruction that name a register (custom instruction chapter):
        bit 0 rd, 1 rs1, 2 rs2, 3 rs3. rs3 only in the R4 formats; rs2 is a function or
        format field in fsqrt, fcvt.s.d, fcvt.d.s, vfsqrt.s and vfsum.s."""
        opc, f5 = w & 0x7F, w >> 27
        if opc in (0x43, 0x47, 0x4B, 0x4F, 0x5B):
            return 0b1111
        if opc == 0x53 and f5 in (0b01011, 0b01000):
            return 0b0011
        if opc == 0x7B and f5 in (0b01011, 0b01101):
            return 0b0011
        return 0b0111

    def frep(self, inner, n, body, smsk, scnt, reps=None):
        blen = len(body) - 1
        ins = (scnt << 29) | (smsk << 25) | (blen << 20) | (7 << 15) | ((2 | inner) << 12) | 0x2B
        self.in_frep = True
        self.offload(ins, n, 0)
        for b in body:
            self.offload(b)
        self.in_frep = False
        order = []
        if inner:
            for b in body:
                for i in range(n + 1):
                    order.append((b, i))
        else:
            for i in range(n + 1):
                for b in body:
                    order.append((b, i))
        saved = self.out
        for b, i in order:
            st = i % (scnt + 1)
            w = b
            sel = smsk & self.stagger_fields(b)
            for bit, lo in ((0, 7), (1, 15), (2, 20), (3, 27)):
                if sel >> bit & 1:
                    fld = ((w >> lo) + st) & 31
                    w = (w & ~(31 << lo)) | (fld << lo)
            self.out = []
            self.execute_word(w)
            if self.issue_words:
                saved.append(f"W {w:08x}")
            saved += [x for x in self.out if not x.startswith(("I ", "W "))]
        self.out = saved

    def execute_word(self, w):
        """Model of one body instruction: FMA opcodes, add/sub/mul/div/sqrt, sign injection,
        fcvt.s.d/fcvt.d.s and (Flen 64) the SIMD instructions of custom-2 and custom-3."""
        opc = w & 0x7F
        rd, rm, rs1, rs2, rs3 = (w >> 7) & 31, (w >> 12) & 7, (w >> 15) & 31, (w >> 20) & 31, \
            w >> 27
        fb = (w >> 25) & 3
        f = FS if fb == 0 else FD
        if opc in (0x5B, 0x7B):
            self.simd_word(w)
        elif opc == 0x53 and rs3 == 0b01000:
            src, dst = (FD, FS) if rs2 == 1 else (FS, FD)
            assert (rs2, fb) in ((1, 0), (0, 1))
            r, fl = call(self.res_rm(rm), getattr(sf, ("f64_to_f32" if src is FD else
                                                        "f32_to_f64")), src.sf(self.src(rs1, src)))
            self.fflags |= fl
            self.result(dst, rd, bits(r))
        elif opc == 0x53 and rs3 == 0b00100:
            a, b = self.src(rs1, f), self.src(rs2, f)
            sg = 1 << (f.w - 1)
            v = [(a & (sg - 1)) | (b & sg), (a & (sg - 1)) | ((b & sg) ^ sg), a ^ (b & sg)][rm]
            self.wr_reg(rd, self.box(v) if f is FS else v, "s" if f is FS else "d")
        elif opc == 0x53:
            op = {0: "add", 1: "sub", 2: "mul", 3: "div", 0b01011: "sqrt"}[rs3]
            assert op != "sqrt" or rs2 == 0
            self.arith(f, [op], rd=rd, srcs=[rs1, rs2], rm=rm)
        else:
            op = {0x43: "fmadd", 0x47: "fmsub", 0x4B: "fnmsub", 0x4F: "fnmadd"}[opc]
            self.arith(f, [op], rd=rd, srcs=[rs1, rs2, rs3], rm=rm)

    def simd_word(self, w):
        """2xFP32 SIMD (ISA chapter): lane 0 in bits 31:0, lane 1 in 63:32, 64-bit operands
        as they are, each lane as the scalar FP32 instruction, flags OR-ed; vfsum.s gives the
        NaN-boxed FP32 sum of the two lanes of rs1."""
        opc = w & 0x7F
        rd, rm, rs1, rs2, rs3 = (w >> 7) & 31, (w >> 12) & 7, (w >> 15) & 31, (w >> 20) & 31, \
            w >> 27
        op2 = (w >> 25) & 3
        rmode = self.res_rm(rm)
        a, b, c = self.regs[rs1], self.regs[rs2], self.regs[rs3]
        lane = [lambda v: v & 0xFFFF_FFFF, lambda v: v >> 32]
        sg = 1 << 31
        if opc == 0x7B and rs3 == 0b01101:
            assert rs2 == 0
            r, fl = call(rmode, sf.f32_add, FS.sf(lane[0](a)), FS.sf(lane[1](a)))
            self.fflags |= fl
            self.wr_reg(rd, self.box(self.canon(FS, bits(r))), "s")
            return
        res = 0
        for ln in (0, 1):
            x, y, z = lane[ln](a), lane[ln](b), lane[ln](c)
            if opc == 0x5B:
                xs = x ^ sg if op2 in (2, 3) else x
                zs = z ^ sg if op2 in (1, 3) else z
                r, fl = call(rmode, sf.f32_mul_add, FS.sf(xs), FS.sf(y), FS.sf(zs))
            elif rs3 == 0b01011:
                assert rs2 == 0
                r, fl = call(rmode, sf.f32_sqrt, FS.sf(x))
            else:
                fn = {0: sf.f32_add, 1: sf.f32_sub, 2: sf.f32_mul, 3: sf.f32_div}[rs3]
                r, fl = call(rmode, fn, FS.sf(x), FS.sf(y))
            self.fflags |= fl
            res |= self.canon(FS, bits(r)) << (32 * ln)
        self.wr_reg(rd, res, "v")

    def frep_plain(self):
        n = self.r.randint(0, 3)
        blen = self.r.randint(1, min(4, self.repbuf))
        inner = self.r.getrandbits(1)
        smsk = self.r.choice([0, 1, 0b0011, 0b1111, 0b0101])
        scnt = self.r.randint(0, 3)
        body = []
        f = self.fmt()
        fb = 0 if f is FS else 1
        for _ in range(blen):
            rd = self.r.randint(12, 24)
            rs = [self.r.randint(12, 24) for _ in range(3)]
            k = self.r.random()
            if k < 0.5:
                opc = self.r.choice([0x43, 0x47, 0x4B, 0x4F])
                body.append(self.r4(opc, rs[2], fb, rs[1], rs[0], self.rm(), rd))
            else:
                f5 = self.r.choice([0, 1, 2])
                body.append(self.op_fp((f5 << 2) | fb, rs[1], rs[0], self.rm(), rd))
        self.frep(inner, n, body, smsk, scnt)

    # aborts
    def long_op(self):
        # Everything older has issued (Q), so the abort finds exactly the instructions of the
        # discard window queued; a division of two normal numbers (full latency) and two
        # independent operations are in flight.
        self.emit("Q")
        f = FD if self.flen == 64 else FS
        self.cvt_from_int_to(f, 30, self.r.randint(3, 1 << 20))
        self.cvt_from_int_to(f, 31, self.r.randint(3, 1 << 20))
        rd = self.r.randint(3, 7) + 20
        self.arith(f, ["div"], rd=rd, srcs=[30, 31])
        for _ in range(2):
            ok = [x for x in range(self.nstr, 32) if x != rd and self.kind[x] ==
                  ("s" if f is FS else "d")] or [x for x in range(self.nstr, 32) if x != rd]
            dst = [x for x in range(self.nstr, 30) if x != rd]
            self.arith(f, ["add", "mul", "fmadd"], rd=self.r.choice(dst),
                       srcs=[self.r.choice(ok) for _ in range(3)])
        return rd, f

    def discard_window(self, first_dep=None, f=None):
        self.emit("G 0")
        self.discarding = True
        k = self.r.randint(2, 5)
        for i in range(k):
            c = self.r.random()
            if i == 0 and first_dep is not None:
                self.arith(f, ["add"], srcs=[first_dep, first_dep])
            elif c < 0.3:
                self.compare()
            elif c < 0.45:
                self.csr(CSR_FFLAGS, 2, rd=self.int_rd(False), rs1=0)
            elif c < 0.6:
                self.load()
            elif c < 0.7:
                self.fmv_x_w()
            else:
                self.arith()
        self.discarding = False

    def after_abort(self, cause, bus_err=0):
        self.emit("Q")
        self.emit(f"B {bus_err}")
        self.emit("G 3")
        self.aborted = 1
        self.cause = cause
        self.flush()
        self.csr(CSR_FPSTAT, 2, rd=self.r.randint(1, 31), rs1=0)
        self.csr(CSR_FPSTAT, 1, rd=0, rs1=3, val=0)
        self.aborted = 0
        self.emit("Q")
        self.emit("B 0")
        self.csr(CSR_FPSTAT, 2, rd=self.r.randint(1, 31), rs1=0)

    def abort_sw(self):
        rd, f = self.long_op()
        cause = self.r.randint(0, 7)
        self.offload((CSR_FPSTAT << 20) | (9 << 15) | (1 << 12) | 0x73, 1 | (cause << 2), 0)
        self.discard_window(rd, f)
        self.after_abort(cause or 1)

    def abort_stream(self):
        # The erroneous element is held back by the stream model until the discard window
        # is queued behind its consumer (P releases it): S0 may take an element before the
        # other issue conditions hold.
        f = self.fmt()
        self.csr(CSR_SSR, 5, rd=0, rs1=1)
        rd, fl = self.long_op()
        self.stream_elems(0, 4, f, err_at=0, hold=True)
        self.emit("G 0")
        self.offload(self.op_fp((0 << 2) | (0 if f is FS else 1), self.pick_src(f, False), 0,
                                self.rm(), self.r.randint(3, 31)))
        self.discard_window()
        self.emit("P 0")
        self.after_abort(2)
        self.csr(CSR_SSR, 5, rd=0, rs1=0)

    def abort_load(self):
        # the load issues only after the division (an older instruction waits for it), so
        # the instructions behind it are queued when the error returns; the first of them
        # reads the load's destination and waits in S0
        rd, f = self.long_op()
        self.emit("G 0")
        self.arith(f, ["add"], srcs=[rd, rd])
        lrd = self.pick_dst()
        self.load(err=True, rd=lrd)
        self.discard_window(lrd, FD if self.flen == 64 else FS)
        self.after_abort(3, bus_err=1)

    def abort_dbg(self):
        rd, f = self.long_op()
        self.discard_window(rd, f)
        self.emit("D 6")
        self.after_abort(4)

    def reset_traffic(self):
        # Reset in the middle of traffic: whatever was offloaded before the reset may or may
        # not have completed, so the bench drops the expectations of the segment before it;
        # the FP CSRs restart from their reset values and every register is written again
        # (the register file has no reset).
        for _ in range(self.r.randint(5, 25)):
            c = self.r.random()
            if c < 0.5:
                self.arith()
            elif c < 0.7:
                self.compare()
            elif c < 0.85:
                self.load()
            else:
                self.store()
        self.phase += 1
        self.seg += 1
        self.emit(f"Z {self.r.randint(0, 12)} {self.phase:x}")
        self.frm = self.fflags = self.ssr = self.aborted = self.cause = 0
        self.rs_q = [[] for _ in range(self.nstr)]
        self.kind = ["x"] * 32
        self.written = [False] * 32
        self.recent = []
        self.caq = 0
        self.unknown |= self.stored
        for w in self.stored:
            self.mem.pop(w, None)
        self.stored = set()
        self.csr(CSR_FCSR, 2, rd=self.int_rd(False), rs1=0)
        self.csr(CSR_FPSTAT, 2, rd=self.int_rd(False), rs1=0)
        self.emit("B 0")
        for reg in range(32):
            if self.r.random() < 0.5:
                self.load(rd=reg)
            else:
                self.fmv_w_x_to(reg)

    # program
    def program(self, n, resets=0):
        # initialize every register through loads and conversions (the RF has no reset)
        for reg in range(32):
            if self.r.random() < 0.5:
                self.load(rd=reg)
            else:
                self.fmv_w_x_to(reg)
        self.emit("G 3")
        i = 0
        while i < n:
            c = self.r.random()
            if c < 0.40:
                self.arith()
            elif c < 0.48:
                self.noncomp()
            elif c < 0.56:
                self.compare()
            elif c < 0.60:
                self.fmv_x_w()
            elif c < 0.63:
                self.fmv_w_x()
            elif c < 0.67:
                self.cvt_to_int()
            elif c < 0.70:
                self.cvt_from_int()
            elif c < 0.74:
                self.cvt_ff()
            elif c < 0.80:
                self.load()
            elif c < 0.85:
                self.store()
            elif c < 0.90:
                self.csr()
            elif c < 0.92:
                if self.streams:
                    self.stream_phase()
            elif c < 0.94:
                self.frep_plain()
            elif c < 0.97:
                self.r.choice([self.abort_sw, self.abort_load, self.abort_dbg] +
                              ([self.abort_stream] if self.streams else []))()
            else:
                self.emit(f"G {self.r.choice([0, 3, 10])}")
            if resets and i == n // 2:
                self.reset_traffic()
            i += 1
        self.finish()

    def finish(self):
        self.csr(CSR_FFLAGS, 2, rd=10, rs1=0)
        self.csr(CSR_FCSR, 2, rd=11, rs1=0)
        # every register to memory
        for reg in range(32):
            w = 0x180 + reg
            if w not in self.mem and w not in self.unknown:
                self.mem[w] = 0
                self.emit(f"M {w:x} 0 0")
            self.unknown.discard(w)
            self.mem.setdefault(w, 0)
            d = self.flen == 64
            self.offload((reg << 20) | (1 << 15) | ((3 if d else 2) << 12) | 0x27, BASE + w * 8, 0)
            self.caq += 1
            self.mem[w] = self.regs[reg] if d else (self.mem[w] & ~0xFFFF_FFFF) | self.regs[reg]
        self.emit("Q")
        for w in sorted(self.mem):
            self.emit(f"E {w:x} {self.mem[w]:016x}")
        self.emit(f"C {self.caq:x}")

    def load_use_program(self, n):
        # Load-to-use latency: from an idle subsystem (Q, no gaps), an FP load followed at
        # once by an addition that reads its destination; the bench measures the cycles from
        # the load's issue to the addition's issue.
        for reg in range(32):
            self.load(rd=reg)
        for _ in range(n):
            self.emit("Q")
            self.emit("G 0")
            lrd = self.r.randint(1, 31)
            self.load(rd=lrd)
            f = FD if self.kind[lrd] == "d" else FS
            self.arith(f, ["add"], rd=self.r.randint(1, 31), srcs=[lrd, lrd])
        self.finish()

    def dot_program(self, n):
        # Dot product as the requirements' kernel: two read streams (one at Flen 32, both
        # operands from it), frep.o over one fmadd with rd and rs3 staggered across four
        # accumulators. The accumulators are loaded from zero words (no FPU operation), so the
        # FPU's busy cycles are the loop alone.
        f = FD if self.flen == 64 else FS
        for k in range(4):
            w = 0x1C0 + k
            self.mem[w] = 0
            self.emit(f"M {w:x} 0 0")
            d = self.flen == 64
            self.offload(((8 + k) << 7) | ((3 if d else 2) << 12) | 0x07, BASE + w * 8, 0)
            self.caq += 1
            self.wr_reg(8 + k, 0 if d else self.box(0), "d" if d else "s")
        self.emit("G 0")
        self.csr(CSR_SSR, 5, rd=0, rs1=1)
        nread = self.nstr - 1
        s1 = 1 if nread > 1 else 0
        for st in range(nread):
            self.stream_elems(st, n * (1 if s1 else 2) if st == 0 else n, f, normal=True)
        body = [self.r4(0x43, 8, 0 if f is FS else 1, s1, 0, 0, 8)]
        self.frep(0, n - 1, body, smsk=0b1001, scnt=3)
        self.csr(CSR_SSR, 5, rd=0, rs1=0)
        for k in range(4):
            w = 0x1C8 + k
            self.mem[w] = 0
            self.emit(f"M {w:x} 0 0")
            d = self.flen == 64
            self.offload(((8 + k) << 20) | ((3 if d else 2) << 12) | 0x27, BASE + w * 8, 0)
            self.caq += 1
            self.mem[w] = self.regs[8 + k] if d else self.regs[8 + k] & 0xFFFF_FFFF
        self.emit("Q")
        for w in sorted(self.mem):
            self.emit(f"E {w:x} {self.mem[w]:016x}")
        self.emit(f"C {self.caq:x}")

    def frep_cut_abort(self, blen_b, cap_b, k, scnt, inner, n_extra):
        """An abort while a loop body is being captured (FP subsystem chapter, Abort: the
        discard count is the queue after this cycle's push or the body entries still to be
        captured, whichever is larger). Loop A (frep.o or frep.i over one fadd reading read
        stream 0, rd staggered) replays k iterations on k stream elements and then waits in
        S0 for a held element; meanwhile loop B (frep.o, blen_b + 1 entries, cap_b of them
        offloaded) is captured in the second loop record. With cap_b = 0, A itself is the
        record being captured: A has blen_b + 1 entries and only its first is offloaded
        (k = 0, its first pass waits for the held element). The debug abort comes with the
        queue empty; the rest of the body is offloaded after it and must be discarded, and
        everything after that executes (after_abort: CSR reads with integer results)."""
        f = FD if self.flen == 64 else FS
        if not cap_b and not inner:
            k = min(k, 1)  # frep.o: entry 0 once, then the replay waits for entry 1
        self.emit("Q")
        self.emit("G 0")
        self.csr(CSR_SSR, 5, rd=0, rs1=1)
        for _ in range(k):
            v = self.box(self.rand_normal(FS)) if f is FS else self.rand_normal(FD)
            self.rs_q[0].append(v)
            self.emit(f"R 0 {self.phase:x} {v:016x} 0 0")
        held = self.box(self.rand_normal(FS)) if f is FS else self.rand_normal(FD)
        self.emit(f"R 0 {self.phase:x} {held:016x} 0 1")
        fb = 0 if f is FS else 1
        rs2 = self.pick_src(f, False)
        add = self.op_fp((0 << 2) | fb, rs2, 0, 0, 8)
        mul = [self.op_fp((2 << 2) | fb, rs2, rs2, 0, 16 + (4 + i) % 12) for i in range(blen_b)]
        a_body = [add] if cap_b else [add] + mul
        n = k + n_extra
        self.offload((scnt << 29) | (0b0001 << 25) | ((len(a_body) - 1) << 20) | (7 << 15) |
                     ((2 | inner) << 12) | 0x2B, n, 0)
        self.offload(a_body[0])
        rest = a_body[1:]
        if cap_b:
            b_body = [self.op_fp((2 << 2) | fb, rs2, rs2, 0, 16 + i % 12)
                      for i in range(blen_b + 1)]
            self.offload((0 << 29) | (0 << 25) | (blen_b << 20) | (7 << 15) | (2 << 12) | 0x2B,
                         self.r.randint(0, 3), 0)
            for b in b_body[:cap_b]:
                self.offload(b)
            rest = b_body[cap_b:]
        # the k passes of A that issue before the abort (inner mode: the first entry k times)
        saved = self.out
        for i in range(k):
            st = i % (scnt + 1)
            w = (add & ~(31 << 7)) | (((8 + st) & 31) << 7)
            self.out = []
            self.execute_word(w)
            saved += [x for x in self.out if not x.startswith("I ")]
        self.out = saved
        self.emit("D 40")
        self.discarding = True
        for b in rest:
            self.offload(b)
        self.discarding = False
        self.after_abort(4)
        self.csr(CSR_SSR, 5, rd=0, rs1=0)

    def frep_req_abort(self, blen_b, cap_b, m, k, scnt, inner, n_extra, handler, c_queued=None):
        """An abort while a loop body is being offloaded, then the core's abort request
        (custom instruction chapter, frep: an illegal body instruction traps and the core
        offloads csrrw x0, nj_fpstat with op_a 0x15 before any later offload). Loop A and
        loop B as in frep_cut_abort: the debug abort comes while B (or A, cap_b = 0) is being
        captured. With c_queued set, B is captured whole and a third frep C (blen_b + 1
        entries) waits in the queue with c_queued of its body words behind it (the loop
        table is full), so the abort finds C in the queue and C is met in discard mode. Of
        the rest of the body, m words are offloaded after the abort, then the request in
        place of word m (the illegal instruction); the request and the words before it are
        discarded with the loop. With handler set, the words after the illegal one follow as
        ordinary instructions (the handler returned past it) and execute; without, nothing
        follows and the FP subsystem must still become idle. The request is discarded, so
        CAUSE stays 4."""
        f = FD if self.flen == 64 else FS
        self.emit("Q")
        self.emit("G 0")
        self.csr(CSR_SSR, 5, rd=0, rs1=1)
        for _ in range(k):
            v = self.box(self.rand_normal(FS)) if f is FS else self.rand_normal(FD)
            self.rs_q[0].append(v)
            self.emit(f"R 0 {self.phase:x} {v:016x} 0 0")
        held = self.box(self.rand_normal(FS)) if f is FS else self.rand_normal(FD)
        self.emit(f"R 0 {self.phase:x} {held:016x} 0 1")
        fb = 0 if f is FS else 1
        rs2 = self.pick_src(f, False)
        add = self.op_fp((0 << 2) | fb, rs2, 0, 0, 8)
        mul = [self.op_fp((2 << 2) | fb, rs2, rs2, 0, 16 + (4 + i) % 12) for i in range(blen_b)]
        if c_queued is not None:
            cap_b = blen_b + 1
        a_body = [add] if cap_b else [add] + mul
        self.offload((scnt << 29) | (0b0001 << 25) | ((len(a_body) - 1) << 20) | (7 << 15) |
                     ((2 | inner) << 12) | 0x2B, k + n_extra, 0)
        self.offload(a_body[0])
        rest = a_body[1:]
        if cap_b:
            b_body = [self.op_fp((2 << 2) | fb, rs2, rs2, 0, 16 + i % 12)
                      for i in range(blen_b + 1)]
            self.offload((blen_b << 20) | (7 << 15) | (2 << 12) | 0x2B, self.r.randint(0, 3), 0)
            for b in b_body[:cap_b]:
                self.offload(b)
            rest = b_body[cap_b:]
        if c_queued is not None:
            c_body = [self.op_fp((1 << 2) | fb, rs2, rs2, 0, 16 + (7 + i) % 12)
                      for i in range(blen_b + 1)]
            self.discarding = True
            self.offload((blen_b << 20) | (7 << 15) | (3 << 12) | 0x2B, self.r.randint(0, 3), 0)
            for c in c_body[:c_queued]:
                self.offload(c)
            self.discarding = False
            rest = c_body[c_queued:]
        saved = self.out
        for i in range(k):
            st = i % (scnt + 1)
            w = (add & ~(31 << 7)) | (((8 + st) & 31) << 7)
            self.out = []
            self.execute_word(w)
            saved += [x for x in self.out if not x.startswith("I ")]
        self.out = saved
        self.emit("D 40")
        self.discarding = True
        for b in rest[:m]:
            self.offload(b)
        self.offload((CSR_FPSTAT << 20) | (1 << 12) | 0x73, 0x15, 0)
        self.discarding = False
        if handler:
            for b in rest[m + 1:]:
                self.execute_word(b)
        self.after_abort(4)
        self.csr(CSR_SSR, 5, rd=0, rs1=0)

    def frep_req_program(self):
        for reg in range(32):
            if self.r.random() < 0.5:
                self.load(rd=reg)
            else:
                self.fmv_w_x_to(reg)
        blens = [1, 2, 3, 5, 9, 14] if self.repbuf > 4 else [1, 2, 3]
        i = 0
        for blen in blens:
            # the illegal instruction at every place of the rest of the body
            for cap in range(0, blen + 1):
                # ring room: A alone (cap 0), or A's one entry and B's blen + 1
                if (blen + 1 if cap == 0 else blen + 2) > self.repbuf:
                    continue
                rest = blen if cap == 0 else blen + 1 - cap
                for m in range(rest):
                    self.frep_req_abort(blen, cap, m, k=(cap + i) % 6 if cap else 0,
                                        scnt=i % 4, inner=i % 2, n_extra=self.r.randint(2, 9),
                                        handler=(i // 2 % 2 == 0))
                    i += 1
            # the frep met in discard mode, with 0 to blen of its body words queued (the
            # 8-entry input queue holds the frep and at most 7 of them)
            if blen + 2 > self.repbuf:
                continue
            for cq in range(0, min(blen, 7) + 1):
                for m in range(blen + 1 - cq):
                    self.frep_req_abort(blen, 0, m, k=i % 6, scnt=i % 4, inner=i % 2,
                                        n_extra=self.r.randint(2, 9), handler=(i // 2 % 2 == 0),
                                        c_queued=cq)
                    i += 1
        self.finish()

    def frep_cut_program(self):
        for reg in range(32):
            if self.r.random() < 0.5:
                self.load(rd=reg)
            else:
                self.fmv_w_x_to(reg)
        blens = [1, 2, 2, 3, 5, 9, 14] if self.repbuf > 4 else [1, 2, 2]
        for i, blen in enumerate(blens):
            for cap in range(0, blen + 1):
                self.frep_cut_abort(blen, cap, k=(cap + i) % 6, scnt=(cap + i) % 4,
                                    inner=(i + cap) % 2, n_extra=self.r.randint(2, 9))
        self.finish()

    def s1_busy_program(self):
        """Write-stream destinations while S1 is not free (FP subsystem microarchitecture,
        Issue stage (S0): a write slot is reserved at issue; FPU operations need S1 free or
        leaving). Per round, with nj_ssr set and the subsystem idle: ndiv divisions of
        normal numbers (the divider holds two, one executing and one waiting; the FPU's
        input ready then falls and the next operation waits in S1), then nadd operations
        with the write stream as destination and sources written before the round, so that
        from two divisions on one of them waits in S0 with everything ready except S1. A
        slot reserved before its operation issues is never filled: the stream never drains
        and the nj_ssr clear that ends the round waits forever."""
        ws = self.nstr - 1
        fmts = [FS] if self.flen == 32 else [FD, FS]
        for reg in range(32):
            self.fmv_w_x_to(reg)
        for ndiv in (1, 2, 3, 4):
            for nadd in (1, 3):
                for f in fmts:
                    for reg in range(24, 30):
                        self.cvt_from_int_to(f, reg, self.r.randint(3, 1 << 20))
                    self.emit("Q")
                    self.emit("G 0")
                    self.csr(CSR_SSR, 5, rd=0, rs1=1)
                    for i in range(ndiv):
                        self.arith(f, ["div"], rd=20 + i, srcs=[24 + i, 28 - i], rm=0)
                    for i in range(nadd):
                        self.arith(f, [["add", "mul", "fmadd"][i]], rd=ws,
                                   srcs=[25 + i, 26, 27 + i % 3], rm=self.rm())
                    self.csr(CSR_SSR, 5, rd=0, rs1=0)
        self.finish()

    def stagger_program(self):
        """FREP staggering of the operand fields that name a register (custom instruction
        chapter): every body format, smsk with rs2 and rs3 set, both modes, stagger counts
        2 to 4, fields that wrap past f31. The issue trace's words (W) show the fields that
        must stay as they are (rs2 of fsqrt, fcvt.s.d, fcvt.d.s, vfsqrt.s and vfsum.s, bits
        31:27 of every R-type word); the register writes show their effect."""
        self.issue_words = True
        for reg in range(32):
            if self.r.random() < 0.5:
                self.load(rd=reg)
            else:
                self.fmv_w_x_to(reg)
        self.emit("G 2")
        d = 1 if self.flen == 64 else 0
        madd = self.r4(0x43, 20, d, 16, 12, 0, 8)
        nmsub = self.r4(0x4B, 29, d, 30, 3, 1, 21)
        add = self.op_fp((0 << 2) | d, 17, 13, 0, 24)
        sub = self.op_fp((1 << 2) | d, 5, 4, 2, 28)
        mul = self.op_fp((2 << 2) | d, 7, 6, 3, 14)
        sqrt = self.op_fp((0b01011 << 2) | d, 0, 2, 0, 30)
        sgnjx = self.op_fp((0b00100 << 2) | d, 9, 10, 2, 18)
        bodies = [[madd, add], [sub], [sqrt], [mul, nmsub], [sgnjx, sqrt, madd]]
        if self.flen == 64:
            cvt_sd = self.op_fp(0b0100000, 1, 12, 0, 24)
            cvt_ds = self.op_fp(0b0100001, 0, 4, 0, 8)
            bodies += [[cvt_sd], [cvt_ds, cvt_sd]]
            vmadd = self.r4(0x5B, 20, 0, 16, 12, 0, 8)
            vsqrt = (0b0101100 << 25) | (2 << 15) | (0 << 12) | (24 << 7) | 0x7B
            vsum = (0b0110100 << 25) | (10 << 15) | (0 << 12) | (26 << 7) | 0x7B
            vadd = (0b0000000 << 25) | (17 << 20) | (13 << 15) | (28 << 7) | 0x7B
            bodies += [[vmadd, vsqrt, vsum, vadd], [vsqrt], [vsum]]
        k = 0
        for body in bodies:
            if len(body) > self.repbuf:
                body = body[:self.repbuf]
            for smsk in (0b1111, 0b1100, 0b1000, 0b0100):
                inner = k % 2
                scnt = 1 + k % 3
                self.frep(inner, 2 + k % 3, body, smsk, scnt)
                k += 1
        self.finish()

    def fmv_w_x_to(self, reg):
        x = self.rand_val(FS)
        self.offload(self.op_fp(0b1111000, 0, 1, 0, reg), x, 0)
        self.wr_reg(reg, self.box(x), "s")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out")
    ap.add_argument("--flen", type=int, default=64)
    ap.add_argument("--n", type=int, default=1500)
    a = ap.parse_args()
    os.makedirs(a.out, exist_ok=True)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    for s in SEEDS:
        g = Gen(s, a.flen)
        g.streams = s not in NO_STREAMS
        g.program(a.n, resets=1 if s in RESETS else 0)
        with open(os.path.join(a.out, f"prog_{s}.txt"), "w") as f:
            f.write("\n".join(g.out) + "\n")
    g = Gen(99, a.flen)
    g.dot_program(256)
    with open(os.path.join(a.out, "prog_dot.txt"), "w") as f:
        f.write("\n".join(g.out) + "\n")
    g = Gen(97, a.flen)
    g.frep_cut_program()
    with open(os.path.join(a.out, "prog_frep_cut.txt"), "w") as f:
        f.write("\n".join(g.out) + "\n")
    g = Gen(94, a.flen)
    g.frep_req_program()
    with open(os.path.join(a.out, "prog_frep_req.txt"), "w") as f:
        f.write("\n".join(g.out) + "\n")
    g = Gen(98, a.flen)
    g.load_use_program(16)
    with open(os.path.join(a.out, "prog_ldu.txt"), "w") as f:
        f.write("\n".join(g.out) + "\n")
    g = Gen(96, a.flen)
    g.s1_busy_program()
    with open(os.path.join(a.out, "prog_s1_busy.txt"), "w") as f:
        f.write("\n".join(g.out) + "\n")
    g = Gen(95, a.flen)
    g.stagger_program()
    with open(os.path.join(a.out, "prog_stagger.txt"), "w") as f:
        f.write("\n".join(g.out) + "\n")
    print(f"wrote {len(SEEDS) + 6} programs to {a.out}")


if __name__ == "__main__":
    main()
