Unit interfaces
===============

This chapter fixes the protocols between units. The types are in ``rtl/pkg``
(``nj_cfg_pkg``, ``nj_pkg``, ``nj_fp_pkg``); this text says how they move. A unit's own
chapter refines its side of an interface but does not change it.

General rules
-------------

* Every signal that leaves a unit leaves a register, except the TCDM grant and the TCDM
  response mux (from the bank's output register to the master's input register), and the
  same-cycle L0 hit answer to the core's fetch stage.
* A ``valid``/``ready`` pair transfers when both are high on a rising edge. ``valid`` never
  waits for ``ready``; the payload is stable while ``valid`` is high and ``ready`` low.
* A response that cannot be back-pressured is only requested when the requester has
  reserved room for it (a credit or a free buffer entry).
* Signal names follow ``source_destination_meaning`` with a stage suffix where a pipeline
  has stages (``_f``, ``_d``, ``_e`` in the core; ``_s0``.. in other pipelines); ports end in
  ``_i`` and ``_o``; active-low signals end in ``_n`` before the port suffix.
* Resets are active-low and asynchronous (``rst_ni``) for control state. Datapath registers
  have enables and no reset. Nothing relies on initial values.

TCDM port
---------

Types ``nj_tcdm_req_t`` and ``nj_tcdm_rsp_t``. Every TCDM master (per core complex the
data port and one port per stream, each DMA lane, the AXI-to-TCDM adapter) has:

==================  =====  ===================================================
signal              dir    meaning
==================  =====  ===================================================
``req``             M->X   request valid
``req`` payload     M->X   ``nj_tcdm_req_t``: word address, we, be, wdata,
                           amo, hart
``gnt``             X->M   granted this cycle (combinational from ``req``)
``rsp``             X->M   ``nj_tcdm_rsp_t``; ``valid`` exactly two cycles
                           after the grant, reads and writes alike
==================  =====  ===================================================

* The address is the 64-bit word address inside the cluster window (byte offset bits
  ``[18:3]``). Banks are word-interleaved: bank = ``addr[log2(Banks)-1:0]``, row = the bits
  above. An address at or beyond ``Cfg.TcdmBytes`` is granted at once and answered with
  ``err`` (and no bank access).
* The request leaves the master from a register and is stable until granted; ``gnt`` only
  pops the master's request queue.
* A write answers with ``valid`` and ``err`` (write data of a partial write to an
  uncorrectable word is not written; ``err`` is set).
* ``amo``: LR, SC and the RV32A AMOs act on the 32-bit half selected by ``be``
  (``8'h0f`` or ``8'hf0``). ``rdata`` returns the old word (both halves) for AMO and LR.
  ``sc_fail`` is 1 when an SC did not write. ``hart`` names the reservation holder; masters
  that are not harts drive 0 and never issue LR or SC.
* Port order at the crossbar: hart ``h`` owns ports ``h*(1+NumStreams)`` (data port) to
  ``h*(1+NumStreams)+NumStreams`` (stream ``s`` at ``+1+s``); then the DMA lanes; the
  AXI-to-TCDM adapter is the last port. ``nj_cfg_pkg::tcdm_ports`` gives the count.
* Every port also has a master class (``nj_tcdm_src_e``) for the ECC log, stable with its
  request; the integration drives it per port (core, stream, DMA), and the AXI-to-TCDM
  adapter drives its own (``tcdm_src_o``: host, instruction fetch or core, by the manager
  index in the AXI ID). Masters added later drive ``'0`` (core) unless given a class.
* After the power-on reset the TCDM grants nothing for 512 cycles (memory initialization),
  and nothing while its MBIST port is enabled; masters wait, as for any other lost
  arbitration. The TCDM's ``init_rst_ni`` is the power-on reset alone; its ``rst_ni`` may
  also carry the debug module's ``ndmreset``, which neither reruns the initialization nor
  touches the contents.

TCDM and control block
----------------------

