// Nightjar-CC control block register map (4 KiB window at cluster offset 0x8_0000).
//
// Every register is 32 bits wide. Per-hart arrays have MaxHarts = 8 entries whatever the
// configuration and are external: their storage is in the hand-written wrapper nj_ctrl,
// sized by Cfg.NumHarts; the entries of harts that do not exist hold nothing, ignore writes
// and read their reset values. Fields marked hw=w without storage are driven by the wrapper
// (counters, timer, hart state, barrier state, ECC log, scrubber and TCDM status). Offsets
// not listed here answer with an error (AXI SLVERR, err on a hart port); see the registers
// chapter.

addrmap nj_ctrl_regs {
    name = "Nightjar-CC control block";
    desc = "Identification, wake and end of computation, host interrupts, timer and
            software interrupts, hardware barrier, performance counters, TCDM status, ECC
            log, scrubber control and error injection.";
    default regwidth = 32;
    default accesswidth = 32;

    // ------------------------------------------------------------------------------------
    // Identification and configuration (read-only)
    // ------------------------------------------------------------------------------------
    reg id_const_r {
        field {
            sw = r; hw = na;
            desc = "Minor version.";
        } minor[15:0] = 16'h0000;
        field {
            sw = r; hw = na;
            desc = "Major version.";
        } major[31:16] = 16'h0001;
    };

    reg cfg_value_r {
        field {
            sw = r; hw = w;
            desc = "Configuration value (constant).";
        } value[31:0];
    };

    id_const_r VERSION @ 0x000;
    VERSION->desc = "Register map version: 1.0.";
    cfg_value_r NUM_HARTS @ 0x004;
    NUM_HARTS->desc = "Cfg.NumHarts: number of harts (core complexes).";
    cfg_value_r FLEN @ 0x008;
    FLEN->desc = "Cfg.Flen: FP register width in bits (64 or 32).";
    cfg_value_r NUM_STREAMS @ 0x00C;
    NUM_STREAMS->desc = "Cfg.NumStreams: stream units per core complex.";
    cfg_value_r TCDM_BYTES @ 0x010;
    TCDM_BYTES->desc = "Cfg.TcdmBytes: implemented TCDM size in bytes.";
    cfg_value_r TCDM_BANKS @ 0x014;
    TCDM_BANKS->desc = "Cfg.TcdmBanks: number of TCDM banks.";
    cfg_value_r L1_BYTES @ 0x018;
    L1_BYTES->desc = "Cfg.L1Bytes: shared L1 instruction cache size in bytes.";
    cfg_value_r HART_ID_BASE @ 0x01C;
    HART_ID_BASE->desc = "Hart-ID base strap (mhartid of hart 0).";
    cfg_value_r CLUSTER_BASE @ 0x020;
    CLUSTER_BASE->desc = "Cfg.ClusterBase: byte address of the 1 MiB cluster window.";

    // ------------------------------------------------------------------------------------
    // Boot, wake and hart state
    // ------------------------------------------------------------------------------------
    reg {
        desc = "Start address of a parked hart when it is woken. Bits [1:0] read as zero.";
        field {
            sw = r; hw = na;
            desc = "Reads as zero.";
        } zero[1:0] = 2'h0;
        field {
            sw = rw; hw = rw; we;
            desc = "Start address [31:2]. The wrapper loads Cfg.BootAddrReset[31:2] in the
                    first cycle after reset, before any access can reach the block.";
        } addr[31:2] = 30'h0;
    } BOOT_ADDR @ 0x040;

    reg {
        desc = "Write a hart mask. A parked hart named in the mask starts at BOOT_ADDR; a
                running hart named in the mask gets its wake interrupt (WAKE_IRQ_STATUS).
                Either way the hart's EOC done bit is cleared. Reads as zero.";
        field {
            sw = w; hw = r; swmod;
            desc = "Harts to wake, one bit per hart.";
        } mask[7:0] = 8'h00;
    } WAKE @ 0x044;

    reg {
        desc = "Pending wake interrupt per hart (hart_ctrl_o.wake_irq).";
        field {
            sw = r; hw = w;
            desc = "Wake interrupt pending, one bit per hart.";
        } pending[7:0];
    } WAKE_IRQ_STATUS @ 0x048;

    reg {
        desc = "Write 1 to clear a hart's pending wake interrupt. Reads as zero.";
        field {
            sw = w; hw = r; swmod;
            desc = "Wake interrupts to clear, one bit per hart.";
        } mask[7:0] = 8'h00;
    } WAKE_IRQ_CLEAR @ 0x04C;

    reg {
        desc = "State of every hart, one bit per hart in each field.";
        field {
            sw = r; hw = w;
            desc = "Parked: not woken since reset.";
        } parked[7:0];
        field {
            sw = r; hw = w;
            desc = "Sleeping in WFI.";
        } sleeping[15:8];
        field {
            sw = r; hw = w;
            desc = "FP subsystem has work.";
        } fp_busy[23:16];
        field {
            sw = r; hw = w;
            desc = "EOC written since the hart was last woken.";
        } done[31:24];
    } HART_STATUS @ 0x050;

    reg {
        desc = "Run level per hart: set by WAKE, cleared only by reset.";
        field {
            sw = r; hw = w;
            desc = "Woken since reset, one bit per hart.";
        } run[7:0];
    } RUN @ 0x054;

    reg {
        desc = "TCDM state.";
        field {
            sw = r; hw = w;
            desc = "Memory initialization after power-on reset finished: every row of every
                    bank holds zero with valid check bits and the crossbar grants.";
        } init_done[0:0];
        field {
            sw = r; hw = w;
            desc = "MBIST port enabled (mbist_en_i and test mode): the crossbar grants
                    nothing.";
        } mbist_active[1:1];
    } TCDM_STATUS @ 0x058;

    reg {
        desc = "Q-channel drain timeout (qch_timeout_o to the power controller).";
        field {
            sw = rw; hw = r;
            desc = "Cycles the power controller waits for the cluster to drain after QREQn
                    falls before it denies.";
        } cycles[15:0] = 16'd256;
    } QCH_TIMEOUT @ 0x060;

    // ------------------------------------------------------------------------------------
    // End of computation, per hart
    // ------------------------------------------------------------------------------------
    reg eoc_r {
        desc = "End of computation of one hart. A write stores code and sets done.";
        field {
            sw = rw; hw = na; swmod;
            desc = "Completion code written by the hart.";
        } code[30:0] = 31'h0;
        field {
            sw = r; hw = w;
            desc = "Done: EOC written since the hart was last woken.";
        } done[31:31];
    };
    external eoc_r EOC[8] @ 0x080 += 0x4;

    // ------------------------------------------------------------------------------------
    // Host interrupts
    // ------------------------------------------------------------------------------------
    reg {
        desc = "Pending host interrupt events (sticky until cleared in IRQ_CLEAR).";
        field {
            sw = r; hw = w;
            desc = "Every woken hart has written its EOC.";
        } eoc[0:0];
        field {
            sw = r; hw = w;
            desc = "DMA transfer completed.";
        } dma[1:1];
        field {
            sw = r; hw = w;
            desc = "Error: uncorrectable ECC error or failed DMA transfer.";
        } err[2:2];
    } IRQ_STATUS @ 0x0C0;

    reg {
        desc = "Host interrupt enables: irq_<x>_o = IRQ_STATUS.<x> and IRQ_ENABLE.<x>.";
        field {
            sw = rw; hw = r;
            desc = "Enable irq_eoc_o.";
        } eoc[0:0] = 1'b0;
        field {
            sw = rw; hw = r;
            desc = "Enable irq_dma_o.";
        } dma[1:1] = 1'b0;
        field {
            sw = rw; hw = r;
            desc = "Enable irq_err_o.";
        } err[2:2] = 1'b0;
    } IRQ_ENABLE @ 0x0C4;

    reg {
        desc = "Write 1 to clear a pending host interrupt event. Reads as zero.";
        field {
            sw = w; hw = r; singlepulse;
            desc = "Clear IRQ_STATUS.eoc.";
        } eoc[0:0] = 1'b0;
        field {
            sw = w; hw = r; singlepulse;
            desc = "Clear IRQ_STATUS.dma.";
        } dma[1:1] = 1'b0;
        field {
            sw = w; hw = r; singlepulse;
            desc = "Clear IRQ_STATUS.err.";
        } err[2:2] = 1'b0;
    } IRQ_CLEAR @ 0x0C8;

    // ------------------------------------------------------------------------------------
    // Software interrupts and timer
    // ------------------------------------------------------------------------------------
    reg msip_r {
        desc = "Machine software interrupt of one hart (hart_ctrl_o.msip).";
        field {
            sw = rw; hw = r;
            desc = "Software interrupt pending.";
        } msip[0:0] = 1'b0;
    };
    external msip_r MSIP[8] @ 0x100 += 0x4;

    reg word_ro_r {
        field {
            sw = r; hw = w;
            desc = "32-bit word.";
        } value[31:0];
    };
    word_ro_r MTIME_LO @ 0x140;
    MTIME_LO->desc = "mtime[31:0]: rising edges of rtc_i since reset.";
    word_ro_r MTIME_HI @ 0x144;
    MTIME_HI->desc = "mtime[63:32].";

    reg word_rw_r {
        field {
            sw = rw; hw = r;
            desc = "32-bit word.";
        } value[31:0] = 32'hFFFF_FFFF;
    };
    regfile mtimecmp_rf {
        word_rw_r LO @ 0x0;
        LO->desc = "mtimecmp[31:0].";
        word_rw_r HI @ 0x4;
        HI->desc = "mtimecmp[63:32].";
    };
    external mtimecmp_rf MTIMECMP[8] @ 0x180 += 0x8;

    // ------------------------------------------------------------------------------------
    // Hardware barrier
    // ------------------------------------------------------------------------------------
    reg {
        desc = "Barrier participants, one bit per hart.";
        field {
            sw = rw; hw = r;
            desc = "Participating harts.";
        } mask[7:0] = 8'hFF;
    } BARRIER_MASK @ 0x200;

    reg {
        desc = "Harts waiting in the current barrier episode.";
        field {
            sw = r; hw = w;
            desc = "Arrived and waiting, one bit per hart.";
        } arrived[7:0];
    } BARRIER_STATUS @ 0x204;

    reg {
        desc = "Barrier. A read from a participating hart's peripheral port waits until
                every participant has arrived, then returns the new episode count. A read
                from the host or from a non-participant returns the count at once.";
        field {
            sw = r; hw = w;
            desc = "Completed barrier episodes since reset (wraps).";
        } count[31:0];
    } BARRIER @ 0x208;

    // ------------------------------------------------------------------------------------
    // Performance counters: live 64-bit counters in the wrapper, read through snapshot
    // shadow registers that PERF_CTRL.snapshot loads all at once.
    // ------------------------------------------------------------------------------------
    reg {
        desc = "Performance counter control.";
        field {
            sw = rw; hw = r;
            desc = "Counters count while 1.";
        } enable[0:0] = 1'b1;
        field {
            sw = w; hw = r; singlepulse;
            desc = "Write 1: clear every live counter.";
        } clear[1:1] = 1'b0;
        field {
            sw = w; hw = r; singlepulse;
            desc = "Write 1: copy every live counter into its shadow registers.";
        } snapshot[2:2] = 1'b0;
    } PERF_CTRL @ 0x300;

    reg shadow_r {
        field {
            sw = r; hw = w; we;
            desc = "Counter value at the last snapshot (32-bit half).";
        } value[31:0] = 32'h0;
    };
    regfile counter64_rf {
        shadow_r LO @ 0x0;
        LO->desc = "Bits [31:0] at the last snapshot.";
        shadow_r HI @ 0x4;
        HI->desc = "Bits [63:32] at the last snapshot.";
    };
    regfile perf_core_rf {
        counter64_rf CYCLES @ 0x00;
        CYCLES->desc = "Cycles with the core clock running.";
        counter64_rf INSTRET @ 0x08;
        INSTRET->desc = "Retired instructions.";
        counter64_rf FPU_BUSY @ 0x10;
        FPU_BUSY->desc = "Cycles in which an FPU operation issued.";
        counter64_rf STREAM_STALL @ 0x18;
        STREAM_STALL->desc = "Cycles in which FP issue waited on a stream FIFO.";
        counter64_rf BANK_CONFLICT @ 0x20;
        BANK_CONFLICT->desc = "Cycles in which a TCDM port of the core requested without grant.";
        counter64_rf L0_MISS @ 0x28;
        L0_MISS->desc = "L0 misses.";
        counter64_rf OFFLOAD_STALL @ 0x30;
        OFFLOAD_STALL->desc = "Cycles in which the core waited for an offload credit.";
        counter64_rf GATED @ 0x38;
        GATED->desc = "Cycles with the core clock gate closed (parked or asleep in WFI).";
    };
    external perf_core_rf PERF_CORE[8] @ 0x400 += 0x40;

    regfile perf_cluster_rf {
        counter64_rf DMA_RD_BEATS @ 0x00;
        DMA_RD_BEATS->desc = "DMA read data beats (AXI R beats into the cluster).";
        counter64_rf DMA_WR_BEATS @ 0x08;
        DMA_WR_BEATS->desc = "DMA write data beats (AXI W beats out of the cluster).";
        counter64_rf DMA_BUSY @ 0x10;
        DMA_BUSY->desc = "Cycles with a DMA transfer queued or running.";
        counter64_rf ECC_CORR @ 0x18;
        ECC_CORR->desc = "Corrected single-bit TCDM ECC errors (every master and the scrubber).";
        counter64_rf ECC_UNCORR @ 0x20;
        ECC_UNCORR->desc = "Uncorrectable TCDM ECC errors.";
        counter64_rf QCH_DENY @ 0x28;
        QCH_DENY->desc = "Q-channel denials.";
        counter64_rf L1_MISS @ 0x30;
        L1_MISS->desc = "Shared L1 instruction cache misses.";
    };
    perf_cluster_rf PERF_CLUSTER @ 0x600;

    // ------------------------------------------------------------------------------------
    // TCDM ECC log: every master's reads and the scrubber's
    // ------------------------------------------------------------------------------------
    reg count_sat_r {
        field {
            sw = r; hw = w;
            desc = "Count since the last ECC_CLEAR.counts, saturating at 0xFFFF_FFFF.";
        } count[31:0];
    };
    count_sat_r ECC_CORR_COUNT @ 0x800;
    ECC_CORR_COUNT->desc = "Corrected single-bit errors since the last clear (saturating).";
    count_sat_r ECC_UNCORR_COUNT @ 0x804;
    ECC_UNCORR_COUNT->desc = "Uncorrectable errors since the last clear (saturating).";

    reg {
        desc = "ECC log state.";
        field {
            sw = r; hw = w;
            desc = "At least one uncorrectable error since the last ECC_CLEAR.log:
                    ECC_FIRST_* and ECC_LAST_* are valid.";
        } valid[0:0];
        field {
            sw = r; hw = w;
            desc = "At least two: ECC_LAST_* describe a later error than ECC_FIRST_*.";
        } multiple[1:1];
        field {
            sw = r; hw = w;
            desc = "An uncorrectable error is described by neither ECC_FIRST_* nor
                    ECC_LAST_*: a third error replaced ECC_LAST_*, or several banks
                    reported one in the same cycle.";
        } overflow[2:2];
    } ECC_STATUS @ 0x808;

    reg {
        desc = "Write 1 to clear parts of the ECC log. Reads as zero. An error in the
                cycle of the clear is recorded after the clear.";
        field {
            sw = w; hw = r; singlepulse;
            desc = "Clear ECC_CORR_COUNT and ECC_UNCORR_COUNT.";
        } counts[0:0] = 1'b0;
        field {
            sw = w; hw = r; singlepulse;
            desc = "Clear ECC_STATUS (valid, multiple, overflow) and the ECC_FIRST and
                    ECC_LAST registers.";
        } log[1:1] = 1'b0;
    } ECC_CLEAR @ 0x80C;

    reg ecc_addr_r {
        field {
            sw = r; hw = na;
            desc = "Reads as zero (64-bit word aligned).";
        } zero[2:0] = 3'h0;
        field {
            sw = r; hw = w;
            desc = "Byte offset [18:3] of the failing 64-bit word in the cluster window.";
        } offset[18:3];
    };
    reg ecc_info_r {
        field {
            sw = r; hw = w;
            desc = "SECDED syndrome of the failing read.";
        } syndrome[7:0];
        field {
            sw = r; hw = w;
            desc = "Master class: 0 core, 1 stream, 2 DMA, 3 host, 4 instruction fetch,
                    5 scrubber.";
        } source[10:8];
        field {
            sw = r; hw = w;
            desc = "Bank that reported the error (the low word-address bits).";
        } bank[20:16];
    };
    ecc_addr_r ECC_FIRST_ADDR @ 0x810;
    ECC_FIRST_ADDR->desc = "Address of the first uncorrectable error since the last clear.";
    ecc_info_r ECC_FIRST_INFO @ 0x814;
    ECC_FIRST_INFO->desc = "Syndrome and master class of the first uncorrectable error.";
    ecc_addr_r ECC_LAST_ADDR @ 0x818;
    ECC_LAST_ADDR->desc = "Address of the latest uncorrectable error since the last clear.";
    ecc_info_r ECC_LAST_INFO @ 0x81C;
    ECC_LAST_INFO->desc = "Syndrome and master class of the latest uncorrectable error.";

    // ------------------------------------------------------------------------------------
    // TCDM background scrubber
    // ------------------------------------------------------------------------------------
    reg {
        desc = "Scrubber control.";
        field {
            sw = rw; hw = r;
            desc = "The scrubber sweeps while 1. Repairs of rows queued by corrected reads
                    run whatever the value.";
        } enable[0:0] = 1'b0;
    } SCRUB_CTRL @ 0x900;

    reg {
        desc = "Scrub step interval.";
        field {
            sw = rw; hw = r;
            desc = "Cycles between two scrub steps; each step reads one row in every bank
                    (0 counts as 1).";
        } cycles[15:0] = 16'd256;
    } SCRUB_INTERVAL @ 0x904;

    reg {
        desc = "Scrub wait bound.";
        field {
            sw = rw; hw = r;
            desc = "Cycles a pending scrub access waits for a bank cycle that no master
                    requests before it takes one from the crossbar (0 counts as 1).";
        } cycles[15:0] = 16'd64;
    } SCRUB_WAIT @ 0x908;

    reg {
        desc = "Completed scrub sweeps.";
        field {
            sw = r; hw = w;
            desc = "Sweeps of every row of every bank completed since reset (wraps).";
        } count[31:0];
    } SCRUB_SWEEPS @ 0x90C;

    reg {
        desc = "Scrub write-backs.";
        field {
            sw = r; hw = w;
            desc = "Rows rewritten with corrected data since reset (scrubber and queued
                    repairs after corrected reads, wraps).";
        } count[31:0];
    } SCRUB_REPAIRS @ 0x910;

    // ------------------------------------------------------------------------------------
    // TCDM error injection
    // ------------------------------------------------------------------------------------
    reg {
        desc = "Bank of the next injection.";
        field {
            sw = rw; hw = r;
            desc = "Bank index (values at or above Cfg.TcdmBanks never match).";
        } bank[7:0] = 8'h0;
    } INJ_BANK @ 0xA00;

    reg word_inj_r {
        field {
            sw = rw; hw = r;
            desc = "Bits to flip, 1 flips.";
        } mask[31:0] = 32'h0;
    };
    word_inj_r INJ_DATA_LO @ 0xA04;
    INJ_DATA_LO->desc = "Data bits [31:0] to flip in the next write.";
    word_inj_r INJ_DATA_HI @ 0xA08;
    INJ_DATA_HI->desc = "Data bits [63:32] to flip in the next write.";

    reg {
        desc = "Check bits to flip in the next write.";
        field {
            sw = rw; hw = r;
            desc = "Check bits [7:0] to flip, 1 flips.";
        } mask[7:0] = 8'h0;
    } INJ_CHECK @ 0xA0C;

    reg {
        desc = "Injection control. Reads as zero.";
        field {
            sw = w; hw = r; singlepulse;
            desc = "Write 1: arm. The next master write to bank INJ_BANK stores its code
                    word XOR the INJ_* masks, then the injection disarms.";
        } arm[0:0] = 1'b0;
        field {
            sw = w; hw = r; singlepulse;
            desc = "Write 1: disarm without injecting.";
        } disarm[1:1] = 1'b0;
    } INJ_CTRL @ 0xA10;

    reg {
        desc = "Injection state.";
        field {
            sw = r; hw = w;
            desc = "Armed: no write to INJ_BANK has consumed the injection yet.";
        } armed[0:0];
    } INJ_STATUS @ 0xA14;
};
