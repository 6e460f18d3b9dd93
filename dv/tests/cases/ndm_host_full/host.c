/*
 * ndm_host_full: an ndmreset while the path behind the host slave is full and its SoC-face
 * drain presents an AW (phase A) or a W beat (phase B) that the host bridge cannot take (AXI
 * chapter, nj_axi_sub_face_drain: in drain mode the bridge side sees no valid and no ready,
 * AW waits at s_axi and is accepted after the release, owed W beats are taken and dropped,
 * every accepted transaction is answered whole; reset sequence after ndmreset; debug
 * chapter, Reset and ndmreset). The debugger first sets dmactive and acknowledges the
 * power-on have-reset.
 *
 * Each phase writes its words and guard words with old content, then runs its writes with
 * NJ_HOST_WRITE_RUN_NDM (IDs 0 to 15 in turn, AWs back to back; B backpressure 30 %,
 * plusargs.txt):
 *  A. 40 single-beat writes (AWSIZE 3, INCR) to the 40 words at fl_buf, every W beat held:
 *     the cluster accepts AWs until the host bridge and the path behind it are full, the next
 *     AW stays presented at s_axi and the drain presents it to the bridge. 200 SoC cycles
 *     after the last AW handshake the debugger writes dmcontrol = 0x3 (ndmreset, dmactive)
 *     and, 20 cluster cycles after that write, 0x1; then the host sends the W beats it owes
 *     and the remaining AWs and W beats, and takes every B.
 *  B. 32 writes of 8 beats to the 256 words at fl_buf + 4 KiB, BREADY held low: the B path
 *     behind the host slave fills, then W, and the drain's W register holds a beat owed to an
 *     accepted AW. Once no W handshake has happened for 200 SoC cycles, the same pulse; then
 *     BREADY rises and the rest is sent.
 * Expected per phase: the bench's probe saw, in the cycle before drain mode rose, the host
 * bridge's SoC face with AWVALID and not AWREADY (A) or WVALID and not WREADY (B), else the
 * test fails ("scenario not reached"); every write exactly one B (the bench's port checker
 * fails the test on a B without an outstanding AW of its ID or before its last W beat), OKAY
 * or SLVERR; every word of an OKAY write its data, of an SLVERR write its data or its old
 * content; the guard words unchanged; ndmresetpending 0 within RELEASE_BOUND cluster cycles
 * of the write of ndmreset = 1 (polled by the bench), allhavereset set. Writes cut by the
 * reset may have written part of their data and the model saw every W beat at its handshake,
 * so the phase's words are then written again with known data and the final-memory
 * scoreboard compares exactly. Last, a plain 8-byte write and read through the driver.
 * +host_arg=a or +host_arg=b runs one phase only (default both).
 * PERF lines per phase: AWs accepted before the write of ndmreset = 1, the probe's AW and W
 * bits, OKAY and SLVERR writes, cluster cycles from that write to the poll that saw
 * ndmresetpending 0. Without a design (stand-alone model run) the old content, the rewrite and
 * the plain access only.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "../../common/nj_ndm_host.h"
#include "kernel_syms.h"

#define PAGE 4096u
#define MAX_BURST 256u
#define QUIET 200u
#define PULSE_GAP 20u     /* cluster cycles */
#define RELEASE_POLLS 400u
#define RELEASE_BOUND 1000u /* cluster cycles from the write of ndmreset = 1 */
#define PLAIN_WORD 1000u  /* word of fl_buf for the last plain access */

struct phase {
    const char *name;
    uint32_t addr;
    unsigned writes;
    unsigned beats;
    unsigned guard;
    unsigned hold;
    unsigned face; /* the probe bit of the scenario */
    const char *face_what;
};

static uint64_t blk[NJ_NDM_WORDS];
static uint64_t old_w[MAX_BURST * 2u];
static uint64_t got_w[MAX_BURST * 2u];
static uint64_t known_w[MAX_BURST * 2u];

static uint64_t word(unsigned phase, unsigned kind, unsigned i)
{
    return ((uint64_t)(0x0f000000u + (phase << 8) + kind) << 32) ^ ((uint64_t)i * 0x00010003u);
}

/* n words from w to addr in bursts of at most 256 beats (the regions do not cross 4 KiB). */
static void write_words(uint32_t addr, const uint64_t *w, unsigned n, const char *what)
{
    char msg[160];
    unsigned resp = 0;
    for (unsigned i = 0; i < n; i += MAX_BURST) {
        const unsigned len = (n - i < MAX_BURST) ? n - i : MAX_BURST;
        g_env->access(NJ_HOST_WRITE_BURST, addr + 8u * i, len, (uint64_t)(uintptr_t)(w + i),
                      &resp);
        snprintf(msg, sizeof(msg), "%s: response %u", what, resp);
        check(resp == NJ_HOST_OKAY, msg);
    }
}

