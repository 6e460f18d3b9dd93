#!/usr/bin/env python3
"""Writes the register table of the control block as reStructuredText.

Reads the SystemRDL source with systemrdl-compiler (the front end PeakRDL uses) and prints
one row per field: offset, register, bits, software access, reset value and description.
Arrays are per hart and shown with the index h. Usage: nj_ctrl_regtable.py IN.rdl OUT.rst
"""
import sys

from systemrdl import RDLCompiler
from systemrdl.node import FieldNode, RegNode


def offset_text(reg):
    """Offset of a register inside the window, with h for every array index above it."""
    parts = []
    const = 0
    node = reg
    while node.parent is not None and node.parent.parent is not None:
        const += node.raw_address_offset
        if node.is_array:
            parts.append(f"0x{node.array_stride:x}*h")
        node = node.parent
    text = f"0x{const:03x}"
    return " + ".join([text] + parts)


def access_text(field):
    sw = field.get_property("sw").name
    if field.get_property("singlepulse"):
        return "w1 (pulse)"
    return {"rw": "rw", "r": "ro", "w": "wo"}.get(sw, sw)


def reset_text(field):
    value = field.get_property("reset")
    if value is None:
        return "hw"
    if isinstance(value, int):
        return f"0x{value:x}"
    return str(value)


def one_line(text):
    return " ".join((text or "").split())


def main():
    compiler = RDLCompiler()
    compiler.compile_file(sys.argv[1])
    top = compiler.elaborate().top
    rows = []
    for node in top.descendants(unroll=False):
        if not isinstance(node, RegNode):
            continue
        name = node.get_path(empty_array_suffix="[h]").split(".", 1)[1]
        first = True
        fields = node.fields()
        for field in fields:
            desc = one_line(field.get_property("desc"))
            if len(fields) == 1 and node.get_property("desc"):
                desc = one_line(node.get_property("desc"))
            bits = f"[{field.msb}:{field.lsb}]" if field.width > 1 else f"[{field.lsb}]"
            rows.append([
                offset_text(node) if first else "",
                name if first else "",
                bits,
                field.inst_name,
                access_text(field),
                reset_text(field),
                desc,
            ])
            first = False
    out = [
        ".. This file is written by rtl/ctrl/regen.sh from rtl/ctrl/nj_ctrl_regs.rdl.",
        "",
        ".. list-table:: Control block registers (offsets inside the 4 KiB window)",
        "   :header-rows: 1",
        "   :widths: 14 22 8 10 8 10 40",
        "",
        "   * - Offset",
        "     - Register",
        "     - Bits",
        "     - Field",
        "     - Access",
        "     - Reset",
        "     - Description",
    ]
    for row in rows:
        out.append(f"   * - {row[0]}".rstrip())
        for cell in row[1:]:
            out.append(f"     - {cell}".rstrip())
    with open(sys.argv[2], "w", encoding="ascii") as handle:
        handle.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
