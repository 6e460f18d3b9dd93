/*
 * Host program of dma_double_buffer: copies the kernel's input (in_data, part of the
 * image) to the DMA port's memory at 0x8000_0000, wakes every hart, waits for the end of
 * computation and compares out with NumPy's result bit for bit (expected.h) and with the
 * model's (when a model runs). The scoreboards also compare the copy of out the kernel
 * wrote to 0x8010_0000. Prints PERF dma_double_buffer_cycles (hart 0's mcycle over the
 * loop).
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "data.h"
#include "expected.h"
#include "kernel_syms.h"
#include "nj_dma.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define TIMEOUT 5000000u
#define N (DB_K * DB_CHUNK)

int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_t *c;
    nj_dma_desc_t d;
    uint32_t id = 0, done = 0, code = 0, cycles = 0;
    static uint8_t got[N * sizeof(elem_t)];
    char m[200];
    unsigned i;

    if (st != NJ_OK || (c = nj_open_ral(&ral, &st)) == NULL) {
        env->fail("cannot open the driver over the DPI back end");
        return 1;
    }
    st = nj_load(c, env->image, env->image_len);
    nj_dma_desc_1d(&d, 0x80000000u, NJ_SYM_in_data, (uint32_t)sizeof(got));
    if (st == NJ_OK) st = nj_dma_copy(c, &d, &id);
    if (st == NJ_OK) st = nj_dma_wait(c, id, TIMEOUT);
    if (st == NJ_OK) st = nj_wake(c, (1u << DB_HARTS) - 1u);
    if (st == NJ_OK) st = nj_wait_irq(c, NJ_IRQ_EOC, TIMEOUT);
    if (st != NJ_OK) {
        snprintf(m, sizeof(m), "driver: %s", nj_dma_strerror(st));
        env->fail(m);
        return 1;
    }
    for (i = 0; i < DB_HARTS; i++) {
        nj_eoc_read(c, i, &done, &code);
        if (!done || code != 0) {
            snprintf(m, sizeof(m), "hart %u EOC done %u code 0x%x", i, done, code);
            env->fail(m);
            return 1;
        }
    }
    st = nj_read_block(c, NJ_SYM_out - env->cluster_base, got, sizeof(got));
    if (st == NJ_OK) st = nj_read32(c, NJ_SYM_db_cycles - env->cluster_base, &cycles);
    if (st != NJ_OK) {
        env->fail("reading the results failed");
        return 1;
    }
    for (i = 0; i < N; i++) {
        uint64_t g = 0, e = expected_out[i];
        memcpy(&g, &got[i * sizeof(elem_t)], sizeof(elem_t));
        if (g != e) {
            snprintf(m, sizeof(m), "out[%u] = 0x%llx, NumPy 0x%llx", i, (unsigned long long)g,
                     (unsigned long long)e);
            env->fail(m);
            return 1;
        }
        if ((i % 64) == 0) {
            uint64_t r = 0;
            uint32_t a = NJ_SYM_out + i * (uint32_t)sizeof(elem_t);
            if (env->ref_read(a & ~7u, 8, &r) == 0) {
                if (sizeof(elem_t) == 4) r = (a & 4u) ? (r >> 32) : (r & 0xffffffffu);
                if (r != e) {
                    snprintf(m, sizeof(m), "out[%u]: model 0x%llx, NumPy 0x%llx", i,
                             (unsigned long long)r, (unsigned long long)e);
                    env->fail(m);
                    return 1;
                }
            }
        }
    }
    env->perf("dma_double_buffer_cycles", (double)cycles, "cycles");
    printf("HOST: dma_double_buffer: %u results match NumPy\n", N);
    nj_close(c);
    return 0;
}