/* The run, its checks and PERF lines. */
static void run_phase(nj_t *c, const struct phase *p, unsigned ph)
{
    const unsigned words = p->writes * p->beats;
    unsigned resp = 0;
    unsigned okay = 0;
    unsigned slverr = 0;
    unsigned bad_resp = 0;
    unsigned bad_okay = 0;
    unsigned bad_cut = 0;
    unsigned bad_guard = 0;
    uint64_t release = 0;
    char msg[240];
    for (unsigned w = 0; w < NJ_NDM_WORDS; w++) {
        blk[w] = 0;
    }
    blk[NJ_NDM_ID] = 0;
    blk[NJ_NDM_TRIGGER] = QUIET;
    blk[NJ_NDM_GAP] = PULSE_GAP;
    blk[NJ_NDM_WRITES] = p->writes;
    blk[NJ_NDM_WRITE_BEATS] = p->beats;
    blk[NJ_NDM_HOLD] = p->hold;
    for (unsigned i = 0; i < words; i++) {
        blk[NJ_NDM_DATA + i] = word(ph, 0xd1u, i);
    }
    g_env->access(NJ_HOST_WRITE_RUN_NDM, p->addr, 0, (uint64_t)(uintptr_t)blk, &resp);
    for (unsigned k = 0; k < p->writes; k++) {
        if (blk[NJ_NDM_RESP + k] == NJ_HOST_OKAY) {
            okay++;
        } else if (blk[NJ_NDM_RESP + k] == NJ_HOST_SLVERR) {
            slverr++;
        } else if (bad_resp++ == 0) {
            printf("HOST: phase %s: write %u (ID %u): response %llu\n", p->name, k, k & 0xfu,
                   (unsigned long long)blk[NJ_NDM_RESP + k]);
        }
    }
    printf("HOST: phase %s: %llu AWs and %llu W beats accepted before the ndmreset, face 0x%llx, "
           "%llu of %u B: %u OKAY, %u SLVERR\n", p->name,
           (unsigned long long)blk[NJ_NDM_AW_BEFORE], (unsigned long long)blk[NJ_NDM_W_BEFORE],
           (unsigned long long)blk[NJ_NDM_FACE], (unsigned long long)blk[NJ_NDM_B_TAKEN],
           p->writes, okay, slverr);
    printf("PERF ndm_host_full_%s_aw_before %llu\n", p->name,
           (unsigned long long)blk[NJ_NDM_AW_BEFORE]);
    printf("PERF ndm_host_full_%s_face_aw %u\n", p->name,
           (blk[NJ_NDM_FACE] & NJ_NDM_FACE_AW) ? 1u : 0u);
    printf("PERF ndm_host_full_%s_face_w %u\n", p->name,
           (blk[NJ_NDM_FACE] & NJ_NDM_FACE_W) ? 1u : 0u);
    printf("PERF ndm_host_full_%s_okay %u\n", p->name, okay);
    printf("PERF ndm_host_full_%s_slverr %u\n", p->name, slverr);
    snprintf(msg, sizeof(msg), "phase %s: scenario not reached (drain mode %s, the host "
             "bridge's SoC face 0x%llx: no %s)", p->name,
             (blk[NJ_NDM_FACE] & NJ_NDM_FACE_ROSE) ? "rose" : "did not rise",
             (unsigned long long)(blk[NJ_NDM_FACE] & 0x7u), p->face_what);
    check((blk[NJ_NDM_FACE] & NJ_NDM_FACE_ROSE) != 0 && (blk[NJ_NDM_FACE] & p->face) != 0, msg);
    snprintf(msg, sizeof(msg), "phase %s: %llu B for %u writes (response %u)", p->name,
             (unsigned long long)blk[NJ_NDM_B_TAKEN], p->writes, resp);
    check(resp != NJ_HOST_TIMEOUT && blk[NJ_NDM_B_TAKEN] == p->writes, msg);
    snprintf(msg, sizeof(msg), "phase %s: %u writes without a B of OKAY or SLVERR", p->name,
             bad_resp);
    check(bad_resp == 0, msg);
    if (blk[NJ_NDM_T_RELEASE] != 0 && blk[NJ_NDM_T_SET] != 0) {
        release = blk[NJ_NDM_T_RELEASE] - blk[NJ_NDM_T_SET];
        printf("PERF ndm_host_full_%s_release_cycles %llu\n", p->name,
               (unsigned long long)release);
    }
    snprintf(msg, sizeof(msg), "phase %s: ndmresetpending not 0 within %u cluster cycles of the "
             "write of ndmreset = 1 (polled: %llu)", p->name, RELEASE_BOUND,
             (unsigned long long)release);
    check(blk[NJ_NDM_T_RELEASE] != 0 && release <= RELEASE_BOUND, msg);
    wait_release(RELEASE_POLLS);
    check(nj_read_block(c, p->addr - g_env->cluster_base, got_w, 8u * (words + p->guard)) ==
          NJ_OK, "read of the phase's words");
    for (unsigned i = 0; i < words + p->guard; i++) {
        const uint64_t d = word(ph, 0xd1u, i);
        if (i >= words) {
            if (got_w[i] != old_w[i] && bad_guard++ == 0) {
                printf("HOST: phase %s: guard word %u 0x%016llx, expected 0x%016llx\n", p->name,
                       i, (unsigned long long)got_w[i], (unsigned long long)old_w[i]);
            }
        } else if (blk[NJ_NDM_RESP + i / p->beats] == NJ_HOST_OKAY) {
            if (got_w[i] != d && bad_okay++ == 0) {
                printf("HOST: phase %s: word %u of an OKAY write 0x%016llx, expected 0x%016llx\n",
                       p->name, i, (unsigned long long)got_w[i], (unsigned long long)d);
            }
        } else if (got_w[i] != d && got_w[i] != old_w[i] && bad_cut++ == 0) {
            printf("HOST: phase %s: word %u of an SLVERR write 0x%016llx: neither 0x%016llx nor "
                   "the old 0x%016llx\n", p->name, i, (unsigned long long)got_w[i],
                   (unsigned long long)d, (unsigned long long)old_w[i]);
        }
    }
    snprintf(msg, sizeof(msg), "phase %s: %u words of OKAY writes differ from their data",
             p->name, bad_okay);
    check(bad_okay == 0, msg);
    snprintf(msg, sizeof(msg), "phase %s: %u words of SLVERR writes hold neither their data "
             "nor their old content", p->name, bad_cut);
    check(bad_cut == 0, msg);
    snprintf(msg, sizeof(msg), "phase %s: %u guard words changed", p->name, bad_guard);
    check(bad_guard == 0, msg);
}

