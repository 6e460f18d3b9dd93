#!/usr/bin/env python3
"""Test runner of the Nightjar-CC verification environment.

  run.py sim   --cfg <cfg> --test <test> --seed <n>   one top-level test on nj_cluster
  run.py model --cfg <cfg> --test <test>              one test on the stand-alone model
  run.py spike --cfg <cfg> --test <isa_test>          model against Spike, commit logs
  run.py build --cfg <cfg>                            the Verilator build only
  run.py test                                         unit benches and dv/tests/top.list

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


def build_kernel(build, cfg, test, host=True):
    """Builds kernel.elf, kernel.bin, kernel_syms.h and host.so of a test."""
    src = os.path.join(CASES, test)
    if not os.path.isdir(src):
        raise Failure(f"no test folder dv/tests/cases/{test}")
    out = test_dir(build, cfg, test)
    os.makedirs(out, exist_ok=True)
    log = os.path.join(out, "build.log")
    open(log, "w").close()
    c = CFGS[cfg]
    gen = os.path.join(src, "gen.py")
    if os.path.isfile(gen):
        rc, o = run([sys.executable, gen, "--cfg", cfg, "--out", out], log=log)
        if rc:
            raise Failure(f"gen.py failed (see {log})")
    need(RISCV_CC, "apt-get install gcc-riscv64-unknown-elf")
    sources = sorted(glob.glob(os.path.join(src, "*.S")) + glob.glob(os.path.join(src, "*.c")))
    sources = [s for s in sources if os.path.basename(s) != "host.c"]
    if not sources:
        raise Failure(f"no kernel sources in dv/tests/cases/{test}")
    elf = os.path.join(out, "kernel.elf")
    cmd = [RISCV_CC] + RISCV_CFLAGS + [
        f"-DNJ_FLEN={c['flen']}", f"-DNJ_CFG_SEL={c['sel']}", f"-DNJ_NUM_HARTS={c['harts']}",
        "-I", os.path.join(DV, "sw"), "-I", out, "-I", src,
        "-T", os.path.join(DV, "sw", "link.ld"), f"-Wl,--defsym=__tcdm_size={c['tcdm']:#x}",
        "-Wl,-Map=" + os.path.join(out, "kernel.map"),
        os.path.join(DV, "sw", "crt0.S")] + sources + ["-o", elf]
    rc, o = run(cmd, log=log)
    if rc:
        raise Failure(f"kernel build failed (see {log})")
    rc, o = run(["riscv64-unknown-elf-objcopy", "-O", "binary", elf,
                 os.path.join(out, "kernel.bin")], log=log)
    if rc:
        raise Failure("objcopy failed")
    write_nji(os.path.join(out, "kernel.bin"), os.path.join(out, "kernel.nji"), cfg)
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


def build_host(out, src, log):
    host = os.path.join(src, "host.c")
    if not os.path.isfile(host):
        host = os.path.join(DV, "tb", "host", "nj_host_boot.c")
    drv = os.path.join(ROOT, "sw", "src", "nj_driver.c")
    if not os.path.isfile(drv):
        raise Failure("driver sources sw/src/nj_driver.c missing")
    cmd = ["gcc", "-shared", "-fPIC", "-O1", "-g", "-Wall", "-std=gnu11",
           "-I", os.path.join(ROOT, "sw", "include"), "-I", os.path.join(DV, "tb", "dpi"),
           "-I", os.path.join(DV, "tb", "host"), "-I", out, "-I", src, "-DNJ_RAL_DPI",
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
    boot = not os.path.isfile(os.path.join(CASES, test, "host.c")) and test.startswith("isa_")
    out = build_kernel(build, cfg, test, host=not boot)
    exe = build_model(build)
    image = os.path.join(out, "kernel.bin" if boot else "kernel.nji")
    cmd = [exe, "--cfg", cfg, "--image", image, "--dir", out,
           "--log", os.path.join(out, "model_commits.log")]
    cmd += ["--boot"] if boot else ["--host", os.path.join(out, "host.so")]
    pfile = os.path.join(CASES, test, "plusargs.txt")
    if os.path.isfile(pfile):
        cmd += ["--plusargs", pfile]  # the DMA port memory's settings (fill, error ranges)
    # PERF lines of a model run count model steps, not cycles: they stay in the log only.
    rc, o = run(cmd, log=log, timeout=MODEL_TIMEOUT)
    if rc or not PASS_RE.search(o) or FAIL_RE.search(o):
        m = re.search(r"TEST FAILED: (.*)", o)
        raise Failure(m.group(1) if m else f"model run failed (rc {rc}, see {log})")


COUNTER_CSRS = {0xB00, 0xB02, 0xB80, 0xB82, 0xC00, 0xC01, 0xC02, 0xC80, 0xC81, 0xC82}
COMMIT_RE = re.compile(r"core\s+(\d+): \d (0x[0-9a-f]+) \((0x[0-9a-f]+)\)(.*)")


def parse_commits(path, stop_addr):
    """Commits inside the cluster window up to the store to tohost (inclusive)."""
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
            regs = tuple((r, int(v, 16)) for r, v in writes if r != "x0")
            mem = tuple(int(a, 16) for a in re.findall(r"mem (0x[0-9a-f]+)", rest))
            insn = int(m.group(3), 16)
            if (insn & 0x7f) == 0x73 and (insn >> 12) & 7 and (insn >> 20) in COUNTER_CSRS:
                regs = ()  # counter values depend on the implementation's timing
            out.append((pc, insn, regs, mem))
            if stop_addr in mem:
                break
    return out


def spike_dtb(out, cfg):
    """Device tree for Spike: TCDM and the register windows as memory, no UART (Spike's
    default UART sits at 0x1000_0000, the cluster base)."""
    need("dtc", "apt-get install device-tree-compiler")
    c = CFGS[cfg]
    rc, dts = run(["spike", "--isa=rv32imafd", "--priv=m", "-m0x20000000:0x1000", "--dump-dts",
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


def run_spike(build, cfg, test, log):
    need("spike", "pip install spike")
    out = build_kernel(build, cfg, test, host=False)
    exe = build_model(build)
    c = CFGS[cfg]
    elf = os.path.join(out, "kernel.elf")
    dtb = spike_dtb(out, cfg)
    slog = os.path.join(out, "spike_commits.log")
    cmd = ["spike", "--isa=rv32imafd", "--priv=m", f"--dtb={dtb}",
           f"-m0x10000000:{c['tcdm']:#x},0x10080000:0x2000", "--log-commits",
           f"--log={slog}", "--instructions=2000000", elf]
    rc, o = run(cmd, log=log, timeout=MODEL_TIMEOUT)
    if not os.path.isfile(slog) or os.path.getsize(slog) == 0:
        raise Failure(f"Spike wrote no commit log (rc {rc}, see {log})")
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
    a = parse_commits(slog, tohost)
    b = parse_commits(mlog, tohost)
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


def run_sim(build, cfg, test, seed, jobs, log, extra=()):
    out = build_kernel(build, cfg, test)
    exe = verilator_build(build, cfg, jobs)
    rundir = os.path.join(build, "dv", cfg, f"{test}_{seed}")
    os.makedirs(rundir, exist_ok=True)
    plus = []
    pfile = os.path.join(CASES, test, "plusargs.txt")
    if os.path.isfile(pfile):
        plus = open(pfile).read().split()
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
    entries = []
    for line in open(os.path.join(DV, "tests", "top.list")):
        line = line.split("#", 1)[0].strip()
        if line:
            t, c, s = line.split()[:3]
            entries.append((t, c, int(s)))
    return entries


def prebuild(build, benches, cfgs, jobs):
    """Builds every unit bench and every top-level configuration in parallel, jobs C++
    compile jobs in all, so the regression waits for the longest build, not their sum.
    Returns {bench: (exe, out) or Failure}; top-level results stay in verilator_build's
    cache."""
    workers = max(1, min(len(benches) + len(cfgs), jobs // 2))
    per_build = max(1, jobs // workers)

    def unit(bench):
        try:
            return unit_build(build, bench, per_build)
        except Failure as e:
            return e

    def top(cfg):
        try:
            verilator_build(build, cfg, per_build)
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
                rc, o = run([exe, "+verilator+rand+reset+2"] + plus +
                            [f"+bench_dir={os.path.join(DV, 'unit', bench)}"],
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
        if t.startswith("isa_"):
            log2 = os.path.join(build, "dv", c, f"{t}_spike.log")
            open(log2, "w").close()
            group.append((f"spike/{c}/{t}",
                          lambda t=t, c=c, log=log2: run_spike(build, c, t, log2)))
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


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("cmd", choices=["sim", "model", "spike", "build", "test"])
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
        res.report(f"spike/{args.cfg}/{args.test}",
                   lambda: run_spike(build, args.cfg, args.test, log))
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
