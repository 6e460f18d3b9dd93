FP subsystem microarchitecture
==============================

``nj_fpss`` is the floating-point subsystem of one core complex: input queue, sequencer with
the repetition buffer, issue stage, FP register file, FPU request register, ``nj_fpu``, FP
load/store unit (FP LSU), write-back, FP CSRs, sync path and abort control. It receives the
integer core's offloads (interfaces chapter, "Offload and sync") and drives the stream units'
pop and push ports (stream chapter). Encodings of ``frep``, ``nj_ssr`` and ``nj_fpstat`` are
in the custom instruction chapter.

Files (``rtl/fpss/fpss.f``): ``nj_fpss_pkg`` (decoded instruction type, decoder, tag layout),
``nj_fpss`` (top), ``nj_fpss_seq`` (sequencer and repetition buffer), ``nj_fpss_issue``
(issue stage and FPU request register), ``nj_fpss_hazard`` (in-flight write tracking),
``nj_fpss_regfile``, ``nj_fpss_lsu``, ``nj_fpss_wb`` (write-back and trace),
``nj_fpss_sync`` (integer destinations in flight and the sync buffer), ``nj_fpss_csr`` (FP
CSRs and abort control). ``nj_fpu*`` belongs to the FPU chapter.

Pipeline overview
-----------------

::

  offload --> input queue --> sequencer ------> S0: issue stage ---> S1: FPU request reg --> FPU
  (credit)    (OffloadDepth)  (ring buffer,     (decode result,      (forward flags)          |
                               pass-through,    RF read, stream pop,                          |
                               frep, stagger)   hazards, CSR, sync)  --> FP LSU --> TCDM      |
                                                                                              v
           sync skid buffer <-- integer results ---------------------------- write-back <-----+
           FP register file <-- port A (FPU results), port B (FP load responses)
           write streams    <-- FPU results whose destination is a stream register

Clocks: everything runs on the ungated core-complex clock except ``nj_fpu``, which runs on
the FPU leaf clock. ``fpu_clk_en_o`` is high while S1 is valid or FPU ``busy_o`` is high: an
operation can enter the FPU only from S1, and ``busy_o`` covers it until it leaves the FPU.
It leaves a register of S1's block, loaded with "the next count of FPU operations in flight
(from S1 load to the result at the FPU output) is not zero", which is the same level in
every cycle (checked by an assertion against S1 valid or ``busy_o``).

Input queue and credits
-----------------------

* An ``nj_fifo`` of ``Cfg.OffloadDepth`` entries of ``nj_offload_req_t`` (registered output).
  Every cycle with ``offload_valid_i`` pushes one entry; there is no ready. The core holds
  ``Cfg.OffloadDepth`` credits after reset.
* ``offload_credit_o`` is a registered pulse, one per entry the sequencer removes (at most
  one per cycle), one cycle after the removal. A push into a full queue is a protocol error
  caught by the checker (credits above the depth).

Sequencer and repetition buffer
-------------------------------

The sequencer feeds S0 one instruction per cycle from one of two paths:

* Pass-through: while no loop is registered, the queue head (not ``frep``) goes directly to
  S0; latency one cycle from the queue head to S0.
* Ring buffer: ``Cfg.RepBufEntries`` entries of ``{instr, op_a}`` in flops, a write pointer
  (capture), and a two-entry loop table (the loop being replayed and the next loop being
  captured). Each loop record holds its first ring index, ``blen``, the iteration count
  minus one (``op_a`` of ``frep``), inner or outer mode, ``smsk``, ``scnt`` and the number
  of body entries captured so far.

``frep`` at the queue head is removed (credit returned) when the loop table has a free record
and the ring has ``blen + 1`` free entries; the record is allocated at the write pointer. The
next ``blen + 1`` queue entries are the body: each is written into the ring at the write
pointer. While the head record is in its first iteration and its next entry is being captured
in the same cycle, that entry goes to S0 straight from the queue (capture with pass-through),
so the first iteration is not delayed. Later iterations come from the ring; loop ``B``
captured while loop ``A`` replays starts in the cycle after ``A``'s last instruction, without
a bubble. Instructions after a loop body wait in the queue until every registered loop has
finished (in-order). A loop's entries are freed when its last instruction enters S0.

A CSR access at the queue head while a body is being captured (the core's abort request
``csrrw x0, nj_fpstat`` after an illegal body instruction, custom instruction chapter) ends
the capture: the loop is cut to the entries captured so far and runs only its current pass
(an ``frep.o`` loop is not repeated), or is removed if all of its captured entries have
issued; the freed ring entries are returned. The CSR then waits at the queue head until the
loops have finished and executes in order, which aborts (CAUSE 5). In discard mode the
request is discarded with the body instead (Abort, below).

Repetition and staggering, with ``n`` = iteration count minus one and ``k`` = ``scnt``:

* ``frep.o``: body entries 0 .. ``blen`` in order, ``n + 1`` times; repetition index ``i``
  is the body pass.
* ``frep.i``: each body entry ``n + 1`` times before the next; ``i`` restarts at 0 for each
  entry.
