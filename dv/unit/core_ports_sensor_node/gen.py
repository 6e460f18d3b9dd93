#!/usr/bin/env python3
"""Build-time generator of the sensor_node ports-only core bench (run by dv/run.py and by
make pnr-smoke with the build output directory as its argument).

It runs the core bench's generator (dv/unit/core/gen.py: the programs of its cases/ and the
random streams, each with its expected commit list from Spike) for the sensor_node
memory map (32 KiB TCDM, FLEN 32), leaving out fp_offload (double precision) and
dbg_prio (its bench sequence samples the execute stage), and adds the programs of this
folder's cases/ and the riscv-tests ISA programs of dv/tests/fixtures/riscv-tests
(rv32ui, rv32um, rv32ua, rv32mi) in the environment of riscv_test.h here, each also with
its Spike commit list.
"""
import importlib.util
import os

HERE = os.path.dirname(os.path.abspath(__file__))
CORE = os.path.join(HERE, "..", "core")
RVTESTS = os.path.join(HERE, "..", "..", "tests", "fixtures", "riscv-tests")
SUITES = ["rv32ui", "rv32um", "rv32ua", "rv32mi"]

spec = importlib.util.spec_from_file_location("core_gen", os.path.join(CORE, "gen.py"))
core = importlib.util.module_from_spec(spec)
spec.loader.exec_module(core)
core.TCDM_BYTES = 0x8000
core.FLEN = 32


def programs():
    out = []
    for f in sorted(os.listdir(os.path.join(HERE, "cases"))):
        if f.endswith(".S"):
            env = ["-I", HERE, "-I", CORE, os.path.join(CORE, "crt.S")]
            out.append((f[:-2], os.path.join(HERE, "cases", f), env))
    env = ["-I", HERE, "-I", os.path.join(RVTESTS, "env"),
           "-I", os.path.join(RVTESTS, "isa", "macros", "scalar")]
    for suite in SUITES:
        for f in sorted(os.listdir(os.path.join(RVTESTS, "isa", suite))):
            if f.endswith(".S"):
                name = f"{suite}-p-{f[:-2]}"
                # csr.S checks FP stores with FS off when the hart has F (misa), and fails
                # when built without F; it has no Spike list.
                march = ["-march=rv32imaf_zicsr_zifencei"] if name == "rv32mi-p-csr" else []
                out.append((name, os.path.join(RVTESTS, "isa", suite, f), env + march))
    return out


if __name__ == "__main__":
    core.main(extra=programs(), skip=("fp_offload", "dbg_prio"))
