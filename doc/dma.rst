DMA engine
==========

The DMA engine (``rtl/dma``, top ``nj_dma``) moves data between the TCDM and the SoC through
its own AXI4 manager of ``Cfg.DmaDataWidth`` bits (512 at edge_main, 128 at sensor_node). Any
hart (through its peripheral port) and the host (through the DMA window on the AXI slave)
stage a descriptor of up to three dimensions and launch it by reading a register; launched
descriptors wait in one shared queue and run in launch order, with the reads of a transfer
overlapping the writes of the one before it. This chapter is the specification the unit
bench, the driver calls and the C++ model are written from.

Terms: *B* is the AXI data width in bytes (``Cfg.DmaDataWidth / 8``: 64 or 16); a *beat* is
one B-byte AXI data transfer, its address aligned to B; a *row* is the inner, contiguous
part of a descriptor; *the TCDM side* is the side of a transfer whose address lies in the
cluster window.

Parameters and ports
--------------------

``nj_dma #(Cfg)``. Parameters used: ``DmaDataWidth`` (= 64 x ``DmaLanes``), ``DmaLanes``,
``DmaMaxReads``, ``DmaMaxWrites``, ``DmaQueueDepth`` (a power of two, at most 8),
``NumHarts``, ``TcdmBytes``, ``ClusterBase``; all are checked at elaboration.

=============================  =====  ===========  ===========================================
port                           dir    clock        function
=============================  =====  ===========  ===========================================
``clk_i``, ``rst_ni``          in     --           cluster clock and reset (synchronized) of
                                                   the engine's own registers, not the four
                                                   blocks' (the event registers' clock is
                                                   ``clk_evt_i``)
``blk_rst_ni``                 in     --           the reset of ``rst_ni``, wired only to the
                                                   four blocks' reset pins (layout partition,
                                                   below; the integrator ties it to that
                                                   reset)
``clk_front_i``                in     --           the cluster clock of ``clk_i``, wired only
                                                   to the front end's clock pin (one port per
                                                   block: layout partition, below; the
                                                   integrator ties all six to that clock)
``clk_cdc_i``                  in     --           the same, for the CDC bridge's clock pin
``clk_tcdm_i``                 in     --           the same, for the TCDM lanes' clock pin
``clk_realign_i``              in     --           the same, for the realignment's clock pin
``clk_evt_i``                  in     --           the same, for the event registers' clock
                                                   pins (``evt_rd_beats_o``,
                                                   ``evt_wr_beats_o``, ``evt_done_o``,
                                                   ``evt_err_o``)
``soc_clk_i``, ``soc_rst_ni``  in     --           SoC clock and reset of the AXI face
``axi_req_i``/``axi_rsp_o``    --     clk_i        host access to the DMA window (narrow AXI4
                                                   subordinate, interconnect port SubDma)
``periph_*`` [NumHarts]        --     clk_i        per-hart peripheral ports (``nj_mem32``),
                                                   DMA window only
``tcdm_*`` [DmaLanes]          --     clk_i        TCDM master ports (``req_valid``,
                                                   ``nj_tcdm_req_t``, ``gnt``,
                                                   ``nj_tcdm_rsp_t``)
``launch_stop_i``              in     clk_i        hold new launches (power controller)
``idle_o``                     out    clk_i        nothing queued, running or outstanding
``evt_rd_beats_o[7:0]``        out    clk_i        AXI R beats taken this cycle
``evt_wr_beats_o[7:0]``        out    clk_i        AXI W beats sent this cycle
``evt_busy_o``                 out    clk_i        a transfer is queued or running
``evt_done_o``, ``evt_err_o``  out    clk_i        one-cycle pulses: a transfer completed,
                                                   a transfer failed (host interrupt sources)
``hart_irq_o[NumHarts]``       out    clk_i        per-hart DMA interrupt levels
``soc_aw_*`` ... ``soc_r_*``   --     soc_clk_i    AXI4 manager, SoC face of the DMA's CDC
                                                   bridge (below)
=============================  =====  ===========  ===========================================

