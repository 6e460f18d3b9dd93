/*
 * qch_irq_stopped: an external interrupt raised while the cluster is stopped (Q_STOPPED,
 * cluster clock stopped by the bench's Q-channel agent) raises QACTIVE, and is not lost.
 *
 *  1. Hart 0 is woken and sleeps in WFI with the external interrupt enabled; the other
 *     harts stay parked. A quiesce request with the agent's auto-exit (mailbox op 2) is
 *     accepted; the agent stops the cluster clock.
 *  2. The host raises hart 0's external interrupt line. QACTIVE must rise (the line
 *     reaches QACTIVE through a synchronizer in the SoC clock domain, power chapter), the
 *     agent restarts the clock and ends the stop (op 3 status: QACTIVE seen, stop ended,
 *     clock was stopped, no response while stopped).
 *  3. Hart 0 takes the interrupt (the lock-step scoreboard checks the entry against the
 *     model), counts it and returns: irq_count 1 and EOC code 0, both against the model.
 * Without a design (stand-alone model run) the Q-channel steps are skipped.
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "kernel_syms.h"
#include "nj_ctrl_regs.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define OFF_HART_STATUS 0x80050u
#define QCH_WAIT 100000u
#define TIMEOUT 4000000u

static const nj_host_env_t *g_env;
static int g_failed;

static void check(int cond, const char *what)
{
    if (!cond) {
        g_env->fail(what);
        g_failed = 1;
    }
}

static void delay(uint32_t soc_cycles)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_DELAY, soc_cycles, 0, 0, &resp);
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_t *c;
    uint32_t v = 0;
    uint32_t done = 0;
    uint32_t code = 0;
    uint64_t ref = 0;
    unsigned resp = 0;
    unsigned n;
    const int standalone = getenv("NJ_MODEL_STANDALONE") != NULL;
    g_env = env;
    if (st != NJ_OK || (c = nj_open_ral(&ral, &st)) == NULL) {
        env->fail("cannot open the driver");
        return 1;
    }
    check(nj_load(c, env->image, env->image_len) == NJ_OK, "load");
    check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    for (n = 0; n < 1000; n++) {
        check(nj_read32(c, OFF_HART_STATUS, &v) == NJ_OK, "HART_STATUS read");
        if (v & (1u << NJ_CTRL_REGS__HART_STATUS__SLEEPING_bp)) {
            break;
        }
        delay(20);
    }
    check(n < 1000, "hart 0 did not sleep");
    delay(100);
    if (!standalone) {
        uint64_t cycles = env->access(NJ_HOST_QCH, 2u, 0, QCH_WAIT, &resp);
        check(resp == NJ_HOST_OKAY, "quiesce with hart 0 in WFI not accepted");
        printf("PERF qch_irq_stopped_accept_cycles %llu\n", (unsigned long long)cycles);
        delay(40);
    }
    env->access(NJ_HOST_EXT_IRQ, 1u, 0, 0, &resp);
    if (!standalone) {
        uint64_t s = 0;
        for (n = 0; n < 100; n++) {
            s = env->access(NJ_HOST_QCH, 3u, 0, 0, &resp);
            if (s & 2u) {
                break;
            }
            delay(10);
        }
        printf("HOST: QACTIVE %llu cluster cycles after the accept (interrupt raised 40 SoC "
               "cycles after it)\n", (unsigned long long)(s >> 32));
        check((s & 1u) != 0, "QACTIVE did not rise for the external interrupt while stopped");
        check((s & 2u) != 0, "the stop was not ended");
        check((s & 4u) == 0, "response while stopped");
        check((s & 8u) != 0, "the cluster clock was not stopped");
    }
    for (n = 0; n < 1000; n++) {
        check(nj_read32(c, NJ_SYM_irq_count - NJ_SYM__start, &v) == NJ_OK, "irq_count read");
        if (v != 0) {
            break;
        }
        delay(20);
    }
    check(v == 1u, "the external interrupt raised while stopped was not taken once");
    env->access(NJ_HOST_EXT_IRQ, 0u, 0, 0, &resp);
    for (n = 0; n < 1000 && !done; n++) {
        check(nj_eoc_read(c, 0, &done, &code) == NJ_OK, "EOC read");
        if (!done) {
            delay(50);
        }
    }
    check(done && code == 0, "EOC of hart 0");
    check(nj_read32(c, NJ_SYM_irq_seen - NJ_SYM__start, &v) == NJ_OK, "irq_seen read");
    if (env->ref_read(NJ_SYM_irq_seen, 4, &ref) == 0) {
        check(v == (uint32_t)ref, "irq_seen differs from the model");
    }
    check(v == 1u, "irq_seen");
    nj_close(c);
    return g_failed;
}
