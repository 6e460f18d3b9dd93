Custom instructions and CSRs
============================

This chapter fixes the encodings of the cluster's own instructions (major opcode custom-1,
``0101011``) and the custom machine CSRs (``0x7C0`` to ``0x7FF``). The integer core decodes
all of them; the FP subsystem and the stream units code against the fields given here.
Assembler syntax uses ``.insn``; bit ranges are of the 32-bit instruction word.

Custom-1 instruction formats
----------------------------

``funct3`` (bits ``[14:12]``) selects the instruction. Every field marked "0" must be zero;
any other value, and any ``funct3`` not listed, is a malformed instruction and raises an
illegal-instruction exception (``mcause`` 2, ``mtval`` = instruction word) in the core.

=========  ==========  ==================================================================
funct3     mnemonic    handled by
=========  ==========  ==================================================================
``000``    ``scfgr``   core execute stage, stream configuration port (not offloaded)
``001``    ``scfgw``   core execute stage, stream configuration port (not offloaded)
``010``    ``frep.o``  offloaded to the FP subsystem (outer repetition)
``011``    ``frep.i``  offloaded to the FP subsystem (inner repetition)
``1xx``    reserved    illegal instruction
=========  ==========  ==================================================================

Stream configuration read and write (R-type)::

   31      25 24  20 19  15 14 12 11   7 6       0
  +----------+------+------+-----+------+---------+
  | 0000000  | rs2  |  0   | 000 |  rd  | 0101011 |   scfgr rd, rs2
  | 0000000  | rs2  | rs1  | 001 |  0   | 0101011 |   scfgw rs1, rs2
  +----------+------+------+-----+------+---------+

* ``rs2`` holds the configuration address: bits ``[4:0]`` the register index inside the
  unit, bits ``[6:5]`` the stream unit index. Bits ``[31:7]`` are ignored.
* ``scfgw`` writes the value of ``rs1`` to the addressed register. ``scfgr`` writes the
  register's value to ``rd``.
* A stream index at or beyond ``Cfg.NumStreams`` is completed by the core alone: the write
  is ignored and the read returns 0.
* ``scfgr`` with ``rd`` = ``x0`` still performs the read (no side effect in any register).
* Neither instruction depends on ``mstatus.FS``.
* ``.insn r 0x2b, 0, 0, rd, x0, rs2`` is ``scfgr``; ``.insn r 0x2b, 1, 0, x0, rs1, rs2`` is
  ``scfgw``.

Ordering: ``scfgw`` and ``scfgr`` execute in program order with the core's own instructions
and take effect in the stream unit when the port accepts them. They are not ordered against
offloaded FP instructions still queued in the FP subsystem: software that reconfigures a
stream in use waits for it (status polling) or executes ``fence`` first.

FP repetition (``frep.o``, ``frep.i``)::

   31  29 28  25 24  20 19  15 14 12 11   7 6       0
  +------+------+------+------+-----+------+---------+
  | scnt | smsk | blen | rs1  | 01o |  0   | 0101011 |
  +------+------+------+------+-----+------+---------+

========  ===========  =============================================================
field     bits         meaning
========  ===========  =============================================================
``scnt``  ``[31:29]``  stagger count minus 1 (stagger count 1 to 8)
``smsk``  ``[28:25]``  stagger mask: bit 25 ``rd``, 26 ``rs1``, 27 ``rs2``, 28 ``rs3``
``blen``  ``[24:20]``  body length minus 1 (body of 1 to 32 instructions)
``rs1``   ``[19:15]``  integer register holding the iteration count minus 1
``o``     ``[12]``     0: ``frep.o`` (repeat the whole body), 1: ``frep.i`` (repeat
                       each instruction of the body before the next)
========  ===========  =============================================================

* The body runs ``rs1 + 1`` times (``rs1`` unsigned, 33-bit sum: 0, and ``rs1`` = ``x0``,
  run it once; ``0xFFFF_FFFF`` runs it 2**32 times). There is no zero-iteration form:
  software that may have no work branches around the ``frep`` and its body.
