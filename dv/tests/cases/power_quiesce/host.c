/*
 * power_quiesce: bring-up test of the Q-channel through the driver (nj_quiesce and
 * nj_unquiesce over the DPI back end, served by the bench's Q-channel driver).
 *
 *  1. After the load every hart is parked: the quiesce is accepted (the bench prints
 *     PERF qch_accept_cycles, QREQn falling to QACCEPTn falling), then ended.
 *  2. Hart 0 is woken and spins for thousands of cycles: the quiesce is denied (the drain
 *     timeout of 256 cycles passes with a running hart), and the cluster keeps running.
 *  3. After hart 0's EOC it sleeps in WFI: the quiesce is accepted again, then ended.
 *  4. The host accesses the cluster after the stop (EOC register, the kernel's result,
 *     checked against the model's memory) and the Q-channel denial counter reads 1.
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define NJ_TIMEOUT 2000000u

static const nj_host_env_t *g_env;
static int g_failed;

static void check(int cond, const char *what)
{
    if (!cond) {
        g_env->fail(what);
        g_failed = 1;
    }
}

int nj_host_main(const nj_host_env_t *env)
{
    /* The stand-alone model has no Q-channel: it accepts every quiesce and counts no
     * denial, so the Q-channel checks run on the design only. */
    const int design = getenv("NJ_MODEL_STANDALONE") == NULL;
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_perf_t perf;
    nj_t *c;
    uint32_t done = 0;
    uint32_t code = 0;
    g_env = env;
    if (st != NJ_OK) {
        env->fail("nj_ral_dpi_init failed");
        return 1;
    }
    c = nj_open_ral(&ral, &st);
    if (c == NULL) {
        env->fail("nj_open_ral failed");
        return 1;
    }
    check(nj_load(c, env->image, env->image_len) == NJ_OK, "load");
    check(nj_perf_clear(c) == NJ_OK, "perf clear");

    st = nj_quiesce(c);
    printf("HOST: quiesce with parked harts: %s\n", nj_strerror(st));
    check(st == NJ_OK, "quiesce of a parked cluster not accepted");
    check(nj_unquiesce(c) == NJ_OK, "unquiesce after the first accept");

    check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    st = nj_quiesce(c);
    printf("HOST: quiesce with hart 0 running: %s\n", nj_strerror(st));
    check(!design || st == NJ_ERR_BUSY, "quiesce with a running hart not denied");

    check(nj_wait_irq(c, NJ_IRQ_EOC, NJ_TIMEOUT) == NJ_OK, "EOC");
    st = nj_quiesce(c);
    printf("HOST: quiesce with hart 0 in WFI: %s\n", nj_strerror(st));
    check(st == NJ_OK, "quiesce of an idle cluster not accepted");
    check(nj_unquiesce(c) == NJ_OK, "unquiesce after the second accept");

    check(nj_eoc_read(c, 0, &done, &code) == NJ_OK && done && code == 0, "EOC of hart 0");
    check(nj_perf_read(c, &perf) == NJ_OK, "perf read");
    printf("HOST: Q-channel denials counted %llu\n", (unsigned long long)perf.qch_deny);
    check(!design || perf.qch_deny == 1, "Q-channel denial counter is not 1");
    nj_close(c);
    return g_failed;
}
