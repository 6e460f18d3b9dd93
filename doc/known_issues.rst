Known issues
============

Features not yet built, failing tests and missed targets, one line and a reason each. The
test runner reads the test names listed in ``dv/tests/known_failures.txt`` and reports them
as expected failures.

Units not in this release
-------------------------

* DMA engine: not built; ``d_axi_*`` is idle, the DMA window answers DECERR, the DMA TCDM
  lanes never request, ``irq_dma_o`` stays low.
* Power controller and Q-channel: not built; ``qacceptn_o`` = 1, ``qdeny_o`` = 0,
  ``qactive_o`` = 1, so the SoC must not gate the cluster clock. Core clock gating on WFI
  and park is built (inside each core complex).


Departures and limitations of built units
-----------------------------------------

* FPU: FP32 and 2xFP32 SIMD run on FP32 FMA lanes beside the FP64 lane rather than on a
  split FP64 array (about 40% more FMA area; the reason is in the FPU chapter).
* FPU: the non-computational unit has the pipelined units' latency of four cycles, so
  results never collide at the output; compare results reach the core two to three cycles
  later than a one-cycle unit would give.
* FPU: compare, classify and conversions are defined for FP32 and FP64 only; 2xFP32 SIMD
  requests for them are not issued by the FP subsystem.
* FPU: a second division behind a busy divider holds FPU issue until the divider takes it.
* Fetch: loops of more than four lines miss in the L0 every iteration and are served by L1
  hits (four cycles each); loops of up to four lines run from the L0.
* Fetch: an L1 response is not forwarded to the core in its arrival cycle (one cycle of
  every L0 miss).
* Fetch: both prefetchers stop at a 4 KiB boundary; straight-line code crossing it takes a
  demand miss.
* Fetch: parity detects one error per 32-bit word or tag, not two.
* AXI: the first W beat of a burst arriving with its AW on an idle interconnect path waits
  one cycle for its route (an isolated 16-beat write takes 17 cycles).
* AXI: exclusive accesses are performed as normal accesses and answered OKAY (the
  exclusive fails, as AXI4 allows for subordinates without monitors).
* AXI: a manager's outstanding reads (and writes) go to one subordinate at a time, so the
  harts' shared external manager serializes when harts switch targets.
* Control block: L1 misses are counted for the cluster, not per core (the L1 is shared).
* Control block: ``nj_quiesce`` returns ``NJ_ERR_NOT_SUPPORTED`` (no Q-channel yet).
* Core: ``nj_core.sv`` is past the 600-line guideline (about 730 lines with the Debug Mode
  wiring); the execute units' instances are to move into their own file.
* TCDM: a bank's repair queue has one entry; a row corrected while it is full is repaired
  by the next sweep only (the scrubber is off after reset).
* TCDM: the reliability additions (scrub issue mux, injection XOR, SRAM input mux,
  master-class mux) have not been synthesized yet; the bank's timing figures in the TCDM
  chapter predate them.
* TCDM: enabling the MBIST port while TCDM accesses are in flight gives those accesses
  undefined results (MBIST is for test mode with the cluster idle).
* Core: PMP is not implemented and traps as illegal; ``mstatus.FS`` becomes Dirty on any FP
  state change.
* FP subsystem: 2xFP32 SIMD is implemented in the FPU but not reachable: there is no
  custom encoding for it yet.
* FP subsystem and core complex: not synthesized; two paths to watch are the late-forward
  mux in front of FPU stage 1 and the stream pop feeding the stream request enable.
* Core complex: the data-port mux's one-hot select has no bound checker.
* Timing figures of single units are from synthesis only (ideal clocks, no wires).

* Debug: a subset of "RISC-V External Debug Support": no Program Buffer, no System Bus
  Access and no Access Memory command, so the module does not meet that document's
  minimum of one memory access mechanism; a debugger reaches memory through the host AXI
  slave. No triggers, hart array mask, halt groups, halt on reset or hart reset.
* Debug: ``ebreak`` with ``dcsr.ebreakm`` takes priority over a halt request arriving at
  the same instruction (the specification's table puts the halt request first).
* Debug: the TCDM (crossbar and banks) is reset by the power-on reset only, so that
  ``ndmreset`` keeps its contents; a TCDM response to a request granted just before
  ``ndmreset`` still arrives at a master in reset. When ``nj_tcdm`` gets its separate
  memory-initialization reset, its logic can take the system reset and only the
  initialization the power-on reset.
* Debug: transactions outstanding on the cluster's AXI ports when ``ndmreset`` rises are
  dropped (both sides of the AXI CDC bridges are reset).

Missed targets
--------------

* One-core FP64 dot product: 0.819 FPU operations per cycle over the loop at edge_main
  (5002 cycles for 4096 elements) against the 0.9 target. The kernel is an unrolled
  ``fmadd.d`` loop without FREP, so the core issues the loop control itself, and the two
  streams meet bank conflicts (897 cycles) and stream stalls (767 cycles). With FREP the FP
  subsystem's unit bench reaches 1.000 operations per cycle; a FREP kernel at the top level
  is not written yet, and the model's FREP has not been compared with the design.

Verification not yet complete
-----------------------------

* The top-level environment has no DMI agent, and the model has no DMA, ECC or debug (it does not follow halts,
  steps or abstract writes yet). The debug module and Debug Mode are exercised only by the
  core bench's directed debug sequence (``dbg_seq``: the core's debug port driven as the
  debug module drives it); no top-level debug test exists yet, so the DMI crossing, the
  debug module's registers, FPR and FP CSR accesses and the FREP abort on halt have run
  in no test.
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
* ``irq_lockstep`` hangs at edge_main (watchdog timeout, no scoreboard mismatch; eight harts
  wait for their interrupts); it passes at sensor_node. Not diagnosed.
* ``rnd_multi.1`` to ``.3`` and ``reset_rerun.1`` at edge_main failed on the lock-step
  model's LR values (contended LR/SC loop, the model did not adopt the design's LR result);
  the model is fixed, the design runs at edge_main with the fix are not done yet. They pass
  at sensor_node.
* A planted crossbar-aging bug (old requests win only above the round-robin pointer)
  survives the TCDM bench: it has no starvation-bound check for aged requests
  (``tcdm_aging`` of the test plan is not written).
* The planted DMA realignment bug is not run (the DMA has no top-level test in this
  branch); FREP staggering and crossbar aging plants ran on their unit benches only.
* The model and the final-memory scoreboard still treat never-written TCDM bytes as
  undefined, although the TCDM now reads zero there after its initialization.
* In simulation the testbench holds ``test_mode_i`` high for the first reset cycles so that
  Verilator applies the asynchronous reset behind closed clock gates.

Verification and sign-off not yet run
-------------------------------------

* Coverage, formal and mutation targets of the requirements are not set up yet.
* ``make pnr`` and ``make synth`` are not part of this release; single-unit synthesis
  figures are in the README.
