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
  three stall cycles from the L1); loops of up to four lines run from the L0 after their
  first iteration (fetch chapter, running loop).
* Fetch: both prefetchers stop at a 4 KiB boundary; straight-line code crossing it takes a
  demand miss.
* Fetch: parity detects one error per 32-bit word or tag, not two.
* DMA: all AXI bursts use ID 0 (responses in order); a slow subordinate therefore delays
  every later burst of the DMA.
* DMA: the bursts of a killed transfer that were never issued still pass their beats
  through the realignment (one beat per cycle, no bus access), so aborting a transfer with
  very long rows takes time proportional to its remaining length before the queue moves on.
* DMA: a TCDM write answered with ``err`` (partial write to an uncorrectable word) does not
  fail the transfer; the TCDM's own ECC reporting records it.
* DMA: the synthesized ``nj_dma`` (edge_main) meets 2.0 ns (+283.8 ps) but takes 230,192
  cells and 32,862 um2, more than a core complex: a
  third of it is the 512-bit R and W CDC FIFOs in flops. The platform's 1R1W register-file
  macros (separate read and write clocks) could hold them and the realignment row FIFO
  (DMA chapter, synthesis and area); that needs a dual-clock 1R1W technology wrapper and
  is not done.
* AXI: the first W beat of a burst arriving with its AW on an idle interconnect path waits
  one cycle for its route (an isolated 16-beat write takes 17 cycles).
* AXI: exclusive accesses are performed as normal accesses and answered OKAY (the
  exclusive fails, as AXI4 allows for subordinates without monitors).
* AXI: a manager's outstanding reads (and writes) go to one subordinate at a time, so the
  harts' shared external manager serializes when harts switch targets.
* Control block: L1 misses are counted for the cluster, not per core (the L1 is shared).
* TCDM: a bank's repair queue has one entry; a row corrected while it is full is repaired
  by the next sweep only (the scrubber is off after reset).
* TCDM: a repair goes before a pending sweep read and the wait for a claim restarts after
  each issue, so repairs queued one after another delay the sweep read beyond
  ``max(SCRUB_WAIT, 1) + 2`` cycles, and a step can be dropped although
  ``SCRUB_INTERVAL > SCRUB_WAIT + 2`` (a cover of the bank's proof harness: interval 4,
  wait 1, a row queued in the issue cycle of the previous repair, the next step dropped 4
  cycles later), which the TCDM chapter's sweep-time statement does not allow for.
* TCDM: a claim raised for a sweep step that disabling the scrubber then drops still holds
  the bank for one cycle with no access (found by ``tcdm_bank_ctrl``; allowed by its
  property).
* TCDM: enabling the MBIST port while TCDM accesses are in flight gives those accesses
  undefined results (MBIST is for test mode with the cluster idle).
* Core: PMP is not implemented and traps as illegal; ``mstatus.FS`` becomes Dirty on any FP
  state change.
* FP subsystem: ``vfcpka.s.s`` and ``vfsum.s`` do not take the late-forwarding path, so a
  source produced by the instruction just before waits one cycle longer than for the other
  operations.
* sensor_node: the 2-deep stream FIFOs and the response input register give three read
  credits over the four-cycle TCDM round trip, so one read stream sustains 0.75 elements per
  cycle (``dot_fp64`` at sensor_node: 0.746 FPU operations per cycle; 0.663 with ``y`` in
  the same bank order as ``x``, where three credits leave no slack to absorb conflicts).
* FP subsystem: after an abort, the consistency address queue entries of discarded FP loads
  and stores are retired only once the FP LSU is idle, so a core access to one of those
  words can wait a few cycles longer than needed (ordering is never violated).
* Timing figures are from synthesis only (ideal clocks, no wires) but for the partitions
  whose layouts closed (README).
* Stream units at sensor_node: a write stream's slot is held from issue until the element
  leaves for memory, about seven cycles, and the 2 write slots the configuration fixes give
  about 2/7 of an element per cycle: ``axpy`` 0.283 and ``relu`` 0.282 FPU operations per
  cycle. The read credits bound ``gemm`` to 0.681 and ``conv2d`` to 0.615.
* Indirect streams: a job that follows an indirect job starts two to three cycles after the
  indirect job's last element entered the request register (the element pipeline must be
  empty before the job parameters change).
