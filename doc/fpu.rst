FPU microarchitecture
=====================

``nj_fpu`` executes the floating-point operations of one core complex. The FP subsystem
(``nj_fpss``) issues at most one operation per cycle to it; results return on one output,
possibly out of order between units, each with the tag of its request. Types, operation codes,
formats, rounding modes and flags are those of ``nj_fp_pkg``.

Operations and formats
----------------------

==================  ==================================  ===============  ==========================
unit                operations (``nj_fpu_op_e``)         formats          latency (cycles)
==================  ==================================  ===============  ==========================
FMA                 Fmadd, Fmsub, Fnmsub, Fnmadd,        S, D, Vs         4, one operation per cycle
                    Add, Sub, Mul
non-computational   Sgnj, Sgnjn, Sgnjx, Min, Max         S, D, Vs         4, one operation per cycle
                    Feq, Flt, Fle, Class                 S, D
conversion          F2F (S to D, D to S), F2I, I2F       S, D             4, one operation per cycle
                    (signed and unsigned 32-bit)
divide/sqrt         Div, Sqrt                            S, D, Vs         variable, see below
==================  ==================================  ===============  ==========================

Formats: ``FpFmtS`` (FP32, operands and result in bits [31:0], upper bits of the result zero),
``FpFmtD`` (FP64), ``FpFmtVs`` (two independent FP32 lanes in [63:32] and [31:0]; the flags are
the OR of both lanes). With ``Cfg.Flen == 32`` only the FP32 datapaths are built; ``FpFmtD``
and ``FpFmtVs`` requests are not issued in that configuration and their results are undefined.
Compare, classify and the conversions are defined for ``FpFmtS`` and ``FpFmtD`` only.

Integer results (Feq, Flt, Fle, Class, F2I) are returned in [31:0] and sign-extended into
[63:32]. I2F takes its integer in [31:0] of operand 0. Add and Sub use operands 0 and 1
(op0 + op1, op0 - op1); Mul uses operands 0 and 1; Sqrt uses operand 0.

Datapaths by format
-------------------

Every arithmetic unit is built from lanes parameterized by exponent and fraction width
(``ExpBits``, ``ManBits``): an FP64 lane (built only when ``Cfg.Flen == 64``), FP32 lane 0
(scalar FP32 and SIMD lane 0) and FP32 lane 1 (SIMD lane 1, built only when
``Cfg.Flen == 64``). Only the lane or lanes of the operation's format load their stage
registers; the others hold their state.

Departure from the architecture: the architecture places FP64, FP32 and SIMD on one FMA
datapath. Here FP32 and SIMD use their own FP32 lanes beside the FP64 lane, so the 53x53
array carries no format multiplexers in its compression tree and each lane rounds at one
fixed position; the cost is the area of two 24x24 arrays and their adders (about two fifths
of the FP64 lane). The same organization by format is what the next release needs to add
FP16 and FP8 lanes.

Issue, latency and result arbitration
-------------------------------------

Naming: a register ending ``_sN_q`` closes stage N; combinational signals carry the suffix
of the registers they are computed from (``_s0`` for logic on the request port).

* ``in_ready_o`` is a register output and does not depend on the operation presented. A
  request is accepted when ``in_valid_i && in_ready_o``.
* The three pipelined units (FMA, non-computational, conversion) all have latency
  ``FmaLatency`` (4): an operation accepted in cycle *t* has its result valid on
  ``out_valid_o`` in cycle *t* + 4 when the output is not back-pressured. The
  non-computational unit computes in its first stage and carries the result through the
  remaining stages; the common latency means an operation accepted in cycle *t* is the only
  pipelined operation completing in cycle *t* + 4, so fixed-latency results never collide and
  no slot table or per-unit issue check is needed.
* Stage 1 of each pipelined unit works on the request port, which the FP subsystem drives
  from a register; stages 1 to 3 end in unit registers; stage 4 ends in the output queue.
* Late forwarding: an operand ``j`` with ``in_fwd_i[j]`` set is taken from this cycle's
  ``out_rsp_o.result`` (the output register) instead of ``in_req_i``: NaN-boxed to 64 bits
  when ``in_fwd_mode_i[j][0]`` is set, then, when ``in_fwd_mode_i[j][1]`` is set, unboxed
  (``[31:0]`` with ``[63:32]`` zero, or ``CanonNanS`` if the upper half is not all ones), as
  the FP subsystem's register file and operand read would give it. The FP subsystem sets
  the flag only in a cycle where the producer's result is on the output (FP subsystem
  chapter); the mux sits in front of the units' first stage, so every input port is a
  register output of the FP subsystem and the forwarding path lies inside this block.
