Narrow AXI4 infrastructure
==========================

This chapter specifies the cluster's 64-bit AXI4 infrastructure in ``rtl/axi``: the clock
domain crossing bridge, the narrow interconnect with its internal error subordinate, the
AXI-to-TCDM adapter, the converter from the harts' 32-bit external ports to an AXI4
manager, and the SoC-face drains (of the narrow master and the DMA manager, and of the
host slave) with the face side of the reset sequence after ``ndmreset``. Types are
``nj_axi_req_t`` and ``nj_axi_rsp_t`` from ``nj_pkg`` (interfaces chapter): 32-bit address,
64-bit data, 8-bit IDs, ``len``/``size``/``burst``, ``lock``, ``cache``, ``prot``,
``qos``. It is the reference for the unit test benches.

.. code-block:: text

   s_axi --> sub_face_drain --> cdc_bridge --+
                                             |
                                             v
                                           mgr 0 +------------------+ sub 0 --> axi_to_tcdm
   L1 refill ----------------------------> mgr 1 | axi_interconnect | sub 1 --> control block
   axi_from_mem32 -----------------------> mgr 2 |   (+ err_sub)    | sub 2 --> DMA front end
                                                 +------------------+ sub 3 --> cdc_bridge
                                                                                    |
                                                                                    v
                                                            m_axi <-- face_drain <--+

   (axi_to_tcdm drives a TCDM port; sub_face_drain and face_drain are in the SoC domain)

Common rules
------------

* All modules follow the AXI4 handshake rules: a ``valid`` never waits for ``ready``; the
  payload is stable while ``valid`` is high and ``ready`` low; ``ready`` may wait for
  ``valid``. Write data may arrive before, with or after its address. The interconnect
  and the adapter hold early W beats in their two-entry input slice (then ``w_ready``
  falls) until the burst's AW arrives; the error subordinate takes W beats only after the
  AW. AXI4 allows a subordinate to wait for the AW.
* Every output port of every module leaves a register: a flop, a skid-buffer output, or a
  FIFO's flop storage read through the mux of its registered read pointer. Every
  ``ready`` leaves a register, apart from ``w_ready`` of the error subordinate (an AND of
  two flops, inside the interconnect) and the constant ``b_ready``/``r_ready`` of the
  hart converter.
* ``lock``, ``cache``, ``prot`` and ``qos`` pass through unchanged and are not
  interpreted. Exclusive accesses are not supported: an exclusive access is performed as a
  normal access and answered ``OKAY`` (never ``EXOKAY``), which tells the manager that the
  exclusive failed, as AXI4 specifies for subordinates without exclusive monitors.
* ``size`` above 3 is illegal on this 64-bit bus; the adapter treats it as 3 and the
  checker flags it.
* Reset: ``rst_ni`` (asynchronous assert) clears every valid, counter and pointer. Data
  registers have enables and no reset.

nj_axi_cdc_bridge
-----------------

Parameters ``Depth`` (default 8) for AW, W, B and AR, ``RDepth`` (default 8, at least 8)
for R; both powers of two, checked at elaboration.

Ports: ``src_clk_i``, ``src_rst_ni``, ``src_req_i``, ``src_rsp_o`` (the subordinate face: an
external or internal manager drives it), ``dst_clk_i``, ``dst_rst_ni``, ``dst_req_o``,
``dst_rsp_i`` (the manager face: drives the next subordinate).

Function: five ``nj_cdc_fifo`` instances, one per channel, carrying the channel payload
(``nj_axi_ax_t``, ``nj_axi_w_t``, ``nj_axi_b_t``, ``nj_axi_r_t``) unchanged:

=============  ==================  ====================  ===================  ========
instance       written in          from                  to                   depth
=============  ==================  ====================  ===================  ========
``u_aw_fifo``  ``src_clk_i``       ``src_req_i.aw``      ``dst_req_o.aw``     Depth
``u_w_fifo``   ``src_clk_i``       ``src_req_i.w``       ``dst_req_o.w``      Depth
``u_ar_fifo``  ``src_clk_i``       ``src_req_i.ar``      ``dst_req_o.ar``     Depth
``u_b_fifo``   ``dst_clk_i``       ``dst_rsp_i.b``       ``src_rsp_o.b``      Depth
``u_r_fifo``   ``dst_clk_i``       ``dst_rsp_i.r``       ``src_rsp_o.r``      RDepth
=============  ==================  ====================  ===================  ========

``valid`` and ``ready`` of each channel map onto the FIFO's push and pop handshakes, so
every ready and valid of the bridge is a register output of the FIFO (full and empty flags
from registered and synchronized pointers). IDs, bursts and all fields pass unchanged; the
bridge does not reorder anything (each channel is a FIFO, channels are independent as AXI
allows). Outstanding transactions are limited only by the managers and subordinates on
either side. Error responses pass through unchanged; the bridge creates none.

Uses: the host slave (``src`` = SoC clock, behind ``nj_axi_sub_face_drain``, ``dst`` =
cluster clock, manager 0 of the interconnect) and the narrow master (``src`` = cluster
clock, from subordinate 3 of the interconnect, ``dst`` = SoC clock, ``m_axi``). The host's
4-bit ID is zero-extended to 8 bits by the top level before the bridge.

Latency: a beat pushed on one side is visible on the other two to three destination cycles
later (two-flop pointer synchronizer plus the pointer register).