* Indirect streams at sensor_node with a busy partner: three read credits cover the
  four-cycle round trip with no cycle to spare, so each arbitration a data request loses to
  the partner's read costs the gather that cycle: ``sidx_sn_partner`` measures 0.729 and
  0.726 elements per cycle (8- and 16-bit indices, chapter 0.75) and 0.633 (32-bit, chapter
  0.667), within its tolerance of 93 %; with a free partner 0.749, 0.746 and 0.738.
* FP subsystem: source fields naming the same stream take one element per cycle, so an
  addition with both operands from one stream takes two cycles; ``fft`` at edge_main, whose
  butterflies read both inputs from stream 0, reaches 0.444 FPU operations per cycle.
* ``fft`` at sensor_node runs with FP loads and stores: two 2-D streams and a 4-entry
  repetition buffer cannot hold the butterfly's access pattern (0.281 FPU utilization).
* ``knn`` and ``monte_carlo_pi`` are bound by the integer core: the selection's and the
  Monte Carlo test's ``flt`` results return through the sync path, which holds two results
  in flight, and the random-number generator's multiplications form a dependent chain.

* Debug: a subset of "RISC-V External Debug Support": no Program Buffer, no System Bus
  Access and no Access Memory command, so the module does not meet that document's
  minimum of one memory access mechanism; a debugger reaches memory through the host AXI
  slave. No triggers, hart array mask, halt groups, halt on reset or hart reset.
* Debug: transactions that the cluster's managers have outstanding on ``m_axi`` and
  ``d_axi`` when ``ndmreset`` rises are dropped (the managers and both sides of the AXI CDC
  bridges are reset; the SoC-face drains take the SoC's answers), and a host transaction
  that the reset cuts is answered SLVERR at ``s_axi`` whatever part of it the cluster had
  done (a write may have taken effect in part or in whole; answers inside the cluster are
  lost with the bridge).
* Debug: the reset sequence after ``ndmreset`` waits for the host at ``s_axi`` to take
  every answer it is owed and to send every W beat it owes, while new ARs and AWs wait. A
  host whose W beats or whose taking of an answer depend on a new ``s_axi`` transaction
  (for example an SoC DMA that issues a write's AW before reading its data from the
  cluster) keeps the cluster in reset (integration guide).
* Debug: with ``test_mode_i`` high, ``ndmreset`` starts the reset sequence but the
  bypassed reset synchronizers never assert the system resets, so the sequence does not
  finish and the SoC faces stay in drain mode until a power-on reset (no test; test mode
  is 0 in functional operation).
* Synthesis front end: slang types a bit- or part-select of a value declared with a signed
  typedef as signed (IEEE 1800-2023 11.8.1: unsigned), so synthesis sign-extends it where
  Verilator zero-extends, and slang's lint does not report it. It made the synthesized FPU's
  ``sqrt.s`` of an odd exponent one too high (found by the netlist smoke test on the
  synthesized FPU, now fixed); the RTL has no other such select where the sign matters
  (verification chapter, netlist smoke test).

Missed targets
--------------


* Wake latency from a clock-gated WFI on the first wake after a program start: 24 cycles to
  the handler's first instruction (``wake_latency``, edge_main seed 55 and sensor_node seed
  56; 26 before the fetch forwards a response in its arrival cycle), whose fetch misses the
  L0 and the L1 (6 cycles with the handler in the L0, target 10).

(``.ci/run`` from a clean clone of ``920fb8e`` passed in 34 min 2 s alone on the 8-core
development machine with a compile cache holding only a few unit-bench and cluster builds,
the mutation table its critical path; a fresh machine that is slower, or has fewer cores, or has an empty compile cache
(25 min 39 s for the run of ``bc7ff6c`` with an empty one), takes longer.)

