/*
 * wake_latency: interrupt-to-first-instruction latency after a clock-gated WFI.
 *
 * Hart 0 (kernel.c) sleeps in WFI with the software interrupt enabled. WAKES times the
 * host waits until HART_STATUS reports hart 0 sleeping, lets 200 SoC cycles pass (the core
 * clock gate is closed), raises MSIP[0] and waits until the handler counted the wake. The
 * test bench's wake monitor (nj_tb_wake_mon, +wake_mon) counts the cluster cycles from the
 * enabled interrupt reaching the sleeping core complex to the hart's interrupt trap record
 * and prints PERF wake_latency_cycles (the largest of the wakes); +wake_latency_max in
 * plusargs.txt fails the test above the target. The lock-step scoreboard checks that each
 * interrupt is taken where the model takes it; wake_count is checked at the end.
 */
#include <stdint.h>
#include <stdio.h>

#include "kernel_syms.h"
#include "nj_ctrl_regs.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define WAKES 4u
#define OFF_HART_STATUS 0x80050u
#define OFF_MSIP 0x80100u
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
    unsigned n;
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
    check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    for (uint32_t k = 0; k < WAKES; k++) {
        for (n = 0; n < 1000; n++) {
            check(nj_read32(c, OFF_HART_STATUS, &v) == NJ_OK, "HART_STATUS read");
            if (v & (1u << NJ_CTRL_REGS__HART_STATUS__SLEEPING_bp)) {
                break;
            }
            delay(20);
        }
        check(n < 1000, "hart 0 did not sleep");
        delay(200);
        check(nj_write32(c, OFF_MSIP, 1u) == NJ_OK, "MSIP write");
        for (n = 0; n < 1000; n++) {
            check(nj_read32(c, NJ_SYM_wake_count - NJ_SYM__start, &v) == NJ_OK,
                  "wake_count read");
            if (v == k + 1u) {
                break;
            }
            delay(20);
        }
        if (v != k + 1u) {
            char m[100];
            snprintf(m, sizeof(m), "wake %u: wake_count %u", k, v);
            check(0, m);
        }
    }
    for (n = 0; n < 1000 && !done; n++) {
        check(nj_eoc_read(c, 0, &done, &code) == NJ_OK, "EOC read");
        if (!done) {
            delay(50);
        }
    }
    check(done && code == 0, "EOC of hart 0");
    nj_close(c);
    return g_failed;
}
