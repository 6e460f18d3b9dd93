/* irq_priority host program: wakes every hart; when hart 0's round_ready names round 1 it
 * raises irq_ext_i[0] (the external interrupt of the round with MTI, MSI and MEI pending at
 * once), lowers it once mei_done names round 1, then waits for the EOC interrupt and checks
 * every hart's code (nj_host_all.c). At the end it reads hart 0's log of interrupt codes
 * and compares it with the priority order of the core chapter (MEI, MSI, MTI, wake, FP
 * idle), and with the model's memory where a model runs. */
#include <stdint.h>
#include <stdio.h>

#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"

#define TAKES 9u
#define POLL_TRIES 20000u

static const uint32_t irq_order[TAKES] = {11, 3, 7, 3, 7, 19, 7, 19, 16};

static int wait_word(const nj_host_env_t *env, nj_t *c, uint32_t sym, uint32_t value)
{
    unsigned resp = 0;
    uint32_t v = 0;
    for (unsigned n = 0; n < POLL_TRIES; n++) {
        if (nj_read32(c, sym - env->cluster_base, &v) != NJ_OK) {
            return 1;
        }
        if (v == value) {
            return 0;
        }
        env->access(NJ_HOST_DELAY, 20, 0, 0, &resp);
    }
    return 1;
}

static int irq_priority_host(const nj_host_env_t *env, nj_t *c)
{
    unsigned resp = 0;
    if (wait_word(env, c, NJ_SYM_round_ready, 1u)) {
        env->fail("hart 0 did not reach round 1");
        return 1;
    }
    env->access(NJ_HOST_EXT_IRQ, 1u, 0, 0, &resp);
    if (wait_word(env, c, NJ_SYM_mei_done, 1u)) {
        env->fail("the external interrupt of round 1 was not taken");
        env->access(NJ_HOST_EXT_IRQ, 0u, 0, 0, &resp);
        return 1;
    }
    env->access(NJ_HOST_EXT_IRQ, 0u, 0, 0, &resp);
    return 0;
}

#define NJ_HOST_ALL_AFTER_WAKE(env, c) irq_priority_host(env, c)
#define NJ_HOST_ALL_CUSTOM_MAIN
#include "nj_host_all.c"

int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_t *c;
    char msg[160];
    uint32_t harts;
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
    for (uint32_t i = 0; i < TAKES; i++) {
        uint32_t v = 0;
        uint64_t ref = 0;
        const uint32_t a = NJ_SYM_irq_log + 4u * i;
        if (nj_read32(c, a - env->cluster_base, &v) != NJ_OK) {
            env->fail("irq_log read");
            break;
        }
        printf("HOST: take %u: interrupt %u\n", i, v);
        if (v != irq_order[i]) {
            snprintf(msg, sizeof(msg), "take %u: interrupt %u, expected %u", i, v,
                     irq_order[i]);
            env->fail(msg);
        }
        if (env->ref_read(a, 4, &ref) == 0 && (uint32_t)ref != v) {
            snprintf(msg, sizeof(msg), "take %u: interrupt %u, model %u", i, v, (uint32_t)ref);
            env->fail(msg);
        }
    }
    nj_close(c);
    return 0;
}
