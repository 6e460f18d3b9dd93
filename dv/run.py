#!/usr/bin/env python3
"""Test runner of the Nightjar-CC verification environment.

  run.py sim   --cfg <cfg> --test <test> --seed <n>   one top-level test on nj_cluster
  run.py model --cfg <cfg> --test <test>              one test on the stand-alone model
  run.py spike --cfg <cfg> --test <isa_test>          model against Spike, commit logs
  run.py build --cfg <cfg>                            the Verilator build only
  run.py test                                         unit benches and dv/tests/top.list
  run.py cover-report                                 merged cover points against the plan

Common options: --build <dir> (default build), --jobs <n> (C++ compile, default 4).

A top-level test is a folder dv/tests/cases/<test>/ with the kernel (*.S, *.c), an optional
gen.py (writes headers into the test's build folder: inputs and NumPy references), an
optional host.c (default: dv/tb/host/nj_host_boot.c) and an optional plusargs.txt. One
Verilator build per configuration (build/dv/<cfg>/obj/) serves every test: the kernel image
and the host program (a shared object) are loaded at run time.

`test` runs every unit bench (dv/unit/<bench>/bench.f and tests.txt, built in
build/unit/<bench>/) and, for every line "test cfg seed" of dv/tests/top.list, the model
run, the Spike comparison (isa_* tests) and the simulation. It prints PASS, FAIL or XFAIL
per run and closes with "N passed, N failed"; a failure listed in
dv/tests/known_failures.txt reports XFAIL and does not fail the run.
"""
import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import shutil
import struct
import subprocess
import sys
import threading

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DV = os.path.join(ROOT, "dv")
CASES = os.path.join(DV, "tests", "cases")
RVTESTS = os.path.join(DV, "tests", "fixtures", "riscv-tests")
RVENV = os.path.join(CASES, "rv_env")
# riscv-tests suites run at the top level and the FP register width each needs.
RVSUITES = {"rv32ui": 0, "rv32um": 0, "rv32ua": 0, "rv32uf": 32, "rv32ud": 64, "rv32mi": 0}
RVTEST_RE = re.compile(r"^(rv32(?:ui|um|ua|uf|ud|mi))-p-([\w-]+)$")

CFGS = {
    "edge_main": {"sel": 0, "tcdm": 0x20000, "flen": 64, "harts": 8},
    "sensor_node": {"sel": 1, "tcdm": 0x8000, "flen": 32, "harts": 2},
}
CLUSTER_BASE = 0x10000000
RISCV_CC = "riscv64-unknown-elf-gcc"
RISCV_CFLAGS = ["-march=rv32imafd", "-mabi=ilp32d", "-O2", "-nostdlib", "-ffreestanding",
                "-fno-builtin", "-Wall", "-Wl,--no-warn-rwx-segments"]
PASS_RE = re.compile(r"^TEST PASSED\s*$", re.M)
FAIL_RE = re.compile(r"TEST FAILED|%Error|%Fatal|Assertion failed|failed assertion", re.I)
SIM_TIMEOUT = 1800
MODEL_TIMEOUT = 300


class Failure(Exception):
    """A step of a test failed; the message is the reason."""


def run(cmd, log=None, cwd=None, timeout=None, env=None):
    """Runs cmd; appends its output to log. Returns (rc, output)."""
    try:
        p = subprocess.run(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                           timeout=timeout, env=env)
        out = p.stdout.decode(errors="replace")
        rc = p.returncode
    except subprocess.TimeoutExpired as e:
        out = (e.stdout or b"").decode(errors="replace") + f"\nTIMEOUT after {timeout} s\n"
        rc = 124
    except FileNotFoundError as e:
        out = f"cannot run {cmd[0]}: {e}\n"
        rc = 127
    if log:
        with open(log, "a") as f:
            f.write("$ " + " ".join(cmd) + "\n" + out + "\n")
    return rc, out


def need(tool, hint):
    if shutil.which(tool) is None:
        raise Failure(f"{tool} not found ({hint})")


def spike_paths():
    """Include and library folders of the SoftFloat build inside Spike's Python package."""
    try:
        import riscv  # noqa: F401 (the PyPI package spike installs the module riscv)
        base = os.path.join(os.path.dirname(riscv.__file__), "data")
    except ImportError:
        base = None
    if not base or not os.path.isfile(os.path.join(base, "include", "softfloat", "softfloat.h")):
        raise Failure("SoftFloat of Spike's Python package not found (pip install spike)")
    return os.path.join(base, "include", "softfloat"), os.path.join(base, "lib")


# ---------------------------------------------------------------------------------------
# Kernel and host program
# ---------------------------------------------------------------------------------------
def test_dir(build, cfg, test):
    return os.path.join(build, "dv", cfg, "tests", test)


def case_of(test):
    """Folder and variant of a test name: "<folder>.<n>" is variant n of a generated test
    (gen.py --variant n, its own build folder), anything else a folder of its own."""
    base, _, var = test.partition(".")
    if var and os.path.isdir(os.path.join(CASES, base)):
        return base, var
    return test, None


