Known issues
============

Features not yet built, failing tests and missed targets, one line and a reason each. The
test runner reads the test names listed in ``dv/tests/known_failures.txt`` and reports them
as expected failures.

Units not in this release
-------------------------

* None: every unit of the first release is in ``nj_cluster`` at both configurations.

Departures and limitations of built units
-----------------------------------------

* FPU: FP32 and 2xFP32 SIMD run on FP32 FMA lanes beside the FP64 lane rather than on a
  split FP64 array (about 40% more FMA area; the reason is in the FPU chapter).
* FPU: the non-computational unit has the pipelined units' latency of four cycles, so
  results never collide at the output; compare results reach the core two to three cycles
  later than a one-cycle unit would give.
* FPU: compare, classify and conversions are defined for FP32 and FP64 only; the 2xFP32
  SIMD instructions (ISA chapter) have no compare, classify or conversion.
* FPU: a second division behind a busy divider holds FPU issue until the divider takes it.
* Fetch: a loop of more than four lines takes one L0 miss per iteration (its first line,
  four stall cycles from the L1); loops of up to four lines run from the L0 after their
  first iteration (fetch chapter, running loop).
* Fetch: an L1 response is not forwarded to the core in its arrival cycle (one cycle of
  every L0 miss).
* Fetch: both prefetchers stop at a 4 KiB boundary; straight-line code crossing it takes a
  demand miss.
* Fetch: parity detects one error per 32-bit word or tag, not two.
* DMA: the register map has nine staging sets in every configuration; the sets of absent
  harts (6 of them in sensor_node) keep their storage and can be written.
* DMA: all AXI bursts use ID 0 (responses in order); a slow subordinate therefore delays
  every later burst of the DMA.
* DMA: the bursts of a killed transfer that were never issued still pass their beats
  through the realignment (one beat per cycle, no bus access), so aborting a transfer with
  very long rows takes time proportional to its remaining length before the queue moves on.
* DMA: a TCDM write answered with ``err`` (partial write to an uncorrectable word) does not
  fail the transfer; the TCDM's own ECC reporting records it.
* DMA: the synthesized ``nj_dma`` (edge_main) meets 2.0 ns (+389 ps, on the launch unit's
  extent multipliers) but takes 223,448 cells and 30,647 um2, more than a core complex: its
  FIFOs (the 512-bit CDC FIFOs, the per-lane buffers, the realignment stages) are flops; no
  SRAM macro of the platform fits them.
* AXI: the first W beat of a burst arriving with its AW on an idle interconnect path waits
  one cycle for its route (an isolated 16-beat write takes 17 cycles).
* AXI: exclusive accesses are performed as normal accesses and answered OKAY (the
  exclusive fails, as AXI4 allows for subordinates without monitors).
* AXI: a manager's outstanding reads (and writes) go to one subordinate at a time, so the
  harts' shared external manager serializes when harts switch targets.
* Control block: L1 misses are counted for the cluster, not per core (the L1 is shared).
* Core: ``nj_core.sv`` is past the 600-line guideline (about 730 lines with the Debug Mode
  wiring); the execute units' instances are to move into their own file.
* TCDM: a bank's repair queue has one entry; a row corrected while it is full is repaired
  by the next sweep only (the scrubber is off after reset).
* TCDM: enabling the MBIST port while TCDM accesses are in flight gives those accesses
  undefined results (MBIST is for test mode with the cluster idle).
* Core: PMP is not implemented and traps as illegal; ``mstatus.FS`` becomes Dirty on any FP
  state change.
* FP subsystem: ``vfcpka.s.s`` and ``vfsum.s`` do not take the late-forwarding path, so a
  source produced by the instruction just before waits one cycle longer than for the other
  operations.
* FREP: staggering ``rs3`` (``smsk`` bit 3) in a body instruction that is not a fused
  multiply-add changes its ``funct5`` field (bits [31:27]), as the ISA chapter's rule
  applies to the bits; the model does the same. Software sets that bit only for bodies of
  fused multiply-adds.
* Streams: two read streams whose element ``i`` lies in the same bank (``y = x + 32 KiB``)
  conflict again and again: with FREP, ``dot_fp64`` measured 819 conflict cycles over 4096
  elements (0.831 FPU operations per cycle, against 0.996 with ``y`` one bank further).
  Both streams are popped by the same instruction, so a conflict does not leave them one
  word apart as the architecture's performance budget assumes. The dot-product kernels
  place ``y`` one bank after ``x``.
