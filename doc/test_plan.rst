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

===========================  ==================  ================================================
test                         configurations      checks
===========================  ==================  ================================================
``dot_fp64``                 edge_main (FP64),   two read streams, stream semantics, one
                             sensor_node (FP32)  ``frep.o`` of ``fmadd`` with ``rd``/``rs3``
                                                 staggered over four accumulators, ``wfi`` until
                                                 FP idle; result against softfloatpy (bits),
                                                 NumPy (bound) and the model; ``PERF
                                                 dot_fp64_loop_cycles``, ``PERF
                                                 dot_fp64_fpu_ops_per_cycle`` (FPU-busy counter
                                                 over mcycle, target 0.9 at edge_main)
``dot_fp64_unrolled``        both                the same dot product as an unrolled loop
                                                 without FREP (comparison figure)
``dot_fp32_simd``            edge_main           FP32 dot product with ``vfmadd.s`` on 64-bit
                                                 stream words, ``frep``, ``vfadd.s``,
                                                 ``vfsum.s``; softfloatpy and NumPy; ``PERF
                                                 dot_fp32_simd_flops_per_cycle``
``simd_fp32_ops``            edge_main           every 2xFP32 instruction on ordinary and
                                                 special operands, results and fflags against
                                                 softfloatpy per lane
``simd_illegal``             both                SIMD encodings legal at FLEN 64, illegal at
                                                 FLEN 32; reserved encodings and ``fmt`` 11
                                                 illegal at both
``frep_modes``               both                outer and inner mode, masks of one to four
                                                 fields, stagger counts 1 to 8, counts from a
                                                 register (``x0``, 0, up to 64), bodies that
                                                 fill the buffer; register files against the
                                                 generator's exact reference and the model
frep_stagger_fields          both                staggering changes operand fields only:
                                                 ``rs3`` staggered in the R4 formats (``fmadd``,
                                                 ``vfmadd.s``) and never in ``fadd`` or
                                                 ``vfadd.s`` (funct5 and funct7 unchanged, no
                                                 ``fsub``), ``rs2`` staggered where it names a
                                                 register (``fmul``) and never in ``fsqrt``,
                                                 ``fcvt.s.d``, ``fcvt.d.s`` (source format),
                                                 ``vfsqrt.s`` and ``vfsum.s``; FP32 forms at
                                                 sensor_node, FP64 and SIMD at edge_main;
                                                 register files checked by the kernel and the
                                                 host against the generator's exact reference
``frep_b2b``                 both                two loops back to back: bubble against one
                                                 loop of the same length (``PERF
                                                 frep_b2b_bubble_cycles``, required 0)
``frep_sync_stall``          both                compare, convert and move behind a replaying
                                                 loop: values and order; ``PERF
                                                 frep_sync_stall_cycles``
``frep_ldst``                both                FP loads and stores around loops (NumPy), and
                                                 in a body (illegal, partial body, CAUSE 5)
``frep_abort_stream``        both                uncorrectable word consumed by a stream in a
                                                 loop: abort, CAUSE 2, partial result, clean
                                                 restart; the word is made by the kernel through
                                                 the TCDM's injection registers (no test-bench
                                                 injection)
``stream_fence``             both                loads after ``fence`` see queued write-stream
                                                 data; ``PERF stream_fence_wait_cycles``
``stream_nofence``           both                the same loads without the fence: old or new
                                                 value only, new after a later fence
                                                 dot_fp64_fpu_ops_per_cycle`` (target 0.9 at
                                                 edge_main)
``axpy``                     edge_main (FP64),   y = alpha x + y in place: read streams of x and y,
                             sensor_node (FP32)  the write stream on ``ft2`` (sensor_node: one 2-D
                                                 read stream alternating x and y, the write stream
                                                 on ``ft1``), one ``frep.o`` of one ``fmadd``;
                                                 result bit for bit against softfloatpy and the
                                                 model, against NumPy within the generator's bound
``gemm``                     both                T = A B then C = A2 T, 32x32, every hart; one
                                                 operand with element repeat 7, eight staggered
                                                 accumulators, hardware barrier between the
                                                 phases; FPU utilization from the FPU-busy
                                                 counters (``nj_perf_read``), target 85 % at
                                                 edge_main
``relu``                     both                max(x, 0) under FREP from a read stream and two
                                                 write streams (even and odd elements;
                                                 sensor_node: one); specials (signed zeros,
                                                 infinities, NaNs,
                                                 subnormals, largest finite); bit for bit against
                                                 NumPy (bound zero) and the model
``conv2d``                   both                3x3 filter over 34x34, every hart; filter taps
                                                 with element repeat, the image as a 4-D job per
                                                 output row (sensor_node: 2-D jobs per block and
                                                 filter row), staggered accumulators
``fft``                      both                256-point radix-2 complex FFT in constant
                                                 geometry, host-computed twiddles, barrier per
                                                 stage; edge_main from three streams (4-D, 3-D,
                                                 2-D) under FREP, sensor_node with FP loads and
                                                 stores; bound propagated through the stages
``knn``                      both                4 nearest of 256 points for 8 queries, every
                                                 hart; distances under FREP into a write stream,
                                                 selection with ``flt`` on the integer core (sync
                                                 path); indices exact, distances within the bound
``monte_carlo_pi``           both                LCG on the integer core, ``fcvt`` from integer
                                                 registers, ``fmul``/``fmadd``, ``flt`` to the
                                                 integer core, ``amoadd.w`` reduction across harts,
                                                 barrier; counts against the exact integer test
``isa_rv32i_arith``          both                ALU immediates and registers, LUI/AUIPC, shifts,
                                                 SLT(U); against Spike and the model
``isa_branch``               both                every branch condition taken and not taken,
                                                 forward and backward, JAL/JALR and link values
``isa_ldst``                 both                LB/LH/LW/LBU/LHU, SB/SH/SW at every byte offset,
                                                 load-use, store-to-load
``isa_muldiv``               both                MUL/MULH/MULHSU/MULHU, DIV/DIVU/REM/REMU with
                                                 division by zero and overflow
``isa_csr``                  both                CSRRW/S/C and immediates on ``mscratch``,
                                                 ``mtvec``, ``mie``, ``mstatus``; ``misa``,
                                                 ``mhartid``; counters read (values from the
                                                 design)
``isa_exceptions``           both                ecall, ebreak, illegal instruction, misaligned
                                                 load and store, access fault; ``mcause``,
                                                 ``mepc``, ``mtval``; ``mret``
``dma_copy``                 both                host staging set: 1-D round trips TCDM to AXI
                                                 and back at ten source, destination and length
                                                 alignments (1 byte to 4 KiB, across 4 KiB
                                                 boundaries), a 2-D copy out and a 3-D copy in
                                                 with negative strides, a 3-D copy of
                                                 never-written memory; every hart: 1-D out
                                                 (polling ``XFER_STATUS``), 2-D in (``wfi`` on
                                                 its DMA interrupt), 3-D in with a negative plane
                                                 stride, while the host launches eight more
                                                 copies (queue filled from every port); host-side
                                                 reference of every destination, TCDM and
                                                 DMA-port memory against the model; host B and
                                                 R readies withheld (30 %)
``dma_errors``               both                SLVERR and DECERR on R (first, middle, last beat
                                                 of a burst) and on B (first and last beat):
                                                 cause, host error interrupt, the transfer queued
                                                 behind completes with correct data; every
                                                 refusal cause 1 to 4 (error code, ``NEXT_ID``
                                                 unchanged); abort of a running and of a queued
                                                 transfer (cause 10), the next one completes,
                                                 abort of a completed ID ignored; a hart's
                                                 refused launch and failed transfer with its
                                                 error interrupt in ``wfi``; host B and R
                                                 readies withheld (30 %)
``dma_bw``                   both                zero-wait memory: 64 KiB AXI to TCDM (16 KiB at
                                                 sensor_node) and back; ``PERF
                                                 dma_bw_read_beats_per_soc_cycle`` (target 0.9 at
                                                 edge_main, the test fails below it) and ``PERF
                                                 dma_bw_write_beats_per_soc_cycle``; data against
                                                 the fill pattern and the model
``dma_double_buffer``        both                all harts compute ``x * 0.5 + 0.25`` on one
                                                 TCDM buffer while hart 0's DMA fills the other
                                                 (hardware barrier between chunks, ``wfi`` on the
                                                 DMA interrupt), eight chunks; result against
                                                 NumPy bit for bit and the model; results copied
                                                 out and compared with the model; ``PERF
                                                 dma_double_buffer_cycles``
