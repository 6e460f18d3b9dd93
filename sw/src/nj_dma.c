/*
 * nj_dma.c: host driver calls of the DMA engine. Register offsets come from the generated
 * nj_dma_regs.h (layout structs), relative to the DMA window at NJ_DMA_OFFSET.
 */
#include "nj_dma.h"

#include <stddef.h>

#include "nj_dma_regs.h"

#define DMA_REG(field) (NJ_DMA_OFFSET + (uint32_t)offsetof(nj_dma_regs_t, field))
#define DMA_SET_REG(set, field)                                                            \
    (NJ_DMA_OFFSET + (uint32_t)offsetof(nj_dma_regs_t, STAGE) +                            \
     (uint32_t)(set) * (uint32_t)sizeof(nj_dma_regs__STAGEx__stride40_t) +                 \
     (uint32_t)offsetof(nj_dma_regs__STAGEx__stride40_t, field))
#define DMA_ERROR_ID 0x80000000u
#define DMA_SEQ_MASK 0xffffu

void nj_dma_desc_1d(nj_dma_desc_t *d, uint32_t dst, uint32_t src, uint32_t len)
{
    if (d == NULL) {
        return;
    }
    d->src = src;
    d->dst = dst;
    d->len = len;
    d->reps1 = 1;
    d->src_stride1 = 0;
    d->dst_stride1 = 0;
    d->reps2 = 1;
    d->src_stride2 = 0;
    d->dst_stride2 = 0;
}

nj_status_t nj_dma_cause_status(uint32_t cause)
{
    if (cause == 0) {
        return NJ_OK;
    }
    return (nj_status_t)(NJ_ERR_DMA_BASE - (int)cause);
}

nj_status_t nj_dma_copy(nj_t *c, const nj_dma_desc_t *d, uint32_t *id)
{
    const uint32_t s = NJ_DMA_HOST_SET;
    nj_status_t st;
    uint32_t v = 0;
    if (c == NULL || d == NULL || id == NULL || d->reps1 > 0xffffu || d->reps2 > 0xffffu) {
        return NJ_ERR_ARG;
    }
    st = nj_write32(c, DMA_SET_REG(s, SRC), d->src);
    if (st == NJ_OK) st = nj_write32(c, DMA_SET_REG(s, DST), d->dst);
    if (st == NJ_OK) st = nj_write32(c, DMA_SET_REG(s, LEN), d->len);
    if (st == NJ_OK) st = nj_write32(c, DMA_SET_REG(s, REPS1), d->reps1);
    if (st == NJ_OK) st = nj_write32(c, DMA_SET_REG(s, SRC_STRIDE1), (uint32_t)d->src_stride1);
    if (st == NJ_OK) st = nj_write32(c, DMA_SET_REG(s, DST_STRIDE1), (uint32_t)d->dst_stride1);
    if (st == NJ_OK) st = nj_write32(c, DMA_SET_REG(s, REPS2), d->reps2);
    if (st == NJ_OK) st = nj_write32(c, DMA_SET_REG(s, SRC_STRIDE2), (uint32_t)d->src_stride2);
    if (st == NJ_OK) st = nj_write32(c, DMA_SET_REG(s, DST_STRIDE2), (uint32_t)d->dst_stride2);
    if (st == NJ_OK) st = nj_read32(c, DMA_SET_REG(s, LAUNCH), &v);
    if (st != NJ_OK) {
        return st;
    }
    if (v & DMA_ERROR_ID) {
        return nj_dma_cause_status((v >> 24) & 0x7fu);
    }
    *id = v & DMA_SEQ_MASK;
    return NJ_OK;
}