* Output queue of ``OutDepth`` = ``FmaLatency`` + 2 = 6 entries: a fall-through ``nj_fifo``
  of 5 entries in front of a two-entry register slice (an output register and a skid
  register, the logic of ``nj_skid_buffer``), so ``out_valid_o`` and ``out_rsp_o`` leave a
  register (the FP subsystem's write-back, bypass and hazard clear start from it) and a
  result written in cycle *t* still leaves in *t* + 1. Beside the output register,
  ``out_strm_push_o`` (one bit per stream, reset, cleared when the output register empties)
  is loaded with the decode of the tag entering it in the FP subsystem's layout
  (``nj_fpss_pkg``: destination kind ``tag[6:5]`` = write stream, stream ``tag[1:0]``), so
  the FP subsystem's stream push strobes leave a register; the tag is otherwise opaque to
  the FPU. The FIFO holds
  an entry only while the slice holds one, so with at most ``OutDepth`` results held the
  FIFO is never full at a push. A credit
  counter counts pipelined operations in flight plus queued results. ``in_ready_o`` for the
  next cycle is high only when the counter, after this cycle's accept, push and pop, leaves
  room for one more result. Pipelines therefore never stall: output back-pressure stops only
  the acceptance of new operations, no result is lost, and with ``out_ready_i`` high the
  counter settles at four or five and the FMA accepts one operation per cycle.
* The divide/square-root unit has a one-entry input register and one engine. Its result waits
  in the engine until a cycle in which no pipelined result enters the queue and the credit
  counter has room; it then enters the queue and takes a credit. If the engine's result is
  waiting and the next three write slots are already taken by pipelined operations,
  ``in_ready_o`` is dropped for one cycle, which frees a write slot four cycles later; the
  divider therefore cannot be starved by a stream of FMAs.
* ``in_ready_o`` is also low while the divide input register is full and the engine will not
  take its operation in the next cycle. Other operations are then held as well (in-order
  issue in the FP subsystem would stop behind the waiting division anyway).
* ``busy_o`` (register output) is high while any accepted operation has not left the output
  queue.

Divide and square root
----------------------

Radix-2 restoring digit recurrence, one quotient (root) bit per cycle, no ``/`` operator.
One engine lane per format (FP64, FP32 lane 0, FP32 lane 1); a SIMD operation runs both FP32
lanes in parallel. Per operation:

1. The accepted operation waits one cycle in the input register; the idle engine takes it.
2. Prenormalization (1 cycle): leading-zero count and shift of subnormal significands,
   exponent difference (division) or halved exponent (square root: the arithmetic shift
   right by one of the unbiased exponent, written bitwise; an odd exponent doubles the
   radicand), special cases (NaN, infinity, zero, 0/0, inf/inf, x/0, negative root),
   which skip the iterations.
3. Iterations: p + 3 quotient bits for division (the quotient of two normalized significands
   lies in (1/2, 2)), p + 2 root bits for the square root; each cycle one (p + 5)-bit
   subtraction. The remainder gives the sticky bit.
4. Exponent and denormalization (1 cycle), rounding and packing (1 cycle), then the result
   waits for a write slot.

Measured latency from acceptance to ``out_valid_o`` with the output not back-pressured:

===========  ========  ===========
format       division  square root
===========  ========  ===========
FP32, SIMD   33        32
FP64         62        61
===========  ========  ===========

A special case completes in 4 cycles. The engine does not block the pipelined units; a
second division waits in the input register and holds issue only while it waits.

FMA pipeline
------------

One lane per format; p = ``ManBits`` + 1, datapath width W = 3p + 5 (FP64: 164 bits).

1. Unpack (hidden bit, subnormal exponent 1, class of each operand), effective signs of the
   product and addend from the operation, product exponent, addend alignment amount and
   special results (NaN, infinity, invalid). The p x p significand product is formed as p
   partial products (AND array) and reduced by 3:2 carry-save levels to four rows.
2. The four rows and the aligned addend (inverted for effective subtraction) are reduced to
   two rows. Alignment shifts the addend right from a position 3 bits above the product's
   most significant bit; bits shifted out form the addend sticky bit.
3. Carry-propagate addition of the two rows (sum and sum + 1), selection of the magnitude
   (one's complement when the result is negative, sum + 1 when positive and no addend sticky)
   and the result sign; then the normalization amount: a leading-zero count of the magnitude
   with a marker bit ORed in at the shift limit (the position whose normalization would take
   the exponent to 1; the marker is decoded from the stage 2 register's exponent, off the
   adder's path), so the count is already limited and no comparison follows it; the leading
   bit after the shift (a set magnitude bit at or above the marker); the rounding sign with
   the exact-zero rule (+0, or -0 when rounding down, for an exact zero sum of opposite
   signs). The stage 3 registers hold the magnitude, the shift amount, the leading bit, the
   rounding sign and the sticky bit.
4. Normalization left shift by the registered amount (this produces subnormal results
   directly), the exponent (top exponent minus the shift, 1 for an empty count), the sticky
   bit from the unshifted magnitude under a mask decoded from the shift amount (beside the
   shifter rather than after it), rounding, packing, overflow and the special-result mux.
   In ``nj_fpu_round`` the incremented fraction and exponent and both overflow outcomes are
   formed beside the round-up decision, which only selects among them. Stage 4 ends in the
   output queue.

Range handling: when the addend exceeds the product by more than the gap, the addend stays at
the top of the datapath and the product, three bits below the addend's last place, can only
affect the sticky bit and the borrow, which the exact wide sum handles. A product exponent
below the smallest subnormal by more than p + 3 is raised to that bound for the same reason,
so the normalization shift is always a left shift. Two guard bits below the product keep the
round bit inside the datapath when one bit cancels.

Subnormal inputs and outputs take the same path at full speed. Add and Sub use a
multiplicand of 1.0; Mul uses an addend of zero with the product's sign, so an exact zero
product keeps its sign in every rounding mode.

Conversion pipeline
-------------------

1. Unpack the FP source, or take the integer magnitude (two's complement negated when signed
   and negative).
2. Leading-zero count and normalization of the 64-bit source significand.
3. To FP: target exponent and, for FP64 to FP32, denormalization with sticky. To integer:
   right shift to the integer position with round and sticky bits.
4. Rounding and packing; for F2I, rounding, negation and saturation in one adder.

F2I follows RISC-V: NaN and positive out-of-range values give the largest integer of the
type, negative out-of-range values the smallest (0 for unsigned); invalid (NV) is raised and
inexact is not. A negative value that rounds to zero converts to 0 with NX for unsigned.
F2F from FP32 to FP64 and I2F to FP64 are exact.

Rounding and flags
------------------

All five modes (RNE, RTZ, RDN, RUP, RMM) are applied in every rounding unit by one shared
rounder (``nj_fpu_round``). Flags use the ``nj_fp_pkg`` positions:

* NV: signalling NaN operand of an arithmetic or conversion operation; infinity times zero in
  the FMA (also when the addend is a quiet NaN); addition of opposite infinities; 0/0 and
  inf/inf; square root of a negative non-zero number; F2I of NaN or out of range; Flt and Fle
  with any NaN operand; Feq, Min and Max with a signalling NaN operand.
* DZ: division of a finite non-zero number by zero.
* OF: the rounded result with unbounded exponent exceeds the largest finite number (NX is also
  set; the result is infinity or the largest finite number, by rounding mode and sign).
* UF: the result is tiny after rounding (the RISC-V rule) and inexact.
* NX: the rounded result differs from the exact result.

NaN and signed-zero rules
-------------------------

* Every arithmetic and conversion result that is a NaN is the canonical NaN
  (``CanonNanS``, ``CanonNanD``, per lane for SIMD); NaN payloads are not propagated.
* Sign injection works on the bit patterns and does not canonicalize NaNs.
* Min and Max (F extension version 2.2): if both operands are NaN the result is the
  canonical NaN; if one is NaN the result is the other operand; -0 is less than +0.
* Feq is quiet (NV only for a signalling NaN); Flt and Fle signal on any NaN. An operand pair
  with a NaN compares false.
* An exact zero sum of operands of opposite sign is +0, and -0 in RDN; a zero sum of
  operands of equal sign keeps that sign.

Interface
---------

===================  ===  ===================  ===================================================
port                 dir  type                 function
===================  ===  ===================  ===================================================
``clk_i``            in                        clock
``rst_ni``           in                        asynchronous active-low reset of control state
``in_valid_i``       in                        request valid
``in_ready_o``       out                       request accepted (register output)
``in_req_i``         in   ``nj_fpu_req_t``     operation, formats, rounding mode, operands, tag
``in_fwd_i``         in   ``logic [2:0]``      operand ``j`` is this cycle's result (forwarding)
``in_fwd_mode_i``    in   ``[2:0][1:0]``       per operand: bit 0 NaN-box, bit 1 then unbox
``out_valid_o``      out                       result valid (output queue head)
``out_ready_i``      in                        result taken
``out_rsp_o``        out  ``nj_fpu_rsp_t``     result, flags, tag
``busy_o``           out                       an accepted operation has not left the FPU
``out_strm_push_o``  out  ``[NumStreams]``     result valid for write stream ``s`` (register)
===================  ===  ===================  ===================================================

The FP subsystem must keep tags of operations in flight unique; the FPU returns them
unchanged. Results of different units may complete out of order.

Verification hooks
------------------

``dv/assert/fpu`` binds ``nj_fpu_checker`` to ``nj_fpu``: request (after late forwarding)
and result handshake stability, ``out_strm_push_o`` equal to the valid result's tag decode,
no push into a full output queue, tags unique among operations in flight, one result per
accepted operation, and ``busy_o`` low only when nothing is in flight.

What was run
------------

* The layout screen of the ``nj_fpu`` partition, its plain pre-placement timing and the FPU
  bench on its synthesized netlist: FP subsystem chapter, "What was run".
* Lint: Verilator ``-Wall`` (with ``lint/pkg.vlt`` and ``lint/fpu.vlt``) and slang on
  ``nj_fpu`` for edge_main and, through a wrapper, sensor_node; Yosys ``read_slang``,
  ``proc``, ``check -assert`` on both.
* Designer's spot checks against softfloatpy (random operands biased to zeros, subnormals,
  infinities, NaNs, exponent extremes, cancellation and operands near the subnormal and
  overflow thresholds; all five rounding modes; random request gaps and output
  back-pressure; random initial state; bound checkers on): 100,000 operations of every kind
  in all formats, 100,000 FMA and conversion operations at full rate, 20,000 divisions and
  square roots, 100,000 FMA operations near the range limits, and 50,000 operations in
  sensor_node. All results and flags matched. These checks are not the unit's test bench.
* Measured: pipelined operations issue at 1.0 cycle per operation with the output ready;
  latency 4 cycles; division and square root as in the table above.
* Synthesis of the FMA unit at the ASAP7 slow corner: see below.

Synthesis of the FMA
--------------------

``syn/fpu/config.mk`` synthesizes ``nj_fpu_fma`` (edge_main: the FP64 lane and both FP32
lanes) inside ``nj_fpu_fma_syn_top``, which registers the request at its input (as the FP
subsystem's issue register does) and the stage 4 result at its output (as the output queue
does), with the OpenROAD flow (``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``);
``syn/fpu/sta.tcl`` times the netlist with OpenSTA at 2.0 ns, slow-corner (SS) RVT
libraries, ideal clock, no wire parasitics:

* With the current pipeline (normalization amount in stage 3): 4,995 um2 of cells (40,597
  cells), 750 um2 of them sequential. Worst arrival per stage: stage 1 1,179 ps (FP32 lane
  0, from the request register), stage 2 771 ps, stage 3 1,178 ps (FP64 lane, the sum's
  leading-zero count into the shift-amount register), stage 4 1,166 ps (FP64 lane, from the
  shift-amount register through the shifter and the rounding select into the result
  register). Worst slack +803 ps.
* The previous split (leading-zero count and its limit compare in stage 4), synthesized the
  same way: 5,047 um2 (40,948 cells); stage 3 964 ps, stage 4 1,660 ps (from
  ``magnitude_s3_q`` through the leading-zero count, the normalization shift and the
  rounding increment), slack +320 ps. Inside the core complex the same stage 4 path also
  crosses the FPU's result select and output queue and failed by 106 ps; see the FP
  subsystem chapter for the core complex partition's figures.
* ``nj_fpu_fma`` as a partition (``make synth SYN_PART=nj_fpu_fma``: hierarchical, as in the
  core complex; the result leaves on ports): the stage 4 result reaches ``result_o`` at
  1,148 ps (previous split 1,773 ps), stage 3 ends at 1,248 ps (1,267 ps); 7,429 um2,
  57,059 cells (7,299 um2, 55,619 cells).
* Placement and wiring were not run, so the margin after layout is not known. Stage 2
  still has the slack to take the last carry-save levels from stage 1.
* ``syn/fpu/sta.tcl`` looks for stage 4 registers named ``out_result_o_reg*``; this Yosys
  names them ``out_result_o[i]``, so its per-stage list omits stage 4 (the figures above
  use the pattern ``out_result_o*``).