(The one-core FP64 dot product with FREP measures 0.996 FPU operations per cycle against
0.9, the eight-core GEMM 95.7 % against 85 %, the DMA 0.999 read beats per SoC cycle against
0.9, the idle Q-channel accept 7 cycles against 20, and the 2.0 ns clock at the ASAP7 slow
corner before placement: every edge_main partition meets its budgets, ``nj_core_complex``
at +108.5 ps after it missed by 362, 106 and 37.3 ps in the earlier attempts, the assembled
edge_main netlist at +61.3 ps (the synchronizer stages; between partitions over +300 ps;
hold -4.8 ps BC / -8.3 ps WC at one port path (``s_axi_bready``, before placement), the
cluster clock's worst +3.1 ps, +28.8 ps between partitions), the whole sensor_node cluster
at +344.2 ps (hold -4.8 ps at that port path, +3.1 ps elsewhere): met but that port path
(below).)

Verification not yet complete
-----------------------------

* Formal: the TCDM crossbar's starvation bound is proved with sensor_node's 9 ports on 2
  of its 8 banks, without scrub accesses or ``hold_i``; at 41 ports (edge_main) and with 8
  banks the proof did not finish in 8 minutes. The 41-requester arbiter itself is proved.
* Formal: of the FP subsystem, the sequencer (``fpss_seq_em``, ``_sn``), the FP LSU, the
  sync path, the in-flight write tracking, the write-back, the FPU request register and the
  CSRs are proved unbounded, each alone; the issue stage (``nj_fpss_issue``) and the FPU
  have no proofs, and the block proofs assume the issue stage's rules, which
  ``nj_fpss_checker`` asserts in simulation only in part (verification chapter). The
  sequencer's proof models the input queue by its head. The DMA's CDC bridge is proved
  compositionally (``dma_cdc_bridge_em``, ``_sn``: each ``nj_cdc_fifo`` read as the contract
  the ``cdc_fifo_*`` proofs establish at depths 4 and 8, relied on for the bridge's 8- and
  16-entry instances; ``dma_cdc_bridge_flags_em``, ``_sn``: its valids and readies on the
  RTL FIFOs), with both domains' resets asserted together (in the cluster the reset
  sequence after ``ndmreset`` resets the cluster side first and the SoC side after it, with
  the SoC face in drain mode; the window between is not proved), and its bridge-level
  properties have no simulation form.
  ``nj_cdc_handshake`` (``cdc_handshake``) is proved with both resets asserted together, as
  the DMI crossings use it (a reset of one side alone can repeat or lose a payload), and
  ``nj_cdc_sync`` (``cdc_sync_*``) with each level held for two edges. The
  AXI CDC bridge's proofs (``axi_cdc_bridge_*``) see two bits of each payload (data
  abstraction, verification chapter) and prove safety and flag latency in edges of the
  receiving clock, not liveness; each took 6 to 8.5 minutes of CPU on the loaded shared
  machine (14 to 23 minutes wall, three at a time), above the 5-minute target per proof. The
  synchronizers' metastability model lets a bit that changed in the step before a
  sampling edge resolve late, which relies on the SDC's skew bound on the gray pointer
  paths; with the coarser model (late whenever the bit changed since the previous edge)
  the depth-4 CDC FIFO stays safe but fails the three-edge bounds (verification chapter).
  The bank's SECDED code (``tcdm_bank_ecc``) and the AXI-to-TCDM adapter's credits, handshakes and response
  order (``axi_to_tcdm_credit``, ``_beats``, ``_rsp``) are proved unbounded; the
  adapter's proofs see one bit of the data path (verification chapter).
* Formal: the interconnect's proofs (``axi_ic_*``) run on the module as built (three
  managers, four subordinates): it has no smaller parameterization. ``axi_ic_worder``
  checks each W burst's manager, not its burst number; the response proof compares R data
  bits [3:0] (bit 0 free, [3:1] the source tag). The response and W proofs cut the error
  subordinate out and assume of it the rules ``axi_ic_err_sub`` and ``axi_ic_writes``
  prove; the W proofs assume the write proof's properties. ``axi_ic_wcount`` closes with
  bitwuzla only (yices did not finish its induction step in 10 minutes).
* Formal: the TCDM bank's control proofs (``tcdm_bank_ctrl_sn``, ``_em``,
  ``tcdm_bank_data_sn``, ``_em``) run the bank on a formal model of the SRAM wrapper (one
  stored row, free data elsewhere), assume the SECDED contract that ``tcdm_bank_ecc``
  proves instead of reasoning through the decoder, keep ``SCRUB_WAIT`` constant, inject
  single-bit errors only (uncorrectable words, the skipped merge write and the
  injection registers are checked in simulation only) and leave out the initialization
  and MBIST muxes (verification chapter).
* Formal: the power host gate's proof (``power_host_gate``) assumes at most
  ``MaxWOwed`` AWs owing W beats, the gate's count's range (asserted in simulation, where the
  power benches and the cluster runs keep it) and leaves ``waiting_o`` unproved; the power
  bench compares it with its reference model every cycle.