The AXI manager's width-independent fields are ``nj_dma_pkg`` structs (``nj_dma_ax_t`` for AW
and AR, ``nj_dma_b_t``); its data, strobe and read-data fields are vectors of
``Cfg.DmaDataWidth`` and ``Cfg.DmaDataWidth/8`` bits, so one module serves both
configurations without type parameters. Every output leaves a register except the TCDM
request valid and payload (from each lane's request register) and the peripheral and AXI
responses (registers in the ports).

Register map
------------

The 4 KiB DMA window is at cluster offset ``0x8_1000``. The registers come from
``rtl/dma/nj_dma_regs.rdl`` through PeakRDL (``rtl/dma/regen.sh``, ``make regs``): the
register block ``rtl/dma/gen/nj_dma_regs.sv`` and the C header ``sw/include/nj_dma_regs.h``.
Nine staging sets of 0x40 bytes: set *h* (0 to 7) at ``0x40*h`` belongs to hart *h*, set 8 at
``0x200`` to the host. The address layout is the same in every configuration, but only the
sets of the configuration's harts and the host's set hold registers (``Cfg.NumHarts`` + 1
sets; at sensor_node sets 0, 1 and 8). The set of a hart the configuration lacks has no
storage: each of its registers reads 0 and ignores writes (both answer OKAY), so a read of
its ``LAUNCH`` register is refused as a zero-length descriptor (error ID ``0x8100_0000``,
nothing runs, no sequence number is used, its ``LAST_ID`` stays 0). Every requester may
access every set; by convention hart *h* uses set *h* and the host set 8. The set a
transfer was launched from receives its completion events.

.. include:: gen/nj_dma_regs_table.rst

In the table *h* is the set index for ``STAGE`` and the entry index for ``XFER_STATUS``.
Accesses are 32 bits; the host may use 64-bit beats (two registers, lower first). An access
to an offset without a register answers an error (SLVERR on the host port, ``err`` on a hart
port); a write to a read-only register (``LAUNCH``, ``STATUS``, ...) is ignored; a read of a
write-only register (``ABORT``, ``IRQ_CLEAR``) returns zero.

Descriptor
~~~~~~~~~~

A descriptor copies ``REPS2`` planes of ``REPS1`` rows of ``LEN`` bytes. Row *(i, j)*
(*j* the plane, *i* the row in the plane, both from 0) starts at

* source ``SRC + j*SRC_STRIDE2 + i*SRC_STRIDE1``,
* destination ``DST + j*DST_STRIDE2 + i*DST_STRIDE1``,

with strides as signed 32-bit byte distances. Rows run in the order *j* outer, *i* inner.
Any byte alignment of the addresses, strides and length is allowed. Rows may overlap on the
source side; overlapping destination rows are written in row order, so the later row wins.
A 1-D copy is ``REPS1 = REPS2 = 1`` (the reset values).

Exactly one side must lie in the cluster window (``addr[31:20] == ClusterBase[31:20]``): it
is the TCDM side, the other is the AXI side. The direction follows: source in TCDM is
TCDM-to-AXI, destination in TCDM is AXI-to-TCDM.

Launch and transfer IDs
~~~~~~~~~~~~~~~~~~~~~~~

A read of ``STAGE[s].LAUNCH`` copies set *s* into a descriptor, checks it and, when it passes,
allocates the next sequence number and enqueues it. The read returns:

* ``{16'h0000, seq}``: the transfer ID. Sequence numbers count from 0 after reset, one per
  accepted descriptor, and wrap from ``0xFFFF`` to 0.
* ``32'h8000_0000 | cause << 24``: an error ID. The descriptor never runs; no sequence
  number is used; nothing is accessed.

The read waits (no response on the port, other ports unaffected) while ``STATUS.count``
equals ``Cfg.DmaQueueDepth`` or ``launch_stop_i`` is high. ``STATUS.count`` counts the
transfers that are launched and not completed, queued or running. Several waiting launches
are served round-robin over the requesters (harts, host). The value returned is also stored
in ``STAGE[s].LAST_ID``. Staging registers may be rewritten as soon as the launch read has
returned.

Descriptor checks; the first that fails gives the cause, in the priority order 1, 3, 2, 4
(the TCDM side is only defined when exactly one side is in the window):

=====  ===========================================================================
cause  meaning
=====  ===========================================================================
0      none (done)
1      zero length: ``LEN``, ``REPS1`` or ``REPS2`` is 0
2      the TCDM side's first row starts at or beyond ``Cfg.TcdmBytes`` in the window
       (another register window or the unimplemented part)
3      both sides or neither side in the cluster window
4      the transfer leaves its region: on the TCDM side a byte outside
       ``[ClusterBase, ClusterBase + TcdmBytes)``, on the AXI side a byte outside
       ``[0, 2^32)`` or inside the cluster window
5      AXI read error SLVERR (from R)
6      AXI read error DECERR (from R)
7      AXI write error SLVERR (from B)
8      AXI write error DECERR (from B)
9      uncorrectable TCDM word read for an AXI write (TCDM-to-AXI)
10     aborted by software
=====  ===========================================================================

Causes 1 to 4 are launch refusals (error ID); 5 to 10 appear in ``XFER_STATUS`` of a launched
transfer that failed. The region check covers every byte of every row: the lowest byte is
``base + min(0, (REPS1-1)*STRIDE1) + min(0, (REPS2-1)*STRIDE2)`` and the highest
``base + max(0, ...) + max(0, ...) + LEN - 1``, computed without overflow.

Status
~~~~~~

* ``DONE_ID``: transfers complete in launch order, so ID *n* has completed when
  ``(DONE_ID - n) mod 2^16 < 2^15`` and *n* has been launched (``DONE_ID`` resets to
  ``0xFFFF``, "none").
* ``XFER_STATUS[n mod 16]``: ``seq`` = *n* while the entry describes *n*; ``state`` 1 from
  the launch, then 2 (done) or 3 (failed) with ``cause``. An entry is overwritten when ID
  *n + 16* is launched; since at most ``DmaQueueDepth`` (8) transfers are in flight, the
  status of a completed transfer stays readable until at least 8 further launches.
* ``STATUS``: ``count``, ``busy`` (count not zero), ``full``.
* ``NEXT_ID``: the next sequence number.

Interrupts
~~~~~~~~~~

* Per set: on completion of a transfer launched from set *s*, ``STAGE[s].IRQ_STATUS.done``
  is set, and also ``err`` when it failed. Hart *h*'s DMA interrupt (``dma_irq`` of
  ``nj_hart_ctrl_t``, ``mip`` bit 18) is the level ``|(STAGE[h].IRQ_STATUS &
  STAGE[h].IRQ_ENABLE)``, cleared by writing 1 to ``STAGE[h].IRQ_CLEAR``. A clear in the
  same cycle as a new event loses to the event.
* Host: every completion pulses ``evt_done_o``, every failure (causes 5 to 10) also
  ``evt_err_o``. The cluster feeds them into the control block (``IRQ_STATUS.dma`` and
  ``.err``; ``irq_dma_o`` and ``irq_err_o`` with ``IRQ_ENABLE``). Set 8's own
  ``IRQ_STATUS`` works as for harts but drives no output.

Abort
~~~~~

Writing ID *n* to ``ABORT``: if *n* is queued, it never starts; if it is running, it issues
no new AXI burst and no new TCDM access, and its outstanding bursts drain (AXI reads are
taken and dropped, W beats of write bursts already issued go out with all strobes low, B
responses are taken). It then completes as failed with cause 10 (unless an error cause was
recorded first), in launch order. An ID that is not queued or running is ignored.

Ordering rules
~~~~~~~~~~~~~~

* Transfers start and complete in launch order (over all sets). Within a transfer, no order
  between its bytes is promised.
* Consecutive transfers overlap: transfer *n+1* may read its source before the writes of
  transfer *n* (or any earlier one) are performed. A transfer whose source overlaps the
  destination of an earlier transfer, or whose destination overlaps the source or
  destination of an earlier transfer still running, must be launched only after that
  transfer reads as done. The C++ model and the tests follow this rule: they may assume
  sequential semantics only for transfers launched after the earlier one is done.
* When ID *n* reads as done (``DONE_ID`` or ``XFER_STATUS``, or the interrupt of its set was
  seen), then for *n* and every transfer launched before it: every TCDM write has been
  performed (a later load from any hart sees the data), every AXI write has received its B
  response, and every read of its source has been performed. A hart may therefore reuse a
  TCDM source buffer or consume a TCDM destination buffer of every transfer up to *n*.
* Failed and aborted transfers have the same guarantee for the bytes they wrote; which
  bytes of a failed transfer were written is not specified.
* The DMA does not order its accesses against the harts' accesses during a transfer: a hart
  writing a source buffer or reading a destination buffer while the transfer runs sees
  undefined data.
* A launch read returns after the descriptor is in the queue; the launch is ordered after
  the hart's earlier stores to the staging registers (the peripheral port is in order).

Microarchitecture
-----------------

::

  hart ports --+                                   +--> XFER_STATUS, DONE_ID, IRQ
  host AXI  ---+--> register arbiter --> regs      |
               +--> launch arbiter --> checks --> queue --> address generator
                                                         |  (rows of a 3-D descriptor)
            +---------------------+-----------------------+-----------------+
            v                     v                       v                 v
     AXI read splitter     TCDM read rows          realign rows      AXI write splitter
     AR --> [CDC]            lanes (read)               |             AW --> [CDC]
     R  <-- [CDC]              |                         |             W  --> [CDC]
            |  source beats    |  source beats           |             B  <-- [CDC]
            +--------+---------+                         |                 ^
                     v                                   |                 |
               realignment shifter  <---------------------+       W path (beats, wlast,
                     |  destination beats with strobes               strobes low if killed)
                     +--> TCDM lanes (write) or W path
                                      |
                 completion (in launch order) <-- lane end tokens, B end markers

Front end (``nj_dma_front``)
   The host port is the control block's AXI port design (``nj_ctrl_axi_port``: one 32-bit
   access at a time, two per 64-bit beat); each hart has a ``nj_dma_hart_port`` (one request
   at a time). Each access is routed by offset: a read of a ``LAUNCH`` register goes to the
   launch arbiter, everything else to a round-robin register arbiter (``nj_ctrl_reg_arb``)
   in front of the PeakRDL block. The staging sets are the block's external ``STAGE``
   region, served by ``nj_dma_stage``: per present set the descriptor words,
   ``IRQ_ENABLE``, ``IRQ_STATUS``, ``LAST_ID`` and the hart's interrupt level, every access
   acknowledged in its request cycle; absent sets answer 0 from no storage and give the
   launch unit a zero descriptor. The launch unit (``nj_dma_launch``) takes one launch at a
   time: it arbitrates round-robin among waiting launches when the queue has room, copies
   the set's staging registers, computes the extents (four 16x16 multiplies in a registered
   stage, then sums), checks them and enqueues. A launch read answers 12 cycles after its
   grant in the launch unit.

   Outputs of the front end (a layout block of its own at sensor_node) leave flops that
   drive nothing in the block but the port: the queue push (``desc_valid_o``, also
   ``alloc_o``) is a register of the launch unit loaded in the check cycle with the check's
   result (the commit always follows the check), while the unit's in-flight count, sequence
   number and ``XFER_STATUS`` writes take the allocation from the commit state as before; a
   hart port's ready register is the port's alone, its request logic reading the same value
   from its idle state. Checkers compare both registers with those expressions in every
   cycle. The host port's ready outputs come from ``nj_ctrl_axi_port`` (control block).
   Insertion-delay screen of the sensor_node front end (250 ps, with the control block's
   port-only ready flops): no violation; worst output ``desc_o`` (sequence bits) +50.9 ps,
   ``desc_valid_o`` and the hart readies +132.5 ps, ``alloc_o`` +156.7 ps (before:
   -150.1, +5.0 and -116.7 ps); without insertion the worst path is +287.5 ps (the launch
   unit's extent products).

Queue
   ``nj_fifo`` of ``DmaQueueDepth`` descriptors (sequence number, set, direction, addresses,
   strides, counts). The in-flight counter (launches minus completions) bounds the queue
   and the back end together.

Address generator (``nj_dma_agen``)
   Pops a descriptor and emits one row per cycle: source and destination start addresses
   (from additions only: row += stride1, plane += stride2), length, sequence number, set,
   direction, and after the last row an *end token*. The descriptor's sequence number
   enters the completion-order FIFO when the generator takes it. A transfer whose ID is
   killed (abort, error) when it is popped or while its rows are generated emits its end
   token next and no further rows. The generator takes the next descriptor in the cycle
   after an end token, so rows of transfer *n+1* are generated while *n* is still moving
   data.

Row fan-out (``nj_dma_rows``)
   Pushes every row and end token into the realignment row FIFO and each row into the FIFOs
   of the sides that move it: an AXI-to-TCDM row into the AXI read side's, a TCDM-to-AXI
   row into the TCDM read side's and the AXI write side's. The AXI write side also takes
   the end tokens of TCDM-to-AXI transfers, whose end markers close their B responses. A
   row is taken when every FIFO it goes to has room, and enters them all in that cycle. The
   realignment row FIFO and the TCDM source row FIFO are ``nj_dma_head_fifo``: a flop FIFO
   whose valid and head are registers loaded with their next values (not empty after the
   cycle's push and pop; the word at the next read pointer, or the word pushed there), the
   same values in the same cycles as a plain FIFO's read mux and fill-level compare, so the
   blocks behind them see flops (``nj_dma_head_fifo_checker`` compares the registers with
   the storage word at the read pointer and the fill level in every cycle).

Burst splitter (``nj_dma_burst``)
   For an AXI side: a row ``[addr, addr + len)`` becomes INCR bursts of size log2(B), each
   starting at a beat-aligned address and ending at the row's end, a 4 KiB boundary or after
   256 beats, whichever is first. The first and last beats of a row are narrow: their
   strobes cover only the row's bytes (W) or their extra bytes are discarded by the
   realignment (R). One burst per cycle.

Read engine (``nj_dma_axi_rd``)
   Issues AR from the splitter while fewer than ``DmaMaxReads`` read bursts are outstanding,
   all with ID 0, so R returns in order. The AR register and the count of outstanding bursts
   are an ``nj_dma_ax_issue``, the unit the write engine uses for AW and its bursts awaiting
   B: it loads the burst's address and beat count when the engine issues, holds the request
   until it is taken, and counts a burst out at its last R beat (or its B). Each burst's
   beat count enters a command FIFO (``nj_dma_head_fifo``: its valid and head are
   registers); the R consumer takes R beats in order and passes them on as source beats. A
   burst of a killed transfer is not issued: its command is marked and the consumer
   produces its beats itself (data not used), so the row structure downstream stays whole.
   R errors record cause 5 or 6 and kill the transfer. The source beats reach the
   realignment through a register slice (one cycle, full throughput; layout partition,
   below).

Realignment (``nj_dma_realign``)
   Per row, with source offset *a* = ``src mod B``, destination offset *d* = ``dst mod B``:
   the row occupies *ns* = ceil((a + len)/B) source beats and *nd* = ceil((d + len)/B)
   destination beats. Destination beat *k* is bytes ``[o, o + B)`` of the 2B-byte window
   {source beat *m*, source beat *m-1*} with *o* = B - (d - a) and *m* = *k* when d >= a,
   else *o* = a - d and *m* = *k* + 1 (one source beat is taken before the first output).
   When the source beats run out, the last destination beat is formed from the held beat
   alone. Strobes: the first beat from byte *d*, the last up to byte (d + len - 1) mod B.
   Pipeline: a row-preparation stage (offsets, beat counts), the control stage that
   registers {current, previous} and *o*, a word shift by o[..3] (8-byte steps), and a byte
   shift by o[2:0]: three register stages after the input, one beat per cycle.

Write engine (``nj_dma_axi_wr``)
   Issues AW from the splitter while fewer than ``DmaMaxWrites`` write bursts are awaiting
   B (the AW register and that count: ``nj_dma_ax_issue``). Each issued burst's beat count
   enters the W command FIFO (W never precedes its AW) and a B FIFO entry
   (``nj_dma_head_fifo``, head in registers); the W path takes the destination beats from
   the realignment through a register slice (one cycle, full throughput; layout partition,
   below), counts them and sets ``wlast``.
   A killed transfer's bursts are not issued (their beats are dropped); beats of bursts
   already issued go out with strobes low. The B tracker takes B in order, records cause 7
   or 8 on an error, and at the transfer's end marker reports the transfer's AXI side done.

TCDM lanes (``nj_dma_tcdm``, ``nj_dma_lane``)
   ``DmaLanes`` independent 64-bit lanes; lane *l* serves 64-bit word *l* of every beat (word
   address ``beat_offset/8 + l``), so the lanes of one beat hit consecutive banks. Each lane
   has a read request FIFO, a write request FIFO, a round-robin choice between them, its own
   request register (``nj_skid_buffer``) and a response FIFO of 4 entries protected by
   credits (a read is requested only with a free entry, as responses cannot be held off). A
   word that holds none of the row's bytes, and any word of a killed transfer, is not
   accessed: it passes through the lane's tag pipeline without a request, keeping order. A
   beat is written when every lane has room for its word and read into a source beat when
   every lane has its word, so a bank conflict stalls only its lane until that lane's 4
   buffered words are used up. An uncorrectable response to a word with row bytes records
   cause 9 and kills the transfer. Each lane returns the transfer's end token after its last
   write response; the transfer's TCDM side is done when all lanes have returned it.

   Every output of ``nj_dma_tcdm`` leaves a flop, as its layout's budgets assume (after
   clock-tree synthesis the clock reaches the block's flops about 200 ps after the ports'
   reference, which logic after a flop cannot absorb). A lane's response FIFO is a head
   register in front of a FIFO of 3 entries: a response goes to the head when the FIFO
   behind it is empty and the head is empty or leaving, and a pop refills the head from the
   FIFO, so a response is at the head one cycle after it arrives, as before, and the source
   beat's data (``src_data_o``) and tag come straight from the heads. The ANDs over the
   lanes (``src_valid_o``, ``dst_ready_o``, ``xfer_done_o``) are registers loaded with the
   AND of each lane's next-cycle value (its next head valid, write FIFO level and end
   token), and each lane's request valid is a register loaded with the request register's
   next valid and access bit; the cycle behaviour is unchanged, and bound checkers compare
   each register with the expression it replaces. ``err_o.valid`` stays the AND of
   ``src_ready_i`` with registers, as the block's SDC budget for it states.