Why depth 8: a FIFO entry is free again for the writer only after the write pointer has
crossed (pointer register, two or three reader cycles), the reader has popped (one reader
cycle to update its gray read pointer) and the read pointer has crossed back (two or three
writer cycles). That round trip is at most 4 writer plus 4 reader cycles: 10 ns + 8 ns =
18 ns, about 7 SoC cycles at 400 MHz and 9 cluster cycles at 500 MHz. Sustained one beat per
cycle of the slower clock needs more entries than round trip expressed in slower cycles
(7 at 400 MHz), hence 8, the next power of two. In the direction from the 500 MHz side to
the 400 MHz side the reader is the slower side and the FIFO simply fills. The R FIFO
carries the long read bursts of the host and the refill; it is never below 8.

Reset: each side takes the system reset of its domain. Resetting one side alone while the
other has traffic open is not supported. After ``ndmreset`` the reset sequence
(``nj_axi_face_drain``, below) resets the cluster side first and the SoC side after it,
and releases the SoC side first, both with no traffic open: a side out of reset may then
push into a FIFO whose other side is still in reset (its synchronized pointers are reset
to 0 and see the push after its release).

Constraints (``syn/nj_cluster.sdc``; integration guide, timing constraints) on every
``nj_cdc_fifo`` instance in both bridges (``u_aw_fifo``, ``u_w_fifo``, ``u_ar_fifo``,
``u_b_fifo``, ``u_r_fifo``):

* gray write pointer (``src_wr_gray_q``) to the first flop of each
  ``gen_wr_ptr_sync[*].u_sync`` chain, gray read pointer (``dst_rd_gray_q``) to the first
  flop of each ``gen_rd_ptr_sync[*].u_sync`` chain, and storage flops (``mem_q``) to every
  flop in the reader's clock domain fed through ``dst_data_o``: ``set_max_delay 2000``
  between the two clocks in both directions (the shorter clock period, 500 MHz), so that
  the skew between the bits of one gray pointer stays under one period of either clock and
  the reader sees at most one changing bit; an entry is written at least two reader cycles
  before the pointer exposing it is synchronized, so one period is enough margin for the
  storage;
* no other path crosses; ``set_false_path`` is not used on these paths (it would drop the
  bound);
* each pointer bit's two-flop chain (``nj_tech_sync``) is kept whole by synthesis and
  layout and its stage-to-stage path is bounded to 200 ps (integration guide,
  synchronizers).

nj_axi_interconnect
-------------------

Parameter ``Cfg`` (``nj_cfg_pkg::nj_cfg_t``; uses ``Cfg.ClusterBase``, whose low 20 bits
must be 0, checked at elaboration). Ports ``clk_i``, ``rst_ni``, ``mgr_req_i[3]``,
``mgr_rsp_o[3]`` (packed arrays), ``sub_req_o[4]``, ``sub_rsp_i[4]``.

Managers: 0 host (from the slave bridge), 1 L1 refill, 2 core external accesses
(``nj_axi_from_mem32``). Subordinates: 0 AXI-to-TCDM, 1 control block, 2 DMA window,
3 external master (slave side of the narrow master bridge), and internally 4, an
``nj_axi_err_sub``.

Address decode (on ``addr`` of AW or AR; ``offset = addr[19:0]``, in window when
``addr[31:20] == Cfg.ClusterBase[31:20]``):

==============================================  ====================================
address                                         subordinate
==============================================  ====================================
in window, offset ``0x0_0000`` to ``0x7_ffff``  0 AXI-to-TCDM
in window, offset ``0x8_0000`` to ``0x8_0fff``  1 control block
in window, offset ``0x8_1000`` to ``0x8_1fff``  2 DMA window
in window, offset ``0x8_2000`` to ``0xf_ffff``  4 error subordinate (DECERR)
outside the window, manager 1 or 2              3 external master
outside the window, manager 0 (host)            4 error subordinate (DECERR)
==============================================  ====================================

A burst is routed by its first address. AXI4 bursts do not cross 4 KiB and every region
above is 4 KiB aligned, so a burst never spans two subordinates. The TCDM region beyond
``Cfg.TcdmBytes`` is still routed to the adapter, which answers ``SLVERR`` (the TCDM answers
such addresses with ``err``).

ID handling: managers use ID bits ``[4:0]`` only (bits ``[7:5]`` must be 0; the checker
flags a violation, the interconnect overwrites them). Towards every subordinate the ID is
``{manager index[2:0], id[4:0]}`` (bits ``[7:5]`` = 0, 1 or 2). B and R are routed to the
manager named by ``id[7:5]`` and return with ``id[7:5]`` cleared. Subordinates must return
the ID unchanged. The external master therefore sees IDs 0x20-0x3f (L1 refill) and
0x40-0x5f (cores).

Structure, per manager: input register slices (``nj_skid_buffer``) on AW, W and AR, output
register slices on B and R. Per subordinate (including the error subordinate): output
register slices on AW, W and AR, input register slices on B and R. The return path (B and
R input slices, per-manager arbiters, output slices) is the submodule
``nj_axi_rsp_mux``. Every ready and valid at a port is a register output; no
combinational path joins a subordinate's ready to a manager's valid or ready, or the
reverse.

