Nightjar-CC 1.0 release notes
=============================

Release 1.0 is the first release of Nightjar-CC: the whole cluster in both shipped
configurations, its C driver, its verification environment, its synthesis and layout
scripts and this documentation. The control block's ``VERSION`` register reads
``0x0001_0000`` (major 1, minor 0; :doc:`registers`), and the driver opens a cluster whose
major version is 1 (:doc:`driver`).

This chapter lists what 1.0 contains, the figures it was signed off with and its known
issues. All eighteen layout partitions of sensor_node closed with the SDCs of 1.0, which
set no minimum port delays, so hold at the partitions' ports was not timed (known issues). Every figure below was measured; each names the test or command that printed it. A
figure not listed was not measured. The complete list of known issues is
:doc:`known_issues`.

What 1.0 contains
-----------------

Units
~~~~~

Both configurations contain every unit; the configuration record (``nj_cfg_pkg``) sizes
them.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - unit
     - RTL
     - function
   * - integer core
     - ``rtl/core``
     - RV32IMA with Zicsr, M-mode, single issue, in order; scoreboard of eight outstanding
       loads and offloads, precise exceptions, WFI, Debug Mode (:doc:`core`)
   * - instruction fetch
     - ``rtl/fetch``
     - four-line L0 per core; shared L1 instruction cache with parity, next-line prefetch,
       refill over the narrow AXI master, ``fence.i`` flush (:doc:`fetch`)
   * - FP subsystem
     - ``rtl/fpss``
     - FP sequencer with the repetition buffer (FREP, inner and outer repetition, staggering
       of up to four operand fields, abort), FP register file with NaN-boxing, FP load-store
       unit, sync path to the core (:doc:`fpss`, :doc:`isa_custom`)
   * - FPU
     - ``rtl/fpss``
     - IEEE 754 FP64, FP32 and 2xFP32 SIMD; four-stage FMA, compare, classify, min/max, sign
       injection, conversions, iterative division and square root, all rounding modes and
       flags (:doc:`fpu`)
   * - stream units
     - ``rtl/stream``
     - affine address generator, read or write, credit-based prefetch FIFO, status, stream
       fence; indirect gather and scatter with 8-, 16- and 32-bit indices (:doc:`stream`)
   * - TCDM
     - ``rtl/tcdm``
     - crossbar with round-robin arbitration and aging, fixed two-cycle latency; banks of
       512 x 72 SRAM with SECDED per 64-bit word, LR/SC and AMOs, corrected-error counter
       and log, scrubber, error injection, memory initialization after reset, MBIST port
       (:doc:`tcdm`)
   * - DMA engine
     - ``rtl/dma``
     - 8-entry descriptor queue, 3-D strided transfers, 4 KiB splitting, realignment,
       transfer IDs, abort on SLVERR, DECERR or an uncorrectable word (:doc:`dma`)
   * - AXI
     - ``rtl/axi``
     - narrow AXI interconnect, AXI-to-TCDM adapter, AXI CDC bridges, narrow-master
       converter (:doc:`axi`)
   * - control block
     - ``rtl/ctrl``
     - PeakRDL register block with its hand-written wrapper: identification, wake and end of
       computation, host interrupts, hardware barrier, MSIP, ``mtime`` and ``mtimecmp``,
       performance counters, ECC log, scrubber and injection control (:doc:`registers`)
   * - power controller
     - ``rtl/power``
     - clock-gate enables per core, FPU and stream unit; AMBA Q-channel with the host gate,
       drain, QDENY and QACTIVE (:doc:`power`)
   * - debug module
     - ``rtl/debug``
     - RISC-V external debug subset over DMI: halt, resume, single step, ``ebreak``,
       abstract register access (:doc:`debug`)
   * - top level
     - ``rtl/top``
     - ``nj_cluster`` and the core complex
   * - common and technology cells
     - ``rtl/common``, ``rtl/tech``
     - FIFOs, arbiters, CDC cells, reset synchronizer, SECDED code; SRAM, clock-gate and
       synchronizer wrappers with ASAP7 macro simulation models

Indirect streams (gather and scatter), which the requirements list for a later release, are
in 1.0 at both configurations. Not in 1.0: the loop-replay mode, FP16 and FP8 SIMD with the
expanding dot product, multi-cluster DMA and barriers, and a retention power state.

