Stream units
============

Each core complex has ``Cfg.NumStreams`` stream units (``nj_stream #(Cfg)``; 3 at edge_main,
2 at sensor_node). A unit is a TCDM master that walks an affine address pattern and turns it
into a FIFO of FP operands (read job) or writes a FIFO of FP results to memory (write job).
With stream semantics enabled, FP register ``f<n>`` (``ft<n>``) for n < ``Cfg.NumStreams``
is stream unit n in the FP subsystem (FP subsystem chapter, issue stage).

Files (``rtl/stream/stream.f``): ``nj_stream`` (configuration registers, job and shadow job,
request register, response tracking), ``nj_stream_agen`` (address generator),
``nj_stream_fifo`` (data FIFO with per-entry error and repeat count).

Programmer's model
------------------

Configuration is written and read by the core with the custom-1 instructions (custom
instruction chapter)::

  scfgw rs1, rs2   .insn r 0x2b, 1, 0, x0, rs1, rs2   write rs1 to register rs2[4:0] of unit rs2[6:5]
  scfgr rd, rs2    .insn r 0x2b, 0, 0, rd, x0, rs2    read register rs2[4:0] of unit rs2[6:5]

Register map of every unit (``reg_idx`` of ``nj_scfg_req_t``); ``d`` is a dimension from 0
(innermost) to ``Cfg.StreamDims - 1`` (4 at edge_main, 2 at sensor_node); indices of
dimensions that are not implemented, and reserved indices, read 0 and ignore writes:

=========  ==============  =============================================================
index      name            function
=========  ==============  =============================================================
0          ``status``      read: bit 0 ``BUSY`` (a job runs: elements still to be
                           requested or responses outstanding), bit 1 ``SHADOW`` (the
                           shadow job is full: a launch waits), bit 2 ``DONE`` (the last
                           launched job completed; cleared by a launch), bit 3 ``ERROR``
                           (sticky); ``IDLE`` is ``BUSY`` = 0 and ``SHADOW`` = 0. Write:
                           bit 3 set clears ``ERROR``; other bits ignored.
1          ``repeat``      bits [7:0]: element repeat count minus 1 (read jobs: each
                           element is delivered ``repeat + 1`` times; ignored by write
                           jobs); bits [31:8] read 0
2 + d      ``bound[d]``    iterations of dimension ``d`` minus 1 (32 bits)
6 + d      ``stride[d]``   signed byte stride of dimension ``d`` (32 bits)
10 .. 23   reserved
24 + d     ``rptr[d]``     write: launch a read job with ``d + 1`` dimensions at byte
                           address ``base`` = value; read: base of the last launch
28 + d     ``wptr[d]``     write: launch a write job with ``d + 1`` dimensions; read: base
                           of the last launch
=========  ==============  =============================================================

Element ``(i[0], .., i[D-1])`` of a job with ``D`` dimensions is at byte address
``base + sum(i[d] * stride[d])``, ``0 <= i[d] <= bound[d]``, dimension 0 innermost. Elements
are ``Cfg.Flen`` bits (64 at edge_main, 32 at sensor_node): word address ``addr[18:3]``; an
FP32 element uses the half selected by ``addr[2]``. Number of elements:
``prod(bound[d] + 1)``; a zero-length job cannot be expressed (the bounds are minus one).

Stream semantics enable: CSR ``nj_ssr`` (``0x7C0``), bit 0, offloaded to the FP subsystem in
program order. Writing 0 (when it was 1) flushes every unit: jobs cancelled, FIFO entries
discarded without fault, outstanding responses dropped on arrival. The FP subsystem waits for
write streams to drain before it performs the write.

Jobs and the shadow
-------------------

