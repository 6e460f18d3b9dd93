# Nightjar-CC

Nightjar-CC is a RISC-V floating-point compute cluster for industrial and edge SoCs, in
hand-written SystemVerilog: small in-order RV32IMA cores hand FP work to a decoupled FP
subsystem per core, stream units turn affine memory walks into FP operands, and a banked,
SECDED-protected TCDM sits behind a crossbar. A host drives it through the C driver in
`sw/`; the testbench calls the same driver over DPI.

```
 SoC domain (soc_clk_i)  |  cluster domain (clk_i)
 AXI4 slave 64 b  -[CDC]-> narrow AXI interconnect -+-> AXI-to-TCDM --------------+
 AXI4 master 64 b <-[CDC]- (host, I$ refill, cores) +-> control block (PeakRDL)   |
                         |                          +-> DMA front end (PeakRDL)   |
 AXI4 DMA 512 b   <-[CDC]- DMA: queue, 3-D rows, bursts, realignment, TCDM lanes ---->|
 irq_ext_i, rtc_i -[sync]-> control block: wake, EOC, MSIP, timer, barrier, counters
 Q-channel <-[sync]-------> power controller: host gate, AXI drain monitors, QACTIVE
                         |  core complex x N: nj_core -offload-> nj_fpss (nj_fpu)  v
                         |   nj_l0 -> shared nj_l1_icache      TCDM crossbar (RR + aging,
                         |   data port, stream units -------->  2-cycle latency) -> banks
                         |                                      512x72 SRAM, SECDED, AMO
```

## Configurations

| parameter | edge_main | sensor_node |
|---|---|---|
| harts | 8 | 2 |
| FPU | FP64, FP32, 2xFP32 SIMD | FP32 |
| streams per core, dimensions, FIFO depth | 3, 4-D, 4 | 2, 2-D, 2 |
| TCDM | 128 KiB, 32 banks | 32 KiB, 8 banks |
| L1 instruction cache | 8 KiB 4-way | 2 KiB 2-way |
| clocks (ASAP7 slow corner) | 500 MHz cluster, 400 MHz SoC | same |

The configuration is selected by the `CfgSel` parameter of `nj_cluster` (`nj_cfg_pkg`).

## Commands

```
make sim CFG=edge_main TEST=dot_fp64 SEED=7   # one top-level test
make lint test elab                           # what CI runs (.ci/run installs the tools)
```

`make regs` regenerates the register block and C header from the SystemRDL source;
`make formal` runs the SymbiYosys proofs of the FIFO and the arbiter. On an 8-core machine
`.ci/run` takes about 19 minutes from a clean clone (113 runs: 14 unit benches, the model
and Spike checks, and 11 top-level simulations); most of it is the two Verilator builds
of the cluster.

## Status

What this release contains and what it does not is in `doc/known_issues.rst`. Measured
results are below; a figure not listed was not measured.

| result | configuration | measured | target |
|---|---|---|---|
| one-core FP64 dot product, 4096 elements, two read streams, unrolled `fmadd.d` without FREP (`make sim CFG=edge_main TEST=dot_fp64 SEED=7`) | edge_main | loop 5002 cycles, 0.819 FPU operations per cycle | 0.9 (missed; see known issues) |
| one-core FP32 dot product, same kernel (`make sim CFG=sensor_node TEST=dot_fp64 SEED=3`) | sensor_node | loop 4089 cycles, 0.501 FPU operations per cycle (2-deep stream FIFOs) | -- |
| FP subsystem dot product with FREP and two streams, 256 `fmadd.d` (unit bench) | edge_main | 1.000 FPU operations per cycle (285 cycles) | 0.9 |
| stream elements per cycle without conflicts (unit bench) | edge_main / sensor_node | 1.000 / 0.500 | 1.0 at edge_main |
| wake latency, interrupt to first instruction after a clock-gated WFI (core bench) | edge_main | 5 cycles | 10 cycles or fewer |
| core load-use latency, taken-branch penalty, mispredict penalty, CPI on an integer kernel | edge_main | 5, 1, 2 cycles; CPI 1.252 | -- |
| L1 hit latency, L1 miss latency (memory first beat after 6 cycles), L0 miss with L1 hit | both | 2, 14, 4 stall cycles | -- |
| FMA latency and throughput; FP64 divide and square root; FP32 divide and square root | edge_main | 4 cycles, 1 per cycle; 62 and 61; 33 and 32 cycles | four-stage FMA |
| TCDM accepted requests per cycle under uniform random traffic, worst wait | edge_main (41 ports, 32 banks) | 21.2 per cycle, 12 cycles (bound 130) | -- |
| control block register read / write from a hart | both | 4 / 3 cycles | -- |
| synthesis at the ASAP7 slow corner, 2.0 ns, before placement: FMA, core, L1, TCDM crossbar with one bank | edge_main | +228, +295, +780, +474 ps worst slack | 0 or more |
| Q-channel idle accept, QREQn falling to QACCEPTn falling, cluster cycles (`make sim CFG=edge_main TEST=power_quiesce SEED=5`, `CFG=sensor_node ... SEED=6`) | edge_main / sensor_node | 7 / 6 to 7 cycles (the SoC clock phase varies with the build and seed) | 20 cycles or fewer |
| Q-channel denial with a running hart, QREQn falling to QDENY rising (drain timeout 256) | both | 263 cycles | -- |
| eight-core GEMM utilization, DMA read beats per cycle, `make pnr` | -- | not measured (DMA and GEMM kernel not in this release) | 85%, 0.9 |

## Package substitutions

- Spike: the PyPI package `spike` (Spike packaged with Python bindings), as Debian and
  PyPI serve no other Spike build.
- SoftFloat vectors: the PyPI package `softfloatpy`.

## Documentation

`doc/` (reStructuredText): architecture, integration guide, interfaces, registers, driver,
each unit's microarchitecture, verification and test plan, known issues.