Completion (``nj_dma_cpl``)
   The completion-order FIFO holds the sequence numbers from the address generator. The
   head completes when its destination side reports done (the B tracker for AXI writes,
   the lanes' end tokens for TCDM writes), which keeps completion in launch order. It writes
   ``XFER_STATUS``, ``DONE_ID``, the set's ``IRQ_STATUS``, pulses ``evt_done_o`` (and
   ``evt_err_o``), and decrements the in-flight count. The kill table (one bit and a cause
   per ID mod 16) is set by the error sources and by ``ABORT``, and cleared at launch; every
   stage that starts a burst or a TCDM access looks up its transfer's bit.

CDC bridge (``nj_dma_cdc_bridge``)
   Five ``nj_cdc_fifo`` instances, AW, W, AR, B of depth 8 and R of depth 16, carrying the
   channel payloads unchanged. The R FIFO covers the pointer round trip (each way up to one
   cycle to the first synchronizer edge, the two synchronizer stages and the flag flop: at
   most 4 SoC plus 4 cluster cycles, 18 ns, about 7 SoC cycles), so 400 MHz R beats are
   never throttled by the crossing.

   The bridge is a layout block at sensor_node, so its cluster-side outputs are built for
   the clock tree's insertion delay. Every FIFO has ``PortFlags``: ``src_ready_o`` and
   ``dst_valid_o`` are flops, and the FIFO pushes and pops with them. The ready flop takes
   the full compare of the write pointer after this cycle's push against this cycle's
   synchronized read pointer, the valid flop the empty compare of the read pointer after
   this cycle's pop against this cycle's synchronized write pointer. A synchronized pointer
   one cycle old only hides a freed entry or a new one for that cycle, so each crossing
   takes one cycle more than the bare comparison (a push shows at ``dst_valid_o`` three to
   four destination cycles later) and the round trip of a W slot is about 7 SoC cycles,
   within the depth of 8. B and R have ``DstHeadReg``: ``b_o`` and the R payload come from
   a head register loaded, while ``dst_valid_o`` is low or on a pop, with the entry at the
   next read position. An entry becomes visible one synchronizer stage after its write, so
   the register holds it from the cycle ``dst_valid_o`` rises: the same values in the same
   cycles as the storage read it replaces (checker ``a_dst_head``; proof
   ``cdc_fifo_d4_port``). AW, W and AR payloads leave on the SoC face through the read
   mux, within the SoC-side budget. The synchronizers are the ``nj_tech_sync`` cells of
   ``nj_cdc_fifo``, unchanged. Every cluster-side output of the bridge is a flop (the
   flags) or a head register (``b_o``, the R payload). Insertion-delay screen of the
   sensor_node bridge (250 ps, ``make pnr-screen``): one violating endpoint, ``b_valid_o``
   -3.5 ps (its flag flop through an inverter and three buffers); ``r_valid_o`` +108.7 ps,
   ``w_ready_o`` +109.0 ps, ``ar_ready_o`` +124.1 ps, ``aw_ready_o`` +126.1 ps, payloads
   +150.6 ps; 22,729 cells, 3,466 um2. The screen stands in an ideal 250 ps for the clock
   tree and has no placement; the check of these outputs is the bridge's layout (the layout
   table). At edge_main the head registers add 525 flops (R 519, B 6); the edge_main
   synthesis below includes them.

