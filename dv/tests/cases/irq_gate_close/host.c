/*
 * irq_gate_close: an interrupt in the cycle a core's clock gate closes, and at every offset
 * from -4 to +4 cycles around it (requirements, corner cases; power chapter: an interrupt
 * that arrives in the cycle a gate closes is a level and reopens it on the next cycle).
 *
 * The host loads the image and wakes hart 0 only; the test bench's interrupt source
 * (nj_tb_irq_gate_src, +irq_gate_src in plusargs.txt) times hart 0's external interrupt to
 * the fall of its core clock-gate enable after each wfi of the kernel, checks that every
 * interrupt is taken, prints the wake latency per offset (PERF
 * irq_gate_wake_cycles_offset_<k>) and counts the cover points power.gate_close_irq.*. The
 * lock-step scoreboard checks every interrupt entry against the model. Here: hart 0's EOC
 * with code 0 (the kernel counted all 11 interrupts: two calibration rounds and nine
 * offsets) and gate_count against the model. Without a design (stand-alone model run) the
 * host raises and lowers the external line itself, once per round.
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define ROUNDS 11u
#define TIMEOUT 4000000u

int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_t *c;
    uint32_t done = 0;
    uint32_t code = 0;
    uint32_t v = 0;
    uint64_t ref = 0;
    int failed = 0;
    unsigned n;
    char m[120];
    if (st != NJ_OK || (c = nj_open_ral(&ral, &st)) == NULL) {
        env->fail("cannot open the driver");
        return 1;
    }
    if (nj_load(c, env->image, env->image_len) != NJ_OK || nj_wake(c, 0x1u) != NJ_OK) {
        env->fail("load or wake");
        return 1;
    }
    if (getenv("NJ_MODEL_STANDALONE") != NULL) {
        unsigned resp = 0;
        for (uint32_t k = 0; k < ROUNDS; k++) {
            env->access(NJ_HOST_DELAY, 200, 0, 0, &resp);
            env->access(NJ_HOST_EXT_IRQ, 1, 0, 0, &resp);
            env->access(NJ_HOST_DELAY, 50, 0, 0, &resp);
            env->access(NJ_HOST_EXT_IRQ, 0, 0, 0, &resp);
            for (n = 0; n < 1000; n++) {
                if (nj_read32(c, NJ_SYM_gate_count - NJ_SYM__start, &v) != NJ_OK || v > k) {
                    break;
                }
            }
        }
    }
    for (n = 0; n < 20000 && !done; n++) {
        if (nj_eoc_read(c, 0, &done, &code) != NJ_OK) {
            env->fail("EOC read");
            return 1;
        }
        if (!done) {
            unsigned resp = 0;
            env->access(NJ_HOST_DELAY, 100, 0, 0, &resp);
        }
    }
    if (!done || code != 0) {
        snprintf(m, sizeof(m), "hart 0: EOC done %u code 0x%x", done, code);
        env->fail(m);
        failed = 1;
    }
    if (nj_read32(c, NJ_SYM_gate_count - NJ_SYM__start, &v) != NJ_OK || v != ROUNDS) {
        snprintf(m, sizeof(m), "gate_count %u, expected %u", v, ROUNDS);
        env->fail(m);
        failed = 1;
    }
    if (env->ref_read(NJ_SYM_gate_count, 4, &ref) == 0 && (uint32_t)ref != v) {
        env->fail("gate_count differs from the model");
        failed = 1;
    }
    printf("HOST: hart 0 counted %u interrupts\n", v);
    nj_close(c);
    return failed;
}