* A stagger counter runs 0 .. ``k`` and wraps (no modulo operator); each field selected by
  ``smsk`` that names a register gets the counter added modulo 32 before decode
  (``nj_fpss_pkg::stagger``): ``rd`` bits [11:7] and ``rs1`` [19:15] in OP-FP, custom-3
  and the R4 opcodes (MADD, MSUB, NMSUB, NMADD, custom-2); ``rs2`` [24:20] in the R4
  opcodes, in OP-FP with ``funct5`` bit 3 clear (it is set in ``fsqrt``, ``fcvt``,
  ``fclass`` and ``fmv``, where ``rs2`` is a function field) and in custom-3 other than
  ``vfsqrt.s`` and ``vfsum.s``; ``rs3`` [31:27] in the R4 opcodes only. Words of other
  opcodes (never in a body) are not changed. The staggered word is what S0, the FP trace
  and the FPU see.

Body instructions carry no integer result (the core rejects them), so repeating a body never
produces sync responses. The sequencer's ring, loop table and counters are reset by an abort.

Issue stage (S0)
----------------

S0 holds one decoded instruction (``nj_fpss_pkg::nj_fpss_dec_t``). In each cycle it reads
the three register-file ports for ``rs1``, ``rs2``, ``rs3`` (combinational reads of flops),
applies the bypass from the write-back ports, NaN-unboxes FP32 operands and either issues or
waits. Issue rules, all of which must hold in the same cycle:

1. RAW: every source register read from the register file has no in-flight writer, or its
   writer's result is on a write-back port this cycle (bypass), or its writer is an FPU
   pipelined operation accepted exactly three cycles ago (late forwarding, below).
2. WAW: an FP destination register has no in-flight writer, or that writer's result is on
   a write-back port this cycle, or (FPU operations only) that writer is a pipelined FPU
   operation accepted exactly three cycles ago, which completes in the next cycle while
   the new operation cannot complete before four more cycles. Otherwise the second writer
   waits (results of different FPU units and of the FP LSU return out of order).
