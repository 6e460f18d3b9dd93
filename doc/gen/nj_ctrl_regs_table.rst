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
   * - 0x600
     - PERF_CLUSTER.DMA_BEATS.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x604
     - PERF_CLUSTER.DMA_BEATS.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x608
     - PERF_CLUSTER.ECC_CORR.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x60c
     - PERF_CLUSTER.ECC_CORR.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x610
     - PERF_CLUSTER.ECC_UNCORR.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x614
     - PERF_CLUSTER.ECC_UNCORR.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x618
     - PERF_CLUSTER.QCH_DENY.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x61c
     - PERF_CLUSTER.QCH_DENY.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
   * - 0x620
     - PERF_CLUSTER.L1_MISS.LO
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [31:0] at the last snapshot.
   * - 0x624
     - PERF_CLUSTER.L1_MISS.HI
     - [31:0]
     - value
     - ro
     - 0x0
     - Bits [63:32] at the last snapshot.
