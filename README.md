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
                         |                          +-> DMA window (DECERR)       |
 irq_ext_i, rtc_i -[sync]-> control block: wake, EOC, MSIP, timer, barrier, counters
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

`make regs` regenerates the register block and C header from the SystemRDL source.

## Status

What this release contains and what it does not is in `doc/known_issues.rst`. Measured
results are below; a figure not listed was not measured.

| result | configuration | measured | target |
|---|---|---|---|

## Package substitutions

- Spike: the PyPI package `spike` (Spike packaged with Python bindings), as Debian and
  PyPI serve no other Spike build.
- SoftFloat vectors: the PyPI package `softfloatpy`.

## Documentation

`doc/` (reStructuredText): architecture, integration guide, interfaces, registers, driver,
each unit's microarchitecture, verification and test plan, known issues.
