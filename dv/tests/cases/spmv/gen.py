#!/usr/bin/env python3
"""Inputs and references of the spmv kernel: y = A x with A in CSR form (row pointers,
16-bit column indices, values) on every hart.

Rows have random lengths (0 to MAXLEN nonzeros, about one row in eight empty, distinct
sorted columns per row). The rows are split into one contiguous range per hart
(spmv_part[h] .. spmv_part[h + 1]); the split is input data, not part of the check.
sensor_node balances the harts' nonzeros plus a per-row overhead (split_min_max).
edge_main uses EDGE_MAIN_PART, chosen by measurement: the cost model's split, with
per-row costs calibrated on the kernel's loop window, then the splits that move one
boundary by one row, kept while the window (PERF spmv_loop_cycles) shrank.

Layout. sensor_node: the CSR arrays as they are (spmv_val, spmv_col, spmv_x). edge_main
(SPMV_BANKED): one array spmv_mem of 256-byte rows, one 64-bit word per bank (32 banks),
in which hart h owns banks h, h + 8, h + 16 and h + 24, so no other hart's stream meets
its streams in a bank: its values at byte 8 h + 128 k (banks h and h + 16), its copy of x
at byte 8 (h + 8) + 128 c (banks h + 8 and h + 24, gathered with SHIFT 7) and its packed
16-bit column indices after that copy (64-bit index word j at byte 8 (h + 8) + 128 (512 +
j)). The matrix, the vector and the results are the same; only their places change.

The kernel computes row i as four accumulators, nonzero k of the row into accumulator
k mod 4 (fmadd under FREP, rd and rs3 staggered), then (a0 + a1) + (a2 + a3); an empty
row is +0.0. softfloatpy (Berkeley SoftFloat) computes that exact sequence (spmv_fused:
the design and the model must match it bit for bit); NumPy computes the same order with
rounded products, within twice nj_gen.gamma(len/4 + 3) * sum|A[i][k] x[k]| of it per row.

edge_main: FP64, 192 rows, 512 columns, 8 harts; sensor_node: FP32, 64 rows, 256 columns,
2 harts.

Usage: gen.py --cfg <edge_main|sensor_node> --out <dir>
"""
import os
import sys

import numpy as np
import softfloatpy as sf

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "common"))
import nj_gen  # noqa: E402


# Per-row costs of the sensor_node split in FPU cycles, estimated from the kernel's
# schedule.
ROW_COST = 6
EMPTY_COST = 1
# The edge_main split (module docstring): 802 loop cycles; the cost model with 13, 15 and 3
# extra cycles per row of at least five nonzeros, per shorter row and per empty row gives
# 0, 26, 50, 76, 97, ... (812 cycles).
EDGE_MAIN_PART = [0, 26, 50, 75, 97, 122, 146, 169, 192]
BANKS = 32
ROW_BYTES = 8 * BANKS


def split_min_max(cost, parts):
    """Boundaries [0, b1, .., rows] of `parts` contiguous ranges whose largest sum of
    cost is the smallest possible (binary search on the bound, greedy fill)."""
    def fill(bound):
        bounds, acc = [0], 0
        for i, c in enumerate(cost):
            if acc + c > bound and acc > 0:
                bounds.append(i)
                acc = 0
            acc += int(c)
        return bounds

    lo, hi = int(cost.max()), int(cost.sum())
    while lo < hi:
        mid = (lo + hi) // 2
        if len(fill(mid)) <= parts:
            hi = mid
        else:
            lo = mid + 1
    bounds = fill(lo)
    while len(bounds) < parts:
        bounds.append(len(cost))
    return [int(b) for b in bounds] + [len(cost)]


