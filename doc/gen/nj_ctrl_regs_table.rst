.. This file is written by rtl/ctrl/regen.sh from rtl/ctrl/nj_ctrl_regs.rdl.

.. list-table:: Control block registers (offsets inside the 4 KiB window)
   :header-rows: 1
   :widths: 14 22 8 10 8 10 40

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - VERSION
     - [15:0]
     - minor
     - ro
     - 0x0
     - Minor version.
   * -
     -
     - [31:16]
     - major
     - ro
     - 0x1
     - Major version.
   * - 0x004
     - NUM_HARTS
     - [31:0]
     - value
     - ro
     - hw
     - Cfg.NumHarts: number of harts (core complexes).
   * - 0x008
     - FLEN
     - [31:0]
     - value
     - ro
     - hw
     - Cfg.Flen: FP register width in bits (64 or 32).
   * - 0x00c
     - NUM_STREAMS
     - [31:0]
     - value
     - ro
     - hw
     - Cfg.NumStreams: stream units per core complex.
   * - 0x010
     - TCDM_BYTES
     - [31:0]
     - value
     - ro
     - hw
     - Cfg.TcdmBytes: implemented TCDM size in bytes.
   * - 0x014
     - TCDM_BANKS
     - [31:0]
     - value
     - ro
     - hw
     - Cfg.TcdmBanks: number of TCDM banks.
   * - 0x018
     - L1_BYTES
     - [31:0]
     - value
     - ro
     - hw
     - Cfg.L1Bytes: shared L1 instruction cache size in bytes.
   * - 0x01c
     - HART_ID_BASE
     - [31:0]
     - value
     - ro
     - hw
     - Hart-ID base strap (mhartid of hart 0).
   * - 0x020
     - CLUSTER_BASE
     - [31:0]
     - value
     - ro
     - hw
     - Cfg.ClusterBase: byte address of the 1 MiB cluster window.
   * - 0x040
     - BOOT_ADDR
     - [1:0]
     - zero
     - ro
     - 0x0
     - Reads as zero.
   * -
     -
     - [31:2]
     - addr
     - rw
     - 0x0
     - Start address [31:2]. The wrapper loads Cfg.BootAddrReset[31:2] in the first cycle after reset, before any access can reach the block.
   * - 0x044
     - WAKE
     - [7:0]
     - mask
     - wo
     - 0x0
     - Write a hart mask. A parked hart named in the mask starts at BOOT_ADDR; a running hart named in the mask gets its wake interrupt (WAKE_IRQ_STATUS). Either way the hart's EOC done bit is cleared. Reads as zero.
   * - 0x048
     - WAKE_IRQ_STATUS
     - [7:0]
     - pending
     - ro
     - hw
     - Pending wake interrupt per hart (hart_ctrl_o.wake_irq).
   * - 0x04c
     - WAKE_IRQ_CLEAR
     - [7:0]
     - mask
     - wo
     - 0x0
     - Write 1 to clear a hart's pending wake interrupt. Reads as zero.
   * - 0x050
     - HART_STATUS
     - [7:0]
     - parked
     - ro
     - hw
     - Parked: not woken since reset.
   * -
     -
     - [15:8]
     - sleeping
     - ro
     - hw
     - Sleeping in WFI.
   * -
     -
     - [23:16]
     - fp_busy
     - ro
     - hw
     - FP subsystem has work.
   * -
     -
     - [31:24]
     - done
     - ro
     - hw
     - EOC written since the hart was last woken.
   * - 0x054
     - RUN
     - [7:0]
     - run
     - ro
     - hw
     - Run level per hart: set by WAKE, cleared only by reset.
   * - 0x058
     - TCDM_STATUS
     - [0]
     - init_done
     - ro
     - hw
     - Memory initialization after power-on reset finished: every row of every bank holds zero with valid check bits and the crossbar grants.
   * -
     -
     - [1]
     - mbist_active
     - ro
     - hw
     - MBIST port enabled (mbist_en_i and test mode): the crossbar grants nothing.
   * - 0x060
     - QCH_TIMEOUT
     - [15:0]
     - cycles
     - rw
     - 0x100
     - Q-channel drain timeout (qch_timeout_o to the power controller).
   * - 0x080 + 0x4*h
     - EOC[h]
     - [30:0]
     - code
     - rw
     - 0x0
     - Completion code written by the hart.
   * -
     -
     - [31]
     - done
     - ro
     - hw
     - Done: EOC written since the hart was last woken.
   * - 0x0c0
     - IRQ_STATUS
     - [0]
     - eoc
     - ro
     - hw
     - Every woken hart has written its EOC.
   * -
     -
     - [1]
     - dma
     - ro
     - hw
     - DMA transfer completed.
   * -
     -
     - [2]
     - err
     - ro
     - hw
     - Error: uncorrectable ECC error or failed DMA transfer.
   * - 0x0c4
     - IRQ_ENABLE
     - [0]
     - eoc
     - rw
     - 0x0
     - Enable irq_eoc_o.
   * -
     -
     - [1]
     - dma
     - rw
     - 0x0
     - Enable irq_dma_o.
   * -
     -
     - [2]
     - err
     - rw
     - 0x0
     - Enable irq_err_o.
   * - 0x0c8
     - IRQ_CLEAR
     - [0]
     - eoc
     - w1 (pulse)
     - 0x0
     - Clear IRQ_STATUS.eoc.
   * -
     -
     - [1]
     - dma
     - w1 (pulse)
     - 0x0
     - Clear IRQ_STATUS.dma.
   * -
     -
     - [2]
     - err
     - w1 (pulse)
     - 0x0
     - Clear IRQ_STATUS.err.
   * - 0x100 + 0x4*h
     - MSIP[h]
     - [0]
     - msip
     - rw
     - 0x0
     - Machine software interrupt of one hart (hart_ctrl_o.msip).
   * - 0x140
     - MTIME_LO
     - [31:0]
     - value
     - ro
     - hw
     - mtime[31:0]: rising edges of rtc_i since reset.
   * - 0x144
     - MTIME_HI
     - [31:0]
     - value
     - ro
     - hw
     - mtime[63:32].
   * - 0x180 + 0x8*h
     - MTIMECMP[h].LO
     - [31:0]
     - value
     - rw
     - 0xffffffff
     - mtimecmp[31:0].
   * - 0x184 + 0x8*h
     - MTIMECMP[h].HI
     - [31:0]
     - value
     - rw
     - 0xffffffff
     - mtimecmp[63:32].
   * - 0x200
     - BARRIER_MASK
     - [7:0]
     - mask
     - rw
     - 0xff
     - Barrier participants, one bit per hart.
   * - 0x204
     - BARRIER_STATUS
     - [7:0]
     - arrived
     - ro
     - hw
     - Harts waiting in the current barrier episode.
   * - 0x208
     - BARRIER
     - [31:0]
     - count
     - ro
     - hw
     - Barrier. A read from a participating hart's peripheral port waits until every participant has arrived, then returns the new episode count. A read from the host or from a non-participant returns the count at once.
   * - 0x300
     - PERF_CTRL
     - [0]
     - enable
     - rw
     - 0x1
     - Counters count while 1.
   * -
     -
     - [1]
     - clear
     - w1 (pulse)
     - 0x0
     - Write 1: clear every live counter.
   * -
     -
     - [2]
     - snapshot
     - w1 (pulse)
     - 0x0
     - Write 1: copy every live counter into its shadow registers.
   * - 0x400 + 0x40*h
     - PERF_CORE[h].CYCLES.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x404 + 0x40*h
     - PERF_CORE[h].CYCLES.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x408 + 0x40*h
     - PERF_CORE[h].INSTRET.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x40c + 0x40*h
     - PERF_CORE[h].INSTRET.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x410 + 0x40*h
     - PERF_CORE[h].FPU_BUSY.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x414 + 0x40*h
     - PERF_CORE[h].FPU_BUSY.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x418 + 0x40*h
     - PERF_CORE[h].STREAM_STALL.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x41c + 0x40*h
     - PERF_CORE[h].STREAM_STALL.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x420 + 0x40*h
     - PERF_CORE[h].BANK_CONFLICT.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x424 + 0x40*h
     - PERF_CORE[h].BANK_CONFLICT.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x428 + 0x40*h
     - PERF_CORE[h].L0_MISS.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x42c + 0x40*h
     - PERF_CORE[h].L0_MISS.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x430 + 0x40*h
     - PERF_CORE[h].OFFLOAD_STALL.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x434 + 0x40*h
     - PERF_CORE[h].OFFLOAD_STALL.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x438 + 0x40*h
     - PERF_CORE[h].GATED.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x43c + 0x40*h
     - PERF_CORE[h].GATED.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x600
     - PERF_CLUSTER.DMA_RD_BEATS.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x604
     - PERF_CLUSTER.DMA_RD_BEATS.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x608
     - PERF_CLUSTER.DMA_WR_BEATS.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x60c
     - PERF_CLUSTER.DMA_WR_BEATS.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x610
     - PERF_CLUSTER.DMA_BUSY.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x614
     - PERF_CLUSTER.DMA_BUSY.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x618
     - PERF_CLUSTER.ECC_CORR.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x61c
     - PERF_CLUSTER.ECC_CORR.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x620
     - PERF_CLUSTER.ECC_UNCORR.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x624
     - PERF_CLUSTER.ECC_UNCORR.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x628
     - PERF_CLUSTER.QCH_DENY.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x62c
     - PERF_CLUSTER.QCH_DENY.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x630
     - PERF_CLUSTER.L1_MISS.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x634
     - PERF_CLUSTER.L1_MISS.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x800
     - ECC_CORR_COUNT
     - [31:0]
     - count
     - ro
     - hw
     - Corrected single-bit errors since the last clear (saturating).
   * - 0x804
     - ECC_UNCORR_COUNT
     - [31:0]
     - count
     - ro
     - hw
     - Uncorrectable errors since the last clear (saturating).
   * - 0x808
     - ECC_STATUS
     - [0]
     - valid
     - ro
     - hw
     - At least one uncorrectable error since the last ECC_CLEAR.log: ECC_FIRST_* and ECC_LAST_* are valid.
   * -
     -
     - [1]
     - multiple
     - ro
     - hw
     - At least two: ECC_LAST_* describe a later error than ECC_FIRST_*.
   * -
     -
     - [2]
     - overflow
     - ro
     - hw
     - An uncorrectable error is described by neither ECC_FIRST_* nor ECC_LAST_*: a third error replaced ECC_LAST_*, or several banks reported one in the same cycle.
   * - 0x80c
     - ECC_CLEAR
     - [0]
     - counts
     - w1 (pulse)
     - 0x0
     - Clear ECC_CORR_COUNT and ECC_UNCORR_COUNT.
   * -
     -
     - [1]
     - log
     - w1 (pulse)
     - 0x0
     - Clear ECC_STATUS (valid, multiple, overflow) and the ECC_FIRST and ECC_LAST registers.
   * - 0x810
     - ECC_FIRST_ADDR
     - [2:0]
     - zero
     - ro
     - 0x0
     - Reads as zero (64-bit word aligned).
   * -
     -
     - [18:3]
     - offset
     - ro
     - hw
     - Byte offset [18:3] of the failing 64-bit word in the cluster window.
   * - 0x814
     - ECC_FIRST_INFO
     - [7:0]
     - syndrome
     - ro
     - hw
     - SECDED syndrome of the failing read.
   * -
     -
     - [10:8]
     - source
     - ro
     - hw
     - Master class: 0 core, 1 stream, 2 DMA, 3 host, 4 instruction fetch, 5 scrubber.
   * -
     -
     - [20:16]
     - bank
     - ro
     - hw
     - Bank that reported the error (the low word-address bits).
   * - 0x818
     - ECC_LAST_ADDR
     - [2:0]
     - zero
     - ro
     - 0x0
     - Reads as zero (64-bit word aligned).
   * -
     -
     - [18:3]
     - offset
     - ro
     - hw
     - Byte offset [18:3] of the failing 64-bit word in the cluster window.
   * - 0x81c
     - ECC_LAST_INFO
     - [7:0]
     - syndrome
     - ro
     - hw
     - SECDED syndrome of the failing read.
   * -
     -
     - [10:8]
     - source
     - ro
     - hw
     - Master class: 0 core, 1 stream, 2 DMA, 3 host, 4 instruction fetch, 5 scrubber.
   * -
     -
     - [20:16]
     - bank
     - ro
     - hw
     - Bank that reported the error (the low word-address bits).
   * - 0x900
     - SCRUB_CTRL
     - [0]
     - enable
     - rw
     - 0x0
     - Scrubber control.
   * - 0x904
     - SCRUB_INTERVAL
     - [15:0]
     - cycles
     - rw
     - 0x100
     - Scrub step interval.
   * - 0x908
     - SCRUB_WAIT
     - [15:0]
     - cycles
     - rw
     - 0x40
     - Scrub wait bound.
   * - 0x90c
     - SCRUB_SWEEPS
     - [31:0]
     - count
     - ro
     - hw
     - Completed scrub sweeps.
   * - 0x910
     - SCRUB_REPAIRS
     - [31:0]
     - count
     - ro
     - hw
     - Scrub write-backs.
   * - 0xa00
     - INJ_BANK
     - [7:0]
     - bank
     - rw
     - 0x0
     - Bank of the next injection.
   * - 0xa04
     - INJ_DATA_LO
     - [31:0]
     - mask
     - rw
     - 0x0
     - Data bits [31:0] to flip in the next write.
   * - 0xa08
     - INJ_DATA_HI
     - [31:0]
     - mask
     - rw
     - 0x0
     - Data bits [63:32] to flip in the next write.
   * - 0xa0c
     - INJ_CHECK
     - [7:0]
     - mask
     - rw
     - 0x0
     - Check bits to flip in the next write.
   * - 0xa10
     - INJ_CTRL
     - [0]
     - arm
     - w1 (pulse)
     - 0x0
     - Write 1: arm. The next master write to bank INJ_BANK stores its code word XOR the INJ_* masks, then the injection disarms.
   * -
     -
     - [1]
     - disarm
     - w1 (pulse)
     - 0x0
     - Write 1: disarm without injecting.
   * - 0xa14
     - INJ_STATUS
     - [0]
     - armed
     - ro
     - hw
     - Injection state.