AXI manager properties
----------------------

* INCR bursts only, ``size`` = log2(B), ``len`` up to 255, never crossing 4 KiB; addresses
  aligned to B; ``lock``, ``cache``, ``prot`` and ``qos`` are 0; ID 0 on AW and AR.
* At most ``DmaMaxReads`` AR without their last R, at most ``DmaMaxWrites`` AW without B.
* ``wstrb`` covers only the bytes of the transfer; W beats of a killed burst have no strobe.
* R and B are always eventually taken; ``rready`` may drop when the realignment or the TCDM
  lanes are full.

Latencies and throughput (cluster cycles)
-----------------------------------------

Measured at edge_main on an idle engine, one aligned beat, TCDM always granting, an AXI
memory answering without wait states (the DMA unit bench with its perf test's settings and
probes at the hart and host ports, the bridge's cluster face, the realignment's input and
output, the write engine's beat input and the TCDM lanes, run outside the suite; the perf
test prints its own ``PERF`` lines):

* Launch read on a hart port: 14 cycles from the request's handshake to the response (12
  of them the launch unit's, grant to response).
* AXI-to-TCDM: the AR enters the CDC bridge 5 cycles after the launch response; the R beat
  leaves the bridge 14 cycles after it and reaches the realignment at 15 (the register
  slice), the TCDM write follows at 20, and the transfer reads as done (``evt_done_o``, from
  the completion unit) at 26, including both crossings of the CDC bridge (three to four
  cycles of the receiving clock each).