static void one_phase(nj_t *c, const struct phase *p, unsigned ph)
{
    const unsigned n = p->writes * p->beats + p->guard;
    char what[80];
    for (unsigned i = 0; i < n; i++) {
        old_w[i] = word(ph, 0xa0u, i);
    }
    snprintf(what, sizeof(what), "phase %s: old content", p->name);
    write_words(p->addr, old_w, n, what);
    if (design_runs()) {
        run_phase(c, p, ph);
    }
    for (unsigned i = 0; i < n; i++) {
        known_w[i] = word(ph, 0xd3u, i);
    }
    snprintf(what, sizeof(what), "phase %s: rewrite with known words", p->name);
    write_words(p->addr, known_w, n, what);
}

int nj_host_main(const nj_host_env_t *env)
{
    const struct phase phases[2] = {
        {"a", NJ_SYM_fl_buf, 40u, 1u, 24u, NJ_NDM_HOLD_W, NJ_NDM_FACE_AW,
         "AWVALID without AWREADY"},
        {"b", NJ_SYM_fl_buf + PAGE, 32u, 8u, 64u, NJ_NDM_HOLD_B, NJ_NDM_FACE_W,
         "WVALID without WREADY"},
    };
    const uint64_t plain = 0x0f0f5a5a00c0ffeeull;
    uint64_t v = 0;
    uint64_t arg = 0;
    unsigned run_a = 1;
    unsigned run_b = 1;
    unsigned resp = 0;
    nj_t *c = host_open_load(env);
    if (c == NULL) {
        return 1;
    }
    if (design_runs()) {
        arg = g_env->access(NJ_HOST_ARG, 0, 0, 0, &resp);
        if (arg == 'a' || arg == 'b') {
            run_a = (arg == 'a');
            run_b = (arg == 'b');
        } else {
            check(arg == 0 || arg == ('a' | ('b' << 8)), "+host_arg: a, b or ab");
        }
        debug_init();
    }
    /* After a failed phase the port may hold what the failure left: stop there. */
    if (run_a) {
        one_phase(c, &phases[0], 0);
    }
    if (run_b && !g_failed) {
        one_phase(c, &phases[1], 1);
    }
    check(nj_write_block(c, NJ_SYM_fl_buf + 8u * PLAIN_WORD - env->cluster_base, &plain, 8) ==
          NJ_OK, "plain write after the phases");
    check(nj_read_block(c, NJ_SYM_fl_buf + 8u * PLAIN_WORD - env->cluster_base, &v, 8) == NJ_OK,
          "plain read after the phases");
    check(v == plain, "the plain read returns the plain write's word");
    nj_close(c);
    return g_failed;
}
