/* Harness API between a test's host program and the test bench (or the stand-alone
 * model). The host program is compiled per test into a shared object, together with the
 * cluster driver (sw/) and the driver's DPI register-access back end (nj_ral_dpi.c), and
 * exports
 *
 *     int nj_host_main(const nj_host_env_t *env);
 *
 * which returns 0 on success. It runs in its own thread; every register access of the
 * driver goes through env->access, which blocks until the test bench has completed the
 * AXI transaction (simulation time advances only on the SystemVerilog side). */
#ifndef NJ_HOST_ENV_H
#define NJ_HOST_ENV_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Request kinds of the host mailbox. */
enum nj_host_kind {
  NJ_HOST_READ = 0,     /* read size bytes (4 or 8) at addr */
  NJ_HOST_WRITE = 1,    /* write size bytes at addr */
  NJ_HOST_WAIT_IRQ = 2, /* wait until an interrupt line in mask addr is high */
  NJ_HOST_DELAY = 3,    /* let addr SoC clock cycles pass */
  NJ_HOST_DONE = 4,     /* the host program returned wdata (0 pass) */
  NJ_HOST_QCH = 5,      /* Q-channel: addr 0 quiesce, 1 resume (2 auto-exit, 3 status, 4
                           QACTIVE level, 5 quiesce in the background after size SoC
                           cycles, 6 its outcome, 7 cycle of the last QREQn fall:
                           nj_qch_agent); wdata timeout in cluster cycles; read data:
                           cluster cycles to QACCEPTn or QDENY */
  NJ_HOST_WRITE_BURST = 6, /* INCR write of size 64-bit beats at addr (8-byte aligned, at
                              most 256 beats, not crossing 4 KiB); wdata points to the data;
                              size | NJ_HOST_BURST_ID(id): AWID id (else random) */
  NJ_HOST_RESET = 7,    /* assert the cluster's resets for addr SoC cycles, then release */
  NJ_HOST_EXT_IRQ = 8,  /* drive irq_ext_i to the hart mask addr */
  NJ_HOST_NOW = 9,      /* read data: cluster clock cycles since the start of simulation */
  NJ_HOST_DMI_READ = 10,  /* DMI read of register addr (nj_dmi_agent); read data: rsp data */
  NJ_HOST_DMI_WRITE = 11, /* DMI write of wdata to register addr */
  NJ_HOST_MODEL_GPR = 12, /* model debug following: addr = hart << 8 | reg, wdata value */
  NJ_HOST_MODEL_FPR = 13, /* the same for an FP register (64-bit value) */
  NJ_HOST_MODEL_PC = 14, /* model debug following: hart addr resumes at pc wdata (dpc) */
  NJ_HOST_DMI_SEQ = 15,  /* size (2, 3) DMI accesses back to back: byte i of addr = register
                            address (bits 6:0) and write (bit 7) of access i; write data
                            wdata[31:0] (first), wdata[63:32] (others); read data: the last */
  NJ_HOST_DMI_POST = 16, /* DMI write of wdata to register addr after size SoC cycles, in the
                            background (completes at once) */
  NJ_HOST_MODEL_CSR = 17, /* model debug following: addr = hart << 12 | csr, wdata value;
                             hart bit 4 set: compare wdata with the model's debug register */
  NJ_HOST_MODEL_HALT = 18, /* model debug following: hart addr halted (FREP abort); read
                              data: FP instructions the halt discarded */
  NJ_HOST_WRITE_AW_ONLY = 19, /* the AW of an INCR write of size 64-bit beats at addr, its W
                                 beats held: completes once AW is accepted; the write owes
                                 its W beats (NJ_HOST_WRITE_W_OWED); wdata
                                 NJ_HOST_AW_ID(id): AWID id (else random) */
  NJ_HOST_RTC_EDGES = 20, /* read data: rising edges of rtc_i since the start of simulation */
  NJ_HOST_DMI_POST_AR = 21, /* DMI write of wdata[31:0] to register wdata[38:32], size SoC
                               cycles after the narrow master's next AR handshake at addr, in
                               the background (completes at once) */
  NJ_HOST_AR_WATCH = 22, /* read data: cluster cycle of that AR handshake (addr 0), of the
                           write's completion (1), of the burst's last R beat (2); 0: not yet */
  NJ_HOST_MEM_QUERY = 23, /* SoC memory model size & 1 (NJ_MEM_NARROW, NJ_MEM_DMA): item
                             size >> 1 (NJ_MEM_Q_*) at byte address addr; read data */
  NJ_HOST_MEM_WAIT = 24,  /* waits for an AR (size bit 1 clear) or AW (set) handshake at byte
                             address addr in memory size & 1, at most wdata SoC cycles;
                             read data: its cycle (response 4 on the limit) */
  NJ_HOST_WRITE_W_OWED = 25, /* the size W beats the held write owes (wdata points to the
                                data, as NJ_HOST_WRITE_BURST), then its B: response BRESP,
                                read data SoC cycles from the last W beat to the B */
  NJ_HOST_READ_BURST_NDM = 26, /* INCR read of size 64-bit beats at addr, RREADY always 1;
                                  the bench writes dmcontrol.ndmreset = 1 once
                                  NJ_NDM_TRIGGER R beats are taken and 0 NJ_NDM_GAP SoC
                                  cycles after that write; wdata points to the block */
  NJ_HOST_READ_HOLD_NDM = 27, /* read of the 64-bit word at addr with RREADY low; the pulse
                                 above NJ_NDM_TRIGGER SoC cycles after RVALID rises; RREADY
                                 rises after the write of 0; wdata points to the block */
  NJ_HOST_RANDOM = 28,    /* read data: a number from the run's seeded random generator */
  NJ_HOST_NDM_SPAN = 29,  /* read data: host accesses presented before an ndmreset's reset
                             sequence began (its drain mode rising) and answered after */
  NJ_HOST_WRITE_RUN_NDM = 30, /* NJ_NDM_WRITES INCR writes of NJ_NDM_WRITE_BEATS 64-bit beats
                                 from addr on, back to back, IDs in turn from NJ_NDM_ID, their
                                 W beats or BREADY held (NJ_NDM_HOLD); once that channel (AW
                                 or W) has had no handshake for NJ_NDM_TRIGGER SoC cycles the
                                 bench writes dmcontrol.ndmreset = 1 and, NJ_NDM_GAP cluster
                                 cycles after that write, 0; then the rest is sent and every
                                 B taken (+host_bp_b); wdata points to the block */
  NJ_HOST_ARG = 31        /* read data: the first 8 characters of +host_arg=<text> (the
                             first in bits 7:0; 0 without it), a run option of the test */
};

