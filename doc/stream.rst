Stream units
============

Each core complex has ``Cfg.NumStreams`` stream units (``nj_stream #(Cfg)``; 3 at edge_main,
2 at sensor_node). A unit is a TCDM master that walks an address pattern and turns it into a
FIFO of FP operands (read job) or writes a FIFO of FP results to memory (write job). The
pattern is affine (base, bound and stride per dimension) or indirect: the affine walk runs
over an array of indices and each element lies at ``data_base + (index << SHIFT)`` (gather
for a read job, scatter for a write job). With stream semantics enabled, FP register
``f<n>`` (``ft<n>``) for n < ``Cfg.NumStreams`` is stream unit n in the FP subsystem (FP
subsystem chapter, issue stage).

Files (``rtl/stream/stream.f``):

=========================  ==============================================================
module                     function
=========================  ==============================================================
``nj_stream``              job and shadow job, index credits, status
``nj_stream_cfg``          configuration registers, launch decode, register read port
``nj_stream_agen``         affine address generator (walks elements or index addresses)
``nj_stream_idx``          indirect element pipeline: element queue, index word buffer,
                           index unpack, shifted add
``nj_stream_own_req``      requests on the own port: source choice, address check,
                           request word, request queue, grant record
``nj_stream_lend``         index fetches on the partner's port: request queue, grant
                           record, response input register
