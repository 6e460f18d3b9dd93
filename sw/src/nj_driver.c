/*
 * nj_driver.c: host driver of the Nightjar-CC cluster (see nj_driver.h).
 *
 * Register offsets come from the PeakRDL-generated header: the position of a register in
 * nj_ctrl_regs_t is its offset inside the control window.
 */
#include "nj_driver.h"

#include <stdlib.h>
#include <string.h>

#include "nj_ctrl_regs.h"
#include "nj_driver_internal.h"

#define NJ_REG(member) (NJ_CTRL_OFFSET + (uint32_t)offsetof(nj_ctrl_regs_t, member))
#define NJ_PERF_CORE_STRIDE (NJ_REG(PERF_CORE[1]) - NJ_REG(PERF_CORE[0]))
#define NJ_VERSION_MAJOR 1u

struct nj {
    nj_ral_t ral;
    nj_ral_mmio_ctx_t mmio; /* used when the handle was opened with nj_open() */
    uint32_t num_harts;
    uint32_t tcdm_bytes;
};

const nj_ral_t *nj_handle_ral(const nj_t *c)
{
    return &c->ral;
}

/* Little-endian 32-bit word at p (the image format's byte order on any host). */
static uint32_t get_le32(const uint8_t *p)
{
    return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) |
           ((uint32_t)p[3] << 24);
}

static int ral_valid(const nj_ral_t *ral)
{
    return ral != NULL && ral->read32 != NULL && ral->write32 != NULL &&
           ral->read_block != NULL && ral->write_block != NULL && ral->wait_irq != NULL &&
           ral->write_burst != NULL;
}

/* [offset, offset + len) inside the window; len 0 is allowed. */
static int window_range_ok(uint32_t offset, size_t len)
{
    return offset < NJ_WINDOW_BYTES && len <= (size_t)(NJ_WINDOW_BYTES - offset);
}

static int tcdm_range_ok(const nj_t *c, uint64_t offset, uint64_t len)
{
    return offset <= c->tcdm_bytes && len <= (uint64_t)c->tcdm_bytes - offset;
}

static nj_status_t reg_read(nj_t *c, uint32_t offset, uint32_t *value)
{
    return c->ral.read32(c->ral.ctx, offset, value);
}

static nj_status_t reg_write(nj_t *c, uint32_t offset, uint32_t value)
{
    return c->ral.write32(c->ral.ctx, offset, value);
}

static nj_status_t reg_read64(nj_t *c, uint32_t offset, uint64_t *value)
{
    uint32_t lo = 0;
    uint32_t hi = 0;
    nj_status_t st = reg_read(c, offset, &lo);
    if (st == NJ_OK) {
        st = reg_read(c, offset + 4u, &hi);
    }
    *value = ((uint64_t)hi << 32) | lo;
    return st;
}

/* Reads the identification registers into a new handle's fields. */
static nj_status_t identify(nj_t *c)
{
    uint32_t version = 0;
    nj_status_t st = reg_read(c, NJ_REG(VERSION), &version);
    if (st != NJ_OK) {
        return st;
    }
    if (((version & NJ_CTRL_REGS__VERSION__MAJOR_bm) >> NJ_CTRL_REGS__VERSION__MAJOR_bp) !=
        NJ_VERSION_MAJOR) {
        return NJ_ERR_VERSION;
    }
    st = reg_read(c, NJ_REG(NUM_HARTS), &c->num_harts);
    if (st == NJ_OK) {
        st = reg_read(c, NJ_REG(TCDM_BYTES), &c->tcdm_bytes);
    }
    if (st == NJ_OK && (c->num_harts == 0 || c->num_harts > NJ_MAX_HARTS)) {
        st = NJ_ERR_VERSION;
    }
    return st;
}

nj_t *nj_open_ral(const nj_ral_t *ral, nj_status_t *status)
{
    nj_status_t st = NJ_OK;
    nj_t *c = NULL;
    if (!ral_valid(ral)) {
        st = NJ_ERR_ARG;
    } else {
        c = calloc(1, sizeof(*c));
        if (c == NULL) {
            st = NJ_ERR_ARG;
        } else {
            c->ral = *ral;
            st = identify(c);
            if (st != NJ_OK) {
                free(c);
                c = NULL;
            }
        }
    }
    if (status != NULL) {
        *status = st;
    }
    return c;
}

