#!/usr/bin/env python3
"""Build-time generator of the core bench (run by dv/run.py before the Verilator build,
with the build output directory as its argument).

For every program in cases/*.S and every random program (generated here from fixed seeds)
it compiles the program with crt.S and link.ld, writes <name>.hex (address and data words
for the bench's memory models) and <name>.sym (symbols, for the latency figures), and,
unless the program says "bench: no-spike", runs Spike on it and writes <name>.exp, the
expected commit list the bench compares the core's commit trace with: one line per
commit or exception, "kind pc instr rd value care" (kind 1 = exception, care 0 = value
not compared, for counter and identification CSR reads whose values are implementation's).
"""
import os
import random
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
CC = "riscv64-unknown-elf-gcc"
MARCH = "rv32ima_zicsr_zifencei"
SPIKE_ISA = "rv32ima_zicsr_zicntr_zifencei"
TOHOST = 0x8007F000
# The configuration's TCDM size and FLEN (edge_main here; a bench of another configuration
# sets them before main()).
TCDM_BYTES = 0x20000
FLEN = 64


def mem_args():
    return f"-m0x80000000:0x80000,0x10000000:{TCDM_BYTES:#x},0x10080000:0x2000"

RANDOM_SEEDS = [1, 2, 3, 4, 5, 6, 7, 8]
# CSRs whose read values belong to the implementation (counters, misa, IDs).
DONT_CARE_CSRS = {0xB00, 0xB02, 0xB80, 0xB82, 0xC00, 0xC01, 0xC02, 0xC80, 0xC81, 0xC82,
                  0x301, 0xF11, 0xF12, 0xF13}


def run(cmd, **kw):
    p = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, **kw)
    if p.returncode:
        sys.stderr.write(" ".join(cmd) + "\n" + p.stdout)
        raise SystemExit(f"command failed: {cmd[0]}")
    return p.stdout


def compile_prog(src, out, name, env=None):
    """env: include folders and start-up files in place of crt.S and nj_core_tb.h."""
    elf = os.path.join(out, name + ".elf")
    if env is None:
        env = ["-I", HERE, os.path.join(HERE, "crt.S")]
    run([CC, f"-march={MARCH}", "-mabi=ilp32", "-nostdlib", "-nostartfiles",
         "-Wl,--no-warn-rwx-segments", f"-DNJ_TCDM_BYTES={TCDM_BYTES:#x}", f"-DNJ_FLEN={FLEN}",
         "-T", os.path.join(HERE, "link.ld")] + env + [src, "-o", elf])
    vlog = run(["riscv64-unknown-elf-objcopy", "-O", "verilog", elf, "/dev/stdout"])
    words = {}
    addr = 0
    for line in vlog.splitlines():
        line = line.strip()
        if line.startswith("@"):
            addr = int(line[1:], 16)
            continue
        for b in line.split():
            w = addr & ~3
            words[w] = words.get(w, 0) | (int(b, 16) << (8 * (addr & 3)))
            addr += 1
    with open(os.path.join(out, name + ".hex"), "w") as f:
        for a in sorted(words):
            f.write(f"{a:08x} {words[a]:08x}\n")
    syms = run(["riscv64-unknown-elf-nm", elf])
    with open(os.path.join(out, name + ".sym"), "w") as f:
        for line in syms.splitlines():
            p = line.split()
            if len(p) == 3:
                f.write(f"{p[2]} {p[0]}\n")
    with open(os.path.join(out, name + ".dis"), "w") as f:
        f.write(run(["riscv64-unknown-elf-objdump", "-d", elf]))
    return elf


def spike_dtb(out):
    dts = run(["spike", f"--isa={SPIKE_ISA}", "--priv=m", "-m0x80000000:0x80000",
               "--dump-dts", "none"])
    dts = re.sub(r"\n\s*ns16550@10000000 \{.*?\n\s*\};", "", dts, flags=re.S)
    dts = re.sub(r"\n\s*stdout-path = [^;]*;", "", dts)
    dts = dts.replace("reg = <0x00 0x80000000 0x00 0x80000>;",
                      "reg = <0x00 0x80000000 0x00 0x80000 0x00 0x10000000 0x00 "
                      f"{TCDM_BYTES:#x} 0x00 0x10080000 0x00 0x2000>;")
    path = os.path.join(out, "spike.dts")
    with open(path, "w") as f:
        f.write(dts)
    dtb = os.path.join(out, "spike.dtb")
    run(["dtc", "-q", "-I", "dts", "-O", "dtb", path, "-o", dtb])
    return dtb


