/*
 * qch_ndmreset_drain: after an ndmreset under a host write whose AW was accepted and whose W
 * beats were still owed, the power controller's counts start again from the reset ports
 * (AXI chapter, the host slave's SoC-face drain: every AW accepted at s_axi is answered with
 * one B after its last W beat, owed W beats taken during the sequence are dropped, the
 * release waits for them; debug chapter: the power controller keeps its Q-channel state;
 * power chapter: QACTIVE sources, quiet condition, an idle cluster accepts 6 cycles after
 * QREQn is sampled low, 6 to 7 as the bench counts).
 *
 *  1. Every hart parked: a quiesce is accepted in 6 to 7 cycles (PERF
 *     qch_ndmreset_idle_accept_cycles); the agent stops the clock; the quiesce is ended.
 *  2. The same 4-beat INCR write completed (burst_buf, read back): QACTIVE is 0 and the
 *     next quiesce is accepted in 6 to 7 cycles (PERF qch_ndmreset_write_accept_cycles).
 *  3. The host starts a 4-beat INCR write to held_buf and holds its W beats (mailbox
 *     NJ_HOST_WRITE_AW_ONLY): only the AW handshake completes. 50 SoC cycles later QACTIVE
 *     is 1 (an accepted host transaction without its B).
 *  4. The debugger writes dmcontrol.ndmreset = 1 and, 20 SoC cycles later, 0. The host
 *     then sends the four W beats it owes (NJ_HOST_WRITE_W_OWED, words held_data) and
 *     waits for the write's one B, OKAY or SLVERR (the bench's port checker fails the test
 *     on a B before the last W beat or without an outstanding AW of its ID);
 *     dmstatus.ndmresetpending must then clear (polled) and allhavereset is acknowledged.
 *  5. 200 SoC cycles later, nothing offered at the SoC face: QACTIVE must be 0, and a
 *     quiesce must be accepted in 6 to 7 cycles (PERF qch_ndmreset_accept_cycles); a
 *     denial (QDENY after the 256-cycle drain timeout) or a timeout fails. The quiesce is
 *     ended.
 *  6. Every word of held_buf holds its initial value or its held_data word (the reset may
 *     have cut the write anywhere); the model saw held_data at the W handshakes, so the
 *     host writes held_buf again with its initial words (final-memory scoreboard exact).
 *     The host port works: a 4-beat burst into done_buf; hart 0 is woken, sums the four
 *     words (done_sum against the host's sum and the model) and returns EOC code 0.
 * Without a design (stand-alone model run) steps 1 to 5 are skipped.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "kernel_syms.h"
#include "nj_tb_dmi.h"

#define QCH_WAIT 2000u
#define TIMEOUT 2000000u
#define ACCEPT_MIN 6u
#define ACCEPT_MAX 7u
#define QCH_OP_RELEASE 1u
#define QCH_OP_QACTIVE 4u
#define NJ_DMS_NDMRESETPENDING (1u << 24)
#define NJ_DMS_ALLHAVERESET (1u << 19)

static unsigned qactive(void)
{
    unsigned resp = 0;
    return (unsigned)(qch_request(QCH_OP_QACTIVE, 0, &resp) & 1u);
}

/* A quiesce that must be accepted within ACCEPT_MIN to ACCEPT_MAX cycles; then ended. */
static void quiesce_checked(const char *what, const char *perf)
{
    char msg[200];
    unsigned resp = 0;
    uint64_t cycles = qch_request(QCH_OP_QUIESCE, QCH_WAIT, &resp);
    printf("HOST: quiesce %s: response %u after %llu cluster cycles\n", what, resp,
           (unsigned long long)cycles);
    snprintf(msg, sizeof(msg), "quiesce %s: %s after %llu cycles, expected an accept in %u to %u",
             what, resp == NJ_HOST_QCH_DENIED ? "QDENY" : resp == NJ_HOST_OKAY ? "accept" :
             "no answer", (unsigned long long)cycles, ACCEPT_MIN, ACCEPT_MAX);
    check(resp == NJ_HOST_OKAY && cycles >= ACCEPT_MIN && cycles <= ACCEPT_MAX, msg);
    if (resp == NJ_HOST_OKAY) {
        printf("PERF %s %llu\n", perf, (unsigned long long)cycles);
        qch_request(QCH_OP_RELEASE, QCH_WAIT, &resp);
        snprintf(msg, sizeof(msg), "end of the quiesce %s", what);
        check(resp == NJ_HOST_OKAY, msg);
    }
}

