/*
 * nj_host_rvtest.c: host program of the riscv-tests ISA suite at the top level.
 *
 * Loads the test image, wakes hart 0, waits for the EOC interrupt and reads hart 0's EOC
 * code, which the environment (dv/tests/cases/rv_env/riscv_test.h) sets to the suite's
 * TESTNUM: 1 when every test case passed, (n << 1) | 1 when case n failed, with 1337 or-ed
 * in on an unexpected trap. The test passes on 1 only. The model's code is compared as well
 * (the trace scoreboard compares every commit with the model).
 */
#include <stdint.h>
#include <stdio.h>

#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define NJ_RVTEST_TIMEOUT 2000000u

int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_t *c;
    uint32_t done = 0;
    uint32_t code = 0;
    uint64_t ref = 0;
    char msg[160];
    if (st != NJ_OK) {
        env->fail("nj_ral_dpi_init failed");
        return 1;
    }
    c = nj_open_ral(&ral, &st);
    if (c == NULL) {
        snprintf(msg, sizeof(msg), "nj_open_ral: %s", nj_strerror(st));
        env->fail(msg);
        return 1;
    }
    st = nj_load(c, env->image, env->image_len);
    if (st == NJ_OK) {
        st = nj_wake(c, 0x1u);
    }
    if (st == NJ_OK) {
        st = nj_wait_irq(c, NJ_IRQ_EOC, NJ_RVTEST_TIMEOUT);
    }
    if (st == NJ_OK) {
        st = nj_eoc_read(c, 0, &done, &code);
    }
    if (st != NJ_OK) {
        snprintf(msg, sizeof(msg), "driver: %s", nj_strerror(st));
        env->fail(msg);
        nj_close(c);
        return 1;
    }
    printf("HOST: hart 0 EOC done %u code 0x%08x\n", done, code);
    if (!done) {
        env->fail("hart 0 did not set its EOC done bit");
    } else if (code != 1u) {
        snprintf(msg, sizeof(msg), "riscv-tests case %u failed (TESTNUM 0x%x)", code >> 1, code);
        env->fail(msg);
    }
    if (env->ref_read(env->cluster_base + NJ_CTRL_OFFSET + 0x80u, 4, &ref) == 0 &&
        (uint32_t)(ref & 0x7fffffffu) != code) {
        snprintf(msg, sizeof(msg), "EOC code 0x%08x, model 0x%08x", code,
                 (uint32_t)(ref & 0x7fffffffu));
        env->fail(msg);
    }
    nj_close(c);
    return 0;
}