nj_t *nj_open(uintptr_t base)
{
    nj_t *c = calloc(1, sizeof(*c));
    if (c == NULL) {
        return NULL;
    }
    if (nj_ral_mmio_init(&c->ral, &c->mmio, base) != NJ_OK || identify(c) != NJ_OK) {
        free(c);
        return NULL;
    }
    return c;
}

void nj_close(nj_t *c)
{
    free(c);
}

uint32_t nj_num_harts(const nj_t *c)
{
    return c != NULL ? c->num_harts : 0u;
}

uint32_t nj_tcdm_bytes(const nj_t *c)
{
    return c != NULL ? c->tcdm_bytes : 0u;
}

nj_status_t nj_load_at(nj_t *c, uint32_t tcdm_offset, const void *data, size_t len)
{
    if (c == NULL || (data == NULL && len != 0)) {
        return NJ_ERR_ARG;
    }
    if (!tcdm_range_ok(c, tcdm_offset, len)) {
        return NJ_ERR_IMAGE_RANGE;
    }
    if (len == 0) {
        return NJ_OK;
    }
    return c->ral.write_block(c->ral.ctx, NJ_TCDM_OFFSET + tcdm_offset, data, len);
}

/* Writes TCDM contents with the back end's bursts: the 8-byte aligned middle of the range
 * as one write_burst call (the back end splits it into bursts), an unaligned head or tail
 * with write_block. */
static nj_status_t write_tcdm(nj_t *c, uint32_t offset, const uint8_t *src, size_t len)
{
    uint32_t head = (uint32_t)((8u - (offset & 7u)) & 7u);
    size_t mid;
    nj_status_t st = NJ_OK;
    if (head > len) {
        head = (uint32_t)len;
    }
    if (head != 0) {
        st = c->ral.write_block(c->ral.ctx, offset, src, head);
    }
    mid = (len - head) & ~(size_t)7u;
    if (st == NJ_OK && mid != 0) {
        st = c->ral.write_burst(c->ral.ctx, offset + head, src + head, mid);
    }
    if (st == NJ_OK && len - head - mid != 0) {
        st = c->ral.write_block(c->ral.ctx, offset + head + (uint32_t)mid, src + head + mid,
                                len - head - mid);
    }
    return st;
}

/* Walks the image's sections; with `write` 0 it only checks them. */
static nj_status_t image_walk(nj_t *c, const uint8_t *img, size_t len, int write)
{
    uint32_t count;
    size_t pos = 8;
    if (len < 8 || get_le32(img) != NJ_IMAGE_MAGIC) {
        return NJ_ERR_ARG;
    }
    count = get_le32(img + 4);
    for (uint32_t s = 0; s < count; s++) {
        uint32_t offset;
        uint32_t length;
        size_t padded;
        if (len - pos < 8) {
            return NJ_ERR_ARG;
        }
        offset = get_le32(img + pos);
        length = get_le32(img + pos + 4);
        pos += 8;
        padded = ((size_t)length + 3u) & ~(size_t)3u;
        if (padded < length || len - pos < padded) {
            return NJ_ERR_ARG;
        }
        if (!tcdm_range_ok(c, offset, length)) {
            return NJ_ERR_IMAGE_RANGE;
        }
        if (write && length != 0) {
            nj_status_t st = write_tcdm(c, NJ_TCDM_OFFSET + offset, img + pos, length);
            if (st != NJ_OK) {
                return st;
            }
        }
        pos += padded;
    }
    return NJ_OK;
}

nj_status_t nj_load(nj_t *c, const void *img, size_t len)
{
    nj_status_t st;
    if (c == NULL || img == NULL) {
        return NJ_ERR_ARG;
    }
    st = image_walk(c, img, len, 0);
    if (st == NJ_OK) {
        st = image_walk(c, img, len, 1);
    }
    return st;
}