Ordering and outstanding limits: each manager has, per direction (reads, writes), a
counter of outstanding transactions (AR granted, last R beat not yet returned; AW granted,
B not yet returned) and the index of the subordinate they went to. A new AR (AW) of that
manager may be granted only if its counter is 0 or its target is the recorded subordinate,
and the counter is below ``MaxTxn`` = 16. So at any time all outstanding reads (writes) of a
manager are at one subordinate, and responses of one ID come back in issue order, because
every subordinate keeps per-ID order. A manager switching subordinates waits until its
previous ones have completed. The counter decrements when the last R beat (the B) enters
the manager's output slice.

Arbitration: per subordinate, one round-robin arbiter (``nj_rr_arbiter``) for AW and one
for AR among the managers whose request targets it and passes the ordering gate. The
priority moves past the winner only when the grant is taken (the subordinate's output
slice and, for AW, its W-routing FIFO have room).

Write data: per subordinate a W-routing FIFO (``nj_fifo``, ``WRouteDepth`` = 8 entries)
records the manager index of each granted AW in grant order; the subordinate takes W beats
only from the manager at the FIFO head and pops it on the beat with ``last``. A manager's
W beats go to the subordinate of its outstanding writes (the recorded index), and pass
when that subordinate's FIFO head names the manager. W beats therefore follow AW order per
subordinate and are never interleaved. An AW is granted only while the W-routing FIFO has
room. W before AW is held in the manager's input slice until the AW is granted.

Responses: per manager, one round-robin arbiter among the subordinates presenting a B
(an R) whose ``id[7:5]`` names the manager; an R grant is held until the beat with
``last`` so that a burst is not interleaved with another subordinate's beats (by the
ordering rule only one subordinate ever holds responses for a manager; the checker asserts
it). A subordinate's B or R with ``id[7:5]`` above 2 is an error caught by the checker; the
RTL drops nothing and routes it nowhere (it would stall: the ID is outside the protocol).

Throughput and latency: one beat per cycle on every path (AW, W, AR, B, R) from any manager
to any subordinate, when neither side stalls and no other manager competes. Latency is two
cycles in each direction (input slice, output slice): AW/AR handshaken at a manager port
in cycle t is valid at the subordinate port in cycle t+2; likewise B and R. A W beat moves
once its route is visible: the route is written when the AW is granted (cycle t+1) and
read from the cycle after, so a first W beat that arrives together with its AW on an idle
path reaches the subordinate in cycle t+3, and a 16-beat burst then takes 17 cycles at the
manager port (measured); following bursts, whose AW is granted ahead of their data, see
no gap.

Errors: DECERR from the error subordinate as listed above; all other responses pass
unchanged.

nj_axi_err_sub
--------------

Ports ``clk_i``, ``rst_ni``, ``axi_req_i``, ``axi_rsp_o``. Answers every burst with DECERR and
full AXI4 protocol. Write: accepts one AW (``aw_ready`` high while no write is held), then
the W beats of that burst (``w_ready`` high while an AW is held and no B is pending),
discarding the data; after the beat with ``last`` it presents B with the AW's ID and
``resp`` = DECERR, and accepts the next AW once the B has been taken. Read: accepts one AR
(``ar_ready`` high while no read is active), then returns ``len`` + 1 R beats with the AR's
ID, ``data`` = 0, ``resp`` = DECERR, ``last`` on the final beat; the next AR is accepted
after the last beat is taken. Reads and writes are independent. Throughput is not a
requirement for the error path: one write burst every ``len`` + 3 cycles, one read burst
every ``len`` + 2 cycles.

nj_axi_to_tcdm
--------------

Parameters ``Cfg``, ``MgrFetch`` (1) and ``MgrCore`` (2), the interconnect's manager
indices of the L1 refill and the cores' external path. Ports ``clk_i``, ``rst_ni``,
``axi_req_i``, ``axi_rsp_o``, ``tcdm_req_valid_o``, ``tcdm_req_o`` (``nj_tcdm_req_t``),
``tcdm_src_o`` (``nj_tcdm_src_e``), ``tcdm_gnt_i``, ``tcdm_rsp_i`` (``nj_tcdm_rsp_t``). An
AXI4 subordinate on one TCDM port (the last crossbar port). ``tcdm_src_o`` is the master
class of the request for the TCDM's ECC log, held in the request register with it: from the
manager index in ID bits ``[7:5]``, ``TcdmSrcFetch`` for ``MgrFetch``, ``TcdmSrcCore`` for
``MgrCore``, ``TcdmSrcHost`` otherwise.

Pipeline:

1. Input register slices on AW, W and AR (registered ready).
2. Two burst address generators (``nj_axi_burst_gen``), one for writes, one for reads.
   Each holds the current burst (ID, beat address, beats left, size, burst type, wrap
   mask) and presents one beat per cycle: word address, byte-lane mask and ``last``. It
   loads the next AW (AR) in the cycle its last beat is taken, so bursts follow each other
   without a gap.
3. Beat arbitration: a round-robin arbiter between the read beat and the write beat (a
   write beat needs both the generator's beat and a W beat). Only one beat per cycle enters
   the TCDM request register, so reads and writes share the port fairly and proceed in
   parallel. The priority moves only when a beat is taken.
4. TCDM request register (``nj_skid_buffer``): ``tcdm_req_valid_o`` and ``tcdm_req_o``
   leave it; it holds the request stable until ``tcdm_gnt_i``. ``gnt`` only pops this
   register.
5. Response tag pipeline: two registers carry {read/write, ``last``, ID} of each granted
   beat alongside the fixed two-cycle TCDM latency, so the tag is aligned with the
   response. The tag's valid qualifies the response (``tcdm_rsp_i.valid`` is not used by
   the logic; the checker asserts that both agree). ``sc_fail`` is not used.