* sensor_node: a 2-deep stream FIFO covers half of the four-cycle TCDM round trip, so one
  stream sustains one element every two cycles (``dot_fp64`` at sensor_node: 0.498 FPU
  operations per cycle).
* The ECC and MBIST tests (``ecc_inject_selftest``, ``ecc_inject_ctrl``,
  ``ecc_stream_prefetch``, ``ecc_scrub_repair``, ``mbist_march``) pass in lock step only:
  the model follows the injection registers (it marks a word written under an armed mask of
  two or more bits uncorrectable) but takes the ECC log, counters, scrubber registers and
  ``INJ_STATUS`` from the design, so their stand-alone model runs fail at the first read of
  them (listed as expected failures).
* Not yet tested at the top level: instruction fetch from a TCDM line holding an
  uncorrectable word, the FP load of a bad word, the DMA's TCDM-to-AXI abort, and the
  scrubber under load (``SCRUB_WAIT`` claim).
* ``frep_abort_stream`` makes its TCDM word uncorrectable through the SRAM wrapper's
  ``inject_flip`` hook from the testbench (``nj_tb_ecc_inject``, driven by the test's
  ``ecc_inject.txt``), not yet through the TCDM's error-injection registers.
* FP subsystem: the core complex misses 2.0 ns at the ASAP7 slow corner before placement
  (worst slack -362 ps, ``make synth CFG=edge_main``, partition ``nj_core_complex``). All
  failing endpoints are in the FP subsystem's issue stage and sequencer: the data port's
  response error bit (an FP load error) aborts the sequencer and the issue stage in the
  cycle it arrives. The fix is to register the load error before the abort (one cycle later
  abort, with the discard of the instruction issued in that cycle); not done in this
  release. The core, the stream units and the L0 meet the clock in the same run.
* FP subsystem: after an abort, the consistency address queue entries of discarded FP loads
  and stores are retired only once the FP LSU is idle, so a core access to one of those
  words can wait a few cycles longer than needed (ordering is never violated).
* Timing figures are from synthesis only (ideal clocks, no wires); ``make pnr`` is not run.
* Stream units: a write stream's FIFO slot is reserved when the producing instruction
  issues and freed when the element leaves for memory about seven cycles later, so a write
  stream sustains about ``StreamFifoDepth`` / 7 elements per cycle: ``axpy`` reaches 0.56
  FPU operations per cycle at edge_main (915 cycles for 512 elements; ``relu`` spreads its
  results over two write streams and reaches 0.96), ``relu`` 0.28 at sensor_node.
* Stream units at sensor_node: the 2-entry FIFOs deliver one element every two cycles per
  stream, so ``gemm`` (0.49) and ``conv2d`` (0.45) stay near half the FPU's rate there.
* FP subsystem: source fields naming the same stream take one element per cycle, so an
  addition with both operands from one stream takes two cycles; ``fft`` at edge_main, whose
  butterflies read both inputs from stream 0, reaches 0.45 FPU operations per cycle.
* ``fft`` at sensor_node runs with FP loads and stores: two 2-D streams and a 4-entry
  repetition buffer cannot hold the butterfly's access pattern (0.29 FPU utilization).
* ``knn`` and ``monte_carlo_pi`` are bound by the integer core: the selection's and the
  Monte Carlo test's ``flt`` results return through the sync path, which holds two results
  in flight, and the random-number generator's multiplications form a dependent chain.

* Debug: a subset of "RISC-V External Debug Support": no Program Buffer, no System Bus
  Access and no Access Memory command, so the module does not meet that document's
  minimum of one memory access mechanism; a debugger reaches memory through the host AXI
  slave. No triggers, hart array mask, halt groups, halt on reset or hart reset.