``nj_stream_req_queue``    two-entry TCDM request queue (own port, partner's port): head
                           register presented, room from registers, the grant only
                           pops the head
``nj_stream_rdata``        data side: response input register of the own port, data
                           FIFO, read credits, write slots
``nj_stream_fifo``         data FIFO with per-entry error and repeat count, its head
                           entry in a register of its own
``nj_stream_credit_cnt``   credit counter (read data credits, index word credits)
``nj_stream_port_mux``     TCDM port of a unit shared with its neighbour's index fetches
=========================  ==============================================================

Configuration parameters
------------------------

=========================  ==========  ===========  ===========================================
field of ``nj_cfg_t``      edge_main   sensor_node  meaning
=========================  ==========  ===========  ===========================================
``NumStreams``             3           2            stream units per core complex
``StreamDims``             4           2            affine dimensions
``StreamFifoDepth``        4           2            read FIFO entries (read credits: one more,
                                                    for the response input register)
``StreamWrFifoDepth``      8           2            write slots (power of two, 2 to 8)
``StreamIdxSizes``         ``3'b111``  ``3'b111``   supported ``IDX_SIZE`` values (bit s:
                                                    size s); 0 disables indirect mode
=========================  ==========  ===========  ===========================================

Derived in ``nj_stream``: ``RdCredits = StreamFifoDepth + 1``, ``IdxWords =
StreamFifoDepth`` (index word buffer entries and index credits), ``ElemQueue = max(2 *
StreamFifoDepth, 6)`` (descriptors of walked indices: 8 at edge_main, 6 at sensor_node; at
least the six cycles from the walk of a new word's first index to its word at the unpack
stage), FIFO storage ``max(StreamFifoDepth, StreamWrFifoDepth)`` entries. ``IdxWordBypass``
(0 at edge_main, 1 at sensor_node): set where ``2 * IdxWords`` 32-bit indices per six cycles
(an index credit's round trip with the word a cycle in the index word buffer) are below the
read data rate, ``min(RdCredits, 4) / 4`` elements per cycle; the index word buffer then
passes a word that arrives while it is empty straight to the unpack stage (a five-cycle
round trip). ``IdxUrgentCount`` (own-port fetch priority, request queue below): 5, or 4
with ``IdxWordBypass``.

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
0          ``status``      read: bit 0 ``BUSY`` (a job runs: elements or index words
                           still to be requested, or responses outstanding), bit 1
                           ``SHADOW`` (the shadow job is full: a launch waits), bit 2
                           ``DONE`` (the last launched job completed; cleared by a
                           launch), bit 3 ``ERROR`` (sticky); ``IDLE`` is ``BUSY`` = 0
                           and ``SHADOW`` = 0. Write: bit 3 set clears ``ERROR``; other
                           bits ignored. Reset 0.
1          ``repeat``      bits [7:0]: element repeat count minus 1 (read jobs, affine
                           and gather: each element is delivered ``repeat + 1`` times;
                           ignored by write jobs); bits [31:8] read 0
2 + d      ``bound[d]``    iterations of dimension ``d`` minus 1 (32 bits)
6 + d      ``stride[d]``   signed byte stride of dimension ``d`` (32 bits)
10         ``idx_cfg``     indirect mode: bits [1:0] ``IDX_SIZE`` (0: 8-bit, 1: 16-bit,
                           2: 32-bit unsigned indices; 3 reserved), bits [6:4]
                           ``SHIFT`` (0 to 7), bit 8 ``INDIRECT`` (launches made while
                           it is set start indirect jobs). Other bits read 0. Reset 0.
11         ``data_base``   indirect mode: byte address of element 0 of the data array
                           (32 bits). Reset 0.
12 .. 23   reserved
24 + d     ``rptr[d]``     write: launch a read job with ``d + 1`` dimensions at byte
                           address ``base`` = value (an indirect job: the base of the
                           index array); read: base of the unit's last launch (any
                           direction and dimension count)
28 + d     ``wptr[d]``     write: launch a write job with ``d + 1`` dimensions; read: base
                           of the unit's last launch (any direction and dimension count)
=========  ==============  =============================================================

Affine job: element ``(i[0], .., i[D-1])`` of a job with ``D`` dimensions is at byte
address ``base + sum(i[d] * stride[d])``, ``0 <= i[d] <= bound[d]``, dimension 0 innermost.
Elements are ``Cfg.Flen`` bits (64 at edge_main, 32 at sensor_node): word address
``addr[18:3]``; an FP32 element uses the half selected by ``addr[2]``. Number of elements:
``prod(bound[d] + 1)``; a zero-length job cannot be expressed (the bounds are minus one).

Stream semantics enable: CSR ``nj_ssr`` (``0x7C0``), bit 0, offloaded to the FP subsystem in
program order. Writing 0 (when it was 1) flushes every unit: jobs cancelled, FIFO entries
and index words discarded without fault, outstanding responses dropped on arrival. The FP
subsystem waits for write streams to drain before it performs the write.

Indirect mode
-------------

A launch (``rptr[d]`` or ``wptr[d]``) made while ``idx_cfg.INDIRECT`` is 1 starts an
indirect job: a gather for ``rptr``, a scatter for ``wptr``.

* The affine walk of the job (``base`` = the value written, ``bound[0..d]``,
  ``stride[0..d]``, strides in bytes, ``d`` = 0 or 1) gives the byte address ``a`` of each
  index, in the same order as an affine job's elements. The index is the ``IDX_SIZE``
  unsigned little-endian value at ``a`` (1, 2 or 4 bytes); ``a`` must be aligned to the
  index size.
* Element ``k`` of the job is at byte address ``e = data_base + (index << SHIFT)``, computed
  exactly (no wrap at 2^32: a sum of 2^32 or more is outside the TCDM). ``SHIFT`` is 3 for
  FP64 elements, 2 for FP32 elements. ``e`` must lie in the TCDM and be aligned to
  ``Cfg.Flen/8`` bytes; an FP32 element uses the half selected by ``e[2]``.
* Gather: element ``k`` of the job is delivered as an affine read job's element ``k``
  (``repeat + 1`` times, in index order). Scatter: element ``k`` pushed by the FP subsystem
  is written to ``e`` (a full word at Flen 64; the half ``e[2]`` with its byte enables at
  Flen 32). Writes leave in index order through one request queue and one port, so a
  repeated index is written in index order and the later index wins.
* The job copies ``idx_cfg`` and ``data_base`` at launch with the other fields, so the next
  job can be configured while one runs (shadow as for affine jobs). A launch with
  ``INDIRECT`` = 0 starts an affine job whatever ``IDX_SIZE``, ``SHIFT`` and ``data_base``
  hold.
* Index words: the index array is read in 64-bit TCDM words. Consecutive indices (in walk
  order) in the same word share one fetch; a word visited again later is fetched again.
  Index words are fetched ahead of the elements that use them (at most
  ``IdxWords`` = ``Cfg.StreamFifoDepth`` words requested or buffered, at most
  ``ElemQueue`` = ``max(2 * Cfg.StreamFifoDepth, 6)`` indices walked ahead of the element
  pipeline).
  Index words and data have separate credits: an index fetch never waits for the FP
  subsystem to pop data, and a data request never waits for an index credit.
* Index fetch port: an index fetch goes through the TCDM port of the partner unit, unit
  ``(n + 1) mod NumStreams`` of the same core complex, while the partner has no job (none
  running, none in the shadow) and no request or response outstanding on its port, and
  through the unit's own port otherwise. The partner's own job always comes first: once it
  has a job, no further index fetch is put on its port, and its first request waits only
  for the index fetches already queued there (at most two, until they are granted). With
  one stream unit per core complex the unit always uses its own port. A unit switches the
  port of its index fetches only when no index fetch is outstanding on the other port, so
  index words return in order.
* Supported index sizes: ``Cfg.StreamIdxSizes`` (bit ``s`` set: ``IDX_SIZE`` = ``s``
  supported); both shipped configurations support all three.

Software contract (not checked by the hardware beyond the errors below): an indirect job
reads its index array through the stream port; stores of the core or of another stream to
the index array or to a gathered element are ordered against the job only by ``fence``
before the launch (ordering section below). Indices are not checked against a bound other
than the TCDM's extent.

Jobs and the shadow
-------------------

A launch (write of ``rptr[d]`` or ``wptr[d]``) copies ``repeat``, ``bound[0..d]``,
``stride[0..d]``, ``idx_cfg`` and ``data_base`` with the base and direction into a job: into
the running slot if it is free (or frees in this cycle), otherwise into the shadow slot.
The running slot of an affine job frees in the cycle in which the job loads its last element
into the request queue, so the next job's first element is requested in the following
cycle (no bubble between affine jobs). The running slot of an indirect job frees when its
last index has been walked and its last element has left the element pipeline into the
request queue (the next job then starts after a gap of two to three cycles, the depth of
the element pipeline). ``scfg_ready_o`` is a register: it is low while the shadow is full,
and then every access to that unit waits (the core's ``scfgw``/``scfgr`` stalls) until the
running slot frees. Read data (``scfg_rsp_o.valid``) returns in the cycle after a read is
accepted; writes have no response.

A read job's FIFO use and a write job's never overlap: a read job sends data requests only
while the FIFO holds no write data and no write slot is reserved; write slots are granted
only while no read credit is in use. Index fetches do not use the data FIFO and are not
held by this rule. Jobs run in launch order.

``DONE`` is set when the unit goes from ``BUSY`` to idle without a flush (a job completed and
no further job is queued), cleared by a launch. ``BUSY`` stays set until every response of
the job has returned (read data in the FIFO, write acknowledged, index words received and
used).

Errors
------

* Configuration error: an affine element address, or an index address of an indirect job,
  outside the TCDM (below ``Cfg.ClusterBase`` or at or beyond ``ClusterBase +
  Cfg.TcdmBytes``) or not aligned (to ``Flen/8`` bytes for an element, to the index size for
  an index). The address is checked before it is used; the failing address is not accessed
  and ``ERROR`` is set. A read job then writes one FIFO entry with ``err`` set (using its
  credit, no TCDM access) after the elements before it, and ends, so a consumer aborts
  instead of waiting; a write job accesses nothing more and discards the rest of its
  elements as they are pushed. A launch whose base is misaligned or outside the TCDM
  therefore accesses nothing. A launch with ``INDIRECT`` = 1 and ``d`` >= 2, or with an
  ``IDX_SIZE`` of 3 or not in ``Cfg.StreamIdxSizes``, is a configuration error at its first
  index (nothing is accessed).
* Error element of an indirect job: an element whose address ``e`` lies outside the TCDM or
  is not aligned to ``Flen/8`` bytes, and every element whose index comes from an index word
  that returned with ``err`` (uncorrectable ECC). The element's data address is not
  accessed and the job goes on with the next element. Gather: the element is a FIFO entry
  with ``err`` set (using its credit); it is raised only when popped (below), never for an
  element that is not consumed. Scatter: the pushed element is consumed and not written,
  ``ERROR`` is set and ``wr_err_o`` pulses (the FP subsystem's sticky bus error).
* Read error response (uncorrectable ECC, or address error from the crossbar): the FIFO
  entry carries ``err``; it is raised only when the entry is popped (``rd_err_o`` with the
  element), which sets ``ERROR`` and makes the FP subsystem abort (CAUSE 2). An erroneous
  entry that is never consumed, or is discarded by a flush, causes nothing. An index word
  with ``err`` that no consumed element uses causes nothing either.
* Write error response: ``ERROR`` is set and ``wr_err_o`` pulses (the FP subsystem's sticky
  bus error), one cycle after the response (its error bit is taken into a register straight
  from the port). In that cycle ``drained_o`` is 0 and the status reads ``BUSY`` = 1,
  ``DONE`` = 0, so neither a fence nor a status poll sees the job finished without its
  error.

Flush
-----

``flush_i`` (a registered pulse from the FP subsystem: ``nj_ssr`` cleared, or an abort
after the FPU drained): the running and shadow jobs are cancelled; the FIFO, the response
input registers, the write reservations, the element pipeline and the index word buffer
are emptied; every request already granted or presented (data or index, on either port) is
marked: a presented request stays until granted (TCDM rule), and the responses of marked
requests are dropped when they arrive (their credits return then). A request queued behind
the presented one (second entry of a request queue) is discarded and its credit returns
at once. No fault is raised for
anything discarded. ``BUSY`` stays set until the marked responses have arrived. ``DONE``
is not set by a flush. Configuration registers and ``ERROR`` keep their values.

Ordering with ``fence``
-----------------------

Streams are ordered against the core's loads and stores only by a fence (architecture,
ordering within a hart): ``fence`` waits until every older FP instruction has completed and
``drained_o`` of every unit is 1. ``drained_o`` is 1 when the unit holds no write data and
no write reservation, no write is unacknowledged, and no index fetch is in flight (index
request presented or granted on either port, or its response not yet in the index word
buffer). Index words already in the buffer and read elements already in the FIFO do not
hold it. Index fetches, like affine reads, are ordered against the core's older stores
only by a ``fence`` before the launch, and a core load of a scattered element only by a
``fence`` after the stream's last element was produced.

Throughput and FIFO depths
--------------------------

Read path (affine and gather): grant in ``t``, response in ``t + 2`` into the FIFO (end of
``t + 2``; into the response input register instead when the FIFO is full or the input
register holds older read data, which then enters the FIFO at the end of ``t + 3``), the
element is at the head in ``t + 3``, pop in ``t + 3``, and the credit is used by the request
presented in ``t + 4`` (the pop is combinational into the request queue's load enable): a
round trip of four cycles. The input register is one more entry and one more credit:
``RdCredits = Cfg.StreamFifoDepth + 1``, five at edge_main, one cycle of slack beyond the
round trip. When a request loses one bank conflict, its element still arrives before it is
popped, so two streams popped by the same instruction (``dot_fp64`` with ``y = x + 32 KiB``)
drift one element apart after their first conflict and stop conflicting: one element per
cycle per stream with any layout (target 0.95 FPU operations per cycle for the dot product
with both arrays in the same bank order). At sensor_node three credits over the four-cycle
round trip give 0.75 elements per cycle per stream.

Write path: a write slot is reserved when the producing instruction issues and frees when
the element leaves the FIFO into the request queue, about seven cycles later with the FMA
(issue, operand stage, four FMA stages, write-back, request). ``WrDepth =
Cfg.StreamWrFifoDepth`` slots (8 at edge_main, 2 at sensor_node) cover that latency: one
element per cycle per write stream at edge_main (target 0.9 FPU operations per cycle for
``axpy``), about 2/7 at sensor_node, whose 2-deep FIFOs the requirements fix.

FIFO storage: ``max(StreamFifoDepth, StreamWrFifoDepth)`` entries, shared in time by the two
directions (a read job and a write job never use it at once). A read job uses at most
``StreamFifoDepth`` of them (plus the input register): more would only prefetch further,
which the round trip does not need and which costs bank cycles for elements a flush may
discard.

Indirect jobs: the element pipeline (index unpack, shifted add, address check) adds three
cycles of latency ahead of the data request, not a round trip: a gather or a scatter
sustains one element per cycle at edge_main while its index fetches use the partner's port
(index words in flight for about six cycles per credit; four credits keep up with two or
more indices per word; five cycles at sensor_node, where the word buffer falls through).
When they share the unit's own port, each index word costs one request cycle: with ``n``
indices per word (8, 4 or 2 for contiguous 8-, 16- or 32-bit indices) the rate is
``n / (n + 1)`` elements per cycle (at least the architecture's ``1 - 1/n``). At sensor_node the
data credits bound a gather to 0.75 elements per cycle; two index credits over the
five-cycle round trip carry 0.8 32-bit indices per cycle (over six cycles, with the word a
cycle in the buffer, they bound 32-bit indices to 0.67). The three read credits cover the
four-cycle round trip with no cycle to spare, so every cycle a data request loses to a bank
conflict, or to an index fetch on the own port, is lost to the rate.

The element queue covers the index fetch: a new word's fetch is issued when the walk
reaches its first index, which is at most ``ElemQueue`` indices ahead of the unpack stage,
and the word reaches the unpack stage six cycles later (the walk cycle with a full queue,
request queue, grant, two response stages, word buffer; five with ``IdxWordBypass``). With
fewer than six entries the unpack stage waits for every word: at sensor_node four entries
gave 16-bit indices four elements per six cycles (0.667); six entries give the 0.75 of the
data credits. On a shared own port an index fetch that took the request queue from a data
element holding a credit costs that element a cycle; it therefore waits for a cycle in
which the data side does not load (request queue rule below), unless the element pipeline
would run dry. At sensor_node that cycle comes once in four (three read credits over the
four-cycle round trip), while the walk, stopped at the new word, lets the queue drain from
six descriptors by about three in four cycles: with the urgency threshold of five (a word a
cycle in the buffer) 20 of the 48 own-port fetches of the bench's 16-bit gather with a busy
partner took the place of a data element (0.697 elements per cycle); with the buffer
falling through the word needs one cycle less, the threshold is four, and 1 of 48 does
(0.726).

Datapath and timing
-------------------

Address generator (``nj_stream_agen``): per dimension an iteration counter and a pointer
``ptr[d] = base + sum(k >= d) i[k] * stride[k]``; the current address is ``ptr[0]``.
A step finds the innermost dimension ``d`` whose counter is below its bound, increments it,
clears the counters below it and loads ``ptr[0..d]`` with ``ptr[d] + stride[d]``: one 32-bit
adder and a priority select per step, one address per cycle. It walks elements (affine job)
or index addresses (indirect job).

Request queue (``nj_stream_req_queue`` in ``nj_stream_own_req``, two entries of
``nj_tcdm_req_t`` and the response meta data; the same queue holds the index fetches of
``nj_stream_lend``): a head register, presented on the port (``req`` and payload leave a
flop with no select after it; the request valid is a flag register of its own, the head
holding an entry not marked ``bad``, loaded with the head), and a tail register behind it.
It is loaded while it is not full, judged from its registered occupancy only, so the grant
(which arrives late in the cycle, about 1600 ps of 2000 at the unit's port, and may drive
only a short path) never reaches the address generator, the element pipeline, the credit
counters or the source choice: ``gnt`` only pops the head (its valid bits and the load
enable of its data, which take the tail or the new request by a select from registers) and
starts the grant record.
With one grant per cycle the queue holds one entry and sustains one request per cycle; a
request that is not granted leaves room for one more load, after which the sources wait. A
credit is taken when a request enters the queue. Sources: an index fetch of an indirect job
routed to the own port, the element pipeline's next element (indirect job), the address
generator's element (affine job). A data read needs a read credit, an index fetch an index
credit. The index fetch comes first when fewer than ``IdxUrgentCount`` descriptors (five;
four with ``IdxWordBypass``, one per cycle from the fetch's load to its word at the unpack
stage) wait in the element queue (the pipeline would run dry before its word arrives) or
when the element is not expected to load in this cycle, judged from registers only (no
element; no read credit free before this cycle's returns and no head element whose pop
could return one, or the head element left unpopped in the last cycle, ``rd_waited_q``: the
FP subsystem waits, as between a kernel's loops; no write data); otherwise the element
comes first and the fetch waits for the next cycle in which the data side does not load. The
FP subsystem's pop therefore does not reach the walk and the address generator through the
fetch's choice. Responses are matched through a two-stage record of grants (fixed latency 2)
carrying the kind (data read, data write, index word), the FP32 half, the repeat count, the
``bad`` mark (checked and not presented: answered by the unit) and the ``drop`` mark
(flushed).

Responses on the unit's own port: an index word is taken into a register of its own
(``idx_data_q``), straight from the port with only its load enable (from the grant record,
a register), and written into the index word buffer in the next cycle; so is the error bit
of a write's response (reported in the next cycle, errors above). Read data (FP32 half
selected) go straight into the FIFO when it has room and the response input register
(``rsp_q``) holds no read data, else into ``rsp_q``, which enters the FIFO when there is
room (in the next cycle but for a full FIFO that is not popped; all read credits are then
in use, so no response arrives behind it). The FIFO's head entry is a register of its own
(below), so ``rd_data_o`` and ``rd_err_o`` are flops. Responses to index fetches on the
partner's port go into a second input register (``lend_rsp_q``).

Read data credits (``nj_stream_credit_cnt`` instance ``u_rdata.u_rd_credit``): the count
``rd_credit_used`` is taken by a data read loaded into the request queue and given back
when its entry leaves the FIFO after its last repeat, when its dropped response arrives, or
at a flush for the queued request, the entries and the input register then discarded.
Invariant: ``rd_credit_used`` equals the data reads in the request queue, in the grant
record and in the input register plus the FIFO entries of a read job, and never exceeds
``RdCredits``; a data response arrives only for a grant that holds a credit (room reserved
in the input register and FIFO). Index credits (``u_idx_credit``, ``idx_credit_used``):
taken by an index fetch loaded into either request queue, given back when the word leaves
the index word buffer (its first element unpacked; with ``IdxWordBypass`` possibly in the
cycle it arrives, never stored), when a dropped index response arrives, or at a flush for
the queued fetches and words discarded; never more than ``IdxWords``.

Element pipeline (``nj_stream_idx``, indirect jobs):

1. Walk: the address generator's index address ``a`` is checked (TCDM, alignment to the
   index size) and compared with the word of the previous index. A new word needs an index
   fetch (an index credit and room in the request queue on the chosen port); the index's
   descriptor ``{a[2:0], new word, bad}`` enters the element queue (``ElemQueue`` entries).
2. Unpack: the head descriptor and its word (the head of the index word buffer for a new
   word, which then leaves the buffer into the current-word register; with
   ``IdxWordBypass`` a word arriving at an empty buffer is its head in the same cycle; else
   the current word)
   give the index: byte, half-word or word select by ``a[2:0]`` and ``IDX_SIZE``, then the
   left shift by ``SHIFT``, into the unpack register (39 bits, with the word's error bit).
3. Add: ``data_base + (index << SHIFT)`` in 40 bits into the element address register
   (32 bits and an overflow bit: one 40-bit adder, about 1.2 ns).
4. Check: the element address register is checked as an affine element address and loaded
   into the request queue with its ``bad`` mark (overflow, outside, misaligned, index
   word error, configuration error).

Write job: the request queue loads ``{address, FIFO head}`` when the FIFO head is valid
and the generator or the element pipeline has an element; the entry leaves the FIFO at that
load. FIFO writes come from the FP subsystem's write-back into slots reserved at issue
(``wr_reserve_i`` at issue, ``wr_push_i`` with ``wr_data_i`` at write-back; a reserve and a
push may be in the same cycle).

FIFO (``nj_stream_fifo``): entries ``{data, err, repeat}``, the head entry in a register
of its own and the others in storage flops behind it; the head register is refilled on a
pop, or while empty, from the storage, or from the push side while the storage is empty
(a push into an empty FIFO is at the head in the next cycle). Flags ``rd_valid_o`` and
``wr_ready_o`` are registers computed from the next state. ``rd_valid_o`` is high when the
head holds read data; ``rd_data_o``/``rd_err_o`` are the head register's flops. ``rd_pop_i``
delivers the head once; the entry leaves after ``repeat + 1`` pops.

Partner port (``nj_stream_port_mux``, one per stream port in the core complex, instantiated
when ``NumStreams`` > 1): port ``1 + p`` carries unit ``p``'s own requests and the index
fetches of unit ``(p - 1) mod NumStreams``. A register ``lent_q`` selects the source of the
port's request and grant (so the mux adds one select level with an early select, and a
presented request never changes before its grant): it is set when unit ``p`` reports
``port_busy_o`` = 0 (no job running or in the shadow, nothing presented, no response
outstanding), and cleared when ``port_busy_o`` is 1, no index fetch is presented on the
port and ``lend_ok_o`` was 0 in this cycle. ``lend_ok_o`` (register: ``lent_q`` stays 1 and
unit ``p`` was idle in this cycle) tells unit ``p - 1`` that it may load an index fetch for
the port in the next cycle. A two-stage record of grants routes ``rsp.valid``; the response
data go to both.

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
``tcdm_req_valid_o`` ..     out   TCDM master on the unit's own port: ``_req_o``,
                                  ``_gnt_i``, ``_rsp_i`` (request from a register)
``lend_req_valid_o`` ..     out   index fetches on the partner's port: ``_req_o`` (from a
                                  register), ``lend_gnt_i``, ``lend_rsp_i``
``lend_ok_i``               in    register of the partner's port mux: an index fetch may
                                  be loaded for the partner's port in this cycle
``port_busy_o``             out   register: the unit has a job (running or shadow) or
                                  traffic on its own port (for its port mux)
``rd_valid_o``              out   head holds a read element (register)
``rd_data_o``               out   head element (64 bits; FP32 in bits [31:0])
``rd_err_o``                out   error bit of the head element
``rd_pop_i``                in    the FP subsystem takes the head element this cycle
``wr_ready_o``              out   a write slot can be reserved this cycle (register)
``wr_reserve_i``            in    reserve one write slot
``wr_push_i``               in    write one element into a reserved slot
``wr_data_i``               in    the element (64 bits)
``flush_i``                 in    discard jobs and data (pulse)
``drained_o``               out   no write data, reservation, write or index fetch
                                  outstanding (register)
``active_o``                out   the unit needs its clock (job, data, response, read
                                  response pending); the core complex's clock enable
                                  (register, loaded from its next state)
``wr_err_o``                out   a write got an error response, or a scatter element was
                                  an error element (pulse, register)
==========================  ====  ========================================================

A unit without a partner (``NumStreams`` = 1, or a bench) ties ``lend_ok_i`` to 0 and
``lend_gnt_i`` to 0; it then never presents ``lend_req_valid_o``.

Clock: the core complex gates the stream units' leaf clock with enable = any unit
``active_o``, or ``scfg_valid`` from the core, or the FP subsystem's ``stream_clk_en_o``
(stream semantics enabled or a flush pending). Pops, reservations and pushes only happen
while stream semantics are enabled, so the clock runs for them. The port muxes run on the
same leaf clock.

What was run
------------

* Lint (Verilator ``-Wall``, slang) and Yosys elaboration of the cluster at both
  configurations.
* The stream unit bench (``dv/unit/stream``, ``dv/unit/stream_sensor_node``, final RTL, all
  tests pass): affine jobs, shadow, errors, status, random jobs, reset under traffic, rates
  (edge_main one element per cycle, one write element per cycle; sensor_node 0.750 and
  0.667).
* The designer's indirect bench (``dv/unit/stream_gather_scatter`` and its sensor_node
  twin, final RTL, all tests pass): two units with their port muxes on a shared two-port
  memory; gathers with 8-, 16- and 32-bit indices, shifts, index strides that skip words,
  a 2-D index walk, the partner idle and busy; scatters with repeated indices; error
  elements (index beyond the TCDM, shifted index beyond 2^32, uncorrectable index word),
  a scatter error, configuration errors (IDX_SIZE 3, 3-D indirect launch, misaligned index
  base), a flush during a gather. Gather rates at edge_main (every request granted, every
  element popped at once): 1.000 element per cycle with 32-bit and with 8-bit indices on
  the partner's port, 0.671 and 0.892 on a shared own port (``n / (n + 1)``); sensor_node
  0.668 (32-bit, two index credits) and 0.751 (8-bit), 0.668 and 0.728 shared.
* The indirect bench of the stream ring (``dv/unit/stream_indirect`` and its sensor_node
  twin, all tests pass before the benches' per-source generators): gather rates with the
  partner free / busy, 8-, 16- and 32-bit indices: edge_main 1.000, 0.990, 0.980 / 0.876,
  0.799, 0.668 elements per cycle; sensor_node 0.746, 0.743, 0.668 / 0.718, 0.710, 0.645
  (16-bit with a free partner 0.668 with the four-entry element queue, and 16-bit with a
  busy partner 0.659 before the own port's fetch waited for an idle data cycle). With the
  per-source generators and this release's RTL (``sidx_partner`` seed 2,
  ``sidx_sn_partner`` seed 22): edge_main 0.995, 1.000, 0.985 / 0.880, 0.783, 0.659;
  sensor_node 0.749, 0.746 / 0.718, 0.697, where ``sidx_sn_partner`` stops below its
  tolerance of 0.6975 before the 32-bit checks (known issues).
* Top level, edge_main (seeds of ``dv/tests/top.list``): ``dot_fp64`` 0.9961 FPU operations
  per cycle (4112 cycles with this release's RTL; 0.9964 and 4111 before the L0's lookups were gated
  by the core's sleep register, which adds a cycle at the wake from ``wfi``),
  and 0.9961 with ``y = x + 32 KiB`` (``dot_fp64_samebank``, both arrays in the same bank
  order; 0.831 before the slack credit), ``axpy`` 0.9588 (534 cycles;
  0.56 before the 8-slot write FIFO), ``gemm`` 0.9573, ``relu`` 0.9588, ``conv2d`` 0.8930;
  ``stream_fence``, ``stream_nofence``, ``frep_abort_stream`` and ``ecc_stream_prefetch``
  pass. sensor_node (final RTL): ``dot_fp64`` 0.746 (0.498 before; 0.663 with the same-bank
  layout), ``axpy`` 0.283, ``gemm`` 0.681, ``relu`` 0.282, ``conv2d`` 0.615;
  ``stream_fence``, ``stream_nofence``, ``frep_abort_stream`` and ``ecc_stream_prefetch``
  pass (seeds of ``dv/tests/top.list``).
* Sparse kernels at the top level with the final RTL (seeds of ``dv/tests/top.list``):
  edge_main ``spdot`` 1069 cycles (0.958 FPU operations per cycle), ``spdot_i32`` 1107
  (0.925), ``spscatter`` 1566 (0.654 elements per cycle), all as before (the partner port
  is free there); sensor_node ``spdot`` 1497 cycles (0.684; 1586 and 0.646 before the own
  port's fetch waited for an idle data cycle), ``spdot_i32`` 1605 (0.638) and
  ``spscatter`` 3602 (0.284) with this release's RTL. All stream unit benches pass at both
  configurations (43 tests).
* Synthesis of ``nj_stream`` as a partition (``syn/part/partition.sdc``: inputs at 30 %,
  outputs due 30 % before the edge, ASAP7 slow corner, before placement): edge_main 15,466
  cells, worst setup slack +199 ps (``rd_pop_i`` into the address generator's counters);
  sensor_node 8,516 cells, +234 ps. The TCDM response ends at the response input registers
  with more than 1 ns of slack. With the six-entry minimum of the element queue and the own
  port's fetch choice (same flow, ``make synth CFG=edge_main SYN_PART=nj_stream``):
  edge_main 15,863 cells, worst setup slack +107 ps (``flush_i`` through the index fetch's
  load of the request register and the walk into the address generator's counters; the
  same flow gives +222 ps and 15,796 cells without the change), hold +31 ps at the fast
  corner; sensor_node not synthesized as a partition again.
* Request queues (``nj_stream_req_queue`` on the own port and in ``nj_stream_lend``; the
  grant only pops the head). Synthesis of ``nj_stream`` (``make synth CFG=edge_main
  SYN_PART=nj_stream``, ``syn/part/partition.sdc``): worst setup slack +107 ps before,
  +148 ps after (the address generator's counters from ``rd_pop_i``), 15,863 and 16,520
  cells, hold +31 ps. The same netlists timed by OpenSTA with the core complex's TCDM
  budgets (``tcdm_gnt_i`` and ``lend_gnt_i`` at 1500 ps, responses at 1700 ps, requests due
  at the port by 500 ps): before, ``tcdm_gnt_i`` to the address generator's ``cnt_q``
  -636 ps (``lend_gnt_i`` -585 ps); after, the grants end at the queues' valid bits and read
  pointers and at the grant record's valid bit, worst +321 ps (``tcdm_gnt_i``) and
  +390 ps (``lend_gnt_i``); the request leaves its slot through the head select at 359 ps
  (+141 ps; +332 ps from the request register before). The credit proofs
  (``dv/formal/stream_credit_em.sby``, ``_sn``) pass with both queue entries counted; all
  stream unit benches pass at both configurations with the gather rates above (shared own
  port at edge_main 0.670 and 0.890 for 0.671 and 0.892, the others unchanged);
  edge_main top level (seed 7 of ``dot_fp64_samebank`` and ``dot_fp64``, seed 21 of
  ``axpy``): ``dot_fp64_samebank`` 0.9964 and ``dot_fp64`` 0.9964 FPU operations per cycle,
  ``axpy`` 0.9588 (534 cycles), as before.
* Layout partition at sensor_node (``syn/pnr/nj_stream``, its SDC's port budgets; ORFS
  synthesis and floorplan, ASAP7 slow corner, before placement). With the request queues
  the worst setup slack was +31.9 ps (a write response's error bit into ``ERROR`` through
  the grant record's qualification; ``wr_err_o`` +59.4 ps), then ``tcdm_req_o`` +58.5 ps
  (the queue's head select by its read pointer, 96 bits) and ``rd_data_o`` +108.5 ps; the
  same netlist after global placement: ``ERROR`` -22.5 ps and ``wr_err_o`` -8.9 ps (TNS
  -31.4 ps), ``tcdm_req_o`` +58.1 ps, the response input registers +61.0 ps. With the head
  register of the request queues, the write error's input register and the registered read
  head select: worst +99.1 ps (``rd_data_o``: the FIFO's read pointer through its fanout
  buffers and the head selects), the response input registers +127.5 ps, the write error
  bit +134.9 ps, the grant into the head register +167.2 ps, ``tcdm_req_o`` +270.5 ps,
  ``lend_req_o`` +300.9 ps; hold +30.8 ps at the fast corner; 1,354 um2 (1,364 before).
  After global placement (same flow, placement parasitics): worst +69.9 ps (the grant into
  the head register's load enables), ``active_o`` +75.8 ps, the response input registers
  +82.6 ps, ``rd_data_o`` +112.0 ps, TNS 0. After clock tree synthesis (propagated clock,
  about 175 ps of insertion delay at the flops, which the port budgets do not credit) the
  outputs with logic after their flops fail: ``active_o`` -62.6 ps, ``rd_data_o`` -46.1 ps,
  ``rd_err_o`` -12.6 ps (TNS -1,574 ps); ``tcdm_req_o`` +74.7 ps, ``lend_req_o`` +85.3 ps
  (the earlier RTL: ``tcdm_req_o`` -76.1 ps, ``tcdm_req_valid_o``, ``active_o``,
  ``lend_req_valid_o``, ``lend_req_o``, ``rd_data_o`` and ``rd_err_o`` all failing, TNS
  -7,464 ps). With the FIFO's head entry in a register (read data into the FIFO straight
  from the port) and ``active_o`` a register loaded from its next state, after clock tree
  synthesis (same flow): worst setup slack +25.8 ps (``tcdm_req_valid_o``: the request
  queue's head through one gate), ``lend_req_valid_o`` +38.8 ps, ``tcdm_req_o`` +56.3 ps,
  ``lend_req_o`` +62.5 ps, ``drained_o`` +76.6 ps, the response into the FIFO storage
  +115.4 ps, ``rd_data_o`` +150.7 ps, ``rd_err_o`` +146.8 ps, ``active_o`` +150.4 ps, TNS 0;
  hold +28.6 ps at the fast corner; 1,350 um2 after synthesis. Routing was not run. The
  stream unit benches give the same figures as before (43 tests).
* Index word bypass, own-port fetch priority and registered request valids (sensor_node
  bench ``sidx_sn_partner`` seed 22, edge_main ``sidx_partner`` seed 2). Before:
  ``sidx_sn_partner`` failed at 0.697 elements per cycle (16-bit indices, busy partner;
  tolerance 0.6975), 20 of the gather's 48 own-port index fetches taking the place of a
  data element (bench trace), and 32-bit indices reached 0.668 with a free partner. After
  (the word buffer falling through, ``IdxUrgentCount`` 4, the ``rd_waited_q`` hint):
  sensor_node 0.749, 0.746, 0.738 with a free partner and 0.729, 0.726, 0.633 with a busy
  one (8-, 16-, 32-bit; 1 of 48 fetches displaces an element), all within tolerance;
  reverting either the bypass (0.668 at 32 bits, free partner) or the threshold (0.6945 at
  16 bits, busy partner) alone fails the test. edge_main derives the previous parameters
  (``IdxWordBypass`` 0, ``IdxUrgentCount`` 5) and gives the same figures as before. The
  designer's bench at sensor_node: 32-bit gather on the partner's port 0.751 (0.668 before),
  8-bit on a shared own port 0.751 (0.728), the others unchanged. All stream unit benches
  pass at both configurations (47 tests); the credit proofs ``stream_credit_em`` and
  ``_sn`` pass. Top level at sensor_node (seeds of ``dv/tests/top.list``): ``spmv`` 1171
  cycles, 0.548 (1191, 0.539 before; 1202 without the ``rd_waited_q`` hint), ``spdot``
  1468, 0.698 (1497, 0.684), ``spscatter`` 3600 (3602), and ``dot_fp64`` (2747 cycles,
  0.746), ``dot_fp64_samebank`` (0.663), ``axpy`` (1812, 0.283), ``gemm`` (48,140, 0.681),
  ``conv2d`` (7488, 0.615) and ``spdot_i32`` (1605, 0.638) unchanged. Insertion-delay
  screen of the layout partition (``make pnr-screen PART=nj_stream``, 250 ps, WC): before,
  one violating endpoint, ``tcdm_req_valid_o`` -108.6 ps (the queue head's valid through
  a gate shared with the grant logic and its buffers); after, none: ``tcdm_req_o``
  +20.5 ps (the head register, unchanged), ``tcdm_req_valid_o`` and ``lend_req_valid_o``
  +56.6 ps, inside the unit at least +235.9 ps; 1,362 um2 and 5,493 cells after synthesis
  (1,350 and 5,414 before). The layout was not repeated.