3. Streams (``nj_ssr`` bit 0 set, register number below ``Cfg.NumStreams``): every source
   field naming a stream has an element (each field pops one element; fields naming the
   same stream take one element per cycle, in the order ``rs1``, ``rs2``, ``rs3``, and an
   element taken in an earlier cycle is held in S0's operand register); a destination naming
   a stream has a write slot, which is reserved at issue. Stream semantics apply to the
   operands of computational instructions, ``fmv.x.w`` (source) and ``fmv.w.x``
   (destination); FP loads and stores always use the register file.
4. Target: FPU operations need S1 free or leaving; loads and stores need the FP LSU's
   request register free or leaving and a response credit.
5. Integer results (compare, classify, ``fcvt.w[u]``, ``fmv.x.w``, CSR reads with
   ``int_result``): a free sync slot (sync skid buffer entries plus integer results in flight
   stay within two), and order: an FPU operation with integer result waits while an integer
   result of the other FPU unit is in flight (the non-computational unit and the conversion
   unit each return in order); ``fmv.x.w`` and CSR reads wait until no integer result is in
   flight. Sync responses therefore leave in offload order.
6. CSR accesses wait until no FPU operation is in flight (S1 empty, FPU results all
   returned), so ``fflags`` includes every older operation's flags and a rounding-mode write
   affects exactly the younger operations. A write of ``nj_ssr`` also waits for every write
   stream to be drained.
7. Write streams: an FPU operation writing a stream waits while a stream write of the other
   kind (pipelined units versus divide/square root) is in flight, and while seven are in
   flight, so stream elements arrive in program order (pipelined units return in
   acceptance order, the divider in its own order).
8. No stream flush is pending after an abort (below).

Stream strobes: S0 registers, with the instruction it loads, which sources may name a stream
and whether the destination may (register number below ``Cfg.NumStreams`` and the
instruction's kind; ``nj_ssr`` is applied at use), so ``strm_rd_pop_o`` starts from S0's
registers and the stream heads. ``strm_wr_reserve_o`` (issue of an instruction with a stream
destination) is built apart from the shared issue decision, with the terms that come from
this cycle's FPU outputs last: the port-A bypass hit (the compare of the FPU output tag with
the source register before the FPU's valid) and S1 leaving (the FPU's ``in_ready_o``). Its
stream sources are taken per stream, not per field, so the read streams' valid and error
flags pass one gate before the strobe (each used, uncaptured stream field must be the one
that takes its stream's head; each stream so named must offer a valid head without an
error). Both equal their earlier expressions in every cycle (checked by assertions; the
per-stream form was proved equal to the per-field one by ``yosys`` ``equiv_induct`` at both
configurations, outside the repository's scripts).

``perf_stream_stall_o`` is high in a cycle where S0 holds a valid instruction that waits only
for stream elements or write slots; ``perf_fpu_busy_o`` is high in a cycle where the FPU
accepts an operation (both registered).

FPU request register (S1) and late forwarding
---------------------------------------------

S1 holds the ``nj_fpu_req_t`` presented to ``nj_fpu`` (``in_valid_i`` = S1 valid); the FPU
accepts it when its registered ``in_ready_o`` is high. The FPU's output is never
back-pressured (``out_ready_i`` is tied high: its destinations have reserved room), so a
pipelined operation (FMA, non-computational, conversion; all latency 4) accepted in cycle
``a`` is at the FPU output exactly in cycle ``a + 4``. A three-stage record of accepted
pipelined operations (``rd``, FP destination) tells S0 in cycle ``a + 3`` that a source's
value will be at the FPU output in ``a + 4``: the dependent operation loads S1 with a forward
flag on that operand, and in ``a + 4`` the FPU's operand mux selects its own output register
for it (``in_fwd_i`` and ``in_fwd_mode_i``, the flag and the box or unbox mode, from S1's
registers, FPU chapter): every FPU input leaves a register here, and the path from the FPU
output through the mux stays inside the FPU's layout. If S1 is not accepted in ``a + 4``
the forwarded value is captured into S1 and the flag cleared. A
dependent FMA therefore issues four cycles after its producer (dot product with four
staggered accumulators: one FMA per cycle).

FP operations and formats
-------------------------

The RV32F and RV32D instructions are implemented (``D`` forms only at ``Cfg.Flen`` = 64; the
core does not offload them at 32):

==============================================  =============================================
instructions                                    FPU operation / path
==============================================  =============================================
``flw``, ``fld``, ``fsw``, ``fsd``              FP LSU (TCDM only)
``fadd``, ``fsub``, ``fmul``                    FMA: Add, Sub, Mul
``fmadd``, ``fmsub``, ``fnmsub``, ``fnmadd``    FMA: Fmadd, Fmsub, Fnmsub, Fnmadd
``fdiv``, ``fsqrt``                             divide/square root
``fsgnj``, ``fsgnjn``, ``fsgnjx``               non-computational: Sgnj, Sgnjn, Sgnjx
``fmin``, ``fmax``                              non-computational: Min, Max
``feq``, ``flt``, ``fle``, ``fclass``           non-computational; integer result
``fcvt.s.d``, ``fcvt.d.s``                      conversion: F2F
``fcvt.w[u].{s,d}``                             conversion: F2I; integer result
``fcvt.{s,d}.w[u]``                             conversion: I2F (integer from ``op_a``)
``fmv.x.w``                                     S0: low 32 bits of the source, no unboxing
``fmv.w.x``                                     FPU Sgnj (S) with ``op_a`` in operands 0, 1
``csrr*`` on ``fflags``, ``frm``, ``fcsr``,     S0, FP CSR block
``nj_ssr``, ``nj_fpstat``
``frep.o``, ``frep.i``                          sequencer
custom-2 ``vfmadd.s`` .. ``vfnmadd.s``          FMA (``FpFmtVs``): Fmadd .. Fnmadd
custom-3 ``vfadd.s`` .. ``vfmul.s``             FMA (``FpFmtVs``): Add, Sub, Mul
custom-3 ``vfdiv.s``, ``vfsqrt.s``              divide/square root (``FpFmtVs``)
custom-3 ``vfsgnj*.s``, ``vfmin.s``,            non-computational (``FpFmtVs``)
``vfmax.s``
custom-3 ``vfcpka.s.s``                         non-computational Sgnj (``FpFmtVs``), both
                                                operands ``{rs2.s, rs1.s}`` (lane routing)
custom-3 ``vfsum.s``                            FMA Add (``FpFmtS``), operands ``rs1[31:0]``
                                                and ``rs1[63:32]`` (lane routing)
==============================================  =============================================

Operand placement follows ``nj_fp_pkg`` and the FPU chapter (Add/Sub/Mul on operands 0 and
1, Fmadd forms ``op0 * op1 +/- op2``). A rounding-mode field of 7 is replaced by ``frm`` at
S0; operations without a rounding mode get ``frm``. The 2xFP32 SIMD instructions (custom-2
and custom-3, ISA chapter; decoded only when ``Cfg.Flen`` = 64, the core rejects them
otherwise) take their 64-bit register or stream values unchanged (no NaN-box check, no
boxing of the result) and run on the FPU's two FP32 lanes (``FpFmtVs``). Two of them move
values between lanes in S0 (``nj_fpss_dec_t.lane``): ``vfcpka.s.s`` (``LanePack``) unboxes
its two FP32 scalar sources and presents ``{rs2.s, rs1.s}`` as both operands of a lane-wise
sign injection, which returns it unchanged; ``vfsum.s`` (``LaneSum``) presents lane 0 and
lane 1 of ``rs1`` as the two operands of an FP32 add, NaN-boxed on write. These two never
take the late-forwarding path (the forwarded value could not be split by lane): their
sources wait for the write-back port or the register file, one cycle later than a
forwarded operand.

NaN-boxing (``Cfg.Flen`` = 64): an FP32 source whose register bits [63:32] are not all ones
reads as ``CanonNanS``; the FPU receives FP32 values in [31:0] with [63:32] zero. Every FP32
result (FPU result of format S, F2F to S, I2F to S, ``flw``, ``fmv.w.x``) is written as
``{32'hffff_ffff, value}``. A stream element is treated as a register value (unboxed the
same way). ``fmv.x.w`` and ``fsw`` use bits [31:0] without the check.

FP register file
----------------

``nj_fpss_regfile``: 32 x ``Cfg.Flen`` flops, three combinational read ports, two write
ports: A (FPU results) and B (FP load responses). The hazard rules make a same-cycle write of
one register by both ports impossible (checked by an assertion). No reset (datapath).

In-flight write tracking
------------------------

``nj_fpss_hazard`` keeps one pending bit per FP register: set when S0 issues an instruction
writing that register (FPU operation or FP load), cleared when the result is written (port A
or B) or dropped (FP load with an error response). A set and a clear of the same register in
one cycle leave it set (the older write completes as the younger one issues). When S0 issues
an FPU writer over an older pipelined writer that completes in the next cycle (WAW rule
above, the accumulator case of a staggered FMA loop), the hazard block records the register
for one cycle and ignores the older write's clear; that write is then also hidden from S0's
bypass (``clr_a_eff``), so no consumer takes the overtaken value. The register file and the
FP write trace still receive the older write. Integer results and stream destinations are
tracked by counters (integer results in flight, per stream reservations in the stream
unit).

FPU tags (unique among operations in flight, as the FPU chapter requires): ``tag[6:5]``
destination kind (0 FP register, 1 integer via sync, 2 write stream, 3 none), ``tag[7]``
NaN-box the result (FP32 result at ``Cfg.Flen`` = 64), ``tag[4:0]``: the FP ``rd`` for an FP
destination (one writer in flight per register; an overtaken writer leaves in the cycle
the next one is accepted), ``{sequence[2:0], stream index}`` for a write stream (at most
seven in flight), and a 5-bit sequence number for integer and no destinations. The integer
``rd`` of an FPU operation waits in a two-entry in-order queue until its result returns.

FP load/store unit
------------------

``nj_fpss_lsu``: a two-entry request queue (``nj_skid_buffer``: ``req`` and payload leave its
output register, its ready towards S0 is a register, ``gnt`` only pops it) driving the TCDM
master, a two-stage record of granted requests (fixed latency 2) carrying load/store, ``rd``,
FP32 half select and box, and the response input register. The record always has room (a
response arrives exactly two cycles after its grant and is written through its own
register-file port), so a free queue slot is the only issue condition; one access per cycle
is sustained. Word address ``op_a[18:3]``; ``flw``/``fsw`` use the half selected by
``op_a[2]`` (``be`` = ``8'h0f`` or ``8'hf0``, store data replicated in both halves);
``fld``/``fsd`` full word. ``hart`` is the hart index; ``amo`` none.

Timing of one access, for a grant in cycle ``g``:

* ``g + 2``: the response (``rdata``, ``err``) arrives from the crossbar's response mux, late
  in the cycle (after the bank's correction), and only enters the input register, with the
  record's entry. Nothing in the FP subsystem uses ``tcdm_rsp_i`` combinationally
  (interfaces chapter, general rules; architecture, timing rules).
* ``g + 3``, from the input register: a load writes port B (FP32 NaN-boxed, half selected
  after the register), its value is on S0's bypass and its pending bit is cleared; or an
  error response raises the load error (below); ``caq_pop_o`` pulses (the input register's
  valid).

Load-to-use latency: an FP load issued by S0 in cycle ``i`` requests from the queue register
in ``i + 1``; with the port free it is granted then, and a dependent instruction issues in
``i + 4`` through the bypass (4 cycles; without the input register it was 3). Measured by the
unit bench's ``fpss_load_use`` (``PERF fpss_load_to_use``: 4 cycles at both configurations).
Independent instructions behind the load keep issuing; only a consumer of the load's
destination (RAW) or a second writer of it (WAW) waits.

* ``caq_pop_o``: a registered pulse per completed FP load or store (``g + 3``), in order
  (the LSU is in order).
* ``caq_discard_cnt_o``: FP loads and stores discarded by an abort (a queue entry removed in
  discard mode whose opcode is ``LOAD-FP`` or ``STORE-FP``, or an S0 load or store discarded
  before it issued) never reach the LSU. They are collected in a pending count that is added
  to the wrapping count ``caq_discard_cnt_o`` (``nj_pkg::CaqCntWidth`` bits, a register) in
  cycles where the LSU is idle. Every access in the LSU at an abort is older than the
  discarded ones, so the core's consistency address queue, which retires entries in offload
  order by count, never frees the entry of an access still in flight.
* Error response: a load writes nothing and clears its pending bit in ``g + 3``; in the same
  cycle it raises the sticky bus error and an abort with CAUSE 3, both from the input
  register (Abort, below). A store error raises the sticky bus error only (``g + 3``).

Write-back
----------

* Port A takes every FPU result (``out_ready_i`` high): FP destination to the register file
  (boxed per ``tag[7]``), stream destination to the stream unit's push port (slot reserved at
  issue), integer destination into the sync skid buffer (slot reserved at issue). ``fflags``
  accumulates (OR) the result's flags. ``strm_wr_push_o`` is the FPU's ``out_strm_push_o``,
  a register beside its output register holding "valid and the tag names write stream
  ``s``" (FPU chapter), so the strobe leaves a register with no load of the write-back's
  tag decode on it; ``strm_wr_data_o`` is the FPU result register (at ``Cfg.Flen`` = 32
  without logic). An assertion compares the strobes with the decode of the valid result's
  tag.
* Port B takes FP load responses (fixed latency, never stalled).
* Both ports feed S0's bypass. The FP write trace has one port: records of both ports go
  through an 8-entry trace queue (one record out per cycle; each issued instruction writes
  at most once, so the queue only absorbs bursts; overflow is an assertion). Records hold
  ``Cfg.Flen`` bits; the output register drives ``trace_fp_wb_o``, whose data at
  ``Cfg.Flen`` = 32 has the constant NaN-box ``32'hffff_ffff`` as its upper half (also
  while no record is valid).

Sync path
---------

``nj_fpss_sync``: a two-entry ``nj_skid_buffer`` of ``nj_sync_rsp_t`` to the core
(``sync_valid_o`` and data from registers, ``sync_ready_i`` into a register), with the
two-entry queue of the integer destinations of FPU operations in flight (pushed at issue,
its head names the destination of the next FPU integer result) and the merge of the FPU's
integer results with S0's local ones. Sources in offload order (integer-result rule of the
issue stage): FPU integer results (``data`` = result [31:0]), ``fmv.x.w``, CSR reads, and
discard responses (``discard`` = 1, ``rd`` from the instruction word) for discarded
instructions with ``int_result``. A slot counter (entries plus integer results in flight, at
most 2) guarantees that an integer result never waits at the FPU output.

