/*
 * ndm_host_rburst: an ndmreset while the host reads a 256-beat burst from the TCDM (AXI
 * chapter, the host slave's SoC-face drain: every transaction accepted at s_axi is answered
 * whole across ndmreset, each accepted AR with ARLEN + 1 beats and RLAST on the last, SLVERR
 * with data 0 where the reset cut it; debug chapter, Reset and ndmreset: the TCDM contents
 * are kept, ndmresetpending clears once the sequence has released).
 *
 * Four iterations; iteration i:
 *  1. The host writes rb_buf (256 64-bit words) with the iteration's own pattern.
 *  2. It reads rb_buf in one INCR burst (ARLEN 255, ARSIZE 3, ID from the seed) with RREADY
 *     always 1 (NJ_HOST_READ_BURST_NDM). Once k R beats have been taken the bench's DMI
 *     agent writes dmcontrol.ndmreset = 1 and, 20 SoC cycles after that write completed,
 *     0. k is drawn from the seed in the i-th quarter of 5 to 37, so every run covers the
 *     range.
 *  3. Expected: all 256 beats, RLAST on the last one only (the bench's port checker also
 *     fails the test on a beat without its AR or a withdrawn RVALID), every beat OKAY or
 *     SLVERR, the OKAY beats first, and every OKAY beat's data the pattern word written in
 *     step 1 (the test's own values).
 *  4. dmstatus.ndmresetpending clears (polled), allhavereset is set and acknowledged.
 * PERF lines per iteration: k, beats, OKAY and SLVERR beats, cluster cycles from the completion of
 * the write of ndmreset = 1 to the burst's last beat and to the poll that saw ndmresetpending 0.
 * The final-memory scoreboard compares rb_buf with the model, which saw every write at its W
 * handshake. The debugger first sets dmactive and acknowledges the power-on have-reset, so each
 * iteration's allhavereset shows its own ndmreset. Without a design (stand-alone model run) only
 * step 1 is made.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "../../common/nj_ndm_host.h"
#include "kernel_syms.h"

#define ITERATIONS 4u
#define BEATS 256u
#define K_MIN 5u
#define K_MAX 37u
#define PULSE_GAP 20u
#define RELEASE_POLLS 400u

static uint64_t pattern(unsigned i, unsigned j)
{
    return 0xa5a5000000000000ull ^ ((uint64_t)(i + 1u) << 40) ^ ((uint64_t)j * 0x00010203ull);
}

static uint64_t blk[NJ_NDM_WORDS];

static void one_iteration(unsigned i)
{
    uint64_t words[BEATS];
    unsigned resp = 0;
    unsigned okay = 0;
    unsigned slverr = 0;
    unsigned bad_data = 0;
    unsigned bad_resp = 0;
    unsigned okay_after_err = 0;
    unsigned k;
    uint64_t t_release;
    char msg[200];
    for (unsigned j = 0; j < BEATS; j++) {
        words[j] = pattern(i, j);
    }
    g_env->access(NJ_HOST_WRITE_BURST, NJ_SYM_rb_buf, BEATS, (uint64_t)(uintptr_t)words, &resp);
    check(resp == NJ_HOST_OKAY, "pattern write of rb_buf");
    if (!design_runs()) {
        return;
    }
    k = pick_in_bin(K_MIN, K_MAX, i, ITERATIONS);
    for (unsigned w = 0; w < NJ_NDM_WORDS; w++) {
        blk[w] = 0;
    }
    blk[NJ_NDM_ID] = bench_random() & 0xfu;
    blk[NJ_NDM_TRIGGER] = k;
    blk[NJ_NDM_GAP] = PULSE_GAP;
    g_env->access(NJ_HOST_READ_BURST_NDM, NJ_SYM_rb_buf, BEATS, (uint64_t)(uintptr_t)blk,
                  &resp);
    for (unsigned j = 0; j < blk[NJ_NDM_BEATS] && j < BEATS; j++) {
        const uint64_t r = blk[NJ_NDM_RESP + j];
        if (r == NJ_HOST_OKAY) {
            okay++;
            if (slverr > 0) {
                okay_after_err++;
            }
            if (blk[NJ_NDM_DATA + j] != words[j] && bad_data++ == 0) {
                printf("HOST: iteration %u beat %u: 0x%016llx, expected 0x%016llx\n", i, j,
                       (unsigned long long)blk[NJ_NDM_DATA + j],
                       (unsigned long long)words[j]);
            }
        } else if (r == NJ_HOST_SLVERR) {
            slverr++;
        } else {
            bad_resp++;
        }
    }
    printf("HOST: iteration %u: ndmreset after %u beats: %llu of %u beats, %u OKAY, %u SLVERR\n",
           i, k, (unsigned long long)blk[NJ_NDM_BEATS], BEATS, okay, slverr);
    printf("PERF ndm_host_rburst_%u_k %u\n", i, k);
    printf("PERF ndm_host_rburst_%u_beats %llu\n", i, (unsigned long long)blk[NJ_NDM_BEATS]);
    printf("PERF ndm_host_rburst_%u_okay_beats %u\n", i, okay);
    printf("PERF ndm_host_rburst_%u_slverr_beats %u\n", i, slverr);
    snprintf(msg, sizeof(msg), "iteration %u: %llu of %u R beats (response %u)", i,
             (unsigned long long)blk[NJ_NDM_BEATS], BEATS, resp);
    check(resp != NJ_HOST_TIMEOUT && blk[NJ_NDM_BEATS] == BEATS, msg);
    snprintf(msg, sizeof(msg), "iteration %u: %llu beats with RLAST wrong", i,
             (unsigned long long)blk[NJ_NDM_RLAST_BAD]);
    check(blk[NJ_NDM_RLAST_BAD] == 0, msg);
    snprintf(msg, sizeof(msg), "iteration %u: %u beats neither OKAY nor SLVERR", i, bad_resp);
    check(bad_resp == 0, msg);
    snprintf(msg, sizeof(msg), "iteration %u: %u OKAY beats after an SLVERR beat", i,
             okay_after_err);
    check(okay_after_err == 0, msg);
    snprintf(msg, sizeof(msg), "iteration %u: %u OKAY beats differ from the pattern", i,
             bad_data);
    check(bad_data == 0, msg);
    check(blk[NJ_NDM_T_SET] != 0 && blk[NJ_NDM_T_CLEAR] != 0, "the ndmreset pulse was not sent");
    t_release = wait_release(RELEASE_POLLS);
    if (blk[NJ_NDM_T_SET] != 0 && blk[NJ_NDM_BEATS] == BEATS) {
        printf("PERF ndm_host_rburst_%u_last_beat_cycles %llu\n", i,
               (unsigned long long)(blk[NJ_NDM_T_LAST] - blk[NJ_NDM_T_SET]));
    }
    if (blk[NJ_NDM_T_SET] != 0 && t_release != 0) {
        printf("PERF ndm_host_rburst_%u_release_cycles %llu\n", i,
               (unsigned long long)(t_release - blk[NJ_NDM_T_SET]));
    }
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c = host_open_load(env);
    if (c == NULL) {
        return 1;
    }
    if (design_runs()) {
        debug_init();
    }
    /* After a failed iteration the port may hold what the failure left: stop there. */
    for (unsigned i = 0; i < ITERATIONS && !g_failed; i++) {
        one_iteration(i);
    }
    nj_close(c);
    return g_failed;
}
