# Nightjar-CC

Release 1.0. Nightjar-CC is an eight-core RISC-V floating-point compute cluster for
industrial and edge SoCs, in hand-written SystemVerilog: small in-order RV32IMA cores hand
FP work to a decoupled FP subsystem per core, stream units turn affine memory walks into FP
operands, a repetition buffer (FREP) loops FP instructions while the integer core runs
ahead or sleeps, and a banked, SECDED-protected TCDM sits behind a crossbar. A 512-bit AXI4
DMA, a PeakRDL control block, clock gating with an AMBA Q-channel and a RISC-V debug module
complete it. A host drives it through the C driver in `sw/`; the testbench calls the same
driver over DPI. What 1.0 contains, the figures it was signed off with and its known issues:
`doc/release_notes.rst`.

```
 SoC domain (soc_clk_i)  |  cluster domain (clk_i)
 AXI4 slave 64 b  -[CDC]-> power host gate -> narrow AXI interconnect -+-> AXI-to-TCDM ---+
 AXI4 master 64 b <-[CDC]- (host, I$ refill, core external accesses)   +-> control block  |
                         |                                             +-> DMA front end  |
 AXI4 DMA 512 b   <-[CDC]- DMA: queue, 3-D rows, bursts, realignment, TCDM lanes -------->|
 DMI              -[handshake]-> debug module: halt, resume, step, abstract access        |
 Q-channel, rtc_i <-[sync]-> power controller: drain monitors, QACCEPTn/QDENY, mtime     |
 irq_ext_i        -[sync]-> control block: wake, EOC, MSIP, timer, barrier, ECC log      |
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
  with inner and outer repetition and register staggering, three 4-D stream units with
  indirect gather and scatter (8-, 16- and 32-bit indices, index words fetched through the
  partner unit's port while it is idle).
- 128 KiB TCDM in 32 banks: SECDED per word, memory initialization after reset, ECC log,
  background scrubber, error-injection registers, MBIST port.
- DMA: 3-D transfers between AXI and TCDM, 16 read and 8 write bursts outstanding, byte
  realignment, per-transfer IDs, abort on AXI or ECC errors.
- Power controller on the AMBA Q-channel (resets into Q_STOPPED and leaves it through
  Q_EXIT, as the Low Power Interface specification's device does); hardware barrier,
  timers, performance counters.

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
make lint test elab coverage formal mutants   # what CI runs
```

