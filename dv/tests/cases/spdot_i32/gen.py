#!/usr/bin/env python3
"""Inputs and references of spdot_i32: the spdot kernel with 32-bit indices (the generator
of dv/tests/cases/spdot with --idx-bits 32).

Usage: gen.py --cfg <edge_main|sensor_node> --out <dir>
"""
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "spdot"))
import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(idx_bits=32, name="spdot_i32")