/* ID fields of NJ_HOST_WRITE_BURST (in size) and NJ_HOST_WRITE_AW_ONLY (in wdata). */
#define NJ_HOST_BURST_ID(id) ((1u << 16) | (((unsigned)(id) & 0xfu) << 12))
#define NJ_HOST_AW_ID(id) ((1u << 8) | ((unsigned)(id) & 0xfu))

/* Block of NJ_HOST_READ_BURST_NDM, NJ_HOST_READ_HOLD_NDM and NJ_HOST_WRITE_RUN_NDM (below):
 * NJ_NDM_WORDS 64-bit words, the host's, at wdata. For the reads, in: NJ_NDM_ID (ARID),
 * NJ_NDM_TRIGGER, NJ_NDM_GAP. Out: R beats taken,
 * SLVERR beats, beats with RLAST wrong, the cluster cycles at which the writes of
 * ndmreset = 1 and 0 completed (0: not written) and of the last beat, the SoC cycles RVALID
 * was presented before its handshake (or its first withdrawal) and the withdrawals the
 * bench saw (held-ready read),
 * the cluster cycle RVALID rose, dmstatus.ndmresetpending read after the write of 0 and
 * before RREADY rose (held-ready read), and each beat's RDATA and RRESP. */
#define NJ_NDM_ID 0u
#define NJ_NDM_TRIGGER 1u
#define NJ_NDM_GAP 2u
#define NJ_NDM_BEATS 3u
#define NJ_NDM_SLVERR 4u
#define NJ_NDM_RLAST_BAD 5u
#define NJ_NDM_T_SET 6u
#define NJ_NDM_T_CLEAR 7u
#define NJ_NDM_T_LAST 8u
#define NJ_NDM_RVALID_WAIT 9u
#define NJ_NDM_WITHDRAWN 10u
#define NJ_NDM_T_RVALID 11u
#define NJ_NDM_PENDING_BEFORE 12u
#define NJ_NDM_DATA 16u
#define NJ_NDM_RESP 272u
/* The write run (NJ_HOST_WRITE_RUN_NDM). In: NJ_NDM_ID (first AWID), NJ_NDM_TRIGGER,
 * NJ_NDM_GAP (cluster cycles), the writes and beats of each (writes times beats at most 256,
 * no write across 4 KiB), the held channel, and beat i's data at NJ_NDM_DATA + i (write k
 * beat j at i = k * beats + j, address addr + 8 i). Out: NJ_NDM_T_SET, NJ_NDM_T_CLEAR, the
 * AW and W handshakes before the write of ndmreset = 1, the host bridge's SoC face when
 * drain mode rose (bits 2:0 AW, W, AR valid without ready in the cycle before; bit 8: drain
 * mode rose after the write), the cluster cycle of the dmstatus poll (every 5 SoC cycles
 * from the write of 0) that saw ndmresetpending 0 (0: none), the B responses taken, the
 * SLVERR ones (NJ_NDM_SLVERR) and write k's BRESP at NJ_NDM_RESP + k (NJ_HOST_TIMEOUT: no B). */
