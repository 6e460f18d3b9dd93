Control block registers
=======================

The control block (``nj_ctrl``) holds the cluster's identification registers, boot and wake
control, per-hart end of computation (EOC), the host interrupts, the CLINT-style software and
timer interrupts, the hardware barrier, the performance counters, the Q-channel timeout, and
the TCDM's status, ECC log, scrubber control and error injection (the TCDM functions
behind them are specified in the TCDM chapter). Its register map is
written in SystemRDL (``rtl/ctrl/nj_ctrl_regs.rdl``); PeakRDL generates the register block
(``rtl/ctrl/gen/``), the C header (``sw/include/nj_ctrl_regs.h``) and the register table at the
end of this chapter. ``rtl/ctrl/regen.sh`` regenerates all three; generated files are never
edited. The hand-written wrapper ``nj_ctrl`` adds what a register block cannot do: the host AXI
port, the per-hart peripheral ports and their arbitration, the barrier, wake, the timer, the
interrupt state, the counters, the storage of the per-hart arrays and the ECC log.

Window and access rules
-----------------------

* The block occupies 4 KiB at cluster offset ``0x8_0000`` (byte address
  ``Cfg.ClusterBase + 0x8_0000``). Offsets below are inside this window (address bits [11:0]).
* Every register is 32 bits wide and 32-bit aligned. 64-bit quantities (``mtime``,
  ``mtimecmp``, counters) are two registers, ``_LO`` (bits [31:0]) at the lower offset and
  ``_HI`` (bits [63:32]) 4 bytes above.
* Reserved offsets (every offset not in the table, for example ``0x05C``, ``0x638`` to
  ``0x7FF``, ``0x820`` to ``0x8FF``, ``0x914`` to ``0x9FF`` and ``0xA18`` to ``0xFFF``) answer
  with an error: AXI ``SLVERR`` on the host port, ``err`` on a hart port. A read returns zero
  data, a write has no effect.
* A write to a read-only register is ignored and answers ``OKAY``. A read of a write-only
  register (``WAKE``, ``WAKE_IRQ_CLEAR``, ``IRQ_CLEAR``, ``ECC_CLEAR``, ``INJ_CTRL`` and the
  pulse fields of ``PERF_CTRL``) returns zero and answers ``OKAY``.
* Byte enables are honoured per byte lane: a write changes only the bytes whose enable is
  set. A write with no byte enable set has no effect at all (it is not a WAKE, EOC or clear).
  Reads ignore the byte enables and return the whole register.
* Per-hart arrays (``EOC``, ``MSIP``, ``MTIMECMP``, ``PERF_CORE``) have eight entries,
  ``MaxHarts``, in the map of every configuration; their storage exists for the
  ``Cfg.NumHarts`` present harts only (external registers of the generated block, held by
  ``nj_ctrl_hart_regs``). For a hart index ``h >= Cfg.NumHarts`` a write to
  ``EOC[h]``, ``MSIP[h]`` or ``MTIMECMP[h]`` changes nothing and answers ``OKAY``; these
  entries and every ``PERF_CORE[h]`` register read their reset values (``EOC`` and ``MSIP``
  zero, ``MTIMECMP`` all ones, counters zero). Mask bits of absent harts in ``WAKE`` and
  ``WAKE_IRQ_CLEAR`` are ignored; ``BARRIER_MASK`` stores them but they have no effect; the
  corresponding bits of ``RUN``, ``HART_STATUS``, ``WAKE_IRQ_STATUS`` and ``BARRIER_STATUS``
  read zero.

Host AXI port
~~~~~~~~~~~~~

The 64-bit AXI4 subordinate port serves one burst at a time; a read burst and a write burst
waiting together are served alternately. Each beat is handled on its own:

* Beat addresses follow the burst type: INCR adds ``2**size`` to the size-aligned address,
  FIXED repeats the address, WRAP wraps inside ``(len+1) * 2**size`` bytes.
* A 32-bit register at offset ``o`` sits on data lanes [31:0] when ``o[2] == 0`` and on lanes
  [63:32] when ``o[2] == 1``.