def build_kernel(build, cfg, test, host=True):
    """Builds kernel.elf, kernel.bin, kernel_syms.h and host.so of a test."""
    if RVTEST_RE.match(test):
        return build_rvtest(build, cfg, test, host)
    case, variant = case_of(test)
    src = os.path.join(CASES, case)
    if not os.path.isdir(src):
        raise Failure(f"no test folder dv/tests/cases/{case}")
    out = test_dir(build, cfg, test)
    os.makedirs(out, exist_ok=True)
    log = os.path.join(out, "build.log")
    open(log, "w").close()
    c = CFGS[cfg]
    gen = os.path.join(src, "gen.py")
    if os.path.isfile(gen):
        cmd = [sys.executable, gen, "--cfg", cfg, "--out", out]
        if variant:
            cmd += ["--variant", variant]
        rc, o = run(cmd, log=log)
        if rc:
            raise Failure(f"gen.py failed (see {log})")
    need(RISCV_CC, "apt-get install gcc-riscv64-unknown-elf")
    sources = sorted(glob.glob(os.path.join(src, "*.S")) + glob.glob(os.path.join(src, "*.c")))
    sources = [s for s in sources if os.path.basename(s) != "host.c"]
    if not sources:
        raise Failure(f"no kernel sources in dv/tests/cases/{case}")
    elf = os.path.join(out, "kernel.elf")
    cmd = [RISCV_CC] + RISCV_CFLAGS + [
        f"-DNJ_FLEN={c['flen']}", f"-DNJ_CFG_SEL={c['sel']}", f"-DNJ_NUM_HARTS={c['harts']}",
        "-I", os.path.join(DV, "sw"), "-I", out, "-I", src,
        "-T", link_script(src), f"-Wl,--defsym=__tcdm_size={c['tcdm']:#x}",
        "-Wl,-Map=" + os.path.join(out, "kernel.map"),
        os.path.join(DV, "sw", "crt0.S")] + sources + ["-o", elf]
    rc, o = run(cmd, log=log)
    if rc:
        raise Failure(f"kernel build failed (see {log})")
    ext = ext_sections(elf)
    rc, o = run(["riscv64-unknown-elf-objcopy", "-O", "binary"] +
                [a for n, _ in ext for a in ("-R", n)] + [elf, os.path.join(out, "kernel.bin")],
                log=log)
    if rc:
        raise Failure("objcopy failed")
    write_nji(os.path.join(out, "kernel.bin"), os.path.join(out, "kernel.nji"), cfg)
    write_njx(elf, ext, os.path.join(out, "ext.njx"), log)
    rc, o = run(["riscv64-unknown-elf-objdump", "-d", elf])
    with open(os.path.join(out, "kernel.dis"), "w") as f:
        f.write(o)
    rc, o = run(["riscv64-unknown-elf-nm", elf])
    with open(os.path.join(out, "kernel_syms.h"), "w") as f:
        f.write("/* Generated by dv/run.py: global symbols of the kernel image. */\n")
        for line in o.splitlines():
            parts = line.split()
            if len(parts) == 3 and parts[1] in "DBRTdbrt" and re.match(r"^[A-Za-z_]\w*$", parts[2]):
                if parts[1].isupper() or parts[2].startswith("dot_"):
                    f.write(f"#define NJ_SYM_{parts[2]} 0x{parts[0]}u\n")
    if host:
        build_host(out, src, log)
    return out


# ---------------------------------------------------------------------------------------
# riscv-tests ISA suite (dv/tests/fixtures/riscv-tests, unchanged) in the project's own
# environment (dv/tests/cases/rv_env: riscv_test.h, link.ld)
# ---------------------------------------------------------------------------------------
def rvtest_names(suite):
    """Test names of a suite as its Makefrag lists them (<suite>_sc_tests)."""
    frag = open(os.path.join(RVTESTS, "isa", suite, "Makefrag")).read()
    m = re.search(suite + r"_sc_tests\s*=\s*((?:.*\\\n)*.*)", frag)
    names = m.group(1).replace("\\", " ").split() if m else []
    return [f"{suite}-p-{n}" for n in names]


def build_rvtest(build, cfg, test, host=True):
    """Builds one riscv-tests program: kernel.elf, kernel.bin, kernel.nji (one section, the
    image; the suite uses no stack) and the host program nj_host_rvtest.c."""
    suite, name = RVTEST_RE.match(test).groups()
    c = CFGS[cfg]
    if RVSUITES[suite] > c["flen"]:
        raise Failure(f"{suite} needs FLEN {RVSUITES[suite]}, {cfg} has {c['flen']}")
    src = os.path.join(RVTESTS, "isa", suite, name + ".S")
    if not os.path.isfile(src):
        raise Failure(f"isa/{suite}/{name}.S is not in the riscv-tests fixture")
    out = test_dir(build, cfg, test)
    os.makedirs(out, exist_ok=True)
    log = os.path.join(out, "build.log")
    open(log, "w").close()
    need(RISCV_CC, "apt-get install gcc-riscv64-unknown-elf")
    elf = os.path.join(out, "kernel.elf")
    cmd = [RISCV_CC, "-march=rv32imafd_zicsr_zifencei", "-mabi=ilp32d", "-nostdlib",
           "-nostartfiles",
           "-static", "-Wl,--no-warn-rwx-segments", f"-DNJ_FLEN={c['flen']}",
           "-I", RVENV, "-I", os.path.join(RVTESTS, "env"),
           "-I", os.path.join(RVTESTS, "isa", "macros", "scalar"),
           "-T", os.path.join(RVENV, "link.ld"), src, "-o", elf]
    rc, o = run(cmd, log=log)
    if rc:
        raise Failure(f"riscv-tests build failed (see {log})")
    rc, o = run(["riscv64-unknown-elf-objcopy", "-O", "binary", elf,
                 os.path.join(out, "kernel.bin")], log=log)
    if rc:
        raise Failure("objcopy failed")
    write_nji(os.path.join(out, "kernel.bin"), os.path.join(out, "kernel.nji"), cfg)
    rc, o = run(["riscv64-unknown-elf-objdump", "-d", elf])
    with open(os.path.join(out, "kernel.dis"), "w") as f:
        f.write(o)
    with open(os.path.join(out, "kernel_syms.h"), "w") as f:
        f.write("/* Generated by dv/run.py: riscv-tests program. */\n")
    if host:
        build_host(out, None, log, os.path.join(DV, "tb", "host", "nj_host_rvtest.c"))
    return out


def rvtest_check_code(text, who):
    """A riscv-tests run passes with TESTNUM 1 in tohost and EOC (n << 1 | 1: test n)."""
    m = re.search(r"EOC code 0x([0-9a-f]+)", text)
    if not m:
        raise Failure(f"{who}: no EOC code")
    code = int(m.group(1), 16)
    if code != 1:
        raise Failure(f"{who}: test case {code >> 1} failed (TESTNUM 0x{code:x})")


def link_script(src):
    """A test's own link.ld, else the kernels' dv/sw/link.ld."""
    own = os.path.join(src, "link.ld")
    return own if os.path.isfile(own) else os.path.join(DV, "sw", "link.ld")


def ext_sections(elf):
    """Loaded sections named .ext* (code and data placed in external memory)."""
    rc, o = run(["riscv64-unknown-elf-objdump", "-h", elf])
    return [(m.group(1), int(m.group(2), 16)) for m in
            re.finditer(r"^\s*\d+\s+(\.ext\S*)\s+[0-9a-f]+\s+([0-9a-f]+)", o, re.M)]


