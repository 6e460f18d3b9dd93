#!/usr/bin/env python3
"""Cases and references of frep_stagger_fields: FREP register staggering changes operand
fields only.

ISA chapter, frep: in repetition i every operand field selected by smsk is replaced by
(field + i mod stagger_count) mod 32. A field that is not an operand keeps its value: rs3
(bits 31:27) is an operand only in the R4 formats (MADD, MSUB, NMSUB, NMADD, custom-2);
elsewhere those bits are funct5 (fadd 00000, fsub 00001) or part of funct7. rs2 (bits
24:20) is no register in fsqrt, the FP-to-FP fcvt (it selects the source format),
vfsqrt.s and vfsum.s (it must be 0).

Each case is one frep.o with its count in t2, every FP register loaded from the case's
table before it and stored after it. The references below follow that rule: staggering is
applied to the operand fields of each instruction only, and each instruction is evaluated
with its ISA semantics on small dyadic values, so every result is exact in FP32 and FP64
and Python's doubles (FP32 values through struct, exact) give it bit for bit.

  a (edge_main)  f_r = 1.0 + 0.25 r, t2 = 1, smsk rd|rs2, stagger count 2:
                 fmul.d f22, f4, f5; fcvt.s.d f24, f12. Pass 1 runs fmul.d f23, f4, f6 and
                 fcvt.s.d f25, f12: f25 = 4.0 NaN-boxed, 0xffffffff40800000.
  b (both)       f_r = 1.0 + 0.25 r, t2 = 3, smsk rs3, stagger count 2:
                 fmadd f8, f1, f2, f8; fadd f16, f16, f3 (.d at edge_main, .s at
                 sensor_node). fadd is never fsub: f16 = 5.0 + 4 * 1.75 = 12.0; the fmadd
                 reads f8, f9, f8, f9: f8 = 1.875 + 3.25 = 5.125.
  c (both)       t2 = 1, smsk rd|rs2, stagger count 2: fsqrt f20, f12 (f12 = 4.0: f20 = f21
                 = 2.0); at edge_main also fcvt.d.s f26, f9 (f9 = 2.5 as a NaN-boxed FP32:
                 f26 = f27 = 2.5).
  d (edge_main)  t2 = 1, smsk rd|rs2, stagger count 2: vfsqrt.s f28, f10 (lanes 4.0, 9.0:
                 f28 = f29 = lanes 2.0, 3.0) and vfsum.s f30, f11 (lanes 1.5, 2.25: f30 = f31
                 = 3.75 NaN-boxed).
  e (edge_main)  packed lanes f_r = (1.0 + 0.25 r, 2.0 + 0.5 r), t2 = 3, smsk rs3, stagger
                 count 2: vfmadd.s f8, f1, f2, f8 (rs3 staggered) and vfadd.s f16, f16, f3
                 (bits 31:27 are funct7: never vfsub.s).

Writes cases.h: the case tables (initial and expected register files, register bits: FP64
at edge_main, FP32 at sensor_node), the count of each case (t2 = count - 1), one asm block
per case and the case list.

Usage: gen.py --cfg <edge_main|sensor_node> --out <dir>
"""
import math
import os
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "common"))
import nj_gen  # noqa: E402

BOX = 0xFFFFFFFF00000000
RD, RS1, RS2, RS3 = 1, 2, 4, 8   # smsk bits (ISA chapter)


def f32(v):
    """Bits of v as FP32; v must be exact in FP32."""
    b = struct.unpack("<I", struct.pack("<f", v))[0]
    assert struct.unpack("<f", struct.pack("<I", b))[0] == v, v
    return b


def from32(b):
    return struct.unpack("<f", struct.pack("<I", b & 0xFFFFFFFF))[0]


def f64(v):
    return struct.unpack("<Q", struct.pack("<d", v))[0]


def from64(b):
    return struct.unpack("<d", struct.pack("<Q", b))[0]


def lanes(b):
    return from32(b), from32(b >> 32)


def pack(lo, hi):
    return (f32(hi) << 32) | f32(lo)


def unbox32(b):
    """The FP32 value of a register at FLEN 64 (NaN-box check: none of the cases relies on an
    improperly boxed value)."""
    assert (b >> 32) == 0xFFFFFFFF
    return from32(b)