6. Response buffers: the R FIFO (``RDepth`` = 8 entries of {ID, data, resp, last}) and the
   B FIFO (``BDepth`` = 8 entries of {ID, resp}); their outputs drive R and B.

Address mapping: beat byte address ``a`` is kept as ``addr[18:0]`` of the burst; the TCDM
word address is ``a[18:3]``. The interconnect delivers only window offsets
``0x0_0000``-``0x7_ffff``; bits above 18 are ignored.

Bursts (``N`` = ``len`` + 1 beats, ``B`` = 2^``size`` bytes per beat, start address ``A``):

* INCR: beat 0 at ``A``; beat ``n`` > 0 at ``align(A, B) + n*B``. The low 12 bits
  increment; AXI4 forbids crossing 4 KiB.
* FIXED: every beat at ``A``.
* WRAP: ``A`` aligned to ``B``, ``N`` in {2, 4, 8, 16}; the addresses increment by ``B`` and
  wrap inside the ``N*B``-byte block containing ``A`` (``wrap mask`` = ``N*B - 1``). Other
  lengths are illegal and flagged by the checker; the generator then behaves as INCR.

Narrow transfers (``size`` < 3): the byte-lane mask of a beat covers the bytes from the
beat address to the end of its ``B``-aligned container inside the 64-bit word (for
aligned beats, ``B`` bytes at lane ``a[2:0]``). Write: TCDM ``be`` = ``wstrb`` AND the
lane mask, ``wdata`` = ``W.data`` unchanged (AXI puts narrow data on its own byte lanes); a
beat whose ``be`` is 0 is still sent (the TCDM does a partial write with no byte enabled).
Read: the full 64-bit word is returned as R data, so the addressed lanes carry the right
bytes; the read request's ``be`` is the lane mask (the TCDM ignores it for reads). TCDM
``we`` = 1 for writes, ``amo`` = none, ``hart`` = 0. W ``last`` is not used: the AW length
ends a burst (the checker flags a mismatch).

Credits (responses cannot be back-pressured): a read beat enters the request register only
while the R credit counter (reset to ``RDepth``) is non-zero; it decrements per read beat
issued and increments per R beat taken by the interconnect. The last write beat of a burst
enters only while the B credit counter (reset to ``BDepth``) is non-zero, with the same
rule for B. So every TCDM response finds a reserved entry. With 8 entries a credit returns
within five cycles of its use (request register, grant, two cycles of TCDM latency, R
FIFO), so a stream of reads runs at one beat per cycle.

Errors: a TCDM response with ``err`` (uncorrectable ECC, address beyond
``Cfg.TcdmBytes``) gives that R beat ``resp`` = SLVERR; other beats of the burst are OKAY.
The B of a write burst is SLVERR if any of its beats erred, else OKAY.

Ordering: reads are answered in AR order, writes in AW order (one generator each, the TCDM
answers in grant order). Between a read and a write there is no ordering, as AXI4 allows
for the two channels; a manager that needs it waits for B.

Throughput and latency: one beat per cycle when the TCDM grants every cycle and R and B
are not stalled (shared between reads and writes when both are active). AR at the port in
cycle t gives the first R beat at the port in cycle t+6 without a bank conflict (slice,
generator load, request register, grant, two cycles TCDM latency, R FIFO). A single-beat
write: AW and W in cycle t, B in cycle t+6.

nj_axi_from_mem32
-----------------

Parameter ``Cfg`` (``N`` = ``Cfg.NumHarts``). Ports ``clk_i``, ``rst_ni``,
``mem_req_valid_i[N]``, ``mem_req_i[N]`` (``nj_mem32_req_t``), ``mem_req_ready_o[N]``,
``mem_rsp_o[N]`` (``nj_mem32_rsp_t``), ``axi_req_o``, ``axi_rsp_i``.

Function: each hart's 32-bit external request becomes one single-beat AXI4 transaction:
``id`` = hart index, ``addr`` = ``{req.addr[31:2], 2'b00}``, ``len`` = 0, ``size`` = 2,
``burst`` = INCR, ``lock`` = 0, ``cache`` = 0, ``prot`` = 3'b001 (privileged data access:
harts run in M-mode), ``qos`` = 0. A write sends W with ``data`` = ``{wdata, wdata}``,
``strb`` = ``be`` on lanes 3:0 when ``addr[2]`` = 0 and lanes 7:4 when ``addr[2]`` = 1,
``last`` = 1; AW and W leave in the same cycle. A read returns ``rdata`` = R data lanes
31:0 or 63:32 by the request's ``addr[2]``.

Structure: per hart an input register slice (registered ``mem_req_ready_o``); two
round-robin arbiters among the harts, one for writes (AW and W output slices both with
room) and one for reads (AR output slice); output register slices on AW, W and AR. A write
of one hart and a read of another may leave in the same cycle.

Ordering and outstanding limit: per hart a counter of outstanding transactions (at most
``MaxOutstanding`` = 4) and their direction. A request whose direction differs from the
outstanding ones waits until they have all completed. So a hart's responses return in its
request order (AXI keeps order per ID and direction), and a read after a write to the same
address sees the write. A per-hart FIFO of 4 entries keeps ``addr[2]`` of outstanding reads.

