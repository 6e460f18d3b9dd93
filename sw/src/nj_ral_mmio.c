/*
 * nj_ral_mmio.c: memory-mapped back end of the register-access layer (see nj_ral.h).
 *
 * Registers are accessed through volatile 32-bit pointers at the cluster base address plus
 * the offset; blocks with 32-bit accesses where offset and length allow and byte accesses for
 * the rest; interrupts by polling IRQ_STATUS, one read per timeout step. A bus error is not
 * visible to a memory-mapped access on most SoCs, so these functions return NJ_OK. The
 * Q-channel belongs to the SoC's power controller: qchannel calls the hook the SoC installed
 * with nj_ral_mmio_set_qchannel, or returns NJ_ERR_NOT_SUPPORTED without one.
 */
#include <stddef.h>
#include <stdint.h>

#include "nj_ctrl_regs.h"
#include "nj_driver.h"
#include "nj_ral.h"

#define NJ_IRQ_STATUS_OFFSET (NJ_CTRL_OFFSET + (uint32_t)offsetof(nj_ctrl_regs_t, IRQ_STATUS))

static volatile uint32_t *word_ptr(const nj_ral_mmio_ctx_t *m, uint32_t offset)
{
    return (volatile uint32_t *)(m->base + offset);
}

static volatile uint8_t *byte_ptr(const nj_ral_mmio_ctx_t *m, uint32_t offset)
{
    return (volatile uint8_t *)(m->base + offset);
}

static nj_status_t mmio_read32(void *ctx, uint32_t offset, uint32_t *value)
{
    *value = *word_ptr(ctx, offset);
    return NJ_OK;
}

static nj_status_t mmio_write32(void *ctx, uint32_t offset, uint32_t value)
{
    *word_ptr(ctx, offset) = value;
    return NJ_OK;
}

static nj_status_t mmio_read_block(void *ctx, uint32_t offset, void *dst, size_t len)
{
    uint8_t *out = dst;
    size_t i = 0;
    while (i < len) {
        if (((offset + i) & 3u) == 0 && len - i >= 4) {
            uint32_t word = *word_ptr(ctx, offset + (uint32_t)i);
            out[i] = (uint8_t)word;
            out[i + 1] = (uint8_t)(word >> 8);
            out[i + 2] = (uint8_t)(word >> 16);
            out[i + 3] = (uint8_t)(word >> 24);
            i += 4;
        } else {
            out[i] = *byte_ptr(ctx, offset + (uint32_t)i);
            i += 1;
        }
    }
    return NJ_OK;
}

static nj_status_t mmio_write_block(void *ctx, uint32_t offset, const void *src, size_t len)
{
    const uint8_t *in = src;
    size_t i = 0;
    while (i < len) {
        if (((offset + i) & 3u) == 0 && len - i >= 4) {
            uint32_t word = (uint32_t)in[i] | ((uint32_t)in[i + 1] << 8) |
                            ((uint32_t)in[i + 2] << 16) | ((uint32_t)in[i + 3] << 24);
            *word_ptr(ctx, offset + (uint32_t)i) = word;
            i += 4;
        } else {
            *byte_ptr(ctx, offset + (uint32_t)i) = in[i];
            i += 1;
        }
    }
    return NJ_OK;
}

/* 8-byte aligned, len a multiple of 8: 64-bit words in a loop (two 32-bit stores each where
 * the host has no 64-bit store to the window; the order of the halves does not matter for
 * TCDM contents). */
static nj_status_t mmio_write_burst(void *ctx, uint32_t offset, const void *src, size_t len)
{
    const uint8_t *in = src;
    for (size_t i = 0; i + 8 <= len; i += 8) {
        uint32_t lo = (uint32_t)in[i] | ((uint32_t)in[i + 1] << 8) |
                      ((uint32_t)in[i + 2] << 16) | ((uint32_t)in[i + 3] << 24);
        uint32_t hi = (uint32_t)in[i + 4] | ((uint32_t)in[i + 5] << 8) |
                      ((uint32_t)in[i + 6] << 16) | ((uint32_t)in[i + 7] << 24);
        *word_ptr(ctx, offset + (uint32_t)i) = lo;
        *word_ptr(ctx, offset + (uint32_t)i + 4u) = hi;
    }
    return NJ_OK;
}

static nj_status_t mmio_wait_irq(void *ctx, nj_irq_t line, uint64_t timeout)
{
    uint32_t bit = 1u << (unsigned)line;
    uint64_t step = 0;
    for (;;) {
        if ((*word_ptr(ctx, NJ_IRQ_STATUS_OFFSET) & bit) != 0) {
            return NJ_OK;
        }
        if (timeout != NJ_WAIT_FOREVER && step >= timeout) {
            return NJ_ERR_TIMEOUT;
        }
        step++;
    }
}

static nj_status_t mmio_qchannel(void *ctx, nj_qch_op_t op, uint64_t timeout)
{
    const nj_ral_mmio_ctx_t *m = ctx;
    if (m->qch_hook == NULL) {
        return NJ_ERR_NOT_SUPPORTED;
    }
    return m->qch_hook(m->qch_arg, op, timeout);
}

nj_status_t nj_ral_mmio_set_qchannel(nj_ral_mmio_ctx_t *ctx, nj_qch_hook_t hook, void *arg)
{
    if (ctx == NULL) {
        return NJ_ERR_ARG;
    }
    ctx->qch_hook = hook;
    ctx->qch_arg = arg;
    return NJ_OK;
}

nj_status_t nj_ral_mmio_init(nj_ral_t *ral, nj_ral_mmio_ctx_t *ctx, uintptr_t base)
{
    if (ral == NULL || ctx == NULL || (base & (NJ_WINDOW_BYTES - 1u)) != 0) {
        return NJ_ERR_ARG;
    }
    ctx->base = base;
    ctx->qch_hook = NULL;
    ctx->qch_arg = NULL;
    ral->ctx = ctx;
    ral->read32 = mmio_read32;
    ral->write32 = mmio_write32;
    ral->read_block = mmio_read_block;
    ral->write_block = mmio_write_block;
    ral->wait_irq = mmio_wait_irq;
    ral->qchannel = mmio_qchannel;
    ral->write_burst = mmio_write_burst;
    return NJ_OK;
}