# Instruction semantics on register bits. fp64: FLEN 64 (FP32 results NaN-boxed).
# Each entry: operand fields (smsk bits that are registers), function(regs, rd, rs1, rs2,
# rs3) -> new value of rd, and the assembly template.
def sem(fp64):
    def s_get(r):
        return unbox32(r) if fp64 else from32(r)

    def s_put(v):
        return (BOX | f32(v)) if fp64 else f32(v)

    d_get = from64
    d_put = f64
    ops = {
        "fmul.d": (RD | RS1 | RS2, lambda x, a, b, c: d_put(d_get(x[a]) * d_get(x[b])),
                   "fmul.d f{rd}, f{rs1}, f{rs2}"),
        "fadd.d": (RD | RS1 | RS2, lambda x, a, b, c: d_put(d_get(x[a]) + d_get(x[b])),
                   "fadd.d f{rd}, f{rs1}, f{rs2}"),
        "fmadd.d": (RD | RS1 | RS2 | RS3,
                    lambda x, a, b, c: d_put(d_get(x[a]) * d_get(x[b]) + d_get(x[c])),
                    "fmadd.d f{rd}, f{rs1}, f{rs2}, f{rs3}"),
        "fsqrt.d": (RD | RS1, lambda x, a, b, c: d_put(math.sqrt(d_get(x[a]))),
                    "fsqrt.d f{rd}, f{rs1}"),
        "fcvt.s.d": (RD | RS1, lambda x, a, b, c: s_put(d_get(x[a])), "fcvt.s.d f{rd}, f{rs1}"),
        "fcvt.d.s": (RD | RS1, lambda x, a, b, c: d_put(s_get(x[a])), "fcvt.d.s f{rd}, f{rs1}"),
        "fadd.s": (RD | RS1 | RS2, lambda x, a, b, c: s_put(s_get(x[a]) + s_get(x[b])),
                   "fadd.s f{rd}, f{rs1}, f{rs2}"),
        "fmadd.s": (RD | RS1 | RS2 | RS3,
                    lambda x, a, b, c: s_put(s_get(x[a]) * s_get(x[b]) + s_get(x[c])),
                    "fmadd.s f{rd}, f{rs1}, f{rs2}, f{rs3}"),
        "fsqrt.s": (RD | RS1, lambda x, a, b, c: s_put(math.sqrt(s_get(x[a]))),
                    "fsqrt.s f{rd}, f{rs1}"),
        # 2xFP32 SIMD (edge_main): custom-3 R-type, custom-2 R4-type (ISA chapter).
        "vfsqrt.s": (RD | RS1,
                     lambda x, a, b, c: pack(*(math.sqrt(v) for v in lanes(x[a]))),
                     '.insn r 0x7b, 7, 0x2c, f{rd}, f{rs1}, f0'),
        "vfsum.s": (RD | RS1, lambda x, a, b, c: BOX | f32(sum(lanes(x[a]))),
                    '.insn r 0x7b, 7, 0x34, f{rd}, f{rs1}, f0'),
        "vfadd.s": (RD | RS1 | RS2,
                    lambda x, a, b, c: pack(*(p + q for p, q in zip(lanes(x[a]), lanes(x[b])))),
                    '.insn r 0x7b, 7, 0x00, f{rd}, f{rs1}, f{rs2}'),
        "vfmadd.s": (RD | RS1 | RS2 | RS3,
                     lambda x, a, b, c: pack(*(p * q + s for p, q, s in
                                               zip(lanes(x[a]), lanes(x[b]), lanes(x[c])))),
                     '.insn r4 0x5b, 7, 0, f{rd}, f{rs1}, f{rs2}, f{rs3}'),
    }
    return ops


def simulate(ops, init, count, smsk, scnt, body):
    """frep.o: the whole body count times; repetition i adds i mod scnt to every field that
    smsk selects and that is an operand of the instruction."""
    x = list(init)
    for i in range(count):
        k = i % scnt
        for op, rd, rs1, rs2, rs3 in body:
            fields, fn, _ = ops[op]
            f = [rd, rs1, rs2, rs3]
            for n, bit in enumerate((RD, RS1, RS2, RS3)):
                if smsk & fields & bit:
                    f[n] = (f[n] + k) % 32
            x[f[0]] = fn(x, f[1], f[2], f[3])
    return x


def asm_of(ops, ins):
    op, rd, rs1, rs2, rs3 = ins
    return ops[op][2].format(rd=rd, rs1=rs1, rs2=rs2, rs3=rs3)


