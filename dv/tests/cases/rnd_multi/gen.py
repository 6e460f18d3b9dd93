#!/usr/bin/env python3
"""Random multi-hart program of the top-level test rnd_multi (variant n: seed n).

Every hart of the configuration runs at once:

1. Private phase: a random RV32IMAF(D) instruction sequence of its own (integer ALU,
   multiply and divide, loads and stores of every size, forward branches, FP arithmetic,
   fused multiply-add, division and square root, conversions, compares, classify, moves,
   sign injection, FP loads and stores; FP32 and, where FLEN is 64, FP64; static rounding
   modes and the dynamic one) on registers and a private TCDM region initialised from the
   image. It ends at the label rnd_private_end; up to there each hart's commits are compared
   with Spike (all harts on Spike at once) and, in the simulation, with the model in lock
   step. The hart then stores every integer and FP register and fflags to its region.
2. Shared phase: AMOs on shared words (one commutative operation per word, so the final
   memory does not depend on the order), an LR/SC increment loop on one shared word, the
   hardware barrier, then every hart reads the shared words (deterministic after the
   barrier) into its region and checks the LR/SC total. Hart 0 waits for a software
   count of harts past their private phase before it returns (Spike has no barrier).
3. A host scratch area (rnd_host_area) that the host program writes and reads back while
   the harts compute.

Writes rnd_prog.S into the output folder (included by kernel.S).
"""
import argparse
import os
import random

CFGS = {"edge_main": (8, 64), "sensor_node": (2, 32)}

POOL = ["t0", "t1", "t2", "t3", "t4", "t5", "t6", "a0", "a1", "a2", "a3", "a4", "a5", "a6",
        "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9"]
PRIV_BYTES = 1024     # per hart: 256 init/result area + 768 data area
DATA_OFF = 256
DATA_BYTES = 768
RMS = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
AMO_WORDS = [("amoadd.w", 0), ("amoor.w", 0), ("amoxor.w", 0), ("amoand.w", -1),
             ("amomin.w", 0x7fffffff), ("amomax.w", -0x80000000), ("amominu.w", -1),
             ("amomaxu.w", 0)]
LRSC_ROUNDS = 4


def r(rng):
    return rng.choice(POOL)


def fr(rng):
    return f"f{rng.randrange(32)}"


def imm12(rng):
    return rng.choice([0, 1, -1, 2047, -2048, rng.randrange(-2048, 2048)])