* In repetition ``i`` (from 0), every field selected by ``smsk`` that names a register is
  replaced by ``(field + (i mod (scnt + 1))) mod 32``; the others stay as they are. In
  every body instruction ``rd`` and ``rs1`` name FP registers; ``rs2`` does except in
  ``fsqrt``, ``fcvt.s.d``, ``fcvt.d.s``, ``vfsqrt.s`` and ``vfsum.s`` (a format or function
  field there); ``rs3`` (bits ``[31:27]``) only in the R4 formats (MADD, MSUB, NMSUB,
  NMADD, custom-2), as those bits are ``funct5`` elsewhere. With ``smsk`` = 0 nothing is
  staggered.
* ``blen + 1`` greater than ``Cfg.RepBufEntries`` is malformed (illegal instruction).
* ``frep`` is an FP instruction: with ``mstatus.FS`` = Off it is illegal.
* Offload payload: ``instr`` the instruction word, ``op_a`` the value of ``rs1``, ``op_b``
  0, ``int_result`` 0.
* The body is the ``blen + 1`` instructions that follow ``frep`` in program order. Each must
  be an FP computational instruction without integer operand or result (opcodes
  ``OP-FP``, ``MADD``, ``MSUB``, ``NMSUB``, ``NMADD`` other than compare, classify,
  ``fmv.x.w``, ``fmv.w.x``, ``fcvt.w*``/``fcvt.wu*`` and ``fcvt.*.w``/``fcvt.*.wu``).
  Any other instruction in the body (including FP loads and stores, FP CSR accesses,
  another ``frep``, and an FP instruction with an invalid rounding mode) raises an
  illegal-instruction exception on that instruction. After any trap inside the body
  (that one, or an instruction access fault) the core offloads one abort request
  (``csrrw x0, nj_fpstat, x0`` as ``instr`` with ``op_a`` = ``0x15``, that is ABORT with
  CAUSE 5, see ``nj_fpstat``) before any later offload, so the FP subsystem discards the
  partial body: the body instructions offloaded before the trap complete their current pass
  (repetition 0 in outer mode, all their repetitions in inner mode) and nothing is repeated
  after that; ``nj_fpstat`` then reads ``ABORTED`` with ``CAUSE`` 5. If an abort has
  already discarded the rest of the body (an FP-side abort or a halt's debug abort while the
  body was being offloaded, FP subsystem chapter, Abort), the request is discarded with it
  and ``CAUSE`` keeps that abort's value. A handler that returns past the trapping
  instruction runs the rest of the body as ordinary instructions.
* From ``frep`` until its last body instruction has been offloaded the core takes no
  interrupt; the window is bounded by fetch alone.
* Example: ``.insn r 0x2b, 2, 0x31, x0, a0, x3`` is ``frep.o a0`` with ``blen`` = 3 (four
  body instructions; the R-type ``rs2`` field, bits ``[24:20]``, carries ``blen``),
  ``smsk`` = 1 (``rd`` staggered) and ``scnt`` = 3 (four accumulators): the R-type
  ``funct7`` (bits ``[31:25]``) is ``scnt << 4 | smsk``.

Stream unit register indices
----------------------------

Index ``reg_idx`` of ``nj_scfg_req_t`` (five bits). Each stream unit has the same map.
Dimension ``d`` runs from 0 (innermost) to ``Cfg.StreamDims - 1``; indices of dimensions the
configuration does not implement read 0 and ignore writes.

=========  ==============  ===========================================================
index      name            meaning
=========  ==============  ===========================================================
0          ``status``      read: bit 0 busy (a job runs), bit 1 shadow full (a launch
                           would wait), bit 2 done (the last launched job completed,
                           cleared by a launch), bit 3 error (bad configuration or an
                           error response, sticky); a write with bit 3 set clears error
1          ``repeat``      element repeat count minus 1 (each element delivered
                           ``repeat + 1`` times)
2 + d      ``bound[d]``    iterations of dimension ``d`` minus 1
6 + d      ``stride[d]``   signed byte stride of dimension ``d``: element address is
                           ``base + sum(i[d] * stride[d])`` (absolute, not relative to
                           the inner dimensions)
10         ``idx_cfg``     indirect mode: bits ``[1:0]`` ``IDX_SIZE`` (0 8-bit, 1 16-bit,
                           2 32-bit unsigned indices, 3 reserved), bits ``[6:4]``
                           ``SHIFT`` (0..7), bit 8 ``INDIRECT``; other bits read 0;
                           reset 0
11         ``data_base``   indirect mode: byte address of element 0 of the data array
12..23     reserved        read 0, writes ignored
24 + d     ``rptr[d]``     write: launch a read job with ``d + 1`` dimensions from byte
                           address ``base`` = value; read: base of the last launch