* TCDM-to-AXI: the first TCDM read 5 cycles after the launch response, the beat out of the
  realignment at 11, into the write engine at 12 (the register slice), the W beat into the
  bridge at 13, the B out of the bridge at 22, done at 26 (after the B has crossed back).
* Throughput, 64 KiB in one descriptor from a zero-wait memory at 400 MHz against a
  500 MHz cluster clock, from the launch response to done: AXI-to-TCDM 1,024 beats in
  1,043 SoC cycles (1,304 cluster cycles), 0.982 R beats per SoC cycle; TCDM-to-AXI 1,024
  beats in 1,044 SoC cycles (1,305 cluster cycles), 0.981 W beats per SoC cycle (both
  including the first-beat latency). In steady state the realignment and the lanes move one
  beat of B bytes per cluster cycle, 1.25 times the SoC side.

Synthesis and area (edge_main)
------------------------------

``nj_dma`` synthesized alone as a partition (``make synth CFG=edge_main SYN_PART=nj_dma``:
OpenROAD flow synthesis with the slang front end, ``syn/part/config.mk``, hierarchical,
constraints ``syn/part/partition.sdc``) and timed with OpenSTA (``syn/part/sta.tcl``: ASAP7
slow corner for setup and fast corner for hold, ideal clocks, no wires, data pins only):
worst setup slack on data paths +283.8 ps on the cluster clock (into the launch unit's
extent products ``prod_lo_q``/``prod_hi_q``), +986.3 ps on the SoC clock (``soc_ar_o``),
+61.3 ps on the synchronizer stages' 200 ps bound, no violating endpoint; worst hold slack
+32.3 ps; 230,192 cells, 32,862 um2. Where the cells go, from the hierarchical
``synth_stat.txt`` of the run at fcfc2cf (before the bridge's flag flops, the blocks' clock
and reset ports, the event registers and the register slices: 223,302 cells, 30,974 um2,
38,943 flops, 46 % of the area sequential):