Configurations
~~~~~~~~~~~~~~

The ``CfgSel`` parameter of ``nj_cluster`` selects one (:doc:`integration`):

=====================================  ===========================  ======================
parameter                              edge_main                    sensor_node
=====================================  ===========================  ======================
harts                                  8                            2
FPU formats                            FP64, FP32, 2xFP32 SIMD      FP32
streams per core, dimensions, FIFO     3, 4-D, 4                    2, 2-D, 2
repetition buffer entries              16                           4
TCDM                                   128 KiB, 32 banks            32 KiB, 8 banks
L1 instruction cache                   8 KiB, 4-way                 2 KiB, 2-way
L0 per core                            4 lines of 32 B              4 lines of 32 B
DMA width, lanes, outstanding R/W      512 b, 8, 16/8               128 b, 2, 4/4
DMA descriptor queue                   8                            8
clocks (ASAP7 slow corner)             500 MHz cluster, 400 MHz     same
                                       SoC
=====================================  ===========================  ======================

What an integrator connects
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ports of ``nj_cluster`` (integration guide, "Ports"):

* clocks and resets: ``clk_i`` (cluster, 500 MHz), ``soc_clk_i`` (SoC faces of the AXI
  ports, 400 MHz), ``rst_ni`` and ``soc_rst_ni`` (asynchronous, active low, synchronized
  inside), ``test_mode_i``;
* ``s_axi_*``: AXI4 subordinate, 64-bit data, 4-bit ID, for the host (TCDM, control block,
  DMA window);
* ``m_axi_*``: AXI4 manager, 64-bit data, for instruction refills and the cores' accesses
  outside the cluster window;
* ``d_axi_*``: AXI4 DMA manager, 512-bit data at edge_main, 128-bit at sensor_node;
* interrupts: ``irq_ext_i`` per hart and ``rtc_i`` in; ``irq_eoc_o``, ``irq_dma_o`` and
  ``irq_err_o`` out (levels in the cluster clock domain);
* AMBA Q-channel: ``qreqn_i``, ``qacceptn_o``, ``qdeny_o``, ``qactive_o``;
* ``dmi_*``: the debug module interface;
* ``mbist_*``: raw access to the TCDM banks in test mode;
* ``hart_id_base_i``: the ``mhartid`` strap of hart 0.

``syn/nj_cluster.sdc`` is the cluster's timing constraint, with the reason of every timing
exception beside it (integration guide, "Timing exceptions").

Driver
~~~~~~

``sw/`` holds the C11 host driver: ``nj_open``, ``nj_load``, ``nj_wake``, ``nj_wait_irq``,
``nj_perf_read``, ``nj_quiesce`` and the other calls of ``sw/include/nj_driver.h``, the DMA
calls of ``sw/include/nj_dma.h`` (``nj_dma_copy``, ``nj_dma_wait``, ``nj_dma_abort``), the
register-access layer ``sw/include/nj_ral.h`` with its memory-mapped back end, and the
PeakRDL-generated register headers. The testbench calls the same driver over DPI through its
own back end of the register-access layer. ``nj_quiesce`` calls a hook that the SoC supplies
for its Q-channel controller (:doc:`driver`, integration guide "Q-channel").

Deliverables
~~~~~~~~~~~~

================  ===========================================================================
folder            contents
================  ===========================================================================
``rtl/``          the SystemVerilog RTL, a folder per unit with its ``.f`` file list; the
                  register blocks generated from ``rtl/ctrl/nj_ctrl_regs.rdl`` and
                  ``rtl/dma/nj_dma_regs.rdl`` (``make regs``)
``doc/``          this documentation: architecture, integration guide, interfaces,
                  registers, driver, custom instructions, each unit's microarchitecture,
                  verification, test plan, known issues
``sw/``           the driver and register headers; ``sw/test`` its host-side test
``dv/``           the test bench, agents, C++ cluster model, unit benches, bound checkers,
                  coverage, formal proofs, mutation table, tests and test inputs
``syn/``          SDC and flow settings: edge_main synthesis per partition, the assembled
                  timing, the sensor_node layout partitions (``syn/pnr``)