Responses: ``b_ready`` and ``r_ready`` are always 1: every outstanding transaction has its
response slot reserved by the counter and the hart port never back-pressures. The
response is registered: ``mem_rsp_o[h].valid`` is high the cycle after a B or R with
``id`` = h, with ``err`` = 1 for SLVERR or DECERR (``resp[1]``). A B and an R for the same
hart in one cycle cannot occur (direction rule).

Latency: request at the hart port in cycle t (accepted) is at the AXI port in cycle t+2;
a response at the AXI port in cycle t is at the hart port in cycle t+1. Throughput: one
read and one write per cycle across the harts; per hart up to four in flight.

nj_axi_face_drain
-----------------

The SoC face of a manager's CDC bridge toward the SoC: one instance at the narrow master
(``u_ext_drain``, between ``u_ext_bridge`` and the ``m_axi`` port) and one at the DMA
manager (``u_dma_drain``, between ``u_dma``'s SoC face and the ``d_axi`` port), in the SoC
clock domain; both sit in ``nj_cluster_soc_face`` (instance ``u_soc_face`` of
``nj_cluster_body``) with the CDC bridges of the host slave and the narrow master and the
host slave's drain (``nj_axi_sub_face_drain``, below). The payloads are opaque: AW and AR
records of ``AxWidth`` bits (the whole ``nj_axi_ax_t`` or ``nj_dma_ax_t``; the AW length
also on ``m_aw_len_i``), W data and strobes, B records of ``BWidth`` bits, R records
without ``last`` of ``RWidth`` bits.

==================  ==========================================================================
parameter           meaning
==================  ==========================================================================
``MaxOpen``         most transactions per direction open at the face (sizes the counts):
                    ``AxiIcSubPortMaxTxn`` (48) at the narrow master, every interconnect
                    manager's counted transactions (counted until the answer has crossed
                    back); the larger of ``Cfg.DmaMaxReads`` and ``Cfg.DmaMaxWrites`` at
                    the DMA (the engines count a burst until its answer is taken)
``MaxWrOpen``       most accepted AWs whose W burst is incomplete: 4 at the narrow master,
                    ``Cfg.DmaMaxWrites`` at the DMA
==================  ==========================================================================

Mode: ``drain_i``, high for drain mode, a register of the SoC domain in the reset tree
(``nj_cluster_resets``, below), never the reset net itself. ``open_o`` (from registers): an
AR accepted without its last R, an AW accepted without its B, an AW or AR presented and not
accepted since an earlier cycle, or an accepted AW still owing W beats. ``busy_o`` is
``drain_i`` and ``open_o``.

Normal mode (``drain_i`` low): every channel passes combinationally, one mux level after
the bridge's flops, except

* AW is held off (valid and ready) while ``MaxWrOpen`` accepted AWs have an incomplete W
  burst; the gate closes only on an AW handshake, so a presented AW keeps its valid;
* a W beat passes only while an accepted AW owes beats or an AW has been presented at the
  face since an earlier cycle (its burst not yet complete): W may go ahead of the AW
  handshake, never ahead of AWVALID, and at the earliest one cycle after it. The gate and
  the burst length it compares are registers, so no path runs from ``m_aw_*`` or
  ``s_aw_ready_i`` to ``s_w_valid_o``, ``s_w_last_o`` or ``m_w_ready_o``.

The drain counts at the face, on its power-on reset ``rst_ni``: ARs accepted without their
last R, AWs accepted without their B, the lengths of accepted AWs whose W burst is
incomplete (a ``MaxWrOpen``-entry FIFO, oldest first), the beats of the W burst in progress
and whether the presented AW's burst is already complete; it copies the AW, AR and W beat
presented and not accepted in each normal cycle.

Drain mode (``drain_i`` high): the manager side sees no valid and no ready; an AW, AR or W
beat that was presented and not accepted when drain mode began stays presented from its
copy, payload unchanged, until accepted; the other W beats owed to every accepted or
presented AW are sent with WDATA and WSTRB 0 and WLAST on the burst's last beat;
``s_b_ready_o`` and ``s_r_ready_o`` are 1, and every B and last R is counted off. Nothing
new is accepted, so ``open_o``, once low in drain mode, stays low.

Reset sequence after ``ndmreset`` (``nj_cluster_resets``; every request a register, every
crossing an ``nj_tech_sync``; debug chapter, "Reset and ndmreset", for the rest of the
cluster):

1. ``ndmreset`` sets the cluster-domain request ``cl_req_q``, held until the SoC domain's
   acknowledge comes back, whatever the width of ``ndmreset``.
2. The SoC domain sets ``soc_req_q`` from it: every face (``m_axi``, ``d_axi`` and
   ``s_axi``) enters drain mode (``drain_i``) before either side of a bridge resets.
   ``soc_req_q`` stays while the cluster request is seen, until the SoC system reset has
   been requested, and while any face's ``open_o`` is high (``face_open_o`` of
   ``nj_cluster_soc_face``, the OR of the three drains').
3. ``soc_req_q``, synchronized back (the acknowledge), requests the cluster system reset:
   the cluster side of the bridges and the cluster's managers reset while the faces
   already block whatever the bridges' SoC sides present.
4. The cluster system reset, synchronized into the SoC domain, requests the SoC system
   reset (held while ``soc_req_q``): the SoC side of the bridges resets after the cluster
   side.