==========================================  ========  =====  ======  ========================
part                                        cells     share  flops   largest array
==========================================  ========  =====  ======  ========================
CDC bridge: R FIFO                          44,603    20 %   8,863   16 x 519 (data, ID,
                                                                     resp, last) and its
                                                                     519-bit head register
CDC bridge: W FIFO                          24,487    11 %   4,648   8 x 577 (data, strobes,
                                                                     last)
CDC bridge: AW, AR, B FIFOs                 5,971     3 %    1,126   8 x 61 (AW, AR)
TCDM lanes (8 x about 4,600) and their      37,776    17 %   7,500   per lane: write FIFO
splitter                                                             4 x 93, response head
                                                                     register and FIFO,
                                                                     read FIFO 2
realignment: shifter stages                 22,332    10 %   3,430   pipeline registers of
                                                                     512 to 576 bits
realignment: row FIFO                       13,434    6 %    2,410   20 x 114 and a head
                                                                     register
staging sets (``nj_dma_stage``, 9 sets)     17,410    8 %    2,636   9 x 292 (descriptor,
                                                                     IRQ, LAST_ID)
register block, arbiter, host port, front   9,848     4 %    1,592
launch unit (extent multiplies, checks)     14,737    7 %    803
descriptor queue                            12,294    6 %    2,226   8 x 278
address generator, AXI engines, burst       20,410    9 %    3,709   side row FIFOs 4 deep
splitters, completion, side row FIFOs
==========================================  ========  =====  ======  ========================

