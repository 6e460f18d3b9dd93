Test plan
=========

For each unit: the features to verify, the tests that cover them and their cover points.
Unit tests run in the unit's own bench (``dv/unit/<bench>/``, written from the unit's
specification by someone other than its designer); top-level tests run on ``nj_cluster`` in
the environment of the verification chapter (``dv/tests/top.list``). Cover points are named
``<group>.<point>``; top-level ones are counted by the environment's covergroups
(``cover_counts.txt``), unit ones by the unit benches' covergroups or ``cover property``.

Every test runs from random initial state on a fixed seed, with assertions on. Where a unit
has backpressure, error responses or reset, its tests apply them under traffic.

Top-level tests
---------------

=====================  ==================  ================================================
test                   configurations      checks
=====================  ==================  ================================================
``dot_fp64``           edge_main (FP64),   two read streams, stream semantics, four
                       sensor_node (FP32)  staggered ``fmadd`` accumulators; result
                                           against NumPy (four partial sums) and the model;
                                           trace and memory scoreboards; ``PERF
                                           dot_fp64_loop_cycles``, ``PERF
                                           dot_fp64_fpu_ops_per_cycle`` (target 0.9 at
                                           edge_main)
``isa_rv32i_arith``    both                ALU immediates and registers, LUI/AUIPC, shifts,
                                           SLT(U); against Spike and the model
``isa_branch``         both                every branch condition taken and not taken,
                                           forward and backward, JAL/JALR and link values
``isa_ldst``           both                LB/LH/LW/LBU/LHU, SB/SH/SW at every byte offset,
                                           load-use, store-to-load
``isa_muldiv``         both                MUL/MULH/MULHSU/MULHU, DIV/DIVU/REM/REMU with
                                           division by zero and overflow
``isa_csr``            both                CSRRW/S/C and immediates on ``mscratch``,
                                           ``mtvec``, ``mie``, ``mstatus``; ``misa``,
                                           ``mhartid``; counters read (values from the
                                           design)
``isa_exceptions``     both                ecall, ebreak, illegal instruction, misaligned
                                           load and store, access fault; ``mcause``,
                                           ``mepc``, ``mtval``; ``mret``
=====================  ==================  ================================================

Planned top-level tests, added as their units land (each lists its units): ``axpy_fp64``,
``gemm_fp64`` (8 harts, element repeat, counters, target 85%), ``relu``, ``conv2d``,
``fft``, ``knn``, ``mc_pi`` (NumPy kernels of the reference documents, our versions);
``frep_stagger`` (inner and outer repeat, staggering of each field, back-to-back loops);
``frep_sync`` (compare and move while the buffer replays); ``stream_fence`` (write-stream
data queued when the core loads the address after a fence); ``stream_ecc_prefetch``
(uncorrectable word prefetched and never consumed: no fault); ``dma_64k`` (zero-wait memory,
target 0.9 read beats per SoC cycle), ``dma_err`` (SLVERR and DECERR by range);
``wfi_wake_latency`` (target 10 cycles), ``irq_gate_close`` (interrupt in the cycle the gate
closes); ``qchannel_idle`` (accept within 20 cycles), ``qchannel_dma_busy`` (quiesce with DMA
bursts outstanding behind a stalled slave: deny, nothing dropped); ``debug_halt_frep`` (halt
aborts a replay, abstract register access); ``barrier_8`` (hardware barrier, all harts);
``host_decerr`` (host access outside the window); ``ext_mem_err`` (core load from the narrow
master with SLVERR: bus-error interrupt).

Top-level cover points
~~~~~~~~~~~~~~~~~~~~~~

