/*
 * nj_ral_dpi.c: DPI back end of the driver's register-access layer, compiled into each
 * test's host shared object together with the unchanged driver (sw/src/nj_driver.c).
 *
 * Each call posts one request to the host mailbox (env->access) and blocks until the test
 * bench has completed it: read32/write32 as one 4-byte access; read_block/write_block as
 * 8-byte accesses where offset and length allow, else 4-, 2- and 1-byte accesses (the host
 * agent sets the strobes of the addressed bytes); wait_irq as a wait on the interrupt line
 * for `timeout` cluster cycles; qchannel as a Q-channel request or release served by the
 * test bench's Q-channel driver (a denial returns NJ_ERR_BUSY); write_burst as INCR bursts
 * of 64-bit beats (at most 256 beats, split at 4 KiB boundaries), one mailbox request per
 * burst. An AXI error response
 * returns NJ_ERR_BUS.
 */
#include <stddef.h>
#include <stdint.h>
#include <string.h>

#include "nj_host_env.h"
#include "nj_ral.h"
#include "nj_ral_dpi.h"

const nj_host_env_t *nj_host_env = NULL;

static nj_status_t status_of(unsigned resp)
{
    if (resp == NJ_HOST_OKAY) {
        return NJ_OK;
    }
    return (resp == NJ_HOST_TIMEOUT) ? NJ_ERR_TIMEOUT : NJ_ERR_BUS;
}

static uint32_t addr_of(uint32_t offset)
{
    return nj_host_env->cluster_base + offset;
}

static nj_status_t dpi_read32(void *ctx, uint32_t offset, uint32_t *value)
{
    unsigned resp = 0;
    (void)ctx;
    *value = (uint32_t)nj_host_env->access(NJ_HOST_READ, addr_of(offset), 4, 0, &resp);
    return status_of(resp);
}

static nj_status_t dpi_write32(void *ctx, uint32_t offset, uint32_t value)
{
    unsigned resp = 0;
    (void)ctx;
    nj_host_env->access(NJ_HOST_WRITE, addr_of(offset), 4, value, &resp);
    return status_of(resp);
}

/* Largest access size (8, 4, 2, 1) aligned at `offset` that fits in `left` bytes. */
static unsigned chunk(uint32_t offset, size_t left)
{
    unsigned n = 8;
    while (n > 1 && ((offset & (n - 1u)) != 0 || left < n)) {
        n /= 2;
    }
    return n;
}

static nj_status_t dpi_read_block(void *ctx, uint32_t offset, void *dst, size_t len)
{
    uint8_t *out = dst;
    size_t i = 0;
    nj_status_t st = NJ_OK;
    (void)ctx;
    while (i < len) {
        unsigned resp = 0;
        unsigned n = chunk(offset + (uint32_t)i, len - i);
        uint64_t v = nj_host_env->access(NJ_HOST_READ, addr_of(offset + (uint32_t)i), n, 0, &resp);
        for (unsigned k = 0; k < n; k++) {
            out[i + k] = (uint8_t)(v >> (8 * k));
        }
        if (resp != NJ_HOST_OKAY) {
            st = status_of(resp);
        }
        i += n;
    }
    return st;
}

static nj_status_t dpi_write_block(void *ctx, uint32_t offset, const void *src, size_t len)
{
    const uint8_t *in = src;
    size_t i = 0;
    nj_status_t st = NJ_OK;
    (void)ctx;
    while (i < len) {
        unsigned resp = 0;
        unsigned n = chunk(offset + (uint32_t)i, len - i);
        uint64_t v = 0;
        for (unsigned k = 0; k < n; k++) {
            v |= (uint64_t)in[i + k] << (8 * k);
        }
        nj_host_env->access(NJ_HOST_WRITE, addr_of(offset + (uint32_t)i), n, v, &resp);
        if (resp != NJ_HOST_OKAY) {
            st = status_of(resp);
        }
        i += n;
    }
    return st;
}

static nj_status_t dpi_write_burst(void *ctx, uint32_t offset, const void *src, size_t len)
{
    const uint8_t *in = src;
    size_t i = 0;
    nj_status_t st = NJ_OK;
    (void)ctx;
    while (i + 8 <= len) {
        unsigned resp = 0;
        uint32_t a = addr_of(offset + (uint32_t)i);
        size_t beats = (0x1000u - (a & 0xfffu)) / 8u;
        if (beats > 256u) {
            beats = 256u;
        }
        if (beats > (len - i) / 8u) {
            beats = (len - i) / 8u;
        }
        nj_host_env->access(NJ_HOST_WRITE_BURST, a, (unsigned)beats,
                            (uint64_t)(uintptr_t)(in + i), &resp);
        if (resp != NJ_HOST_OKAY) {
            st = status_of(resp);
        }
        i += beats * 8u;
    }
    return st;
}

static nj_status_t dpi_wait_irq(void *ctx, nj_irq_t line, uint64_t timeout)
{
    unsigned resp = 0;
    (void)ctx;
    nj_host_env->access(NJ_HOST_WAIT_IRQ, 1u << (unsigned)line, 0, timeout, &resp);
    return status_of(resp);
}

/* Q-channel: served by the test bench's Q-channel agent (nj_qch_agent). */
static nj_status_t dpi_qchannel(void *ctx, nj_qch_op_t op, uint64_t timeout)
{
    unsigned resp = 0;
    (void)ctx;
    nj_host_env->access(NJ_HOST_QCH, (uint32_t)op, 0, timeout, &resp);
    if (resp == NJ_HOST_QCH_DENIED) {
        return NJ_ERR_BUSY;
    }
    return status_of(resp);
}

nj_status_t nj_ral_dpi_init(nj_ral_t *ral)
{
    if (ral == NULL || nj_host_env == NULL) {
        return NJ_ERR_ARG;
    }
    memset(ral, 0, sizeof(*ral));
    ral->ctx = NULL;
    ral->read32 = dpi_read32;
    ral->write32 = dpi_write32;
    ral->read_block = dpi_read_block;
    ral->write_block = dpi_write_block;
    ral->wait_irq = dpi_wait_irq;
    ral->qchannel = dpi_qchannel;
    ral->write_burst = dpi_write_burst;
    return NJ_OK;
}

/* Entry point called by the test bench's host thread. */
int nj_host_entry(const nj_host_env_t *env)
{
    nj_host_env = env;
    return nj_host_main(env);
}