* Debug: ``ebreak`` with ``dcsr.ebreakm`` takes priority over a halt request arriving at
  the same instruction (the specification's table puts the halt request first).
* Debug: transactions outstanding on the cluster's AXI ports when ``ndmreset`` rises are
  dropped (both sides of the AXI CDC bridges are reset).

Missed targets
--------------

* Clock, 2.0 ns at the ASAP7 slow corner before placement: the ``nj_core_complex``
  partition misses by 362 ps (``make synth CFG=edge_main``; 216 failing endpoints, all in the
  FP subsystem's issue stage and sequencer, reached from the data port's response error bit
  through the FP load-error abort). One attempt: the RTL fix (register the load error and
  discard the instruction issued in that cycle) is not made. Every other edge_main
  partition meets the clock (README; the crossbar with the budgets of its neighbours,
  ``syn/part/nj_tcdm_xbar.sdc``).
* CI time: ``.ci/run`` from a clean clone took 14 min 49 s and 16 min 39 s on the 8-core
  machine, each with a synthesis running beside it (aim: ten minutes); most of it is the two
  Verilator builds of the cluster and the edge_main simulations. Not measured on a 2-core
  machine.
* Clock at the cluster level: the whole sensor_node cluster (``make synth CFG=sensor_node``)
  misses 2.0 ns by 767 ps, on the same FP subsystem paths; there the TCDM response arrives
  after the bank's correction and the crossbar's response mux, and the FP subsystem (and,
  by up to a few tens of picoseconds, the stream units) uses it in the same cycle instead of
  taking it into an input register first, as the interfaces chapter requires. Fix: register
  the response at the FP LSU's and the stream units' inputs. Not done.
* Wake latency from a clock-gated WFI on the first wake after a program start: 26 cycles to
  the handler's first instruction, whose fetch misses the L0 and the L1 (6 cycles with the
  handler in the L0, target 10).

(The one-core FP64 dot product with FREP measures 0.996 FPU operations per cycle against
0.9, the eight-core GEMM 94.7 % against 85 %, the DMA 0.999 read beats per SoC cycle against
0.9, the idle Q-channel accept 7 cycles against 20: all met.)

Verification not yet complete
-----------------------------

* Formal: the TCDM crossbar's starvation bound is proved with sensor_node's 9 ports on 2
  of its 8 banks, without scrub accesses or ``hold_i``; at 41 ports (edge_main) and with 8
  banks the proof did not finish in 8 minutes. The 41-requester arbiter itself is proved.
* Formal: the CDC FIFO proof models the synchronizers as plain flops (no metastability
  model); the TCDM bank, the AXI bridges and the FP subsystem have no proofs.
* Formal: the stream credit proof assumes that the FP subsystem reserves no write slot
  while a read job has elements left. Without it the proof fails: ``wr_ready_o`` is a
  register, so a reservation accepted in the cycle a read request is loaded puts read and
  write data into the FIFO at once (a program that writes a read stream's register).
* Formal: the stream credit proof targets the stream unit of this branch. Adapted to the
  stream unit with indirect streams it fails at sensor_node: an index word on the unit's
  own port overwrites a read element that the response input register keeps behind a full
  FIFO (verification chapter, "Formal proofs", findings).
* Lock-step scoreboard: a load of a TCDM word that another hart stored to within the last
  64 commits of the cluster model takes the design's value without a comparison (the
  model performs stores at commit, before the design's bank is written; polling loops need
  this). Data exchanged after the hardware barrier or a fence is compared.
* The top-level environment has a DMI agent (``nj_dmi_agent``, covergroups) and the
  designer's minimal Q-channel driver extended by an auto-exit on QACTIVE; a Q-channel
  agent with covergroups (``dv/agents/qch``) is not written. The model follows abstract
  GPR and FPR writes and ``dpc`` writes (host-program calls after the command succeeded);
  it does not follow abstract CSR writes other than the debug CSRs, which no kernel reads.
* Debug tests not written: halt inside an FREP loop (FP state after the resume), single
  step compared with Spike's commit log (the steps are checked against the lock-step model
  and the expected ``dpc``/``minstret`` instead), ``ndmreset`` under traffic, FP CSR
  abstract accesses, and ``cmderr`` 1 (busy): an abstract command takes 5 to 7 cluster
  cycles and the next DMI access arrives about 7 SoC cycles later, so the DMI agent cannot
  reach the DM while ``busy`` is set.