* Formal: the stream credit proof assumes that the FP subsystem reserves no write slot
  while a read job has elements left. Without it the proof fails: ``wr_ready_o`` is a
  register, so a reservation accepted in the cycle a read request is loaded puts read and
  write data into the FIFO at once (a program that writes a read stream's register).
* Formal: the write-back proofs (``fpss_wb_em``, ``_sn``) show the trace queue without
  overflow only while at most eight FP register writes are in flight (issued and not yet
  written; with nine the queue can overflow). The issue stage has no such rule (loads in
  the FP LSU's queue and grant record plus operations in S1 and the FPU can exceed eight),
  so the cluster's margin rests on the writers' latencies, which the proof does not model;
  ``nj_fpss_checker``'s ``a_trace_room`` checks it in simulation only.
* Lock-step scoreboard: a load of a TCDM word that another hart stored to within the last
  64 commits of the cluster model takes the design's value without a comparison (the
  model performs stores at commit, before the design's bank is written; polling loops need
  this). A load that commits before another hart's store to its word commits but reaches
  the bank after that store's write (it waited for its bank) returns the new value, while
  the model computed the old one at the load's commit: at the load's write-back, when the
  last store to the word is another hart's store committed after the load, the design's
  value is accepted only if it equals the word the model holds after that store, and is
  an error otherwise. Data exchanged after the hardware barrier or a fence is compared.
* The model follows a debugger's abstract GPR, FPR and CSR writes (``dcsr`` and
  ``dscratch0`` included), ``dpc`` writes and the FP abort of a halt only when the host
  program tells it (``nj_tb_model_*`` after the command succeeded). Debugger reads of
  ``dcsr``, ``dpc`` and ``dscratch0`` are compared with the model only where the host
  program asks (``nj_tb_model_csr_check``: ``dbg_halt_resume``), and ``dcsr.cause`` is not
  compared (the model does not see Debug Mode entries); ``dcsr.step`` and ``stopcount`` are
  held, not acted on, by the model.
* ``cmderr`` 1 (busy) cannot be reached over the DMI: with the DMI agent offering each
  request in the cycle after the previous one was accepted (``dbg_abstract_fp``), the next
  access still reaches the debug module only after the request crossing's four-phase
  handshake has completed, later than the 7 cycles an FP CSR command keeps ``busy`` high;
  all back-to-back accesses of the test arrived after the command (``PERF dbg_busy_hits``
  0). The test checks that they then behave as accesses to an idle module. The unit bench
  ``dv/unit/debug_ports`` reaches it: with a hart holding its acknowledge, and with
  back-to-back accesses when the hart acknowledges 3 or more cycles after ``cmd_valid`` (3
  of 12 reads at 3 cycles, 0 of 12 at 1 and 2). It found that a failing busy command
  overwrote ``cmderr`` 1 (now fixed: ``cmderr`` is sticky, ``debug_ports_sticky``).
* ``wake_latency``: the interrupt is taken 3 cycles after it reaches the sleeping core
  complex (target 10, met); the handler's first instruction retires 6 cycles after it,
  24 on the first wake (edge_main seed 55, sensor_node seed 56), whose handler fetch misses
  the instruction caches.
* DMA model: timing is not modelled; launched transfers execute when their completion can
  be observed (status read, interrupt, full queue, end of test). In lock step the values of
  ``LAUNCH``, ``LAST_ID`` and the status registers are taken from the design, and a hart's
  launch in the model waits for the transfer ID the design returned, so queue order and an
  ``ABORT`` by ID match the design (``dma_abort_ids`` in the DMA bench launches from seven
  requesters at once); a host launch racing a hart launch takes the model's next ID.
* DMA model: the failure cause of a transfer touching both a SLVERR and a DECERR range is
  the one of its first error beat in row order.
* DMA unit bench: ``dma_overlap`` launches a transfer whose source overlaps the previous
  transfer's destination back to back; the DMA chapter orders no reads of a transfer after
  the writes of the one before it, so the bench accepts the old or the new value of each
  such byte and checks the exact copy once the first transfer is done.
* ``dma_bw`` checks the 0.9 read target at edge_main only (the requirement states no target
  for sensor_node); the write figure is printed, not checked.