* Write beat: the register at ``{addr[11:3], 3'b000}`` is written when any of ``wstrb[3:0]``
  is set, then the one at ``{addr[11:3], 3'b100}`` when any of ``wstrb[7:4]`` is set, each with
  its four strobes as byte enables. A beat with no strobe set accesses nothing.
* Read beat with ``size == 3``: both registers of the 8-byte word are read, lower first
  (not atomic: the two reads are several cycles apart). Read beat with ``size <= 2``: the
  register at ``{addr[11:3], addr[2], 2'b00}`` is read and placed on its lanes; the other lanes
  are zero.
* A beat with ``size > 3`` accesses nothing and answers ``SLVERR`` (write bursts: in B).
* ``RRESP`` is ``SLVERR`` for a beat when one of its register accesses failed. ``BRESP`` is
  ``SLVERR`` when any beat of the burst failed. ``RID``/``BID`` return the request ID.
  Exclusive accesses are served as normal accesses and answer ``OKAY``, never ``EXOKAY``.
* The port takes AW, W and AR each into a one-entry holding register (ready is high while the
  register is empty); write data may arrive before its address.

Hart peripheral ports
~~~~~~~~~~~~~~~~~~~~~

Each hart has its own ``nj_mem32`` port. ``periph_req_ready_o[h]`` is high while the hart has
nothing in the control block; it goes low in the cycle after a handshake and returns high in
the cycle in which the response is valid, so a hart has at most one access in the block.
Address decoding uses ``addr[19:12]`` only:

* ``addr[19:12] == 8'h80``: the control block; ``addr[11:2]`` selects the register,
  ``addr[1:0]`` is ignored, ``be`` gives the byte enables of a write.
* anything else (including the DMA window ``8'h81`` while no DMA exists): answered with
  ``err = 1`` and ``rdata = 0``, nothing is accessed.

Latency, counted from the handshake cycle ``A`` to the cycle in which
``periph_rsp_o[h].valid`` is high, without contention: 2 cycles for an address outside the
block and for a barrier read that does not wait, 3 cycles for a register write, 4 cycles for a
register read, and at least 3 cycles for a barrier read that completes the barrier. With
contention the register accesses of all harts and the host are granted round-robin, one per
cycle; a barrier read that waits does not take part in the arbitration and blocks nobody.

Timing of effects
~~~~~~~~~~~~~~~~~

Let ``W`` be the cycle in which a write is performed in the register block (for a hart write
without contention ``W = A + 2``). Storage registers change at the end of ``W``: a read
performed in ``W+1`` returns the new value, ``hart_ctrl_o.msip`` changes in ``W+1``. The
effects below are given as the first cycle in which an output or a readable value shows them.

=================================  ========================================================
write                              first cycle of the effect
=================================  ========================================================
``WAKE``                           ``hart_ctrl_o.run``, ``wake_irq``, ``RUN``, cleared
                                   ``done``: ``W+2``
``WAKE_IRQ_CLEAR``                 ``hart_ctrl_o.wake_irq`` low: ``W+2``
``EOC[h]``                         ``done``: ``W+1``; ``IRQ_STATUS.eoc``: ``W+2``;
                                   ``irq_eoc_o``: ``W+3``
``IRQ_CLEAR``                      ``IRQ_STATUS`` bit low: ``W+2``; ``irq_*_o`` low: ``W+3``
``IRQ_ENABLE``                     ``irq_*_o``: ``W+2``
``MTIMECMP[h]``                    ``hart_ctrl_o.mtip``: ``W+3``; ``mtimecmp_settling_o``:
                                   ``W+1`` to ``W+L``; ``mtimecmp_min_o``: ``W+L+1``
                                   (``L`` below); the same for a change of ``mtie_i``
                                   in cycle ``W`` (no register write)
``PERF_CTRL.clear``                live counters zero in ``W+2``
``PERF_CTRL.snapshot``             shadows readable from ``W+2`` with the live values of
                                   cycle ``W+1``
``ECC_CLEAR``                      cleared counts or log readable from ``W+2``; an ECC
                                   event of ``tcdm_ecc_i`` in cycle ``W+1`` is recorded
                                   after the clear
``INJ_CTRL.arm``, ``.disarm``      ``INJ_STATUS.armed`` from ``W+3``; a master write to the
                                   bank in its ``s1`` cycle ``W+2`` or later takes the
                                   injection
``SCRUB_CTRL``, ``SCRUB_*``        ``tcdm_cfg_o``: ``W+1``
``QCH_TIMEOUT``                    ``qch_timeout_o``: ``W+1``
=================================  ========================================================

Register reference
------------------

Identification: ``VERSION``, ``NUM_HARTS`` .. ``CLUSTER_BASE``
    ``VERSION`` reads ``0x0001_0000`` (major 1, minor 0). The other registers read the
    configuration record (``Cfg.NumHarts``, ``Cfg.Flen``, ``Cfg.NumStreams``,
    ``Cfg.TcdmBytes``, ``Cfg.TcdmBanks``, ``Cfg.L1Bytes``, ``Cfg.ClusterBase``) and the hart-ID
    base strap ``hart_id_base_i``.

``BOOT_ADDR`` (``0x040``)
    Start address of a hart when ``WAKE`` starts it; drives ``hart_ctrl_o[h].boot_addr`` of
    every hart. Bits [1:0] read zero. The wrapper loads ``Cfg.BootAddrReset`` in the first cycle
    after reset (the register block itself resets the field to zero); from the second cycle
    after reset it reads ``Cfg.BootAddrReset``, before any access can reach the block.

``WAKE`` (``0x044``, write-only)
    For each hart ``h`` named in the written mask (``h < Cfg.NumHarts``): if the hart is parked
    (``RUN[h] == 0``), ``RUN[h]`` and ``hart_ctrl_o[h].run`` are set and the hart starts at
    ``BOOT_ADDR``; if it already runs, ``WAKE_IRQ_STATUS[h]`` and ``hart_ctrl_o[h].wake_irq``
    are set. In both cases ``EOC[h].done`` is cleared (the code is kept). ``run`` is cleared
    only by reset.

``WAKE_IRQ_STATUS`` (``0x048``, read-only), ``WAKE_IRQ_CLEAR`` (``0x04C``, write-only)
    Pending wake interrupt per hart, the level ``hart_ctrl_o[h].wake_irq``. Writing 1 to bit
    ``h`` of ``WAKE_IRQ_CLEAR`` clears it. A wake of a running hart in the same cycle as the
    clear wins (the bit stays set).

``HART_STATUS`` (``0x050``, read-only)
    ``parked[7:0]``, ``sleeping[15:8]``, ``fp_busy[23:16]`` from ``hart_status_i`` (registered
    once: a change in cycle ``t`` is readable from ``t+1``) and ``done[31:24]`` (the EOC done
    bits).

``RUN`` (``0x054``, read-only)
    Harts woken since reset (``hart_ctrl_o[h].run``).

``TCDM_STATUS`` (``0x058``, read-only)
    ``init_done`` (bit 0): the TCDM's memory initialization after the power-on reset has
    finished (every word zero with valid check bits). With cycle 0 the first cycle after the
    release of the power-on reset, a read performed in cycle 513 or later returns 1 (512
    initialization cycles, then ``tcdm_status_i`` is registered once). Until then every
    TCDM access waits. ``mbist_active`` (bit 1): the MBIST
    port is enabled; the TCDM grants nothing.

``QCH_TIMEOUT`` (``0x060``)
    ``cycles[15:0]``, reset 256: drives ``qch_timeout_o``, the number of cycles the power
    controller waits for the cluster to drain after QREQn falls before it denies (power
    chapter).

``EOC[h]`` (``0x080 + 4*h``)
    A write (from a hart or the host) with any byte enable set stores ``code[30:0]`` (the
    written bits under their byte enables; bit 31 of the write data is ignored) and sets
    ``done`` (bit 31). ``done`` is cleared when ``WAKE`` names the hart. An EOC write and a
    ``WAKE`` of the same hart taking effect in the same cycle leave ``done`` set.

``IRQ_STATUS`` (``0x0C0``, read-only), ``IRQ_ENABLE`` (``0x0C4``), ``IRQ_CLEAR`` (``0x0C8``)
    Sticky host interrupt events: ``eoc`` (bit 0), ``dma`` (bit 1), ``err`` (bit 2). Writing 1
    to a bit of ``IRQ_CLEAR`` clears it; an event in the same cycle wins. The outputs are
    registered: ``irq_eoc_o = IRQ_STATUS.eoc & IRQ_ENABLE.eoc`` one cycle late, likewise
    ``irq_dma_o`` and ``irq_err_o``. ``IRQ_ENABLE`` resets to zero.

    * ``eoc`` is set when the condition *all done* becomes true: ``RUN != 0`` and every hart in
      ``RUN`` has ``done`` set. It becomes false only when ``WAKE`` clears a running hart's
      ``done``; the next completion raises a new event.
    * ``dma`` is set by a DMA completion (``evt_i.dma_done``; zero while no DMA exists).
    * ``err`` is set by an uncorrectable TCDM ECC error (``tcdm_ecc_i.uncorr_valid``, any
      master including the scrubber) or a failed DMA transfer (``evt_i.dma_err``).

    A cluster event (``evt_i`` or ``tcdm_ecc_i``) in cycle ``t`` is visible in ``IRQ_STATUS``
    from ``t+2`` and on the output from ``t+3``.

``MSIP[h]`` (``0x100 + 4*h``)
    Bit 0 drives ``hart_ctrl_o[h].msip``. Resets to zero.

``MTIME_LO`` / ``MTIME_HI`` (``0x140``, ``0x144``, read-only)
    64-bit ``mtime``, reset to zero by the system reset (power-on reset or ``ndmreset``),
    incremented once per rising edge of the cluster's ``rtc_i``. The power controller counts
    the edges in the SoC clock domain, so ``mtime`` advances while ``clk_i`` is stopped, and
    passes the count to the cluster domain Gray-coded (power chapter, "mtime"); the control
    block registers that copy (``mtime_i``) once into ``mtime_o``, which ``MTIME`` and the
    cores' ``time`` read. An edge is visible in ``mtime_o`` 3 SoC edges and 4 cluster edges
    after it, 11 to 16.5 ns at 400 and 500 MHz (``mtime_i`` measured 10 to 13 ns), and a
    value never tears. The two halves are read separately: read ``HI``, ``LO``, ``HI`` again
    and retry when the two ``HI`` values differ.

``MTIMECMP[h]`` (``0x180 + 8*h`` low, ``0x184 + 8*h`` high)
    Resets to all ones. ``hart_ctrl_o[h].mtip`` is ``mtime >= mtimecmp[h]`` (unsigned, 64 bits),
    computed in two registered stages: three cycles after ``mtime_o`` or ``mtimecmp`` changes.
    Writing the halves one at a time may raise ``mtip`` in between; write ``HI`` to all ones
    first, then ``LO``, then ``HI``.

    ``mtimecmp_min_o`` is the least ``mtimecmp`` of those of the ``Cfg.NumHarts`` present
    harts whose ``mie.MTIE`` is 1, all ones when there is none, for the power controller's
    compare in the SoC clock domain (which raises QACTIVE when an enabled timer interrupt
    becomes due while ``clk_i`` is stopped). ``mtie_i[h]`` is hart ``h``'s ``mie.MTIE``, a
    register of its core complex (zero from reset), registered once more here; while it is 0
    the hart's leaf of the minimum is all ones, so a timer that is pending with ``MTIE``
    clear, which wakes no WFI, does not restart the cluster clock. ``hart_ctrl_o[h].mtip``
    does not depend on ``mtie_i``. The minimum is a tree of registered pairwise minima,
    ``L`` = ``max(1, ceil(log2(Cfg.NumHarts)))`` levels (3 at edge_main, 1 at sensor_node).
    ``mtimecmp_settling_o``, a register, is high from the cycle after a ``MTIMECMP`` write
    (of any entry) or a change of ``mtie_i`` until ``mtimecmp_min_o`` shows it; the power
    controller does not accept a quiesce while it is high.

``hart_ctrl_o[h].meip``
    ``irq_ext_i[h]`` registered once.

``BARRIER_MASK`` (``0x200``), ``BARRIER_STATUS`` (``0x204``), ``BARRIER`` (``0x208``)
    ``BARRIER_STATUS`` and ``BARRIER`` are read-only. See *Barrier* below. ``BARRIER_MASK``
    resets to ``0xFF`` (every hart participates).

``PERF_CTRL`` (``0x300``)
    ``enable`` (bit 0, reset 1): the live counters count while it is 1. ``clear`` (bit 1,
    write 1): zeroes every live counter. ``snapshot`` (bit 2, write 1): copies every live counter
    into its shadow registers in one cycle. A write with both bits takes the snapshot of the
    values before the clear. Only the shadows are readable.

``PERF_CORE[h]`` (``0x400 + 0x40*h``), ``PERF_CLUSTER`` (``0x600``), read-only shadows
    Each counter is 64 bits, reset to zero, and its shadow resets to zero. Per hart (offsets
    inside ``PERF_CORE[h]``): ``CYCLES`` ``0x00`` (``perf_i.cycle_active``), ``INSTRET``
    ``0x08`` (``instr_retired``: instructions that commit, as ``minstret`` counts them,
    regardless of ``mcountinhibit``), ``FPU_BUSY`` ``0x10`` (``fpu_busy``), ``STREAM_STALL``
    ``0x18`` (``stream_stall``), ``BANK_CONFLICT`` ``0x20`` (``bank_conflict``), ``L0_MISS``
    ``0x28`` (``l0_miss``), ``OFFLOAD_STALL`` ``0x30`` (``offload_stall``), ``GATED`` ``0x38``
    (``cycle_gated``: the core's clock gate was closed); each adds 1 per cycle in which its
    event bit is 1. Cluster (offsets inside ``PERF_CLUSTER``): ``DMA_RD_BEATS`` ``0x00``
    (adds ``evt_i.dma_rd_beats``), ``DMA_WR_BEATS`` ``0x08`` (adds ``evt_i.dma_wr_beats``),
    ``DMA_BUSY`` ``0x10`` (adds 1 per cycle with ``evt_i.dma_busy``), ``ECC_CORR`` ``0x18``
    (adds ``tcdm_ecc_i.corr_count``), ``ECC_UNCORR`` ``0x20`` (adds
    ``tcdm_ecc_i.uncorr_count``), ``QCH_DENY`` ``0x28`` (adds 1 per cycle with
    ``evt_i.qch_deny``), ``L1_MISS`` ``0x30`` (adds 1 per cycle with ``evt_i.l1_miss``). An
    event in cycle ``t`` is in the live counter from ``t+2`` (the inputs are registered
    once). Counters wrap at 2**64.

TCDM ECC log
------------

The log covers every checked TCDM read: masters' reads, partial writes, AMOs, LR and SC,
and the scrubber's sweep reads (TCDM chapter, *Error reporting*). It is fed by
``tcdm_ecc_i``, registered once: an event of ``tcdm_ecc_i`` in cycle ``t`` is readable from
``t+2``. For an access granted in TCDM cycle ``g`` that is ``g+6``.

``ECC_CORR_COUNT`` (``0x800``), ``ECC_UNCORR_COUNT`` (``0x804``), read-only
    Corrected single-bit errors and uncorrectable errors since reset or the last
    ``ECC_CLEAR.counts``; each adds the number of banks reporting in a cycle and saturates at
    ``0xFFFF_FFFF`` (it never wraps). The performance counters ``PERF_CLUSTER.ECC_CORR`` and
    ``ECC_UNCORR`` count the same events but wrap, and follow ``PERF_CTRL``.

``ECC_STATUS`` (``0x808``, read-only)
    ``valid`` (bit 0): at least one uncorrectable error since reset or the last
    ``ECC_CLEAR.log``; ``ECC_FIRST_*`` and ``ECC_LAST_*`` are meaningful. ``multiple`` (bit 1):
    at least two (two banks reporting in one cycle are two); ``ECC_LAST_*`` describes the
    latest one and ``ECC_FIRST_*`` the first.
    ``overflow`` (bit 2): an uncorrectable error is described by neither entry: a third or
    later error replaced an ``ECC_LAST_*`` entry that differed from ``ECC_FIRST_*``, or two or
    more banks reported an uncorrectable error in the same cycle (the lowest-numbered bank is
    logged, the counts include all).

``ECC_CLEAR`` (``0x80C``, write-only, write 1)
    ``counts`` (bit 0) zeroes ``ECC_CORR_COUNT`` and ``ECC_UNCORR_COUNT``; ``log`` (bit 1)
    zeroes ``ECC_STATUS`` and the four ``ECC_FIRST_*``/``ECC_LAST_*`` registers. The two are
    independent. The clear acts before the events of the cycle in which it takes effect: an
    event in that cycle is counted and logged after the clear (it becomes the new first
    error), so no event is lost between a read of the log and its clear. Software reads the
    log, then clears it, then reads ``ECC_STATUS`` again to find errors that arrived in
    between.

``ECC_FIRST_ADDR`` (``0x810``), ``ECC_LAST_ADDR`` (``0x818``), read-only
    ``offset[18:3]``: byte offset, in the cluster window, of the 64-bit word whose read was
    uncorrectable (bits [2:0] read zero); zero while ``ECC_STATUS.valid`` is 0.

``ECC_FIRST_INFO`` (``0x814``), ``ECC_LAST_INFO`` (``0x81C``), read-only
    ``syndrome[7:0]``: the SECDED syndrome; ``source[10:8]``: the master class of the access
    (0 core data port or core external access, 1 stream, 2 DMA, 3 host, 4 instruction fetch,
    5 scrubber); ``bank[20:16]``: the bank (the word address modulo ``Cfg.TcdmBanks``). Zero
    while ``ECC_STATUS.valid`` is 0.

Interrupts of an uncorrectable error
    Every cycle with an uncorrectable error sets ``IRQ_STATUS.err`` (host interrupt
    ``irq_err_o`` when enabled), whatever the master. The hart whose own access failed also
    gets the error in its response: a core load, store or AMO logs it in the core's
    ``nj_memerr`` CSR and raises the core's bus-error interrupt (``mip`` bit 17, core
    chapter); an FP load or a stream raises it through the FP subsystem's status; a host read
    answers ``SLVERR``; a DMA transfer fails. No other hart is interrupted.

TCDM scrubber
-------------

``SCRUB_CTRL`` (``0x900``)
    ``enable`` (bit 0, reset 0): the background sweep runs while 1. Repairs of rows queued by
    corrected reads run whatever the value.

``SCRUB_INTERVAL`` (``0x904``)
    ``cycles[15:0]``, reset 256: cycles between two scrub steps; each step reads one row in
    every bank (0 counts as 1). A full sweep of the TCDM takes ``512 * SCRUB_INTERVAL``
    cycles (131,072 at the reset value).

``SCRUB_WAIT`` (``0x908``)
    ``cycles[15:0]``, reset 64: a pending scrub access that found no bank cycle free of
    master requests for this many cycles (0 counts as 1) takes one from the crossbar. Keep
    ``SCRUB_INTERVAL > SCRUB_WAIT + 2`` so that a step is never dropped under load.

``SCRUB_SWEEPS`` (``0x90C``, read-only)
    Completed sweeps (every row of every bank read since the previous sweep completed), since
    reset; wraps.

``SCRUB_REPAIRS`` (``0x910``, read-only)
    Rows rewritten with their corrected word (repairs of rows queued by corrected reads of
    masters or of the sweep), since reset; wraps.

TCDM error injection
--------------------

``INJ_BANK`` (``0xA00``), ``INJ_DATA_LO`` (``0xA04``), ``INJ_DATA_HI`` (``0xA08``), ``INJ_CHECK`` (``0xA0C``)
    The bank (``bank[7:0]``; a value at or above ``Cfg.TcdmBanks`` never matches) and the
    bits to flip in the code word of the next master write to it: data bits [31:0], data
    bits [63:32], check bits [7:0]. All reset to zero. The masks are used as they are at the
    write.

``INJ_CTRL`` (``0xA10``, write-only, write 1)
    ``arm`` (bit 0): the next master write to bank ``INJ_BANK`` (a full write, or the write
    back of a partial write, successful SC or AMO) stores its code word XOR the masks, then
    the injection disarms. ``disarm`` (bit 1): disarm without injecting. ``arm`` wins when
    both are written.

``INJ_STATUS`` (``0xA14``, read-only)
    ``armed`` (bit 0): armed and not yet used. A reset disarms.

Barrier
-------

``BARRIER_MASK`` names the participants; the effective set is ``BARRIER_MASK`` restricted to
existing harts. ``BARRIER_STATUS.arrived`` holds the participants waiting in the current
episode; ``BARRIER.count`` counts completed episodes (32 bits, wraps, reset zero).

* A read of ``BARRIER`` through hart ``h``'s peripheral port, with ``h`` a participant in the
  cycle after the handshake, adds ``h`` to ``arrived`` (visible from the second cycle after the
  handshake) and gives no response yet.
* The barrier completes in the first cycle in which ``arrived`` is not empty and contains
  every participant. At the end of that cycle ``count`` is incremented, ``arrived`` is cleared,
  and every hart that was in ``arrived`` receives its response in the next cycle, all in the
  same cycle, with ``rdata`` = the new ``count`` and ``err = 0``.
* Removing harts from ``BARRIER_MASK`` can complete the barrier for the harts already waiting;
  a waiting hart removed from the mask is released with them. Adding a hart delays it.
* A read of ``BARRIER`` through a hart port by a non-participant, and any read by the host,
  returns ``count`` at once without joining. Writes to ``BARRIER`` and ``BARRIER_STATUS`` are
  ignored.
* A waiting hart keeps its own port busy (one access per hart) but no other port: other harts
  and the host continue to access every register, ``BARRIER_MASK`` included.

Hart control outputs
--------------------

``hart_ctrl_o[h]`` (type ``nj_hart_ctrl_t``) is all registers: ``run`` (``RUN[h]``),
``boot_addr`` (``BOOT_ADDR``), ``msip`` (``MSIP[h]``), ``mtip``, ``meip``, ``wake_irq``
(``WAKE_IRQ_STATUS[h]``) and ``dma_irq`` (zero while no DMA exists).

Other outputs, all registers: ``mtime_o[63:0]`` (``mtime``, for the cores' ``time`` and
``timeh`` CSRs), ``mtimecmp_min_o[63:0]`` and ``mtimecmp_settling_o`` (``MTIMECMP`` above,
to the power controller), ``qch_timeout_o[15:0]`` (``QCH_TIMEOUT``, to the power controller) and
``tcdm_cfg_o`` (type ``nj_pkg::nj_tcdm_cfg_t``, to the TCDM): ``scrub_enable``,
``scrub_interval``, ``scrub_wait``, ``inj_arm`` and ``inj_disarm`` (single-cycle pulses in
``W+1``), ``inj_bank``, ``inj_mask = {INJ_CHECK, INJ_DATA_HI, INJ_DATA_LO}``.

Cluster events
--------------

``evt_i`` (type ``nj_ctrl_pkg::nj_ctrl_evt_t``) carries, per cycle, ``dma_rd_beats`` and
``dma_wr_beats`` (DMA read and write data beats, 0 to 255 each), ``dma_busy`` (the DMA has a
transfer queued or running), ``qch_deny`` (a Q-channel denial), ``l1_miss`` (an L1 miss),
``dma_done`` and ``dma_err`` (a DMA transfer completed, or failed; host interrupt sources).
Units that are absent drive zero.

``tcdm_ecc_i`` (type ``nj_pkg::nj_tcdm_ecc_evt_t``, a register of the TCDM) carries the ECC
events of one cycle: ``corr_count`` and ``uncorr_count`` (banks, 0 to 32) and the
uncorrectable error of the lowest reporting bank (``uncorr_valid``, ``uncorr_addr``,
``uncorr_syndrome``, ``uncorr_src``). ``tcdm_status_i`` (type ``nj_pkg::nj_tcdm_status_t``)
carries ``init_done``, ``mbist_active``, ``inj_armed``, ``sweep_done`` (pulse) and ``repairs``
(repair writes in the cycle). Both are registered once on entry.

Microarchitecture
-----------------

=========================  ===============================================================
module                     function
=========================  ===============================================================
``nj_ctrl``                top: instances below, configuration values and state wired into
                           the register block's hardware interface (``hwif_in``/``hwif_out``)
``nj_ctrl_axi_port``       host AXI4 port: AW/W/AR holding registers, burst engine, B and R
                           registers
``nj_ctrl_hart_port``      one per hart: request register, decode at acceptance (error,
                           barrier, register access), response register
``nj_ctrl_reg_arb``        round-robin arbiter (``nj_rr_arbiter``) over the hart ports and
                           the host port, issue register into the register block, response
                           routing by requester index
``nj_ctrl_regs``           generated by PeakRDL-regblock: passthrough CPU interface,
                           decode, storage, two-stage read-back (``--rt-read-fanin``)
``nj_ctrl_wake``           run levels, wake interrupts, EOC done bits, host interrupt events
``nj_ctrl_barrier``        barrier arrivals, release, episode count
``nj_ctrl_timer``          ``mtime`` register, two-stage ``mtime >= mtimecmp`` compare,
                           least ``mtimecmp`` of the harts with ``mie.MTIE`` set and its
                           settling flag, ``meip``
``nj_ctrl_perf``           live 64-bit counters (the register block holds only the cluster
                           shadows)
``nj_ctrl_hart_regs``      storage of the per-hart arrays ``EOC``, ``MSIP``, ``MTIMECMP``
                           and the ``PERF_CORE`` shadows for ``Cfg.NumHarts`` harts
``nj_ctrl_ecc``            ECC counts and log, clear semantics, scrubber counters, TCDM
                           status
=========================  ===============================================================

* One register access enters the register block per cycle. A write is performed and
  answered in its access cycle; a read answers one cycle later, because the generated block
  registers its read-back in 32 groups of 32 registers before a final 32-to-1 selection. The
  block stalls a write that directly follows a read by one cycle so that answers stay in
  order; the issue register holds it meanwhile.
* Each requester (hart port or host port) has at most one access in the block, so answers are
  routed by the requester index kept with the access, without a queue.
* A barrier read never enters the arbiter: the hart port holds it and answers when
  ``nj_ctrl_barrier`` releases it, so a waiting hart blocks no other port.
* ``BOOT_ADDR`` cannot take a configuration-dependent asynchronous reset value in the
  generated block, so the block resets it to zero and the wrapper loads
  ``Cfg.BootAddrReset`` through the field's hardware write enable in the first cycle after
  reset; no access can reach the block before the second cycle.
* Write-only mask fields (``WAKE``, ``WAKE_IRQ_CLEAR``) give a write strobe in the write cycle
  and their new value one cycle later; the wrapper delays the strobe by one cycle to use the
  stored mask. Single-bit pulse fields (``IRQ_CLEAR``, ``PERF_CTRL.clear`` and ``snapshot``)
  are high in the cycle after the write.
* The register map has eight entries per hart array in every configuration. The arrays are
  external registers of the generated block: ``nj_ctrl_hart_regs`` answers each access in
  its request cycle (the block's timing stays that of an internal register, except that a
  read of an external register stalls the access behind it by one cycle) and holds storage
  for the present harts only; absent entries answer with their reset values. The arbiter
  also turns writes to absent entries into writes without byte enables.
* Every output (``axi_rsp_o``, ``periph_req_ready_o``, ``periph_rsp_o``, ``hart_ctrl_o``,
  ``irq_*_o``) comes from a register. The ready flops drive their ports only: the AXI port's
  logic uses a second flag per holding register (its occupancy, the ready's complement) and
  a hart port's logic its idle state, so a ready leaves the block without the buffer tree of
  an internal fanout (a bound checker compares each ready flop with the state it stands
  for).

Size: Yosys ``synth -flatten`` (generic cells, no technology mapping) of the sensor_node
configuration gives about 16,800 cells of which about 4,200 flip-flops (1,024 of them the
register block's read-back stage, 1,216 the live counters), measured before the per-hart
arrays became external and the ECC log, scrubber and injection registers were added; not
measured again.

Measured latencies
~~~~~~~~~~~~~~~~~~

From the designer's smoke test (both configurations, no contention), cycles from the
request handshake to the response: hart register write 3, hart register read 4, barrier read
that completes the barrier 3, host single-beat AXI read 6 (AR handshake to R valid).

What was run
~~~~~~~~~~~~

Verilator ``-Wall`` and slang lint and Yosys elaboration of the cluster at both shipped
configurations. The unit bench ``dv/unit/ctrl`` (edge_main, seeds 1 and 5, checkers of
``dv/assert/ctrl`` bound): identification, reserved offsets, oversized beats, wake, EOC
interrupt and clear, hart-port error for the DMA window, barriers with the other ports
active, wake interrupt, timer interrupt, counter enable, clear and snapshot, all ports
concurrently, and for the registers of this release's additions: ``QCH_TIMEOUT`` and
``qch_timeout_o``, ``mtime_o``, ``TCDM_STATUS``, ``INJ_STATUS``, the scrubber counters,
the scrubber and injection registers on ``tcdm_cfg_o`` (arm and disarm as single pulses),
``PERF_CORE.GATED``, and the ECC log: counts of corrected errors from several banks per
cycle, first and last uncorrectable error with class and bank, ``multiple`` and
``overflow`` (a third error, two banks in one cycle), the independent clears, a clear under
a stream of one event per cycle (the clear cycle's event becomes the first, the count equals
the logged range: none lost, none counted twice) and the error interrupt. Not run: reset
under traffic, FIXED bursts, counter wrap-around, count saturation (2**32 events; the
checker asserts that a saturated count stays saturated). The same bench at sensor_node
(``dv/unit/ctrl_sensor_node``, two seeds) reads every absent-hart entry and mask bit as
this chapter specifies.

Register table
--------------

Access: ``ro`` read-only, ``wo`` write-only (reads zero), ``rw`` read-write, ``w1 (pulse)``
write 1 to trigger (reads zero). Reset ``hw``: the value is driven by the wrapper, as described
above.

.. include:: gen/nj_ctrl_regs_table.rst