`.ci/run` installs the Debian and PyPI packages the build needs (the RISC-V GCC, the device
tree compiler, ccache, lcov, NumPy, PeakRDL, softfloatpy, Spike), checks that Verilator,
slang, Yosys, SymbiYosys and Verible are on the path (the machine image's; the layout
targets also need OpenSTA and the OpenROAD flow scripts) and runs the second line. `make
test` runs the driver's host test (`sw/test`) and the regression (unit benches, top-level
tests at both configurations, riscv-tests with Spike, the stand-alone model); `make
coverage` merges the line and branch coverage of the last `make test` (its builds are
instrumented) and checks 90 % per unit folder; `make formal` runs the SymbiYosys proofs of
`dv/formal`; `make mutants` runs the mutation table (`dv/mutants/mutants.tsv`, each row's
mutant on a scratch copy of the sources against its unit's tests); `make regs` regenerates
the register blocks and C headers; `make synth CFG=edge_main` synthesizes and times each
edge_main partition at the slow (WC) and fast (BC) corner (`SYN_PART=<unit>` one;
`CFG=sensor_node` the whole cluster); `make sta-cluster` times the assembled partition
netlists; `make pnr` takes the sensor_node partitions of `syn/pnr/` through the OpenROAD
flow, `make pnr-table` reads their reports and `make pnr-smoke PART=<p>` runs a partition's
routed netlist in its unit bench (outside CI).

## Results

Measured on this release's RTL; each figure is printed as a `PERF` line by the test named
(cycles of the cluster clock unless stated). A figure not listed was not measured. The
known issues (`doc/known_issues.rst`) list what is not built, what fails and what misses its
target.

| result | configuration | measured | target |
|---|---|---|---|
| one-core FP64 dot product, 4096 elements, two read streams, FREP of four staggered `fmadd.d` (`make sim CFG=edge_main TEST=dot_fp64 SEED=7`) | edge_main / sensor_node | 4112 cycles, 0.996 FPU operations per cycle / 2747 cycles, 0.746 | 0.9 (met) |
| same with `y` in the same bank order as `x` (`dot_fp64_samebank`, `y = x + 32 KiB`) | edge_main / sensor_node | 4112 cycles, 0.996 / 0.663 | 0.95 (met) |
| eight-core GEMM, 32x32 tiles, aggregate FPU utilization from the counters (`gemm`) | edge_main / sensor_node | 95.7 % (8557 cycles) / 68.1 % (48,140 cycles) | 85 % (met) |
| AXPY, one write stream (`axpy`) | edge_main / sensor_node | 534 cycles, 0.959 / 1812 cycles, 0.283 | 0.9 (met) |
| sparse dot product, 1024 nonzeros, gather with 16-bit / 32-bit indices (`spdot`, `spdot_i32`) | edge_main | 1069 cycles, 0.958 / 1107 cycles, 0.925 | 0.9 (met) |
| same | sensor_node (index words share the gather's own port) | 1468 cycles, 0.698 / 1605 cycles, 0.638 | -- |
| CSR matrix times vector on all harts, rows of varying length with empty rows (`spmv`; at edge_main each hart's data in four banks of its own, alternating accumulator sets, the row split across harts tuned by measuring the loop on this matrix: 0.749, 812 cycles, with the split from the kernel's cost model) | edge_main / sensor_node | 0.757 aggregate (802 cycles) / 0.548 (1171 cycles) | 0.75 (met at edge_main) |
| scatter through an indirect write stream, repeated indices (`spscatter`) | edge_main / sensor_node | 0.654 / 0.284 elements per cycle | -- |
| indirect gather rate (bench `stream_indirect`), 8/16/32-bit indices, partner free / busy | edge_main | 0.995, 1.000, 0.985 / 0.880, 0.783, 0.659 elements per cycle | -- |
| same | sensor_node | 0.749, 0.746, 0.738 / 0.729, 0.726, 0.633 | 0.75 with a free partner (met within the bench's 93 % bound) |
| kernels (FPU utilization): `relu`, `conv2d`, `fft`, `knn`, `monte_carlo_pi`, `dot_fp64_unrolled` | edge_main | 0.959, 0.893, 0.444, 0.195, 0.393, 0.840 | -- |
| same kernels | sensor_node | 0.282, 0.615, 0.281, 0.192, 0.342, 0.667 | -- |
| FP32 SIMD dot product (`dot_fp32_simd`) | edge_main | 2064 cycles, 3.97 flops per cycle | -- |
| DMA, 1,024 beats from a zero-wait AXI memory and back, 64 KiB (16 KiB at sensor_node) (`dma_bw`) | edge_main / sensor_node | 0.999 read beats per SoC cycle (1,025 SoC cycles), write 0.994 (1,030) / the same | 0.9 (met) |
| DMA double buffering, all harts computing on one TCDM buffer while hart 0's DMA fills the other, eight chunks (`dma_double_buffer`) | edge_main / sensor_node | 3,928 / 4,456 cycles | -- |
| DMA, one aligned beat from a zero-wait AXI memory, TCDM always granting, launch response to done, AXI-to-TCDM / TCDM-to-AXI (DMA unit bench, `dma_perf`; both cross the CDC bridge twice) | edge_main | 25 / 25 cycles | -- |
| interrupt to the first handler instruction after a clock-gated WFI (`wake_latency`) | both | trap 3 cycles after the interrupt; first instruction 6 cycles with the handler in the L0, 24 on a cold first wake | 10 (met with a warm L0; the cold wake is a known issue) |
| interrupt raised -4 to +4 cycles from the fall of a core's clock-gate enable (`irq_gate_close`) | both | never lost; 3 cycles to the trap at every offset | -- |
| three interrupt sources raised together, three rounds (`irq_priority`) | both | all 9 taken in the core chapter's priority order, checked by the lock-step model | -- |
| Q-channel idle accept, QREQn falling to QACCEPTn falling (`power_quiesce`, `qch_*`), with the cluster clock stopped by the Q-channel agent | both | 6 to 7 cycles (7 with a hart in WFI: a hart reads asleep once its accesses have completed) | 20 (met) |
| Q-channel idle accept after an `ndmreset` that cut a host write with only its AW done, its owed W beats sent after the pulse and its B taken (`qch_ndmreset_drain`) | edge_main / sensor_node | B SLVERR 2 SoC cycles after the last owed W beat; QACTIVE 0 and the quiesce accepted in 7 / 6 cycles 200 SoC cycles after the `ndmreset` | 20 (met) |
| host slave read of 256 beats (RREADY always 1) cut by `ndmreset` after k R beats, k from 5 to 37, four per run (`ndm_host_rburst`) | edge_main / sensor_node | all 256 beats with RLAST on the last only: k + 8 to k + 10 OKAY beats with the memory's data, the rest SLVERR; last beat 264 to 303 cluster cycles after the write of `ndmreset` = 1, `ndmresetpending` clear after 277 to 317 / 273 to 303, 308 to 319 | every beat owed (met) |
| host slave R presented with RREADY low, `ndmreset` 0 to 20 SoC cycles after RVALID rose, RREADY raised after the write of `ndmreset` = 0 (`ndm_host_rwait`, three per run) | edge_main / sensor_node | RVALID never withdrawn, payload unchanged, OKAY with the memory's word; RVALID held 46 to 58 / 46 to 65 SoC cycles; `ndmresetpending` 1 until the handshake, clear 60 to 76 / 62 to 78 cluster cycles after the write of 1 | held until taken (met) |
| host slave AW accepted with its 8 W beats owed, `ndmreset` 5 to 50 SoC cycles later, the beats sent after the write of 0, then an 8-beat write to A + 4 KiB (`ndm_host_wowed`, three per run) | edge_main / sensor_node | one B (SLVERR) 2 SoC cycles after the last owed beat; A unchanged (the beats taken during the sequence are dropped); A + 4 KiB holds the second write's data; `ndmresetpending` clear 95 to 97 / 95 to 98 cluster cycles after the write of 1 | one B, W beats to their own AW (met) |
| host slave path full at `ndmreset`: 40 single-beat writes with every W beat held (an AW presented to the host bridge's full AW FIFO when drain mode begins), then 32 writes of 8 beats with BREADY held (a W beat owed to an accepted AW presented to the full W FIFO), the pulse 200 SoC cycles after the last handshake (`ndm_host_full`) | edge_main / sensor_node | AW phase: 15 AWs accepted before the pulse, 25 OKAY / 15 SLVERR, `ndmresetpending` clear 75 / 86 cluster cycles after the write of 1; W phase: 32 AWs, 1 OKAY / 31 SLVERR, 120 / 106 cycles; every write one B, OKAY words their data, SLVERR words old or new; no bound checker fires | one B per write, every checker on (met) |
| host slave's SoC-face drain, single-beat writes with AW and W presented together, each write after both handshakes (unit bench `axi_sub_face_drain`, fast bridge model) | the cluster's limits (36) and two others | 1.000 writes per SoC cycle over 600 cycles | -- |
| `mtime` across 4,000 SoC cycles with `clk_i` stopped by the Q-channel agent, `rtc_i` at 8 to 20 cluster periods (`qch_mtime_stopped`) | edge_main / sensor_node | advanced 358 for 356 to 359 `rtc_i` edges / 362 for 360 to 363; a timer due while stopped raises QACTIVE at its edge and the hart takes the interrupt | -- |
| a timer left pending with `mie.MTIE` 0, hart in WFI, 4,000 SoC cycles with `clk_i` stopped (`qch_timer_mtie_off`) | edge_main / sensor_node | QACTIVE high in 0 of 500 samples, the clock stopped 6,252 cycles; with MTIE 1 QACTIVE rises at the `rtc_i` edge where `mtime` reaches `MTIMECMP` (1006 for 1005 to 1007 / 1017 for 1016 to 1018) and the hart takes the interrupt | -- |
| Q-channel out of reset: QACCEPTn rising after the reset release with QREQn high, or after QREQn rises from a reset held in Q_STOPPED (`qch_reset_stopped`, power benches) | both | 4 cycles either way | -- |
| debug halt request to halted: parked hart, hart in WFI, running hart, running FREP loop (abort) (`dbg_halt_*`) | both | 2, 4, 4 to 5, 13 cycles | -- |
| same, execute waiting behind the FP subsystem: a `fence` behind an FREP loop, an offload waiting for a credit behind one, an FP instruction waiting for stream elements (the 1024-cycle time-out) (`dbg_halt_fp_wait_*`, PERF `dbg_halt_latency_hart0_cycles`) | edge_main / sensor_node | 13 / 15, 22 / 22, 1034 / 1034 cycles | -- |
| L0 miss with L1 hit; L1 miss (memory's first beat after d = 6 cycles) | both | 3 stall cycles; 14 | -- |
| FP load-to-use latency (`fpss_load_use`, FP subsystem bench) | both | 4 cycles (the TCDM response enters the FP LSU's input register) | -- |
| synthesis, ASAP7 slow corner, 2.0 ns, before placement, one partition at a time (`make synth CFG=edge_main`, all ten in one run, RTL of commit 476956a, which main's partitions differ from by one comment in `nj_power`; WC setup / BC hold in ps) | edge_main | `nj_core_complex` +108.5 / +30.8 (220,624 cells, 28,827 um2); `nj_l1_icache` +467.6 / +43.7; `nj_tcdm_xbar` +490.4 / +34.2; `nj_tcdm_bank` +407.8 / +42.2; `nj_axi_interconnect` +1100.9 / +37.0; `nj_axi_to_tcdm` +1021.5 / +39.7; `nj_ctrl` +718.5 / +32.9 (72,477 cells); `nj_dma` +283.8 data paths (the launch unit's product register) / +32.3 (230,192 cells, 32,862 um2); `nj_power` +972.8 data paths / +30.8 (2,863 cells); `nj_debug` +1006.5 data paths / +32.0; the synchronizer stages of `nj_dma`, `nj_power` and `nj_debug` +61.3 on their 200 ps bound | 0 or more (met) |
| assembled edge_main timing (`make sta-cluster` on those netlists and the top level of commit 13ea8fd, main's RTL: 2,537,482 instances, `syn/nj_cluster.sdc` with the minimum port delays (0 at the cluster pins) and the synchronizer stages' 200 ps bound; 9.0 / 9.1 / 9.0 GB, 3 min 32 s / 3 min 39 s / 3 min 24 s for WC setup / BC hold / WC hold) | edge_main | WC setup: between partitions, at the ports and on the clock crossings above +300 ps (the report's window), inside the partitions +61.3 ps (the synchronizer stages); BC hold: one cluster port path -4.8 ps (`s_axi_bready` through one gate into the host slave's SoC-face drain's held-B flag, minimum input delay 0, ideal clocks, before placement), the cluster clock's worst +3.1 ps (`mbist_en_i` into the TCDM control's MBIST enable register), between partitions +28.8 ps, inside at least +30.8 ps; WC hold -8.3 ps (the same `s_axi_bready` path; the cluster clock +10.4 ps); the reset synchronizers' unbuffered trees (before placement) reported apart at -124,638.8 ps | 0 or more (met on data paths; one port hold path before placement) |
| whole sensor_node cluster (`make synth CFG=sensor_node`, `syn/nj_cluster.sdc` with the port minimum delays and the synchronizer stages' 200 ps bound, every register at the clock root; one flat run, 14 min; RTL of commit 13ea8fd, main's RTL) | sensor_node | WC setup +344.2 ps on data paths (the DMA launch unit's product register), +61.3 ps on the synchronizer stages; the reset synchronizers' unbuffered trees into the core complexes' clock-gate enables apart (-69.1 ns before placement); BC hold -4.8 ps at one port path (`s_axi_bready` into the host slave's SoC-face drain's held-B flag, minimum input delay 0, before placement), +3.1 ps elsewhere; 491,967 cells, 81,608 um2 | 0 or more (met on data paths; one port hold path before placement) |
| assembled sensor_node timing (`make sta-cluster CFG=sensor_node` on that RTL, 512,632 instances, 2.0 GB, 43 s to 44 s per check after the top level's 13 min synthesis) | sensor_node | WC setup: no data path within 300 ps; BC hold inside every partition at least +30.8 ps, between partitions at least +19.2 ps, crossings over +50 ps; one cluster port path -4.8 ps BC / -8.3 ps WC (`s_axi_bready` into the host slave's SoC-face drain's held-B flag, one gate from the pin at minimum input delay 0; the top level is in no layout partition, so its hold repair falls to the SoC's top-level layout) | 0 or more (met but the port path) |

Core-complex cells (edge_main, hierarchical synthesis report of an earlier run of the same
core complex): integer core 34,834 (register file 8,921, multiplier 8,074); FP subsystem
123,874, of which the FPU 78,165 (FP64 FMA lane 35,161, two FP32 FMA lanes 10,738 and
10,257, divide and square root 12,067, conversion 4,052), the FP register file 21,503
(2,048 flops: three reads and two writes per cycle, so no 1R1W macro fits), the sequencer
7,132; L0 9,333; each stream unit about 9,000. The DMA's 223,302 cells (commit fcfc2cf):
CDC FIFOs 75,061 (R 44,603, W 24,487, AW/AR/B 5,971: the R and W FIFOs would fit the
platform's 1R1W register-file macros, which have separate read and write clocks, but that
needs a dual-clock wrapper not yet written), TCDM lanes 37,776, realignment 35,766
(shifter 22,332, row FIFO 13,434), staging sets 17,410, launch unit 14,737, descriptor
queue 12,294 (DMA chapter).

## Layout of sensor_node

`make pnr`: the stock OpenROAD flow on ASAP7, 2.0 ns cluster clock and 2.5 ns SoC clock,
input and output delays on every port from the integration guide's budget rule. sensor_node
is laid out in 18 partitions along the unit boundaries, each of at most 34,743 cells at
synthesis (integration guide, layout partitions); the two core complexes are one layout,
the TCDM banks and the L1's RAMs are the platform's `fakeram` macros, and `nj_fpss` and
`nj_dma` place their blocks (the FPU; the DMA's front end, CDC bridge, TCDM lanes and
realignment) as macros from those blocks' abstracts. One row per partition from `make
pnr-table` (slack in ps; the cells column is the layout's count; the commit is the one the
layout was made from; time and peak memory of the flow):

| partition | commit | cells | macros | area um2 | util % | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | time | peak GB |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `nj_debug` | 39676c4 | 1,960 | 0 | 213 | 55.7 | +59 | +23 | +136 | +7 | 0 | 0 | 26:58 | 0.9 |
| `nj_power` | 7a70f66 | 4,199 | 0 | 532 | 23.1 | +44 | +19 | +130 | +14 | 0 | 0 | 9:23 | 2.7 |
| `nj_tcdm_bank` | 0913c68 | 4,403 | 3 | 2,065 | 41.2 | +54 | +5 | +208 | +16 | 0 | 0 | 1:22:46 | 2.6 |
| `nj_axi_to_tcdm` | 0913c68 | 7,290 | 0 | 1,009 | 48.3 | +79 | +25 | +272 | +25 | 0 | 0 | 1:34:11 | 2.8 |
| `nj_dma_realign` (block of `nj_dma`) | c55e71a | 7,189 | 0 | 999 | 37.8 | +50 | +24 | +237 | +22 | 0 | 0 | 23:25 | 3.0 |
| `nj_l0` | 1f45b60 | 10,796 | 0 | 1,370 | 48.1 | +33 | +22 | +345 | +27 | 0 | 0 | 1:17:23 | 4.0 |
| `nj_stream` | d04e68d | 10,825 | 0 | 1,466 | 48.7 | +52 | +24 | +149 | +26 | 0 | 0 | 1:51:56 | 3.6 |
| `nj_dma_tcdm` (block of `nj_dma`) | c55e71a | 11,171 | 0 | 1,512 | 38.4 | +94 | +26 | +189 | +39 | 0 | 0 | 30:02 | 4.8 |
| `nj_tcdm_xbar` | d04e68d | 13,730 | 0 | 1,516 | 28.4 | +37 | +13 | +181 | +33 | 0 | 0 | 3:12:40 | 5.7 |
| `nj_l1_icache` | d04e68d | 21,381 | 2 | 6,007 | 41.7 | +34 | +66 | +250 | +24 | 0 | 0 | 1:37:03 | 9.2 |
| `nj_fpu` (block of `nj_fpss`) | c55e71a | 22,531 | 0 | 2,802 | 36.3 | +103 | +42 | +298 | +33 | 0 | 0 | 3:28:38 | 6.2 |
| `nj_fpss` (the FPU a macro) | 39676c4 | 26,645 | 1 | 11,904 | 66.3 | +4 | +14 | +122 | +27 | 0 | 0 | 3:23:52 | 8.1 |
| `nj_dma_cdc_bridge` (block of `nj_dma`) | c55e71a | 27,304 | 0 | 3,885 | 39.4 | +43 | +46 | +124 | +19 | 0 | 0 | 47:02 | 8.6 |
| `nj_dma_front` (block of `nj_dma`) | c55e71a | 30,723 | 0 | 3,561 | 36.6 | +57 | +45 | +260 | +38 | 0 | 0 | 53:45 | 8.9 |
| `nj_axi_interconnect` | c55e71a | 31,541 | 0 | 4,056 | 53.2 | +76 | +48 | +282 | +37 | 0 | 0 | 5:39:19 | 7.8 |
| `nj_ctrl` | 77a5982 | 35,171 | 0 | 4,316 | 50.5 | +71 | +48 | +279 | +30 | 0 | 0 | 4:30:15 | 9.9 |
| `nj_core` | d04e68d | 37,701 | 0 | 4,631 | 47.6 | +40 | +60 | +161 | +27 | 0 | 0 | 5:07:46 | 12.2 |
| `nj_dma` (the four DMA blocks as macros) | b36c0af | 48,111 | 4 | 34,634 | 34.8 | +76 | +28 | +116 | +30 | 0 | 0 | 58:14 | 23.1 |

Every row is laid out with the present SDCs: every port has a minimum delay (integration
guide, partition budgets, hold budgets), every partition's clock pin is at the cluster's
clock root (no clock advance), and the synchronizer chains are kept and bounded (integration
guide, synchronizers). Each was made from its commit's RTL, SDCs and flow files; the RTL of
every partition is unchanged since its commit but for comments, and in `nj_dma` but for its
row fan-out moved into `nj_dma_rows` (Yosys equivalence, both configurations). `nj_dma`'s
worst WC setup path is the TCDM lanes' request into `tcdm_req_o` (+75.8 ps), its ready
chain through the blocks' models meets WC setup by +499.1 ps (through the lanes'
`src_ready_i` into the kill table), and its worst WC hold path is the crossbar's response
into the lanes' `tcdm_rsp_i` (+27.5 ps).

The layouts ran up to eight at a time beside syntheses, simulations and CI runs (load 15 to
30, up to 15 GB of swap in use), so their times are two to three times those of a run alone;
`nj_axi_interconnect`'s includes 1 h 29 min stopped to let the others route. The four DMA
blocks ran together beside a CI run, `nj_dma` after them.

Netlist smoke test (`make pnr-smoke PART=<p>`: the partition's routed netlist, the platform's
standard-cell models and this repository's flip-flop and SRAM models in place of its RTL in
its ports-only unit bench): every closed partition with a bench passes. On the layouts of the
present SDCs: the bank (`tcdm_ports_sensor_node`, 1 of 1), the AXI-to-TCDM adapter
(`axi_path_sensor_node`, 1 of 1), the L0 (`fetch_sensor_node`, 1 of 1), the stream unit
(`stream_ports_sensor_node`, 4 of 4), the power controller (`power_ports`, 6 of 6, among them
`power_ports_ndmreset` and `power_ports_timer`), the L1 (`l1_ports_sensor_node`, 2 of 2), the
FPU (`fpu_sensor_node`, 5 of 5), the debug module (`debug_ports`, 4 of 4), the crossbar
(`tcdm_sensor_node`, 1 of 1), the control block (`ctrl_sensor_node`, 2 of 2), the integer
core (`core_ports_sensor_node`, 96 of 96, the riscv-tests among them), the AXI interconnect
(`axi_path_sensor_node`, 1 of 1) and the DMA's front end, realignment block, TCDM
lanes and CDC bridge (`dma_sensor_node`, 14 of 14 each), and the FP subsystem with the
FPU's routed netlist beside its own (`fpss_sensor_node`, 12 of 12, `fpss_sn_frep_req` among
them). `nj_dma`'s routed netlist with its four blocks' routed netlists
(`dma_sensor_node`, 14 of 14). The assembled-cluster netlist
simulation is not built; each partition's netlist runs in its unit bench instead.

## Verification

`.ci/run` on a clean clone of 920fb8e, alone on the 8-core development machine with a
compile cache holding only a few unit-bench and cluster builds: exit 0 in 34 min 2 s.
`make lint elab` pass (16 min 11 s); `make test` 1,218 passed, 0 failed, 20 expected
failures (30 min 47 s, 187 CPU-minutes); `make coverage` all of `rtl/` 99.3 % lines /
96.1 % branches with the generated register blocks (`rtl/ctrl/gen` 100.0 / 99.8 %,
`rtl/dma/gen` 100.0 / 100.0 %), lowest lines `rtl/axi` 97.5 %, lowest branches `rtl/fpss`
93.1 %, plan cover points 104 hit and 4 not collected (with reasons) of 108; `make formal`
71 of 71 (30 min 19 s wall); `make mutants` 51 of 53 rows killed, 2 waived (`m12`, `m04`;
34 min 2 s). `make sim CFG=edge_main TEST=dot_fp64 SEED=7` on the same clone: PASS
(4112 cycles).

- Regression (`make test`): the driver's host test, the unit benches of every unit, the
  top-level tests of both configurations against the C++ cluster model in lock step, the
  riscv-tests with Spike and the stand-alone model; expected values from the model, Spike,
  SoftFloat (`softfloatpy`) and NumPy, never from the design (verification chapter and test
  plan). The expected failures are listed with their reasons in `dv/tests/known_failures.txt`.
- Coverage (`make coverage`): line and branch coverage of `rtl/` merged over the whole
  regression, 90 % per unit folder. The exclusions and their reasons are in
  `dv/coverage/coverage.vlt`; the plan's cover points in `dv/coverage/cover_points.txt`.
- Formal (`make formal`): 71 SymbiYosys runs, 67 unbounded proofs (k-induction or pdr)
  and 4 cover runs, all pass: among them the TCDM arbiter and crossbar, the bank's SECDED
  code and its control (response order, LR/SC, merge, scrubber), the CDC FIFOs, the
  handshake and level synchronizers under a synchronizer model with metastability, the
  AXI CDC bridge's five channels, the DMA's CDC bridge, the SoC-face drains of the managers and of the host slave, the AXI
  interconnect and its error subordinate, the AXI-to-TCDM adapter, the DMA's AXI engines
  and lanes, the stream credits, the core's scoreboard, the power controller's Q-channel
  and host gate, and in the FP subsystem the FREP sequencer (against a reference of the
  FREP semantics and its discard counts), the FP LSU, the sync path, the write tracking,
  the write-back, the FPU request register and the CSRs. The FP issue stage and the FPU have no proofs. List and properties: verification
  chapter.
- Mutation (`make mutants`): 53 rows (`dv/mutants/mutants.tsv`), each mutant on a scratch
  copy of the sources against its unit's tests; two waived with their reasons, three
  planted bugs among the rows.
- Every bound checker enables its properties only after it has seen its reset; fixed-seed
  runs repeat exactly; every random source of the unit benches draws from a generator of
  its own seeded from the test's seed and name.

## Package substitutions

- Spike: the PyPI package `spike` (Spike packaged with Python bindings), as Debian and
  PyPI serve no other Spike build.

## Documentation

`doc/` (reStructuredText, Sphinx configuration in `doc/conf.py`): release notes,
architecture, integration guide, interfaces, registers, driver, each unit's
microarchitecture (core, fetch, FP subsystem, FPU, streams, TCDM, DMA, AXI, power, debug),
verification and test plan, known issues.
