// Nightjar-CC DMA front-end register map (4 KiB window at cluster offset 0x8_1000).
//
// Every register is 32 bits wide. Nine staging sets of 0x40 bytes: set h (0 to 7) belongs
// to hart h, set 8 to the host. The staging sets are an external region: the hand-written
// nj_dma_stage holds them for the configuration's harts and the host only (the sets of
// harts a configuration lacks read 0 and ignore writes). A read of a set's LAUNCH register
// is served by the hand-written wrapper nj_dma_front (it waits while the queue is full and
// returns the transfer ID); it never reaches this block. Fields marked hw=w without storage
// are driven by the wrapper. Offsets not listed answer with an error (AXI SLVERR, err on a
// hart port). The DMA chapter of the documentation describes the semantics.

addrmap nj_dma_regs {
    name = "Nightjar-CC DMA engine";
    desc = "Per-hart and host descriptor staging, launch, completion status, abort.";
    default regwidth = 32;
    default accesswidth = 32;

    reg word_rw_r {
        field {
            sw = rw; hw = r;
            desc = "32-bit value.";
        } value[31:0] = 32'h0;
    };

    reg reps_r {
        field {
            sw = rw; hw = r;
            desc = "Repetition count, 1 to 65535 (0 is refused as a zero-length descriptor).";
        } count[15:0] = 16'h1;
    };

    // ------------------------------------------------------------------------------------
    // Staging set: one per hart, one for the host
    // ------------------------------------------------------------------------------------
    regfile stage_rf {
        word_rw_r SRC @ 0x00;
        SRC->desc = "Source byte address of the first row (any alignment).";
        word_rw_r DST @ 0x04;
        DST->desc = "Destination byte address of the first row (any alignment).";
        word_rw_r LEN @ 0x08;
        LEN->desc = "Inner length: bytes per row, contiguous on both sides (any value from 1).";
        reps_r REPS1 @ 0x0C;
        REPS1->desc = "Rows per plane (first outer dimension).";
        word_rw_r SRC_STRIDE1 @ 0x10;
        SRC_STRIDE1->desc = "Source byte distance between rows of a plane (signed).";
        word_rw_r DST_STRIDE1 @ 0x14;
        DST_STRIDE1->desc = "Destination byte distance between rows of a plane (signed).";
        reps_r REPS2 @ 0x18;
        REPS2->desc = "Planes (second outer dimension).";
        word_rw_r SRC_STRIDE2 @ 0x1C;
        SRC_STRIDE2->desc = "Source byte distance between planes (signed).";
        word_rw_r DST_STRIDE2 @ 0x20;
        DST_STRIDE2->desc = "Destination byte distance between planes (signed).";

        reg {
            desc = "Interrupt enables of this set. For a hart set, the hart's DMA interrupt
                    (mip bit 18) is (IRQ_STATUS AND IRQ_ENABLE) != 0.";
            field {
                sw = rw; hw = r;
                desc = "Enable the interrupt on completion (success or failure).";
            } done[0:0] = 1'b0;
            field {
                sw = rw; hw = r;
                desc = "Enable the interrupt on failure.";
            } err[1:1] = 1'b0;
        } IRQ_ENABLE @ 0x24;

        reg {
            desc = "Sticky completion events of the transfers launched from this set.";
            field {
                sw = r; hw = w;
                desc = "A transfer launched from this set completed (success or failure).";
            } done[0:0];
            field {
                sw = r; hw = w;
                desc = "A transfer launched from this set failed or was aborted.";
            } err[1:1];
        } IRQ_STATUS @ 0x28;

        reg {
            desc = "Write 1 to clear an IRQ_STATUS bit. Reads as zero.";
            field {
                sw = w; hw = r; singlepulse;
                desc = "Clear IRQ_STATUS.done.";
            } done[0:0] = 1'b0;
            field {
                sw = w; hw = r; singlepulse;
                desc = "Clear IRQ_STATUS.err.";
            } err[1:1] = 1'b0;
        } IRQ_CLEAR @ 0x2C;

        reg {
            desc = "Launch. A read enqueues the staged descriptor and returns its transfer ID;
                    it waits while the queue is full. A refused descriptor returns an error
                    ID (bit 31 set, cause in [27:24]) and never runs. Writes are ignored.";
            field {
                sw = r; hw = w;
                desc = "Transfer ID, or error ID.";
            } id[31:0];
        } LAUNCH @ 0x30;

        reg {
            desc = "The value the last read of this set's LAUNCH returned.";
            field {
                sw = r; hw = w; we;
                desc = "Transfer ID, or error ID.";
            } id[31:0] = 32'h0;
        } LAST_ID @ 0x34;
    };
    external stage_rf STAGE[9] @ 0x000 += 0x40;

    // ------------------------------------------------------------------------------------
    // Configuration and global status
    // ------------------------------------------------------------------------------------
    reg {
        desc = "Configuration of this DMA engine (constant).";
        field {
            sw = r; hw = w;
            desc = "Cfg.DmaLanes: TCDM lanes of 64 bits.";
        } lanes[7:0];
        field {
            sw = r; hw = w;
            desc = "Cfg.DmaQueueDepth: transfers launched and not completed, at most.";
        } queue_depth[15:8];
        field {
            sw = r; hw = w;
            desc = "Cfg.DmaMaxReads: outstanding AXI read bursts.";
        } max_reads[23:16];
        field {
            sw = r; hw = w;
            desc = "Cfg.DmaMaxWrites: outstanding AXI write bursts.";
        } max_writes[31:24];
    } INFO @ 0x400;

    reg {
        desc = "Cfg.DmaDataWidth: AXI data width in bits (constant).";
        field {
            sw = r; hw = w;
            desc = "Data width in bits.";
        } bits[15:0];
    } DATA_WIDTH @ 0x404;

    reg {
        desc = "Queue status.";
        field {
            sw = r; hw = w;
            desc = "Transfers launched and not yet completed (queued or running).";
        } count[7:0];
        field {
            sw = r; hw = w;
            desc = "count is not zero.";
        } busy[8:8];
        field {
            sw = r; hw = w;
            desc = "count equals Cfg.DmaQueueDepth: a LAUNCH read waits.";
        } full[9:9];
    } STATUS @ 0x408;

    reg {
        desc = "Completion in launch order: the ID of the last completed transfer
                (successful, failed or aborted). 0xFFFF after reset.";
        field {
            sw = r; hw = w;
            desc = "Sequence number of the last completed transfer.";
        } id[15:0];
    } DONE_ID @ 0x40C;

    reg {
        desc = "The sequence number the next accepted descriptor gets.";
        field {
            sw = r; hw = w;
            desc = "Next sequence number.";
        } id[15:0];
    } NEXT_ID @ 0x410;

    reg {
        desc = "Write a transfer ID to abort it. A queued transfer never runs; a running one
                issues no new bursts and drains. Either way it completes as failed with cause
                10. An ID that is not queued or running is ignored. Reads as zero.";
        field {
            sw = w; hw = r; swmod;
            desc = "Sequence number to abort.";
        } id[15:0] = 16'h0;
    } ABORT @ 0x414;

    reg {
        desc = "Status of transfer ID n, at entry n mod 16.";
        field {
            sw = r; hw = w; we;
            desc = "Sequence number the entry describes.";
        } seq[15:0] = 16'h0;
        field {
            sw = r; hw = w; we;
            desc = "0 unused, 1 queued or running, 2 done, 3 failed.";
        } state[17:16] = 2'h0;
        field {
            sw = r; hw = w; we;
            desc = "Cause of a failure (DMA chapter), 0 when done.";
        } cause[27:24] = 4'h0;
    } XFER_STATUS[16] @ 0x480 += 0x4;
};