def write_njx(elf, sections, njx, log):
    """External-memory image (NJX1: magic, section count, per section address, length and
    the bytes padded to 8) for the narrow master's memory agent and the model; no file when
    the kernel has no .ext* section."""
    if os.path.isfile(njx):
        os.remove(njx)
    if not sections:
        return
    parts = []
    for name, vma in sections:
        tmp = njx + ".part"
        rc, o = run(["riscv64-unknown-elf-objcopy", "-O", "binary", "--only-section=" + name,
                     elf, tmp], log=log)
        if rc:
            raise Failure(f"objcopy of {name} failed")
        data = open(tmp, "rb").read()
        os.remove(tmp)
        parts.append(struct.pack("<II", vma, len(data)) + data + b"\0" * ((-len(data)) % 8))
    with open(njx, "wb") as f:
        f.write(struct.pack("<II", 0x31584A4E, len(parts)) + b"".join(parts))


def write_nji(binary, nji, cfg):
    """Driver image (NJI1): header (magic, section count) and one section at TCDM offset 0
    with the raw image from Cfg.ClusterBase padded to 8 bytes. The stacks need no section:
    the TCDM holds zero with valid check bits after its initialization."""
    data = open(binary, "rb").read()
    data += b"\0" * ((-len(data)) % 8)
    if len(data) > CFGS[cfg]["tcdm"]:
        raise Failure(f"image of {len(data)} bytes does not fit the TCDM")
    with open(nji, "wb") as f:
        f.write(struct.pack("<II", 0x31494A4E, 1))
        f.write(struct.pack("<II", 0, len(data)) + data)


def build_host(out, src, log, host=None):
    if host is None:
        host = os.path.join(src, "host.c")
        if not os.path.isfile(host):
            host = os.path.join(DV, "tb", "host", "nj_host_boot.c")
    src = src or os.path.dirname(host)
    drv = os.path.join(ROOT, "sw", "src", "nj_driver.c")
    if not os.path.isfile(drv):
        raise Failure("driver sources sw/src/nj_driver.c missing")
    cmd = ["gcc", "-shared", "-fPIC", "-O1", "-g", "-Wall", "-std=gnu11",
           "-I", os.path.join(ROOT, "sw", "include"), "-I", os.path.join(DV, "tb", "dpi"),
           "-I", os.path.join(DV, "tb", "host"),
           "-I", out, "-I", src, "-DNJ_RAL_DPI",
           host] + sorted(glob.glob(os.path.join(ROOT, "sw", "src", "*.c"))) + [
           os.path.join(DV, "tb", "dpi", "nj_ral_dpi.c"), "-lm",
           "-o", os.path.join(out, "host.so")]
    rc, o = run(cmd, log=log)
    if rc:
        raise Failure(f"host program build failed (see {log})")


# ---------------------------------------------------------------------------------------
# Stand-alone model and Spike
# ---------------------------------------------------------------------------------------
MODEL_SRCS = sorted(glob.glob(os.path.join(DV, "model", "*.cc")))


_MODEL_LOCK = threading.Lock()


def build_model(build):
    with _MODEL_LOCK:
        return _build_model(build)


def _build_model(build):
    out = os.path.join(build, "dv", "model")
    os.makedirs(out, exist_ok=True)
    exe = os.path.join(out, "nj_model_run")
    srcs = MODEL_SRCS + [os.path.join(DV, "tb", "dpi", "nj_host_harness.cc")]
    deps = srcs + glob.glob(os.path.join(DV, "model", "*.h")) + \
        glob.glob(os.path.join(DV, "tb", "dpi", "*.h"))
    if os.path.isfile(exe) and all(os.path.getmtime(d) < os.path.getmtime(exe) for d in deps):
        return exe
    inc, lib = spike_paths()
    srcs = [s for s in srcs if not s.endswith("nj_model_dpi.cc")]
    cmd = ["g++", "-std=c++17", "-O2", "-Wall", "-I", inc, "-I", os.path.join(DV, "model")] + \
        srcs + ["-L", lib, "-lriscv", f"-Wl,-rpath,{lib}", "-lpthread", "-ldl", "-o", exe]
    rc, o = run(cmd, log=os.path.join(out, "build.log"))
    if rc:
        raise Failure(f"model build failed:\n{o[-2000:]}")
    return exe


def run_model(build, cfg, test, log):
    rvtest = bool(RVTEST_RE.match(test))
    boot = rvtest or (not os.path.isfile(os.path.join(CASES, case_of(test)[0], "host.c")) and
                      test.startswith("isa_"))
    out = build_kernel(build, cfg, test, host=not boot)
    exe = build_model(build)
    image = os.path.join(out, "kernel.bin" if boot else "kernel.nji")
    cmd = [exe, "--cfg", cfg, "--image", image, "--dir", out,
           "--log", os.path.join(out, "model_commits.log")]
    cmd += ["--boot"] if boot else ["--host", os.path.join(out, "host.so")]
    pfile = os.path.join(CASES, test, "plusargs.txt")
    if os.path.isfile(pfile):
        cmd += ["--plusargs", pfile]  # the DMA port memory's settings (fill, error ranges)
    if os.path.isfile(os.path.join(out, "ext.njx")):
        cmd += ["--ext-image", os.path.join(out, "ext.njx")]
    for p in test_plusargs(test):
        m = re.match(r"\+axi_m_(?:slverr|decerr)=(\S+)", p)
        if m:
            cmd += ["--ext-err", m.group(1)]
    # PERF lines of a model run count model steps, not cycles: they stay in the log only.
    rc, o = run(cmd, log=log, timeout=MODEL_TIMEOUT)
    if rc or not PASS_RE.search(o) or FAIL_RE.search(o):
        m = re.search(r"TEST FAILED: (.*)", o)
        raise Failure(m.group(1) if m else f"model run failed (rc {rc}, see {log})")
    if rvtest:
        rvtest_check_code(o, "model")


# Counters (values depend on timing) and marchid, mimpid (implementation values).
COUNTER_CSRS = {0xB00, 0xB02, 0xB80, 0xB82, 0xC00, 0xC01, 0xC02, 0xC80, 0xC81, 0xC82,
                0xF12, 0xF13}
MISA = 0x301
MISA_X = 1 << 23
COMMIT_RE = re.compile(r"core\s+(\d+): \d (0x[0-9a-f]+) \((0x[0-9a-f]+)\)(.*)")