5. Once every face has nothing open (the SoC has answered everything accepted at
   ``m_axi`` and ``d_axi``; at ``s_axi`` the host has sent the W beats it owed and taken
   every answer), ``soc_req_q`` falls; the SoC system reset releases two SoC cycles later,
   drain mode ends with that release, and the cluster system reset releases two cluster
   cycles after the acknowledge falls.

In drain mode no bridge's SoC side sees a valid or a ready: between the reset of a bridge's
cluster side and that of its SoC side, the SoC side's synchronized pointers of the side in
reset would show entries that are not there. At ``m_axi`` and ``d_axi`` the drains finish
what the faces had accepted and take the SoC's answers; at ``s_axi`` the host slave's drain
(``nj_axi_sub_face_drain``, below) answers every transaction accepted there whole, takes the
W beats still owed, and holds new AWs and ARs until drain mode ends. So no answer to a
transaction that the reset dropped reaches a manager, a count or the L1 of the cluster, no
entry of a side in reset reaches any port, and both sides of each bridge leave reset with
no traffic open. A SoC that never answers a transaction accepted at ``m_axi`` or ``d_axi``,
and a host that never takes its answers at ``s_axi`` or never sends the W beats it owes
there, keep the cluster in reset (integration guide). The reset tree's SoC-domain request
(``soc_face_hold_o``) is a QACTIVE source, and its cluster-domain level ``sys_rst_held_o``
(``cl_req_q`` or the acknowledge) keeps the quiet condition false and
``dmstatus.ndmresetpending`` at 1 (power and debug chapters).

Timing: every output is one mux after the bridge's flop outputs or the SoC's inputs, its
select a register; the W gate and the WLAST of owed beats come from registers.

nj_axi_sub_face_drain
---------------------

The SoC face of the host slave: one instance (``u_host_drain`` in ``nj_cluster_soc_face``)
between the ``s_axi`` port (``soc_req_i``, ``soc_rsp_o``: the SoC's manager) and the SoC
side of the host slave's CDC bridge ``u_host_bridge`` (``bridge_req_o``,
``bridge_rsp_i``), in the SoC clock domain on the SoC power-on reset ``rst_ni``
(``soc_rst_ni``), so that its tables survive the system reset of the bridge. Types
``nj_axi_req_t`` and ``nj_axi_rsp_t`` on both sides.

==================  ==========================================================================
parameter           meaning
==================  ==========================================================================
``IdWidth``         ID bits kept per transaction: ``AxiSlvIdWidth`` (4), the ``s_axi`` ID;
                    the B and R IDs of drain mode are these bits, the bits above zero (1 to
                    ``AxiIdWidth``, checked at elaboration)
``MaxRdOpen``       most ARs open at the face (accepted without their last R): 36 at the host
                    slave, as many as the path behind it holds (the bridge's AR FIFO,
                    ``HostCdcDepth`` = 8, the interconnect's host manager port,
                    ``AxiIcMgrPortMaxTxn`` = 20, and the bridge's R FIFO, 8), so the gate
                    never closes before the path does; default 16
``MaxWrOpen``       most AWs open at the face (accepted without their B): 36 at the host
                    slave, likewise (AW FIFO, manager port, B FIFO); default 16
==================  ==========================================================================

``MaxRdOpen`` and ``MaxWrOpen`` are at least 1, checked at elaboration.

Mode: ``drain_i``, high for drain mode, the same register of the reset tree as the other
drains' (``nj_cluster_resets``, above), never the reset net itself. ``open_o`` (from
registers): an AR accepted without its last R, or an AW accepted without its B (which
covers an AW whose W beats are still owed). ``busy_o`` is ``drain_i`` and ``open_o``; the
cluster uses ``open_o`` alone (``face_open_o``).

The drain keeps, on ``rst_ni``, oldest first (one ``nj_fifo`` each): the ID and length of
every AR accepted without its last R (``MaxRdOpen`` entries), the ID of every AW accepted
without its B and the length of every accepted AW whose W burst is incomplete
(``MaxWrOpen`` entries each). It counts the beats of the R burst and of the W burst in
progress, holds one W beat taken from the SoC and not yet forwarded (the W register), and
copies the B and the R beat presented and not taken in each normal cycle (data registers
with enables). The gates reserve the room: a push never finds its table
full, and a pop finds its head pushed in an earlier cycle.

Normal mode (``drain_i`` low): every channel passes, one mux level after the bridge's flops
or the SoC's inputs, except

* AR (AW) is held off, valid toward the bridge and ready toward the host, while
  ``MaxRdOpen`` ARs (``MaxWrOpen`` AWs) are open; the gate opens on a last R (a B) taken
  at ``s_axi``;
* W beats pass through the W register: WREADY at ``s_axi`` is high while the register is
  empty or its beat leaves in that cycle, and the registered beat goes to the bridge only
  while an accepted AW owes beats. So one W beat may be taken ahead of its AW, none enters
  the bridge ahead of it (at the earliest one cycle after the AW handshake: the owed count
  is a register loaded by the handshake), and W runs at one beat per cycle, also for a host
  that presents AW and W together and waits for both handshakes.

