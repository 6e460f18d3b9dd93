#!/usr/bin/env python3
"""reset_rerun: the random multi-hart program of rnd_multi (its gen.py, same options)."""
import os
import runpy
import sys

if __name__ == "__main__":
    here = os.path.dirname(os.path.abspath(__file__))
    sys.argv[0] = os.path.join(here, "..", "rnd_multi", "gen.py")
    runpy.run_path(sys.argv[0], run_name="__main__")
