/*
 * nj_host_all.c: host program of the multi-hart top-level tests (random programs,
 * interrupts, traffic). Loads the image, wakes every hart of the configuration, waits for
 * the EOC interrupt (every woken hart has written its EOC register) and checks that every
 * hart ended with code 0 and with the model's code. The trace scoreboard compares every
 * commit with the model in lock step, the final-memory scoreboard the TCDM contents.
 *
 * A test may hook in with its own host.c that includes this file after defining
 *   NJ_HOST_ALL_AFTER_WAKE(env, c)   run while the harts compute (return 0 on success).
 */
#include <stdint.h>
#include <stdio.h>

#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#ifndef NJ_HOST_ALL_TIMEOUT
#define NJ_HOST_ALL_TIMEOUT 4000000u
#endif

static nj_status_t nj_host_all_run(const nj_host_env_t *env, nj_t *c, uint32_t mask);

/* Checks each hart in mask: EOC done, code 0, the model's code. Returns failures. */
static int nj_host_all_check(const nj_host_env_t *env, nj_t *c, uint32_t mask)
{
    int failed = 0;
    char msg[160];
    for (uint32_t h = 0; h < 8; h++) {
        uint32_t done = 0;
        uint32_t code = 0;
        uint64_t ref = 0;
        if (!((mask >> h) & 1u)) {
            continue;
        }
        if (nj_eoc_read(c, h, &done, &code) != NJ_OK) {
            env->fail("EOC read failed");
            return failed + 1;
        }
        if (!done || code != 0) {
            snprintf(msg, sizeof(msg), "hart %u EOC done %u code 0x%x", h, done, code);
            env->fail(msg);
            failed++;
        }
        if (env->ref_read(env->cluster_base + NJ_CTRL_OFFSET + 0x80u + 4u * h, 4, &ref) == 0 &&
            (uint32_t)(ref & 0x7fffffffu) != code) {
            snprintf(msg, sizeof(msg), "hart %u EOC code 0x%x, model 0x%x", h, code,
                     (uint32_t)(ref & 0x7fffffffu));
            env->fail(msg);
            failed++;
        }
    }
    return failed;
}

#ifndef NJ_HOST_ALL_CUSTOM_MAIN
int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_t *c;
    uint32_t harts = 0;
    char msg[160];
    if (st != NJ_OK || (c = nj_open_ral(&ral, &st)) == NULL) {
        env->fail("cannot open the driver over the DPI back end");
        return 1;
    }
    harts = nj_num_harts(c);
    st = nj_host_all_run(env, c, (1u << harts) - 1u);
    if (st != NJ_OK) {
        snprintf(msg, sizeof(msg), "driver: %s", nj_strerror(st));
        env->fail(msg);
        nj_close(c);
        return 1;
    }
    nj_host_all_check(env, c, (1u << harts) - 1u);
    nj_close(c);
    return 0;
}
#endif

/* Load, wake the harts in mask, run the test's hook, wait for EOC. */
static nj_status_t nj_host_all_run(const nj_host_env_t *env, nj_t *c, uint32_t mask)
{
    nj_status_t st = nj_load(c, env->image, env->image_len);
    if (st == NJ_OK) {
        st = nj_wake(c, mask);
    }
#ifdef NJ_HOST_ALL_AFTER_WAKE
    if (st == NJ_OK && NJ_HOST_ALL_AFTER_WAKE(env, c) != 0) {
        env->fail("the test's host traffic failed");
    }
#endif
    if (st == NJ_OK) {
        st = nj_wait_irq(c, NJ_IRQ_EOC, NJ_HOST_ALL_TIMEOUT);
    }
    return st;
}