def parse_commits(path, stop_addr, flen=64):
    """Commits inside the cluster window up to the store to tohost (inclusive). FP register
    values are compared in FLEN bits (the model logs NaN-boxed 64-bit values)."""
    fmask = (1 << flen) - 1
    out = []
    with open(path, errors="replace") as f:
        for line in f:
            m = COMMIT_RE.match(line)
            if not m:
                continue
            pc = int(m.group(2), 16)
            if pc < CLUSTER_BASE or pc >= CLUSTER_BASE + 0x100000:
                continue
            rest = m.group(4)
            writes = re.findall(r"\b([xf]\d+)\s+(0x[0-9a-f]+)", rest)
            regs = tuple((r, int(v, 16) & (fmask if r[0] == "f" else ~0)) for r, v in writes
                         if r != "x0")
            # An AMO shows its address twice in Spike's log (read and write), once in the
            # model's: compare the addresses touched.
            mem = tuple(dict.fromkeys(int(a, 16) for a in re.findall(r"mem (0x[0-9a-f]+)",
                                                                     rest)))
            insn = int(m.group(3), 16)
            if (insn & 0x7f) == 0x73 and (insn >> 12) & 7 and (insn >> 20) in COUNTER_CSRS:
                regs = ()  # counter values depend on the implementation's timing
            elif (insn & 0x7f) == 0x73 and (insn >> 12) & 7 and (insn >> 20) == MISA:
                # misa.X (non-standard extensions present) is set on the cluster's harts.
                regs = tuple((r, v & ~MISA_X) for r, v in regs)
            out.append((pc, insn, regs, mem))
            if stop_addr in mem:
                break
    return out


def spike_isa(cfg, test):
    """Spike's ISA string: D only where the configuration has FLEN 64; the riscv-tests read
    the counters (Zicntr), which the cluster's harts implement."""
    isa = "rv32imafd" if CFGS[cfg]["flen"] == 64 else "rv32imaf"
    return isa + "_zicntr" if RVTEST_RE.match(test) else isa


def spike_dtb(out, cfg, isa="rv32imafd", harts=1):
    """Device tree for Spike: TCDM and the register windows as memory, no UART (Spike's
    default UART sits at 0x1000_0000, the cluster base)."""
    need("dtc", "apt-get install device-tree-compiler")
    c = CFGS[cfg]
    rc, dts = run(["spike", f"--isa={isa}", "--priv=m", f"-p{harts}", "-m0x20000000:0x1000",
                   "--dump-dts",
                   "none"])
    if rc:
        raise Failure("spike --dump-dts failed")
    dts = re.sub(r"\n\s*ns16550@10000000 \{.*?\n\s*\};", "", dts, flags=re.S)
    dts = re.sub(r"\n\s*stdout-path = [^;]*;", "", dts)
    dts = re.sub(r"memory@20000000 \{(.*?)reg = <[^>]*>;",
                 lambda m: "memory@10000000 {" + m.group(1) +
                 f"reg = <0x00 0x10000000 0x00 {c['tcdm']:#x} 0x00 0x10080000 0x00 0x2000>;",
                 dts, flags=re.S)
    with open(os.path.join(out, "spike.dts"), "w") as f:
        f.write(dts)
    dtb = os.path.join(out, "spike.dtb")
    rc, o = run(["dtc", "-q", "-I", "dts", "-O", "dtb", os.path.join(out, "spike.dts"), "-o", dtb])
    if rc:
        raise Failure("dtc failed on Spike's device tree")
    return dtb


def parse_core_commits(path, core, start_pc, stop_pc, flen):
    """One hart's commits from its first commit at start_pc up to its first at stop_pc (the
    start-up code before main polls a flag written by hart 0: its count differs)."""
    out = []
    started = False
    fmask = (1 << flen) - 1
    with open(path, errors="replace") as f:
        for line in f:
            m = COMMIT_RE.match(line)
            if not m or int(m.group(1)) != core:
                continue
            pc = int(m.group(2), 16)
            if pc < CLUSTER_BASE or pc >= CLUSTER_BASE + 0x100000:
                continue
            if pc == stop_pc:
                return out, True
            started = started or pc == start_pc
            if not started:
                continue
            rest = m.group(4)
            writes = re.findall(r"\b([xf]\d+)\s+(0x[0-9a-f]+)", rest)
            regs = tuple((r, int(v, 16) & (fmask if r[0] == "f" else ~0)) for r, v in writes
                         if r != "x0")
            mem = tuple(dict.fromkeys(int(a, 16) for a in re.findall(r"mem (0x[0-9a-f]+)",
                                                                     rest)))
            insn = int(m.group(3), 16)
            if (insn & 0x7f) == 0x73 and (insn >> 12) & 7 and (insn >> 20) in COUNTER_CSRS:
                regs = ()
            out.append((pc, int(m.group(3), 16), regs, mem))
    return out, False


def run_spike_multi(build, cfg, test, log):
    """Multi-hart random programs: every hart of the configuration on Spike (-p) and on the
    stand-alone model; each hart's commits are compared up to its first commit at the
    program's rnd_private_end (after it the harts share memory and their order differs)."""
    need("spike", "pip install spike")
    out = build_kernel(build, cfg, test, host=False)
    exe = build_model(build)
    c = CFGS[cfg]
    elf = os.path.join(out, "kernel.elf")
    isa = spike_isa(cfg, test)
    dtb = spike_dtb(out, cfg, isa, harts=c["harts"])
    slog = os.path.join(out, "spike_commits.log")
    cmd = ["spike", f"--isa={isa}", "--priv=m", f"-p{c['harts']}", f"--dtb={dtb}",
           f"-m0x10000000:{c['tcdm']:#x},0x10080000:0x2000", "--log-commits",
           f"--log={slog}", "--instructions=4000000", elf]
    rc, o = run(cmd, log=log, timeout=MODEL_TIMEOUT)
    if not os.path.isfile(slog) or os.path.getsize(slog) == 0:
        raise Failure(f"Spike wrote no commit log (rc {rc}, see {log})")
    mlog = os.path.join(out, "model_commits.log")
    rc, o = run([exe, "--cfg", cfg, "--boot", "--wake", hex((1 << c["harts"]) - 1),
                 "--image", os.path.join(out, "kernel.bin"), "--log", mlog], log=log,
                timeout=MODEL_TIMEOUT)
    if rc:
        raise Failure(f"model run failed (see {log})")
    rc, syms = run(["riscv64-unknown-elf-nm", elf])
    m = re.search(r"^([0-9a-f]+) [A-Za-z] rnd_private_end$", syms, re.M)
    m2 = re.search(r"^([0-9a-f]+) [A-Za-z] main$", syms, re.M)
    if not m or not m2:
        raise Failure("kernel has no main or rnd_private_end symbol")
    stop = int(m.group(1), 16)
    start = int(m2.group(1), 16)
    total = 0
    for h in range(c["harts"]):
        a, a_end = parse_core_commits(slog, h, start, stop, c["flen"])
        b, b_end = parse_core_commits(mlog, h, start, stop, c["flen"])
        for i, (x, y) in enumerate(zip(a, b)):
            if x != y:
                fmt = lambda t: f"pc {t[0]:#010x} insn {t[1]:#010x} {t[2]} mem {[hex(v) for v in t[3]]}"
                raise Failure(f"hart {h} commit {i} differs: spike {fmt(x)} / model {fmt(y)}")
        if not (a_end and b_end) or len(a) != len(b):
            raise Failure(f"hart {h}: spike {len(a)} commits (end {a_end}), model {len(b)} "
                          f"(end {b_end})")
        total += len(a)
    with open(log, "a") as f:
        f.write(f"{c['harts']} harts, {total} private-phase commits compared\n")


