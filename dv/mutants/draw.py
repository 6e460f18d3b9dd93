#!/usr/bin/env python3
"""Draws the mutation table once: 30 one-line faults in rtl/, half in control logic.

  python3 dv/mutants/draw.py > dv/mutants/mutants.tsv    (run once; the table is committed)

Candidate lines are statements of the units that have a unit bench (assignments and if
conditions; not declarations, comments, resets, generate conditions or elaboration
checks). A line is control logic
when it names a handshake, state, enable, counter or select signal, else datapath. The
draw takes, round robin over the units, alternately a control and a datapath line at
random (Python's random on one fixed seed), and one mutation operator that applies to it.
The planted bugs of the test plan follow as rows p1, p2. The columns result and
killed_by are filled in by hand from the report of make mutants.
"""
import os
import random
import re

SEED = 20261219
COUNT = 30
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
# Unit folders of rtl/ (those with a unit bench; rtl/tech is tested by the common bench,
# rtl/power, rtl/debug and rtl/top only at the top level) and the unit tests each mutant
# runs, as bench/test, in order (the first failure kills). rtl/axi holds the SoC-face drain
# too, which only its own bench instantiates. The committed table's rows carry their tests
# themselves (run.py mutants reads them there); this list is the draw's.
UNITS = {
    "common": "common/common_s1,common/common_s2",
    "core": "core/isa_rv32i,core/isa_rv32m,core/isa_zicsr,core/exc_sync,core/irq_prio,"
            "core/dbg_seq,core/rand_s1,core/rand_s4",
    "fetch": "fetch/fetch_edge_main_s1,fetch/fetch_edge_main_s4",
    "fpss": "fpss/fpss_prog1,fpss/fpss_prog2,fpss/fpss_prog7_nostream,fpss/fpss_prog5_reset,"
            "fpu/fpu_gaps_backpressure",
    "stream": "stream/stream_dims,stream/stream_errors,stream/stream_shadow,"
              "stream/stream_status,stream/stream_random_s5",
    "tcdm": "tcdm/tcdm_edge_main_s1,tcdm_rel/tcdm_rel_s1,tcdm_aging/tcdm_aging,"
            "tcdm/tcdm_edge_main_s2",
    "dma": "dma/dma_baddesc,dma/dma_cross4k,dma/dma_errors,dma/dma_abort,dma/dma_shapes,"
           "dma/dma_queue,dma/dma_align",
    "axi": "axi_path/axi_path_s1,axi_path/axi_path_s2,axi_face_drain/narrow_s1,"
           "axi_face_drain/wide2_s1",
    "ctrl": "ctrl/ctrl_s1,ctrl/ctrl_s5",
}
# The test plan's planted bugs, run like the mutants (rows after the drawn ones).
PLANTS = [
    ("p1", "tcdm", "plant", "rtl/tcdm/nj_tcdm_arbiter.sv", "74",
     "end else if (|req_old) begin", "end else if (1'b0) begin",
     "tcdm_aging/tcdm_aging,tcdm_aging_sensor_node/tcdm_aging_sn"),
    ("p2", "dma", "plant", "rtl/dma/nj_dma_realign.sv", "93",
     "p_d.lead = (d < a);", "p_d.lead = (d + 1'b1 < a);",
     "dma/dma_shapes,dma/dma_align"),
]
CONTROL_RE = re.compile(r"valid|ready|gnt|grant|req|state|_en\b|_en_|enable|full|empty|stall|"
                        r"busy|cnt|count|ptr|credit|ack|hold|flush|kill|abort|done|last|sel|"
                        r"\bif\b|pending|err", re.I)
# (pattern, replacement) pairs; the first group keeps the context.
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<![&|])&(?![&=])", "|"), (r"(?<![|&])\|(?![|=])", "&"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r" \+ ", " - "), (r" - ", " + "),
    (r"(?<![<>=!])>(?!=)", ">="), (r">=", ">"), (r"\^", "&"),
    (r"!(?!=)", ""), (r"~", ""),
]
STMT_RE = re.compile(r"^\s*(assign\b.*=|if \(|end else if \(|[\w.\[\]:+\-]+\s*(<=|=)\s)")
SKIP_RE = re.compile(r"^\s*(//|\$|localparam|parameter|input|output|logic|typedef|function|"
                     r"for \(|case|default)|\$error|\$fatal|'0;$|'1;$|rst_ni|begin : gen")


def candidates(unit):
    out = []
    base = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(base)):
        if not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        path = os.path.join("rtl", unit, name)
        for no, text in enumerate(open(os.path.join(ROOT, path)), 1):
            code = text.split("//", 1)[0].rstrip()
            if not code or SKIP_RE.search(code) or not STMT_RE.search(code):
                continue
            ops = [(p, r) for p, r in OPERATORS if re.search(p, code)]
            if ops:
                kind = "control" if CONTROL_RE.search(code) else "data"
                out.append((path, no, code.strip(), kind, ops))
    return out


def main():
    rng = random.Random(SEED)
    pools = {u: candidates(u) for u in UNITS}
    rows = []
    used = set()
    kinds = ["control", "data"]
    i = 0
    while len(rows) < COUNT:
        unit = list(UNITS)[i % len(UNITS)]
        kind = kinds[len(rows) % 2]
        i += 1
        pool = [c for c in pools[unit] if c[3] == kind and (c[0], c[1]) not in used]
        if not pool:
            continue
        path, no, code, kind, ops = rng.choice(pool)
        pat, rep = rng.choice(ops)
        hits = [m for m in re.finditer(pat, code)]
        m = rng.choice(hits)
        mutant = code[:m.start()] + rep + code[m.end():]
        used.add((path, no))
        rows.append((f"m{len(rows) + 1:02d}", unit, kind, path, str(no), code, mutant,
                     UNITS[unit], "-", "-"))
    print("\t".join(["id", "unit", "class", "file", "line", "original", "mutant", "tests",
                     "result", "killed_by"]))
    for r in rows + [p + ("-", "-") for p in PLANTS]:
        print("\t".join(r))


if __name__ == "__main__":
    main()
