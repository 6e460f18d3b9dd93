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
import heapq
import os
import re
import shutil
import struct
import subprocess
import sys
import threading
import time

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
# Verilator's "slow" files hold code that runs once (initialization, coverage-point tables);
# with line coverage on the whole cluster they reach 10 MB and take over 20 minutes each at
# -Os, so they are compiled without optimization.
SLOW_O0 = ["-MAKEFLAGS", "OPT_SLOW=-O0"]
# The generated C++ of a build (over 100 MB for edge_main with coverage, 35 MB for the AXI
# path bench, nearly all of it the flattened design) is concatenated into
# GROUPS_PER_JOB compilation units per C++ job rather than one (Verilator's default), so
# every job stays busy and the last units to finish are small. The fast files are compiled
# at -O1: half the compile time of Verilator's default -Os; the simulations, seconds
# each, ran 0 to 35 % slower (axi_path bench, core bench).
GROUPS_PER_JOB = 3
OPT_FAST = ["-MAKEFLAGS", "OPT_FAST=-O1"]


def build_split(jobs):
    """Verilator options of a build with jobs C++ jobs: output groups and optimization."""
    return ["--build-jobs", str(jobs), "--output-groups", str(GROUPS_PER_JOB * jobs)] + \
        SLOW_O0 + OPT_FAST
# Coverage: every regression build is instrumented for line and branch coverage of rtl/
# (--coverage-line) and the benches' cover points (--coverage-user); the scope and every
# exclusion are in one configuration file.
COV_VLT = os.path.join("dv", "coverage", "coverage.vlt")
# The test plan's cover points (cover properties bound into the units).
COV_SV = [os.path.join("dv", "coverage", f) for f in
          ("nj_plan_cover.sv", "nj_plan_cover_core.sv", "nj_plan_cover_units.sv")]
COV_MAP = os.path.join(DV, "coverage", "cover_points.txt")
COV_FLAGS = ["--coverage-line", "--coverage-user"]
MODEL_TIMEOUT = 300


class Failure(Exception):
    """A step of a test failed; the message is the reason."""


# Per thread: the niceness of the processes it starts (the regression builds the unit
# benches niced, so the cluster builds get the cores first and the bench builds fill the
# idle ones), and the CPU time of the processes it has run (with their children), for the
# step times of a run.
_THREAD = threading.local()


def niced(fn, n=10):
    """fn, whose processes run at niceness n."""
    def wrapped(*a, **k):
        _THREAD.n = n
        try:
            return fn(*a, **k)
        finally:
            _THREAD.n = 0
    return wrapped


def thread_cpu():
    """CPU seconds (user and system) of the processes this thread has run."""
    return getattr(_THREAD, "cpu", 0.0)


def run(cmd, log=None, cwd=None, timeout=None, env=None):
    """Runs cmd; appends its output to log. Returns (rc, output)."""
    n = getattr(_THREAD, "n", 0)
    try:
        p = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             env=env, preexec_fn=(lambda: os.nice(n)) if n else None)
    except FileNotFoundError as e:
        out = f"cannot run {cmd[0]}: {e}\n"
        rc = 127
    else:
        expired = threading.Event()

        def expire():
            expired.set()
            p.kill()
        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()
        out = p.stdout.read().decode(errors="replace")
        p.stdout.close()
        # wait4 rather than wait: the resource use of the process and its children.
        _, status, ru = os.wait4(p.pid, 0)
        p.returncode = rc = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
        _THREAD.cpu = thread_cpu() + ru.ru_utime + ru.ru_stime
        if expired.is_set():
            out += f"\nTIMEOUT after {timeout} s\n"
            rc = 124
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


_KERNEL_LOCK = threading.Lock()
_KERNEL_BUILT = {}


def build_kernel(build, cfg, test, host=True):
    """Builds a test's kernel and host program once per run: the model job and every seed's
    simulation of the test share its folder, and a rebuild while another seed's simulation
    loads host.so or the image would hand it a truncated file."""
    with _KERNEL_LOCK:
        entry = _KERNEL_BUILT.setdefault((build, cfg, test), [threading.Lock(), set()])
    with entry[0]:
        if host not in entry[1]:
            out = _build_kernel(build, cfg, test, host)
            entry[1].add(host)
            return out
    return test_dir(build, cfg, test)


def _build_kernel(build, cfg, test, host=True):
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


def cov_flags():
    """Coverage instrumentation of the builds: on, unless NJ_COV=0 (a faster build for
    development; the regression and CI always instrument)."""
    return [] if os.environ.get("NJ_COV") == "0" else COV_FLAGS