def banked_layout(f, vals, colidx, x, rp, part, harts):
    """spmv_mem of the edge_main layout (module docstring) as 64-bit words, and the byte
    offsets in it of each hart's first value, its copy of x and its first index word."""
    assert harts * 4 == BANKS
    cols = len(x)
    nnz_h = [int(rp[part[h + 1]] - rp[part[h]]) for h in range(harts)]
    words_h = [(n + 3) // 4 for n in nnz_h]
    val_off = [8 * h for h in range(harts)]
    x_off = [8 * (h + 8) for h in range(harts)]
    col_off = [8 * (h + 8) + 128 * cols for h in range(harts)]
    size = max([val_off[h] + 128 * nnz_h[h] for h in range(harts)] +
               [col_off[h] + 128 * words_h[h] for h in range(harts)])
    nrows = -(-size // ROW_BYTES)
    mem = np.zeros(nrows * BANKS, dtype=np.uint64)
    for h in range(harts):
        k0 = int(rp[part[h]])
        bits = vals[k0:k0 + nnz_h[h]].view(np.uint64)
        mem[(val_off[h] + 128 * np.arange(nnz_h[h])) // 8] = bits
        mem[(x_off[h] + 128 * np.arange(cols)) // 8] = x.view(np.uint64)
        idx = np.zeros(4 * words_h[h], dtype=np.uint64)
        idx[:nnz_h[h]] = colidx[k0:k0 + nnz_h[h]]
        packed = idx[0::4] | idx[1::4] << 16 | idx[2::4] << 32 | idx[3::4] << 48
        mem[(col_off[h] + 128 * np.arange(words_h[h])) // 8] = packed
    f.write("#define SPMV_BANKED 1\n")
    nj_gen.c_array(f, "uint32_t", "spmv_val_off", val_off, str, per_line=8)
    nj_gen.c_array(f, "uint32_t", "spmv_x_off", x_off, str, per_line=8)
    nj_gen.c_array(f, "uint32_t", "spmv_col_off", col_off, str, per_line=8)
    nj_gen.c_array(f, "uint64_t", "spmv_mem", mem, lambda w: f"0x{int(w):016x}u", per_line=4,
                   attr=f" __attribute__((aligned({ROW_BYTES})))")


def main():
    args, fpf = nj_gen.setup()
    fp64, dt, _, u, _, ctype, suffix, hexf = fpf
    rows, cols, harts, maxlen = (192, 512, 8, 56) if fp64 else (64, 256, 2, 40)
    rng = np.random.default_rng(20261220)
    lens = rng.integers(1, maxlen + 1, rows)
    lens[rng.random(rows) < 0.125] = 0
    lens[0] = 0  # the first row of hart 0 and two consecutive rows empty
    lens[7:9] = 0
    rp = np.concatenate(([0], np.cumsum(lens))).astype(np.uint32)
    nnz = int(rp[-1])
    colidx = np.concatenate([np.sort(rng.choice(cols, n, replace=False)) for n in lens]
                            ).astype(np.uint16)
    vals = rng.uniform(-1.0, 1.0, nnz).astype(dt)
    x = rng.uniform(-1.0, 1.0, cols).astype(dt)
    # sensor_node: contiguous row ranges that minimize the largest per-hart cost, a row
    # costing its nonzeros (one FMA each) plus the kernel's overhead per row (ROW_COST for a
    # non-empty row: its reduction and the loop transitions; EMPTY_COST for an empty one).
    cost = np.where(lens > 0, lens + ROW_COST, EMPTY_COST).astype(np.int64)
    part = EDGE_MAIN_PART if fp64 else split_min_max(cost, harts)
    if fp64:
        fl, fma, add = sf.Float64.from_float, sf.f64_mul_add, sf.f64_add
    else:
        fl, fma, add = sf.Float32.from_float, sf.f32_mul_add, sf.f32_add
    fused = np.zeros(rows)
    ref = np.zeros(rows)
    tol = np.zeros(rows)
    for i in range(rows):
        a, b = int(rp[i]), int(rp[i + 1])
        if a == b:
            continue
        v = vals[a:b]
        g = x[colidx[a:b]]
        acc = [fl(0.0) for _ in range(4)]
        for k in range(b - a):
            acc[k % 4] = fma(fl(float(v[k])), fl(float(g[k])), acc[k % 4])
        fused[i] = add(add(acc[0], acc[1]), add(acc[2], acc[3])).to_float()
        prod = (v * g).astype(dt)
        s = [np.cumsum(prod[k::4], dtype=dt)[-1] if len(prod[k::4]) else dt(0) for k in range(4)]
        ref[i] = float(dt(dt(s[0] + s[1]) + dt(s[2] + s[3])))
        kk = (b - a) // 4 + 3
        tol[i] = 2.0 * kk * u / (1.0 - kk * u) * float(np.sum(np.abs(
            v.astype(np.float64) * g.astype(np.float64))))
    with open(os.path.join(args.out, "data.h"), "w") as f:
        f.write("/* Generated by gen.py: inputs of spmv (CSR). */\n#include <stdint.h>\n")
        f.write(f"#define SPMV_ROWS {rows}\n#define SPMV_COLS {cols}\n#define SPMV_NNZ {nnz}\n")
        nj_gen.c_array(f, "uint32_t", "spmv_rp", rp, lambda a: str(int(a)), per_line=8)
        nj_gen.c_array(f, "uint32_t", "spmv_part", part, str, per_line=8)
        if fp64:
            banked_layout(f, vals, colidx, x, rp, part, harts)
        else:
            nj_gen.c_array(f, "uint16_t", "spmv_col", colidx, lambda a: str(int(a)),
                           per_line=12)
            nj_gen.c_array(f, ctype, "spmv_val", vals, hexf)
            nj_gen.c_array(f, ctype, "spmv_x", x, hexf)
    with open(os.path.join(args.out, "expected.h"), "w") as f:
        f.write("/* Generated by gen.py: references of spmv. */\n")
        f.write(f"#define SPMV_ROWS {rows}\n#define SPMV_ESIZE {8 if fp64 else 4}\n")
        f.write(f"#define SPMV_HARTS {harts}\n")
        for name, arr in (("spmv_fused", fused), ("spmv_ref", ref), ("spmv_tol", tol)):
            nj_gen.c_array(f, "static const double", name, arr, nj_gen.hexf())
    per_hart = [int(rp[part[h + 1]] - rp[part[h]]) for h in range(harts)]
    print(f"spmv: {rows} rows x {cols}, nnz {nnz}, {int(np.sum(lens == 0))} empty rows, "
          f"nonzeros per hart {per_hart}, rows per hart {np.diff(part).tolist()}, cost per hart "
          f"{[int(cost[part[h]:part[h + 1]].sum()) for h in range(harts)]}")


if __name__ == "__main__":
    main()