* riscv-tests that cannot pass on the M-mode-only hart (in ``dv/tests/known_failures.txt``):
  ``rv32ui-p-ma_data`` (needs misaligned loads and stores in hardware; the hart raises
  misaligned exceptions, and so does Spike), ``rv32mi-p-breakpoint`` (needs the trigger
  CSRs ``tselect``/``tdata1``; no trigger module), ``rv32mi-p-pmpaddr`` (no PMP). The
  Spike comparison of ``rv32mi-p-csr`` differs at the instruction after its ``misa`` read:
  ``misa.X`` (non-standard extensions present) is set on the cluster's harts and not in
  Spike, and the test shifts that value (model and design pass the test itself).
* Model: after an FP load error the model discards the first FP instruction that reads or
  writes the load's destination and every later FP instruction up to the next ``fence``,
  ``wfi`` or FP instruction with an integer result; the design discards what is in its
  issue stage and queued in the abort cycle (three cycles after the load's grant), so a long
  run of independent FP instructions behind the load, or an integer-result FP instruction
  queued behind its user without a ``fence``, would diverge in lock step (no test does
  either).
* Model: TCDM instruction refills are one per line after each ``fence.i`` plus a one-line
  prefetch; the design's L0 and L1 refill and prefetch more (``ecc_fetch_bad_line`` at
  sensor_node: 2 uncorrectable refill reads after the skip, the model 1), so fetch ECC
  counts are taken from the design in lock step.
* Interrupts in lock step: the priority of a take is checked against the sources the model
  knows (MEI, MSI, MTI with ``mtimecmp`` at or below the model's ``mtime``, which does not
  advance in lock step, and wake) only once the hart has read ``mip`` showing them after
  the model's last change; a program that does not read ``mip`` gets no priority check
  (the random programs do not). The order among the DMA, bus-error and FP-idle interrupts
  is not checked by the model (their levels depend on design timing; ``irq_priority``
  checks wake over FP idle in its own log). A source cleared and raised again within the
  few cycles the core's ``mip`` lags the model, with a ``mip`` read in between, could be
  counted as seen while the core has it clear (no test does this).
* With several harts running, AMO and LR results, SC outcomes and loads of words another
  hart stored last are taken from the design by the lock-step model (the final-memory and
  bank scoreboards still compare every word); the random programs use commutative AMOs on
  contended words.
* Narrow master: FP loads and stores reach the TCDM only; core data loads and stores from
  an error range are tested by ``ext_load_error`` (imprecise bus-error interrupt and the
  ``nj_memerr`` log), instruction refill errors by ``ext_traffic``.