def source_digest(deps, flags):
    """The rebuild key of a build: every source's path below the repository and its
    content, and the instrumentation flags, so a clone or worktree with the same sources
    gets the same key."""
    h = hashlib.sha1(" ".join(flags).encode())
    for d in sorted(set(deps)):
        h.update(os.path.relpath(d, ROOT).encode())
        try:
            with open(d, "rb") as f:
                h.update(hashlib.sha1(f.read()).digest())
        except OSError:
            h.update(b"missing")
    return h.hexdigest()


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
        glob.glob(os.path.join(DV, "agents", "*", "*.sv")) + \
        glob.glob(os.path.join(DV, "tb", "*.sv")) + glob.glob(os.path.join(DV, "tb", "*", "*.sv")) + \
        sorted(glob.glob(os.path.join(ROOT, "lint", "*.vlt"))) + \
        [os.path.join(ROOT, f) for f in [COV_VLT] + COV_SV]
    flags = cov_flags()
    digest = source_digest(deps, flags)
    stamp = os.path.join(obj, "build.stamp")
    if os.path.isfile(exe) and os.path.isfile(stamp) and open(stamp).read() == digest:
        return exe
    # A prebuilt tree (NJ_PREBUILT=<build dir> of another checkout) serves this one when it
    # was built from the same sources and flags; it is read, never rebuilt from here.
    pre = os.environ.get("NJ_PREBUILT")
    if pre:
        pobj = os.path.join(pre, "dv", cfg, "obj")
        pstamp = os.path.join(pobj, "build.stamp")
        pexe = os.path.join(pobj, "Vtb_top")
        if os.path.isfile(pexe) and os.path.isfile(pstamp) and open(pstamp).read() == digest:
            return pexe
    inc, lib = spike_paths()
    log = os.path.join(out, "verilator.log")
    open(log, "w").close()
    cmd = ["verilator", "--binary", "--timing", "--assert", "--x-assign", "unique",
           "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"] + flags + [
           COV_VLT, f"+define+NJ_CFG_SEL={c['sel']}", "--top-module", "tb_top", "-Mdir", obj,
           "-o", "Vtb_top", "-j", str(jobs)] + build_split(jobs)
    for l in lists:
        cmd += ["-F", os.path.relpath(l, ROOT)]
    cmd += COV_SV
    cmd += cxx
    cmd += ["-CFLAGS", f"-std=c++17 -I{inc} -I{os.path.join(DV, 'model')} "
            f"-I{os.path.join(DV, 'tb', 'dpi')}",
            "-LDFLAGS", f"-L{lib} -lriscv -Wl,-rpath,{lib} -lpthread -ldl"]
    rc, o = run(cmd, log=log, cwd=ROOT, env=verilator_env(ROOT))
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
           f"+test_dir={out}", f"+test={test}",
           f"+verilator+coverage+file+{os.path.join(rundir, 'coverage.dat')}"] + plus + list(extra)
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


def verilator_env(root):
    """ccache for the C++ compile; paths under the source tree hash as relative ones, so a
    fresh clone of the repository hits the cache of an earlier one."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env["CCACHE_BASEDIR"] = root
    return env


def unit_build(build, bench, jobs, root=ROOT):
    """Builds a unit bench from the source tree root (the repository, or the mutation
    copy). Verilator runs in root with relative source paths: the generated code names
    rtl/... as in the repository, whatever the tree's location."""
    src = os.path.join(root, "dv", "unit", bench)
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
           "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"] + cov_flags() + [
           COV_VLT, "-F", os.path.relpath(flist, root)] + COV_SV + ["-Mdir", obj, "-o", "V" + top,
           "-j", str(jobs)] + build_split(jobs)
    if "--top-module" not in open(flist).read():
        cmd += ["--top-module", top]
    cxx = sorted(glob.glob(os.path.join(src, "*.cc")) + glob.glob(os.path.join(src, "*.cpp")))
    cmd += cxx
    rc, o = run(cmd, log=log, cwd=root, env=verilator_env(root))
    exe = os.path.join(obj, "V" + top)
    if rc or not os.path.isfile(exe):
        errs = [l for l in o.splitlines() if "%Error" in l][:3]
        raise Failure("build failed (" + (errs[0] if errs else f"see {log}") + ")")
    return exe, out


def unit_tests(bench, root=ROOT):
    tests = []
    for line in open(os.path.join(root, "dv", "unit", bench, "tests.txt")):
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
    """Counts of a run; with times set to a file, each step's wall time and the CPU time of
    its processes are written there (seconds, seconds, name; one line each: the
    regression's profile)."""

    def __init__(self, known, times=None):
        self.lock = threading.Lock()
        self.known = known
        self.passed = 0
        self.failed = 0
        self.xfail = 0
        self.times = times
        if times:
            open(times, "w").close()

    def timed(self, name, seconds, cpu):
        if self.times:
            with self.lock, open(self.times, "a") as f:
                f.write(f"{seconds:8.1f} {cpu:8.1f} {name}\n")

    def report(self, name, fn):
        t0 = time.time()
        c0 = thread_cpu()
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
        finally:
            self.timed(name, time.time() - t0, thread_cpu() - c0)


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


