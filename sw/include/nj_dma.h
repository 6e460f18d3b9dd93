/*
 * nj_dma.h: host driver calls of the Nightjar-CC DMA engine (DMA chapter of the
 * documentation). The host uses staging set 8 of the DMA window.
 *
 *   nj_dma_desc_t d;
 *   nj_dma_desc_1d(&d, dst, src, len);       // or fill reps and strides for 2-D / 3-D
 *   uint32_t id;
 *   nj_status_t st = nj_dma_copy(c, &d, &id); // launch; refusals return NJ_ERR_DMA_*
 *   if (st == NJ_OK) st = nj_dma_wait(c, id, 100000);
 *
 * Addresses are 32-bit byte addresses as the DMA sees them: exactly one side inside the
 * cluster window (the TCDM side), the other outside (the DMA's AXI port). Every function
 * returns NJ_OK, a status of nj_ral.h, or one of the NJ_ERR_DMA_* codes below; argument
 * checks (NJ_ERR_ARG) come before any bus access.
 */
#ifndef NJ_DMA_H
#define NJ_DMA_H

#include <stdint.h>

#include "nj_driver.h"

#ifdef __cplusplus
extern "C" {
#endif

/* DMA status codes, an extension of nj_status_t: NJ_ERR_DMA_BASE - cause for the causes of
 * the DMA chapter (1 to 10), and two of the driver's own. */
#define NJ_ERR_DMA_BASE (-20)
#define NJ_ERR_DMA_ZERO_LENGTH ((nj_status_t)(NJ_ERR_DMA_BASE - 1)) /* LEN, REPS1 or REPS2 0 */
#define NJ_ERR_DMA_TCDM_START ((nj_status_t)(NJ_ERR_DMA_BASE - 2)) /* TCDM side starts beyond TCDM */
#define NJ_ERR_DMA_SIDES ((nj_status_t)(NJ_ERR_DMA_BASE - 3))      /* both or no side in TCDM */
#define NJ_ERR_DMA_REGION ((nj_status_t)(NJ_ERR_DMA_BASE - 4))     /* a row leaves its region */
#define NJ_ERR_DMA_RD_SLVERR ((nj_status_t)(NJ_ERR_DMA_BASE - 5))  /* SLVERR on R */
#define NJ_ERR_DMA_RD_DECERR ((nj_status_t)(NJ_ERR_DMA_BASE - 6))  /* DECERR on R */
#define NJ_ERR_DMA_WR_SLVERR ((nj_status_t)(NJ_ERR_DMA_BASE - 7))  /* SLVERR on B */
#define NJ_ERR_DMA_WR_DECERR ((nj_status_t)(NJ_ERR_DMA_BASE - 8))  /* DECERR on B */
#define NJ_ERR_DMA_ECC ((nj_status_t)(NJ_ERR_DMA_BASE - 9))        /* uncorrectable TCDM word */
#define NJ_ERR_DMA_ABORTED ((nj_status_t)(NJ_ERR_DMA_BASE - 10))   /* aborted by software */
#define NJ_ERR_DMA_STALE ((nj_status_t)(NJ_ERR_DMA_BASE - 16))  /* ID completed, status entry reused */
#define NJ_ERR_DMA_NOT_LAUNCHED ((nj_status_t)(NJ_ERR_DMA_BASE - 17)) /* ID not launched yet */

/* The host's staging set and the number of XFER_STATUS entries. */
#define NJ_DMA_HOST_SET 8u
#define NJ_DMA_STATUS_ENTRIES 16u

/* One descriptor: reps2 planes of reps1 rows of len bytes; row (i, j) starts at
 * src + j*src_stride2 + i*src_stride1 and dst + j*dst_stride2 + i*dst_stride1. */
typedef struct {
    uint32_t src;
    uint32_t dst;
    uint32_t len;
    uint32_t reps1; /* 1 to 65535 (0 is refused by the DMA) */
    int32_t src_stride1;
    int32_t dst_stride1;
    uint32_t reps2; /* 1 to 65535 */
    int32_t src_stride2;
    int32_t dst_stride2;
} nj_dma_desc_t;

/* Transfer states of XFER_STATUS. */
typedef enum {
    NJ_DMA_LAUNCHED = 1, /* queued or running */
    NJ_DMA_DONE = 2,
    NJ_DMA_FAILED = 3
} nj_dma_state_t;

/* State of one transfer (nj_dma_status). */
typedef struct {
    nj_dma_state_t state;
    uint32_t cause;   /* 0, or 5 to 10 when failed */
    uint32_t count;   /* STATUS.count: transfers launched and not completed */
    uint32_t done_id; /* DONE_ID */
} nj_dma_xfer_t;

/* Fills `d` for a 1-D copy of len bytes. */
void nj_dma_desc_1d(nj_dma_desc_t *d, uint32_t dst, uint32_t src, uint32_t len);

/* Writes the host staging set and launches it (a read of LAUNCH, which waits while the
 * queue is full). NJ_OK and *id (0 to 0xFFFF) when accepted; NJ_ERR_DMA_ZERO_LENGTH,
 * _TCDM_START, _SIDES or _REGION when the DMA refused the descriptor (nothing runs);
 * NJ_ERR_ARG for NULL pointers or reps above 65535. */
nj_status_t nj_dma_copy(nj_t *c, const nj_dma_desc_t *d, uint32_t *id);

/* Reads the state of transfer `id` (XFER_STATUS, STATUS, DONE_ID). NJ_OK with the state;
 * NJ_ERR_DMA_STALE when the entry already describes a later transfer (`id` has completed,
 * its result is no longer held); NJ_ERR_DMA_NOT_LAUNCHED when `id` is not launched. */
nj_status_t nj_dma_status(nj_t *c, uint32_t id, nj_dma_xfer_t *x);

/* Polls until transfer `id` completes: NJ_OK when done, NJ_ERR_DMA_<cause> when it failed,
 * NJ_ERR_TIMEOUT after `timeout` polls (NJ_WAIT_FOREVER: no limit; 0: one poll). */
nj_status_t nj_dma_wait(nj_t *c, uint32_t id, uint64_t timeout);

/* Waits for the host DMA interrupt (IRQ_STATUS.dma, see nj_wait_irq) and then for `id`. */
nj_status_t nj_dma_wait_irq(nj_t *c, uint32_t id, uint64_t timeout);

/* Writes ABORT: a queued transfer never starts, a running one drains and fails with
 * NJ_ERR_DMA_ABORTED; any other ID is ignored by the DMA. */
nj_status_t nj_dma_abort(nj_t *c, uint32_t id);

/* Status code of a DMA cause (0 gives NJ_OK). */
nj_status_t nj_dma_cause_status(uint32_t cause);

/* Short English text of a status code, the DMA codes included. */
const char *nj_dma_strerror(nj_status_t status);

#ifdef __cplusplus
}
#endif

#endif /* NJ_DMA_H */