* Mutation table (``make mutants``, in CI): 51 of its 53 rows are killed in the CI run of
  ``920fb8e`` (53 rows, 4 jobs, at a lower priority beside the regression, 34 min 2 s
  wall). ``m12`` (the L1's pseudo-LRU victim choice: every way is a legal victim, only the
  hit rate changes) and ``m04`` (``nj_fpss_issue``: the stream sequence counter counting
  down keeps the at most seven tags of write-stream results in flight unique, and
  write-back uses only their stream bits) are waived with their reasons in the table;
  ``m04``'s equivalence proof (``dv/mutants/equiv_m04.sh``, a miter of the whole FP
  subsystem) did not finish in 40 minutes. The plants ``p1`` (crossbar aging, by
  ``tcdm_aging``), ``p2`` (DMA realignment, by ``dma_shapes``) and ``p3`` (the write-stream
  reservation's S1 term, by ``fpss_sn_s1_busy_wr``) are killed, as are the power
  controller's ``m31`` to ``m33`` and the debug module's ``m34`` to ``m36``.
* Mutants are drawn only from the units that had a unit bench when the table was drawn; the
  power controller's three rows (``m31`` to ``m33``), the debug module's three
  (``m34`` to ``m36``, against ``dv/unit/debug_ports``), the SoC-face drain's ``m37``
  (against ``dv/unit/axi_face_drain``) and the FP sequencer's ``m38`` (discard counts) were
  written by hand and the table was not redrawn; ``rtl/top`` is tested at the top level
  only, where a mutant would need a cluster build per mutant, and for the same reason no
  row runs a top-level test.
* Lock step: the ECC counts and log, ``SCRUB_SWEEPS``, ``SCRUB_REPAIRS`` and ``INJ_STATUS``
  read by harts are taken from the design (they change about six cycles after the access
  and the lock step has no cycle time; the scrubber is cycle-timed); the stand-alone model
  runs check them (verification chapter, what the lock step takes from the design). Not
  modelled: the one-entry repair queue dropping rows and two banks reporting in the same
  cycle (``overflow``); the ``nj_memerr`` log read by a hart takes the design's value while
  the design's log lags the model's (it must be a state the model's log went through).
* RTL: runs of six or more repeated lines remain in ``rtl/`` (1,013 pairs of places, 961 of
  them alike in shape only; 987 and 935 before the DMA's AXI engines shared
  ``nj_dma_ax_issue`` and the ASAP7 macro models shared one model per macro kind, whose new
  files resemble other registers and counters in shape): the generated register blocks
  (``rtl/ctrl/gen``, ``rtl/dma/gen``); code in partitions whose layout is closed, running or
  about to start, which keeps its RTL (the decode blocks of ``nj_fpss_pkg``, read by the FP
  subsystem's issue stage; the core's decoder, ``nj_core`` against ``nj_core_exec``, the FPU
  units' ports, the SRAM wrappers of ``rtl/tech``, ``nj_fifo`` against
  ``nj_dma_head_fifo``); the DMA front end, hart port and register-generation script against
  the control block's (``rtl/ctrl``, whose layout is closed); the port lists the DMA's top and CDC
  bridge pass through, and those of the two AXI engines and of the macro models (one module
  per macro name).
* Test code: runs of six or more repeated lines remain in ``dv/`` (1,019 pairs of places,
  820 of them alike in shape only; 808 and 598 before the formal harnesses of the FP
  subsystem, the synchronizers and the DMA's CDC bridge, whose port lists, reset and
  tracking blocks resemble the other harnesses', and the CDC FIFO's contract model, which
  restates its proof's properties as assumptions): the riscv-tests fixtures (taken unchanged), the bound
  checkers and formal harnesses (``dv/assert``, ``dv/formal``), the agents, the boot and
  riscv-tests host programs of ``dv/tb/host``, the unit benches' own code (the core bench's
  FP64 and FP32 ``fp_offload`` programs, the common cells' CDC and SRAM benches, the stream
  benches' memory models, the end-of-test blocks of several benches), a few kernels
  (``dbg_*`` entry code, the ``axpy`` and ``relu`` loops, repeated blocks inside
  ``frep_b2b``, ``ecc_scrub_load`` and ``ecc_fetch_bad_line``), and in ``sw/`` the driver's
  counter reads (``nj_perf_read``). The top-level tests' host programs, kernels and
  generators and the TCDM benches share ``dv/tests/common`` and
  ``dv/unit/tcdm/tb_tcdm_dut.svh`` (verification chapter).

Verification and sign-off not yet run
-------------------------------------

* ``.ci/run`` on a clean clone of ``920fb8e`` (main's RTL and verification code) passed
  every target: ``make test`` 1,218 passed, 0 failed, 20 expected failures; coverage,
  formal (71 of 71) and mutants (51 of 53 killed, 2 waived) as in the README.

* Coverage (``make coverage``, in CI): over the whole regression every unit folder meets
  90 % of lines and branches (README; all of ``rtl/`` 99.3 % lines and 96.1 % branches with
  the generated register blocks, ``rtl/ctrl/gen`` 100.0 / 99.8 %, ``rtl/dma/gen`` 100.0 /
  100.0 %, lowest ``rtl/fpss`` branches 93.1 %). Of the test plan's 108 cover points 104 are hit
  and 4 are not collected, each with its reason in
  ``cover_points.txt``. At the top level the host slave withholds its W ready only while
  its SoC-face drain's W register holds a beat (one presented ahead of its AW, or an image
  load's first burst while the banks initialize after a reset): its AW and AR readies are
  the flags of 8-entry CDC FIFOs and the host agent has one access in flight, so AW and AR
  never wait (the bridges' full FIFOs are covered by the AXI benches, ``axi.cdc_full``).
* ``make pnr`` of sensor_node with the present SDCs (minimum delays on every port, every
  partition's clock pin at the cluster's clock root, the synchronizer constraints): closed
  at both corners and both clocks are ``nj_debug``, ``nj_power``, ``nj_tcdm_bank``,
  ``nj_axi_to_tcdm``, ``nj_dma_realign``, ``nj_l0``, ``nj_stream``, ``nj_dma_tcdm``,
  ``nj_tcdm_xbar``, ``nj_l1_icache``, ``nj_fpu``, ``nj_fpss``, ``nj_dma_cdc_bridge``,
  ``nj_dma_front``, ``nj_axi_interconnect``, ``nj_ctrl``, ``nj_core`` and ``nj_dma`` (README):
  all 18 partitions. The core complex's own glue, the TCDM
  control and ECC report, the AXI CDC bridges, the host gate, the peripheral
  demultiplexers, the narrow-master converter and the synchronizers are in no layout
  partition.
* ``nj_fpss`` layout: WC setup +3.7 ps, the thinnest margin of any closed partition, on the
  FP LSU's ``tcdm_req_valid_o`` (a register output due by 400 ps, whose register the
  parent's clock tree reaches 219 ps after the clock pin).
* ``make pnr-smoke`` passes on the routed netlist of every closed partition with a bench
  (README). The L1's bench injects no
  parity error (``fetch_sensor_node`` does, through the SRAM models' ``inject_flip``, which
  a netlist does not have). The assembled-cluster netlist simulation is not built: each
  partition's routed netlist replaces its RTL in its unit bench instead.
* ``make sta-cluster`` (assembled edge_main timing) on main's RTL (the top level of
  ``13ea8fd``; the ten partitions synthesized in one ``make synth CFG=edge_main``, all met,
  integration guide; 2,537,482 instances; ``syn/nj_cluster.sdc`` with minimum delays 0 at
  the cluster pins and the synchronizer stages' 200 ps bound; 9.0, 9.1 and 9.0 GB, 3 min
  32 s, 3 min 39 s and 3 min 24 s for WC setup, BC hold and WC hold): every data path meets 2.0 ns at WC; no path
  between partitions, with the top level, through a cluster port or across the clocks is
  within the report's 300 ps window, so those groups are known to have more than +300 ps,
  not their figures; inside the partitions the worst is the synchronizer stages' +61.3 ps,
  and the report, which gives each group's worst only, has no figure for the data paths
  inside. BC hold -4.8 ps at one cluster port path (``s_axi_bready`` through one gate into
  the host slave's SoC-face drain's held-B flag ``u_host_drain/b_held_valid_q``, minimum
  input delay 0, ideal clocks; -8.3 ps at WC), a path of the top level, which no layout
  partition holds, so its hold repair falls to the SoC's top-level layout; the cluster
  clock's worst +3.1 ps (``mbist_en_i`` into the TCDM control's MBIST enable register; +10.4
  ps at WC), +28.8 ps between partitions (the MBIST write data into the banks' SRAMs), at least
  +30.8 ps inside them. The reset synchronizers' unbuffered trees are reported as their own
  group (-124,638.8 ps into the core complexes' clock-gate enables before placement, the SoC
  clock's worst, -112,245.6 ps, in it too; a placed design buffers them). The eight core
  complexes of the assembled run share one partition netlist (hart 0's), the 32 banks one
  bank's. The layout partitions' budget check does not apply to edge_main, which is not laid
  out and whose partition SDCs do not split the cycle (integration guide); those SDCs set no
  separate minimum port delays, so the assembled run is where hold across edge_main's
  partition boundaries is checked on the real paths.
* ``make synth CFG=sensor_node`` and ``make sta-cluster CFG=sensor_node`` on main's RTL
  (``13ea8fd``; every register at the clock root; integration guide): every data path meets
  at WC (the worst +344.2 ps in synthesis, none within 300 ps in the assembled run), the
  synchronizer stages +61.3 ps; assembled, at least +19.2 ps between partitions and
  +30.8 ps inside them at BC, but one port path, in synthesis and assembled alike: the
  ``s_axi_bready`` path above, -4.8 ps at BC and -8.3 ps at WC with the pin's minimum input
  delay of 0 and ideal clocks (the top level's hold repair falls to the SoC's layout). The reset synchronizers' unbuffered trees are reported
  apart (-32.3 ns in the assembled run, -69.1 ns in synthesis, before placement). The layout partitions' budgets were last checked on
  the assembled paths of ``fcfc2cf`` (integration guide): all hold but the stream unit's
  200 ps after ``tcdm_rsp_i`` (216.5 ps into its read-data FIFO head, 21.6 ps over on the
  assembled paths, before placement); the assembled paths through it meet with +701.3 ps.