Drain mode (``drain_i`` high: the bridge about to reset, in reset or just out of it): the
bridge side sees no valid and no ready. AW and AR wait at ``s_axi`` (ready 0) and are
accepted in normal mode after the release. The W beats still owed to every accepted AW are
taken and dropped (through the W register, one per cycle); a W beat of no accepted AW
waits in the register and goes to the bridge after the release, once its AW is
accepted. Each accepted AW whose W
burst is complete gets one B, and each accepted AR its remaining beats of ``ARLEN`` + 1, in
acceptance order: a B or R beat that was presented and not taken when drain mode began
keeps its payload until its handshake; every other one is SLVERR with its AW's or AR's ID,
R data 0 and RLAST on the burst's last beat. An R burst in progress continues from its next
beat. So every transaction accepted at ``s_axi`` is answered whole: one B per AW after its
last W beat, ``ARLEN`` + 1 R beats with RLAST on the last. SLVERR tells the host only that
the reset cut the transaction: a write answered SLVERR may have taken effect in part or in
whole, and an answer that the cluster had given but the bridge had not yet presented at
``s_axi`` is replaced by SLVERR. Nothing new is accepted, so ``open_o``, once low in drain
mode, stays low; the reset sequence keeps drain mode until then (above).

Ordering: the drain answers in acceptance order and counts the bridge's B and R beats
against its table heads, so it relies on the cluster answering the face's reads, and its
writes, each in acceptance order whatever their IDs. The interconnect keeps all of a
manager's outstanding transactions of one direction at one subordinate
(``nj_axi_interconnect``, ordering and outstanding limits), which answers them in order. The
bound checker asserts it.

Timing: every output is one AND or mux level after the bridge's flop outputs, the SoC's
inputs or the drain's registers; the mode, the gates and the due answers are registers or
compares of registers, so no path runs from an ``s_axi`` input to an ``s_axi`` output.
Latency: one cycle on W (the register), none on the other channels in normal mode; the
tables load from each cycle's handshakes.

Checkers (``dv/assert/axi``)
----------------------------

