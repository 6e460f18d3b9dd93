/*
 * ndm_host_rwait: an ndmreset while a host read's R beat is presented and the host holds
 * RREADY low (AXI chapter, the host slave's SoC-face drain: a B or R beat presented and not
 * taken when the drain begins keeps its payload until its handshake, and the reset
 * sequence's release waits until everything accepted is answered; AXI rule: a VALID stays
 * asserted with its payload until the handshake; debug chapter, Reset and ndmreset).
 *
 * Three iterations; iteration i:
 *  1. The host writes word i of rw_buf with the iteration's own value (a single 64-bit
 *     write).
 *  2. It reads that word (one beat, ARSIZE 3, ID from the seed) with RREADY low
 *     (NJ_HOST_READ_HOLD_NDM). d SoC cycles after RVALID rises (d drawn from the seed in
 *     the i-th third of 0 to 20) the bench's DMI agent writes dmcontrol.ndmreset = 1 and,
 *     20 SoC cycles after that write completed, 0; once the write of 0 has completed the
 *     host raises RREADY (it does not wait for ndmresetpending: the sequence waits for the
 *     host).
 *  3. Expected: RVALID never withdrawn before the handshake and RID, RDATA, RRESP, RLAST
 *     unchanged meanwhile (the bench's port checker fails the test otherwise); the beat is
 *     OKAY with the value of step 1, or SLVERR, with RLAST.
 *  4. dmstatus.ndmresetpending, read by the bench after the write of 0 and before RREADY
 *     rises, is 1 (the release waits for the beat); it clears after the handshake
 *     (polled); allhavereset is set and acknowledged.
 * PERF lines per iteration: d, the SoC cycles RVALID was presented, the response, cluster cycles
 * from the completion of the write of ndmreset = 1 to the handshake and to the poll that saw
 * ndmresetpending 0. The debugger first sets dmactive and acknowledges the power-on have-reset, so
 * each iteration's allhavereset shows its own ndmreset. Without a design (stand-alone model run)
 * only step 1 is made.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "../../common/nj_ndm_host.h"
#include "kernel_syms.h"

#define ITERATIONS 3u
#define D_MIN 0u
#define D_MAX 20u
#define PULSE_GAP 20u
#define RELEASE_POLLS 400u

static uint64_t blk[NJ_NDM_WORDS];

static void one_iteration(unsigned i)
{
    const uint32_t addr = NJ_SYM_rw_buf + 8u * i;
    const uint64_t value = 0x3c3c00005a5a0000ull ^ ((uint64_t)(i + 1u) * 0x0011002200330044ull);
    unsigned resp = 0;
    unsigned d;
    uint64_t t_release;
    char msg[200];
    g_env->access(NJ_HOST_WRITE, addr, 8, value, &resp);
    check(resp == NJ_HOST_OKAY, "write of the word to read");
    if (!design_runs()) {
        return;
    }
    d = pick_in_bin(D_MIN, D_MAX, i, ITERATIONS);
    for (unsigned w = 0; w < NJ_NDM_WORDS; w++) {
        blk[w] = 0;
    }
    blk[NJ_NDM_ID] = bench_random() & 0xfu;
    blk[NJ_NDM_TRIGGER] = d;
    blk[NJ_NDM_GAP] = PULSE_GAP;
    g_env->access(NJ_HOST_READ_HOLD_NDM, addr, 8, (uint64_t)(uintptr_t)blk, &resp);
    printf("HOST: iteration %u: ndmreset %u SoC cycles after RVALID rose: %llu beat, RRESP "
           "%llu, data 0x%016llx (0x%016llx written), RVALID presented %llu SoC cycles "
           "(to the handshake or its withdrawal), "
           "withdrawn %llu times\n", i, d, (unsigned long long)blk[NJ_NDM_BEATS],
           (unsigned long long)blk[NJ_NDM_RESP], (unsigned long long)blk[NJ_NDM_DATA],
           (unsigned long long)value, (unsigned long long)blk[NJ_NDM_RVALID_WAIT],
           (unsigned long long)blk[NJ_NDM_WITHDRAWN]);
    printf("PERF ndm_host_rwait_%u_d %u\n", i, d);
    printf("PERF ndm_host_rwait_%u_rvalid_soc_cycles %llu\n", i,
           (unsigned long long)blk[NJ_NDM_RVALID_WAIT]);
    printf("PERF ndm_host_rwait_%u_rresp %llu\n", i, (unsigned long long)blk[NJ_NDM_RESP]);
    printf("PERF ndm_host_rwait_%u_withdrawn %llu\n", i,
           (unsigned long long)blk[NJ_NDM_WITHDRAWN]);
    snprintf(msg, sizeof(msg), "iteration %u: RVALID withdrawn %llu times before the "
             "handshake", i, (unsigned long long)blk[NJ_NDM_WITHDRAWN]);
    check(blk[NJ_NDM_WITHDRAWN] == 0, msg);
    snprintf(msg, sizeof(msg), "iteration %u: no R beat after RREADY rose (response %u)", i,
             resp);
    check(resp != NJ_HOST_TIMEOUT && blk[NJ_NDM_BEATS] == 1, msg);
    if (blk[NJ_NDM_BEATS] == 1) {
        snprintf(msg, sizeof(msg), "iteration %u: RRESP %llu, expected OKAY or SLVERR", i,
                 (unsigned long long)blk[NJ_NDM_RESP]);
        check(blk[NJ_NDM_RESP] == NJ_HOST_OKAY || blk[NJ_NDM_RESP] == NJ_HOST_SLVERR, msg);
        snprintf(msg, sizeof(msg), "iteration %u: OKAY beat 0x%016llx, expected 0x%016llx",
                 i, (unsigned long long)blk[NJ_NDM_DATA], (unsigned long long)value);
        check(blk[NJ_NDM_RESP] != NJ_HOST_OKAY || blk[NJ_NDM_DATA] == value, msg);
        check(blk[NJ_NDM_RLAST_BAD] == 0, "the single beat without RLAST");
    }
    check(blk[NJ_NDM_T_SET] != 0 && blk[NJ_NDM_T_CLEAR] != 0, "the ndmreset pulse was not sent");
    t_release = wait_release(RELEASE_POLLS);
    if (blk[NJ_NDM_T_SET] != 0 && blk[NJ_NDM_BEATS] == 1) {
        printf("PERF ndm_host_rwait_%u_handshake_cycles %llu\n", i,
               (unsigned long long)(blk[NJ_NDM_T_LAST] - blk[NJ_NDM_T_SET]));
    }
    if (blk[NJ_NDM_T_SET] != 0 && t_release != 0) {
        printf("PERF ndm_host_rwait_%u_release_cycles %llu\n", i,
               (unsigned long long)(t_release - blk[NJ_NDM_T_SET]));
    }
    snprintf(msg, sizeof(msg), "iteration %u: ndmresetpending 0 before RREADY rose (the "
             "release did not wait for the presented R beat)", i);
    check(blk[NJ_NDM_PENDING_BEFORE] == 1, msg);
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