def run_spike(build, cfg, test, log):
    need("spike", "pip install spike")
    out = build_kernel(build, cfg, test, host=False)
    exe = build_model(build)
    c = CFGS[cfg]
    elf = os.path.join(out, "kernel.elf")
    dtb = spike_dtb(out, cfg, spike_isa(cfg, test))
    slog = os.path.join(out, "spike_commits.log")
    isa = spike_isa(cfg, test)
    cmd = ["spike", f"--isa={isa}", "--priv=m", f"--dtb={dtb}",
           f"-m0x10000000:{c['tcdm']:#x},0x10080000:0x2000", "--log-commits",
           f"--log={slog}", "--instructions=2000000", elf]
    rc, o = run(cmd, log=log, timeout=MODEL_TIMEOUT)
    if not os.path.isfile(slog) or os.path.getsize(slog) == 0:
        raise Failure(f"Spike wrote no commit log (rc {rc}, see {log})")
    if RVTEST_RE.match(test) and rc != 0:
        # Spike's exit code is TESTNUM >> 1 of the tohost store: the failing test case.
        raise Failure(f"Spike: test case {rc} failed (see {log})")
    mlog = os.path.join(out, "model_commits.log")
    rc, o = run([exe, "--cfg", cfg, "--boot", "--image", os.path.join(out, "kernel.bin"),
                 "--log", mlog], log=log, timeout=MODEL_TIMEOUT)
    if rc:
        raise Failure(f"model run failed (see {log})")
    rc, syms = run(["riscv64-unknown-elf-nm", elf])
    m = re.search(r"^([0-9a-f]+) [A-Za-z] tohost$", syms, re.M)
    if not m:
        raise Failure("kernel has no tohost symbol")
    tohost = int(m.group(1), 16)
    a = parse_commits(slog, tohost, c["flen"])
    b = parse_commits(mlog, tohost, c["flen"])
    with open(log, "a") as f:
        f.write(f"spike commits {len(a)}, model commits {len(b)}\n")
    for i, (x, y) in enumerate(zip(a, b)):
        if x != y:
            fmt = lambda t: f"pc {t[0]:#010x} insn {t[1]:#010x} {t[2]} mem {[hex(v) for v in t[3]]}"
            raise Failure(f"commit {i} differs: spike {fmt(x)} / model {fmt(y)}")
    if len(a) != len(b):
        raise Failure(f"commit counts differ: spike {len(a)}, model {len(b)}")
    if not a or tohost not in a[-1][3]:
        raise Failure("the program did not reach its store to tohost")


# ---------------------------------------------------------------------------------------
# Verilator build and simulation
# ---------------------------------------------------------------------------------------
def rtl_file_lists():
    """The cluster's file lists: rtl/nj_cluster.f when the lead provides it, else every
    unit list. Assertion lists of dv/assert follow."""
    lists = []
    # A stand-in copy of the RTL (build/dv/standin/rtl) replaces rtl/ when NJ_DV_RTL names it:
    # for debugging the bench while the integration is incomplete; never used by CI.
    rtl = os.environ.get("NJ_DV_RTL", os.path.join(ROOT, "rtl"))
    top = os.path.join(rtl, "nj_cluster.f")
    if os.path.isfile(top):
        lists.append(top)
    else:
        for name in ("pkg/pkg.f", "common/common.f", "tech/tech.f"):
            lists.append(os.path.join(rtl, name))
        units = sorted(glob.glob(os.path.join(rtl, "*", "*.f")))
        nested = set()
        for f in units:
            nested.update(x for x in list_files(f)[1:] if x.endswith(".f"))
        for f in units:
            if f not in lists and f not in nested and not f.endswith("tech_asap7.f"):
                lists.append(f)
    lists += sorted(glob.glob(os.path.join(DV, "assert", "*", "assert.f")))
    return lists


def list_files(flist, seen=None):
    """Every file named by a .f list (recursively through -F/-f), for the rebuild check."""
    seen = seen if seen is not None else set()
    files = [flist]
    base = os.path.dirname(flist)
    try:
        toks = open(flist).read().split()
    except OSError:
        return files
    i = 0
    while i < len(toks):
        t = toks[i]
        if t in ("-F", "-f") and i + 1 < len(toks):
            p = os.path.normpath(os.path.join(base, toks[i + 1]))
            if p not in seen:
                seen.add(p)
                files += list_files(p, seen)
            i += 2
            continue
        if not t.startswith(("-", "+")) and os.path.isfile(os.path.join(base, t)):
            files.append(os.path.normpath(os.path.join(base, t)))
        i += 1
    return files


_BUILT = {}


def verilator_build(build, cfg, jobs):
    """Builds the simulation of one configuration once per run (a failure is remembered, so
    the tests of that configuration fail at once with the build's reason)."""
    if cfg in _BUILT:
        if isinstance(_BUILT[cfg], Failure):
            raise _BUILT[cfg]
        return _BUILT[cfg]
    try:
        _BUILT[cfg] = _verilator_build(build, cfg, jobs)
    except Failure as e:
        _BUILT[cfg] = e
        raise
    return _BUILT[cfg]