``nj_ctrl`` drives ``tcdm_cfg_o`` (``nj_tcdm_cfg_t``: scrubber and injection registers;
``inj_arm`` and ``inj_disarm`` are single-cycle pulses) into ``nj_tcdm``'s ``cfg_i`` and
takes ``nj_tcdm``'s ``status_o`` (``nj_tcdm_status_t``) and ``ecc_o``
(``nj_tcdm_ecc_evt_t``: per-cycle counts and the lowest bank's uncorrectable error). All
three leave registers. ``nj_ctrl`` also drives ``mtime_o[63:0]`` (the cores' ``time``
CSRs) and ``qch_timeout_o[15:0]`` (the power controller's drain timeout), both registers.
Cluster events (``nj_ctrl_pkg::nj_ctrl_evt_t``: DMA read and write beats, DMA busy, DMA
done and error, Q-channel denial, L1 miss) come from the units that own them; an absent
unit drives zero (registers chapter).

Narrow AXI4
-----------

Types ``nj_axi_req_t`` (manager to subordinate: AW, W, AR and the B and R readies) and
``nj_axi_rsp_t`` (subordinate to manager). 64-bit data, 32-bit address, 8-bit IDs inside the
cluster (``AxiIdWidth``). The host slave port's 4-bit external ID is zero-extended by
``nj_cluster`` before the bridge. The interconnect prepends its manager index to IDs towards
subordinates and strips it on B and R. Bursts: INCR, FIXED and WRAP on the host slave; the
cluster's own managers issue INCR only. ``lock``, ``cache``, ``prot`` and ``qos`` are
carried and not interpreted.

Managers of the narrow interconnect, in index order: host (from the slave CDC bridge), L1
refill, core external accesses. Subordinates: AXI-to-TCDM adapter (``0x0_0000`` to
``0x7_ffff`` of the window), control block (``0x8_0000``), DMA front end (``0x8_1000``), the
external master port (everything outside the window). ``0x8_2000`` and up inside the window
answer DECERR from the interconnect.

32-bit memory port
------------------

Types ``nj_mem32_req_t`` and ``nj_mem32_rsp_t``; used for the per-hart peripheral port
(core to control block and DMA front end) and the core's external path (core complex to
the AXI master converter). ``req_valid``/``req_ready`` carry the request; responses
return in request order with ``valid`` and are not back-pressured. A requester may have
several requests outstanding on its external path and one on the peripheral port. A
peripheral read may complete many cycles later (the barrier register); other harts' ports
are not blocked by it.

Instruction fetch
-----------------

Core to L0 (``nj_fetch_req_t``, ``nj_fetch_rsp_t``): the core's fetch stage presents the PC
from its register with ``valid``; the L0 answers in the same cycle with ``valid`` (hit),
the instruction and ``err``. On a miss the core holds the PC and retries each cycle. A
``flush`` level from the core (``fence.i``) invalidates the L0 and asks the L1 to flush;
``flush_done`` pulses when both are done.

L0 to L1 (``nj_l1_req_t``, ``nj_l1_rsp_t``): line requests with ``valid``/``ready``; each
response carries its line address, may come in any order relative to other requests, and
is not back-pressured (an L0 only requests lines it has a free or reserved entry for).
``err`` marks a line whose refill returned an AXI error. The L1 arbitrates its L0 ports
round-robin, one lookup per cycle, and refills over the narrow AXI interconnect with
4-beat INCR bursts of 64 bits.

Offload and sync
----------------

Core to FP subsystem (``nj_offload_req_t``): ``offload_valid`` with the instruction, its
integer operands (``op_a`` is rs1's value or, for FP loads and stores, the checked byte
address; ``op_b`` is rs2's value) and ``int_result``. No ready: the core holds
``OffloadDepth`` credits and sends only with a credit; the FP subsystem pulses
``credit_return`` for each input-queue entry it frees. The core complex counts these pulses
in the ungated clock domain and gives the core the wrapping count (a level), so no credit is
lost while the core clock is stopped. Offloads are in program order.
Offloaded: every FP instruction (opcode ``LOAD-FP``, ``STORE-FP``, ``MADD`` .. ``NMADD``,
``OP-FP``), ``csrr*`` on ``fflags``, ``frm``, ``fcsr``, the stream-semantics enable CSR and
the FP abort CSR, and ``frep``. The core checks legality (``mstatus.FS``, rounding mode,
encoding) and FP load and store addresses before offloading; an offloaded instruction
never raises an exception.

FP subsystem to core (``nj_sync_rsp_t``): ``sync_valid``/``sync_ready`` with the integer
destination and value, into the core's late-writeback arbiter. ``discard`` releases the
scoreboard entry of an aborted instruction without writing. The FP subsystem also drives
``fpss_idle`` (nothing queued, issued or outstanding, including FP memory operations),
``streams_drained`` (write streams empty and every stream write acknowledged) and
``caq_pop`` (one pulse per completed offloaded FP load or store, in offload order) and
``caq_discard_cnt`` (the wrapping count of offloaded FP loads and stores an abort discarded,
advanced only while the FP LSU is idle). The core complex adds the count of ``caq_pop``
pulses to ``caq_discard_cnt`` and gives the sum to the core's consistency address queue as
its retirement count (a level).

Stream configuration
--------------------

Core to stream units (``nj_scfg_req_t``, ``nj_scfg_rsp_t``): custom-1 stream
configuration reads and writes go directly from the core's execute stage to the addressed
stream unit with ``valid``/``ready``; ``ready`` is a register output (low while a launch
finds the shadow job full) so the stall it causes is not combinational across units. Read
data returns one cycle after acceptance. Register indices are in the stream chapter.

FPU
---

``nj_fpu_req_t`` in with ``valid``/``ready``; ``nj_fpu_rsp_t`` out with ``valid``/
``ready``. Operand placement, formats and rounding are described in ``nj_fp_pkg``. Results
of different units may complete out of order; the tag is returned unchanged. The FMA
accepts one operation per cycle and produces it four cycles later when its output is not
back-pressured.

Debug
-----

Debug module to hart (``nj_dbg_req_t``) and back (``nj_dbg_rsp_t``), one pair per hart,
through ``nj_core_complex`` to ``nj_core``. Every field is a register of its sender and a
level: ``haltreq`` (halt request bit), ``resumereq`` (held until the hart's ``halted``
falls), and the abstract access ``cmd_valid`` with its payload (``cmd_kind``, ``cmd_write``,
``cmd_wide``, ``cmd_regno``, ``cmd_wdata``), held until ``cmd_ack``; the hart holds
``cmd_ack`` (with ``cmd_err`` and ``cmd_rdata``) until ``cmd_valid`` falls. ``haltreq`` and
``halted`` keep the core's clock gate open. Inside the core complex the core drives the FP
subsystem's debug port (``nj_fp_dbg_req_t``, one access per valid cycle, read data from a
register in the next cycle) and its debug abort level. Details in the debug chapter.

Common cells
------------

``rtl/common`` and ``rtl/tech`` (file lists ``common.f``, ``tech.f``):

================================  =========================================================
module                            function
================================  =========================================================
``nj_fifo``                       synchronous FIFO, flop storage, ``data_t`` type parameter,
                                  ``Depth`` entries, ``FallThrough`` option, ``flush_i``
``nj_skid_buffer``                two-entry valid/ready register slice, full throughput,
                                  registered ready
``nj_rr_arbiter``                 round-robin arbiter, one-hot grant, priority moves past
                                  the winner on ``advance_i``
``nj_cdc_fifo``                   gray-pointer asynchronous FIFO, two-flop pointer
                                  synchronizers, ``Depth`` a power of two
``nj_cdc_sync``                   two-flop synchronizer of independent levels
``nj_cdc_handshake``              four-phase request/acknowledge crossing of a payload
``nj_rst_sync``                   asynchronous-assert, synchronous-deassert reset
``nj_lzc``                        leading-zero counter
``nj_ecc_secded_enc``/``_dec``    (72,64) Hsiao SECDED (TCDM chapter)
``nj_tech_sram_sp``               single-port synchronous SRAM, one-cycle read
``nj_tech_sram_tp``               one-read one-write synchronous SRAM, one-cycle read, read
                                  data held until the next read; a read and a write of one
                                  address in one cycle read the old word
``nj_tech_clk_gate``              integrated clock gate with test enable
``nj_tech_sync``                  synchronizer flop chain of one level; also one per bit of
                                  a Gray code (``nj_cdc_fifo``'s pointers, ``mtime``'s
                                  count), whose consecutive values differ in one bit
================================  =========================================================