FP CSRs
-------

``fflags`` (5 bits), ``frm`` (3 bits), ``fcsr`` = ``{frm, fflags}``, ``nj_ssr`` (bit 0) and
``nj_fpstat`` (custom chapter). ``csrrw``/``csrrs``/``csrrc`` and the immediate forms, with
the write operand in ``op_a``; ``csrrs``/``csrrc`` with ``rs1``/``uimm`` field 0 do not
write. The old value is returned when ``int_result`` is 1. Writing ``nj_ssr`` bit 0 from 1 to
0 flushes every stream unit (read elements not yet consumed are discarded without fault).
An access to any other CSR number is not offloaded by the core; if one arrives it reads 0
and writes nothing.

``nj_fpstat``: ``ABORT`` (write 1) aborts; ``ABORTED`` is set by every abort and cleared by a
write with bit 1 = 0; ``CAUSE`` records the cause of the last abort. The FP subsystem's
sticky bus error (``bus_err_o``, which the core complex drives into ``mip`` bit 17) is set by
an error response to an FP load or store or to a stream write, and cleared by a write of
``nj_fpstat`` with bit 1 = 0.

Abort
-----

Sources, with CAUSE: write of ``nj_fpstat`` with ``ABORT`` (written CAUSE or 1, including
the core's synthetic abort with CAUSE 5), a stream element with ``err`` taken by S0 (2), an
FP load error response (3), ``dbg_abort_i`` (4; a level from the core's Debug Mode unit,
raised while a halt waits for an FREP loop or for the FP subsystem to drain, see the debug
chapter; the abort is taken on its rising edge). Every source is a register or S0's own
instruction: the software abort is the ``nj_fpstat`` write issuing in S0, the stream error
is the element S0 takes, the load error comes from the FP LSU's input register one cycle
after the response reached the FP subsystem (``g + 3`` for a grant in ``g``, FP LSU above),
and the debug abort from a register in the core. The abort cycle is the cycle the source
is seen; in it:

* the loop table, ring pointers and stagger state are reset (the loop and every captured
  body are discarded);
* the two discard counts (below) are loaded: the queue part with the number of input-queue
  entries after this cycle's push, the body part with the number of body entries still to
  be captured (the rest of a body being offloaded is discarded too; a discard in progress
  keeps its body part if that is larger);
* S0 issues nothing, except the ``nj_fpstat`` write that is the abort itself. The
  instruction S0 holds (the one that would have issued in that cycle, including one that
  took a stream element with ``err`` or one waiting for the erroneous load's destination)
  is marked discarded: it executes nothing, sets no pending bit and reserves no stream
  slot, and with ``int_result`` it answers with a discard response (below), which releases
  the core's scoreboard entry of its integer destination. An FP load or store discarded
  there, or in the queue, is counted in ``caq_discard_cnt_o`` (FP LSU above), which
  releases its entry in the core's consistency address queue. Instructions that issued in
  an earlier cycle, including the cycle in which the load's error response arrived, are
  not discarded and complete;
* with an FP load error, the load's pending bit is cleared (no value is written), so no
  later instruction waits for it;
* ``ABORTED`` and ``CAUSE`` are written and a stream flush is requested.

While either discard count is not zero (discard mode) the sequencer removes queue entries
(credit returned for each), each removal decrementing both counts (neither below zero), and
hands those with ``int_result`` to S0 as discarded; an ``frep`` among them raises the body
part to its ``blen + 1`` if that is larger (its body follows it). A CSR access at the queue
head while the body part exceeds the queue part is the core's abort request cutting that
body (custom instruction chapter, ``frep``: until the body ends the core sends only its
instructions, and after a trap inside it the request in place of the next one): it is
removed with the body and the body part becomes zero. Any other CSR access in discard mode
is a queued entry and is discarded as one. A discarded S0 instruction executes nothing:
with ``int_result`` it sends a sync response with ``discard`` = 1 once no integer result is
in flight and a slot is free. Operations already in the FPU or FP LSU drain normally. The
stream flush is sent when no FPU operation is in flight; until then S0 issues nothing but
discards. Instructions offloaded after the abort cycle execute normally, except the body
instructions the body part counts and the request that cuts their body; so after a cut, the
rest of the body, which a handler returning past the trapping instruction runs as ordinary
instructions, executes. An abort written by software takes effect when the CSR write
reaches S0, so instructions offloaded behind it that are still queued at that moment are
discarded ("everything queued behind it"): software reads ``nj_fpstat`` after a ``fence``
(or once ``fpss_idle`` is seen).

Debug port
----------

Used only while the core is halted, when this subsystem is idle (the core's halt waits for
``fpss_idle``), so nothing else uses the ports it borrows. One access per cycle with
``dbg_fp_req_i.valid``: an FP register read takes register-file read port 0 and a write
takes write port B (``Cfg.Flen`` bits of ``wdata``; the core NaN-boxes 32-bit writes at
``Flen`` = 64); an FP CSR access goes to the CSR block as ``csrrw`` (write) or a read
without write, with the same side effects as from S0 (a write of ``nj_fpstat`` with
``ABORT`` aborts; clearing ``nj_ssr`` flushes the streams). The read value (register,
zero-extended to 64 bits; the old value for a CSR write) is in ``dbg_fp_rdata_o`` in the
next cycle.

Status outputs
--------------

* ``fpss_idle_o`` (register): input queue empty, no loop, S0 and S1 empty, no FPU operation
  or integer result in flight, FP LSU empty, sync buffer empty, no discard or flush pending,
  and no offload arriving this cycle (so it falls in the cycle after an offload arrives).
* ``frep_active_o`` (register): the sequencer holds a loop (replay or capture) or is in
  discard mode.
* ``streams_drained_o`` (register): every stream unit reports drained (write FIFO empty, no
  reservation, every write acknowledged).
* ``trace_fp_issue_o``: one record per instruction executed by S0 (after staggering; not for
  ``frep`` or discarded instructions), registered. ``trace_fp_wb_o``: one record per FP
  register write (trace queue).

Ports of ``nj_fpss #(Cfg)``
---------------------------

==============================  ====  ====================================================
port                            dir   function
==============================  ====  ====================================================
``clk_i``, ``rst_ni``           in    core-complex clock (ungated), reset
``clk_fpu_i``                   in    FPU leaf clock (gated by the core complex)
``fpu_clk_en_o``                out   FPU clock enable (register)
``hart_idx_i``                  in    hart index for TCDM requests
``offload_valid_i``/``_req_i``  in    offload from the core
``offload_credit_o``            out   credit return pulse
``sync_valid_o``/``_rsp_o``     out   sync response; ``sync_ready_i`` in
``fpss_idle_o``                 out   idle level
``streams_drained_o``           out   write streams drained
``caq_pop_o``                   out   FP memory operation completed (pulse)
``caq_discard_cnt_o``           out   FP memory operations discarded (wrapping count)
``bus_err_o``                   out   sticky bus error (level)
``dbg_abort_i``                 in    debug halt abort request (level)
``frep_active_o``               out   the sequencer holds a loop or discards (register)
``dbg_fp_req_i``                in    debug access (``nj_fp_dbg_req_t``) of the halted core
``dbg_fp_rdata_o``              out   debug read data (register, cycle after the access)
``tcdm_req_valid_o`` ..         out   FP LSU TCDM master (``_req_o``, ``_gnt_i``, ``_rsp_i``)
``strm_rd_valid_i``             in    per stream: head element valid
``strm_rd_data_i``              in    per stream: head element (64 bits)
``strm_rd_err_i``               in    per stream: error bit of the head element
``strm_rd_pop_o``               out   per stream: take the head element this cycle
``strm_wr_ready_i``             in    per stream: a write slot can be reserved
``strm_wr_reserve_o``           out   per stream: reserve a write slot (at issue)
``strm_wr_push_o``              out   per stream: write an element into a reserved slot
``strm_wr_data_o``              out   per stream: the element (64 bits)
``strm_drained_i``              in    per stream: drained (stream chapter)
``strm_wr_err_i``               in    per stream: write error response (pulse)
``strm_flush_o``                out   flush every stream unit (registered pulse)
``stream_clk_en_o``             out   stream clock request: ``nj_ssr`` set or flush pending
                                      (register)
``perf_fpu_busy_o``,            out   performance events (registered)
``perf_stream_stall_o``
``trace_fp_issue_o``,           out   FP commit trace
``trace_fp_wb_o``
==============================  ====  ====================================================

FREP status
-----------

``frep.o`` and ``frep.i`` are implemented as described above (capture, replay, staggering,
back-to-back loops). At the top level, under the lock-step model, the tests ``frep_modes``
(both modes, masks of one to four fields and each field alone, stagger counts 1 to 8, counts
from a register including ``x0`` and 0, bodies that fill the ring), ``frep_b2b`` (two loops
back to back, bubble measured), ``frep_sync_stall``, ``frep_ldst`` (FP loads and stores
around a loop, and in a body, where they are illegal), ``frep_abort_stream`` (abort by a
consumed stream error), ``dot_fp64`` and ``dot_fp32_simd`` exercise it (verification
chapter).

Core complex integration
------------------------

``nj_core_complex`` (``rtl/top/core_complex.f``) instantiates ``nj_core``, ``nj_l0``,
``nj_fpss`` and the stream units, and holds:

* ``nj_core_complex_dport_mux``: core LSU and FP LSU onto TCDM port 0. A presented request
  that was not granted keeps the port (the request stays stable until granted); otherwise the
  masters alternate on a tie. A two-deep record of grants routes each response to the master
  granted two cycles earlier; the other master sees no ``valid``. Its bound checker
  (``dv/assert/top``) asserts the select one-hot for every request (zero otherwise), grants
  and response valids to at most one master, the grant routed to the selected master, an
  ungranted request keeping its master and payload, a single request getting the port, and
  an unlocked tie going to the master not granted last. The select is one gate from a
  registered preference (the locked master, else the tie winner) and the two request valids.
* Interrupt lines: ``mip`` positions from ``hart_ctrl_i`` (MSIP, MTIP, MEIP, DMA, wake), FP
  idle from ``fpss_idle_o`` and bus error from ``bus_err_o`` (both registers).
* Clock gates (``nj_tech_clk_gate``): core enable ``run && !(sleep && (irq & mie) == 0)``;
  FPU enable ``fpu_clk_en_o``; stream enable: any unit ``active_o``, ``stream_clk_en_o`` or
  the core's ``scfg_valid``. All are functions of register outputs.
* The core's ``offload_valid``, ``scfg_valid`` and ``sync_ready`` count only in cycles where
  the core's clock enable is high, so a register held while the core's clock is stopped is
  never taken twice. ``offload_credit`` and ``caq_pop`` pulses are counted in the ungated
  domain into wrapping counts that the core reads as levels (``caq_discard_cnt_o`` is added
  to the CAQ count), so none is lost while the core sleeps with FP work outstanding.
* Every clock-gate enable is forced on while the core complex's reset is asserted, so the
  flops behind the gates see clock edges during reset without test mode.
* ``perf_o`` (registered): ``cycle_active`` = core clock enable, ``instr_retired`` and
  ``offload_stall`` from the core, ``fpu_busy`` and ``stream_stall`` from the FP subsystem,
  ``bank_conflict`` = any of the core complex's TCDM ports requesting without a grant,
  ``l0_miss`` from the L0. ``hart_status_o`` (registered): parked and sleeping from the core,
  ``fp_busy`` = not ``fpss_idle``. ``mtie_o`` (registered): the core's ``mie.MTIE``, for the
  control block's least ``MTIMECMP`` (registers chapter).
* Debug: ``dbg_abort_i`` comes from the core's ``fpss_dbg_abort_o``, ``frep_active_o`` goes
  to the core, and the core's ``fp_dbg_req_o`` drives ``dbg_fp_req_i``. The core clock
  enable also includes the debug module's halt request and the core's halted state.

What was run
------------

* Verilator 5.052 ``--lint-only -Wall`` (with ``lint/*.vlt``) and slang on ``nj_stream``,
  ``nj_fpss`` and ``nj_core_complex`` at edge_main and sensor_node, through build-only
  wrappers that select the configuration: clean. Waivers in ``lint/fpss.vlt``.
* Yosys ``read_slang``, ``hierarchy -check``, ``proc``, ``check -assert`` and a latch check
  (only the clock-gate latches) on the same three tops at both configurations: clean.
* Designer's smoke bench (build only, not a unit bench): ``nj_fpss`` with the real
  ``nj_fpu``, the stream units and a fixed-latency TCDM model, bound checkers on, random
  initial state, seeds 1 to 3, with and without random grant back-pressure (70 %), at both
  configurations: dot product of 64 elements from two read streams (unrolled ``fmadd.d``,
  ``frep.o`` with one staggered instruction, ``frep.o`` with a four-instruction body), a
  read-plus-write stream loop, element repeat, ``fld``/``fsd``, ``fmv.x.w``, ``fflags``
  accumulation, ``flt``, ``fdiv``, a stream job waiting in the shadow, an abort from a stream
  element with ``err`` (CAUSE 2, discard response for the queued ``feq``, ``ERROR``
  status), the core's abort request cutting a body (CAUSE 5), and an FP load with an error
  response (CAUSE 3, sticky bus error, destination released, cleared by ``nj_fpstat``).
  All pass.
* The FP subsystem bench (``dv/unit/fpss``, written by another team member from this
  chapter, at edge_main; ``dv/unit/fpss_sensor_node`` at sensor_node): all tests pass at
  edge_main (random programs with streams, FREP, aborts, CSRs, NaN-boxing, back-pressure,
  reset under traffic; ``fpss_stagger_fields``: staggering of every body format against
  the issue trace's words; the dot product at 1.000 FPU operations per cycle;
  ``fpss_load_use``: load-to-use latency 4 cycles, 3 before the response input register).
  The stream bench (``dv/unit/stream``): all 10 tests pass.
* Top level: ``dot_fp64`` (0.9964 FPU operations per cycle at edge_main, 0.498 at
  sensor_node), ``gemm`` (94.7 % and 48.6 % FPU utilization), ``frep_ldst``,
  ``frep_abort_stream`` and ``frep_sync_stall`` at both configurations and
  ``isa_fp_arith`` at edge_main pass with the RTL of that time. With this release's RTL
  (seeds of ``dv/tests/top.list``): ``dot_fp64`` 0.9961 at edge_main (4112 loop cycles)
  and 0.7455 at sensor_node (2747), ``gemm`` 95.7 % and 68.1 %.
* Timing: ``nj_core_complex`` synthesized as a partition with the project's flow
  (``syn/part``), edge_main, timed with OpenSTA at the ASAP7 slow corner before placement.
  Before the response input register: worst slack -362 ps, every failing endpoint in S0 and
  the sequencer, the worst paths from the TCDM response's error bit and from the FPU's
  output queue read pointer, both through the ``nj_fpstat`` abort into the sequencer's
  instruction select. After it (input register, CSR issue apart from the operand checks,
  instruction select from registers, FPU output from a register): S0 and the sequencer
  have 465 ps or more, the load-error abort 620 ps; the worst FP subsystem path was the
  FMA's result into the FPU output register slice (-22 ps), now one mux shorter (FPU
  chapter): ``nj_fpu`` synthesized alone with it has +39 ps on that path, every other
  register-to-register path more. The core complex synthesized with that RTL: -106.4 ps,
  314 failing endpoints, all the FP64 FMA lane's stage 4 (``magnitude_s3_q`` through the
  leading-zero count, shift and rounding into ``i_out_slice`` and ``i_out_queue``); BC hold
  +30.8 ps; 215,778 cells, 28,147 um2. With the normalization amount moved to stage 3 (FPU
  chapter), timed on that core complex netlist with its three FMA lanes replaced by the
  lanes of ``make synth SYN_PART=nj_fpu_fma`` (same flow, hierarchical, identical lane
  ports): the FMA path into the output slice has +664 ps (from ``norm_s3_q``, the stage 3
  shift amount, of the FP64 lane), stage 3 +732 ps; the partition's worst path is then a
  stream path unchanged by it (``u_issue/s0_q`` into ``gen_stream[1]`` ``u_agen/cnt_q``,
  +138.7 ps, also +138.7 ps before); BC hold +30.8 ps; about 217,095 cells and 28,294 um2.
  A full re-synthesis of the core complex with this RTL is still to be run.
* Layout screens at sensor_node (the flow's synthesis of each partition, then OpenSTA at
  the slow corner with the partition's SDC and 250 ps of clock latency on every internal
  register clock pin, as after clock-tree synthesis; the ports keep the clock root).
  ``nj_fpu`` (its ``syn/pnr`` config): no violation, worst +116.1 ps (``out_valid_o``;
  +119.2 ps before these changes, also clean); without the latency +364.6 ps (an FMA
  stage 1 register fed through the forwarding mux; +369.2 ps before, at ``out_valid_o``);
  20,845 cells (20,730 before). ``nj_fpss`` with the FPU inside (``syn/part`` config with
  ``NJ_TOP=nj_fpss``, the sensor_node record and the ``nj_fpss`` partition SDC; its own
  layout config needs the FPU's abstract): no violation, worst +6.7 ps
  (``strm_rd_valid_i`` through S0's operand take into ``strm_wr_reserve_o``, a budgeted
  input-to-output path), the same without the latency; 46,828 cells. Before these changes
  the same screen had 41 violating endpoints: ``strm_wr_reserve_o`` -127.9 ps (from the
  FPU's output valid through the write-back bypass and the issue decision),
  ``strm_wr_push_o`` -40.5 ps (FPU output valid and tag decode), ``fpu_clk_en_o``
  -30.7 ps (OR of S1 valid and the FPU's ``busy_o``), ``trace_fp_wb_o[63:33]`` -21.4 ps
  (one merged register of the constant NaN-box driving 32 ports), ``strm_rd_pop_o``
  -13.7 ps (S0's decode of the source classes); and the late-forwarding mux drove the
  FPU's operand inputs from the FPU's own output, against the FPU partition's input
  budget. The FP subsystem and FPU benches (both configurations) and the sensor_node
  ``dot_fp64``, ``axpy``, ``gemm``, ``frep_*`` and ``fpss_*`` runs give the same PERF
  figures before and after. The FPU bench at sensor_node passes on the synthesized
  ``nj_fpu`` netlist (``make pnr-smoke`` with that netlist in place of the routed one); before
  the square-root exponent was written bitwise, 350 of 20,800 results differed there, all
  square roots with an exponent one too large.
* Measured at edge_main without conflicts: 64 ``fmadd.d`` fed by two streams issue in 64
  cycles (1.0 FPU operation per cycle, dependent FMA four cycles after its producer); a read
  stream delivers 64 elements in 64 cycles (1.0 element per cycle). At sensor_node
  (2-entry FIFO): 0.5 element per cycle, 64 ``fmadd.s`` in 126 cycles.