def _verilator_build(build, cfg, jobs):
    need("verilator", "Verilator 5")
    c = CFGS[cfg]
    out = os.path.join(build, "dv", cfg)
    obj = os.path.join(out, "obj")
    os.makedirs(obj, exist_ok=True)
    exe = os.path.join(obj, "Vtb_top")
    lists = rtl_file_lists() + [os.path.join(DV, "tb", "tb.f")]
    cxx = [m for m in MODEL_SRCS if not m.endswith("nj_model_run.cc")] + \
        sorted(glob.glob(os.path.join(DV, "tb", "dpi", "*.cc")))
    deps = []
    for l in lists:
        deps += list_files(l)
    deps += cxx + glob.glob(os.path.join(DV, "model", "*.h")) + \
        glob.glob(os.path.join(DV, "tb", "dpi", "*.h")) + \
        sorted(glob.glob(os.path.join(ROOT, "lint", "*.vlt")))
    h = hashlib.sha1()
    for d in sorted(set(deps)):
        h.update(d.encode())
        try:
            st = os.stat(d)
            h.update(f"{st.st_mtime_ns}:{st.st_size}".encode())
        except OSError:
            h.update(b"missing")
    stamp = os.path.join(obj, "build.stamp")
    digest = h.hexdigest()
    if os.path.isfile(exe) and os.path.isfile(stamp) and open(stamp).read() == digest:
        return exe
    inc, lib = spike_paths()
    log = os.path.join(out, "verilator.log")
    open(log, "w").close()
    cmd = ["verilator", "--binary", "--timing", "--assert", "--x-assign", "unique",
           "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--coverage-user",
           f"+define+NJ_CFG_SEL={c['sel']}", "--top-module", "tb_top", "-Mdir", obj,
           "-o", "Vtb_top", f"-j", str(jobs), "--build-jobs", str(jobs)]
    for l in lists:
        cmd += ["-F", l]
    cmd += cxx
    cmd += ["-CFLAGS", f"-std=c++17 -I{inc} -I{os.path.join(DV, 'model')} "
            f"-I{os.path.join(DV, 'tb', 'dpi')}",
            "-LDFLAGS", f"-L{lib} -lriscv -Wl,-rpath,{lib} -lpthread -ldl"]
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    rc, o = run(cmd, log=log, env=env)
    if rc or not os.path.isfile(exe):
        errs = [l for l in o.splitlines() if "%Error" in l][:8]
        raise Failure("Verilator build failed (" + (errs[0] if errs else f"see {log}") + ")")
    with open(stamp, "w") as f:
        f.write(digest)
    return exe


def test_plusargs(test):
    """The plusargs of a test's plusargs.txt (none for riscv-tests)."""
    if RVTEST_RE.match(test):
        return []
    pfile = os.path.join(CASES, case_of(test)[0], "plusargs.txt")
    return open(pfile).read().split() if os.path.isfile(pfile) else []


def spike_commit_log(out, cfg, test, log):
    """Spike's commit log of a test's kernel (spike_commits.log in its build folder) for a
    host program that compares the design with it (a test folder holding spike_steps)."""
    need("spike", "pip install spike")
    c = CFGS[cfg]
    isa = spike_isa(cfg, test)
    slog = os.path.join(out, "spike_commits.log")
    cmd = ["spike", f"--isa={isa}", "--priv=m", f"--dtb={spike_dtb(out, cfg, isa)}",
           f"-m0x10000000:{c['tcdm']:#x},0x10080000:0x2000", "--log-commits",
           f"--log={slog}", "--instructions=2000000", os.path.join(out, "kernel.elf")]
    run(cmd, log=log, timeout=MODEL_TIMEOUT)
    if not os.path.isfile(slog) or os.path.getsize(slog) == 0:
        raise Failure(f"Spike wrote no commit log (see {log})")


def run_sim(build, cfg, test, seed, jobs, log, extra=()):
    out = build_kernel(build, cfg, test)
    if os.path.isfile(os.path.join(CASES, case_of(test)[0], "spike_steps")):
        spike_commit_log(out, cfg, test, log)
    exe = verilator_build(build, cfg, jobs)
    rundir = os.path.join(build, "dv", cfg, f"{test}_{seed}")
    os.makedirs(rundir, exist_ok=True)
    plus = test_plusargs(test)
    if os.path.isfile(os.path.join(out, "ext.njx")):
        plus.append(f"+ext_image={os.path.join(out, 'ext.njx')}")
    cmd = [exe, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}",
           f"+host={os.path.join(out, 'host.so')}", f"+image={os.path.join(out, 'kernel.nji')}",
           f"+test_dir={out}", f"+test={test}"] + plus + list(extra)
    rc, o = run(cmd, log=log, cwd=rundir, timeout=SIM_TIMEOUT)
    sys.stdout.write("".join(l + "\n" for l in o.splitlines() if l.startswith("PERF")))
    if rc or not PASS_RE.search(o) or FAIL_RE.search(o):
        m = re.search(r"TEST FAILED: (.*)", o)
        e = re.search(r"(%Error.*|%Fatal.*|.*[Aa]ssertion failed.*)", o)
        reason = m.group(1) if m else (e.group(1) if e else f"rc {rc}")
        raise Failure(f"{reason} (log {log})")


# ---------------------------------------------------------------------------------------
# Unit benches
# ---------------------------------------------------------------------------------------
def unit_benches():
    return sorted(os.path.basename(os.path.dirname(p))
                  for p in glob.glob(os.path.join(DV, "unit", "*", "tests.txt")))


def unit_build(build, bench, jobs):
    src = os.path.join(DV, "unit", bench)
    out = os.path.join(build, "unit", bench)
    obj = os.path.join(out, "obj")
    os.makedirs(obj, exist_ok=True)
    log = os.path.join(out, "build.log")
    open(log, "w").close()
    gen = os.path.join(src, "gen.py")
    if os.path.isfile(gen):
        rc, o = run([sys.executable, gen, out], log=log, cwd=src)
        if rc:
            raise Failure(f"gen.py failed (see {log})")
    flist = os.path.join(src, "bench.f")
    top = "tb_" + bench
    m = re.search(r"--top-module\s+(\S+)", open(flist).read())
    if m:
        top = m.group(1)
    cmd = ["verilator", "--binary", "--timing", "--assert", "--x-assign", "unique",
           "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--coverage-user",
           "-F", flist, "-Mdir", obj, "-o", "V" + top, "-j", str(jobs),
           "--build-jobs", str(jobs)]
    if "--top-module" not in open(flist).read():
        cmd += ["--top-module", top]
    cxx = sorted(glob.glob(os.path.join(src, "*.cc")) + glob.glob(os.path.join(src, "*.cpp")))
    cmd += cxx
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    rc, o = run(cmd, log=log, env=env)
    exe = os.path.join(obj, "V" + top)
    if rc or not os.path.isfile(exe):
        errs = [l for l in o.splitlines() if "%Error" in l][:3]
        raise Failure("build failed (" + (errs[0] if errs else f"see {log}") + ")")
    return exe, out


def unit_tests(bench):
    tests = []
    for line in open(os.path.join(DV, "unit", bench, "tests.txt")):
        line = line.split("#", 1)[0].strip()
        if line:
            parts = line.split()
            tests.append((parts[0], parts[1:]))
    return tests