class PriorityPool:
    """Runs at most n functions at a time; of the queued ones the one with the lowest key
    starts first (equal keys in the order of submission). submit returns a Future."""

    def __init__(self, n):
        self.heap = []
        self.cv = threading.Condition()
        self.seq = 0
        self.stop = False
        self.threads = [threading.Thread(target=self._work, daemon=True) for _ in range(n)]
        for t in self.threads:
            t.start()

    def submit(self, key, fn, *a):
        fut = concurrent.futures.Future()
        with self.cv:
            heapq.heappush(self.heap, (key, self.seq, fut, fn, a))
            self.seq += 1
            self.cv.notify()
        return fut

    def _work(self):
        while True:
            with self.cv:
                while not self.heap and not self.stop:
                    self.cv.wait()
                if not self.heap:
                    return
                _, _, fut, fn, a = heapq.heappop(self.heap)
            if not fut.set_running_or_notify_cancel():
                continue
            try:
                fut.set_result(fn(*a))
            except BaseException as e:  # noqa: B902 (handed to the Future's owner)
                fut.set_exception(e)

    def shutdown(self):
        with self.cv:
            self.stop = True
            self.cv.notify_all()
        for t in self.threads:
            t.join()


# CPU seconds of the longest simulations of the regression (coverage builds, as measured):
# they start first, so that the last runs to finish are short ones. The others follow in
# the order of their model runs' commit counts.
SIM_SECONDS = {}
# Unit benches with the most generated C++ (35, 10 and 9 MB with coverage): they start
# first.
UNIT_BUILD_FIRST = ["axi_path", "stream", "dma"]