28 + d     ``wptr[d]``     write: launch a write job with ``d + 1`` dimensions; read:
                           base of the last launch
=========  ==============  ===========================================================

* A launch copies ``repeat``, ``bound`` and ``stride`` into the job, so the next job can be
  configured while one runs. A launch while the shadow job is full is not accepted
  (``scfg_ready`` low) until the running job finishes: the core's ``scfgw`` stalls.
* The element is ``Cfg.Flen`` bits; base and strides must be multiples of ``Flen/8``. A job
  whose address leaves the TCDM or is misaligned sets ``error`` and accesses nothing past
  the check; behaviour and error reporting are in the stream chapter.
* Indirect streams need no instruction of their own. A launch (``rptr[d]`` or ``wptr[d]``,
  ``d`` = 0 or 1) made while ``idx_cfg.INDIRECT`` is 1 starts a gather (``rptr``) or a
  scatter (``wptr``): the value written is the byte base of the index array, which
  ``bound[0..d]`` and ``stride[0..d]`` walk (byte strides, index addresses aligned to the
  index size); element ``k`` is at ``data_base + (index[k] << SHIFT)``. The job copies
  ``idx_cfg`` and ``data_base`` at launch. ``d`` >= 2 with ``INDIRECT`` set, or an
  ``IDX_SIZE`` of 3 (or one the configuration does not support), is a configuration error
  (nothing accessed). An element whose address is outside the TCDM or misaligned, or whose
  index word is uncorrectable, is an error element: a gather delivers it with ``err``
  (raised only if popped), a scatter does not write it and sets ``error`` and the FP
  subsystem's sticky bus error. ``status.BUSY`` covers index fetches in flight; ``fence``
  waits for them (stream chapter).

Typical gather of ``n`` FP64 elements through 32-bit indices on stream 0::

  scfgw  (2 | 3 << 4 | 1 << 8), idx_cfg     # 32-bit indices, SHIFT 3, INDIRECT
  scfgw  data,  data_base
  scfgw  n - 1, bound[0]
  scfgw  4,     stride[0]                   # index stride in bytes
  scfgw  idx,   rptr[0]                     # launch: gather
  scfgw  0,     idx_cfg                     # later launches are affine again

Custom CSRs
-----------

==========  ===================  ==========  ================================================
address     name                 where       meaning
==========  ===================  ==========  ================================================
``0x7C0``   ``nj_ssr``           offloaded   bit 0: stream semantics enable (``ft0`` ..
                                             ``ft<NumStreams-1>`` are streams); other bits
                                             read 0. Writing 0 discards unconsumed stream
                                             FIFO entries without fault.
``0x7C1``   ``nj_fpstat``        offloaded   FP abort and status, below.
``0x7C2``   ``nj_memerr_addr``   core        byte address of the first logged imprecise
                                             memory error; read-only (writes ignored).
``0x7C3``   ``nj_memerr``        core        imprecise memory-error log, below; any write
                                             clears it.
==========  ===================  ==========  ================================================

Every other address in ``0x7C0`` to ``0x7FF`` is illegal. ``nj_ssr`` and ``nj_fpstat``
follow the FP CSR rules: illegal with ``mstatus.FS`` = Off, offloaded in program order,
``int_result`` = 1 when ``rd`` is not ``x0``.

``nj_fpstat`` (``0x7C1``):

=========  ===========  ==================================================================
bits       field        meaning
=========  ===========  ==================================================================
0          ``ABORT``    write 1: discard the FP instructions offloaded after this write
                        and still queued when it executes (it executes after every older
                        loop has finished); reads 0
1          ``ABORTED``  set by any abort; cleared by writing 0 to it
4:2        ``CAUSE``    cause of the last abort, written by aborts only (meaningful
                        while ``ABORTED``; clearing ``ABORTED`` keeps it): 1 software
                        write, 2 stream read error, 3 FP load error, 4 debug halt,
                        5 illegal instruction in an FREP body. A write with ``ABORT`` = 1
                        records the written ``CAUSE`` if it is not 0, else 1.
31:5       0            read 0
=========  ===========  ==================================================================

``nj_memerr`` (``0x7C3``), the log of errors the memory returned for the core's own
loads, stores and AMOs (imprecise; the instruction has retired):