def main():
    args = nj_gen.parse_args()
    fp64 = args.cfg != "sensor_node"
    ops = sem(fp64)
    sfx = "d" if fp64 else "s"
    put = (lambda v: f64(v)) if fp64 else (lambda v: f32(v))
    ramp = [put(1.0 + 0.25 * r) for r in range(32)]
    # (name, initial registers, count, smsk, stagger count, body, registers the issue names)
    cases = []
    if fp64:
        cases.append(("a", ramp, 2, RD | RS2, 2,
                      [("fmul.d", 22, 4, 5, 0), ("fcvt.s.d", 24, 12, 1, 0)]))
    cases.append(("b", ramp, 4, RS3, 2,
                  [(f"fmadd.{sfx}", 8, 1, 2, 8), (f"fadd.{sfx}", 16, 16, 3, 0)]))
    init_c = list(ramp)
    body_c = [(f"fsqrt.{sfx}", 20, 12, 0, 0)]
    if fp64:
        init_c[9] = BOX | f32(2.5)
        body_c.append(("fcvt.d.s", 26, 9, 0, 0))
    cases.append(("c", init_c, 2, RD | RS2, 2, body_c))
    if fp64:
        init_d = list(ramp)
        init_d[10] = pack(4.0, 9.0)
        init_d[11] = pack(1.5, 2.25)
        cases.append(("d", init_d, 2, RD | RS2, 2,
                      [("vfsqrt.s", 28, 10, 0, 0), ("vfsum.s", 30, 11, 0, 0)]))
        init_e = [pack(1.0 + 0.25 * r, 2.0 + 0.5 * r) for r in range(32)]
        cases.append(("e", init_e, 4, RS3, 2,
                      [("vfmadd.s", 8, 1, 2, 8), ("vfadd.s", 16, 16, 3, 0)]))
    refs = [simulate(ops, init, count, smsk, scnt, body)
            for _, init, count, smsk, scnt, body in cases]
    # The figures, as stated there: a check of the reference itself.
    by = {c[0]: r for c, r in zip(cases, refs)}
    if fp64:
        assert by["a"][25] == 0xFFFFFFFF40800000 and by["a"][24] == 0xFFFFFFFF40800000
        assert from64(by["a"][22]) == 4.5 and from64(by["a"][23]) == 5.0
        assert from64(by["b"][16]) == 12.0 and from64(by["b"][8]) == 5.125
        assert from64(by["c"][21]) == 2.0 and from64(by["c"][27]) == 2.5
        assert by["d"][29] == pack(2.0, 3.0) and by["d"][31] == BOX | f32(3.75)
        assert lanes(by["e"][16]) == (5.0 + 4 * 1.75, 10.0 + 4 * 3.5)
    else:
        assert from32(by["b"][16]) == 12.0 and from32(by["b"][8]) == 5.125
        assert from32(by["c"][21]) == 2.0
    et = "uint64_t" if fp64 else "uint32_t"
    w = 16 if fp64 else 8
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "cases.h"), "w") as fh:
        fh.write("/* Generated by gen.py: cases and references of frep_stagger_fields. */\n")
        fh.write(f"#define NCASES {len(cases)}\n")
        fh.write(f"typedef {et} reg_t;\n")
        fh.write("static const char case_name[NCASES] = {" +
                 ", ".join(f"'{c[0]}'" for c in cases) + "};\n")
        fh.write("static const reg_t case_init[NCASES][32] __attribute__((aligned(8))) = {\n")
        for c in cases:
            fh.write("  {" + ", ".join(f"0x{v:0{w}x}u" for v in c[1]) + "},\n")
        fh.write("};\n")
        fh.write("static const reg_t case_exp[NCASES][32] __attribute__((aligned(8))) = {\n")
        for r in refs:
            fh.write("  {" + ", ".join(f"0x{v:0{w}x}u" for v in r) + "},\n")
        fh.write("};\n")
        fh.write("static const uint32_t case_reps[NCASES] = {" +
                 ", ".join(str(c[2] - 1) for c in cases) + "};\n")
        for i, (name, _, count, smsk, scnt, body) in enumerate(cases):
            fh.write(f"/* case {name}: frep.o t2 = {count - 1}, smsk 0x{smsk:x}, "
                     f"stagger count {scnt} */\n")
            fh.write(f'#define CASE_{i} "mv t2, %[n]\\n" '
                     f'NJ_FREP_O_ASM("t2", {len(body)}, {smsk}, {scnt}) \\\n')
            for ins in body:
                fh.write(f'  "{asm_of(ops, ins)}\\n" \\\n')
            fh.write("\n")
        ld, sd, sz = ("fld", "fsd", 8) if fp64 else ("flw", "fsw", 4)
        fh.write("#define LOAD_ALL " + " ".join(
            f'"{ld} f{r}, {r * sz}(%[in])\\n"' for r in range(32)) + "\n")
        fh.write("#define STORE_ALL " + " ".join(
            f'"{sd} f{r}, {r * sz}(%[out])\\n"' for r in range(32)) + "\n")
        fh.write("#define CASE_LIST(X) " + " ".join(f"X({i})" for i in range(len(cases))) + "\n")
    print(f"frep_stagger_fields: {len(cases)} cases ({', '.join(c[0] for c in cases)})")


if __name__ == "__main__":
    main()