def cmd_test(args):
    """The regression as one pipeline on --jobs cores. The two cluster builds are the
    critical path: they start first, each with --jobs C++ jobs, at normal priority, and the
    unit benches build niced beside them (two jobs each, a quarter of the jobs in benches
    at a time), filling the cores the cluster builds leave idle. Each unit test runs as
    soon as its bench is built, the model runs and Spike comparisons of the top-level
    tests run during the builds, and the simulations of a configuration as soon as it is
    built, before any other queued run and the longest first. Runs are single-threaded
    processes, at most --jobs at a time. Every step's wall and CPU time is written to
    <build>/test_times.txt."""
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    times = os.path.join(build, "test_times.txt")
    # The simulations' order: the times of the build folder's last run where it has one,
    # else the measured list.
    sim_seconds = dict(SIM_SECONDS)
    if os.path.isfile(times):
        for line in open(times):
            parts = line.split()
            if len(parts) == 3 and parts[2].startswith("sim/"):
                sim_seconds[parts[2]] = float(parts[1])
    res = Results(read_known_failures(), times)
    sel = re.compile(args.filter) if args.filter else None
    want = (lambda name: sel is None or sel.search(name) is not None)
    benches = [b for b in unit_benches()
               if any(want(f"unit/{b}/{n}") for n, _ in unit_tests(b))]
    benches.sort(key=lambda b: (b not in UNIT_BUILD_FIRST,
                                UNIT_BUILD_FIRST.index(b) if b in UNIT_BUILD_FIRST else 0))
    entries = [e for e in read_top_list() if want(f"sim/{e[1]}/{e[0]}/{e[2]}") or
               want(f"model/{e[1]}/{e[0]}") or want(f"spike/{e[1]}/{e[0]}")]
    sim_cfgs = sorted({c for t, c, s in entries if want(f"sim/{c}/{t}/{s}")})
    jobs = max(1, args.jobs)
    runs = PriorityPool(jobs)
    tops = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(sim_cfgs)))
    units = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs // 4))
    pending = []
    plock = threading.Lock()
    # Queue classes: simulations, then the model runs and Spike comparisons (the kernels of
    # the simulations), then unit tests.
    SIM, PRE, UNIT = 0, 1, 2
    # Niceness of the work beside the cluster builds (none when the run builds no cluster).
    # Only builds are niced: runs have wall-clock timeouts, which a niced run on a loaded
    # machine can reach (a 56 CPU-second simulation at niceness 18 did).
    nice_n = 10 if sim_cfgs else 0

    def submit(key, name, fn):
        with plock:
            pending.append(runs.submit(key, res.report, name, fn))

    def unit_test_fn(exe, out, bench, name, plus):
        log = os.path.join(out, f"{name}.log")
        open(log, "w").close()

        def one():
            # Each test writes its own coverage file (merged by make coverage).
            cov = os.path.join(out, "cov", f"{name}.dat")
            os.makedirs(os.path.dirname(cov), exist_ok=True)
            rc, o = run([exe, "+verilator+rand+reset+2"] + plus +
                        [f"+bench_dir={os.path.join(DV, 'unit', bench)}",
                         f"+verilator+coverage+file+{cov}"],
                        log=log, cwd=out, timeout=SIM_TIMEOUT)
            if rc or not PASS_RE.search(o) or FAIL_RE.search(o):
                m = re.search(r"TEST FAILED: (.*)", o)
                raise Failure((m.group(1) if m else f"rc {rc}") + f" (log {log})")
        return one

    def unit_bench(bench):
        tests = [(n, p) for n, p in unit_tests(bench) if want(f"unit/{bench}/{n}")]
        t0 = time.time()
        c0 = thread_cpu()
        try:
            exe, out = unit_build(build, bench, 2)
        except Failure as e:
            for name, _ in tests:
                submit((UNIT,), f"unit/{bench}/{name}",
                       lambda e=e: (_ for _ in ()).throw(Failure(str(e))))
            return
        finally:
            res.timed(f"build/unit/{bench}", time.time() - t0, thread_cpu() - c0)
        for name, plus in tests:
            submit((UNIT,), f"unit/{bench}/{name}", unit_test_fn(exe, out, bench, name, plus))

    # Top-level: per (test, configuration) the model run first (it builds the kernel), the
    # Spike comparison, then the simulations once the configuration is built.
    # A simulation is queued once both its configuration's build and its model job have
    # finished, never before: a queued simulation waiting for its model inside a pool
    # thread would hold that thread, and with every thread so held (a build finishing
    # while many model jobs are still queued behind the simulations' higher priority) the
    # pool would deadlock.
    sims = {c: [] for c in sim_cfgs}
    model_done = set()
    sims_waiting = {(t, c): [] for t, c, s in entries}
    model_queued = set()
    for t, c, s in entries:
        if (t, c) not in model_queued:
            model_queued.add((t, c))
            log = os.path.join(build, "dv", c, f"{t}_model.log")
            os.makedirs(os.path.dirname(log), exist_ok=True)
            open(log, "w").close()
            group = [(f"model/{c}/{t}", lambda t=t, c=c, log=log: run_model(build, c, t, log))]
            if t.startswith("isa_") or RVTEST_RE.match(t) or t.startswith("rnd_"):
                log2 = os.path.join(build, "dv", c, f"{t}_spike.log")
                open(log2, "w").close()
                fn = run_spike_multi if t.startswith("rnd_") else run_spike
                group.append((f"spike/{c}/{t}",
                              lambda t=t, c=c, log=log2, fn=fn: fn(build, c, t, log)))

            def pre(group=group, key=(t, c)):
                try:
                    for name, fn in group:
                        if want(name):
                            res.report(name, fn)
                finally:
                    # The kernel of the test is built: queue its simulations whose
                    # configuration is built already (submit before returning, so the
                    # final wait sees them pending).
                    with plock:
                        model_done.add(key)
                        ready = sims_waiting.pop(key, [])
                    for item in ready:
                        submit(*item)
            with plock:
                pending.append(runs.submit((PRE,), pre))
        if want(f"sim/{c}/{t}/{s}"):
            log3 = os.path.join(build, "dv", c, f"{t}_{s}.log")
            open(log3, "w").close()

            def sim(t=t, c=c, s=s, log=log3):
                run_sim(build, c, t, s, 1, log)
            sims[c].append((f"sim/{c}/{t}/{s}", sim, t))

    def top(cfg):
        t0 = time.time()
        c0 = thread_cpu()
        try:
            verilator_build(build, cfg, jobs)
        except Failure:
            pass  # each simulation of cfg reports the build's failure
        res.timed(f"build/{cfg}", time.time() - t0, thread_cpu() - c0)
        for name, fn, t in sims[cfg]:
            # Longest first: by the CPU time measured before, else by the length of the
            # test's model commit log (the model runs have finished by now, mostly).
            log = os.path.join(test_dir(build, cfg, t), "model_commits.log")
            size = os.path.getsize(log) if os.path.isfile(log) else 0
            item = ((SIM, -sim_seconds.get(name, 0), -size), name, fn)
            with plock:
                later = (t, cfg) not in model_done
                if later:
                    sims_waiting[(t, cfg)].append(item)
            if not later:
                submit(*item)

    # The cluster builds are the longest by far: they start first.
    top_futs = [tops.submit(top, c) for c in sim_cfgs]
    unit_futs = [units.submit(niced(unit_bench, nice_n), b) for b in benches]
    for f in top_futs + unit_futs:
        f.result()
    while True:
        with plock:
            left = [f for f in pending if not f.done()]
        if not left:
            break
        concurrent.futures.wait(left)
    runs.shutdown()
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
COUNT_ALIASES = {"axi_d.boundary": "axi_d.boundary_4k"}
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
        # Verilator writes the second underscore of "__" in a name as "__05F".
        h, o = (fields.get(k, "").replace("__05F", "_") for k in ("h", "o"))
        out.append((h, o, int(cnt or 0)))
    return out


def read_cover_map():
    """dv/coverage/cover_points.txt: per plan point, the name it is collected under
    (a top-level count or a user cover point), or "-" and the reason it is not collected."""
    cmap = {}
    if os.path.isfile(COV_MAP):
        for line in open(COV_MAP):
            if line.strip() and not line.startswith("#"):
                parts = line.rstrip("\n").split(None, 2)
                cmap[parts[0]] = (parts[1], parts[2] if len(parts) > 2 else "")
    return cmap