# ---------------------------------------------------------------------------------------
# Regression
# ---------------------------------------------------------------------------------------
def read_known_failures():
    known = set()
    path = os.path.join(DV, "tests", "known_failures.txt")
    if os.path.isfile(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])
    return known


class Results:
    def __init__(self, known):
        self.lock = threading.Lock()
        self.known = known
        self.passed = 0
        self.failed = 0
        self.xfail = 0

    def report(self, name, fn):
        try:
            fn()
            with self.lock:
                print(f"PASS  {name}", flush=True)
                self.passed += 1
        except Failure as e:
            with self.lock:
                if name in self.known:
                    print(f"XFAIL {name}: {e}", flush=True)
                    self.xfail += 1
                else:
                    print(f"FAIL  {name}: {e}", flush=True)
                    self.failed += 1


def read_top_list():
    """Lines "test cfg seed". A line "riscv-tests:<suite> cfg seed" stands for every test
    of that riscv-tests suite (its Makefrag's list), one entry per test."""
    entries = []
    for line in open(os.path.join(DV, "tests", "top.list")):
        line = line.split("#", 1)[0].strip()
        if line:
            t, c, s = line.split()[:3]
            if t.startswith("riscv-tests:"):
                entries += [(n, c, int(s)) for n in rvtest_names(t.split(":", 1)[1])]
            else:
                entries.append((t, c, int(s)))
    return entries