=========  =============  ================================================================
bits       field          meaning
=========  =============  ================================================================
0          ``VALID``      an error is logged; while set the core's bus-error interrupt
                          (``mip`` bit 17) is pending
1          ``OVERFLOW``   a further error arrived while ``VALID`` (not logged)
3:2        ``SOURCE``     0 TCDM, 1 peripheral port, 2 external path
4          ``STORE``      the access was a store or AMO (0: load or LR)
31:5       0              read 0
=========  =============  ================================================================

A CSR instruction that writes ``nj_memerr`` (``csrrw``/``csrrwi`` of any value,
``csrrs``/``csrrc``/``csrrsi``/``csrrci`` with a non-zero source) clears the whole log:
``VALID``, ``OVERFLOW``, ``SOURCE``, ``STORE`` and ``nj_memerr_addr`` become zero, whatever
the written value (no field is written with data). An error that arrives in the cycle of the
clearing write is logged after the clear (``VALID`` 1 with its own fields, ``OVERFLOW`` 0).
So ``csrrw rd, nj_memerr, x0`` reads and clears the log in one instruction without losing an
error: each error is either in the value read or in the log afterwards. Writes to
``nj_memerr_addr`` are ignored and clear nothing. The TCDM errors logged here are also
counted and logged cluster-wide by the control block (registers chapter, TCDM ECC log),
which a hart's write of ``nj_memerr`` does not clear.

Offload payload
---------------

For every offloaded instruction ``instr`` is the instruction word and ``op_b`` is 0 (no
offloaded instruction has an integer ``rs2``). ``op_a`` is the checked byte address for
``flw``/``fld``/``fsw``/``fsd``, the value of ``rs1`` for ``fmv.w.x``, ``fcvt.*.w[u]`` and
``frep``, and 0 otherwise unless stated below.


For ``fflags`` (``0x001``), ``frm`` (``0x002``), ``fcsr`` (``0x003``), ``nj_ssr`` and
``nj_fpstat``: ``instr`` is the instruction word, ``op_a`` is the write operand (the value
of ``rs1``, or the zero-extended ``uimm`` of the immediate forms), ``op_b`` is 0 and
``int_result`` is 1 when ``rd`` is not ``x0``. The FP subsystem applies the read-modify-
write semantics of the ``funct3`` (``csrrs``/``csrrc`` with ``rs1``/``uimm`` = 0 do not
write) and returns the old value over the sync path when ``int_result`` is 1.

Rounding-mode check
-------------------

``frm`` changes only through CSR instructions, so the core keeps an exact copy: it applies
every offloaded write of ``frm`` or ``fcsr`` (bits ``[7:5]``) at offload time, in program
order, with the same read-modify-write rule. An FP instruction with a rounding-mode field
raises an illegal-instruction exception when the field is 5 or 6, or when it is 7 (dynamic)
and the copy of ``frm`` holds 5, 6 or 7. The FP subsystem therefore never sees an invalid
mode.

Integer results of offloaded instructions
-----------------------------------------

``int_result`` is 1 for ``feq``, ``flt``, ``fle``, ``fclass``, ``fmv.x.w``, ``fcvt.w``,
``fcvt.wu`` (every format) and the CSR reads above, when ``rd`` is not ``x0``; the FP
subsystem returns exactly one sync response (or a ``discard`` after an abort) per
offload with ``int_result`` = 1, in offload order, and none for the others.

2xFP32 SIMD instructions
------------------------

With ``Cfg.Flen`` = 64 a 64-bit FP register can hold two independent FP32 values: lane 0 in
bits ``[31:0]``, lane 1 in bits ``[63:32]`` (``nj_fp_pkg::FpFmtVs``). The SIMD instructions
use the major opcodes custom-2 (``1011011``) and custom-3 (``1111011``). Their operands are
64-bit register values taken as they are (no NaN-box check, no NaN-boxing of the result),
except where stated. Each lane computes exactly what the scalar FP32 instruction of the same
name computes (rounding, canonical NaN, RISC-V ``fmin``/``fmax`` rules); the exception flags
of both lanes are OR-ed into ``fflags``. The rounding-mode field ``rm`` (bits ``[14:12]``) has
the scalar meaning and the scalar check (5 and 6 illegal, 7 dynamic with the ``frm`` check).
With ``Cfg.Flen`` = 32 every custom-2 and custom-3 encoding is an illegal instruction, as is
the base ISA's ``fmt`` = ``11`` (quad precision) everywhere, at both configurations.