nj_status_t nj_dma_status(nj_t *c, uint32_t id, nj_dma_xfer_t *x)
{
    uint32_t entry = 0;
    uint32_t status = 0;
    uint32_t done = 0;
    uint32_t next = 0;
    uint32_t seq;
    nj_status_t st;
    if (c == NULL || x == NULL || id > DMA_SEQ_MASK) {
        return NJ_ERR_ARG;
    }
    st = nj_read32(c, DMA_REG(XFER_STATUS) + 4u * (id % NJ_DMA_STATUS_ENTRIES), &entry);
    if (st == NJ_OK) st = nj_read32(c, DMA_REG(STATUS), &status);
    if (st == NJ_OK) st = nj_read32(c, DMA_REG(DONE_ID), &done);
    if (st == NJ_OK) st = nj_read32(c, DMA_REG(NEXT_ID), &next);
    if (st != NJ_OK) {
        return st;
    }
    x->count = status & NJ_DMA_REGS__STATUS__COUNT_bm;
    x->done_id = done & DMA_SEQ_MASK;
    x->cause = (entry & NJ_DMA_REGS__XFER_STATUSX__CAUSE_bm) >> NJ_DMA_REGS__XFER_STATUSX__CAUSE_bp;
    x->state = (nj_dma_state_t)((entry & NJ_DMA_REGS__XFER_STATUSX__STATE_bm) >>
                                NJ_DMA_REGS__XFER_STATUSX__STATE_bp);
    seq = entry & NJ_DMA_REGS__XFER_STATUSX__SEQ_bm;
    /* Launched IDs are those before NEXT_ID (modulo 2^16, within half the range). */
    if (((next - 1u - id) & DMA_SEQ_MASK) >= 0x8000u) {
        return NJ_ERR_DMA_NOT_LAUNCHED;
    }
    if (seq != id || x->state == 0) {
        return NJ_ERR_DMA_STALE;
    }
    return NJ_OK;
}

nj_status_t nj_dma_wait(nj_t *c, uint32_t id, uint64_t timeout)
{
    uint64_t n = 0;
    nj_dma_xfer_t x;
    if (c == NULL || id > DMA_SEQ_MASK) {
        return NJ_ERR_ARG;
    }
    for (;;) {
        nj_status_t st = nj_dma_status(c, id, &x);
        if (st != NJ_OK) {
            return st;
        }
        if (x.state == NJ_DMA_DONE) {
            return NJ_OK;
        }
        if (x.state == NJ_DMA_FAILED) {
            return nj_dma_cause_status(x.cause);
        }
        if (timeout != NJ_WAIT_FOREVER && n >= timeout) {
            return NJ_ERR_TIMEOUT;
        }
        n++;
    }
}

nj_status_t nj_dma_wait_irq(nj_t *c, uint32_t id, uint64_t timeout)
{
    nj_status_t st = nj_wait_irq(c, NJ_IRQ_DMA, timeout);
    if (st != NJ_OK) {
        return st;
    }
    return nj_dma_wait(c, id, timeout);
}

nj_status_t nj_dma_abort(nj_t *c, uint32_t id)
{
    if (c == NULL || id > DMA_SEQ_MASK) {
        return NJ_ERR_ARG;
    }
    return nj_write32(c, DMA_REG(ABORT), id);
}

const char *nj_dma_strerror(nj_status_t status)
{
    switch ((int)status) {
    case (int)NJ_ERR_DMA_ZERO_LENGTH:
        return "DMA descriptor refused: zero length or repetition count";
    case (int)NJ_ERR_DMA_TCDM_START:
        return "DMA descriptor refused: TCDM side starts outside the TCDM";
    case (int)NJ_ERR_DMA_SIDES:
        return "DMA descriptor refused: both or neither side in the cluster";
    case (int)NJ_ERR_DMA_REGION:
        return "DMA descriptor refused: a row leaves its region";
    case (int)NJ_ERR_DMA_RD_SLVERR:
        return "DMA transfer failed: SLVERR on a read";
    case (int)NJ_ERR_DMA_RD_DECERR:
        return "DMA transfer failed: DECERR on a read";
    case (int)NJ_ERR_DMA_WR_SLVERR:
        return "DMA transfer failed: SLVERR on a write";
    case (int)NJ_ERR_DMA_WR_DECERR:
        return "DMA transfer failed: DECERR on a write";
    case (int)NJ_ERR_DMA_ECC:
        return "DMA transfer failed: uncorrectable TCDM word";
    case (int)NJ_ERR_DMA_ABORTED:
        return "DMA transfer aborted by software";
    case (int)NJ_ERR_DMA_STALE:
        return "DMA transfer completed, its status entry was reused";
    case (int)NJ_ERR_DMA_NOT_LAUNCHED:
        return "DMA transfer ID not launched";
    default:
        return nj_strerror(status);
    }
}