``lint/``         Verilator waivers, each with its reason, and the Verible format flags
``Makefile``      ``sim``, ``test``, ``lint``, ``elab``, ``coverage``, ``formal``,
                  ``mutants``, ``regs``, ``synth``, ``sta-cluster``, ``pnr``, ``pnr-table``,
                  ``pnr-screen``, ``pnr-smoke``
``.ci/run``       the CI entry point: installs the packages and runs ``make lint test elab
                  coverage formal mutants``
================  ===========================================================================

Sign-off figures
----------------

Figures from the README and :doc:`known_issues`, cycles of the cluster clock unless stated.
Each performance figure is a ``PERF`` line of the test named.

Performance targets
~~~~~~~~~~~~~~~~~~~

The requirements' targets, at edge_main:

.. list-table::
   :header-rows: 1
   :widths: 30 22 30 18

   * - target
     - test
     - edge_main
     - result
   * - one-core FP64 dot product, 4096 elements: at least 0.9 FPU operations per cycle
     - ``make sim CFG=edge_main TEST=dot_fp64 SEED=7``
     - 4112 cycles, 0.996 FPU operations per cycle
     - met
   * - eight-core FP64 GEMM, 32x32 tiles: at least 85 % aggregate FPU utilization from the
       counters
     - ``gemm``
     - 95.7 % (8557 cycles)
     - met
   * - DMA of 64 KiB from a zero-wait AXI memory: at least 0.9 read beats per SoC cycle
     - ``dma_bw``
     - 0.999 read beats per SoC cycle, write 0.995
     - met
   * - interrupt to the first instruction after a clock-gated WFI: at most 10 cycles
     - ``wake_latency``
     - trap 3 cycles after the interrupt; first instruction 6 cycles with the handler in the
       L0, 24 on a cold first wake
     - met with a warm L0; missed on the first wake
   * - idle Q-channel accept: at most 20 cycles
     - ``power_quiesce``, ``qch_*``
     - 6 to 7 cycles
     - met

The same tests at sensor_node, for which the requirements state no target: ``dot_fp64``
2747 cycles, 0.746; ``gemm`` 68.1 % (48,140 cycles); ``dma_bw`` 0.999 read and 0.994 write
beats per SoC cycle; ``wake_latency`` and the Q-channel accept as at edge_main.

Targets of the architecture and the unit chapters:

.. list-table::
   :header-rows: 1
   :widths: 44 34 22

   * - target
     - measured
     - result
   * - ``dot_fp64_samebank`` (``y`` in the same bank order as ``x``): 0.95
     - 4112 cycles, 0.996
     - met
   * - ``axpy``, one write stream: 0.9
     - 534 cycles, 0.959
     - met
   * - ``spdot``, ``spdot_i32`` (sparse dot product, 1024 nonzeros, 16- and 32-bit
       indices): 0.9
     - 1069 cycles, 0.958; 1107 cycles, 0.925
     - met
   * - ``spmv`` (CSR matrix times vector on all harts): 0.75
     - 0.757 aggregate (802 cycles)
     - met
   * - indirect gather at sensor_node with a free partner (bench ``stream_indirect``): 0.75
     - 0.749, 0.746 and 0.738 elements per cycle (8-, 16- and 32-bit indices; busy partner
       0.729, 0.726, 0.633)
     - within the bench's bound of 93 % of 0.75

The other measured figures (the kernel suite, FP32 SIMD, debug halt latency, fetch miss
and FP load-to-use latencies) are in the README's results table and the test plan's
"Status".

Timing at 2.0 ns
~~~~~~~~~~~~~~~~

Before placement (ideal clocks, no wires), OpenSTA on the Yosys netlists, setup at the slow
corner (WC), hold at the fast corner (BC), slack in ps:

* ``make synth CFG=edge_main``, one partition at a time, RTL of ``a9494e5``:
  ``nj_core_complex`` +108.5 WC setup, +30.8 BC hold (219,989 cells, 28,808 um2);
  ``nj_l1_icache`` +467.6 / +43.7, ``nj_tcdm_xbar`` +490.4 / +34.2, ``nj_tcdm_bank``
  +407.8 / +42.2, ``nj_axi_interconnect`` +1100.9 / +37.0, ``nj_axi_to_tcdm`` +1021.5 /
  +39.7, ``nj_ctrl`` +750.7 / +32.9, ``nj_dma`` +257.1 / +30.8 (223,302 cells, 30,974
  um2), ``nj_power`` +1066.7 / +30.8, ``nj_debug`` +1011.8 / +30.8 (integration guide).
* ``make synth CFG=sensor_node`` (the whole cluster, one flat run, RTL of ``fcfc2cf``): WC
  setup +279.8 ps, BC hold +15.3 ps, 474,822 cells, 79,203 um2.
* ``make sta-cluster CFG=sensor_node`` (500,461 instances, RTL of ``fcfc2cf``): every data
  path meets at WC, the worst +215.9 ps (inside the DMA launch unit), +387.1 ps between
  layout partitions; the reset trees -31.0 ns before placement; BC hold +19.2 ps. Every
  layout partition's budgets hold on the assembled paths but the stream unit's 200 ps after
  ``tcdm_rsp_i`` (21.6 ps over in each of its four instances, before placement); those
  assembled paths meet with +701.3 ps.
* ``make sta-cluster`` (assembled edge_main, 2,507,201 instances, one OpenSTA run per
  corner) on those partition netlists: every data path meets at WC, the worst +257.1 ps
  inside ``nj_dma`` (the DMA launch unit); between partitions, at the cluster ports and on
  the crossings more than +300 ps (the report's window); BC hold at least +28.8 ps; the
  reset synchronizers' unbuffered trees reported apart (-121.5 ns before placement).
* RTL changed after the ``fcfc2cf`` runs: the power controller's reset state (Q_STOPPED),
  its host gate's reset value, and the stream unit's index path and request valids. Both
  units were laid out again on the new RTL (below) and the edge_main runs above are on it;
  the whole sensor_node cluster was not synthesized or timed again.

Layout of sensor_node
~~~~~~~~~~~~~~~~~~~~~

``make pnr``: the stock OpenROAD flow on ASAP7, sensor_node in 18 partitions of at most
34,743 cells each at synthesis (the integer core; integration guide, layout partitions),
2.0 ns cluster and 2.5 ns SoC clock, slack in ps, one row per partition from ``make
pnr-table``; its cells column is the layout's count. The commit is the one each layout was
made from.

.. csv-table::
   :header: partition, commit, cells, macros, area um2, util %, WC setup, WC hold, BC setup,
            BC hold, DRC, unrouted, time, peak GB

   ``nj_tcdm_bank``, 32ca7b2, "4,369", 3, "2,062", 41.1, +49, +99, +208, +42, 0, 0, 1:22:15, 2.7
   ``nj_power``, f818640, "1,108", 0, 110, 8.8, +260, +68, +389, +31, 0, 0, 6:29, 2.1
   ``nj_debug``, b8bb9b8, "1,783", 0, 201, 52.3, +167, +40, +349, +18, 0, 0, 8:27, 2.2
   ``nj_axi_to_tcdm``, b841a03, "7,153", 0, 999, 47.8, +79, +88, +272, +40, 0, 0, 36:25, 2.9
   ``nj_dma_realign``, 978a5e7, "7,159", 0, 996, 37.7, +50, +85, +237, +38, 0, 0, 17:35, 3.8
   ``nj_l0``, 221521a, "10,448", 0, "1,345", 47.2, +22, +84, +346, +38, 0, 0, 49:51, 4.0
   ``nj_stream``, f818640, "10,452", 0, "1,438", 47.8, +77, +60, +158, +26, 0, 0, 27:08, 6.0
   ``nj_dma_tcdm``, c109be4, "10,421", 0, "1,460", 37.1, +99, +91, +190, +41, 0, 0, 31:09, 4.4
   ``nj_tcdm_xbar``, 765329a, "13,731", 0, "1,518", 28.4, +40, +74, +184, +31, 0, 0, 25:33, 7.4
   ``nj_l1_icache``, 358cbff, "20,447", 2, "5,938", 41.2, +40, +101, +243, +24, 0, 0, 1:17:56, 9.7
   ``nj_fpu``, 697bfc3, "22,439", 0, "2,795", 36.2, +104, +68, +298, +32, 0, 0, 1:09:31, 7.8
   ``nj_dma_cdc_bridge``, fcfc2cf, "24,678", 0, "3,563", 36.6, +33, +60, +260, +23, 0, 0, 53:37, 9.5
   ``nj_fpss``, 606333f, "25,778", 1, "11,846", 66.0, +0.8, +61, +140, +29, 0, 0, 51:04, 9.7
   ``nj_axi_interconnect``, d2efc70, "26,557", 0, "3,692", 48.4, +72, +84, +282, +37, 0, 0, 34:29, 8.9
   ``nj_dma_front``, 4e78ba3, "29,561", 0, "3,472", 35.7, +69, +84, +280, +36, 0, 0, 1:43:00, 10.9
   ``nj_ctrl``, 91537bf, "32,359", 0, "4,082", 48.6, +57, +82, +273, +37, 0, 0, 1:04:40, 9.9
   ``nj_core``, 05269fd, "35,533", 0, "4,484", 46.1, +42, +65, +208, +26, 0, 0, 1:52:02, 11.9
   ``nj_dma``, 06d5b5a, "42,726", 4, "33,920", 34.5, +86, +81, +93, +31, 0, 0, 1:18:59, 23.1

* All eighteen partitions close at both corners and both clocks with the SDCs of 1.0: every
  net routed, no router DRC violation, no negative setup or hold slack inside them (the
  SDCs set no minimum port delays, so hold at the ports was not timed). The RTL of each is unchanged since its
  layout apart from comments, an unused parameterization of the CDC FIFO and the macros'
  shared simulation models.
* ``nj_dma``, the parent that places the DMA's four blocks, closes on its fifth attempt
  (``06d5b5a``, clock advance 400 ps): the earlier attempts failed after clock tree
  synthesis (-531.8 ps, no advance), in global routing (14,748 overflows, blocks against
  the die edge), after global routing (-14.6 ps, input port buffers) and after detailed
  routing (-80.2 ps: the 550 ps advance was larger than its tree's 227 to 290 ps to the
  blocks' clock pins, which the TCDM lanes' grant and response inputs cannot absorb). Its
  routed netlist with its blocks' passes the netlist smoke test (``dma_sensor_node``, 14 of
  14).
