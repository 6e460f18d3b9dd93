/*
 * ndm_host_wowed: an ndmreset while a host write's AW has been accepted and its W beats are
 * still owed (AXI chapter, the host slave's SoC-face drain: every accepted AW is answered
 * with one B after its last W beat, owed W beats taken during the sequence are dropped, the
 * release waits until every owed W beat has been taken; AXI rule: W beats belong to their
 * AW; debug chapter, Reset and ndmreset).
 *
 * Three iterations; iteration i, A = wo_buf + 64 i:
 *  1. The host writes A (8 words) with its old content and A + 4 KiB with other words.
 *  2. It starts an 8-beat INCR write (ID 3) to A and holds its W beats
 *     (NJ_HOST_WRITE_AW_ONLY): only the AW handshake completes.
 *  3. d SoC cycles later (d drawn from the seed in the i-th third of 5 to 50) the debugger
 *     writes dmcontrol.ndmreset = 1 and, 20 SoC cycles later, 0.
 *  4. After the write of 0 (not waiting for ndmresetpending: the sequence waits for the
 *     host) the host sends the eight W beats it owes, data D1 (NJ_HOST_WRITE_W_OWED), and
 *     waits for that write's B; then it writes 8 beats (ID 4, data D2) to A + 4 KiB.
 *  5. Expected: exactly one B for the first write, after its last W beat, OKAY or SLVERR
 *     (the bench's port checker fails the test on a B without an outstanding AW of its ID
 *     or before the last W beat); the second write OKAY; dmstatus.ndmresetpending clears;
 *     every word of A holds its D1 or its old value (nothing else); A + 4 KiB holds D2.
 *  6. The first write may have written any part of D1: the model saw D1 at the W
 *     handshakes, so the host writes A again with known words (D3) and the final-memory
 *     scoreboard compares both pages exactly.
 * PERF lines per iteration: d, the first write's BRESP, SoC cycles from its last W beat to its B,
 * the words of A holding D1, cluster cycles from the completion of the write of ndmreset = 1 to
 * the poll that saw ndmresetpending 0. The debugger first sets dmactive and acknowledges the
 * power-on have-reset, so each iteration's allhavereset shows its own ndmreset. Without a design
 * (stand-alone model run) steps 1 and 6 only.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "../../common/nj_ndm_host.h"
#include "kernel_syms.h"

#define ITERATIONS 3u
#define BEATS 8u
#define PAGE 4096u
#define D_MIN 5u
#define D_MAX 50u
#define PULSE_GAP 20u
#define RELEASE_POLLS 400u
#define HELD_ID 3u
#define NEXT_ID 4u

static uint64_t word(unsigned kind, unsigned i, unsigned j)
{
    return ((uint64_t)(0x0d000000u + kind) << 32) ^ ((uint64_t)(i + 1u) << 16) ^ (j + 1u);
}

static void burst(uint32_t addr, const uint64_t *w, unsigned size, const char *what)
{
    char msg[160];
    unsigned resp = 0;
    g_env->access(NJ_HOST_WRITE_BURST, addr, size, (uint64_t)(uintptr_t)w, &resp);
    snprintf(msg, sizeof(msg), "%s: response %u", what, resp);
    check(resp == NJ_HOST_OKAY, msg);
}

static void one_iteration(nj_t *c, unsigned i)
{
    const uint32_t a = NJ_SYM_wo_buf + 64u * i;
    uint64_t old_a[BEATS];
    uint64_t old_b[BEATS];
    uint64_t d1[BEATS];
    uint64_t d2[BEATS];
    uint64_t d3[BEATS];
    uint64_t v = 0;
    uint64_t t_set = 0;
    uint64_t t_clear = 0;
    uint64_t t_release;
    uint64_t b_cycles;
    unsigned resp = 0;
    unsigned d1_words = 0;
    unsigned bad = 0;
    unsigned d;
    char msg[200];
    for (unsigned j = 0; j < BEATS; j++) {
        old_a[j] = word(0xa0u, i, j);
        old_b[j] = word(0xb0u, i, j);
        d1[j] = word(0xd1u, i, j);
        d2[j] = word(0xd2u, i, j);
        d3[j] = word(0xd3u, i, j);
    }
    burst(a, old_a, BEATS, "old content of A");
    burst(a + PAGE, old_b, BEATS, "old content of A + 4 KiB");
    if (design_runs()) {
        d = pick_in_bin(D_MIN, D_MAX, i, ITERATIONS);
        g_env->access(NJ_HOST_WRITE_AW_ONLY, a, BEATS, NJ_HOST_AW_ID(HELD_ID), &resp);
        check(resp == NJ_HOST_OKAY, "AW of the write to A not accepted");
        delay(d);
        ndmreset_pulse_host(PULSE_GAP, &t_set, &t_clear);
        b_cycles = g_env->access(NJ_HOST_WRITE_W_OWED, a, BEATS, (uint64_t)(uintptr_t)d1,
                                 &resp);
        printf("HOST: iteration %u: ndmreset %u SoC cycles after the AW; the owed write's B: "
               "response %u, %llu SoC cycles after its last W beat\n", i, d, resp,
               (unsigned long long)b_cycles);
        printf("PERF ndm_host_wowed_%u_d %u\n", i, d);
        printf("PERF ndm_host_wowed_%u_bresp %u\n", i, resp);
        snprintf(msg, sizeof(msg), "iteration %u: the write owing its W beats (ID %u): "
                 "response %u, expected its B (OKAY or SLVERR)", i, HELD_ID, resp);
        check(resp == NJ_HOST_OKAY || resp == NJ_HOST_SLVERR, msg);
        if (resp == NJ_HOST_OKAY || resp == NJ_HOST_SLVERR) {
            printf("PERF ndm_host_wowed_%u_b_soc_cycles %llu\n", i,
                   (unsigned long long)b_cycles);
        }
        burst(a + PAGE, d2, BEATS | NJ_HOST_BURST_ID(NEXT_ID), "write of D2 to A + 4 KiB");
        t_release = wait_release(RELEASE_POLLS);
        if (t_release != 0) {
            printf("PERF ndm_host_wowed_%u_release_cycles %llu\n", i,
                   (unsigned long long)(t_release - t_set));
        }
        for (unsigned j = 0; j < BEATS; j++) {
            check(nj_read_block(c, a - g_env->cluster_base + 8u * j, &v, 8) == NJ_OK,
                  "read of A");
            if (v == d1[j]) {
                d1_words++;
            } else if (v != old_a[j] && bad++ == 0) {
                printf("HOST: iteration %u: A word %u 0x%016llx: neither D1 0x%016llx nor the "
                       "old 0x%016llx\n", i, j, (unsigned long long)v,
                       (unsigned long long)d1[j], (unsigned long long)old_a[j]);
            }
        }
        printf("PERF ndm_host_wowed_%u_a_d1_words %u\n", i, d1_words);
        snprintf(msg, sizeof(msg), "iteration %u: %u words of A hold neither D1 nor their "
                 "old content", i, bad);
        check(bad == 0, msg);
        bad = 0;
        for (unsigned j = 0; j < BEATS; j++) {
            check(nj_read_block(c, a + PAGE - g_env->cluster_base + 8u * j, &v, 8) == NJ_OK,
                  "read of A + 4 KiB");
            if (v != d2[j] && bad++ == 0) {
                printf("HOST: iteration %u: A + 4 KiB word %u 0x%016llx, expected D2 "
                       "0x%016llx (D1 0x%016llx)\n", i, j, (unsigned long long)v,
                       (unsigned long long)d2[j], (unsigned long long)d1[j]);
            }
        }
        snprintf(msg, sizeof(msg), "iteration %u: %u words of A + 4 KiB differ from D2", i,
                 bad);
        check(bad == 0, msg);
    }
    burst(a, d3, BEATS, "rewrite of A with known words");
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
        one_iteration(c, i);
    }
    nj_close(c);
    return g_failed;
}