============================  ============================================================
cover point                   meaning
============================  ============================================================
``axi_s.burst_len``           host slave: single beat, 2 to 16 beats, longer
``axi_s.resp``                host slave: OKAY, SLVERR, DECERR on B and R
``axi_s.stall_aw_w_ar``       host slave: valid held low ready for 1, 2 to 7, 8+ cycles
``axi_m.burst_len``           narrow master: 1 beat, 4 beats (refill), other
``axi_m.resp``                narrow master: each response returned to the cluster
``axi_m.backpressure``        narrow master: ready withheld on AW, W, AR; valid gaps on R, B
``axi_m.outstanding``         narrow master: 1, 2 to 3, 4+ transactions in flight
``axi_d.burst_len``           DMA master: 1, 2 to 15, 16 to 63, 64+ beats
``axi_d.resp``                DMA master: OKAY, SLVERR, DECERR
``axi_d.outstanding``         DMA master: reads 1, 2 to 7, 8 to 16; writes 1, 2 to 8
``axi_d.boundary``            DMA master: burst ending exactly at a 4 KiB boundary
``irq.eoc``, ``irq.dma``,     interrupt lines raised and cleared
``irq.err``
``trace.fp_ooo_wb``           FP write-backs completing out of FP issue order
``trace.int_late_wb``         integer commits with a late write-back (load, mul, div, sync)
``trace.irq_taken``           interrupt entry seen in a commit trace
``trace.stream_pop``          FP instructions issued with a stream operand
============================  ============================================================

Units
-----

