# Nightjar-CC

Nightjar-CC is an eight-core RISC-V floating-point compute cluster for industrial and edge
SoCs, in hand-written SystemVerilog: small in-order RV32IMA cores hand FP work to a
decoupled FP subsystem per core, stream units turn affine memory walks into FP operands, a
repetition buffer (FREP) loops FP instructions while the integer core runs ahead or sleeps,
and a banked, SECDED-protected TCDM sits behind a crossbar. A 512-bit AXI4 DMA, a PeakRDL
control block, clock gating with an AMBA Q-channel and a RISC-V debug module complete it. A
host drives it through the C driver in `sw/`; the testbench calls the same driver over DPI.

```
 SoC domain (soc_clk_i)  |  cluster domain (clk_i)
 AXI4 slave 64 b  -[CDC]-> power host gate -> narrow AXI interconnect -+-> AXI-to-TCDM ---+
 AXI4 master 64 b <-[CDC]- (host, I$ refill, core external accesses)   +-> control block  |
                         |                                             +-> DMA front end  |
 AXI4 DMA 512 b   <-[CDC]- DMA: queue, 3-D rows, bursts, realignment, TCDM lanes -------->|
 DMI              -[handshake]-> debug module: halt, resume, step, abstract access        |
 Q-channel        <-[sync]-> power controller: drain monitors, QACCEPTn/QDENY, QACTIVE    |
 irq_ext_i, rtc_i -[sync]-> control block: wake, EOC, MSIP, timer, barrier, ECC log      |
                         |  core complex x N: nj_core -offload-> nj_fpss (FREP, nj_fpu)   v
                         |   nj_l0 -> shared nj_l1_icache        TCDM crossbar (RR + aging,
                         |   data port, stream units ---------->  2-cycle latency) -> banks
                         |                                        512x72 SRAM, SECDED, AMO,
                         |                                        scrubber, MBIST port
```

## Features

- RV32IMA + Zicsr M-mode cores with precise exceptions, WFI with clock gating, Debug Mode
  (halt, resume, single step, `ebreak`, abstract register access over DMI).
- FP subsystem per core: FP64, FP32 and 2xFP32 SIMD (custom opcodes), four-stage FMA, FREP
  with inner and outer repetition and register staggering, three 4-D stream units.
- 128 KiB TCDM in 32 banks: SECDED per word, memory initialization after reset, ECC log,
  background scrubber, error-injection registers, MBIST port.
- DMA: 3-D transfers between AXI and TCDM, 16 read and 8 write bursts outstanding, byte
  realignment, per-transfer IDs, abort on AXI or ECC errors.
- Power controller on the AMBA Q-channel; hardware barrier, timers, performance counters.

## Configurations

| parameter | edge_main | sensor_node |
|---|---|---|
| harts | 8 | 2 |
| FPU | FP64, FP32, 2xFP32 SIMD | FP32 |
| streams per core, dimensions, FIFO depth | 3, 4-D, 4 | 2, 2-D, 2 |
| repetition buffer | 16 entries | 4 entries |
| TCDM | 128 KiB, 32 banks | 32 KiB, 8 banks |
| L1 instruction cache | 8 KiB 4-way | 2 KiB 2-way |
| DMA | 512 b, 8 lanes, 16/8 bursts | 128 b, 2 lanes, 4/4 bursts |
| clocks (ASAP7 slow corner) | 500 MHz cluster, 400 MHz SoC | same |

The configuration is selected by the `CfgSel` parameter of `nj_cluster` (`nj_cfg_pkg`).

## Commands

```
make sim CFG=edge_main TEST=dot_fp64 SEED=7   # one top-level test
make lint test elab                           # what CI runs (.ci/run installs the tools)
```

`make regs` regenerates the register blocks and C headers from the SystemRDL sources;
`make formal` runs the SymbiYosys proofs of the FIFO and the arbiter; `make cover-report`
merges the cover counts of a regression; `make synth CFG=edge_main` synthesizes and times
the edge_main partitions (`CFG=sensor_node`: the whole cluster) with the OpenROAD flow.

`.ci/run` from a clean clone took 16 min 39 s on this 8-core machine (the installs, lint and
elab, 18 unit benches, and 854 model, Spike and simulation runs of `dv/tests/top.list`,
including the riscv-tests; 801 passed, 0 failed, 53 expected failures), with a synthesis
running beside it (14 min 49 s in an earlier run); the aim is ten minutes. It was not
measured on a 2-core machine (`make test JOBS=2`).

## Status

What this release contains and what it does not is in `doc/known_issues.rst`. Measured
results are below, each printed as a `PERF` line by the test named; a figure not listed was
not measured.