COMMIT_RE = re.compile(r"core\s+\d+: (\d) (0x[0-9a-f]+) \((0x[0-9a-f]+)\)(.*)")
EXC_RE = re.compile(r"core\s+\d+: exception (\w+), epc (0x[0-9a-f]+)")


def program_pc(pc):
    """Code of the program (the external path or the TCDM), not Spike's boot ROM."""
    return 0x80000000 <= pc < 0x80100000 or 0x10000000 <= pc < 0x10000000 + TCDM_BYTES


def spike_expect(elf, dtb, out, name):
    log = os.path.join(out, name + ".spike.log")
    subprocess.run(["spike", "-l", "--log-commits", f"--log={log}", f"--isa={SPIKE_ISA}",
                    "--priv=m", f"--dtb={dtb}", mem_args(), "--instructions=3000000", elf],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, timeout=300)
    exp = []
    done = False
    with open(log, errors="replace") as f:
        for line in f:
            m = EXC_RE.match(line)
            if m:
                pc = int(m.group(2), 16)
                if program_pc(pc):
                    exp.append((1, pc, 0, 0, 0, 0))
                continue
            m = COMMIT_RE.match(line)
            if not m:
                continue
            pc = int(m.group(2), 16)
            if not program_pc(pc):
                continue
            insn = int(m.group(3), 16)
            rest = m.group(4)
            regs = [(int(r), int(v, 16))
                    for r, v in re.findall(r"\bx(\d+)\s+(0x[0-9a-f]+)", rest)]
            rd, val = regs[0] if regs else (0, 0)
            care = 1
            if (insn & 0x7f) == 0x73 and (insn >> 12) & 7 and (insn >> 20) in DONT_CARE_CSRS:
                care = 0
            exp.append((0, pc, insn, rd, val, care))
            if re.search(r"mem 0x%08x 0x" % TOHOST, rest):
                done = True
                break
    if not done:
        raise SystemExit(f"{name}: Spike did not reach the store to tohost (see {log})")
    with open(os.path.join(out, name + ".exp"), "w") as f:
        for e in exp:
            f.write("%d %08x %08x %d %08x %d\n" % e)
    return len(exp)


# ---------------------------------------------------------------------------------------
# Random instruction streams
# ---------------------------------------------------------------------------------------
# Registers of the random streams: s0/s1 hold the data bases, s2 the loop count, s3 an
# address that faults, gp and tp belong to the trap handler.
POOL = [5, 6, 7, 10, 11, 12, 13, 14, 15, 16, 17, 20, 21, 22, 23, 24, 25, 26, 27,
        28, 29, 30, 31]
ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_I = ["slli", "srli", "srai"]
MUL = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
AMO = ["amoswap.w", "amoadd.w", "amoxor.w", "amoand.w", "amoor.w", "amomin.w", "amomax.w",
       "amominu.w", "amomaxu.w"]
BR = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
SPECIAL = [0, 1, -1, 0x7fffffff, -0x80000000, 0x80, 0xff, 0xffff, -2]
DATA_BYTES = 2048
EXT_BYTES = 512