Fused multiply-add (custom-2, R4-type)::

   31  27 26 25 24  20 19  15 14 12 11   7 6       0
  +------+-----+------+------+-----+------+---------+
  | rs3  | op  | rs2  | rs1  | rm  |  rd  | 1011011 |
  +------+-----+------+------+-----+------+---------+

=======  ================  ==============================================================
``op``   mnemonic          per lane ``l``
=======  ================  ==============================================================
``00``   ``vfmadd.s``      ``rd[l] = rs1[l] * rs2[l] + rs3[l]``
``01``   ``vfmsub.s``      ``rd[l] = rs1[l] * rs2[l] - rs3[l]``
``10``   ``vfnmsub.s``     ``rd[l] = -(rs1[l] * rs2[l]) + rs3[l]``
``11``   ``vfnmadd.s``     ``rd[l] = -(rs1[l] * rs2[l]) - rs3[l]``
=======  ================  ==============================================================

Assembler: ``.insn r4 0x5b, rm, op, rd, rs1, rs2, rs3`` (FP register names).

Two-operand group (custom-3, R-type)::

   31      25 24  20 19  15 14 12 11   7 6       0
  +----------+------+------+-----+------+---------+
  |  funct7  | rs2  | rs1  | f3  |  rd  | 1111011 |
  +----------+------+------+-----+------+---------+

===========  ======  ===============  ==================================================
funct7       f3      mnemonic         result
===========  ======  ===============  ==================================================
``0000000``  rm      ``vfadd.s``      ``rd[l] = rs1[l] + rs2[l]``
``0000100``  rm      ``vfsub.s``      ``rd[l] = rs1[l] - rs2[l]``
``0001000``  rm      ``vfmul.s``      ``rd[l] = rs1[l] * rs2[l]``
``0001100``  rm      ``vfdiv.s``      ``rd[l] = rs1[l] / rs2[l]``
``0101100``  rm      ``vfsqrt.s``     ``rd[l] = sqrt(rs1[l])``; ``rs2`` must be 0
``0010000``  0, 1,   ``vfsgnj.s``,    sign injection per lane (sign from ``rs2[l]``,
             2       ``vfsgnjn.s``,   negated, or the XOR of both signs)
                     ``vfsgnjx.s``
``0010100``  0, 1    ``vfmin.s``,     minimum, maximum per lane
                     ``vfmax.s``
``0110000``  0       ``vfcpka.s.s``   pack: ``rd[0] = rs1.s``, ``rd[1] = rs2.s``, where
                                      ``rs1.s`` and ``rs2.s`` are FP32 scalars with the
                                      NaN-box check (an improperly boxed source gives
                                      the canonical NaN in its lane); no flags
``0110100``  rm      ``vfsum.s``      horizontal sum: FP32 ``rd = rs1[0] + rs1[1]``,
                                      rounded by ``rm``, NaN-boxed (a scalar FP32
                                      result); ``rs2`` must be 0
===========  ======  ===============  ==================================================

Any other ``funct7``, and ``f3`` values not listed, are illegal instructions. Assembler:
``.insn r 0x7b, f3, funct7, rd, rs1, rs2`` (``rs2`` = ``f0``, i.e. field 0, for
``vfsqrt.s`` and ``vfsum.s``). ``dv/sw/nj_custom.h`` has the macros.

* All SIMD instructions are FP computational instructions: legal in an ``frep`` body.
* Stream semantics apply unchanged: a stream source delivers one 64-bit TCDM word, that is
  two FP32 elements (lane 0 at the lower address); a stream destination writes one 64-bit
  word. Streams feeding SIMD instructions use a stride of 8 bytes per word.
* A SIMD dot product of ``2N`` FP32 elements: zero the accumulators (``fcvt.d.w fa0,
  zero`` is +0.0 in both lanes), run ``N`` ``vfmadd.s`` on two streams (staggered
  accumulators), add the accumulators lane-wise with ``vfadd.s``, then ``vfsum.s`` gives
  the FP32 result; ``vfcpka.s.s`` builds a packed operand from two scalars (for example a
  bias or a scale factor in both lanes).
* The FPU executes a SIMD FMA-class operation on its two FP32 lanes in the same four-stage
  pipeline as scalar operations: one SIMD instruction per cycle is four flops per cycle
  for ``vfmadd.s``.