* Q-channel tests not written: an interrupt arriving in the exact cycle a core's clock gate
  closes (needs an interrupt source timed to the cycle of the gate's closing; the host
  program's external-interrupt control is not cycle-exact). ``wake_latency`` covers the
  wake from a clock-gated WFI by ``MSIP``.
* ``wake_latency``: the interrupt is taken 3 cycles after it reaches the sleeping core
  complex (target 10, met); the handler's first instruction retires 6 cycles after it,
  26 on the first wake, whose handler fetch misses the instruction caches.
* The bench does not stop the cluster clock after a Q-channel accept (the SoC's clock
  gate is not modelled), so the tests check the protocol and the host gate, not clock
  stopping.
* DMA model: timing is not modelled; launched transfers execute when their completion can
  be observed (status read, interrupt, full queue, end of test). In lock step the values of
  ``LAUNCH``, ``LAST_ID`` and the status registers are taken from the design, and the model
  launches in its own order of the requesters' accesses: with launches from several
  requesters at once and an ``ABORT`` by ID, model and design can abort different
  transfers (no test does this).
* DMA model: the failure cause of a transfer touching both a SLVERR and a DECERR range is
  the one of its first error beat in row order; uncorrectable TCDM words (cause 9) are not
  modelled (the unit bench tests them; top-level ECC injection is not built).
* DMA unit bench: the source and destination regions of one batch are disjoint (the DMA
  chapter orders no reads of a transfer after the writes of the one before it); ``idwrap``
  rewrites the same bytes with the same values from transfers in flight.
* ``dma_bw`` checks the 0.9 read target at edge_main only (the requirement states no target
  for sensor_node); the write figure is printed, not checked.
* Cover report (``make cover-report``): most unit-bench cover points of the test plan are
  not collected under their plan names (the benches' covergroups and cover properties carry
  other names), and the environment's AXI counters report only bins that were hit; the
  report lists each plan point as hit, not hit or not collected.
* riscv-tests that cannot pass on the M-mode-only hart (in ``dv/tests/known_failures.txt``):
  ``rv32ui-p-ma_data`` (needs misaligned loads and stores in hardware; the hart raises
  misaligned exceptions, and so does Spike), ``rv32mi-p-breakpoint`` (needs the trigger
  CSRs ``tselect``/``tdata1``; no trigger module), ``rv32mi-p-pmpaddr`` (no PMP);
  ``rv32mi-p-csr``, ``-ma_fetch``, ``-scall``, ``-sbreak`` cannot be built (they include
  ``rv64si`` sources the fixture does not hold).
* Interrupts in lock step: the model checks that an interrupt the design takes is enabled
  and, for MSIP and MEIP, pending, but not its priority against simultaneous sources.
* With several harts running, AMO and LR results, SC outcomes and loads of words another
  hart stored last are taken from the design by the lock-step model (the final-memory and
  bank scoreboards still compare every word); the random programs use commutative AMOs on
  contended words.
* Narrow master: data loads from an error range (imprecise bus-error interrupt) are not in a
  top-level test; ``ext_traffic`` covers backpressure, external code and data and refill
  errors (precise instruction access fault). FP loads and stores reach the TCDM only.
* ``irq_lockstep`` hangs at edge_main (watchdog timeout at 200 us, no scoreboard mismatch;
  the eight harts wait for their interrupts); it passes at sensor_node. Not diagnosed; listed
  as an expected failure.
* A planted crossbar-aging bug (old requests win only above the round-robin pointer)
  survives the TCDM bench: it has no starvation-bound check for aged requests
  (``tcdm_aging`` of the test plan is not written).
* The planted DMA realignment bug is not run; the FREP staggering and crossbar aging plants
  ran on their unit benches only.
* The model and the final-memory scoreboard still treat never-written TCDM bytes as
  undefined, although the TCDM now reads zero there after its initialization.
* The control block's unit bench runs at edge_main only: the absent-hart entries of the
  per-hart arrays (sensor_node) are covered by lint and elaboration, not by a test.
* The TCDM reliability functions are tested by the designer's bench (``dv/unit/tcdm_rel``);
  the unit tests written from the TCDM chapter and the top-level error-path tests are not
  written yet.

Verification and sign-off not yet run
-------------------------------------

* Coverage and mutation targets of the requirements are not set up yet.
* ``make pnr`` is not run (sensor_node is synthesized and timed as a whole by ``make synth
  CFG=sensor_node`` only when that run is made; the README lists what was run).