nj_status_t nj_wake(nj_t *c, uint32_t mask)
{
    if (c == NULL) {
        return NJ_ERR_ARG;
    }
    if (mask == 0) {
        return NJ_ERR_EMPTY_MASK;
    }
    if ((mask >> c->num_harts) != 0) {
        return NJ_ERR_NO_SUCH_HART;
    }
    return reg_write(c, NJ_REG(WAKE), mask);
}

nj_status_t nj_set_boot_addr(nj_t *c, uint32_t addr)
{
    if (c == NULL || (addr & 3u) != 0) {
        return NJ_ERR_ARG;
    }
    return reg_write(c, NJ_REG(BOOT_ADDR), addr);
}

nj_status_t nj_wait_irq(nj_t *c, nj_irq_t irq, uint64_t timeout)
{
    uint32_t enable = 0;
    uint32_t bit;
    nj_status_t st;
    if (c == NULL || (unsigned)irq >= NJ_NUM_IRQS) {
        return NJ_ERR_ARG;
    }
    bit = 1u << (unsigned)irq;
    st = reg_read(c, NJ_REG(IRQ_ENABLE), &enable);
    if (st == NJ_OK && (enable & bit) == 0) {
        st = reg_write(c, NJ_REG(IRQ_ENABLE), enable | bit);
    }
    if (st == NJ_OK) {
        st = c->ral.wait_irq(c->ral.ctx, irq, timeout);
    }
    if (st == NJ_OK) {
        st = reg_write(c, NJ_REG(IRQ_CLEAR), bit);
    }
    return st;
}

nj_status_t nj_eoc_read(nj_t *c, uint32_t hart, uint32_t *done, uint32_t *code)
{
    uint32_t value = 0;
    nj_status_t st;
    if (c == NULL || done == NULL || code == NULL) {
        return NJ_ERR_ARG;
    }
    if (hart >= c->num_harts) {
        return NJ_ERR_NO_SUCH_HART;
    }
    st = reg_read(c, NJ_REG(EOC[0]) + 4u * hart, &value);
    *done = (value & NJ_CTRL_REGS__EOCX__DONE_bm) >> NJ_CTRL_REGS__EOCX__DONE_bp;
    *code = (value & NJ_CTRL_REGS__EOCX__CODE_bm) >> NJ_CTRL_REGS__EOCX__CODE_bp;
    return st;
}

/* Writes PERF_CTRL with `pulse` (clear or snapshot bits) and the current enable bit. */
static nj_status_t perf_ctrl_pulse(nj_t *c, uint32_t pulse)
{
    uint32_t ctrl = 0;
    nj_status_t st = reg_read(c, NJ_REG(PERF_CTRL), &ctrl);
    if (st == NJ_OK) {
        st = reg_write(c, NJ_REG(PERF_CTRL), (ctrl & NJ_CTRL_REGS__PERF_CTRL__ENABLE_bm) | pulse);
    }
    return st;
}