class RandProg:
    def __init__(self, seed):
        self.r = random.Random(seed)
        self.lines = []
        self.label = 0
        self.recent = []

    def reg(self):
        return self.r.choice(POOL)

    def src(self):
        # Prefer recently written registers: back-to-back hazards and bypasses.
        if self.recent and self.r.random() < 0.6:
            return self.r.choice(self.recent[-3:])
        return self.reg()

    def dst(self, forbid=()):
        while True:
            d = self.reg()
            if d not in forbid:
                self.recent.append(d)
                return d

    def emit(self, s):
        self.lines.append("  " + s)

    def lab(self, kind):
        self.label += 1
        return f".L{kind}{self.label}"

    def one(self, allow_ctrl=True, forbid=()):
        r = self.r
        k = r.random()
        if k < 0.22:
            self.emit(f"{r.choice(ALU_RR)} x{self.dst(forbid)}, x{self.src()}, x{self.src()}")
        elif k < 0.36:
            imm = r.randint(-2048, 2047)
            self.emit(f"{r.choice(ALU_RI)} x{self.dst(forbid)}, x{self.src()}, {imm}")
        elif k < 0.42:
            self.emit(f"{r.choice(SHIFT_I)} x{self.dst(forbid)}, x{self.src()}, {r.randint(0, 31)}")
        elif k < 0.46:
            v = r.choice(SPECIAL) if r.random() < 0.5 else r.randint(-2**31, 2**31 - 1)
            self.emit(f"li x{self.dst(forbid)}, {v}")
        elif k < 0.48:
            op = r.choice(["lui", "auipc"])
            self.emit(f"{op} x{self.dst(forbid)}, {r.randint(0, 0xfffff)}")
        elif k < 0.58:
            self.emit(f"{r.choice(MUL)} x{self.dst(forbid)}, x{self.src()}, x{self.src()}")
        elif k < 0.72:
            op, size = r.choice([("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4)])
            base, span = ("s0", DATA_BYTES) if r.random() < 0.8 else ("s1", EXT_BYTES)
            off = r.randrange(0, span, size)
            self.emit(f"{op} x{self.dst(forbid)}, {off}({base})")
        elif k < 0.84:
            op, size = r.choice([("sb", 1), ("sh", 2), ("sw", 4)])
            base, span = ("s0", DATA_BYTES) if r.random() < 0.8 else ("s1", EXT_BYTES)
            off = r.randrange(0, span, size)
            self.emit(f"{op} x{self.src()}, {off}({base})")
        elif k < 0.89:
            a = self.dst(forbid)
            self.emit(f"addi x{a}, s0, {r.randrange(0, DATA_BYTES, 4)}")
            if r.random() < 0.25:
                d = self.dst(tuple(forbid) + (a,))
                self.emit(f"lr.w x{d}, (x{a})")
                self.emit(f"sc.w x{self.dst(forbid)}, x{self.src()}, (x{a})")
            else:
                self.emit(f"{r.choice(AMO)} x{self.dst(forbid)}, x{self.src()}, (x{a})")
        elif k < 0.91:
            self.emit(f"csrrw x{self.dst(forbid)}, mscratch, x{self.src()}")
        elif k < 0.925:
            # A precise exception among in-flight loads, multiplies and divides; the
            # handler (x3, x4 only) returns behind it.
            t = r.choice(["illegal", "ecall", "ebreak", "mis_ld", "mis_st", "fault"])
            if t == "illegal":
                self.emit(".word 0")
            elif t in ("ecall", "ebreak"):
                self.emit(t)
            elif t == "mis_ld":
                self.emit(f"{r.choice(['lh', 'lw', 'lhu'])} x{self.dst(forbid)}, "
                          f"{r.randrange(1, DATA_BYTES - 4, 2) | 1}(s0)")
            elif t == "mis_st":
                self.emit(f"sw x{self.src()}, {r.randrange(0, DATA_BYTES - 4) | 1}(s0)")
            else:
                self.emit(f"lw x{self.dst(forbid)}, 0(s3)")
        elif allow_ctrl and k < 0.96:
            l = self.lab("f")
            self.emit(f"{r.choice(BR)} x{self.src()}, x{self.src()}, {l}")
            for _ in range(r.randint(1, 4)):
                self.one(False, forbid)
            self.lines.append(f"{l}:")
        elif allow_ctrl and k < 0.98:
            l = self.lab("j")
            if r.random() < 0.5:
                self.emit(f"jal x1, {l}")
            else:
                t = self.dst(forbid)
                self.emit(f"la x{t}, {l}")
                self.emit(f"jalr x1, 0(x{t})")
            self.one(False, forbid)
            self.lines.append(f"{l}:")
        elif allow_ctrl:
            l = self.lab("b")
            self.emit(f"li s2, {r.randint(1, 5)}")
            self.lines.append(f"{l}:")
            for _ in range(r.randint(1, 5)):
                self.one(False, forbid=(18,))
            self.emit("addi s2, s2, -1")
            self.emit(f"{r.choice(['bnez s2,', 'bgtz s2,'])} {l}")
        else:
            self.emit(f"add x{self.dst(forbid)}, x{self.src()}, x{self.src()}")

    def build(self, n):
        out = ["/* Random instruction stream generated by gen.py (fixed seed). */",
               '#include "nj_core_tb.h"', "  .text", "  .globl main", "main:",
               "  li s0, TCDM_BASE + 0x1000", "  li s1, EXT_DATA",
               "  csrw mscratch, x0  /* not reset */",
               "  li s3, TCDM_END", "  la gp, rand_trap", "  csrw mtvec, gp"]
        for r_ in POOL:
            self.emit(f"li x{r_}, {self.r.randint(-2**31, 2**31 - 1)}")
        for _ in range(n):
            self.one()
        # Read back both data regions: every stored byte reaches a compared register.
        self.emit("li t0, 0")
        self.emit("li t1, 0")
        self.lines.append(".Lsum1:")
        self.emit("add t2, s0, t0")
        self.emit("lw t3, 0(t2)")
        self.emit("add t1, t1, t3")
        self.emit("addi t0, t0, 4")
        self.emit(f"li t4, {DATA_BYTES}")
        self.emit("blt t0, t4, .Lsum1")
        self.emit("li t0, 0")
        self.lines.append(".Lsum2:")
        self.emit("add t2, s1, t0")
        self.emit("lw t3, 0(t2)")
        self.emit("add t1, t1, t3")
        self.emit("addi t0, t0, 4")
        self.emit(f"li t4, {EXT_BYTES}")
        self.emit("blt t0, t4, .Lsum2")
        self.lines.append("  PASS")
        self.lines += ["  .align 2", "rand_trap:", "  csrr gp, mepc", "  addi gp, gp, 4",
                       "  csrw mepc, gp", "  csrr tp, mcause", "  mret"]
        data = ["  .data", "  .align 3", ".Lpad: .space 0x1000"]
        data += [f"  .word {self.r.getrandbits(32):#010x}" for _ in range(DATA_BYTES // 4)]
        data += ["  .section .extdata, \"aw\""]
        data += [f"  .word {self.r.getrandbits(32):#010x}" for _ in range(EXT_BYTES // 4)]
        return "\n".join(out + self.lines + data) + "\n"


REQUIRED = {
    "RV32I": "lui auipc jal jalr beq bne blt bge bltu bgeu lb lh lw lbu lhu sb sh sw addi "
             "slti sltiu xori ori andi slli srli srai add sub sll slt sltu xor srl sra or and "
             "fence fence.i ecall ebreak".split(),
    "M": "mul mulh mulhsu mulhu div divu rem remu".split(),
    "A": "lr.w sc.w amoswap.w amoadd.w amoxor.w amoand.w amoor.w amomin.w amomax.w "
         "amominu.w amomaxu.w".split(),
    "Zicsr": "csrrw csrrs csrrc csrrwi csrrsi csrrci".split(),
    "privileged": "mret wfi".split(),
}


def mnemonics(elf):
    """PC to canonical mnemonic (no aliases, ordering suffixes of AMOs removed)."""
    out = {}
    for line in run(["riscv64-unknown-elf-objdump", "-d", "-M", "no-aliases", elf]).splitlines():
        m = re.match(r"\s*([0-9a-f]+):\s+[0-9a-f]{8}\s+(\S+)", line)
        if m:
            out[int(m.group(1), 16)] = re.sub(r"\.(aqrl|aq|rl)$", "", m.group(2))
    return out


def write_coverage(out, executed, present):
    """Instructions executed in the Spike-compared programs (from the expected commit
    lists, traps included) and present in the self-checking ones."""
    with open(os.path.join(out, "coverage.txt"), "w") as f:
        for group, names in REQUIRED.items():
            done = [n for n in names if n in executed]
            static = [n for n in names if n not in executed and n in present]
            missing = [n for n in names if n not in executed and n not in present]
            f.write(f"{group}: compared with Spike {len(done)}/{len(names)}")
            if static:
                f.write(f"; self-checking programs only: {' '.join(static)}")
            if missing:
                f.write(f"; NOT COVERED: {' '.join(missing)}")
            f.write("\n")


def main(extra=(), skip=()):
    """extra: (name, source, env) of further programs; skip: names of cases/ not built."""
    out = os.path.abspath(sys.argv[1] if len(sys.argv) > 1 else ".")
    os.makedirs(out, exist_ok=True)
    dtb = spike_dtb(out)
    progs = []
    for f in sorted(os.listdir(os.path.join(HERE, "cases"))):
        if f.endswith(".S") and f[:-2] not in skip:
            progs.append((f[:-2], os.path.join(HERE, "cases", f), None))
    for seed in RANDOM_SEEDS:
        name = f"rand_s{seed}"
        path = os.path.join(out, name + ".S")
        with open(path, "w") as f:
            f.write(RandProg(seed).build(1500))
        progs.append((name, path, None))
    progs += list(extra)
    executed = set()
    present = set()
    for name, src, env in progs:
        elf = compile_prog(src, out, name, env)
        mn = mnemonics(elf)
        if "bench: no-spike" in open(src).read():
            present.update(mn.values())
            print(f"{name}: compiled (self-checking, no Spike comparison)")
            continue
        n = spike_expect(elf, dtb, out, name)
        for line in open(os.path.join(out, name + ".exp")):
            pc = int(line.split()[1], 16)
            if pc in mn:
                executed.add(mn[pc])
        print(f"{name}: {n} expected commits")
    write_coverage(out, executed, present)


if __name__ == "__main__":
    main()