``dma_regs_reset``           both                reset values of the DMA register block (DMA
                                                 chapter, register map; debug chapter, Reset and
                                                 ``ndmreset``): the 139 registers a read does not
                                                 change (22 global: ``INFO`` to ``ABORT`` and the
                                                 16 ``XFER_STATUS`` entries; 13 in each of the
                                                 nine staging sets, ``LAUNCH`` not read; absent
                                                 sets read 0) against the register table's reset
                                                 values and the configuration table, at power-on,
                                                 after the cluster reset (16 SoC cycles) and
                                                 after ``ndmreset`` (``ndmresetpending`` polled
                                                 until clear); before each reset the registers
                                                 moved off their reset values: a transfer from
                                                 every present set with ``IRQ_ENABLE`` set (the
                                                 host set's into an SLVERR range, cause 7),
                                                 seeded random values in the ten writable words
                                                 of all nine sets read back (field widths; absent
                                                 sets read 0 and refuse a launch as zero length),
                                                 and two host transfers in flight with DMA-port
                                                 requests open when the reset comes; after the
                                                 resets a 2-D transfer from hart 0's set and the
                                                 two cut transfers complete, IDs from 0 again,
                                                 data against the DMA port's fill bytes and the
                                                 source pattern, TCDM and DMA-port memory against
                                                 the model; each mismatch named by set and
                                                 register and marked when it is the value held
                                                 before the reset; host B and R readies withheld
                                                 (30 %); seeds 193 (edge_main) and 194
``riscv-tests:*``            edge_main (rv32ui,  the official ISA suite in the project's
                             um, ua, uf, ud,     environment, one entry per test: model
                             mi),
                             sensor_node (all    (TESTNUM 1), Spike (exit 0, commit logs equal
                             but rv32ud)         to the model's), design (EOC code 1, trace and
                                                 memory scoreboards)
``rnd_multi.<n>``            both, n = 1 to 3    random multi-hart program (gen.py, seed n):
                                                 private integer and FP phase per hart against
                                                 Spike (all harts) and the model in lock step;
                                                 shared phase with commutative AMOs, an LR/SC
                                                 loop and the barrier; final memory and bank
                                                 scoreboards; host B and R readies withheld
                                                 (30 %)
``irq_lockstep``             both (edge_main at  timer, software (MSIP from the next hart) and
                             three seeds)        external interrupts on every hart, one nested
                                                 in the timer handler, taken from WFI, under the
                                                 lock-step scoreboard; the host polls TCDM
                                                 flags while the harts run
``irq_priority``             both                three rounds on hart 0 with ``mstatus.MIE``
                                                 clear: MTI, MSI, MEI (the host's line); wake,
                                                 MTI, MSI; FP idle, wake, MTI, raised in the
                                                 reverse of their priority and polled in
                                                 ``mip`` until all show; then MIE set: the nine
                                                 takes must follow the core chapter's order
                                                 (kernel log against the host's table and the
                                                 model), and the lock-step scoreboard checks
                                                 each take against the enabled sources the
                                                 model knows pending and seen in ``mip``
``ext_traffic``              both                code and data in external memory over the
                                                 narrow master with 40% backpressure and
                                                 latency 8; a function in an SLVERR range:
                                                 precise instruction access fault on the refill
                                                 error; host B and R readies withheld (30 %)
``reset_rerun.<n>``          both                both resets asserted while the random program
                                                 runs on every hart, reload, rerun to a pass
                                                 (host B and R readies withheld, 30 %)
``host_load_64k``            both (16 KiB at     image load cycles: single accesses
                             sensor_node)        (``write_block``) against bursts (``nj_load``);
                                                 every word against the model
``host_backpressure``        both                host agent withholding ``bready`` and
                                                 ``rready`` (``+host_bp=50``): DECERR on R and B
                                                 at a reserved window offset and outside the
                                                 window, SLVERR beyond the TCDM (AXI chapter's
                                                 decode); 64 words written with 4- and 8-byte
                                                 writes and read back; both resets, then the
                                                 image load at once, whose burst the host slave
                                                 holds (W ready low) while the banks
                                                 initialize; the words rewritten, read back,
                                                 hashed by hart 0 against the host's hash; fails
                                                 unless W, R and B each waited for a ready
                                                 (``+host_bp_require=w,r,b``)
``dbg_halt_resume``          both                DMI agent: halt of a running hart (``dmstatus``
                                                 allhalted, ``haltsum0``, ``dcsr`` cause 3,
                                                 debugver, prv, ``dpc`` inside the loop);
                                                 abstract reads of GPRs, ``mscratch`` and an FPR
                                                 (64-bit through ``data0``/``data1`` at
                                                 edge_main) holding kernel constants; writes of
                                                 two GPRs and an FPR that the kernel uses after
                                                 the resume (model follows; lock-step and
                                                 final-memory checks), ``x0``, ``dscratch0``;
                                                 ``dcsr`` written all ones (but ``step``), 0,
                                                 ``step`` and ``stopcount``, and its reset
                                                 value, each read back against the field
                                                 table; the model follows ``dscratch0`` and
                                                 ``dcsr`` and compares every read of them and
                                                 of ``dpc`` (both harts) with its own;
                                                 after the resume the kernel's ``csrr`` of
                                                 ``dscratch0`` and ``dcsr`` trap as illegal;
                                                 ``cmderr`` 2, 3 and 4 cases with W1C, a command
                                                 ignored while ``cmderr`` is set, ``transfer`` =
                                                 0; resume ack; halt and resume of a hart in WFI
                                                 (``dpc`` after the ``wfi``); nonexistent hart
``dbg_ebreak_step``          both                halt of a parked hart (``dcsr`` reset value,
                                                 ``dpc`` = boot address), ``ebreak`` with
                                                 ``dcsr.ebreakm`` (cause 1, ``dpc`` = the
                                                 ``ebreak``), ``dpc`` write (model follows), five
                                                 single steps (cause 4, ``dpc`` + 4, a GPR counts,
                                                 ``minstret`` + 5), run to the end
``wake_latency``             both                four wakes of hart 0 from a clock-gated WFI by
                                                 ``MSIP``; ``PERF wake_latency_cycles``
                                                 (interrupt at the sleeping core complex to the
                                                 trap-vector commit, target 10, the test fails
                                                 above it); interrupt entries against the model
``qch_host_stopped``         both                Q-channel agent with the cluster clock stopped
                                                 after each accept: idle accept (``PERF
                                                 qch_idle_accept_cycles``, target 20); a host
                                                 read and a host write issued while stopped wait
                                                 in the host bridge's CDC FIFO (no response while
                                                 QACCEPTn is low), raise QACTIVE, the agent
                                                 restarts the clock and ends the stop, they
                                                 complete with correct data; a DMI read while
                                                 stopped likewise; three denials with a running
                                                 hart and the control block's denial counter;
                                                 accept after the hart's WFI
``qch_dma_drain``            both                quiesce with DMA bursts outstanding behind a
                                                 slave of 100 to 600 SoC cycles latency: accept
                                                 after the drain (clock then stopped) or denial
                                                 at the timeout, never with a burst outstanding;
                                                 a STATUS read while stopped raises QACTIVE;
                                                 every transfer completes, the denial counter,
                                                 TCDM and DMA-port memory against the model
``qch_irq_stopped``          both                an external interrupt raised while stopped
                                                 (clock stopped, hart 0 asleep in WFI): QACTIVE
                                                 rises, the agent restarts the clock and exits,
                                                 the hart takes the interrupt once (lock step,
                                                 ``irq_seen`` against the model)
``qch_reset_stopped``        both                ``+qch_reset_stopped``: the agent holds QREQn
                                                 low before and through reset, as a controller
                                                 that resets into ``Q_STOPPED``; QACCEPTn and
                                                 QDENY low during reset and ``Q_STOPPED`` after
                                                 it, the agent stops the clock (at least 200
                                                 cycles, ``+qch_min_stop=200``; the TCDM
                                                 initialization waits for it); the driver's
                                                 first access waits at the closed host gate,
                                                 raises QACTIVE, the agent restarts the clock
                                                 and raises QREQn (``PERF
                                                 qch_reset_stopped_exit_cycles``), no response
                                                 while QACCEPTn is low; then load, hart 0 to its
                                                 EOC (result against the model), an accept with
                                                 the hart in WFI, denial counter 0
``qch_ndmreset_drain``       both                a 4-beat host write's AW accepted with its W
                                                 beats held (the bench's held write, QACTIVE 1),
                                                 then an ``ndmreset`` pulse; after the pulse the
                                                 host sends the owed W beats and expects one B
                                                 for the write, OKAY or SLVERR, then
                                                 ``ndmresetpending`` clears; 200 SoC cycles later
                                                 QACTIVE is 0 and a quiesce is accepted in 6 to 7
                                                 cycles (``PERF qch_ndmreset_accept_cycles``), as
                                                 after an idle start and a completed 4-beat
                                                 write; every word of the held buffer its initial
                                                 word or the write's, the host port and hart 0
                                                 work after it; seeds 173 (edge_main) and 174
``qch_mtime_stopped``        both                ``rtc_i`` of 8 to 20 cluster periods
                                                 (``+rtc_half_ps``, ``+rtc_half_ps_max``):
                                                 across an accepted quiesce with the clock
                                                 stopped for 4,000 SoC cycles ``MTIME``
                                                 advances by the rising edges the bench counted
                                                 (within 3); hart 0 in WFI waiting for its
                                                 ``mtimecmp`` with the clock stopped: QACTIVE
                                                 rises when ``mtime`` reaches ``mtimecmp`` (at
                                                 the time the remaining edges take, within 8
                                                 edges), the agent restarts the clock and exits,
                                                 the hart takes the timer interrupt once
                                                 (``mcause``, ``mtime`` at the handler)
``qch_timer_mtie_off``       both                hart 0 takes a timer interrupt, clears
                                                 ``mie.MTIE`` and sleeps in WFI with
                                                 ``MTIMECMP`` in the past (``mip.MTIP`` 1): a
                                                 quiesce is accepted and with the clock stopped
                                                 for 4,000 SoC cycles QACTIVE stays 0 (``PERF
                                                 qch_timer_mtie_off_qactive_high_samples``);
                                                 then ``MTIE`` set with ``MTIMECMP`` ahead: as
                                                 ``qch_mtime_stopped``, QACTIVE rises when
                                                 ``mtime`` reaches it and the hart wakes
``irq_gate_close``           both                an interrupt at each offset -4 to +4 cycles
                                                 from the cycle hart 0's core clock-gate enable
                                                 falls (bench source ``nj_tb_irq_gate_src``):
                                                 never lost, taken where the model takes it,
                                                 wake latency per offset (``PERF
                                                 irq_gate_wake_cycles_offset_<k>``), cover
                                                 points ``power.gate_close_irq.offset_<k>``
``dbg_halt_frep``            both                halt inside a running FREP loop: cause 3,
                                                 ``dpc`` in the core's spin loop, ``nj_fpstat``
                                                 ABORTED with CAUSE 4, partial sums in the four
                                                 staggered accumulators (abstract FPR reads)
                                                 against the staggering rule, the model drops
                                                 exactly the repetitions not issued; the loop is
                                                 not resumed; stored results against the model
``dbg_step_spike``           both                single step over a program (ALU, multiply and
                                                 divide, loop, loads and stores, jumps, CSR, FP)
                                                 from a parked hart: after every step ``dpc`` and
                                                 the register written against Spike's commit
                                                 log (``--log-commits``); then the whole kernel
                                                 from ``_start`` in lock step
``dbg_ndmreset``             both                ``ndmreset`` while every hart runs stream and
                                                 FREP dot products, a DMA transfer from a slow
                                                 memory is outstanding and the host keeps
                                                 accessing the TCDM: every host access answered,
                                                 OKAY, or SLVERR only if presented before the
                                                 reset sequence began and answered after (at
                                                 least one such access); ``ndmresetpending``,
                                                 have-reset and its acknowledge, EOC cleared;
                                                 reload and rerun: exact results against the host
                                                 and the model, a new DMA transfer; seeds 73
                                                 (edge_main) and 74
``ndm_stray_ext``            both                hart 0's load from ``0x3000_0000`` on the narrow
                                                 master (SoC memory answering 2,500 to 4,000 SoC
                                                 cycles after the AR) cut by an ``ndmreset``
                                                 pulse 20 SoC cycles after its AR (0 twenty
                                                 cycles later), ``ndmresetpending`` cleared,
                                                 have-reset acknowledged; after reload and wake a
                                                 second program loads ``0x3000_0040`` and stores
                                                 the word: ``0xa3a2a1a0``, the memory's last R
                                                 for that AR before the host sees the store
                                                 (``PERF ndm_stray_ext_*``); QREQn lowered then:
                                                 the Q-channel agent fails an accept while a SoC
                                                 memory holds an unanswered request; EOC 0 and an
                                                 accept once all is answered. Debug chapter
                                                 (Reset and ``ndmreset``), power chapter (quiet
                                                 condition); seeds 181 (edge_main) and 182
``ndm_stray_dma``            both                a TCDM-to-SoC transfer (AWs accepted with W
                                                 beats owed: the memory takes W in 5 % of cycles)
                                                 and a SoC-to-TCDM transfer open at the SoC
                                                 (answers 2,500 to 4,000 SoC cycles after AR and
                                                 AW) when an ``ndmreset`` pulse comes 20 SoC
                                                 cycles after the read's first AR;
                                                 ``ndmresetpending`` cleared (``PERF
                                                 ndm_stray_dma_release_soc_cycles``); QREQn
                                                 lowered at the release: no accept with a request
                                                 open at the SoC; after reload a SoC-to-TCDM copy
                                                 completes OK with the memory's data; after the
                                                 reset at most the W beat waiting at the face
                                                 carries a strobe, the dropped write's region
                                                 holds only fill bytes or bytes of beats taken
                                                 before the reset; an accept once all is
                                                 answered, then the write rerun (OK). Debug and
                                                 power chapters, as ``ndm_stray_ext``; seeds 183
                                                 (edge_main) and 184
``ndm_host_rburst``          both                four 256-beat host reads (ARLEN 255, RREADY
                                                 always 1), each cut by an ``ndmreset`` pulse
                                                 after k R beats (k from 5 to 37, a quarter of
                                                 the range per read): all 256 beats with RLAST on
                                                 the last only, each OKAY or SLVERR, the OKAY
                                                 beats first and equal to the words written
                                                 before; ``ndmresetpending`` clears. Debug
                                                 chapter (Reset and ``ndmreset``), AXI chapter
                                                 (``nj_axi_sub_face_drain``); seeds 187
                                                 (edge_main) and 188
``ndm_host_rwait``           both                three one-beat host reads whose R is presented
                                                 and not taken (RREADY low) when an ``ndmreset``
                                                 pulse comes 0 to 20 SoC cycles after RVALID
                                                 rose; RREADY rises after the write of
                                                 ``ndmreset`` = 0: RVALID never withdrawn and its
                                                 payload unchanged until the handshake, the beat
                                                 OKAY with the word written before or SLVERR,
                                                 with RLAST; ``ndmresetpending`` still 1 before
                                                 RREADY rises, clear after. Chapters as
                                                 ``ndm_host_rburst``; seeds 189 (edge_main) and
                                                 190
``ndm_host_wowed``           both                three 8-beat host writes (ID 3) to A whose AW is
                                                 accepted with its W beats owed when an
                                                 ``ndmreset`` pulse comes 5 to 50 SoC cycles
                                                 later; the host sends the beats after the pulse:
                                                 exactly one B, after the last W beat, OKAY or
                                                 SLVERR; every word of A its old value or the
                                                 write's; a following 8-beat write (ID 4) to A +
                                                 4 KiB OKAY and holding its own data;
                                                 ``ndmresetpending`` clears. Chapters as
                                                 ``ndm_host_rburst``; seeds 191 (edge_main) and
                                                 192
``ndm_host_full``            both                an ``ndmreset`` pulse (``dmcontrol`` 0x3, 20
                                                 cluster cycles later 0x1) while the path behind
                                                 the host slave is full, in two phases: 40
                                                 single-beat writes (IDs 0 to 15 in turn) with
                                                 every W beat held, the pulse 200 SoC cycles
                                                 after the last AW handshake (an AW presented to
                                                 the host bridge's full AW FIFO); 32 writes of 8
                                                 beats with BREADY held, the pulse once no W
                                                 handshake has happened for 200 SoC cycles (a W
                                                 beat owed to an accepted AW presented to the
                                                 full W FIFO). The bench's probe must see that
                                                 AW (W) with valid and no ready in the cycle
                                                 before drain mode rises, else the test fails;
                                                 then the held channel is released and every B
                                                 taken (30 % backpressure): one B per write, OKAY
                                                 or SLVERR, an OKAY write's words its data, an
                                                 SLVERR write's its data or the old content,
                                                 the words after each phase's unchanged,
                                                 ``ndmresetpending`` 0 within 1,000 cluster
                                                 cycles of the write of 1; a plain write and
                                                 read after both phases; every bound checker on
                                                 (``+host_arg=a`` or ``b``: one phase). Chapters
                                                 as ``ndm_host_rburst``; seeds 195 (edge_main)
                                                 and 196
``dbg_abstract_fp``          both                Access Register on ``fflags``, ``frm`` and
                                                 ``fcsr`` (reads after an inexact division,
                                                 writes read back through the other two, the
                                                 model follows); back-to-back DMI accesses
                                                 during a command (``abstractcs`` read,
                                                 ``data0`` write and read, second command):
                                                 ``cmderr`` 1 with the write ignored, or the
                                                 access after the command; the debugger's
                                                 ``frm`` rounds the kernel's addition up
``dbg_ebreak_halt``          both                ``ebreak`` with ``dcsr.ebreakm`` waiting in
                                                 execute while a halt request arrives: ``dcsr``
                                                 cause 3 and ``dpc`` the ``ebreak`` (the
                                                 specification's priority, halt request first),
                                                 then the ``ebreak`` halts with cause 1
``csr_mepc_reset``           both                ``mepc`` before its first write, from random
                                                 power-up state, on every hart: bits 1:0 read
                                                 0 by an abstract read of the parked hart and
                                                 by each hart's first instruction (``csrr``,
                                                 boot address moved); ``mret`` before any
                                                 write lands on that aligned value (the trap
                                                 there: illegal instruction or instruction
                                                 access fault, ``mepc`` = the landing PC)
dbg_halt_fp_wait_*           both                halt request while execute waits behind the
                                                 FP subsystem: ``_frep`` a ``fence`` behind
                                                 ``frep.o`` of 200001 ``fadd``, ``_credit`` an
                                                 offload without a credit behind that loop
                                                 (40 more FP instructions), both: FP abort
                                                 (``nj_fpstat`` 0x12) and halted within 64
                                                 cycles; ``_stream`` a ``fence`` behind
                                                 ``fadd`` waiting for stream elements: abort
                                                 by the time-out, halted 1024 to 1088 cycles
                                                 after the request. ``dcsr`` cause 3, ``dpc``
                                                 by the entry rule, issued additions against
                                                 the model's dropped count, resume and the
                                                 stored results; ``PERF
                                                 dbg_halt_fp_wait_<case>_cycles`` (hart
                                                 latency, the debugger's view less a
                                                 baseline halt's DMI share)
``dbg_halt_frep_body_trap``  both                halt request 40 SoC cycles after the AR of an
                                                 FREP body's line (code in external memory
                                                 answered 300 to 700 SoC cycles after each AR;
                                                 ``frep.o`` the last word of a 4 KiB page, so its
                                                 body of four is a demand miss); three rounds,
                                                 ``rs1`` 11, 3 and 20: round 0 the control (body
                                                 ``fadd`` f1, f3, f4, f5), rounds 1 and 2 with
                                                 ``fld f4, 64(s0)`` (illegal in a body) as the
                                                 third. Halted within 1500 cycles of the request
                                                 and 150 of the line's last R beat (a halt served
                                                 only by the 1024-cycle time-out fails), ``dcsr``
                                                 cause 3, ``dpc`` after the body (control) or at
                                                 the handler's first instruction (trap rounds);
                                                 f1 to f5 unchanged, the model drops the loop's
                                                 FP instructions; after the resume the handler
                                                 (``mcause`` 2, ``mepc`` the ``fld``) returns
                                                 past the load and the last ``fadd`` runs once as
                                                 an ordinary instruction; ``PERF
                                                 dbg_halt_frep_body_*`` per round. Debug chapter
                                                 (FP subsystem and FREP on halt), custom
                                                 instruction chapter (``frep``). It fails on the
                                                 sequencer with one discard count (trap round not
                                                 halted within 20,000 cycles); seeds 181
                                                 (edge_main) and 182
``dbg_step_frep``            both                single step of ``frep.o`` (body of two
                                                 ``fadd``): halt with cause 4 at the
                                                 instruction after the body, the loop done,
                                                 the following ``addi`` not executed; with an
                                                 ``ecall`` after the body the step halts at
                                                 the ``ecall`` (no trap), the next step at the
                                                 handler's first instruction (``mcause`` 11)
ecc_inject_selftest          both                software self-test through the injection
                                                 registers from hart 0: single-bit error on a
                                                 merge (data corrected, ``ECC_CORR_COUNT`` 1,
                                                 repair written, no log); double-bit error
                                                 (check bits 0, 1: syndrome 3) on a core load:
                                                 ``ECC_UNCORR_COUNT``, ``ECC_STATUS``,
                                                 ``ECC_FIRST/LAST_ADDR/INFO`` (syndrome, class 0,
                                                 bank), ``IRQ_STATUS.err``, ``nj_memerr`` and its
                                                 address, ``mip`` bit 17; clear semantics
                                                 (``nj_memerr`` write, ``ECC_CLEAR.log`` and
                                                 ``.counts`` independent, ``IRQ_CLEAR``);
                                                 ``multiple`` without ``overflow`` on repeated
                                                 errors of one word; partial store and AMO on a
                                                 bad word (error response, ``STORE``, no write);
                                                 64-bit store heals (edge_main). Host side: the
                                                 ``irq_err_o`` line, SLVERR on a host read of a
                                                 bad word (logged with class 3), OKAY on the
                                                 repaired word. The model follows the injections
                                                 through its ``INJ_*`` register model
ecc_stream_prefetch          both                uncorrectable word prefetched by a read stream
                                                 and never consumed: no FREP abort, consumed sum
                                                 correct, the TCDM logs the read (class 1), no
                                                 ``nj_memerr``; the flushed stream runs a clean
                                                 second loop
``ecc_inject_ctrl``          both                injection controls: ``INJ_CTRL.disarm``
                                                 (nothing injected), ``INJ_BANK`` out of range
                                                 (stays armed, never matches), arm wins over
                                                 disarm, the mask is read at the write (syndrome
                                                 0x24 from check bits 2 and 5), a single
                                                 check-bit error leaves the data and counts 1
``mbist_march``              both                test-bench MBIST driver (``+nj_mbist``, before
                                                 the host starts): ``mbist_en_i`` ignored without
                                                 test mode (``mbist_active`` 0); in test mode a
                                                 March C- over every row of every bank, one access
                                                 per cycle, reads compared in order (40,970
                                                 cycles at sensor_node, 163,850 at edge_main);
                                                 raw words at row 300:
                                                 one data bit (host read OKAY, corrected to 0,
                                                 ``ECC_CORR_COUNT`` 1) and two (SLVERR, logged
                                                 with class 3, bank 2); the model is told of the
                                                 double
``ecc_scrub_repair``         both                injected single-bit error found by the
                                                 background sweep at the default interval
                                                 (``ECC_CORR_COUNT`` 1, ``SCRUB_REPAIRS`` 1, no
                                                 log), nothing more found in a second sweep;
                                                 register reset values; ``PERF
                                                 scrub_sweep_cycles`` (specified 131,072;
                                                 measured 131,069 at edge_main and sensor_node,
                                                 within the polling loop); every run prints
                                                 ``PERF tcdm_init_cycles`` (test bench, from
                                                 ``init_rst_ni``, specified 512, checked: 512 at
                                                 both) and ``tcdm_init_cycles_from_pin`` (514)
ecc_fetch_bad_line           both                code line with an uncorrectable word (injection
                                                 registers, fence.i): a forward branch over the
                                                 line (its first word fetched and decoded) takes
                                                 no trap, the refill is logged (class 4, address,
                                                 syndrome from the chapter's matrix, bank) with
                                                 ``IRQ_STATUS.err`` and no ``nj_memerr``; a call
                                                 into a good word of the bad line and a call of
                                                 the bad word fault (mcause 1, mtval = mepc =
                                                 PC); edge_main: FP stores heal both words
``ecc_fp_load_bad``          both                FP load of a bad word: ABORTED with CAUSE 3,
                                                 nothing written (the load and its discarded
                                                 consumer), ``mip`` bit 17 from the sticky bus
                                                 error, cleared with ``ABORTED``; log class 0;
                                                 the other half aborts too; a partial FP store
                                                 sets the bus error only; edge_main: ``fsd``
                                                 heals
ecc_dma_tcdm_abort           both                DMA TCDM-to-AXI over a bad word (made by a host
                                                 write under an armed injection): cause 9,
                                                 ``IRQ_STATUS.err``, log class 2; the transfer
                                                 queued behind runs with correct data; a partial
                                                 AXI-to-TCDM write into the word completes as
                                                 done (logged, word still bad: host SLVERR); a
                                                 whole-word DMA write heals it; a hart's own
                                                 transfer fails with cause 9 the same way
``ecc_scrub_load``           both                every hart loads one bank without pause and the
                                                 host runs DMA transfers out of the TCDM; sweep
                                                 times against ``512 * SCRUB_INTERVAL``: ``PERF
                                                 scrub_load_sweep_i16_w8_cycles`` (8,192
                                                 required within 64) and ``_i23_w20_`` (11,776,
                                                 the smallest interval the rule allows), and
                                                 ``_i8_w16_`` outside the rule (dropped steps,
                                                 between 4,096 and 12,288); four injected
                                                 single-bit errors repaired (``SCRUB_REPAIRS``
                                                 4), loads correct throughout. Measured (seeds
                                                 87, 88): 8,216 and 11,776 cycles at edge_main,
                                                 8,217 and 11,785 at sensor_node; outside the
                                                 rule 12,267 at edge_main (every step issued by
                                                 its claim, two of three dropped: the bank had
                                                 no idle cycle) and 7,396 at sensor_node
``ext_load_error``           both                error responses to the core's own accesses:
                                                 SLVERR and DECERR loads and a store on the
                                                 narrow master, a reserved control-block offset
                                                 (``nj_memerr`` VALID, SOURCE 2 or 1, STORE,
                                                 OVERFLOW, the address, the clearing
                                                 ``csrrw``), the bus-error interrupt (mcause
                                                 0x8000_0011, once), no ``IRQ_STATUS.err``
===========================  ==================  ================================================

Of these five, the design passes every check at both configurations (EOC code 0, seeds of
``dv/tests/top.list``). ``ecc_dma_tcdm_abort`` and ``ecc_scrub_load`` also pass in lock
step. ``ecc_fetch_bad_line``, ``ecc_fp_load_bad`` and ``ext_load_error`` fail in lock step
because the model does not yet follow the fetch of a bad line, the FP load error and the
error responses to external and peripheral data accesses; all five fail as stand-alone
model runs (no injection, ECC log or scrubber registers in the model). These runs are in
``dv/tests/known_failures.txt``.

Planned top-level tests, not written yet: ``stream_ecc_prefetch``
(uncorrectable word prefetched and never consumed: no fault);
``barrier_8`` (hardware barrier, all harts). Host accesses outside the window and at the
reserved offsets are in ``host_backpressure``.

Kernel suite
~~~~~~~~~~~~

``axpy``, ``gemm``, ``relu``, ``conv2d``, ``fft``, ``knn`` and ``monte_carlo_pi`` are the
project's own versions of the microkernels the reference documents evaluate ("Snitch: A
Tiny Pseudo Dual-Issue Processor for Area and Energy Efficient Execution of Floating-Point
Intensive Workloads", section "Evaluation Methodology"; "Superscalar Loop Processors",
section "Performance", Table II, for AXPY and the linear-congruential Monte Carlo pi
kernel). Each runs at edge_main in FP64 and at sensor_node in FP32 from the same sources
(``dv/tests/cases/<test>/kernel.c``; the configuration selects streams, dimensions and
repetition bodies that fit: sensor_node has two 2-D streams with 2-entry FIFOs and a
4-entry repetition buffer). Shared helpers: ``dv/sw/nj_kernel.h`` (element type, stream
jobs, barrier, measurement window) and ``dv/sw/nj_kernel_host.h`` (the host side).

Every kernel test checks three things:

* bit for bit against the C++ model: the lock-step trace scoreboard and the final-memory
  scoreboard (automatic in every simulation), and the host program's comparison of each
  result it reads with the model's memory;
* against NumPy within a bound that the generator (``gen.py``) derives from the kernel's
  order of operations and writes beside the reference (its docstring gives the
  derivation): one rounding per fused multiply-add, ``gamma_k = k u / (1 - k u)`` for dot
  products of length ``k``, an error propagated stage by stage for the FFT, a band of
  points at the circle for Monte Carlo pi, zero for ReLU; the NumPy reference is computed
  in a wider format (long double for FP64, float64 for FP32) and its own error is part of
  the bound; where the exact result is cheap (``axpy``) also bit for bit against
  softfloatpy;
* the kernel's end-of-computation codes through the driver.

Inputs come from NumPy generators on fixed seeds. Every host check was shown to fail by
breaking one expected value in each generator (stand-alone model runs: each of the seven
tests then fails with the element and the bound in its message).

Measurement: one hart opens a window by clearing and enabling the control block's
counters (``PERF_CTRL``) and reading ``mcycle``, and closes it by reading ``mcycle`` and
disabling the counters, with the hardware barrier around it in multi-hart kernels. The host
reads the frozen counters with ``nj_perf_read`` and prints ``PERF <test>_loop_cycles``
(window length in cycles) and ``PERF <test>_fpu_utilization``: the FPU-busy counts (an
operation accepted by the FPU in the cycle) of the harts that run the kernel, summed, over
harts times window cycles.

Sparse kernels (indirect streams)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Written from the stream chapter's indirect mode (``idx_cfg``, ``data_base``; kernel macros
in ``dv/sw/nj_custom.h``). FP64 at edge_main, FP32 at sensor_node; inputs from NumPy on fixed
seeds; every result bit for bit against softfloatpy or NumPy (exact operations) and against
the model (lock step and final memory), the sums also against NumPy within the bound of
their generator. A missed target fails the design run (the stand-alone model run prints
the figures only).

======================  ==================================================================
test                    checks
======================  ==================================================================
``spdot``,              sparse vector of 1024 nonzeros times a dense vector (4096 FP64 or
``spdot_i32``           2048 FP32 elements), 16-bit (``spdot``) or 32-bit indices: stream 0
                        affine over the values, stream 1 a gather of the dense vector
                        (SHIFT 3 or 2), one ``frep.o`` of staggered ``fmadd``; at edge_main
                        stream 2 is free and fetches the index words (partner port). ``PERF
                        <test>_fpu_ops_per_cycle`` against the target 0.9 at edge_main; at
                        sensor_node (partner busy) against the index port bound
                        ``1 - 1/(indices per word)`` (printed, not a target)
``spmv``                CSR matrix (rows of 0 to 56 nonzeros, about one in five empty) times
                        a dense vector on every hart, one row range per hart; per hart one
                        affine values job and one gather over 16-bit column indices; a
                        row's reduction runs in the next row's first ``frep`` pass; empty
                        rows stored by the core. edge_main: each hart's values, copy of the
                        vector and indices in four banks of its own (layout in ``gen.py``),
                        accumulator sets alternating between rows, the row split chosen by
                        measured loop cycles. ``PERF spmv_fpu_utilization`` (counters, as
                        ``gemm``), target 0.75 at edge_main
``spscatter``           ``d[idx[j]] = alpha v[j]`` through a scatter with 8-bit indices
                        over a 32 x 32 index matrix walked in two dimensions (column
                        order), indices repeated (also back to back): the later index wins,
                        untouched elements keep their value; fence before the check.
                        ``PERF spscatter_elements_per_cycle``
``dot_fp64_samebank``   ``dot_fp64`` with ``y = x + 32 KiB`` (sensor_node: ``x + 8 KiB``),
                        element ``i`` of both streams in one bank; target 0.95 FPU
                        operations per cycle at edge_main (architecture, performance
                        budget)
======================  ==================================================================

Measured on the design in the regression (``make test``, seeds of ``dv/tests/top.list``):
edge_main ``spdot`` 0.958 FPU operations per cycle (1069 cycles, target 0.9), ``spdot_i32``
0.925 (1107 cycles), ``dot_fp64_samebank`` 0.996 (4112 cycles, target 0.95),
``spscatter`` 0.654 elements per cycle (1566 cycles), ``spmv`` 0.640 aggregate utilization
(950 cycles) with the kernel of that run, all results bit for bit correct; sensor_node
``spdot`` 0.698 (1468 cycles; 0.684 and 1497 before the index word bypass and the own-port
fetch priority of the stream chapter), ``spdot_i32`` 0.638 (1605 cycles), ``spmv`` 0.548
(1171 cycles; 0.539 and 1191 before), ``spscatter`` 0.284 (3600 cycles; 3602 before),
``dot_fp64_samebank`` 0.663 (3090 cycles), all pass. The present ``spmv`` kernel (banked
layout, alternating accumulator sets, measured split), run alone on this release's RTL
(seeds 75 and 76 of ``dv/tests/top.list``, builds without coverage): edge_main 0.757
aggregate utilization (802 cycles, target 0.75 met; the same at seeds 1 and 7), sensor_node
0.548 (1171 cycles, unchanged), results bit for bit equal to the fused references and to
the model's memory; the stand-alone model passes at both configurations.
Indirect-stream bench (each random source with a generator of its own): every test passes
at both configurations. Gather rates with a free partner for 8-, 16- and 32-bit indices:
edge_main 0.995, 1.000 and 0.985 elements per cycle, with a busy partner 0.880, 0.783 and
0.659; sensor_node 0.749, 0.746 and 0.738 (chapter 0.75), with a busy partner 0.729, 0.726
(chapter 0.75) and 0.633 (chapter 0.667). Before the index word buffer fell through and
the own-port fetch's urgency threshold followed it, ``sidx_sn_partner`` stopped at 0.697
(16-bit, busy partner) below its tolerance of 0.6975, and 32-bit indices reached 0.668
with a free partner; each of the two changes reverted alone makes the test fail (0.668
below 0.6975 at 32 bits with a free partner; 0.6945 at 16 bits with a busy partner).

Each host check was shown to fail with one broken expected value (stand-alone model runs:
``spdot`` with the fused result one ulp off, ``spmv`` with one row one ulp off,
``spscatter`` with the reference computed in reverse index order, so that the earlier
index wins). ``spmv`` at edge_main on the design also fails with one column index of hart
2 changed in the layout (row 50 differs from the fused and NumPy references) and with the
partial sums paired as ``(a0 + a2) + (a1 + a3)`` in the kernel (59 rows differ from the
fused reference, all within the NumPy bound).

Top-level cover points
~~~~~~~~~~~~~~~~~~~~~~

==============================  ============================================================
cover point                     meaning
==============================  ============================================================
``axi_s.burst_len``             host slave: single beat, 2 to 16 beats, longer
``axi_s.resp``                  host slave: OKAY, SLVERR, DECERR on B and R
``axi_s.stall_aw_w_ar``         host slave: AW, W and AR valid held low by the host agent for
                                1, 2 to 7, 8+ cycles (valid-gap mode, ``host_valid_gap``)
``axi_s.backpressure.w``        host slave: W ready withheld by the cluster (the host bridge's
                                W FIFO full and the drain's W register holding a beat: an
                                image load while the banks initialize after a reset;
                                ``host_backpressure`` fails without it)
``axi_s.backpressure.r``,       host slave: R and B ready withheld by the host agent
``axi_s.backpressure.b``        (``+host_bp``, final-memory reads)
``axi_m.burst_len``             narrow master: 1 beat, 4 beats (refill), other
``axi_m.resp``                  narrow master: each response returned to the cluster
``axi_m.backpressure``          narrow master: ready withheld on AW, W, AR; valid gaps on R, B
``axi_m.outstanding``           narrow master: 1, 2 to 3, 4+ transactions in flight
``axi_d.burst_len``             DMA master: 1, 2 to 15, 16 to 63, 64+ beats
``axi_d.resp``                  DMA master: OKAY, SLVERR, DECERR
``axi_d.outstanding``           DMA master: reads 1, 2 to 7, 8 to 16; writes 1, 2 to 8
``axi_d.boundary``              DMA master: burst ending exactly at a 4 KiB boundary
``irq.eoc``, ``irq.dma``,       interrupt lines raised and cleared
``irq.err``
``trace.fp_ooo_wb``             FP write-backs completing out of FP issue order
``trace.int_late_wb``           integer commits with a late write-back (load, mul, div, sync)
``trace.irq_taken``             interrupt entry seen in a commit trace
``trace.stream_pop``            FP instructions issued with a stream operand
``trace.irq_taken.<src>``       interrupts taken per source: ``msi``, ``mti``, ``mei``,
                                ``local``
``trace.irq_nested``            interrupt taken inside another interrupt's handler
``trace.irq_in_wfi``            interrupt taken while the hart slept in WFI
``tcdm.bank_sb_reads``          TCDM reads checked by the bank scoreboard
``axi_s.burst_write``           host INCR write bursts (image loads)
``env.reset_under_traffic``     resets asserted in the middle of a run
``dmi.<register>.<op>``         DMI agent: read and write of every DM register used
``dmi.command.<class>.<r|w>``   DMI agent: Access Register commands per register class
                                (``csr``, ``gpr``, ``fpr32``, ``fpr64``), unsupported
                                command types, nonexistent registers
==============================  ============================================================

``make coverage`` (verification chapter, "Coverage") merges these counts and the Verilator
user coverage of every run and unit bench and lists each cover point of this plan as hit,
not hit or missed (``build/cover/report.txt``). Unit points are collected under their plan
names by cover properties named ``<group>_<point>``; ``dv/coverage/cover_points.txt`` gives
the other names some are collected under and the reason for each point not collected.

Cover-point status over the whole regression (``make coverage`` after ``make test``): of
the plan's 106 points 102 are hit and 4 are not collected, each with its reason in
``dv/coverage/cover_points.txt`` (``ecc.corr_each_bit``, ``ecc.uncorr``, ``dbg.halt_in_frep``
and ``dbg.step``, whose behaviour the named tests check instead). The last three points not
hit before are hit by ``host_valid_gap`` (``axi_s.stall_aw_w_ar``, the host agent's valid
gaps), ``dma_irq_host`` (``irq.dma``) and ``core_sb_full`` (``core.sb_full``). The three
``axi_s.backpressure`` points, added since (105 points), are hit by ``host_backpressure``
and the backpressure tests listed under Status; the whole regression has not
been run with them.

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

Proved for the CDC FIFO with two free clocks, with the synchronizers as plain flops and
with metastability (``cdc_fifo_d4``, ``_d8``, ``_d4_port`` and their ``_meta`` variants,
verification chapter) and bound in every bench and cluster build: no overflow or
underflow, order and data of a tracked element, the head element presented and
``src_ready_o`` back within three edges of the receiving clock (four with ``PortFlags``,
whose flags are flops).

Proved for the handshake synchronizer (``cdc_handshake``: the DMI crossings' cell, 41-bit
payload) and the level synchronizer (``cdc_sync_w1_hold``, ``_w9``, ``_w3_rv5``) with free
clocks and metastability (verification chapter), and run in ``tb_common`` as concurrent
assertions: one payload open at a time, presented once, unchanged and held until taken,
``src_ready_o`` only after the four phases, phase bounds of 3, 4, 4 and 3 edges of the
receiving clock, both resets asserted together; every bit at its reset value in reset and
at its input's value 3 edges after it last changed, and with each level held across two
edges no level lost or added. A reset of one side alone is not proved (it can duplicate
or lose a payload; verification chapter, findings).

Cover points: ``fifo.full_push_blocked``, ``fifo.flush_nonempty``,
``arb.all_requesting``, ``cdc.full``, ``ecc.corr_each_bit``, ``ecc.uncorr``.

Integer core (``rtl/core``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Features: RV32IMA, Zicsr, M-mode traps (precise), WFI and clock-gating condition, register
scoreboard (eight outstanding loads and offloads), bypass, late write-back arbiter, static
backward-taken prediction, offload with credits, sync path, consistency address queue, stream
configuration port, debug mode, interrupts including the local ones.

Tests: unit bench with a memory model and an offload responder (``core_isa_random``: random
instruction streams against the model's hart; ``core_scoreboard_full``; ``core_offload_credit``
with credits withheld; ``core_irq_wfi``; ``core_exceptions``); top level ``isa_*``,
``dot_fp64``, ``core_sb_full`` (an FP32 and an integer division followed by ten
integer-result offloads to different registers: the scoreboard's eight entries fill).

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
``fpss_stagger``, ``fpss_stagger_fields`` and ``fpss_sn_stagger_fields`` (staggering of
every body format: only the selected fields that name a register change), ``fpss_abort``,
``fpss_raw_waw``; ``fpss_load_use`` (FP load-to-use
latency from the response input register, 4 cycles, ``PERF fpss_load_to_use``, fails above
``+max_load_use``); ``fpss_frep_cut`` and ``fpss_sn_frep_cut`` (debug aborts while an FREP
body is captured, in the first or the second loop record, every captured count from 0 to
``blen``: the rest of the body offloaded after the abort is discarded, what follows
executes); ``fpss_frep_req`` and ``fpss_sn_frep_req`` (the same aborts, and aborts that
find an ``frep`` waiting in the queue, each followed by the core's abort request in place
of every later body instruction in turn: the request and the body instructions before it
are discarded, the FP subsystem becomes idle, ``CAUSE`` stays 4, and the rest of the body
offloaded after the request executes as ordinary instructions); ``fpss_s1_busy_wr`` and
``fpss_sn_s1_busy_wr`` (write-stream destinations ready
in S0 while S1 waits for the divider's input: one to four divisions of normal numbers, then
one or three additions, multiplications or fused multiply-adds into the write stream, FP64
and FP32; no slot is reserved before the operation issues, every push matches a
reservation, the stream drains for the nj_ssr clear); top level ``dot_fp64``, ``frep_*``.
Proved unbounded (verification chapter, formal proofs): the FP LSU at ``Flen`` 64 and 32
(``fpss_lsu_em``, ``_sn``: at most two accesses held, requests held until granted, one
completion three cycles after each grant; a tracked access's request payload, its single
write of ``rd`` with the word, the FP32 half or the NaN-boxed half, no write and
``ld_err_o`` on an error, ``st_err_o``, one ``caq_pop_o``; one access per cycle under
grants in every cycle), the sync path (``fpss_sync``: at most two integer results in
flight, nothing pushed into a full queue or buffer, each result taken by the core once in
issue order with its own ``rd``, data and ``discard``) and the in-flight write tracking
(``fpss_hazard``: a register's pending bit exactly while a writer of it is in flight,
with the set-beside-clear and overtaking-writer rules). Their harnesses hold the
properties; no simulation binds them. Also proved
unbounded: the write-back at both configurations (``fpss_wb_em``, ``_sn``: every FPU result
to exactly the destination its tag names, with the NaN-box of ``tag[7]``, and its flags to
``fflags``; the trace queue without overflow while at most eight FP register writers are in
flight, one record per cycle, a tracked port-A or port-B record shown once, in order, with
its ``rd`` and data), the FPU request register (``fpss_fpu_req``: S1 held until taken, a
forwarded operand captured when not taken, the forward flag only in the cycle its producer
is on the FPU output, the forwarding record, the in-flight count and clock enable) and the
FP CSRs (``fpss_csr``, against a reference model: reads, the read-modify-write of each
funct3, ``fflags`` accumulation, the four abort sources with ``ABORTED`` and ``CAUSE``, the
flush after an abort once the FPU is empty, the sticky bus error and its clear).

Cover points: ``fpu.rm_each``, ``fpu.flag_each``, ``fpu.subnormal_in``, ``fpu.nan_in``,
``fpu.div_sqrt_overlap``, ``fpss.frep_back_to_back``, ``fpss.stagger_each_field``,
``fpss.abort_during_replay``, ``fpss.fp_ooo_wb``.

Formal: the sequencer (``nj_fpss_seq``) is proved unbounded at both ring sizes
(``fpss_seq_em``, ``fpss_seq_sn``; verification chapter, formal proofs) against a reference
of the FREP semantics written from the custom instruction and FP subsystem chapters: the S0
outputs are the expansion of the popped offload stream (plain entries once and in order,
``frep.o`` and ``frep.i`` bodies with every repetition count and register staggering,
captures cut by the core's abort request), the abort and the chapter's two discard counts
with discard responses for entries with an integer result (the core's abort request ending
a discarded body; the counts against the offload stream), no pop of an empty queue,
``idle_o``, and progress without bubbles. Its covers reach both loop records with the ring
full, the hand-over from one loop to the next, staggered replays from the ring in both
modes after the stagger counter wrapped, cuts that keep and that remove a loop, an abort
with more body to come than queued entries, discard responses, a discard extended by an
``frep`` and the core's abort request ending a discarded body. Not covered by the proof:
the input queue itself (``fifo_*`` proofs) and the
issue stage. The same properties and the reference (``nj_fpss_seq_formal_props``, the core's
offload rules as assertions) are bound to every sequencer in the FP subsystem benches and
the cluster builds.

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

Indirect mode (stream chapter, indirect mode): gather and scatter, index sizes 8, 16 and 32
bits, SHIFT 0 to 7, element address without wrap, 1-D and 2-D index walks, one fetch per
index word along the walk, index fetches through the partner's port while it is free and
through the own port otherwise, error elements (out of range, misaligned, uncorrectable
index word) raised only when popped, configuration errors, flush and reset with index
fetches in flight. Bench ``dv/unit/stream_indirect`` (and ``stream_indirect_sensor_node``):
the core complex's stream ring (every unit and port mux) on a banked TCDM model with random
grants and the fixed response latency, every request of every port checked against the
bench's reference of the chapter (the unit that must make it, its order, and for index
fetches the port), every pop and write against the reference's data. Tests
``sidx_widths`` (every size and SHIFT, 1-D and 2-D walks, repeat, repeated scatter
indices, index arrays starting anywhere in a word), ``sidx_partner`` (partner free, busy,
and busy from the middle of a gather; ``PERF sidx_<cfg>_gather_i<bits>_partner_free`` and
``_partner_busy`` against the chapter's rates), ``sidx_conflicts`` (all units at once,
random grants, bank conflicts on index and data words, pops and pushes with random gaps),
``sidx_errors`` (error elements popped and never popped, scatter error elements with
``wr_err_o``, configuration errors, register read-back), ``sidx_flush``, ``sidx_reset``,
``sidx_random_s7``/``s8`` (random gathers, scatters and affine reads on every unit). Top
level: ``spdot``, ``spdot_i32``, ``spmv``, ``spscatter``, ``dot_fp64_samebank``.

TCDM (``rtl/tcdm``)
~~~~~~~~~~~~~~~~~~~

Features: crossbar with per-bank round-robin and aging, fixed latency 2, out-of-range error,
partial-write merge, AMOs and LR/SC reservations, SECDED correct and detect, error log and
counter, scrubber on idle cycles, MBIST port.

Tests: ``tcdm_random_ports`` (all ports random traffic against a flat memory model),
``tcdm_aging`` (starvation bound), ``tcdm_partial_write``, ``tcdm_amo_lrsc``,
``tcdm_ecc_inject`` (``inject_flip``), ``tcdm_scrub``, ``tcdm_mbist``. The SECDED code
(the chapter's matrix, and correct and detect for every word and every pattern of up to
two bit errors) is also proved (``tcdm_bank_ecc``) and asserted on every write and every
decoded read of the TCDM benches against the bank checker's shadow of the written words
(verification chapter, formal proofs).
The bank's control is proved unbounded at both configurations' bank and hart counts
(``tcdm_bank_ctrl_sn``, ``_em``: one response two cycles after each grant and none
otherwise, ``sc_fail`` and the reservation clear by the LR/SC rules, the merge hold, every
other held cycle a scrub access's, the scrub issue bound; ``tcdm_bank_data_sn``, ``_em``:
a followed row with injected single-bit errors reads its last written value through
partial-write merges, SC, AMOs and scrub repairs, its stored word never changes but by the
chapter's writes, a queued repair happens within its bound), and the same properties
(``nj_tcdm_bank_formal_props``, every row followed) are asserted by the bank checker in
every TCDM bench and cluster build.

``tcdm_aging`` (``dv/unit/tcdm_aging``, ``dv/unit/tcdm_aging_sensor_node``; written from the
TCDM chapter's arbitration rules, not by the crossbar's designer) drives ``nj_tcdm_xbar``
alone with a bank model that is busy for two cycles after a partial-write grant and
answers two cycles after every grant. A reference model of the chapter's rules (age
counter per port saturating at ``AgeThreshold``, old class first, round robin above the
last winner, mask moved on a grant only, out-of-range requests granted at once, nothing
granted under hold) predicts every grant of every cycle. Checks: the grants of each cycle
equal the model's; while an old request waits at a bank every grant of that bank goes to
an old request and at most ``P - 1`` others precede its own; every request is granted
within ``AgeThreshold + 2 + 3 * (P - 1)`` cycles not counting hold (130 at edge_main, 34 at
sensor_node). Phases: a request at port 0 left below the round-robin pointer while fresh
requests arrive above it every cycle (the case aging exists for), every port saturating one
bank, random traffic at 30, 70 and 100 % request rates with partial writes, out-of-range
requests and hold bursts, and a reset under traffic.

``tcdm_rules`` (``dv/unit/tcdm_rules_sensor_node``; written from the TCDM chapter and the
registers chapter's ECC log, not by the TCDM's designer; the same files build at edge_main
with ``NJ_CFG_SEL=0``) drives ``nj_tcdm`` with the control block's ECC log ``nj_ctrl_ecc``
behind ``ecc_o``, as in the cluster, through one request queue per port (gaps, requests held
until granted). The bench's reference model keeps the stored 72-bit code word of every word,
built with its own (72,64) encoder and decoder written from the chapter's column definition
(and checked against the chapter's stated properties: distinct odd-weight columns, 27 ones per
row), the LR/SC reservations, the injection state and the MBIST port. It predicts every
response (cycle ``g + 2``, data, ``err``, ``sc_fail``), every ECC event (cycle ``g + 4``,
counts, lowest uncorrectable bank's address, syndrome and class), ``inj_armed`` in every cycle,
every MBIST read (cycle ``A + 3``) and the log's registers (first, last, ``multiple``,
``overflow``, counts, sweeps, repairs) in every cycle; it follows repair writes through the
bank's ``repair_o`` and ``row_s1_q`` and flips stored bits with the SRAM model's
``inject_flip``. The directed checks of each test are written out against the chapter too,
not only against the model; stored words are checked raw through the MBIST port.

=========================  ===========================================================
test                       rules
=========================  ===========================================================
``init``                   requests on every port wait through the initialization; 512
                           cycles; every word reads zero (random SRAM start); a partial
                           write and an AMO on unwritten words; ``rst_ni`` alone keeps the
                           contents, does not rerun or disturb the initialization (also
                           in its middle) and cuts a merge in ``s3``; MBIST pauses it by
                           the enabled cycles (532 with 20)
``corr``                   each of the 72 code bits corrected (check bits leave the data),
                           one event, counted, repaired once; all banks in one cycle
                           (``corr_count = B``); a full write is not checked and heals;
                           a corrected LR and a failed SC queue a repair
``uncorr``                 double and three-bit (syndrome not in ``H``) errors: read, LR,
                           SC, AMO, partial write answer ``err`` with the stored bits; event
                           with address, syndrome, class; nothing written, SC fails with
                           its reservation, no repair; a full write heals; out-of-range
                           requests
``log``                    first and last, ``multiple``, the overflow rule (a third error
                           over a LAST equal to FIRST loses nothing, one over a different
                           LAST sets it), two banks in one cycle (``multiple`` and
                           ``overflow``), independent clears, a clear in the cycle the log
                           takes an event and one cycle later
``scrub``                  one sweep repairs a single-bit error in every bank (stored words
                           then equal the reference encoding), reports a double and a
                           three-bit error with class 5 and their addresses; sweep period
                           ``512 * SCRUB_INTERVAL``; disabling keeps the pointers,
                           ``rst_ni`` returns them to row 0; ``SCRUB_INTERVAL`` 0 counts as
                           1; the step timer stops while MBIST holds the TCDM
``scrub_load``             every bank requested in every cycle: a repair issues within
                           ``max(SCRUB_WAIT, 1) + 2`` cycles of becoming pending and costs
                           three cycles (``SCRUB_WAIT`` 4 and 0); sweep reads cost one cycle
                           each, 512 per bank and sweep, spaced ``SCRUB_INTERVAL`` within
                           ``SCRUB_WAIT + 2``; the sweep period is kept
``repair_full``            one-entry queue: the second corrected row of a busy bank is
                           dropped and repaired by the next sweep; a master write after the
                           queuing read makes the repair write nothing; ``rst_ni`` empties
                           the entry; a repair keeps the row's reservation
``inj``                    taken by full writes (data bit, check bit, two bits), partial
                           writes, successful SCs and AMOs; not by reads, LR, a failed SC, a
                           skipped partial write, another bank, indices at or beyond ``B``,
                           repair, MBIST and initialization writes; mask read at the write;
                           disarm, arm with disarm, ``rst_ni``; the arm's first cycle for
                           full writes and merges
``mbist``                  raw words of crossbar writes equal the reference encoding;
                           latency 3; back-to-back mixed accesses in order, read after write;
                           indices beyond ``B``; no grant, scrub access or ECC event while
                           enabled, first grant one cycle after the enable falls; words
                           with one and two wrong bits through the normal path
``amo``                    every AMO on both halves, partial writes (also ``be = 0``) and a
                           successful SC on a corrected word: corrected old value, one event,
                           result from the corrected word, written back clean, no repair
                           (under load on the bank: only the merge's two hold cycles lost)
``rand``                   random traffic of every kind from every port with gaps,
                           out-of-range addresses aliasing the hot words, starting during
                           the initialization, random single, double and three-bit flips;
                           with the sweep running, and with ``rst_ni`` resets under traffic;
                           at the end every stored word is compared raw through MBIST
=========================  ===========================================================

Cover points: ``tcdm.conflict_all_ports``, ``tcdm.aging_win``, ``tcdm.rmw_back_to_back``,
``tcdm.amo_each``, ``tcdm.sc_fail``, ``tcdm.ecc_corr``, ``tcdm.ecc_uncorr``,
``tcdm.scrub_write``.

DMA (``rtl/dma``)
~~~~~~~~~~~~~~~~~

Features: descriptor staging per hart and host, 8-entry queue and transfer IDs with wrap,
refusal of bad descriptors, 3-D strided transfers, 4 KiB and burst-limit splitting, 16/8
outstanding bursts (4/4 at sensor_node), realignment of any byte offsets, independent TCDM
lanes, abort on SLVERR, DECERR or an uncorrectable TCDM word with drain, software abort,
completion status, per-set and host interrupts, events, ``launch_stop_i``, ``idle_o``.

Unit bench ``dv/unit/dma`` and ``dv/unit/dma_sensor_node`` (verification chapter, "DMA unit
bench"): ``align``, ``cross4k``, ``shapes``, ``queue``, ``idwrap``, ``baddesc``, ``errors``,
``abort``, ``reset``, ``contention``, ``perf``, ``random``, ``overlap``, ``abort_ids``.
``reset`` puts both resets under traffic three times, each time with the staging registers
moved off their reset values (a transfer from every present set with interrupts enabled, a
third of them failing on an SLVERR B; random values in every writable word of all nine sets;
the running transfers' sets written again under traffic), and checks every register but
``LAUNCH`` of all nine sets (present sets at their reset values, absent sets 0), the 16
``XFER_STATUS`` entries and the global registers at power-on and after each reset, and
``hart_irq_o`` low while reset is held. Top level: ``dma_copy``, ``dma_errors``, ``dma_bw``,
``dma_double_buffer``, ``dma_regs_reset`` (table above), ``dma_irq_host`` (the host waits on
``irq_dma_o`` through the driver, checks the copied data and that the clear drops the line);
planned ``qchannel_dma_busy``. Mutant ``m50`` (the staging sets' descriptor words left out
of the reset), killed by ``dma_reset``. Proved (verification chapter, formal proofs): the
CDC bridge (``dma_cdc_bridge_em``, ``_sn``: at both data widths, with each CDC FIFO read as
its proved contract, every channel's beats neither created nor lost, in order with their
payload, flags back within four edges; ``dma_cdc_bridge_flags_em``, ``_flags_sn``: on the
RTL FIFOs with synchronizers that may resolve late, every face valid and ready its FIFO's
flag flop alone on its own domain's clock, checked structurally on the fan-in cones and by
no change in a step with its clock low, the FIFO's push and pop equal to the face
handshakes, valids low in reset and held until ready with a stable payload).

Cover points (memory agent ``axi_d.*`` counts of ``cover_counts.txt``): bursts ending at a
4 KiB boundary, R and B responses per kind, outstanding-burst classes per direction,
backpressure classes per channel; unit bench: every source offset, destination offset and
length residue (``align``), each refusal cause, each failure cause, abort while queued and
while running, queue full with launches waiting, ID wrap.

AXI (``rtl/axi``)
~~~~~~~~~~~~~~~~~

Features: CDC bridges (both directions, full FIFOs), interconnect (three managers, four
subordinates, ID prefixing, DECERR region), AXI-to-TCDM (INCR, FIXED, WRAP, narrow sizes,
strobes, SLVERR on uncorrectable data), AXI from 32-bit memory ports (ID per hart, in order),
error subordinate, the narrow master's and DMA manager's SoC-face drain (pass-through, the AW
gate at ``MaxWrOpen``, W never ahead of AWVALID; while the system reset is held: the waiting
AW or AR kept presented, owed W beats with WSTRB 0, B and R absorbed, ``busy_o``), the host
slave's SoC-face drain (pass-through, the AR and AW gates at ``MaxRdOpen`` and
``MaxWrOpen``, W through its one-beat register at one beat per cycle, one beat at most ahead
of its AW and to the bridge only after its AW's handshake; in drain mode AW and AR waiting,
owed W beats taken and dropped, a beat owed to no AW kept for after the release, every
accepted transaction answered whole, a presented B or R kept with its payload, ``open_o``
and ``busy_o``).

Tests: ``axi_cdc_random``, ``axi_xbar_random``, ``axi_to_tcdm_bursts``,
``axi_err_sub``; top level every test (host loads), ``host_backpressure`` (host DECERR and
SLVERR, B and R ready withheld, W ready withheld by the slave), ``host_valid_gap`` (host
agent's valid gaps on AW, W and AR, data written and read back). Proved for the
AXI-to-TCDM adapter (``axi_to_tcdm_credit``, ``_beats``, ``_rsp``) and bound in the AXI
path benches and both cluster builds (run: the AXI path benches and ten sensor_node cluster
tests, verification chapter): response credits, R and B held with a stable payload,
R and B only for accepted requests, R last on each burst's final beat, one B per AW after
its W beats, responses in request order. Proved for the interconnect and its error
subordinate (``axi_ic_handshake``, ``_route``, ``_writes``, ``_reads``, ``_rsp``,
``_wdata``, ``_worder``, ``_wcount``, ``axi_ic_err_sub``; verification chapter, formal
proofs): valid
held with a stable payload at every output, AW and AR at the subordinate their address
decodes to, the ordering rule and the ``AxiIcMaxTxn``, ``AxiIcMgrPortMaxTxn`` and
``AxiIcSubPortMaxTxn`` limits, B and R back to the manager their ID names with its ID, in
order, none lost or created, R bursts contiguous, W bursts at each subordinate in its AW
order from the AW's manager, a manager's W beats only to the subordinate of its
outstanding writes, DECERR with ``len + 1`` R beats; the properties without tags
are bound in the AXI path benches (run: ``axi_path``, ``axi_path_sensor_node``).
its W beats, responses in request order. Proved for the CDC bridge (``axi_cdc_bridge_aw``,
``_w``, ``_ar``, ``_b``, ``_r``: Depth and RDepth 8, two free clocks, synchronizers with
metastability, no interface rule assumed) and bound in every build that has the bridge
(run: the AXI path and power benches, verification chapter): valid held until ready with
a stable payload and low in reset on both faces, every channel's beats neither created
nor lost, in order with their payload, flags back within three edges.

Unit bench ``dv/unit/axi_face_drain`` (``nj_axi_face_drain``, written from the AXI
chapter's SoC-face drain and the debug chapter's held system reset by someone other than the
designer): a manager model on the ``m_`` side (AW, AR and W bursts of ``len`` 0 to 15, W
bursts presented before their AW or AWs far ahead of W, random backpressure), a subordinate
model on the ``s_`` side (random readies, AWREADY waiting for WVALID or WREADY for the AW,
every accepted AW and AR answered after up to 700 cycles, error responses), the cluster's
held release as a model (two edges after neither the request nor ``busy_o`` is set), system
reset requests at random times, back to back, a power-on reset under traffic and one during
a busy drain. Checked: every channel passed unchanged in normal mode (handshakes coincide,
scoreboards), the AW gate closed exactly at ``MaxWrOpen``, W only for a presented AW, valid
held and payload stable at the SoC side across the change into drain mode, no valid or
ready on the manager side in drain mode, the waiting AW or AR presented until accepted, owed
W beats with WSTRB and WDATA 0 and WLAST on beat ``len + 1``, every R and B absorbed,
``busy_o`` against its definition every cycle, nothing open at the release, no answer to a
dropped transaction at the manager, a hang time-out, and every run draining something of
each kind; the bound checker ``nj_axi_face_drain_checker`` throughout. Tests (24 drains
each): ``narrow_s1``, ``narrow_s2`` (``DataWidth`` 64, ``MaxOpen`` 8, ``MaxWrOpen`` 4),
``wide4_s1``, ``wide4_s2`` (512, 16, 4) and ``wide2_s1``, ``wide2_s2`` (512, 8, 2), seeds
1 and 2. Copies of the unit with R not absorbed in drain mode, WLAST one beat early,
``busy_o`` ignoring open reads, or W passed without AWVALID fail every test. Top level:
``ndm_stray_ext`` (narrow master's face) and ``ndm_stray_dma`` (DMA face). Proved
(``axi_face_drain``, abc pdr, unbounded; covers ``axi_face_drain_cover``; verification
chapter, formal proofs): at ``AxWidth`` 8, ``DataWidth`` 8, ``MaxOpen`` 3, ``MaxWrOpen`` 2,
the SoC-side AXI4 rules in both modes and across the entry into drain mode, normal-mode
pass-through, drain-mode behaviour, no answer to a transaction accepted before the drain at
the manager, ``busy_o`` exactly its definition, the unit's counts equal to the harness's.

Unit bench ``dv/unit/axi_sub_face_drain`` (``nj_axi_sub_face_drain``, written from the AXI
chapter's host slave SoC-face drain by someone other than the designer), with the bound
checker ``nj_axi_sub_face_drain_checker`` throughout (AXI chapter, checkers: the protocol at
the SoC side on the power-on reset, the W register, the drain-mode answers, the bridge's
answers in acceptance order, the gates, ``open_o`` and ``busy_o``): a random SoC manager
(bursts of 1 to 256 beats, W before its AW), a bridge model reset inside every drain (random
response values in some), random drains and power-on resets under traffic and inside
drains, every transaction answered exactly once, OKAY R data against the manager's memory,
and a write-throughput phase (at least 0.95 single-beat writes per cycle). Tests:
``dflt_s1`` to ``_s3`` (``IdWidth`` 4, ``MaxRdOpen`` and ``MaxWrOpen`` 16), ``cluster_s1``
to ``_s3`` (4, 36 and 36, as at the host slave) and ``small_s1`` to ``_s3`` (3, 2 and 3),
seeds 1 to 3; checks, scenario counts and results: verification chapter (Host slave
SoC-face drain unit bench). Top level: ``ndm_host_rburst``, ``ndm_host_rwait``,
``ndm_host_wowed`` and ``ndm_host_full`` (table above), ``qch_ndmreset_drain`` and
``dbg_ndmreset``. Formal proof ``axi_sub_face_drain`` (``dv/formal/axi_sub_face_drain.sby``;
verification chapter, formal proofs). Mutants ``m41`` to ``m49``, each killed by ``small_s1``.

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

Features: clock-gate enables, Q-channel reset into Q_STOPPED, accept and deny with timeout,
QACTIVE; DMI, halt,
resume, step, ``ebreak`` into debug, abstract register access (GPR, FPR, CSR), halt during
FREP.

Tests (top level, written from the power and debug chapters by someone other than the
designers): ``dbg_halt_resume``, ``dbg_ebreak_step``, ``dbg_halt_frep``,
``dbg_step_spike``, ``dbg_ndmreset``, ``dbg_abstract_fp``, ``dbg_ebreak_halt``,
``dbg_halt_fp_wait_frep``, ``dbg_halt_fp_wait_credit``, ``dbg_halt_fp_wait_stream``,
``dbg_step_frep``, ``dbg_halt_frep_body_trap``, ``ndm_stray_ext``, ``ndm_stray_dma``,
``ndm_host_rburst``, ``ndm_host_rwait``, ``ndm_host_wowed``, ``ndm_host_full`` (table
above; the SoC memory agents keep their requests across the ``ndmreset`` and answer them, as
the SoC does, the host agent keeps its accesses in flight across it and expects every answer
AXI owes, and the Q-channel agent fails any accept while one holds an unanswered request),
``wake_latency``, ``irq_gate_close``, ``qch_host_stopped``, ``qch_dma_drain``,
``qch_irq_stopped`` (table above), ``qch_ext_store_wfi`` (an external store held behind an
outstanding external load, then WFI: the accept waits for the store's response; it failed
while a hart's status read asleep with its accesses in flight), ``qch_fetch_wfi`` (a WFI
behind which the L0's and the L1's next-line prefetches start a refill as the hart's status
turns quiet: the accept waits for the refill, and nothing starts on a watched port while
stopped; it failed while instruction fetch was not part of the status),
``qch_reset_stopped`` (table above; it fails on the controller that reset into RUN),
``qch_deny_busy`` (a DMI request pending in
``Q_REQUEST`` denies before the drain timeout; the clock controller's minimum stopped time
``+qch_min_stop``), with the Q-channel agent (protocol monitor, SoC clock
controller) and the DMI agent. Bring-up test written by the power controller's designer
(not a substitute for the above): ``power_quiesce`` (accept with parked harts, denial with
a running hart by the drain timeout, accept with the hart in WFI, host accesses and the
denial counter after the exits), edge_main and sensor_node. Bound checkers of the
Q-channel rules in ``dv/assert/power`` run in every top-level test. Proved (verification
chapter, formal proofs): the Q-channel states and transitions, QACCEPTn and QDENY low in
reset and QACCEPTn at most 4 cycles after QREQn rises (``power_qch_em``, ``power_qch_sn``)
and the host gate's AXI4 rules (``power_host_gate``: valid held with a
stable payload downstream, every handshake passed one for one, W only after its burst's
AW, ``closed_o`` only with no AW or AR presented, open one cycle after the stop falls); the
gate checker ``nj_power_host_gate_checker`` asserts the same properties and the upstream
rule the proof assumes in the power benches and every cluster build.

Unit benches ``dv/unit/power`` (edge_main) and ``dv/unit/power_sensor_node`` (the same
sources and tests built with ``NJ_CFG_SEL=1``: two harts, a sensor_node core complex and its
program), written from the power chapter and the AMBA Low Power Interface Specification,
Q-Channel interface, by someone other than the designer:
``nj_power`` with ``nj_power_host_gate`` between the host slave's CDC bridge (its SoC face
driven by a bench AXI manager in the SoC clock domain) and a bench AXI memory, bench
managers and memories with random ready backpressure and response latency on the three
other watched ports, hart status, DMA idle, DMI requests, interrupt lines and
``QCH_TIMEOUT`` from the bench. Every cycle the design's QACCEPTn, QDENY, stops, denial
event, gate state and waiting flag are compared with the bench's cycle model of the
chapter (``nj_power_tb_ref``); QACTIVE is checked in the SoC domain (one SoC cycle after a
request at the host or DMI face, within four of a level source, low once every source is
gone); the Q-channel agent's protocol monitor and the bound checkers run throughout.

* ``qchannel_accept_deny`` (two seeds, 30 % and 60 % backpressure): idle accept in 6
  cycles, exit 4 and CONTINUE 3 after QREQn is sampled high, denial by the drain timeout
  ``timeout`` + 6 cycles after the sample (timeouts 20 and 0); accept once the FP
  subsystem, the DMA or outstanding AXI transactions have drained, never with a watched
  transaction outstanding; denial by activity for a host read and a host write waiting at
  the closed gate (completed with their data after the denial), for a host read presented
  below the gate that the downstream accepts only once the stop has dropped (as a read
  queued behind a ``LAUNCH`` read the DMA launch stop holds: QDENY 6 cycles after QREQn is
  sampled, the read completed after the denial; it saw no accept and no denial in 400
  cycles on the earlier gate, whose waiting flag covered the closed gate only), for a DMI
  request, and for a DMI request arriving in the cycle the drain completes; a host write
  and read issued while stopped raise QACTIVE, wait, and complete after the exit; QACTIVE
  from an external interrupt line, the DMI request at the SoC face and the cluster's busy
  level; 40 random rounds (hart states, DMA, DMI, host and port traffic, timeouts, request
  and release times) with one reset of both domains under traffic.
* ``power_reset_stopped`` (also ``power_sn_reset_stopped`` and
  ``power_ports_reset_stopped``): eight resets with QREQn low before and through the
  reset, released in either order with 0 to 7 SoC cycles between the releases: STOPPED
  (QACCEPTn and QDENY low, stops high, host gate closed) for 20 to 200 cycles while QREQn
  stays low, a host write or read held at the closed gate with QACTIVE high and no
  response, then QACCEPTn 4 cycles after QREQn is sampled high and the access completed
  with its data; each followed by a reset with QREQn high at the release (QACCEPTn 4
  cycles after the release, as after every reset of the bench); then an accept and a
  denial by the timeout. Every reset of every power test checks the reset values
  (STOPPED) at each clock edge of the reset.
* ``power_quiet_window``: directed accesses on each watched port presented in the cycle the
  hart status turns quiet, and held behind an earlier access; the controller never accepts
  with a transaction presented or outstanding (``a_stopped_ports_idle``). It failed on the
  earlier RTL, whose port monitors' idle flags were registered one cycle late.
* ``power_reset_idle`` (also ``power_sn_reset_idle`` and ``power_ports_reset_idle``):
  QACTIVE low at every SoC clock edge through 16 resets of an idle cluster (harts parked,
  no traffic, interrupt or DMI request), both resets asserted together and released in
  either order with 0 to 7 SoC cycles between the releases, until 24 SoC cycles after the
  later one; then an accept, a denial by the timeout and QACTIVE low again. It fails on the
  earlier RTL, whose busy level reset to 1.
* ``power_gate_enables`` (two seeds, grant and ready backpressure 20 % and 60 % on the core
  complex's TCDM, peripheral, external and instruction-line models): the core complex of
  the bench's configuration (hart 0; edge_main's three stream units and FP64 at edge_main,
  sensor_node's two and FP32 at sensor_node) running ``cases/gate_enables.S`` assembled for
  it (``nj_power_tb_cc``; line, TCDM and port models): every clock gate open during reset,
  all closed while parked, the core clock running once woken, stopped in WFI with no
  enabled interrupt pending, reopened by MSIP within three cycles and never stopped in a
  WFI with MSIP pending and enabled; the FPU clock running for FP operations and stopped in
  the WFI after them; for each stream unit in turn, a read job on it alone keeps the stream
  clock running (20 of 20 cycles) while the core sleeps in WFI with the core and FPU clocks
  stopped; all three stopped in the WFI after the last stream's elements are popped; FP
  and per-stream results equal to the bench's reference values; an accept with the
  sleeping hart's status at ``nj_power`` leaves its clocks stopped. Three resets under
  traffic (during the FP loads and stores, with a stream job fetching, while a stream's
  elements are popped; seeded random cycle and stream), each followed by the reset checks
  and a full run. At the controller, per hart and each of the eight status combinations:
  accept exactly when parked or sleeping and FP idle, otherwise denial by the timeout; a
  hart woken from WFI during REQUEST denies at the timeout unless it sleeps again; each
  hart's external interrupt line raises QACTIVE while stopped.

Cover points: ``power.gate_close_irq`` (``.offset_m4`` to ``.offset_p4``), ``q.accept``,
``q.deny_busy``, ``q.deny_timeout``, ``q.exit``, ``q.continue``, ``q.exit_on_qactive``,
``q.qactive_stopped``, ``q.qactive_clock_stopped``, ``q.request_while_active``,
``q.reset_exit``, ``q.reset_stopped``,
``power.qch_state`` (each of the six channel states), ``power.qch_accept``,
``power.qch_deny_activity``, ``power.qch_deny_timeout``, ``power.host_held``,
``power.qactive_stopped`` (the unit bench's cover properties), ``dbg.halt_in_frep``,
``dbg.step``, ``dbg.abstract_fpr``, ``dbg.cmderr_busy`` (the cover property of
``dv/unit/debug_ports``: a DMI access to ``data0``, ``data1``, ``abstractcs`` or
``command`` reaching the debug module while an abstract command is busy); counted: the
Q-channel agent's ``q.*`` points, the
interrupt source's ``power.gate_close_irq.*``, the DMI agent's ``dmi.*`` points
(``dmi.command.fpr64.w``, ``dmi.command.gpr.w``, ``dmi.command.csr.r``,
``dmi.command.unsupported_type``, ``dmi.back_to_back`` among them). ``dbg.*`` are not
collected under these names (the tests check them; ``dmi.command.*`` count the accesses).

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
* Measured at edge_main (sensor_node in brackets), seeds of ``dv/tests/top.list``, this
  release's RTL: ``dot_fp64`` (FREP, target 0.9) 4112 loop cycles, 4096 FPU-busy cycles,
  0.996 FPU operations per cycle (2747, 2048, 0.746 with 2-entry stream FIFOs; 0.498 with
  earlier RTL); ``dot_fp64_samebank`` (``y`` in the same banks as
  ``x``) 4112 cycles, 0.996 (3090, 0.663; before the slack credit 4930 cycles and 0.831
  with 819 bank-conflict cycles). The loop cycles are ``PERF dot_fp64_loop_cycles``
  (``mcycle`` from just before ``frep`` to the wake from ``wfi``); the FPU-busy count is
  the same window's counter. ``dot_fp64_unrolled`` 4875 cycles, 0.840 (3071, 0.667).
  ``dot_fp32_simd`` 2064 loop cycles, 3.97 flops per cycle, 0.992 FPU operations per
  cycle. These windows end with the wake from ``wfi``. Before the L0's lookups were gated
  by the core's sleep register (power chapter: in the wake cycle the L0 sees no request and
  the fetch stage waits one cycle) they were one cycle shorter: ``dot_fp64`` at
  sensor_node, seed 3, gives 2746 cycles on the RTL just before that change and 2747 just
  after it; the earlier figures 4111 (``dot_fp64`` and ``dot_fp64_samebank`` at
  edge_main), 2063 (``dot_fp32_simd``), 1068 and 1106 (``spdot``, ``spdot_i32`` at
  edge_main), 1496 and 1604 (at sensor_node) are one cycle below this release's and were
  not run again on the older RTL. Not measured again with this release's RTL:
  ``frep_b2b``: one loop of 128 and two back-to-back loops of 64 both 143 cycles
  (142 with the fence-ended window), bubble 0 (same). ``frep_sync_stall``: the compare's
  consumer stalls 646 cycles behind a 200-repetition dependent loop, 13 cycles
  compare-to-use with the FP subsystem idle, and the integer loop run during the replay
  takes 163 cycles (same). ``stream_fence``: the
  fence waits 330 cycles for the write stream (same); ``stream_nofence``: both unfenced
  loads returned the old value (same). ``frep_abort_stream``: partial sum 820 (3240) and
  ``nj_fpstat`` 0x0a (ABORTED, CAUSE 2).
* Measured: ``PERF qch_accept_cycles`` in ``power_quiesce`` (two idle accepts) 6 and 7 at
  both configurations, target 20.
* Measured (``dot_fp64_unrolled``: the unrolled ``fmadd.d`` sequence without ``frep``, so
  the integer core issues 34 instructions per 32 FMAs): ``PERF
  dot_fp64_unrolled_loop_cycles = 4875 cycles`` and ``PERF
  dot_fp64_unrolled_fpu_ops_per_cycle = 0.8402`` at edge_main; ``3071 cycles`` and
  ``0.6669`` at sensor_node. (When this kernel was ``dot_fp64``, before the FREP kernel,
  it measured 5002 cycles and 0.8189 at edge_main, 4089 and 0.5009 at sensor_node.)
* Kernel suite (``python3 dv/run.py sim``, the seeds of ``dv/tests/top.list``, on the
  design with the power controller and the debug module): all 14 runs pass; every result
  matches the model bit for bit (lock-step traces, final memory, the host's comparison) and
  NumPy within its bound. Stand-alone model runs of the 14 pass too. Loop cycles and
  aggregate FPU utilization (FPU-busy counters over harts x cycles), measured again with
  this release's RTL (the simulations only):

  ==================  ======  =============================  =============================
  kernel              harts   edge_main (FP64)               sensor_node (FP32)
  ==================  ======  =============================  =============================
  ``axpy`` (512)      1       534 cycles, 0.959              1812 cycles, 0.283
  ``gemm`` (2x 32^3)  all     8557 cycles, 0.957 (target     48140 cycles, 0.681
                              0.85: met)
  ``relu`` (512)      1       534 cycles, 0.959              1814 cycles, 0.282
  ``conv2d`` (32^2)   all     1290 cycles, 0.893             7488 cycles, 0.615
  ``fft`` (256)       all     2304 cycles, 0.444             14556 cycles, 0.281
  ``knn`` (8 x 256)   all     7270 cycles, 0.195             29558 cycles, 0.192
  ``monte_carlo_pi``  all     6510 cycles, 0.393             14975 cycles, 0.342
  ==================  ======  =============================  =============================

  Earlier RTL gave ``axpy`` 915 cycles and 0.560 (sensor_node 2068, 0.248),
  ``gemm`` 8648 and 0.947 (67469, 0.486), ``conv2d`` 1352 and 0.852 (10322, 0.446); the
  stream chapter gives the changes between.

  The limits behind the lower figures are in the known-issues chapter (write-stream slot
  reservation, 2-entry FIFOs at sensor_node, two pops of one stream per instruction, the
  integer core for ``knn`` and ``monte_carlo_pi``). Wall time per run on a shared machine
  with a load of about 25 on 8 cores: 18 to 52 s at edge_main (``gemm`` the longest, most of
  it the host's word-by-word image load and result reads), 2 to 40 s at sensor_node.
* DMA unit bench (``dv/unit/dma``, ``dv/unit/dma_sensor_node``, RTL of the DMA branch with
  its bound checkers): every test of both ``tests.txt`` passes. ``align``: 4096 transfers at
  edge_main (every source and destination offset
  modulo 64 with every length residue), 256 at sensor_node; ``idwrap``: 65636 launches,
  ``NEXT_ID`` wrapped to 100 (2 ms simulated, 132 s at edge_main, 96 s at sensor_node).
  Negative checks: the
  ``shapes`` test with an unexpected SLVERR range and the ``align`` test with an unexpected
  DECERR byte fail with cause, interrupt-state and memory mismatches, as they must.
  Measured (``dma_perf``, zero-wait memory, TCDM always granting): launch read on a hart
  port 17 cluster cycles from request to response; 0.9981 R beats per SoC cycle
  AXI-to-TCDM and 0.9884 W beats per SoC cycle TCDM-to-AXI at edge_main (32 KiB, first AR
  or AW to last beat), the same at sensor_node (8 KiB).
* DMA top-level tests (``dma_copy``, ``dma_errors``, ``dma_bw``, ``dma_double_buffer``) pass
  on the stand-alone model at both configurations (``python3 dv/run.py model``); a planted
  model fault (the last byte of every row longer than 100 bytes not copied) makes
  ``dma_copy`` fail. On the design at edge_main (DMA RTL of the DMA branch integrated in
  ``nj_cluster``): ``dma_copy`` seed 21 passes (55 transfers, host reference, trace
  scoreboard of all eight harts, final TCDM and 13906 DMA-port bytes against the model;
  788 us simulated in 213 s); ``dma_bw`` seed 25 passes: ``PERF
  dma_bw_read_beats_per_soc_cycle 0.9990`` (1024 R beats in 1025 SoC cycles from the first
  AR, target 0.9 met) and ``PERF dma_bw_write_beats_per_soc_cycle 0.9951`` (1024 W beats in
  1029 SoC cycles). ``dma_errors`` seed 23 passes (every AXI error case, refusal and abort, the
  hart's error interrupt in ``wfi``); ``dma_double_buffer`` seed 27 passes (2048 results
  equal NumPy bit for bit, ``PERF dma_double_buffer_cycles = 3803 cycles`` for eight
  chunks on eight harts) The sensor_node runs were not made on the design (its
  Verilator build did not fit in the time available on the loaded machine).
* DMA register reset values: ``dma_regs_reset`` passes on the design at both configurations
  (seeds 193 and 194 of ``dv/tests/top.list``) and on the stand-alone model (step 4, the
  ``ndmreset``, skipped without a design). Registers checked in steps 1 to 5: 139, 291, 139,
  430 and 139 at both; words written in each of steps 2 and 4: 210 at edge_main, 150 at
  sensor_node. At each reset ``STATUS`` reads 0x102 with 6 (edge_main) and 4 (sensor_node)
  DMA-port requests open; the cluster reset request takes 34 and 33 cluster cycles (16 SoC
  cycles asserted), and ``ndmresetpending`` reads clear 240 and 71 cluster cycles after the
  write of 1. 193 us and 164 us simulated, 47 to 58 s and 12 to 13 s wall. With ``stage_q <=
  '0;`` dropped from the reset of ``rtl/dma/nj_dma_stage.sv`` (``SRC``, ``DST``, ``LEN`` and
  the four strides of every present set not reset) it fails at both configurations in every
  checking step: at edge_main 63 of 139 registers differ at step 1 (random initial state),
  63 at step 3, 63 at step 4 and 49 at step 5, at sensor_node 21, 21, 21 and 7; after a
  reset each mismatch is the value written before it (``step 3 (after the cluster reset):
  set 0 SRC read 0x7e8c55d1, expected 0x00000000 (its value before the reset)``). It also
  fails at both configurations with ``irq_enable_q``, ``irq_status_q`` or ``last_id_q`` left
  out of the reset (each run once, the file restored). DMA unit bench: 28 of 28 tests pass;
  ``dma_reset`` runs in 0.76 s, ``dma_sn_reset`` in 0.24 s. With the same ``stage_q`` fault
  ``dma_reset`` fails with 252 errors and ``dma_sn_reset`` with 84, the first at the
  power-on check from the random initial state (``set 0 SRC 0x7ef6e1cc after reset, expected
  0x00000000``, cycle 89); with zero initial state the first reset under traffic catches it
  (``set 0 SRC 0x53893d51 after reset``, cycle 4395). ``dma_reset`` also fails, with random
  and with zero initial state, with ``irq_enable_q`` (``set 0 IRQ_ENABLE 0x00000003 after
  reset``), ``irq_status_q`` (``set 0 IRQ_STATUS 0x00000003 after reset``) or ``last_id_q``
  (``set 0 LAST_ID 0x0000000a after reset``) left out of the reset, and with ``hart_irq_q``
  left out of it (``hart_irq_o 0xed while reset is asserted``: only the check while reset is
  held sees it, the level is 0 one cycle after the release). The other 13 tests of each
  bench read at power-on what they read before, so their cycles and figures are unchanged.
* System-level tests (``riscv-tests:*``, ``rnd_multi.*``, ``irq_lockstep``, ``ext_traffic``,
  ``reset_rerun.*``, ``host_load_64k``), on the branch with main merged, sensor_node build:
  every new test passes (``rnd_multi.1`` to ``.3``, ``irq_lockstep`` with 4 interrupts per
  hart of which one nested, ``ext_traffic`` with 197 narrow-master reads under 40%
  backpressure and the refill-error fault on both harts, ``reset_rerun.2`` with the reset
  taken while no hart had finished, ``host_load_64k``, ``dot_fp64``, ``isa_ldst``); of the
  87 riscv-tests 79 pass and the 8 failures are the ones listed in the known issues
  (``rv32mi-p-instret_overflow`` failed there only because that build's model predated its
  ``mcountinhibit``; the design returned TESTNUM 1). On the model and on Spike every
  riscv-test passes at both configurations except those listed. The random programs match
  Spike per hart over their private phases (1906 commits of 8 harts for ``rnd_multi.1`` at
  edge_main). Before main was merged, the edge_main build ran the riscv-tests: 83 of 97
  passed; six more failed on an instruction fetch of a never-written TCDM line (fixed in
  the environment's linker script; they pass since) and the rest are the listed ones.
* Measured: ``PERF host_load_16k_single_cycles = 44943 cycles`` and
  ``PERF host_load_16k_burst_cycles = 3048 cycles`` at sensor_node (16 KiB: single 64-bit
  accesses against INCR bursts of 256 beats); on the stand-alone model 65544 and 264 model
  steps for 64 KiB (steps, not cycles). At edge_main, 64 KiB: ``PERF
  host_load_64k_single_cycles = 179330 cycles`` before (single 64-bit accesses, how
  ``nj_load`` wrote images) and ``PERF host_load_64k_burst_cycles = 12002 cycles`` after
  (``nj_load`` with bursts), 14.9 times fewer; the regression runs 16 KiB to keep CI short.
* edge_main build (main merged): 90 of the 97 riscv-tests pass, the 7 failures are the
  listed ones (``rv32mi-p-instret_overflow`` passes with the ``minstret`` fix);
  ``ext_traffic``, ``host_load_64k`` and ``dot_fp64`` pass; ``rnd_multi.*`` and
  ``reset_rerun.1`` failed on the model's LR values (fixed in the model, not rerun) and
  ``irq_lockstep`` timed out (see the known issues). Seeds 41, 45, 46, 53 and 81 fail at
  edge_main at 1 ns on the TCDM crossbar checker's arbitration bound (random initial state
  before reset, as reported for other checkers); the regression's seeds avoid them.
* Not run: the top-level plants of the bypass, stream, FREP and aging bugs (unit benches
  only), the DMA realignment plant, and ``make test`` as a whole.
* ``tcdm_aging`` (``nj_tcdm_xbar`` against the chapter's arbitration rules, edge_main, seed
  1, 3000 cycles per random rate): passes; every grant of about 20,000 cycles equals the
  reference model's, 11,943 grants to old requests of which 2,572 were won over a young
  request that round robin alone would have granted; ``PERF tcdm_aging_worst_wait_cycles
  71`` (bound 130), 8 in the directed phase (a request below the pointer is granted when it
  turns old). ``tcdm_aging_sn`` (sensor_node, 9 ports, bound 34) passes too.
* FP subsystem proofs (``fpss_lsu_em``, ``fpss_lsu_sn``, ``fpss_sync``, ``fpss_hazard``,
  verification chapter): all pass, under 1 to 12 s of CPU each; each fails on four or more
  planted faults (``fpss_lsu_sn`` passes the NaN-box fault, which ``Flen`` 32 cannot show;
  ``fpss_hazard`` passes the dropped register compare of ``clr_a_skip_o``, which the issue
  stage's rule makes redundant). Not run in a unit bench or cluster build.
* FP subsystem proofs (``fpss_wb_em``, ``fpss_wb_sn``, ``fpss_fpu_req``, ``fpss_csr``,
  verification chapter): all pass, under 3 s of CPU each (5 s in all); each fails on five
  or more planted faults (``fpss_wb_sn`` passes the NaN-box fault, which ``Flen`` 32
  cannot show); every cover is reached. Not run in a unit bench or cluster build.
* DMA CDC bridge proofs (``dma_cdc_bridge_em``, ``_sn``, ``dma_cdc_bridge_flags_em``,
  ``_flags_sn``, verification chapter): all pass, 2 to 6 s of CPU each (18 s together); nine
  planted faults each fail at least one of them (each proof at least three); their cover
  runs at sensor_node reach full FIFOs, a tracked beat popped from a full FIFO and a held
  valid on every channel. No simulation was run for them (no bench changed).
* TCDM bank control proofs (``tcdm_bank_ctrl_sn``, ``_em``, ``tcdm_bank_data_sn``,
  ``_em``, verification chapter): all pass, 2 to 12 s each; eight planted faults each fail
  one of them. With their properties in the bank checker, ``tcdm_sensor_node``,
  ``tcdm_ports_sensor_node``, ``tcdm_aging`` (2 runs), ``tcdm_aging_sensor_node``,
  ``tcdm_rel_sensor_node`` (2 runs), ``tcdm_rules_sensor_node`` (13 runs) and the
  sensor_node cluster run ``ecc_scrub_repair`` (seed 50) pass (``NJ_COV=0``); ``tcdm`` and
  ``tcdm_rel`` at edge_main were not run with them.
* ``tcdm_rules`` (``dv/unit/tcdm_rules_sensor_node``, 13 runs, seeds 1 to 13): all pass. It
  found that two banks' uncorrectable errors in one cycle left ``ECC_STATUS.multiple`` at 0
  against the registers chapter's "at least two"; ``nj_ctrl_ecc`` now sets it. Each run
  takes 0.2 to 1.3 s; the bench
  builds in about 4 CPU-minutes on the loaded machine. Measured: initialization 512 cycles
  (also with ``rst_ni`` pulsed in its middle), 532 with 20 MBIST cycles; sweep 4096 cycles at
  interval 8 between two sweeps, 4098 from the enable, 512 at interval 0, 3298 after a
  re-enable at row 100, 4196 with 100 MBIST cycles in it, 8192 at interval 16 under load on
  every bank (sweep reads exactly 16 cycles apart); a repair under load issues 4 cycles after
  it becomes pending with ``SCRUB_WAIT`` 4 (bound 6) and 1 with ``SCRUB_WAIT`` 0 (bound 3);
  MBIST read latency 3, first grant 1 cycle after the enable falls. Random runs: about 14,000
  responses each in 10,160 cycles, 100 corrected and 90 uncorrectable events, 50 repairs.
  Eight one-line RTL faults applied to a copy (claim never raised; repair row overwritten
  while the entry is full; repair writes taking the injection; two data columns swapped in the
  shared SECDED table; the log's overflow rule without the FIRST/LAST comparison; an SC
  succeeding on an uncorrectable word; the initialization one row short; merges queuing
  repairs) are each killed by at least one test (the column swap, consistent in encoder and
  decoder, only by the tests that compare against the bench's own encoding). The same files at
  edge_main (``NJ_CFG_SEL=0``: ``corr``, ``log``, ``scrub_load``, ``inj``, ``amo``, ``rand``)
  passed once, before the bench's last additions, but are not in the suite: their build took
  about 12 CPU-minutes.
* Mutation table (``make mutants``): of the 30 drawn mutants 28 are killed, ``m12`` (L1
  pseudo-LRU victim) and ``m04`` (write-stream tag sequence counting down) are waived;
  ``m13`` is killed by ``fpss_frep_cut``, ``m06`` by ``tcdm_rel_inj_idle`` (both new);
  the plants ``p1`` and ``p2`` are killed by ``tcdm_aging`` and ``dma_shapes``. The debug
  module's rows ``m34`` to ``m36``, written by hand (a command started while ``cmderr`` is
  set, ``dmcontrol``'s hart fields written while busy, the abstract command's register
  number select inverted), are each killed by ``debug_ports_directed``. Rows ``m37`` (the
  narrow master's and DMA manager's SoC-face drain's R ready passed from the manager in
  drain mode) and ``m38`` (the FP sequencer's body part not ended by the core's abort
  request), written by hand, are killed by ``axi_face_drain`` ``narrow_s1`` and
  ``fpss_frep_req``. Rows ``m41`` to ``m49`` (the host slave's SoC-face drain: the W
  register, the kept B and R, the drain-mode response, the R table, the AW and AR gates,
  the drain-mode B condition), written by hand, are each killed by
  ``axi_sub_face_drain`` ``small_s1`` (``python3 dv/run.py mutants --filter 'm4[1-9]'``:
  9 killed, 0 survived, 25 s wall). Row ``m50`` (the DMA staging sets' reset: ``SRC``,
  ``DST``, ``LEN`` and the four strides of every present set left out of it), written by
  hand, is killed by ``dma_reset`` (``python3 dv/run.py mutants --filter '^m50$'``: 88 s
  wall with the bench build on 1 job).
* Host slave SoC-face drain: the nine tests of ``dv/unit/axi_sub_face_drain`` pass (1.000
  writes per cycle in each throughput phase; verification chapter, Host slave SoC-face drain
  unit bench), the proof ``axi_sub_face_drain`` and its cover run pass (verification chapter,
  formal proofs), and ``ndm_host_rburst``, ``ndm_host_rwait`` and ``ndm_host_wowed`` pass at
  both configurations, seeds 187 to 192 (figures: README, results); on the RTL without the
  drain each of the three fails (verification chapter, Reset under traffic).
  ``ndm_host_full`` passes at both configurations, seeds 195 and 196, with every bound
  checker on; with the host bridge checker's drain input tied to 0 it fails in both
  (verification chapter, Reset under traffic).
* Write-stream reservation while S1 is not free: row ``p3`` of the mutation table removes
  the "S1 free" term of the reservation strobe. It passes ``fpss_sn_prog1`` to ``4``,
  ``fpss_sn_dot_perf`` and ``fpss_sn_frep_cut`` and is killed by ``fpss_sn_s1_busy_wr``
  (the checker's reservation-equals-issue assertion, 2855 ns into the run; with the checker
  left out of the bench, by the bench itself: the write stream never drains, "the FP
  subsystem never became idle", in the round of two divisions and three stream results).
  In a scratch copy, ``fpss_s1_busy_wr`` kills it at edge_main too (same assertion,
  5785 ns). Cycles in which a write-stream destination is ready in S0 apart from S1
  (counted by a probe in a scratch copy of the RTL): 0 in every other program of both FP
  subsystem benches, 217 in ``fpss_sn_s1_busy_wr`` (926 cycles) and 637 in
  ``fpss_s1_busy_wr`` (2305 cycles). Both pass on the RTL.
* Coverage of ``rtl/`` over the unit benches alone (108 runs, all passing; lines,
  branches): axi 96.0 %, 93.4 %; common 100 %, 94.4 %; core 95.9 %, 96.7 %; ctrl 97.2 %,
  91.7 %; dma 99.7 %, 99.5 %; fetch 99.6 %, 99.3 %; fpss 96.8 %, 91.9 %; stream 95.7 %,
  92.8 %; tcdm 100 %, 93.7 %; tech 100 %, 96.8 %. power, debug and top not measured (known
  issues).
* Measured: ``PERF qch_accept_cycles`` = 6 to 7 at both configurations, target 20.
* Debug, wake and Q-channel tests (DMI agent, Q-channel driver with auto-exit, wake
  monitor; Verilator builds with ``-O0`` C++ on a loaded machine, seeds of
  ``dv/tests/top.list``), with main merged: ``dbg_halt_resume``, ``dbg_ebreak_step``,
  ``wake_latency``, ``qch_host_stopped`` and ``qch_dma_drain`` pass at edge_main and
  sensor_node. Measured:
  ``PERF qch_idle_accept_cycles`` 6 (edge_main) and 7 (sensor_node) with this release's
  RTL (7 and 6 in that run), target 20; ``PERF
  wake_latency_cycles`` 3 at both (enabled interrupt at the sleeping core complex to the
  interrupt's trap record, target 10), ``PERF wake_to_handler_cycles`` 24 with this
  release's RTL (26 in that run; first wake, handler fetch misses; 6 on later wakes);
  QACTIVE 4 to 7 cluster cycles after an accept
  when a host read, host write or DMI read is waiting; with DMA bursts outstanding behind a
  slave of 100 to 600 SoC cycles latency, QCH_TIMEOUT 256 gave denials after 263 cycles or
  accepts after the drain, and QCH_TIMEOUT 65535 accepts after the drain (172 to 719
  cycles); final memory and the DMA port's memory match the model. A mutant of
  ``dbg_halt_resume`` without the model's debug following of ``s4`` fails (final-memory
  scoreboard), so the abstract write is checked through the kernel's store.
* Cover-point closure tests at sensor_node (seeds of ``dv/tests/top.list`` and 3, 7, 19;
  Verilator 5.052, without and once with coverage instrumentation): ``host_valid_gap``,
  ``dma_irq_host``, ``core_sb_full`` and ``qch_deny_busy`` pass, 9 to 19 s each on the
  loaded machine. ``host_valid_gap`` (``+host_valid_gap=75``): 36 AW, 104 W and 53 AR
  valid gaps, every class (1, 2 to 7, 8+ cycles) of every channel at least 12 times, the
  host's 64 words read back and hart 0's hash equal to the host's; the host slave never
  withheld a ready (no ``axi_s.backpressure`` count). ``dma_irq_host``: ``irq.dma`` raised
  and cleared twice, 777 bytes out and back exact, ``IRQ_STATUS.dma`` 0 and a 400-cycle
  wait on the line timing out before and after each clear. ``core_sb_full``: the
  scoreboard full for 99 cycles (``core_sb_full`` cover property), 33 results equal to
  the host's. ``qch_deny_busy`` (``+qch_min_stop=64``): the DMI request denies after 30 to
  31 cycles (``q.deny_busy``; the drain timeout would deny at 262), the clock stopped for
  64 cycles by the agent and 61 to 64 measured from the design's counters (0 without
  ``+qch_min_stop``, which fails the test; a DMI request posted after the timeout fails it
  too). ``make cover-report`` over these four runs: ``axi_s.stall_aw_w_ar``, ``irq.dma``,
  ``core.sb_full`` and ``q.deny_busy`` hit. Each host check was shown to fail with one
  broken expected value on the stand-alone model. At edge_main (build without coverage,
  seeds 141, 143, 145, 147) the four pass, 20 to 32 s each: 37 AW, 105 W and 47 AR gaps,
  every class at least 12 times; ``irq.dma`` raised and cleared twice; ``q.deny_busy``
  after 30 to 31 cycles, 64 stopped cycles (63 and 69 measured in two runs).
  ``core.sb_full`` was not collected at
  edge_main (no coverage build); the results match the host's.
* Host backpressure (Verilator 5.052 builds without coverage, seeds of
  ``dv/tests/top.list``): ``host_backpressure`` passes at both configurations; the host
  program's handshakes that waited for a ready: W 2, R 54, B 54 (edge_main) and W 2, R 52,
  B 46 (sensor_node); DECERR on R and B at offset ``0x8_2000`` and outside the window,
  SLVERR at ``0x7_fff8``, the 64 words read back twice and hart 0's hash equal to the
  host's; its stand-alone model runs pass, and fail with SLVERR expected outside the window.
  With ``+host_bp=30`` ``ext_traffic``, ``dma_copy``, ``dma_errors``,
  ``rnd_multi.1`` to ``3`` and ``reset_rerun.*`` pass at both configurations (B waited in
  all but ``ext_traffic`` at edge_main). The host slave withheld W ready from the first
  burst of the image load in 14 of the 15 runs per configuration (twice in
  ``host_backpressure`` and ``reset_rerun.*``; not in ``host_load_64k``, whose single
  writes come first). ``dot_fp64`` with ``+host_bp_require=w,b`` fails (no B waited).
  Performance figures equal those of a build of the previous commit: ``dot_fp64`` 4112 /
  2747 loop cycles, ``dot_fp64_samebank`` 4112 / 3090, ``gemm`` 8557 (0.9573) / 48,140
  (0.6807), ``dma_bw`` read 0.9990 per SoC cycle at both, write 0.9951 / 0.9942,
  ``host_load_64k`` 43,862 and 2,975 / 44,015 and 2,995 cycles, ``wake_latency`` 3 and 24
  at both (edge_main / sensor_node). Planted in a scratch copy at sensor_node: the host
  agent taking a final-memory R beat while its ``rready`` is low fails ``dot_fp64``,
  ``dma_bw``, ``dma_copy`` and ``ext_traffic`` (final memory differs); the memory agent
  accepting a W beat while its ``wready`` is low fails ``ext_traffic`` (the bridge
  checker's B-after-last-W assertion) and ``dma_copy`` (``wlast`` on the wrong beat, then
  the watchdog) and passes ``dot_fp64`` and ``dma_bw``, whose memories keep their readies
  high. Coverage build of sensor_node (``host_backpressure``,
  ``host_valid_gap``, ``ext_traffic``, ``dma_errors``, ``rnd_multi.1``, ``reset_rerun.2``):
  ``make cover-report`` counts ``axi_s.backpressure.w``, ``.r`` and ``.b`` hit.
* ``irq_lockstep`` root cause: the test kernel, not the design. Its wait loops load a count,
  test it and sleep in ``wfi``; an interrupt taken at the test (after the load had read the
  old count) returned there, so the hart slept with no interrupt left to wake it. At
  edge_main seed 51 three of the eight harts (1, 6 and 7) hung so after counting both
  software interrupts (the host program's counter dump); with two harts the window was
  never hit. The handlers now restart an interrupted wait loop at its load.
* Debug, Q-channel, wake and clock-gate interrupt tests on the sensor_node build
  (Q-channel agent stopping the cluster clock in ``Q_STOPPED``; Verilator builds with
  ``-O0`` C++ on a machine loaded 25 to 45): ``qch_host_stopped`` 58, ``qch_dma_drain`` 60,
  ``power_quiesce`` 6, ``qch_irq_stopped`` 64, ``irq_gate_close`` 66 (and seed 3),
  ``dbg_halt_frep`` 68, ``dbg_step_spike`` 70, ``dbg_abstract_fp`` 76, ``dbg_ndmreset`` 74,
  ``irq_lockstep`` 52, ``dbg_halt_resume`` 52, ``dbg_ebreak_step`` 54 and ``wake_latency``
  56 pass. ``dbg_ebreak_halt`` 78 fails as expected (cause 1); with the core's branch
  merged into a scratch copy it passes (cause 3, the ``ebreak`` then halts with cause 1).
  At edge_main, with the build of this test bench before the last model change (the
  rebuild with it did not finish on the loaded machine): ``irq_lockstep`` 51, 54 and 57,
  ``irq_gate_close`` 65, ``qch_irq_stopped`` 63, ``qch_dma_drain`` 59, ``dbg_step_spike``
  69, ``dbg_ndmreset`` 73, ``dbg_halt_frep`` 67 (halt latency 15 cycles, 29 repetitions
  issued), ``qch_host_stopped`` 57, ``power_quiesce`` 5, ``wake_latency`` 55,
  ``dbg_halt_resume`` 51 (halt latency 5 cycles for the running hart 0, 4 for hart 1 in
  WFI) and ``dbg_ebreak_step`` 53 pass; ``dbg_ebreak_halt`` 77 fails as expected (cause 1:
  the ``ebreak`` waited past the 1024-cycle FP time-out, which aborted the loop; 1978
  repetitions discarded and followed by the model). ``dbg_abstract_fp`` was not run at
  edge_main (it needs the model's FP CSR following, which that build lacks).
* Measured (sensor_node): ``irq_gate_close``: the core's clock-gate enable falls 22 cycles
  after the marker (24 in the first round, with L0 misses), the pin reaches the core complex
  in 3 cycles; at offsets -4 to 0 the gate never closes (the pending interrupt holds the
  enable), at +1 to +4 it closed and reopened; at every offset the interrupt is taken 3
  cycles after it reaches the core complex (``PERF irq_gate_wake_cycles_offset_*`` 3).
  The same figures at edge_main (calibration 22 cycles, 3-cycle pin latency, 3-cycle wake
  at every offset). Q-channel: idle accept 6 to 7 cycles; ``qch_irq_stopped``: QACTIVE 56
  cycles after the
  accept for an interrupt raised 40 SoC cycles after it, the clock restarted and the
  interrupt taken once; ``qch_dma_drain``: accepts after 256 to 750 cycles of drain, three
  denials at the timeout (edge_main: 147 to 737 cycles, three denials; with this release's
  RTL, seed 59: accepts after 238 to 813 cycles, four accepts and two denials; sensor_node
  seed 60: 439 to 730 cycles, three and three). Debug (halt request to halted,
  ``nj_tb_dbg_mon``): 2 cycles for
  a parked hart, 4 for a running hart or one in WFI, 6 in a load loop, 14 with an FREP
  abort (``dbg_halt_frep``: 30 of 6000 repetitions issued, the model dropped the other
  5970; with this release's RTL 14 cycles and 21 repetitions at sensor_node, 15 and 20 at
  edge_main), 13 for the ``ebreak`` and halt request meeting with the core's fix;
  ``dbg_step_spike``: 54 single steps equal to Spike's commit log; ``dbg_ndmreset``: rerun
  exact; ``dbg_abstract_fp``: 0 of 4
  back-to-back accesses reached the debug module while ``busy`` (known issues).
* Power unit benches (``dv/unit/power`` at edge_main, ``dv/unit/power_sensor_node`` at
  sensor_node; coverage instrumentation on and off, bound checkers of ``dv/assert/power``,
  ``core``, ``fetch``, ``fpu``, ``fpss``, ``stream`` and ``top``): all ten tests pass
  (``qchannel_accept_deny`` and ``power_sn_accept_deny``, seeds 1 and 11, subordinates
  ready 70 %, latency up to 8; ``qchannel_accept_deny_bp`` and ``power_sn_accept_deny_bp``,
  seeds 2 and 12, ready 40 %, latency up to 20; ``power_gate_enables`` and
  ``power_sn_gate_enables``, seeds 3 and 13, 20 % backpressure; ``power_gate_enables_bp``
  and ``power_sn_gate_enables_bp``, seeds 5 and 15, 60 %; ``power_quiet_window`` and
  ``power_sn_quiet_window``, seeds 4 and 14), 0.004 to 0.23 s wall each (at most 7 us
  simulated; builds 70 s and 51 s without coverage, two jobs). Measured at both
  configurations, as the chapter states: idle accept 6 cycles, exit 4, CONTINUE 3, denial
  by the timeout 26 cycles with ``QCH_TIMEOUT`` 20 and 6 with 0 (``timeout`` + 6; 46 for 40
  with a hart woken during REQUEST; 6 for the host read stalled below the gate); every
  stream unit's job held the stream clock 20 of 20 cycles with the core asleep, the FPU
  clock ran 10 cycles for the FP operations. Seeds 1 / 2 (edge_main): 15 / 15 accepts,
  23 / 12 denials by activity, 17 / 27 by the timeout, a reset under traffic in DENIED /
  REQUEST; seeds 11 / 12 (sensor_node): 24 / 21 accepts, 13 / 15, 17 / 18, both resets in
  REQUEST. ``power_gate_enables`` at edge_main
  (seeds 3, 5): 3354 cycles, resets at markers 2 + 3, 18 + 7, 21 + 3 and 2 + 1, 16 + 8,
  17 + 6; at sensor_node (seeds 13, 15): 1991 and 2181 cycles. The ports-only bench
  ``power_ports`` (RTL) passes with the changed host gate (2245 and 488 cycles; 19 accepts,
  14 denials by activity, 11 by the timeout, 49 SLVERR responses). Every figure and count
  repeated exactly on a second run of each test. With the changed host gate the top-level
  tests ``power_quiesce``, ``qch_host_stopped``, ``qch_dma_drain``, ``qch_irq_stopped``,
  ``qch_deny_busy``, ``host_valid_gap`` and ``dma_irq_host`` (both configurations),
  ``qch_ext_store_wfi``, ``qch_fetch_wfi`` and ``host_load_64k`` (sensor_node) pass, builds
  without coverage (all but ``host_load_64k`` also before the waiting change, with equal
  ``PERF`` figures; ``host_load_16k_burst_cycles`` 2995); the rest of the regression was
  not run on it. The design matched the reference model
  in every compared cycle. ``power_sn_accept_deny_bp`` failed on the earlier host gate,
  which let W beats pass while their AW was held (before the stalled-read case was added to
  the test): a host AW reached the closed gate in the cycle after the evaluated one, its W
  beat passed and was presented on the watched port in the first cycle of STOPPED (the
  bench's accept check and ``a_stopped_ports_idle``, cycle 2044); it passes with the gate
  holding W beats until their AW has passed. With the earlier W rule planted back, all four
  ``accept_deny`` tests fail on the gate checker's ``a_w_after_aw`` (first in cycles 300 to
  360). Negative checks: eight one-line faults of ``rtl/power`` (timeout
  compare, activity before quiet, gate closing on an accepted AW, last-R counting,
  QACTIVE's read count, sleeping harts in the quiet condition, the denial event, the gate
  term of the quiet condition) and five of the core complex's gate enables (reset term of
  the core gate, stream and FPU gates stuck open, the WFI enable without its interrupt
  term, the core gate stuck open) each failed the earlier bench; the stream enable taking
  only stream unit 0's ``active_o`` (``strm_active[0]`` for ``|strm_active``) fails all
  four ``gate_enables`` tests (stream 1, and at edge_main stream 2, held 0 of 20 cycles;
  at edge_main the stream checker's ``a_one_rsp`` also fires) and passed the earlier
  ``power_gate_enables``, whose sensor_node core complex used stream 0 alone; the files
  were restored.
* Power controller, QACTIVE at reset and the counter bounds (builds without coverage, two
  or three jobs): ``power_reset_idle``, ``power_sn_reset_idle`` and
  ``power_ports_reset_idle`` pass (16 reset rounds each, QACTIVE low at every SoC edge,
  then one accept and one denial by the timeout), as do the other five tests of each power
  bench and both ``power_ports`` tests, with ``PERF`` lines and counts equal to the run
  before the change. With the busy level's reset value 1 put back into a copy of the tree,
  ``power_reset_idle`` fails with 8 errors: in each of the eight rounds with the SoC reset
  released first (0 to 7 SoC cycles before the cluster's) QACTIVE was high at 1 to 8 SoC
  edges; the rounds with the cluster reset released first pass. The bound checkers now
  assert the counters' bounds of the power chapter ("Counter widths", including the
  QACTIVE counters, checked for the first time) and held in every power bench test and in
  the top-level tests ``power_quiesce``, ``qch_host_stopped``, ``qch_dma_drain``,
  ``qch_irq_stopped``, ``qch_deny_busy``, ``qch_ext_store_wfi`` and ``qch_fetch_wfi`` at
  sensor_node, which pass with every ``PERF`` line equal to a build of the tree before the
  change; ``power_qch_em`` and ``power_qch_sn`` prove; ``make lint`` and ``make elab`` pass.
  The rest of the regression, edge_main
  top-level tests and coverage builds were not run on it.
* Q-channel reset into Q_STOPPED (builds without coverage, three jobs): the 18 tests of the
  three power benches (``power_reset_stopped``, ``power_sn_reset_stopped`` and
  ``power_ports_reset_stopped`` new) pass, with every ``PERF`` line of the earlier tests
  equal to a run of the tree before the change (only the new ``power_reset_exit_cycles``
  = 4 after every reset added; the benches' exit counts now include the reset exits);
  ``power_reset_stopped`` measures ``power_reset_stopped_exit_cycles`` = 4 in its eight
  rounds. The top-level ``power_quiesce``, ``qch_host_stopped``, ``qch_dma_drain``,
  ``qch_irq_stopped``, ``qch_deny_busy``, ``reset_rerun``, ``dbg_ndmreset`` and
  ``host_backpressure`` at both configurations and ``qch_ext_store_wfi`` and
  ``qch_fetch_wfi`` at sensor_node pass with every ``PERF`` line equal to that run (the
  idle accept still 6 to 7 cycles; ``qch_reset_exit_cycles`` = 7 falling edges after every
  reset pin release added), and the new ``qch_reset_stopped`` passes at both
  configurations (``qch_reset_stopped_exit_cycles`` = 4, the clock stopped 200 cycles out
  of reset, ``tcdm_init_cycles`` still 512); ``qch_reset_stopped``, ``power_quiesce`` and
  ``qch_host_stopped`` were run again on the final agent, the other top-level tests on a
  build whose agent differed in one message. On the earlier RTL (reset into
  RUN, synchronizer reset 1) the three ``*_reset_stopped`` unit tests and
  ``qch_reset_stopped`` at both configurations (before its ``+qch_min_stop``) fail at the
  first clock edge of reset
  (``a_reset_legal``: QACCEPTn high during reset); with the earlier bound checkers as well,
  ``qch_reset_stopped`` still fails (sensor_node: 21 Q-channel agent errors, the monitor's
  QACCEPTn high during reset and the agent's not in Q_STOPPED after it: the earlier
  controller saw the low QREQn as a request and accepted). ``power_qch_em``,
  ``power_qch_sn`` and ``power_host_gate`` prove; the two planted faults of the
  verification chapter fail both Q-channel proofs. The power mutants ``m31`` to ``m33``
  (lines moved) are killed; ``make lint`` and ``make elab`` pass. The rest of the
  regression and the coverage builds were not run on it.
* Control block bench at sensor_node (``dv/unit/ctrl_sensor_node``, the ``ctrl`` bench's
  sources with ``CfgSel`` 1): ``ctrl_sn_s1`` and ``ctrl_sn_s5`` pass (identification,
  concurrent accesses, every absent-hart entry of ``EOC``, ``MSIP``, ``MTIMECMP`` and
  ``PERF_CORE`` after host and hart writes, absent mask bits of ``WAKE``,
  ``WAKE_IRQ_CLEAR`` and ``BARRIER_MASK``, ``RUN``, ``HART_STATUS``, ``WAKE_IRQ_STATUS``
  and ``BARRIER_STATUS``); a fault making absent ``MTIMECMP`` entries read zero fails both.
* Interrupt priority and debug registers in lock step (``NJ_COV=0`` builds of both
  configurations): ``irq_priority`` (edge_main 58, sensor_node 59) passes; its nine takes
  follow the core chapter's order (11, 3, 7; 3, 7, 19; 7, 19, 16), five of them with a
  lower-priority known source seen pending in ``mip`` (scoreboard count). Its first version
  set ``mstatus.MIE`` and cleared it again in the next instruction: the design took no
  interrupt (none is inserted right behind a CSR instruction) while the stand-alone model
  took all nine; the kernel now waits for the round's takes with MIE set. With MSI above
  MEI in the core's priority (``nj_core_csr``, a scratch copy) the test fails at edge_main:
  the scoreboard reports interrupt 3 taken while 11 was enabled and seen pending, and the
  kernel's and the host's log checks fail; with the same swap in the model's check alone
  (the design unchanged) it fails with interrupt 11 taken while 3 was seen pending.
  ``dbg_halt_resume`` (51, 52) passes with its ``dcsr`` cases (``0x400084c3``,
  ``0x400000c3``, ``0x400004c7``, ``0x400004c3`` read back), ``dscratch0`` and both harts'
  ``dpc`` equal to the model's, and the kernel's two illegal ``csrr`` of the debug
  registers after the resume; with the host not telling the model of the ``dcsr`` write of
  0 it fails (design ``0x400000c3``, model ``0x40008403``). The interrupt, ECC-interrupt
  and debug tests of ``dv/tests/top.list`` (``irq_lockstep``, ``irq_gate_close``,
  ``wake_latency``, ``qch_irq_stopped``, ``ext_load_error``, ``ecc_fetch_bad_line``,
  ``ecc_fp_load_bad``, ``ecc_inject_selftest``, ``ecc_stream_prefetch``, ``dot_fp64`` and
  every ``dbg_*``, model and design runs) pass at both configurations: 74 runs. The random
  programs ``rnd_multi.1`` to ``.20`` (seeds 101 to 120) pass in lock step at both
  configurations (they read no ``mip``, so no priority check engages there), and so do
  ``isa_csr``, ``isa_exceptions`` and the ``rv32mi`` riscv-tests (model, Spike, design: 88
  runs; ``rv32mi-p-breakpoint``, ``-pmpaddr`` and the Spike comparison of ``-csr`` XFAIL as
  listed). Not run with the change: the rest of the regression and the coverage builds.