* Netlist smoke test (``make pnr-smoke PART=<p>``, the partition's ports-only unit bench on
  the routed netlist with the platform's cells): passes on the routed netlist of every
  closed partition with a bench, with the counts, PERF lines and end times of the RTL runs;
  the FP subsystem with the FPU's routed netlist beside its own, and the routed ``nj_dma``
  with its four blocks' (14 of 14 on its fourth and on its fifth layout). The assembled-cluster
  netlist is not simulated.

Regression, coverage, formal and mutation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` from a clean clone of ``b0e2fea`` (this release's RTL and verification code;
the later commits change documentation and layout comments only), on the 8-core
development machine with nothing else running but a netlist smoke test in its first
minutes: exit 0 in 31 min 13 s.

==================  =========================================================================
target              result
==================  =========================================================================
``make test``       1,116 passed, 0 failed, 20 expected failures
                    (``dv/tests/known_failures.txt``), 27 min 46 s wall, 130 CPU-minutes
``make coverage``   passes: lines / branches of ``rtl/`` over the whole regression, both
                    configurations, all 99.1 / 95.8 % (the generated register blocks
                    excluded); lowest unit folder ``rtl/fpss``
                    97.7 / 93.1 %; every unit folder at 90 % or more; plan cover points 104
                    hit, 0 not hit and 4 not collected (each with its reason) of 108
``make formal``     67 of 67 SymbiYosys runs pass (65 unbounded proofs, 2 cover runs),
                    31 min 14 s wall, 48 CPU-minutes (the run's critical path)
``make mutants``    37 of 39 rows killed, 2 waived with their reasons (``m12``, ``m04``), the
                    three planted bugs among the killed, 30 min 14 s
``make lint elab``  pass, 18 min 30 s (at a lower priority beside the regression)
all                 31 min 13 s; the CI machine ran the previous commit's in 29 min 18 s
==================  =========================================================================

Per unit folder (lines / branches): axi 96.6 / 94.9 %, common 100 / 94.5 %, core
99.8 / 97.7 %, ctrl 99.3 / 96.0 %, debug 98.1 / 94.0 %, dma 99.7 / 99.6 %, fetch 100 /
99.4 %, fpss 97.7 / 93.1 %, power 100 / 99.2 %, stream 100 / 96.4 %, tcdm 100 / 95.0 %,
tech 100 / 100 %, top 100 / 99.8 %; the exclusions and their reasons are in
``dv/coverage/coverage.vlt``.

How 1.0 was verified
--------------------

* Top level (:doc:`verification`): a class-based SystemVerilog environment under Verilator
  drives ``nj_cluster`` through the C driver over DPI, with AXI memory agents applying random
  backpressure and error responses, a Q-channel agent, a DMI agent, an interrupt source and
  covergroups, from random initial state on fixed seeds with assertions on. Scoreboards
  compare every hart's commit trace and the final memory with the C++ cluster model, which
  is written from the specification chapters.
* Independent checks: Spike on the programs without custom opcodes and on the riscv-tests,
  SoftFloat (``softfloatpy``) on random FPU vectors in every rounding mode, NumPy on the
  kernels (dot, AXPY, GEMM, ReLU, 2-D convolution, FFT, kNN, Monte Carlo pi, and the sparse
  kernels). The PyPI package ``spike`` provides Spike (README, "Package substitutions").
* Unit benches per unit, written from the unit's chapter, with bound checker modules holding
  the concurrent assertions (:doc:`test_plan`).
* ``make lint`` (Verilator ``-Wall`` and slang on both configurations, Verible's format
  check) and ``make elab`` (Yosys: no unintended latch, combinational loop, undriven or
  multiply driven net).
* ``make formal``, ``make coverage`` and ``make mutants`` as above; the proofs and the
  mutation table are in :doc:`verification`.
* Netlist smoke tests of the layout partitions as above. The driver's host-side test
  (``sw/test``, over a fake back end, the DMA calls included) runs first in ``make test``.

Known issues
------------

A summary; :doc:`known_issues` gives each issue with its reason, and
``dv/tests/known_failures.txt`` lists the 20 expected failures of the regression.

* ``make pnr``: all 18 of sensor_node's partitions closed at both corners with the SDCs of
  1.0, which set no minimum port delays. With the present SDCs (minimum delays on every
  port, every partition's clock pin at the clock root, ``nj_dma``'s blocks on clock ports
  of their own) every partition is laid out again and closed (README). The core
  complex's own logic, the TCDM control and ECC report, the AXI CDC bridges, the host
  gate, the peripheral demultiplexers, the narrow-master converter and the synchronizers
  are in no layout partition, and no simulation of the assembled-cluster netlist is
  built.
* Missed targets: the wake latency on the first wake after a program start (24 cycles to
  the handler's first instruction, whose fetch misses both instruction caches; 6 with the
  handler in the L0, target 10).
* Expected failures that the M-mode-only hart cannot pass: the riscv-tests
  ``rv32ui-p-ma_data`` (misaligned accesses trap), ``rv32mi-p-breakpoint`` (no trigger
  module) and ``rv32mi-p-pmpaddr`` (no PMP), and the Spike comparison of ``rv32mi-p-csr``
  (``misa.X``).
* Departures and limitations of the built units, among them: the DMA uses AXI ID 0 for every
  burst; the debug module has no Program Buffer, no System Bus Access and no Access Memory
  command; AXI exclusive accesses are performed as normal accesses; PMP is not implemented;
  sensor_node's 2-deep stream FIFOs bound a read stream to 0.75 elements per cycle.
* Timing figures are from synthesis only (ideal clocks, no wires), apart from the
  partitions whose layouts closed.
* Verification gaps: the formal proofs cover control blocks, not the FP subsystem or the
  DMA's CDC bridge, and the crossbar's starvation bound at sensor_node's size on two banks
  only; the lock-step scoreboard takes some values from the
  design (shared data within the last 64 commits, AMO and LR results with several harts
  running, the ECC counts and log); the mutants are drawn from the units that had a unit
  bench when the table was drawn.