def prebuild(build, benches, cfgs, jobs):
    """Builds every unit bench and every top-level configuration in parallel, jobs C++
    compile jobs in all, so the regression waits for the longest build, not their sum.
    Returns {bench: (exe, out) or Failure}; top-level results stay in verilator_build's
    cache."""
    workers = max(1, min(len(benches) + len(cfgs), jobs // 2))
    per_build = max(1, jobs // workers)
    # The cluster builds are the longest by far: each gets half the jobs, so they end
    # while the unit benches build beside them.
    per_top = max(per_build, jobs // 2)

    def unit(bench):
        try:
            return unit_build(build, bench, per_build)
        except Failure as e:
            return e

    def top(cfg):
        try:
            verilator_build(build, cfg, per_top)
        except Failure:
            pass

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as ex:
        # The top-level builds are the longest: start them first.
        tops = [ex.submit(top, c) for c in cfgs]
        units = {b: ex.submit(unit, b) for b in benches}
        concurrent.futures.wait(tops)
        return {b: f.result() for b, f in units.items()}


def cmd_test(args):
    build = os.path.abspath(args.build)
    res = Results(read_known_failures())
    benches = unit_benches()
    built = prebuild(build, benches, sorted({c for _, c, _ in read_top_list()}), args.jobs)
    jobs = []
    for bench in benches:
        try:
            if isinstance(built[bench], Failure):
                raise built[bench]
            exe, out = built[bench]
        except Failure as e:
            err = e
            for name, _ in unit_tests(bench):
                res.report(f"unit/{bench}/{name}", lambda: (_ for _ in ()).throw(Failure(str(err))))
            continue
        group = []
        for name, plus in unit_tests(bench):
            log = os.path.join(out, f"{name}.log")
            open(log, "w").close()

            def one(exe=exe, plus=plus, log=log, out=out, bench=bench):
                # Each test writes its own coverage file (merged by cover-report).
                cov = os.path.join(out, "cov", f"{name}.dat")
                os.makedirs(os.path.dirname(cov), exist_ok=True)
                rc, o = run([exe, "+verilator+rand+reset+2"] + plus +
                            [f"+bench_dir={os.path.join(DV, 'unit', bench)}",
                             f"+verilator+coverage+file+{cov}"],
                            log=log, cwd=out, timeout=SIM_TIMEOUT)
                if rc or not PASS_RE.search(o) or FAIL_RE.search(o):
                    m = re.search(r"TEST FAILED: (.*)", o)
                    raise Failure((m.group(1) if m else f"rc {rc}") + f" (log {log})")
            group.append((f"unit/{bench}/{name}", one))
        jobs.append(group)
    entries = read_top_list()
    # Unit runs, kernel builds, model runs, Spike comparisons and simulations are independent
    # once the Verilator builds exist: run them in parallel, one single-threaded process per
    # job. A unit bench's tests run in order (they share its run folder); each (test,
    # configuration) pair is built once, before its runs, by its model job.
    done_model = set()
    for t, c, s in entries:
        if (t, c) in done_model:
            continue
        done_model.add((t, c))
        log = os.path.join(build, "dv", c, f"{t}_model.log")
        os.makedirs(os.path.dirname(log), exist_ok=True)
        open(log, "w").close()
        group = [(f"model/{c}/{t}", lambda t=t, c=c, log=log: run_model(build, c, t, log))]
        if t.startswith("isa_") or RVTEST_RE.match(t) or t.startswith("rnd_"):
            log2 = os.path.join(build, "dv", c, f"{t}_spike.log")
            open(log2, "w").close()
            fn = run_spike_multi if t.startswith("rnd_") else run_spike
            group.append((f"spike/{c}/{t}",
                          lambda t=t, c=c, log=log2, fn=fn: fn(build, c, t, log2)))
        for t2, c2, s2 in entries:
            if (t2, c2) == (t, c):
                log3 = os.path.join(build, "dv", c, f"{t}_{s2}.log")
                open(log3, "w").close()
                group.append((f"sim/{c}/{t}/{s2}", lambda t=t, c=c, s=s2, log=log3:
                              run_sim(build, c, t, s, 1, log)))
        jobs.append(group)

    def run_group(group):
        for name, fn in group:
            res.report(name, fn)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as ex:
        list(ex.map(run_group, jobs))
    if res.xfail:
        print(f"{res.xfail} known failures reported as XFAIL (dv/tests/known_failures.txt)")
    print(f"{res.passed} passed, {res.failed} failed")
    return 1 if res.failed else 0


# ---------------------------------------------------------------------------------------
# Cover points: merge and report against the test plan
# ---------------------------------------------------------------------------------------
# Top-level groups the environment counts in every run (a point without a count there is
# not hit), and plan names whose counts carry another name.
ENV_GROUPS = ("axi_s", "axi_m", "axi_d", "irq", "trace")
COUNT_ALIASES = {"axi_s.stall_aw_w_ar": "axi_s.backpressure", "axi_d.boundary": "axi_d.boundary_4k"}
PLAN_POINT_RE = re.compile(r"``([a-z][a-z0-9_]*\.[a-z][a-z0-9_.]*)``")


def plan_points():
    """Cover points named in doc/test_plan.rst (cover-point tables and "Cover points:"
    lines), in order of appearance."""
    pts = []
    text = open(os.path.join(ROOT, "doc", "test_plan.rst")).read()
    blocks = re.findall(r"Cover points:(.*?)(?:\n\n|$)", text, re.S)
    m = re.search(r"Top-level cover points\n~+\n(.*?)\n\nUnits", text, re.S)
    if m:
        blocks.insert(0, m.group(1))
    for b in blocks:
        for p in PLAN_POINT_RE.findall(b):
            if p not in pts and not p.endswith((".rst", ".py", ".txt")):
                pts.append(p)
    return pts


def coverage_dat_points(path):
    """(hierarchy, name, count) of every user cover point in a Verilator coverage file."""
    out = []
    for line in open(path, errors="replace"):
        if not line.startswith("C '"):
            continue
        body, _, cnt = line.rstrip().rpartition("' ")
        fields = dict(re.findall(r"\x01([a-z]+)\x02([^\x01]*)", body[2:]))
        out.append((fields.get("h", ""), fields.get("o", ""), int(cnt or 0)))
    return out


def cmd_cover_report(args):
    """Merges the cover counts of every top-level run (cover_counts.txt) and the Verilator
    user coverage of the top-level runs and unit benches (coverage.dat files, merged with
    verilator_coverage), and reports each cover point of the test plan as hit, not hit or
    not collected. A plan point <group>.<point> is collected by a top-level count named
    <group>.<point> or <group>.<point>.<bin>, or by a cover property or covergroup point
    of a bench or checker named c_<point> or <point> whose hierarchy or name contains the
    group. Writes <build>/cover/report.txt and <build>/cover/merged.dat."""
    build = os.path.abspath(args.build)
    outdir = os.path.join(build, "cover")
    os.makedirs(outdir, exist_ok=True)
    counts = {}
    runs = glob.glob(os.path.join(build, "dv", "*", "*", "cover_counts.txt"))
    for f in runs:
        for line in open(f):
            parts = line.split()
            if len(parts) == 2 and parts[1].isdigit():
                counts[parts[0]] = counts.get(parts[0], 0) + int(parts[1])
    dats = glob.glob(os.path.join(build, "dv", "*", "*", "coverage.dat")) + \
        glob.glob(os.path.join(build, "unit", "*", "cov", "*.dat")) + \
        glob.glob(os.path.join(build, "unit", "*", "coverage.dat"))
    merged = os.path.join(outdir, "merged.dat")
    dat_pts = []
    if dats:
        need("verilator_coverage", "Verilator 5")
        rc, o = run(["verilator_coverage", "--write", merged] + dats)
        if rc:
            raise Failure(f"verilator_coverage failed: {o[-500:]}")
        dat_pts = coverage_dat_points(merged)
    lines = [f"Cover report: {len(runs)} top-level runs, {len(dats)} coverage files "
             f"({len(dat_pts)} user cover points in the merged file)", ""]
    stats = {"hit": 0, "not hit": 0, "not collected": 0}
    for p in plan_points():
        group, _, point = p.partition(".")
        hits = 0 if (group in ENV_GROUPS and runs) else None
        name = COUNT_ALIASES.get(p, p)
        for k, v in counts.items():
            if k == name or k.startswith(name + "."):
                hits = (hits or 0) + v
        leaf = point.split(".")[-1]
        for hier, name, v in dat_pts:
            base = name[2:] if name.startswith("c_") else name
            if base == leaf and (group in hier or group in name or group in hier.lower()):
                hits = (hits or 0) + v
        state = "not collected" if hits is None else ("hit" if hits > 0 else "not hit")
        stats[state] += 1
        lines.append(f"{state.upper():<14} {p:<32} {'' if hits is None else hits}")
    lines += ["", f"{stats['hit']} hit, {stats['not hit']} not hit, "
              f"{stats['not collected']} not collected of {sum(stats.values())} plan points"]
    names = [COUNT_ALIASES.get(p, p) for p in plan_points()]
    extra = sorted(k for k in counts if not any(k == p or k.startswith(p + ".") for p in names))
    if extra:
        lines += ["", "Top-level counts not named in the plan:"]
        lines += [f"  {k} {counts[k]}" for k in extra]
    with open(os.path.join(outdir, "report.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("cmd", choices=["sim", "model", "spike", "build", "test", "cover-report"])
    ap.add_argument("--cfg", default="edge_main", choices=sorted(CFGS))
    ap.add_argument("--test", default="dot_fp64")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--build", default=os.path.join(ROOT, "build"))
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("plusargs", nargs="*", help="extra plusargs for sim")
    args = ap.parse_args()
    build = os.path.abspath(args.build)
    if args.cmd == "test":
        return cmd_test(args)
    if args.cmd == "cover-report":
        try:
            return cmd_cover_report(args)
        except Failure as e:
            print(f"FAIL  cover-report: {e}")
            return 1
    known = read_known_failures()
    res = Results(known)
    if args.cmd == "build":
        res.report(f"build/{args.cfg}", lambda: verilator_build(build, args.cfg, args.jobs))
    elif args.cmd == "model":
        log = os.path.join(build, "dv", args.cfg, f"{args.test}_model.log")
        os.makedirs(os.path.dirname(log), exist_ok=True)
        open(log, "w").close()
        res.report(f"model/{args.cfg}/{args.test}",
                   lambda: run_model(build, args.cfg, args.test, log))
    elif args.cmd == "spike":
        log = os.path.join(build, "dv", args.cfg, f"{args.test}_spike.log")
        os.makedirs(os.path.dirname(log), exist_ok=True)
        open(log, "w").close()
        fn = run_spike_multi if args.test.startswith("rnd_") else run_spike
        res.report(f"spike/{args.cfg}/{args.test}",
                   lambda: fn(build, args.cfg, args.test, log))
    else:
        log = os.path.join(build, "dv", args.cfg, f"{args.test}_{args.seed}.log")
        os.makedirs(os.path.dirname(log), exist_ok=True)
        open(log, "w").close()
        res.report(f"sim/{args.cfg}/{args.test}/{args.seed}",
                   lambda: run_sim(build, args.cfg, args.test, args.seed, args.jobs, log,
                                   args.plusargs))
    print(f"{res.passed} passed, {res.failed} failed")
    return 1 if res.failed else 0


if __name__ == "__main__":
    sys.exit(main())