#define NJ_NDM_WRITES 528u
#define NJ_NDM_WRITE_BEATS 529u
#define NJ_NDM_HOLD 530u
#define NJ_NDM_AW_BEFORE 531u
#define NJ_NDM_W_BEFORE 532u
#define NJ_NDM_FACE 533u
#define NJ_NDM_T_RELEASE 534u
#define NJ_NDM_B_TAKEN 535u
#define NJ_NDM_WORDS 536u
#define NJ_NDM_HOLD_W 0u /* W beats held: AWs only, until the write of ndmreset = 0 */
#define NJ_NDM_HOLD_B 1u /* BREADY held low until the write of ndmreset = 0 */
#define NJ_NDM_FACE_AW 0x1u
#define NJ_NDM_FACE_W 0x2u
#define NJ_NDM_FACE_AR 0x4u
#define NJ_NDM_FACE_ROSE 0x100u

/* SoC memory models (the test bench's) and the items of NJ_HOST_MEM_QUERY. Cycles are the
 * memory's SoC cycles; NJ_MEM_NO_CYCLE: none yet, or still unanswered. The mark is the last
 * ndmreset (the cluster's SoC-side system reset asserting without a bench reset request). */
#define NJ_MEM_NARROW 0u
#define NJ_MEM_DMA 1u
#define NJ_MEM_NO_CYCLE UINT64_MAX
#define NJ_MEM_Q_AR_CYCLE 0u        /* last AR handshake at addr */
#define NJ_MEM_Q_R_CYCLE 1u         /* last R beat of that AR's burst */
#define NJ_MEM_Q_AW_CYCLE 2u        /* last AW handshake at addr */
#define NJ_MEM_Q_B_CYCLE 3u         /* B of that AW's burst */
#define NJ_MEM_Q_NOW 4u             /* the memory's present cycle */
#define NJ_MEM_Q_OPEN 5u            /* ARs without their last R plus AWs without their B */
#define NJ_MEM_Q_W_STRB_SINCE_MARK 6u /* W beats with a WSTRB bit set since the mark */
#define NJ_MEM_Q_W_ZERO_SINCE_MARK 7u /* W beats with WSTRB 0 since the mark */
#define NJ_MEM_Q_WORD 8u            /* the memory's 32-bit word at addr */
#define NJ_MEM_Q_MARK_CYCLE 9u      /* cycle of the mark */
#define NJ_MEM_Q_MARK_RD_OPEN 10u   /* ARs without their last R at the mark */
#define NJ_MEM_Q_MARK_WR_OPEN 11u   /* AWs without their B at the mark */
#define NJ_MEM_Q_MARK_W_OWED 12u    /* AWs whose W burst was incomplete at the mark */
#define NJ_MEM_Q_MARK_W_WAITING 13u /* 1: a W beat was presented and not accepted at the mark */

/* AXI responses. */
enum nj_host_resp {
  NJ_HOST_OKAY = 0,
  NJ_HOST_SLVERR = 2,
  NJ_HOST_DECERR = 3,
  NJ_HOST_TIMEOUT = 4,
  NJ_HOST_QCH_DENIED = 5 /* the cluster denied a Q-channel quiesce request */
};

/* Interrupt line mask bits for NJ_HOST_WAIT_IRQ. */
#define NJ_HOST_IRQ_EOC 0x1u
#define NJ_HOST_IRQ_DMA 0x2u
#define NJ_HOST_IRQ_ERR 0x4u

typedef struct nj_host_env {
  unsigned cfg_sel;          /* 0 edge_main, 1 sensor_node */
  uint32_t cluster_base;     /* Cfg.ClusterBase */
  const uint8_t *image;      /* kernel image, loaded at cluster_base */
  uint32_t image_len;
  const char *test_dir;      /* build folder of the test (generated files) */
  /* One register or memory access; returns read data, *resp the AXI response. */
  uint64_t (*access)(int kind, uint32_t addr, unsigned size, uint64_t wdata, unsigned *resp);
  /* The model's memory: 0 and *data on success, -1 when no model runs. */
  int (*ref_read)(uint32_t addr, unsigned size, uint64_t *data);
  /* Prints "PERF <name> = <value> <unit>". */
  void (*perf)(const char *name, double value, const char *unit);
  /* Records a failure reason (the test fails even if nj_host_main returns 0). */
  void (*fail)(const char *reason);
} nj_host_env_t;

int nj_host_main(const nj_host_env_t *env);

/* Set by nj_ral_dpi.c when nj_host_main starts: the register-access back end's link. */
extern const nj_host_env_t *nj_host_env;

#ifdef __cplusplus
}
#endif

#endif
