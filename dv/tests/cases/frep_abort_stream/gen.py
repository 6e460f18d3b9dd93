#!/usr/bin/env python3
"""Error injection of frep_abort_stream: writes ecc_inject.txt ("<symbol> <byte offset>")
into the test's build folder. The test bench (nj_tb_ecc_inject) and the stand-alone model
make the 64-bit TCDM word at that address uncorrectable when hart 0 is woken: byte offset
320 of abort_x, element 40 at edge_main (FP64), elements 80 and 81 at sensor_node (FP32).

Usage: gen.py --cfg <edge_main|sensor_node> --out <dir>
"""
import argparse
import os


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--cfg", default="edge_main")
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "ecc_inject.txt"), "w") as f:
        f.write("abort_x 320\n")
    print("frep_abort_stream: uncorrectable word at abort_x + 320")


if __name__ == "__main__":
    main()