def int_op(rng, lbl):
    k = rng.randrange(100)
    if k < 30:
        op = rng.choice(["add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu"])
        return [f"{op} {r(rng)}, {r(rng)}, {r(rng)}"]
    if k < 50:
        op = rng.choice(["addi", "andi", "ori", "xori", "slti", "sltiu"])
        return [f"{op} {r(rng)}, {r(rng)}, {imm12(rng)}"]
    if k < 57:
        op = rng.choice(["slli", "srli", "srai"])
        return [f"{op} {r(rng)}, {r(rng)}, {rng.randrange(32)}"]
    if k < 60:
        return [f"lui {r(rng)}, {rng.randrange(1 << 20)}"]
    if k < 72:
        op = rng.choice(["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"])
        return [f"{op} {r(rng)}, {r(rng)}, {r(rng)}"]
    if k < 82:
        size, op = rng.choice([(4, "lw"), (2, "lh"), (2, "lhu"), (1, "lb"), (1, "lbu")])
        off = DATA_OFF + rng.randrange(DATA_BYTES // size) * size
        return [f"{op} {r(rng)}, {off}(s11)"]
    if k < 92:
        size, op = rng.choice([(4, "sw"), (2, "sh"), (1, "sb")])
        off = DATA_OFF + rng.randrange(DATA_BYTES // size) * size
        return [f"{op} {r(rng)}, {off}(s11)"]
    br = rng.choice(["beq", "bne", "blt", "bge", "bltu", "bgeu"])
    skipped = f"addi {r(rng)}, {r(rng)}, {imm12(rng)}"
    return [f"{br} {r(rng)}, {r(rng)}, {lbl}f", skipped, f"{lbl}:"]


def fp_op(rng, flen):
    fmts = ["s", "d"] if flen == 64 else ["s"]
    t = rng.choice(fmts)
    rm = rng.choice(RMS)
    k = rng.randrange(100)
    if k < 25:
        op = rng.choice(["fadd", "fsub", "fmul"])
        return [f"{op}.{t} {fr(rng)}, {fr(rng)}, {fr(rng)}, {rm}"]
    if k < 37:
        op = rng.choice(["fmadd", "fmsub", "fnmadd", "fnmsub"])
        return [f"{op}.{t} {fr(rng)}, {fr(rng)}, {fr(rng)}, {fr(rng)}, {rm}"]
    if k < 42:
        return [f"fdiv.{t} {fr(rng)}, {fr(rng)}, {fr(rng)}, {rm}"]
    if k < 45:
        return [f"fsqrt.{t} {fr(rng)}, {fr(rng)}, {rm}"]
    if k < 53:
        op = rng.choice(["fmin", "fmax", "fsgnj", "fsgnjn", "fsgnjx"])
        return [f"{op}.{t} {fr(rng)}, {fr(rng)}, {fr(rng)}"]
    if k < 60:
        op = rng.choice(["feq", "flt", "fle"])
        return [f"{op}.{t} {r(rng)}, {fr(rng)}, {fr(rng)}"]
    if k < 63:
        return [f"fclass.{t} {r(rng)}, {fr(rng)}"]
    if k < 70:
        op = rng.choice(["fcvt.w", "fcvt.wu"])
        return [f"{op}.{t} {r(rng)}, {fr(rng)}, {rm}"]
    if k < 76:
        op = rng.choice(["w", "wu"])
        # Integer to FP64 is exact: no rounding-mode operand.
        return [f"fcvt.{t}.{op} {fr(rng)}, {r(rng)}" + (f", {rm}" if t == "s" else "")]
    if k < 80 and flen == 64:
        return [rng.choice([f"fcvt.s.d {fr(rng)}, {fr(rng)}, {rm}",
                            f"fcvt.d.s {fr(rng)}, {fr(rng)}"])]
    if k < 84:
        return [rng.choice([f"fmv.x.w {r(rng)}, {fr(rng)}", f"fmv.w.x {fr(rng)}, {r(rng)}"])]
    if k < 92:
        if t == "d":
            return [f"fld {fr(rng)}, {DATA_OFF + 8 * rng.randrange(DATA_BYTES // 8)}(s11)"]
        return [f"flw {fr(rng)}, {DATA_OFF + 4 * rng.randrange(DATA_BYTES // 4)}(s11)"]
    if t == "d":
        return [f"fsd {fr(rng)}, {DATA_OFF + 8 * rng.randrange(DATA_BYTES // 8)}(s11)"]
    return [f"fsw {fr(rng)}, {DATA_OFF + 4 * rng.randrange(DATA_BYTES // 4)}(s11)"]


def special_word(rng, flen):
    """Operand words with FP special values among random ones."""
    k = rng.randrange(10)
    if k == 0:
        return rng.choice([0, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x00000001,
                           0x3f800000, 0xbf800000, 0x7f7fffff, 0x00800000])
    if k == 1:
        return rng.randrange(1 << 8)
    if k < 6:
        # FP32 values of moderate exponent, so arithmetic stays finite for a while.
        return (rng.randrange(2) << 31) | (rng.randrange(100, 155) << 23) | rng.randrange(1 << 23)
    return rng.randrange(1 << 32)


def hart_body(rng, h, flen, n):
    out = [f"rnd_body_{h}:"]
    lbl = 10
    for _ in range(n):
        if rng.randrange(100) < 45:
            ins = fp_op(rng, flen)
        else:
            ins = int_op(rng, lbl)
            lbl += 2
        out += ins
    out.append("j rnd_private_end")
    return out


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--cfg", default="edge_main")
    ap.add_argument("--out", default=".")
    ap.add_argument("--variant", type=int, default=1)
    a = ap.parse_args()
    harts, flen = CFGS[a.cfg]
    rng = random.Random(1000 * a.variant + harts)
    n_ops = 160 if harts > 2 else 300
    L = []
    w = L.append
    w("/* Generated by dv/tests/cases/rnd_multi/gen.py: do not edit. */")
    w("#include \"nj_kernel_regs.h\"")
    w(f"#define RND_HARTS {harts}")
    w("  .text")
    w("  .globl main")
    w("main:")
    w("  mv s1, ra")
    w("  la t0, rnd_priv")
    w(f"  li t1, {PRIV_BYTES}")
    w("  mul t1, t1, a0")
    w("  add s11, t0, t1")
    w("  la s10, rnd_shared")
    w(f"  csrwi frm, {rng.randrange(5)}")
    # FP and integer registers from the private region's initial words.
    for i in range(32):
        if flen == 64:
            w(f"  fld f{i}, {8 * i}(s11)")
        else:
            w(f"  flw f{i}, {8 * i}(s11)")
    for i, reg in enumerate(POOL):
        w(f"  lw {reg}, {4 * i}(s11)")
    # Dispatch to the hart's own body.
    for h in range(harts):
        w(f"  li t0, {h}")
        w(f"  beq s0, t0, rnd_body_{h}")
    w("  j rnd_private_end")
    for h in range(harts):
        L.extend("  " + x if not x.endswith(":") else x for x in hart_body(rng, h, flen, n_ops))
    w("  .globl rnd_private_end")
    w("rnd_private_end:")
    # Results of the private phase into the region (compared with the model at the end).
    for i, reg in enumerate(POOL):
        w(f"  sw {reg}, {4 * i}(s11)")
    w("  csrr t0, fflags")
    w(f"  sw t0, {4 * len(POOL)}(s11)")
    for i in range(32):
        if flen == 64:
            w(f"  fsd f{i}, {DATA_OFF + DATA_BYTES - 256 + 8 * i}(s11)")
        else:
            w(f"  fsw f{i}, {DATA_OFF + DATA_BYTES - 256 + 8 * i}(s11)")
    # Count of harts past their private phase (for Spike, which has no barrier).
    w("  li t0, 1")
    w("  amoadd.w zero, t0, (s10)")
    # Shared phase: one commutative AMO kind per shared word, values depend on the hart.
    for k, (op, _) in enumerate(AMO_WORDS):
        for j in range(3):
            v = rng.randrange(1 << 32)
            w(f"  li t1, {v - (1 << 32) if v >= 1 << 31 else v}")
            w(f"  slli t2, s0, {rng.randrange(8)}")
            w(f"  xor t1, t1, t2")
            w(f"  addi t5, s10, {4 * (k + 2)}")
            w(f"  {op} {'t3' if j != 1 else 'zero'}, t1, (t5)")
    # LR/SC increments of a shared word.
    w(f"  li t4, {LRSC_ROUNDS}")
    w("  addi t5, s10, 4")
    w("1:")
    w("  lr.w t0, (t5)")
    w("  addi t0, t0, 1")
    w("  sc.w t1, t0, (t5)")
    w("  bnez t1, 1b")
    w("  addi t4, t4, -1")
    w("  bnez t4, 1b")
    # Hardware barrier, then the shared words are final.
    w("  li t0, NJ_CTRL_BASE")
    w("  lw t1, NJ_CTRL_BARRIER(t0)")
    for k in range(len(AMO_WORDS) + 2):
        w(f"  lw t1, {4 * k}(s10)")
        w(f"  sw t1, {DATA_OFF + 4 * k}(s11)")
    # Check the LR/SC total: RND_HARTS * LRSC_ROUNDS.
    w("  lw t1, 4(s10)")
    w(f"  li t2, {harts * LRSC_ROUNDS}")
    w("  li a0, 0")
    w("  beq t1, t2, 2f")
    w("  li a0, 0x55")
    w("2:")
    # Hart 0 returns only when every hart has finished its private phase.
    w("  bnez s0, 4f")
    w("3:")
    w("  lw t1, 0(s10)")
    w(f"  li t2, {harts}")
    w("  bne t1, t2, 3b")
    w("4:")
    w("  mv ra, s1")
    w("  ret")
    # Data: private regions (initial register values, operands), shared words.
    w("  .data")
    w("  .balign 64")
    w("  .globl rnd_priv")
    w("rnd_priv:")
    for h in range(harts):
        for i in range(PRIV_BYTES // 4):
            w(f"  .word {special_word(rng, flen):#010x}")
    # Host scratch area: written and read back by the host while the harts compute (no hart
    # touches it).
    w("  .balign 64")
    w("  .globl rnd_host_area")
    w("rnd_host_area:")
    w("  .fill 128, 4, 0")
    w("  .balign 64")
    w("  .globl rnd_shared")
    w("rnd_shared:")
    w("  .word 0")  # harts past the private phase
    w("  .word 0")  # LR/SC counter
    for op, init in AMO_WORDS:
        w(f"  .word {init & 0xffffffff:#010x}")
    w("  .balign 8")
    with open(os.path.join(a.out, "rnd_prog.S"), "w") as f:
        f.write("\n".join(L) + "\n")


if __name__ == "__main__":
    main()
