#!/usr/bin/env python3
"""Writes the sensor_node (FP32-only) programs of the FP subsystem bench: dv/unit/fpss/gen.py
with --flen 32.

  python3 gen.py <out-dir>
"""
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.exit(subprocess.call([sys.executable, os.path.join(HERE, "..", "fpss", "gen.py"),
                          sys.argv[1], "--flen", "32"]))
