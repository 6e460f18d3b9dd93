.. This file is written by rtl/dma/regen.sh from rtl/dma/nj_dma_regs.rdl.

.. list-table:: DMA engine registers (offsets inside the 4 KiB window)
   :header-rows: 1
   :widths: 14 22 8 10 8 10 40

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000 + 0x40*h
     - STAGE[h].SRC
     - [31:0]
     - value
     - rw
     - 0x0
     - Source byte address of the first row (any alignment).
   * - 0x004 + 0x40*h
     - STAGE[h].DST
     - [31:0]
     - value
     - rw
     - 0x0
     - Destination byte address of the first row (any alignment).
   * - 0x008 + 0x40*h
     - STAGE[h].LEN
     - [31:0]
     - value
     - rw
     - 0x0
     - Inner length: bytes per row, contiguous on both sides (any value from 1).
   * - 0x00c + 0x40*h
     - STAGE[h].REPS1
     - [15:0]
     - count
     - rw
     - 0x1
     - Rows per plane (first outer dimension).
   * - 0x010 + 0x40*h
     - STAGE[h].SRC_STRIDE1
     - [31:0]
     - value
     - rw
     - 0x0
     - Source byte distance between rows of a plane (signed).
   * - 0x014 + 0x40*h
     - STAGE[h].DST_STRIDE1
     - [31:0]
     - value
     - rw
     - 0x0
     - Destination byte distance between rows of a plane (signed).
   * - 0x018 + 0x40*h
     - STAGE[h].REPS2
     - [15:0]
     - count
     - rw
     - 0x1
     - Planes (second outer dimension).
   * - 0x01c + 0x40*h
     - STAGE[h].SRC_STRIDE2
     - [31:0]
     - value
     - rw
     - 0x0
     - Source byte distance between planes (signed).
   * - 0x020 + 0x40*h
     - STAGE[h].DST_STRIDE2
     - [31:0]
     - value
     - rw
     - 0x0
     - Destination byte distance between planes (signed).
   * - 0x024 + 0x40*h
     - STAGE[h].IRQ_ENABLE
     - [0]
     - done
     - rw
     - 0x0
     - Enable the interrupt on completion (success or failure).
   * -
     -
     - [1]
     - err
     - rw
     - 0x0
     - Enable the interrupt on failure.
   * - 0x028 + 0x40*h
     - STAGE[h].IRQ_STATUS
     - [0]
     - done
     - ro
     - hw
     - A transfer launched from this set completed (success or failure).
   * -
     -
     - [1]
     - err
     - ro
     - hw
     - A transfer launched from this set failed or was aborted.
   * - 0x02c + 0x40*h
     - STAGE[h].IRQ_CLEAR
     - [0]
     - done
     - w1 (pulse)
     - 0x0
     - Clear IRQ_STATUS.done.
   * -
     -
     - [1]
     - err
     - w1 (pulse)
     - 0x0
     - Clear IRQ_STATUS.err.
   * - 0x030 + 0x40*h
     - STAGE[h].LAUNCH
     - [31:0]
     - id
     - ro
     - hw
     - Launch. A read enqueues the staged descriptor and returns its transfer ID; it waits while the queue is full. A refused descriptor returns an error ID (bit 31 set, cause in [27:24]) and never runs. Writes are ignored.
   * - 0x034 + 0x40*h
     - STAGE[h].LAST_ID
     - [31:0]
     - id
     - ro
     - 0x0
     - The value the last read of this set's LAUNCH returned.
   * - 0x400
     - INFO
     - [7:0]
     - lanes
     - ro
     - hw
     - Cfg.DmaLanes: TCDM lanes of 64 bits.
   * -
     -
     - [15:8]
     - queue_depth
     - ro
     - hw
     - Cfg.DmaQueueDepth: transfers launched and not completed, at most.
   * -
     -
     - [23:16]
     - max_reads
     - ro
     - hw
     - Cfg.DmaMaxReads: outstanding AXI read bursts.
   * -
     -
     - [31:24]
     - max_writes
     - ro
     - hw
     - Cfg.DmaMaxWrites: outstanding AXI write bursts.
   * - 0x404
     - DATA_WIDTH
     - [15:0]
     - bits
     - ro
     - hw
     - Cfg.DmaDataWidth: AXI data width in bits (constant).
   * - 0x408
     - STATUS
     - [7:0]
     - count
     - ro
     - hw
     - Transfers launched and not yet completed (queued or running).
   * -
     -
     - [8]
     - busy
     - ro
     - hw
     - count is not zero.
   * -
     -
     - [9]
     - full
     - ro
     - hw
     - count equals Cfg.DmaQueueDepth: a LAUNCH read waits.
   * - 0x40c
     - DONE_ID
     - [15:0]
     - id
     - ro
     - hw
     - Completion in launch order: the ID of the last completed transfer (successful, failed or aborted). 0xFFFF after reset.
   * - 0x410
     - NEXT_ID
     - [15:0]
     - id
     - ro
     - hw
     - The sequence number the next accepted descriptor gets.
   * - 0x414
     - ABORT
     - [15:0]
     - id
     - wo
     - 0x0
     - Write a transfer ID to abort it. A queued transfer never runs; a running one issues no new bursts and drains. Either way it completes as failed with cause 10. An ID that is not queued or running is ignored. Reads as zero.
   * - 0x480 + 0x4*h
     - XFER_STATUS[h]
     - [15:0]
     - seq
     - ro
     - 0x0
     - Sequence number the entry describes.
   * -
     -
     - [17:16]
     - state
     - ro
     - 0x0
     - 0 unused, 1 queued or running, 2 done, 3 failed.
   * -
     -
     - [27:24]
     - cause
     - ro
     - 0x0
     - Cause of a failure (DMA chapter), 0 when done.