A launch (write of ``rptr[d]`` or ``wptr[d]``) copies ``repeat``, ``bound[0..d]`` and
``stride[0..d]`` with the base and direction into a job: into the running slot if it is free
(or frees in this cycle), otherwise into the shadow slot. The shadow moves to the running
slot in the cycle in which the running job loads its last element into the request
register, so the next job's first element is requested in the following cycle (no bubble
between jobs). ``scfg_ready_o`` is
a register: it is low while the shadow is full, and then every access to that unit waits
(the core's ``scfgw``/``scfgr`` stalls) until the running job has requested its last element.
Read data (``scfg_rsp_o.valid``) returns in the cycle after a read is accepted; writes have
no response.

A read job's FIFO use and a write job's never overlap: a read job sends requests only while
the FIFO holds no write data and no write slot is reserved; write slots are granted only
while no read credit is in use. Jobs run in launch order.

``DONE`` is set when the unit goes from ``BUSY`` to idle without a flush (a job completed and
no further job is queued), cleared by a launch. ``BUSY`` stays set until every response of
the job has returned (read data in the FIFO, write acknowledged).

Errors
------

* Configuration error: an element address outside the TCDM (below ``Cfg.ClusterBase`` or at
  or beyond ``ClusterBase + Cfg.TcdmBytes``) or not aligned to ``Flen/8`` bytes. The address
  is checked before each request; the failing element is not accessed and ``ERROR`` is set.
  A read job then writes one FIFO entry with ``err`` set (using its credit, no TCDM access)
  and ends, so a consumer aborts instead of waiting; a write job accesses nothing more and
  discards the rest of its elements as they are pushed. A launch whose base is misaligned or
  outside the TCDM therefore accesses nothing.
* Read error response (uncorrectable ECC, or address error from the crossbar): the FIFO
  entry carries ``err``; it is raised only when the entry is popped (``rd_err_o`` with the
  element), which sets ``ERROR`` and makes the FP subsystem abort (CAUSE 2). An erroneous
  entry that is never consumed, or is discarded by a flush, causes nothing.
* Write error response: ``ERROR`` is set and ``wr_err_o`` pulses (the FP subsystem's sticky
  bus error).

Flush
-----

``flush_i`` (a registered pulse from the FP subsystem: ``nj_ssr`` cleared, or an abort
after the FPU drained): the running and shadow jobs are cancelled, the FIFO and the write
reservations are emptied, and every request already granted or presented is marked: a
presented request stays until granted (TCDM rule), and the responses of marked requests are
dropped when they arrive (their read credits return then). ``BUSY`` stays set
until they have arrived. ``DONE`` is not set by a flush. Configuration registers and
``ERROR`` keep their values.

Datapath and timing
-------------------

Address generator (``nj_stream_agen``): per dimension an iteration counter and a pointer
``ptr[d] = base + sum(k >= d) i[k] * stride[k]``; the current element address is ``ptr[0]``.
A step finds the innermost dimension ``d`` whose counter is below its bound, increments it,
clears the counters below it and loads ``ptr[0..d]`` with ``ptr[d] + stride[d]``: one 32-bit
adder and a priority select per step, one element per cycle.

Request register: one ``nj_tcdm_req_t`` with ``req``; it is loaded with the next element
when it is empty or granted in this cycle, so ``gnt`` only frees it. A read request needs a
credit (one per FIFO entry: credits in use = request register + responses outstanding +
FIFO entries). Responses are matched through a two-stage record of grants (fixed latency
2). A credit returns when an entry is popped for the last time (after its repeats).

Sustained rate, read job without bank conflicts: grant in ``t``, response in ``t + 2``,
FIFO write at the end of ``t + 2``, pop in ``t + 3``, and the credit is used by the request
presented in ``t + 4`` (the pop is combinational into the request register's load enable):
``Cfg.StreamFifoDepth`` = 4 credits sustain one element per cycle. With 2 entries
(sensor_node) the rate is one element every two cycles.

Write job: the request register loads ``{address, FIFO head}`` when the FIFO head is valid
and the generator has an element; the entry leaves the FIFO at that load. FIFO writes come
from the FP subsystem's write-back into slots reserved at issue (``wr_reserve_i`` at issue,
``wr_push_i`` with ``wr_data_i`` at write-back; a reserve and a push may be in the same
cycle).

FIFO (``nj_stream_fifo``): ``Cfg.StreamFifoDepth`` entries ``{data, err, repeat}``; flags
``rd_valid_o`` and ``wr_ready_o`` are registers computed from the next state. ``rd_valid_o``
is high when the head holds read data; ``rd_data_o``/``rd_err_o`` are the head entry.
``rd_pop_i`` delivers the head once; the entry leaves after ``repeat + 1`` pops.

Ports of ``nj_stream #(Cfg)``
-----------------------------

==========================  ====  ========================================================
port                        dir   function
==========================  ====  ========================================================
``clk_i``, ``rst_ni``       in    stream leaf clock (gated), reset
``hart_idx_i``              in    hart index for TCDM requests
``scfg_valid_i``            in    configuration access (from the core complex's demux)
``scfg_req_i``              in    ``nj_scfg_req_t`` (``stream`` field ignored)
``scfg_ready_o``            out   register: low while the shadow job is full
``scfg_rsp_o``              out   read data, valid one cycle after a read is accepted
``tcdm_req_valid_o`` ..     out   TCDM master: ``_req_o``, ``_gnt_i``, ``_rsp_i``
``rd_valid_o``              out   head holds a read element (register)
``rd_data_o``               out   head element (64 bits; FP32 in bits [31:0])
``rd_err_o``                out   error bit of the head element
``rd_pop_i``                in    the FP subsystem takes the head element this cycle
``wr_ready_o``              out   a write slot can be reserved this cycle (register)
``wr_reserve_i``            in    reserve one write slot
``wr_push_i``               in    write one element into a reserved slot
``wr_data_i``               in    the element (64 bits)
``flush_i``                 in    discard jobs and data (pulse)
``drained_o``               out   no write data, reservation or write outstanding
``active_o``                out   the unit needs its clock (job, data, response, read
                                  response pending); the core complex's clock enable
``wr_err_o``                out   a write got an error response (pulse)
==========================  ====  ========================================================

Clock: the core complex gates the stream units' leaf clock with enable = any unit
``active_o``, or ``scfg_valid`` from the core, or the FP subsystem's ``stream_clk_en_o``
(stream semantics enabled or a flush pending). Pops, reservations and pushes only happen
while stream semantics are enabled, so the clock runs for them.

What was run
------------

Lint (Verilator ``-Wall``, slang) and Yosys elaboration of ``nj_stream`` at both
configurations, and the FP subsystem chapter's smoke bench with the bound checkers of
``dv/assert/stream``. Measured without bank conflicts: one element per cycle per read stream
at edge_main (64 elements in 64 cycles, two streams in parallel), one element every two
cycles at sensor_node. Write jobs, element repeat, a launch outside the TCDM (one erroneous
element, ``ERROR``, clear by a status write), a second job in the shadow (no bubble between
the jobs), two source fields popping the same stream, and flush by ``nj_ssr`` were
exercised; multi-dimensional walks, negative strides, write error responses and flush with
responses outstanding were not, and are left to the stream bench.