static void dmi_write_checked(uint32_t addr, uint32_t v, const char *what)
{
    check(nj_tb_dmi_write(addr, v) == 0, what);
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c = host_open_load(env);
    const int standalone = !design_runs();
    uint64_t words[4];
    uint64_t held_data[4];
    uint64_t held_init[4];
    uint64_t v64 = 0;
    uint32_t v = 0;
    unsigned resp = 0;
    unsigned n;
    char msg[160];
    if (c == NULL) {
        return 1;
    }
    for (unsigned i = 0; i < 4; i++) {
        held_init[i] = 0x1111ull * (i + 1u);
        held_data[i] = 0x4d00000000000000ull | (0x10u * (i + 1u));
    }
    if (!standalone) {
        /* 1. idle quiesce */
        quiesce_checked("with every hart parked", "qch_ndmreset_idle_accept_cycles");

        /* 2. a completed 4-beat write, then the same quiesce */
        for (unsigned i = 0; i < 4; i++) {
            words[i] = 0x5100000000000000ull | (i + 1u);
        }
        env->access(NJ_HOST_WRITE_BURST, NJ_SYM_burst_buf, 4, (uint64_t)(uintptr_t)words, &resp);
        check(resp == NJ_HOST_OKAY, "completed 4-beat write");
        for (unsigned i = 0; i < 4; i++) {
            check(nj_read_block(c, NJ_SYM_burst_buf - env->cluster_base + 8u * i, &v64, 8) ==
                      NJ_OK && v64 == words[i], "burst_buf read back");
        }
        delay(200);
        check(qactive() == 0, "QACTIVE after a completed 4-beat write");
        quiesce_checked("after a completed 4-beat write", "qch_ndmreset_write_accept_cycles");

        /* 3. a 4-beat write with its W beats held */
        check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "dmactive");
        env->access(NJ_HOST_WRITE_AW_ONLY, NJ_SYM_held_buf, 4, 0, &resp);
        check(resp == NJ_HOST_OKAY, "AW of the held write not accepted");
        delay(50);
        check(qactive() == 1, "QACTIVE with a host write's AW accepted and its W beats held");

        /* 4. ndmreset pulse: 1, then 0 twenty SoC cycles later; the owed W beats and the B */
        dmi_write_checked(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_NDMRESET, "ndmreset = 1");
        delay(20);
        dmi_write_checked(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE, "ndmreset = 0");
        v64 = env->access(NJ_HOST_WRITE_W_OWED, NJ_SYM_held_buf, 4,
                          (uint64_t)(uintptr_t)held_data, &resp);
        printf("HOST: the held write's B: response %u, %llu SoC cycles after its last W beat\n",
               resp, (unsigned long long)v64);
        snprintf(msg, sizeof(msg), "the held write's B: response %u, expected OKAY or SLVERR",
                 resp);
        check(resp == NJ_HOST_OKAY || resp == NJ_HOST_SLVERR, msg);
        for (n = 0; n < 100; n++) {
            check(nj_tb_dmi_read(NJ_DM_DMSTATUS, &v) == 0, "dmstatus read");
            if ((v & NJ_DMS_NDMRESETPENDING) == 0) {
                break;
            }
            delay(5);
        }
        check(n < 100, "dmstatus.ndmresetpending did not clear");
        check((v & NJ_DMS_ALLHAVERESET) != 0, "dmstatus.allhavereset after the ndmreset");
        dmi_write_checked(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_ACKHAVERESET,
                          "ackhavereset");

        /* 5. idle, nothing offered at the SoC face */
        delay(200);
        v = qactive();
        printf("HOST: QACTIVE %u, 200 SoC cycles after the ndmreset\n", v);
        check(v == 0, "QACTIVE is 1 200 SoC cycles after the ndmreset with nothing offered "
                      "at the SoC face");
        quiesce_checked("200 SoC cycles after the ndmreset", "qch_ndmreset_accept_cycles");
    }

    /* 6. held_buf: its initial words or the held write's; then written again */
    for (unsigned i = 0; i < 4 && !standalone; i++) {
        check(nj_read_block(c, NJ_SYM_held_buf - env->cluster_base + 8u * i, &v64, 8) ==
                  NJ_OK, "held_buf read");
        snprintf(msg, sizeof(msg), "held_buf word %u 0x%016llx: neither its initial word nor "
                 "the held write's", i, (unsigned long long)v64);
        check(v64 == held_init[i] || v64 == held_data[i], msg);
    }
    env->access(NJ_HOST_WRITE_BURST, NJ_SYM_held_buf, 4, (uint64_t)(uintptr_t)held_init, &resp);
    check(resp == NJ_HOST_OKAY, "held_buf written again with its initial words");

    /* the host port and hart 0 after the reset */
    for (unsigned i = 0; i < 4; i++) {
        words[i] = 0x100u * (i + 1u) + 7u;
    }
    env->access(NJ_HOST_WRITE_BURST, NJ_SYM_done_buf, 4, (uint64_t)(uintptr_t)words, &resp);
    check(resp == NJ_HOST_OKAY, "4-beat write after the ndmreset");
    run_hart0(c, TIMEOUT);
    check(nj_read_block(c, NJ_SYM_done_sum - env->cluster_base, &v64, 8) == NJ_OK, "done_sum");
    snprintf(msg, sizeof(msg), "done_sum 0x%llx, expected 0x%llx", (unsigned long long)v64,
             (unsigned long long)(words[0] + words[1] + words[2] + words[3]));
    check(v64 == words[0] + words[1] + words[2] + words[3], msg);
    nj_close(c);
    return g_failed;
}