| result | configuration | measured | target |
|---|---|---|---|
| one-core FP64 dot product, 4096 elements, two read streams, FREP of four staggered `fmadd.d`, `wfi` until FP idle (`make sim CFG=edge_main TEST=dot_fp64 SEED=7`) | edge_main | loop 4111 cycles, 0.996 FPU operations per cycle | 0.9 (met) |
| same kernel | sensor_node | 4111 cycles, 0.498 (2-deep stream FIFOs) | -- |
| the same dot product as an unrolled loop without FREP (`dot_fp64_unrolled`) | edge_main / sensor_node | 5002 cycles, 0.819 / 4089 cycles, 0.501 | -- |
| FP32 SIMD dot product (`dot_fp32_simd`) | edge_main | 2063 cycles, 3.97 flops per cycle | -- |
| eight-core GEMM, 32x32 tiles, aggregate FPU utilization from the counters (`gemm`) | edge_main | 94.7% (8648 cycles) | 85% (met) |
| kernels (loop cycles, FPU utilization): `axpy`, `relu`, `conv2d`, `fft`, `knn`, `monte_carlo_pi` | edge_main | 915, 0.560; 534, 0.959; 1352, 0.852; 2294, 0.446; 7170, 0.198; 6512, 0.393 | -- |
| same kernels and `gemm` | sensor_node | 2068, 0.248; 1815, 0.282; 10262, 0.449; 13828, 0.296; 29239, 0.194; 14983, 0.342; `gemm` 67421, 0.486 | -- |
| DMA, 64 KiB from a zero-wait AXI memory (`dma_bw`) | edge_main | 0.999 read beats per SoC cycle (1024 beats in 1025 cycles); write 0.994 | 0.9 (met) |
| FREP back-to-back loops, bubble between them (`frep_b2b`) | both | 0 cycles | -- |
| interrupt to the first handler instruction after a clock-gated WFI (`wake_latency`) | edge_main / sensor_node | 6 cycles with the handler in the L0 (trap taken 3 cycles after the interrupt); 26 on the first wake, whose handler fetch misses the caches | 10 cycles or fewer (met with a warm L0) |
| Q-channel idle accept, QREQn falling to QACCEPTn falling (`power_quiesce`, `qch_host_stopped`) | edge_main / sensor_node | 7 / 6 cycles | 20 cycles or fewer |
| Q-channel denial with a running hart (drain timeout 256) | both | 262 to 263 cycles | -- |
| debug halt request to halted (running hart, hart in WFI, parked hart) | edge_main | 4, 4, 2 cycles | -- |
| TCDM memory initialization after reset; one scrub sweep of the whole TCDM at the default interval (256) | both | 512 cycles; 131,072 cycles | -- |
| host image load of 64 KiB, single accesses against bursts (`host_load_64k`) | edge_main | 179,330 against 12,002 cycles | -- |
| L0: loop of four lines after warm-up; loop of six lines (fetch bench) | both | 0 misses; one miss (4 stall cycles) per iteration | -- |
| core load-use latency, taken-branch penalty, mispredict penalty, CPI on an integer kernel | edge_main | 5, 1, 2 cycles; CPI 1.252 | -- |
| L1 hit latency, L1 miss latency (memory first beat after 6 cycles), L0 miss with L1 hit | both | 2, 14, 4 stall cycles | -- |
| FMA latency and throughput; FP64 divide and square root; FP32 divide and square root | edge_main | 4 cycles, 1 per cycle; 62 and 61; 33 and 32 cycles | four-stage FMA |
| TCDM accepted requests per cycle under uniform random traffic, worst wait | edge_main (41 ports, 32 banks) | 21.2 per cycle, 12 cycles (bound 130) | -- |
| synthesis at the ASAP7 slow corner, 2.0 ns, before placement (`make synth CFG=edge_main`, one partition per distinct unit): worst setup slack, cells, area | edge_main | `nj_core_complex` -362 ps, 194,546 cells, 25,424 um2 (every failing endpoint in the FP subsystem's issue stage and sequencer); `nj_dma` +389 ps, 223,448 cells, 30,647 um2; `nj_tcdm_xbar` +490 ps, 189,476 cells, 23,001 um2; `nj_tcdm_bank` +422 ps, 3,681 cells; `nj_l1_icache` +457 ps, 61,188 cells; `nj_ctrl` +662 ps, 68,893 cells; `nj_axi_to_tcdm` +1,022 ps; `nj_debug` +1,036 ps; `nj_power` +1,089 ps; `nj_axi_interconnect` +1,101 ps | 0 or more (missed by `nj_core_complex`) |
| synthesis of the whole cluster (`make synth CFG=sensor_node`, `syn/nj_cluster.sdc`, crossings bounded by maximum delays alone) | sensor_node | 465,640 cells, 77,482 um2; cluster clock -767 ps (1,103 failing endpoints: 1,078 in the FP subsystems, 15 in stream units; the worst path runs from a bank's SRAM macro through correction and the crossbar's response mux into the FP subsystem's issue stage in one cycle); SoC clock +1,019 ps | 0 or more (missed) |
| `make pnr` of sensor_node | -- | not run | closes at both clocks |

## Package substitutions

- Spike: the PyPI package `spike` (Spike packaged with Python bindings), as Debian and
  PyPI serve no other Spike build.
- SoftFloat vectors: the PyPI package `softfloatpy`.

## Documentation

`doc/` (reStructuredText): architecture, integration guide, interfaces, registers, driver,
each unit's microarchitecture (core, fetch, FP subsystem, FPU, streams, TCDM, DMA, AXI,
power, debug), verification and test plan, known issues.