nj_status_t nj_perf_read(nj_t *c, nj_perf_t *p)
{
    nj_status_t st;
    if (c == NULL || p == NULL) {
        return NJ_ERR_ARG;
    }
    memset(p, 0, sizeof(*p));
    p->num_harts = c->num_harts;
    st = perf_ctrl_pulse(c, NJ_CTRL_REGS__PERF_CTRL__SNAPSHOT_bm);
    for (uint32_t h = 0; h < c->num_harts && st == NJ_OK; h++) {
        uint32_t base = h * NJ_PERF_CORE_STRIDE;
        st = reg_read64(c, base + NJ_REG(PERF_CORE[0].CYCLES), &p->core[h].cycles);
        if (st == NJ_OK) {
            st = reg_read64(c, base + NJ_REG(PERF_CORE[0].INSTRET), &p->core[h].instret);
        }
        if (st == NJ_OK) {
            st = reg_read64(c, base + NJ_REG(PERF_CORE[0].FPU_BUSY), &p->core[h].fpu_busy);
        }
        if (st == NJ_OK) {
            st = reg_read64(c, base + NJ_REG(PERF_CORE[0].STREAM_STALL),
                            &p->core[h].stream_stall);
        }
        if (st == NJ_OK) {
            st = reg_read64(c, base + NJ_REG(PERF_CORE[0].BANK_CONFLICT),
                            &p->core[h].bank_conflict);
        }
        if (st == NJ_OK) {
            st = reg_read64(c, base + NJ_REG(PERF_CORE[0].L0_MISS), &p->core[h].l0_miss);
        }
        if (st == NJ_OK) {
            st = reg_read64(c, base + NJ_REG(PERF_CORE[0].OFFLOAD_STALL),
                            &p->core[h].offload_stall);
        }
        if (st == NJ_OK) {
            st = reg_read64(c, base + NJ_REG(PERF_CORE[0].GATED), &p->core[h].gated);
        }
    }
    if (st == NJ_OK) {
        st = reg_read64(c, NJ_REG(PERF_CLUSTER.DMA_RD_BEATS), &p->dma_rd_beats);
    }
    if (st == NJ_OK) {
        st = reg_read64(c, NJ_REG(PERF_CLUSTER.DMA_WR_BEATS), &p->dma_wr_beats);
    }
    if (st == NJ_OK) {
        st = reg_read64(c, NJ_REG(PERF_CLUSTER.DMA_BUSY), &p->dma_busy);
    }
    if (st == NJ_OK) {
        st = reg_read64(c, NJ_REG(PERF_CLUSTER.ECC_CORR), &p->ecc_corr);
    }
    if (st == NJ_OK) {
        st = reg_read64(c, NJ_REG(PERF_CLUSTER.ECC_UNCORR), &p->ecc_uncorr);
    }
    if (st == NJ_OK) {
        st = reg_read64(c, NJ_REG(PERF_CLUSTER.QCH_DENY), &p->qch_deny);
    }
    if (st == NJ_OK) {
        st = reg_read64(c, NJ_REG(PERF_CLUSTER.L1_MISS), &p->l1_miss);
    }
    return st;
}

nj_status_t nj_perf_clear(nj_t *c)
{
    if (c == NULL) {
        return NJ_ERR_ARG;
    }
    return perf_ctrl_pulse(c, NJ_CTRL_REGS__PERF_CTRL__CLEAR_bm);
}

nj_status_t nj_read32(nj_t *c, uint32_t offset, uint32_t *value)
{
    if (c == NULL || value == NULL || (offset & 3u) != 0 || !window_range_ok(offset, 4)) {
        return NJ_ERR_ARG;
    }
    return reg_read(c, offset, value);
}

nj_status_t nj_write32(nj_t *c, uint32_t offset, uint32_t value)
{
    if (c == NULL || (offset & 3u) != 0 || !window_range_ok(offset, 4)) {
        return NJ_ERR_ARG;
    }
    return reg_write(c, offset, value);
}

nj_status_t nj_read_block(nj_t *c, uint32_t offset, void *dst, size_t len)
{
    if (c == NULL || (dst == NULL && len != 0) || !window_range_ok(offset, len)) {
        return NJ_ERR_ARG;
    }
    if (len == 0) {
        return NJ_OK;
    }
    return c->ral.read_block(c->ral.ctx, offset, dst, len);
}

nj_status_t nj_write_block(nj_t *c, uint32_t offset, const void *src, size_t len)
{
    if (c == NULL || (src == NULL && len != 0) || !window_range_ok(offset, len)) {
        return NJ_ERR_ARG;
    }
    if (len == 0) {
        return NJ_OK;
    }
    return c->ral.write_block(c->ral.ctx, offset, src, len);
}

const char *nj_strerror(nj_status_t status)
{
    switch (status) {
    case NJ_OK:
        return "success";
    case NJ_ERR_ARG:
        return "bad argument";
    case NJ_ERR_IMAGE_RANGE:
        return "image outside TCDM";
    case NJ_ERR_EMPTY_MASK:
        return "empty hart mask";
    case NJ_ERR_NO_SUCH_HART:
        return "hart mask names a hart that does not exist";
    case NJ_ERR_TIMEOUT:
        return "wait timed out";
    case NJ_ERR_NOT_SUPPORTED:
        return "not supported by this cluster";
    case NJ_ERR_BUS:
        return "bus error response";
    case NJ_ERR_VERSION:
        return "unknown control block version";
    case NJ_ERR_BUSY:
        return "cluster busy: quiesce denied";
    default:
        return "unknown status";
    }
}