Platform macros (the flow's ASAP7 platform): ``fakeram`` is one-port without write mask;
``fakeregfile`` (32x46, 64x64, 128x64; 82, 229 and 275 um2 in their Liberty files) has
one read and one write port with separate addresses, enables and clocks (``rclk``,
``wclk``), a bit write mask and a synchronous read (data after the ``rclk`` edge). For each
large flop array:

* R and W CDC FIFOs: written in the SoC clock and read in the cluster clock, one push and
  one pop per cycle. ``fakeram`` cannot hold them (one port, one clock). ``fakeregfile``
  can, electrically: the pointers stay in flops and cross as today, only the payload moves
  into the array (12 x 32x46 for the R FIFO, about 990 um2 against its 6,385 um2 today;
  13 x 32x46 for the W FIFO, about 1,070 um2 against 3,556 um2, using 8 of 32 words). It
  needs a read-ahead register at the output (synchronous read), a dual-clock 1R1W
  technology wrapper and a macro-backed variant of the common CDC FIFO; the present
  ``nj_tech_sram_tp`` has one clock and refuses two-port arrays above 4,096 bits on ASAP7.
  The largest saving of the unit, not made here (technology wrappers are another owner's).
* Realignment row FIFO (20 x 114, one clock): fits 3 x 32x46 (about 250 um2 against
  1,836 um2) behind the 1R1W wrapper with a read-ahead register.
* Descriptor queue (8 x 278): fits 7 x 32x46 (about 580 um2 against 1,700 um2) using a
  quarter of the depth; a smaller saving.
* Staging sets (9 x 292): a 64x64 or 128x64 with the write mask could hold the 81
  descriptor words, but the map's reset values (REPS = 1) would need an initialization
  walk or a written bit per word, the launch's copy of a set would become nine reads on
  the shared read port, and the interrupt state stays in flops; not worth the change at
  about 2,000 um2.
* Realignment stages and lane buffers: no. The shifter stages are pipeline registers read
  in parallel every cycle, not arrays; the lane FIFOs are 2 to 4 words deep, an eighth of
  the smallest macro.

Layout partition (sensor_node)
------------------------------

At sensor_node ``nj_dma`` is a layout partition that places the front end, the CDC bridge,
the TCDM lanes and the realignment as macros (integration guide, layout partitions). Its own
logic is the descriptor queue, the address generator, the row fan-out and its four row
FIFOs (``nj_dma_rows``), the burst splitters, the AXI read and write engines, two register
slices (``nj_skid_buffer``: the read slice ``u_ard_slice`` between the read engine and the
realignment, the write slice ``u_awr_slice`` between the realignment and the write engine,
for the AXI destination's beats), completion and the event registers; its own outputs are
the event registers (every other port is a block's: ``idle_o``, ``evt_busy_o`` and
``hart_irq_o`` are the front end's).
Each block's clock pin is on a port of its own (``clk_front_i``, ``clk_cdc_i``,
``clk_tcdm_i``, ``clk_realign_i``; the bridge's SoC clock pin on ``soc_clk_i``, which has no
other sink), so in the layout the pins are at the cluster's clock root like every
partition's clock pin. The four event registers are on ``clk_evt_i``, a net of their four
clock pins, so they too are clocked near the root and their outputs leave within a register
output's budget; ``clk_i`` clocks the parent's other registers, on a tree that spans the die
between the blocks (integration guide, block macros and the parent's clock tree). The
blocks' ports that are the parent's own ports through nothing but its wire and port buffer
have the parent's budget less 50 ps in the blocks' SDCs (integration guide, budgets through
a block macro).

The four blocks' reset pins are on ``blk_rst_ni``, a net of those four pins, and ``rst_ni``
reaches only the parent's own registers; both are the one cluster reset (the integrator ties
them together). ``clk_i``'s tree reaches the parent's registers 202 to 396 ps after the
root at WC in the layout, so the reset's removal (hold) check there needs about 325 ps
of delay on ``rst_ni``, while the blocks' reset pins, clocked at the root, need the reset's
release (recovery) by 1,485 ps: on one net with both, the hold repair's delay would be in
front of the blocks' reset pins too.

Paths between the parent and the blocks are timed in the partition's layout through the
blocks' models, and a path from a register on ``clk_i``'s tree into a block pin starts as
late as the tree reaches the register. Every block input that the parent drives and the
block uses, but for the ready chain below, leaves a register of the parent or one gate
after registers: the realignment and TCDM source row FIFOs, the read engine's command FIFO
and the write engine's B FIFO are ``nj_dma_head_fifo`` (address generator above: the same
values in the same cycles as a plain FIFO, no cycle lost), the AXI engines' AW, W and AR
registers, the B ready (the B FIFO's head and an AND), the read slice's valid and data, and
the completion unit's done and kill registers. The blocks' SDCs take them in at 500 (the
realignment's ``axi_valid_i`` at 600), a register output at the clock root.

The ready chain is combinational across the blocks by their interfaces. The
destination-ready select passes the lanes' ``dst_ready_o`` register (TCDM destination) or
the write slice's ready flop (AXI destination) to the realignment's ``out_ready_i``, and
the realignment's row and beat flow control passes it on to its three readies:
``row_ready_o`` into the parent's realignment row FIFO, ``axi_ready_o`` into the read
slice, and ``tcdm_ready_o`` straight to the lanes' ``src_ready_i``, which the lanes take
through their response FIFOs' pop to ``err_o`` and on into the parent's kill table. The
chain ends at the slices and at the parent's registers: the write engine's beat ready, from
its W command FIFO's head, its W register and the bridge's ``w_ready_o`` flag, ends at the
write slice, and the read engine's beat ready is the read slice's ready flop, so the
bridge's ``r_ready_i`` leaves that flop and the read engine's AND with its command head
registers. The blocks' SDCs give the chain's pins these budgets, split by the integration
guide's rule (partition budgets: a receiver in at its sender's budget plus the parent's
part and at least 50 ps for the parent's wires, a block's side its own part and at least
100 ps for its layout, rounded up) with the parts from an insertion-delay screen of the
partition synthesized flat, its blocks inside, at 250 ps on every register clock pin. The
blocks are laid out with these SDCs and close at both corners, and so does the partition,
whose layout times the chain through the blocks' models (WC setup +499.1 ps through the
lanes' ``src_ready_i`` into the kill table; README, layout table), so the budgets stay as
they are:

==================================  ==========================  ==============================
pin                                 figure                      driven by
==================================  ==========================  ==============================
realignment ``out_ready_i``         in at 800                   the destination-ready select:
                                                                the lanes' ``dst_ready_o`` or
                                                                the write slice's ready flop
realignment ``row_ready_o``,        out by 1200                 the realignment, from
``axi_ready_o``, ``tcdm_ready_o``   (output delay 800)          ``out_ready_i`` and its valids
bridge ``r_ready_i``                in at 1350                  the read slice's ready flop
                                                                and the read engine's AND
lanes ``src_ready_i``               in at 1250                  the realignment's
                                                                ``tcdm_ready_o``, direct
lanes ``err_o``                     out by 1500                 the lanes, from
                                    (output delay 500)          ``src_ready_i``; into the kill
                                                                table
lanes ``dst_valid_i``               in at 600                   the realignment's
                                                                ``out_valid_o`` register and
                                                                one AND of the parent
realignment ``axi_valid_i``         in at 600                   the read slice's valid flop
==================================  ==========================  ==============================

The realignment's ``out_ready_i`` and the bridge's ``r_ready_i`` are each one gate of the
parent after a register (the select after the lanes' ``dst_ready_o`` or the write slice's
ready flop, the read engine's AND after the read slice's ready flop). The chain's branch
through ``tcdm_ready_o`` runs from the select through the realignment into the lanes and,
through their ``err_o``, back into the parent's kill table in one cycle: the one path of the
chain that passes through two blocks. It starts at the lanes' ``dst_ready_o`` register,
clocked at the root, or at the write slice's ready flop on ``clk_i``'s tree.

Errors
------

SLVERR or DECERR on R or B, or an uncorrectable TCDM word read for an AXI write, kill the
transfer: from the next cycle no burst or TCDM access of it starts; bursts already issued
drain (R beats taken and dropped, W beats with strobes low, B taken); the address generator
stops its rows; it completes as failed with the first cause recorded, the error interrupt
rises, and the next queued transfer runs. TCDM write responses with ``err`` (a partial write
to an uncorrectable word) are counted as done; the TCDM's own ECC reporting covers them.

Events
------

``evt_rd_beats_o`` counts R beats taken from the CDC bridge, ``evt_wr_beats_o`` W beats put
into it (0 or 1 per cycle each), ``evt_busy_o`` is high while ``STATUS.busy``. The control
block counts them as the cluster counters DMA read beats, DMA write beats and DMA busy
cycles.

Verification hooks
------------------

Bound checkers in ``dv/assert/dma`` check every valid/ready handshake of the unit (payload
stable while valid and not ready, valid not withdrawn), the AXI manager's outstanding-burst
limits and W beat counts per burst, the lane credit counters (never below zero or above the
FIFO depth, a response only with a credit), the in-flight counter, and the FIFOs through the
common-cell checkers.
