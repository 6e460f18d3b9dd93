/*
 * qch_fetch_wfi: Q-channel accept after a sleeping hart's last instruction refill.
 *
 * QCH_TIMEOUT is set to 65535 cycles, hart 0 is woken and a quiesce is requested at once:
 * the controller waits in REQUEST while hart 0 spins, reports completion and sleeps in a
 * WFI behind which its L0 and the L1 still prefetch (kernel.c, tail.S). The quiesce must be
 * accepted, and only once the refill those prefetches start has completed: the bound
 * checker of dv/assert/power checks every watched AXI port idle in the first cycle of
 * STOPPED and, while every hart is quiet, in every later cycle of STOPPED. Then the
 * quiesce is ended and EOC of hart 0 reads code 0. Without a design (stand-alone model
 * run) the quiesce is accepted at once.
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define OFF_QCH_TIMEOUT 0x80060u
#define LONG_TIMEOUT 65535u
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
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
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
    check(nj_write32(c, OFF_QCH_TIMEOUT, LONG_TIMEOUT) == NJ_OK, "QCH_TIMEOUT write");
    check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    st = nj_quiesce(c);
    printf("HOST: quiesce while hart 0 runs to its WFI: %s\n", nj_strerror(st));
    check(st == NJ_OK, "quiesce not accepted after hart 0 slept");
    check(nj_unquiesce(c) == NJ_OK, "unquiesce");
    check(nj_wait_irq(c, NJ_IRQ_EOC, NJ_TIMEOUT) == NJ_OK, "EOC");
    check(nj_eoc_read(c, 0, &done, &code) == NJ_OK && done && code == 0, "EOC of hart 0");
    nj_close(c);
    return g_failed;
}
