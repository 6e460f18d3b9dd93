/* reset_rerun host program: loads the random multi-hart program, wakes every hart, lets
 * them run for RESET_AFTER SoC cycles, checks that the kernel is still running (not every
 * hart has written its EOC register), asserts the cluster's resets for 16 SoC cycles in the
 * middle of the run (the model resets with the design, TCDM contents stay), then reloads
 * the image, wakes every hart again and requires the rerun to pass: every hart's EOC code 0
 * and the model's; the trace and final-memory scoreboards check the rerun. */
#include <stdint.h>
#include <stdio.h>

#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define NJ_HOST_ALL_CUSTOM_MAIN
#include "nj_host_all.c"

#define RESET_AFTER 300u

int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_t *c;
    uint32_t mask;
    uint32_t finished = 0;
    unsigned resp = 0;
    char msg[160];
    if (st != NJ_OK || (c = nj_open_ral(&ral, &st)) == NULL) {
        env->fail("cannot open the driver over the DPI back end");
        return 1;
    }
    mask = (1u << nj_num_harts(c)) - 1u;
    st = nj_load(c, env->image, env->image_len);
    if (st == NJ_OK) {
        st = nj_wake(c, mask);
    }
    env->access(NJ_HOST_DELAY, RESET_AFTER, 0, 0, &resp);
    for (uint32_t h = 0; st == NJ_OK && h < nj_num_harts(c); h++) {
        uint32_t done = 0;
        uint32_t code = 0;
        st = nj_eoc_read(c, h, &done, &code);
        finished += done ? 1u : 0u;
    }
    if (st == NJ_OK && finished == nj_num_harts(c)) {
        env->fail("the kernel had finished before the reset: no reset under traffic");
    }
    printf("HOST: reset with %u of %u harts finished\n", finished, nj_num_harts(c));
    env->access(NJ_HOST_RESET, 16, 0, 0, &resp);
    /* The driver's state does not survive the reset: open it again. */
    nj_close(c);
    if ((c = nj_open_ral(&ral, &st)) == NULL) {
        env->fail("cannot open the driver after the reset");
        return 1;
    }
    st = nj_host_all_run(env, c, mask);
    if (st != NJ_OK) {
        snprintf(msg, sizeof(msg), "driver after the reset: %s", nj_strerror(st));
        env->fail(msg);
        nj_close(c);
        return 1;
    }
    nj_host_all_check(env, c, mask);
    nj_close(c);
    return 0;
}