``nj_axi_bind.sv`` (a module holding ``bind`` statements; a bench instantiates it, or
lists it as a top) attaches one checker to every instance of each module, except the CDC
bridge's: its checker needs the drain mode of the drains around the bridge, which the bridge
does not see, so it is bound per bridge into ``nj_cluster_soc_face``
(``u_host_bridge_checker`` and ``u_ext_bridge_checker``, with the drains' ``drain_i``), and a
bench that instantiates a bridge instantiates its checker beside it (drains 0). ``assert.f``
lists the files. The common cells carry their own checkers (``dv/assert/common``).

* ``nj_axi_protocol_checker`` (used by all of the following, on every AXI port): each
  channel's ``valid`` held until ``ready`` with a stable payload; AW and AR with ``size``
  at most 3, a defined burst type, a legal WRAP length and no INCR burst across 4 KiB; the
  W beat count of each burst equals its AW ``len`` + 1 (W bursts paired with AWs in
  order, so ``last`` on the wrong beat fails); every B has an outstanding AW of its ID and
  follows a completed W burst; every R has an outstanding AR of its ID, with ``last``
  exactly on beat ``len`` + 1 (per ID, in order); optionally ID bits above ``[4:0]`` zero
  on AW and AR (manager ports of the interconnect, the converter's port). Inputs
  ``req_drain_i`` and ``rsp_drain_i`` (default 0): high in a cycle in which a drain in front
  of the port holds the AW, W and AR valids (the B and R valids) low; a valid presented
  without ready may fall in such a cycle, while a payload change with the valid still high,
  and every other rule, still fail.
* ``nj_axi_interconnect_checker``: protocol on the three manager ports and the five
  subordinate ports (including the error subordinate); no AW (AR) granted while a
  manager's counter is at ``MaxTxn``; no B (last R) returned to a manager whose counter is
  0; a subordinate's B and R ID names a manager (``id[7:5]`` < 3); AW and AR grants one-hot
  per subordinate; a manager's W beat taken by at most one subordinate, and only by the
  one its writes are outstanding at; at most one subordinate presents B (R) for a manager
  at a time.
* ``nj_axi_to_tcdm_checker``: protocol on the port; TCDM request stable until granted; a
  TCDM response two cycles after every grant and its valid equal to the tag pipeline's;
  beat grant one-hot; R and B credit counters at most their depth; modelled R and B FIFO
  occupancy never pushed past the depth or popped at zero; credits plus occupancy never
  above the depth.
* ``nj_axi_from_mem32_checker``: protocol on the port; AW and AR single-beat, size 2, ID a
  hart index; write and read grants one-hot; per hart at most four transactions
  outstanding and never of both directions; no B (R) for a hart without outstanding
  writes (reads); no B and R for one hart in one cycle; no hart response without an
  accepted request.
* ``nj_axi_cdc_bridge_checker``: protocol on the subordinate face (source clock) and the
  manager face (destination clock), each while its side is out of reset, except from the
  other side's reset assertion to its own side's (a side in reset alone shows its pointers
  at 0 to the other, whose face means nothing until it is reset too; a side released first
  after both were reset is checked at once). From the start of drain mode a valid that a
  drain withdraws from a face is not flagged (``src_drain_i``: the host slave's drain
  withdraws AW, W and AR at ``u_host_bridge``'s subordinate face; ``dst_drain_i``: the
  narrow master's drain withdraws B and R at ``u_ext_bridge``'s manager face); the
  properties otherwise stay on. A lost or duplicated beat in a crossing shows as a W count,
  B or R error on one of the faces. The FIFOs' own full/empty checks are in the common cell
  checker.
* ``nj_axi_err_sub_checker``: protocol on the port; every B and R beat is DECERR.
* ``nj_axi_face_drain_checker``: at the SoC side, in both modes and across the changes of
  mode, AW, AR and W keep valid and payload until their handshake; a W beat only with or
  after its AW's AWVALID and WLAST exactly on beat ``len`` + 1 (the checker's own queue of
  presented AW lengths and beat count); no B or last R at the checker's own open count of
  0, the unit's counts equal to the checker's, within ``MaxOpen``, the W length FIFO within
  ``MaxWrOpen``; ``open_o`` exactly "open, held or owed", ``busy_o`` high whenever
  something is open or owed in drain mode and equal to ``drain_i`` and ``open_o``; the
  manager's WLAST on its AW's last beat; in drain mode no manager-side valid or ready, B
  and R accepted, WSTRB 0 but for a beat kept from normal mode, and ``busy_o`` once low
  stays low.
* ``nj_axi_sub_face_drain_checker``: the protocol checker at the SoC side on the power-on
  reset, in both modes and across the changes of mode and the bridge's reset; in drain
  mode no bridge-side valid or ready and every accepted transaction answered whole (one B
  per AW after its last W beat, ``ARLEN`` + 1 R beats with RLAST on the last, SLVERR and R
  data 0 but for a B or R beat kept from normal mode, which keeps its payload); the
  bridge's B and R in acceptance order; the AR and AW gates at ``MaxRdOpen`` and
  ``MaxWrOpen``; the W register: WREADY exactly while it is empty or its beat leaves, at
  most one beat taken ahead of its AW, a beat to the bridge only while an accepted AW owes
  beats and with the SoC's payload, in drain mode an owed beat dropped and one not owed
  kept; the unit's counts and W register equal to the checker's; ``open_o`` and
  ``busy_o`` against their definitions.
* ``nj_cluster_resets_checker`` (``dv/assert/top``): the reset sequence above: the cluster
  request held until acknowledged; the cluster system reset asserted only two cycles after
  the acknowledge, held while it is high, released only after two cycles without it;
  ``soc_req_q`` held until the SoC system reset is requested, that request only with the
  cluster reset seen asserted; the SoC system reset asserted only after its request, held
  while it is high, released only after a cycle with ``soc_req_q`` low and no face open;
  drain mode covering ``soc_req_q`` and the SoC system reset and ending only after a cycle
  with no face open; ``sys_rst_held_o`` high from the cycle after ``ndmreset``.

What was run
------------

* Lint: ``verilator --lint-only -Wall`` (with ``lint/axi.vlt``) and ``slang`` with each
  module as top (``nj_axi_cdc_bridge``, ``nj_axi_err_sub``, ``nj_axi_burst_gen``,
  ``nj_axi_rsp_mux``, and ``nj_axi_interconnect``, ``nj_axi_to_tcdm``,
  ``nj_axi_from_mem32`` in edge_main and sensor_node through small wrappers): clean.
* Elaboration: ``yosys`` ``read_slang``, ``hierarchy``, ``proc``, ``check -assert`` on the
  same tops: no latch, loop, undriven or multiply driven net.
* A smoke bench of the designer (not a unit bench): host bursts through bridge,
  interconnect and adapter to a TCDM model with random grants (INCR, FIXED, WRAP, every
  size, random strobes, W before AW, random B/R backpressure, concurrent reads and
  writes), DECERR at ``0x8_2000`` and outside the window, routing of the two register
  windows, SLVERR on an erring TCDM word and beyond ``Cfg.TcdmBytes``, all harts through
  the converter (TCDM words and external DECERR), a full-rate burst from manager 1, and a
  reset of both domains with bursts in flight followed by a fresh write and read; checkers
  bound, random initial state, both configurations, seeds 1 to 3 (edge_main also 4 to 6):
  passing. Measured: a 16-beat host read in 16 SoC cycles; manager port AR to first R
  from the adapter 10 cluster cycles; a 16-beat read in 16 and a 16-beat write in 17
  cluster cycles at a manager port; 16 single-beat writes (AW and W together) accepted in
  16 cycles, the last B 9 cycles after the last W.
* The unit bench ``dv/unit/axi_path`` (written from this chapter by another engineer,
  with the TCDM unit behind the adapter): both lines of its ``tests.txt`` pass in
  edge_main and sensor_node.
* Layout screen of the sensor_node partition ``nj_axi_interconnect`` (the flow's synthesis
  of ``syn/pnr/nj_axi_interconnect``, then OpenSTA at the slow corner with the partition's
  SDC and 250 ps of clock latency on every internal register clock pin, the ports still
  referenced to the clock root, as after clock-tree synthesis): no violation; worst
  +82.5 ps at a port, ``sub_req_o`` (a subordinate's ``b_ready``, the B input slice's skid
  flag through one buffer), every other output +87.7 ps or more, flop-to-flop and input
  paths +1,100 ps or more. Without the latency the worst is +332.5 ps (partition table of
  the integration chapter). Every port signal leaves a register, so no RTL change was
  needed. Its routed-netlist smoke test is ``make pnr-smoke PART=nj_axi_interconnect`` (the
  unit bench ``axi_path_sensor_node``).
* Formal (verification chapter, formal proofs): the interconnect and its error
  subordinate are proved unbounded (``axi_ic_*``); the AXI-to-TCDM adapter likewise
  (``axi_to_tcdm_*``).
* Not run: formal proofs of the CDC bridge and the hart converter, the layout
  (``make pnr``).