def cmd_cover_report(args, merged=None):
    """Reports each cover point of the test plan as hit, not hit or missed (not collected,
    with the reason from dv/coverage/cover_points.txt). A plan point <group>.<point> is
    collected under its plan name: a top-level count <group>.<point>[.<bin>] of the
    environment (cover_counts.txt of every run), or a user cover point (cover property,
    covergroup bin) named <group>_<point> in the merged Verilator coverage of the
    regression, or under the name the map gives it. Writes <build>/cover/report.txt."""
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
    if merged is None:
        dats = coverage_dats(build)
        merged = os.path.join(outdir, "merged.dat")
        if dats:
            need("verilator_coverage", "Verilator 5")
            rc, o = run(["verilator_coverage", "--write", merged] + dats)
            if rc:
                raise Failure(f"verilator_coverage failed: {o[-500:]}")
    dat_pts = coverage_dat_points(merged) if os.path.isfile(merged) else []
    user = {}
    for hier, name, v in dat_pts:
        user[name] = user.get(name, 0) + v
        user[hier.rsplit(".", 1)[-1]] = user.get(hier.rsplit(".", 1)[-1], 0) + v
    cmap = read_cover_map()
    lines = [f"Cover report: {len(runs)} top-level runs, {len(dat_pts)} user cover points "
             f"in the merged coverage", ""]
    stats = {"hit": 0, "not hit": 0, "missed": 0}
    for p in plan_points():
        alias, reason = cmap.get(p, (p, ""))
        if alias == "-":
            stats["missed"] += 1
            lines.append(f"{'MISSED':<8} {p:<32} {reason}")
            continue
        names = {alias, COUNT_ALIASES.get(p, p)}
        hits = None
        for k, v in counts.items():
            if any(k == n or k.startswith(n + ".") for n in names):
                hits = (hits or 0) + v
        bins = {}
        for n in names:
            u = n.replace(".", "_")
            if u in user:
                hits = (hits or 0) + user[u]
            bins.update({k[len(u) + 2:]: v for k, v in user.items() if k.startswith(u + "__")})
        if bins:
            # A point of bins (cover points <name>__<bin>, one per value) is hit when every
            # bin is.
            hits = (hits or 0) + sum(bins.values())
            missing = sorted(b for b, v in bins.items() if v == 0)
            note = f"{len(bins) - len(missing)} of {len(bins)} bins" + \
                (f", not hit: {' '.join(missing)}" if missing else "")
            reason = f"{note}; {reason}" if reason else note
            if missing:
                hits = 0
        if hits is None and p.split(".")[0] in ENV_GROUPS and runs:
            hits = 0  # the environment counts its groups in every run
        if hits is None:
            stats["missed"] += 1
            lines.append(f"{'MISSED':<8} {p:<32} not collected: no count or cover point "
                         f"named {alias} ({reason or 'no reason in the map'})")
            continue
        state = "hit" if hits > 0 else "not hit"
        stats[state] += 1
        lines.append(f"{state.upper():<8} {p:<32} {hits}" + (f"  ({reason})" if reason else ""))
    lines += ["", f"{stats['hit']} hit, {stats['not hit']} not hit, {stats['missed']} missed "
              f"of {sum(stats.values())} plan points"]
    with open(os.path.join(outdir, "report.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


# ---------------------------------------------------------------------------------------
# Line and branch coverage of rtl/ over the last regression
# ---------------------------------------------------------------------------------------
COV_TARGET = 90.0
LCOV_RC = ["--rc", "branch_coverage=1", "--ignore-errors", "unused,empty,inconsistent,mismatch"]


def coverage_dats(build):
    """Coverage files of the last regression: one per unit test and per top-level run."""
    return sorted(glob.glob(os.path.join(build, "unit", "*", "cov", "*.dat")) +
                  glob.glob(os.path.join(build, "dv", "*", "*", "coverage.dat")))


def lcov_summary(info):
    """(lines hit, lines, branches hit, branches) of an lcov trace file."""
    rc, o = run(["lcov", "--summary", info] + LCOV_RC)
    if rc:
        raise Failure(f"lcov --summary {info} failed: {o[-300:]}")
    res = []
    for kind in ("lines", "branches"):
        m = re.search(kind + r"\.*: [\d.]+% \((\d+) of (\d+)", o)
        res += [int(m.group(1)), int(m.group(2))] if m else [0, 0]
    return tuple(res)


def pct(hit, total):
    return 100.0 * hit / total if total else 0.0


# Unit folders that hold only declarations (packages of types, parameters and constant
# functions evaluated at elaboration): Verilator gives them no coverage points.
COV_DECL_ONLY = {"rtl/pkg"}


def cmd_coverage(args):
    """Merges the coverage files of the last regression (verilator_coverage), writes an
    lcov trace of rtl/ (paths as in the repository), and reports line and branch coverage
    overall and per unit folder of rtl/ against the target; then the test plan's cover
    points (cover-report). Fails when a figure is below the target or nothing was run."""
    build = os.path.abspath(args.build)
    out = os.path.join(build, "coverage")
    os.makedirs(out, exist_ok=True)
    dats = coverage_dats(build)
    if not dats:
        raise Failure(f"no coverage files under {build}: run make test first")
    need("verilator_coverage", "Verilator 5")
    need("lcov", "apt-get install lcov")
    merged = os.path.join(out, "merged.dat")
    rc, o = run(["verilator_coverage", "--write", merged] + dats)
    if rc:
        raise Failure(f"verilator_coverage --write failed: {o[-500:]}")
    # A unit bench names rtl/x.sv through its file list as dv/unit/<b>/../../../rtl/x.sv:
    # one name per file, so the benches' and the cluster's points of a line add up.
    norm = os.path.join(out, "merged_rtl.dat")
    with open(merged, "rb") as fi, open(norm, "wb") as fo:
        fo.write(re.sub(rb"\x01f\x02[^\x01']*?/\.\./rtl/", b"\x01f\x02rtl/", fi.read()))
    raw = os.path.join(out, "raw.info")
    rc, o = run(["verilator_coverage", "--write-info", raw, norm])
    if rc:
        raise Failure(f"verilator_coverage --write-info failed: {o[-500:]}")
    info = os.path.join(out, "rtl.info")
    rc, o = run(["lcov", "--extract", raw, "rtl/*", "-o", info] + LCOV_RC)
    if rc:
        raise Failure(f"lcov --extract failed: {o[-500:]}")
    units = sorted(d for d in os.listdir(os.path.join(ROOT, "rtl"))
                   if os.path.isdir(os.path.join(ROOT, "rtl", d)))
    # Each unit folder (its generated register block included), and below it the generated
    # block (rtl/<unit>/gen) on its own row, under the same target.
    folders = sorted(units + [f"{u}/gen" for u in units
                              if os.path.isdir(os.path.join(ROOT, "rtl", u, "gen"))])
    rows = [("rtl (all)", lcov_summary(info))]
    for u in folders:
        ui = os.path.join(out, f"{u.replace('/', '_')}.info")
        rc, o = run(["lcov", "--extract", info, f"rtl/{u}/*", "-o", ui] + LCOV_RC)
        if rc:
            raise Failure(f"lcov --extract rtl/{u} failed: {o[-300:]}")
        rows.append((f"rtl/{u}", lcov_summary(ui)))
    lines = [f"Coverage of rtl/ over {len(dats)} runs (line and branch, target "
             f"{COV_TARGET:.0f}% each; exclusions in {COV_VLT})", "",
             f"{'unit':<14} {'lines':>22} {'branches':>22}"]
    below = []
    for name, (lh, lt, bh, bt) in rows:
        lp, bp = pct(lh, lt), pct(bh, bt)
        flag = ""
        if lt == 0 and name in COV_DECL_ONLY:
            lines.append(f"{name:<14} no coverage points (declarations only)")
            continue
        if lt == 0:
            below.append(name)
            lines.append(f"{name:<14} not measured (no run reached its files)")
            continue
        if lp < COV_TARGET or bp < COV_TARGET:
            below.append(name)
            flag = "  BELOW TARGET"
        lines.append(f"{name:<14} {lp:6.1f}% ({lh:>6}/{lt:<6}) {bp:6.1f}% ({bh:>6}/{bt:<6}){flag}")
    lines += ["", f"lcov trace: {info}; per-file figures: lcov --list {info} "
              "--rc branch_coverage=1"]
    with open(os.path.join(out, "summary.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    rc = cmd_cover_report(args, merged)
    if below:
        print(f"FAIL  coverage: below {COV_TARGET:.0f}%: {', '.join(below)}")
        return 1
    print("PASS  coverage")
    return rc


# ---------------------------------------------------------------------------------------
# Mutation table (dv/mutants/mutants.tsv)
# ---------------------------------------------------------------------------------------
MUTANT_TABLE = os.path.join(DV, "mutants", "mutants.tsv")
MUTANT_TIMEOUT = 300


def read_mutants():
    rows = []
    with open(MUTANT_TABLE) as f:
        head = f.readline().rstrip("\n").split("\t")
        for line in f:
            if line.strip() and not line.startswith("#"):
                rows.append(dict(zip(head, line.rstrip("\n").split("\t"))))
    return rows


def apply_mutant(path, line_no, original, mutant):
    """Replaces the statement text original by mutant on the line of path that holds it
    (the one nearest line_no when several do; the RTL moves as it is edited). Returns the
    file's previous text and the line used (1-based), or (None, 0) when no line holds the
    original any more."""
    text = open(path).read()
    lines = text.splitlines(keepends=True)
    hits = [i for i, l in enumerate(lines) if l.split("//", 1)[0].strip() == original]
    if not hits:
        return None, 0
    i = min(hits, key=lambda k: abs(k + 1 - line_no))
    lines[i] = lines[i].replace(original, mutant, 1)
    with open(path, "w") as f:
        f.write("".join(lines))
    return text, i + 1


def bench_folders(root, bench):
    """The rtl/ unit folders a unit bench reads (through its file lists)."""
    files = list_files(os.path.join(root, "dv", "unit", bench, "bench.f"))
    rels = [os.path.relpath(f, root).split(os.sep) for f in files]
    return {r[1] for r in rels if len(r) > 2 and r[0] == "rtl"}


class FolderLocks:
    """Readers-writer locks on rtl/ unit folders of the mutation copy: a row holds its
    folder for writing and the folders its benches read for reading while its mutation is
    applied (apply, Verilator, restore); the C++ compile and the tests run unlocked. A
    waiting writer keeps new readers of its folder out (the common cells, which every bench
    reads, would otherwise wait for a moment without any Verilator run)."""

    def __init__(self):
        self.cv = threading.Condition()
        self.writers = set()
        self.readers = {}
        self.waiting = {}

    def acquire(self, write, read):
        with self.cv:
            self.waiting[write] = self.waiting.get(write, 0) + 1
            self.cv.wait_for(lambda: not (self.writers & (read | {write})) and
                             not self.readers.get(write) and
                             not any(self.waiting.get(f) for f in read))
            self.waiting[write] -= 1
            self.writers.add(write)
            for f in read:
                self.readers[f] = self.readers.get(f, 0) + 1

    def release(self, write, read):
        with self.cv:
            self.writers.discard(write)
            for f in read:
                self.readers[f] -= 1
            self.cv.notify_all()


def mutant_verilate(copy, bench, obj, log):
    """Verilator (C++ generation only) of a unit bench from the mutation copy, with the
    options of unit_build apart from coverage; returns the executable's name."""
    src = os.path.join(copy, "dv", "unit", bench)
    flist = os.path.join(src, "bench.f")
    text = open(flist).read()
    m = re.search(r"--top-module\s+(\S+)", text)
    top = m.group(1) if m else "tb_" + bench
    os.makedirs(obj, exist_ok=True)
    cmd = ["verilator", "--main", "--exe", "--timing", "--assert", "--x-assign", "unique",
           "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", COV_VLT, "-F",
           os.path.relpath(flist, copy)] + COV_SV + ["-Mdir", obj, "-o", "V" + top]
    if "--top-module" not in text:
        cmd += ["--top-module", top]
    cmd += sorted(glob.glob(os.path.join(src, "*.cc")) + glob.glob(os.path.join(src, "*.cpp")))
    rc, o = run(cmd, log=log, cwd=copy, env=verilator_env(copy))
    if rc:
        errs = [l for l in o.splitlines() if "%Error" in l][:1]
        raise Failure("Verilator failed (" + (errs[0] if errs else f"see {log}") + ")")
    return "V" + top


def mutant_compile(copy, obj, exe, jobs, log):
    """The C++ compile of a bench Verilated by mutant_verilate (ccache through OBJCACHE)."""
    rc, o = run(["make", "-C", obj, "-f", exe + ".mk", "-j", str(jobs), "OPT_SLOW=-O0", exe],
                log=log, env=verilator_env(copy))
    path = os.path.join(obj, exe)
    if rc or not os.path.isfile(path):
        raise Failure(f"C++ build failed (see {log})")
    return path


_MUTANT_GEN = {}
_MUTANT_GEN_LOCK = threading.Lock()


def mutant_bench_dir(copy, base, bench):
    """The bench's output folder, with the programs its gen.py writes (once per run)."""
    out = os.path.join(base, "unit", bench)
    with _MUTANT_GEN_LOCK:
        if bench not in _MUTANT_GEN:
            os.makedirs(out, exist_ok=True)
            gen = os.path.join(copy, "dv", "unit", bench, "gen.py")
            _MUTANT_GEN[bench] = None
            if os.path.isfile(gen):
                log = os.path.join(out, "gen.log")
                open(log, "w").close()
                rc, o = run([sys.executable, gen, out], log=log, cwd=os.path.dirname(gen))
                if rc:
                    _MUTANT_GEN[bench] = f"gen.py failed (see {log})"
        if _MUTANT_GEN[bench]:
            raise Failure(_MUTANT_GEN[bench])
    return out


def run_mutant(r, copy, base, jobs, locks):
    """One row, its tests in order until one fails. Before the first test of each bench:
    under the folder locks, apply the mutation, run Verilator for the bench and restore
    the file; then, unlocked, compile it (an object folder of the row, removed afterwards;
    unchanged C++ comes from ccache). Returns (result, killed_by, line the original was
    found on)."""
    path = os.path.join(copy, r["file"])
    folder = r["file"].split("/")[1]
    built = {}
    line = 0
    try:
        for pair in r["tests"].split(","):
            b, name = pair.split("/")
            out = mutant_bench_dir(copy, base, b)
            if b not in built:
                obj = os.path.join(out, f"obj_{r['id']}")
                built[b] = None
                if os.path.isdir(obj):
                    shutil.rmtree(obj)
                log = os.path.join(out, f"{r['id']}_build.log")
                open(log, "w").close()
                reads = bench_folders(copy, b) - {folder}
                locks.acquire(folder, reads)
                try:
                    old, line = apply_mutant(path, int(r["line"]), r["original"], r["mutant"])
                    if old is None:
                        return "skipped", "original text not found", 0
                    try:
                        exe = mutant_verilate(copy, b, obj, log)
                    finally:
                        with open(path, "w") as f:
                            f.write(old)
                except Failure as e:
                    return "invalid", f"{b}: {e}", line
                finally:
                    locks.release(folder, reads)
                try:
                    built[b] = mutant_compile(copy, obj, exe, jobs, log)
                except Failure as e:
                    return "invalid", f"{b}: {e}", line
            plus = dict(unit_tests(b, copy))[name]
            tlog = os.path.join(out, f"{r['id']}_{name}.log")
            open(tlog, "w").close()
            rc, o = run([built[b], "+verilator+rand+reset+2"] + plus +
                        [f"+bench_dir={os.path.join(copy, 'dv', 'unit', b)}"],
                        log=tlog, cwd=out, timeout=MUTANT_TIMEOUT)
            if rc or not PASS_RE.search(o) or FAIL_RE.search(o):
                return "killed", pair, line
        return "survived", "-", line
    finally:
        for b in built:
            shutil.rmtree(os.path.join(base, "unit", b, f"obj_{r['id']}"), ignore_errors=True)


def cmd_mutants(args):
    """Runs every row of the mutation table on one copy of the sources
    (<build>/mutants/src), --jobs rows at a time. A row holds its unit folder (and, for
    reading, the folders the bench reads) only while its mutation is applied: before the
    first test of each of its benches it applies the mutant at the original text nearest
    the row's line (the RTL moves as it is edited; the report gives a moved row's new
    line), runs Verilator for the bench and restores the file. The C++ is then compiled
    unlocked in an object folder of the row (unchanged code from ccache; no coverage
    instrumentation); the row's tests run in order until one fails (killed). A row whose text is gone is skipped and reported. Fails
    when a mutant survives that the table does not list as waived or proved equivalent,
    when a row does not build, or when a result differs from the table's."""
    import time
    t_start = time.time()
    build = os.path.abspath(args.build)
    base = os.path.join(build, "mutants")
    copy = os.path.join(base, "src")
    if os.path.isdir(copy):
        shutil.rmtree(copy)
    for d in ("rtl", "dv", "lint"):
        shutil.copytree(os.path.join(ROOT, d), os.path.join(copy, d),
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    sel = re.compile(args.filter) if args.filter else None
    rows = [r for r in read_mutants() if not sel or sel.search(r["id"])]
    jobs = max(1, args.jobs)
    locks = FolderLocks()
    results = {}
    lock = threading.Lock()

    def do(r):
        t0 = time.time()
        try:
            res, by, line = run_mutant(r, copy, base, 1, locks)
        except Failure as e:
            res, by, line = "invalid", str(e), 0
        with lock:
            results[r["id"]] = (res, by, line, time.time() - t0)
            print(f"      {r['id']} {r['file']} {res}" + (f" by {by}" if by != "-" else "") +
                  f" ({time.time() - t0:.0f} s)", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as ex:
        list(ex.map(do, rows))
    counts = {"killed": 0, "survived": 0, "skipped": 0, "invalid": 0}
    bad = []
    moved = []
    report = []
    for r in rows:
        res, by, line, secs = results[r["id"]]
        counts[res] += 1
        expect = r.get("result", "-")
        excused = res == "survived" and expect in ("waived", "equivalent")
        ok = res in ("killed", "skipped") or excused
        if expect not in ("-", "", "waived", "equivalent") and expect != res:
            ok = False
        if not ok:
            bad.append(r["id"])
        if line and line != int(r["line"]):
            moved.append(f"{r['id']}:{line}")
        text = (f"{'PASS' if ok else 'FAIL':<5} {r['id']} {r['class']:<8} {r['file']}:"
                f"{r['line']} {res}" + (f" by {by}" if by != "-" else "") +
                (f" ({expect} in the table)" if expect not in ("-", "", res) else "") +
                (f" (now line {line})" if line and line != int(r["line"]) else "") +
                f" [{secs:.0f} s]")
        report.append(text)
    summary = (f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
               f"{counts['skipped']} skipped (original text gone: redraw), "
               f"{counts['invalid']} invalid, of {len(rows)} rows; "
               f"{time.time() - t_start:.0f} s wall on {jobs} jobs")
    if moved:
        summary += "\nmutants: lines moved (update the table): " + " ".join(moved)
    print("\n".join(report + [summary]))
    with open(os.path.join(base, "report.txt"), "w") as f:
        f.write("\n".join(report + [summary]) + "\n")
    if bad:
        print(f"FAIL  mutants: {', '.join(bad)}")
        return 1
    print("PASS  mutants")
    return 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("cmd", choices=["sim", "model", "spike", "build", "test", "cover-report",
                                    "coverage", "mutants"])
    ap.add_argument("--cfg", default="edge_main", choices=sorted(CFGS))
    ap.add_argument("--test", default="dot_fp64")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--build", default=os.path.join(ROOT, "build"))
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--filter", default=None,
                    help="test: only the runs whose name matches this regular expression")
    ap.add_argument("plusargs", nargs="*", help="extra plusargs for sim")
    args = ap.parse_args()
    build = os.path.abspath(args.build)
    if args.cmd == "test":
        return cmd_test(args)
    if args.cmd in ("coverage", "mutants"):
        try:
            return cmd_coverage(args) if args.cmd == "coverage" else cmd_mutants(args)
        except Failure as e:
            print(f"FAIL  {args.cmd}: {e}")
            return 1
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