Common cells (``rtl/common``, ``rtl/tech``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Features: FIFO (depth, fall-through, flush, full and empty), skid buffer (full throughput,
registered ready), round-robin arbiter (fairness, one-hot grant, advance), CDC FIFO (gray
pointers, both clock ratios), synchronizers, reset synchronizer, LZC, SECDED encoder and
decoder, SRAM models (read hold, ``inject_flip``), clock gate (test enable).

Tests: ``fifo_random`` (random push and pop, flush, all depths), ``skid_throughput``,
``rr_fairness`` (starvation bound NumReq), ``cdc_fifo_ratio`` (500/400 and 400/500 MHz),
``ecc_all_single`` (every single-bit error corrected), ``ecc_double`` (every double detected
on random words), ``lzc_exhaustive`` (small widths).

Cover points: ``fifo.full_push_blocked``, ``fifo.flush_nonempty``,
``arb.all_requesting``, ``cdc.full``, ``ecc.corr_each_bit``, ``ecc.uncorr``.

Integer core (``rtl/core``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Features: RV32IMA, Zicsr, M-mode traps (precise), WFI and clock-gating condition, register
scoreboard (eight outstanding loads and offloads), bypass, late write-back arbiter, static
backward-taken prediction, offload with credits, sync path, consistency address queue, stream
configuration port, debug mode, interrupts including the local ones.

Tests: unit bench with a memory model and an offload stub (``core_isa_random``: random
instruction streams against the model's hart; ``core_scoreboard_full``; ``core_offload_credit``
with credits withheld; ``core_irq_wfi``; ``core_exceptions``); top level ``isa_*``,
``dot_fp64``.

Cover points: ``core.sb_full``, ``core.waw_stall``, ``core.load_use``, ``core.offload_no_credit``,
``core.late_wb_conflict``, ``core.trap_each_cause``, ``core.irq_each_source``,
``core.wfi_gated``, ``core.branch_mispredict``.

Instruction fetch (``rtl/fetch``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Features: L0 hit in one cycle, next-line request, replacement; L1 lookup pipeline, miss
entries merging requests of several cores, next-line prefetch, 4-beat refill, parity error as
miss, ``fence.i`` flush after outstanding refills, refill error line.

Tests: ``l0_l1_random`` (random fetch addresses from several L0s, AXI memory with
backpressure), ``l1_merge`` (all cores miss the same line), ``l1_parity_flip``,
``l1_refill_err``, ``fence_i_under_refill``; top level every test (code is fetched from TCDM
through the narrow interconnect).

Cover points: ``l1.miss_merge``, ``l1.prefetch_hit``, ``l1.parity_err``, ``l1.refill_err``,
``l1.flush_with_refill``, ``l0.next_line_hit``.

FP subsystem (``rtl/fpss``): sequencer, FPU, FP register file, FP LSU
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Features: input queue and credits, FREP inner and outer with staggering of up to four fields
and stagger counts 1 to 8, capture and replay ring, abort, in-flight write tracking (RAW,
WAW), stream pop and push at issue, FPU units (FMA four stages FP64/FP32/2xFP32, compare,
classify, min/max, sign injection, conversions, iterative division and square root), five
rounding modes static and dynamic, five flags, NaN-boxing and canonical NaN, FP loads and
stores, sync results.

Tests: ``fpu_random_<op>_<fmt>`` (softfloatpy vectors in every rounding mode, special values,
subnormals), ``fpu_backpressure``; ``fpss_frep_inner``, ``fpss_frep_outer``,
``fpss_stagger``, ``fpss_abort``, ``fpss_raw_waw``; top level ``dot_fp64``, ``frep_*``.

Cover points: ``fpu.rm_each``, ``fpu.flag_each``, ``fpu.subnormal_in``, ``fpu.nan_in``,
``fpu.div_sqrt_overlap``, ``fpss.frep_back_to_back``, ``fpss.stagger_each_field``,
``fpss.abort_during_replay``, ``fpss.fp_ooo_wb``.

Stream units (``rtl/stream``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Features: 4-D affine address generation (base, bound and stride per dimension), element
repeat, read and write direction, credit-based prefetch FIFO, shadow job and launch stall,
status polling, stream fence (drained state), error flag carried per entry and raised on
pop only, discard on disable or abort.

Tests: ``stream_affine_random`` (random shapes against the model's address generator),
``stream_repeat``, ``stream_write``, ``stream_shadow_full``, ``stream_err_not_popped``,
``stream_grant_backpressure`` (random TCDM grants); top level ``dot_fp64``,
``stream_fence``, ``stream_ecc_prefetch``.

Cover points: ``stream.dims_each``, ``stream.repeat``, ``stream.fifo_full``,
``stream.shadow_full_launch``, ``stream.err_discarded``, ``stream.err_popped``.

TCDM (``rtl/tcdm``)
~~~~~~~~~~~~~~~~~~~

Features: crossbar with per-bank round-robin and aging, fixed latency 2, out-of-range error,
partial-write merge, AMOs and LR/SC reservations, SECDED correct and detect, error log and
counter, scrubber on idle cycles, MBIST port.

Tests: ``tcdm_random_ports`` (all ports random traffic against a flat memory model),
``tcdm_aging`` (starvation bound), ``tcdm_partial_write``, ``tcdm_amo_lrsc``,
``tcdm_ecc_inject`` (``inject_flip``), ``tcdm_scrub``, ``tcdm_mbist``.

Cover points: ``tcdm.conflict_all_ports``, ``tcdm.aging_win``, ``tcdm.rmw_back_to_back``,
``tcdm.amo_each``, ``tcdm.sc_fail``, ``tcdm.ecc_corr``, ``tcdm.ecc_uncorr``,
``tcdm.scrub_write``.

DMA (``rtl/dma``)
~~~~~~~~~~~~~~~~~

Features: descriptor staging per hart and host, 8-entry queue and transfer IDs, refusal of
bad descriptors, 3-D strided transfers, 4 KiB and burst-limit splitting, 16/8 outstanding
bursts, realignment of any byte offsets, independent TCDM lanes, abort on SLVERR or DECERR
with drain, completion status and interrupt.

Tests: ``dma_random`` (random shapes and offsets against a memory model, AXI backpressure),
``dma_err_abort``, ``dma_queue_full``, ``dma_bad_desc``; top level ``dma_64k``, ``dma_err``,
``qchannel_dma_busy``.

Cover points: ``dma.split_4k``, ``dma.max_outstanding_r``, ``dma.max_outstanding_w``,
``dma.realign_each_offset``, ``dma.abort_drain``, ``dma.queue_full``.

AXI (``rtl/axi``)
~~~~~~~~~~~~~~~~~

Features: CDC bridges (both directions, full FIFOs), interconnect (three managers, four
subordinates, ID prefixing, DECERR region), AXI-to-TCDM (INCR, FIXED, WRAP, narrow sizes,
strobes, SLVERR on uncorrectable data), AXI from 32-bit memory ports (ID per hart, in order),
error subordinate.

Tests: ``axi_cdc_random``, ``axi_xbar_random``, ``axi_to_tcdm_bursts``,
``axi_err_sub``; top level every test (host loads), ``host_decerr``.

Cover points: ``axi.burst_each_type``, ``axi.narrow_size``, ``axi.wrap``,
``axi.decerr_region``, ``axi.cdc_full``.

Control block (``rtl/ctrl``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Features: register map (PeakRDL), wake and park, EOC with codes and interrupt, host interrupt
status, enable and clear, MSIP, ``mtime`` and ``mtimecmp``, hardware barrier (non-blocking
for other harts), performance counters with enable, clear and snapshot, ECC log.

Tests: ``ctrl_regs`` (reset values and access types from the register description),
``ctrl_barrier``, ``ctrl_timer``, ``ctrl_eoc_irq``; top level ``dot_fp64`` (wake, EOC
interrupt, counters), ``barrier_8``, ``wfi_wake_latency``.

Cover points: ``ctrl.barrier_partial``, ``ctrl.eoc_all``, ``ctrl.msip_each``,
``ctrl.mtip``, ``ctrl.snapshot``.

Power (``rtl/power``) and debug (``rtl/debug``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Features: clock-gate enables, Q-channel accept and deny with timeout, QACTIVE; DMI, halt,
resume, step, ``ebreak`` into debug, abstract register access (GPR, FPR, CSR), halt during
FREP.

Tests: ``power_gate_enables``, ``qchannel_accept_deny``; ``debug_halt_resume``,
``debug_step``, ``debug_abstract_regs``; top level ``qchannel_*``, ``irq_gate_close``,
``debug_halt_frep``. Bring-up test written by the power controller's designer (not a
substitute for the above): ``power_quiesce`` (accept with parked harts, denial with a
running hart by the drain timeout, accept with the hart in WFI, host accesses and the
denial counter after the exits), edge_main and sensor_node. Bound checkers of the
Q-channel rules in ``dv/assert/power`` run in every top-level test.

Cover points: ``power.gate_close_irq``, ``q.accept``, ``q.deny_busy``, ``q.deny_timeout``,
``dbg.halt_in_frep``, ``dbg.step``, ``dbg.abstract_fpr``.

Status
------

This section records what was run and its result (Verilator 5.052, ``+verilator+rand+reset+2``,
assertions on).

* Cluster model against Spike (``python3 dv/run.py spike``): ``isa_rv32i_arith``,
  ``isa_branch``, ``isa_ldst``, ``isa_muldiv``, ``isa_csr``, ``isa_exceptions`` and
  ``isa_fp_arith`` (F and D arithmetic in every rounding mode) match Spike's commit logs at
  edge_main; ``isa_rv32i_arith`` and ``isa_ldst`` also at sensor_node.
* Stand-alone model with the host program (``python3 dv/run.py model``): ``dot_fp64`` passes
  at both configurations; its result equals the softfloatpy reference bit for bit and NumPy's
  within the derived tolerance.
* Design (``python3 dv/run.py sim``): every run of ``dv/tests/top.list`` passes. ``dot_fp64``
  at edge_main (seed 7) and sensor_node (seed 3): result exact, trace scoreboard (4513
  commits, 4137 FP issues and 4136 FP writes of hart 0 at edge_main) and final memory match
  the model. The seven ISA tests at edge_main and two at sensor_node: every commit matches
  the model, which matches Spike (``isa_fp_arith``: 4555 commits, 2656 FP issues, 2016 FP
  writes in every rounding mode). Wall time at edge_main: 69 s for ``dot_fp64``, about 10 s
  for an ISA test; one Verilator build takes 9 to 13 minutes per configuration on a loaded
  machine (ccache).
* Measured: ``PERF dot_fp64_loop_cycles = 5002 cycles`` and
  ``PERF dot_fp64_fpu_ops_per_cycle = 0.8189`` at edge_main (target 0.9: missed; the loop
  is an unrolled ``fmadd.d`` sequence without ``frep``, so the integer core issues 34
  instructions per 32 FMAs, and the counters show 767 stream-stall and 897 bank-conflict
  cycles); ``4089 cycles`` and ``0.5009`` at sensor_node (2-entry stream FIFOs deliver one
  element every two cycles, as the stream chapter states).
* Measured: ``PERF qch_accept_cycles`` = 7 (edge_main) and 6 to 7 (sensor_node), target 20.
* Not run yet: the planned tests of the units that are not in the cluster (DMA, debug), the
  planned Q-channel agent tests (power), coverage closure, and the cover points of the units' own benches.
