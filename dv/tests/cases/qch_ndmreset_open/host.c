/*
 * qch_ndmreset_open: an ndmreset while a hart's load is open at the SoC and the power
 * controller waits in REQUEST (power chapter: quiet condition, Q-channel states, deny
 * reasons, latencies; debug chapter, Reset and ndmreset; AXI chapter, reset sequence after
 * ndmreset: no quiesce accept while a transaction is open at the SoC, ndmresetpending until
 * the SoC has answered, every hart parked after the release, no ndmreset width assumed).
 *
 * The SoC memory behind the narrow master (plusargs: each answer 2,500 to 4,000 SoC cycles
 * after its AR) holds 0x44332211 at 0x3000_0000 and 0xa3a2a1a0 at 0x3000_0040. Each round:
 * program 1 (hart 0: lw from 0x3000_0000, its AR waited for at the SoC), then
 *  1. (first round) QREQn low with the load open: no accept, QDENY by the timeout
 *     (QCH_TIMEOUT 256: at least 262 cycles after QREQn falls, the chapter's figure);
 *  2. a background quiesce request whose QREQn falls OFFSET SoC cycles after the DMI write
 *     of dmcontrol.ndmreset = 1 is sent (offsets swept over the rounds, so that REQUEST is
 *     entered as the DM takes the write, the reset asserts and its first cycles pass);
 *     case A: ndmreset = 0 written 20 SoC cycles after the first write; case B: 1 and 0 in
 *     back-to-back DMI writes. QDENY is allowed (a DMI request pending in REQUEST is a deny
 *     reason; so is the timeout), an accept only once the SoC has answered the load;
 *  3. QREQn lowered again while the reset is held: no accept, QDENY by the timeout (at least
 *     261 cycles: the reset holds the host gate closed, so the drain count starts as
 *     REQUEST is entered);
 *  4. ndmresetpending clears only after the memory's R for the dropped load;
 *  5. nothing open: a quiesce is accepted in 6 to 7 cycles (the chapter's idle figure);
 *  6. case B only: hart 0 is parked (program 1 never stored), then program 2 is loaded and
 *     hart 0 woken: it runs from its boot address and its load from 0x3000_0040 returns its
 *     own word after its own R; EOC code 0; an ndmreset with nothing open parks it again.
 * Offsets: case A from 2 (QREQn falls as the DM takes the first write: QDENY by that DMI
 * request) to 5 (REQUEST entered after it, waiting as the reset asserts: QDENY by the second
 * write); case B 4, 6 and 8 (the DM takes the two writes about 10 cluster cycles apart:
 * REQUEST entered between them).
 * Every accept is checked by the Q-channel agent (no QACCEPTn fall while a SoC memory has
 * an unanswered request) and here from the probe's cycles: the accept's cluster cycle is
 * after the dropped load's R (converted with the bench's clocks, 500 and 400 MHz).
 * Without a design (stand-alone model run) only program 2 runs, with the data check.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "../../common/nj_soc_mem_host.h"
#include "kernel_syms.h"
#include "nj_tb_dmi.h"

#define EXT_FIRST 0x30000000u
#define EXT_SECOND 0x30000040u
#define WORD_FIRST 0x44332211u
#define WORD_SECOND 0xa3a2a1a0u
#define WORD_INIT 0x5a5a5a5au
#define AR_LIMIT 20000u
#define NDM_POST 8u         /* SoC cycles from the post to the ndmreset = 1 write */
#define NDM_GAP 20u         /* case A: SoC cycles between the two writes */
#define OFFSET_MIN_A 2u     /* QREQn posted this many SoC cycles after the DMI write */
#define OFFSET_MIN_B 4u
#define OFFSET_STEP_B 2u
#define ROUNDS_A 4u
#define ROUNDS_B 3u
#define PENDING_LIMIT 20000u
#define IDLE_LIMIT 10000u
#define QCH_LIMIT 20000u
#define POST_POLLS 200u
#define STORE_POLLS 4000u
#define TIMEOUT 2000000u
#define DENY_MIN 262u       /* QCH_TIMEOUT 256 + 6 */
#define DENY_MIN_HELD 261u  /* + 5: the reset holds the host gate closed at REQUEST */
#define ACCEPT_MIN 6u
#define ACCEPT_MAX 7u
#define QCH_OP_POST 5u
#define QCH_OP_POST_RESULT 6u
#define QCH_OP_FALL_CYCLE 7u
#define POST_DONE (1ull << 32)
#define CL_PER_SOC_NUM 5u   /* bench clocks: 1 SoC cycle = 5/4 cluster cycles */
#define CL_PER_SOC_DEN 4u

static uint32_t tcdm_off(const nj_host_env_t *env, uint32_t sym)
{
    return sym - env->cluster_base;
}

static void load_program(nj_t *c, const nj_host_env_t *env, uint32_t prog)
{
    check(nj_load(c, env->image, env->image_len) == NJ_OK, "image load");
    check(nj_write32(c, tcdm_off(env, NJ_SYM_prog_sel), prog) == NJ_OK, "prog_sel write");
}

static uint64_t cl_now(void)
{
    unsigned resp = 0;
    return g_env->access(NJ_HOST_NOW, 0, 0, 0, &resp);
}

static const char *resp_name(unsigned resp)
{
    return resp == NJ_HOST_OKAY ? "accept" : resp == NJ_HOST_QCH_DENIED ? "QDENY" : "no answer";
}

/* After an accept (QREQn fell at cluster cycle fall, accepted `cycles` later): the dropped
 * load's R must have come earlier (SoC cycles converted from a pair of present cycles). */
static void check_accept_after_answer(const char *what, uint64_t fall, uint64_t cycles)
{
    char msg[220];
    const uint64_t r1 = mem_query(NJ_MEM_NARROW, NJ_MEM_Q_R_CYCLE, EXT_FIRST);
    const uint64_t now_soc = mem_now();
    const uint64_t now_cl = cl_now();
    const uint64_t acc = fall + cycles;
    uint64_t r1_cl = 0;
    if (r1 != NJ_MEM_NO_CYCLE) {
        r1_cl = now_cl - (now_soc - r1) * CL_PER_SOC_NUM / CL_PER_SOC_DEN;
        printf("PERF qch_ndmreset_open_accept_after_answer_cycles %lld\n",
               (long long)(acc - r1_cl));
    }
    snprintf(msg, sizeof(msg), "%s: QACCEPTn fell at cluster cycle %llu, the SoC's R for the "
             "dropped load %s (cluster cycle %llu)", what, (unsigned long long)acc,
             r1 == NJ_MEM_NO_CYCLE ? "not yet sent" : "sent", (unsigned long long)r1_cl);
    check(r1 != NJ_MEM_NO_CYCLE && r1_cl < acc, msg);
}

/* A blocking quiesce with the reset held or the load open: no accept, QDENY by the timeout,
 * at least deny_min cycles after QREQn falls. */
static void quiesce_wait_deny(const char *what, unsigned deny_min)
{
    char msg[320];
    unsigned resp = 0;
    const uint64_t cycles = qch_request(QCH_OP_QUIESCE, QCH_LIMIT, &resp);
    printf("HOST: quiesce %s: %s after %llu cluster cycles\n", what, resp_name(resp),
           (unsigned long long)cycles);
    if (resp == NJ_HOST_OKAY) {
        unsigned rel = 0;
        unsigned r = 0;
        check_accept_after_answer(what, qch_request(QCH_OP_FALL_CYCLE, 0, &r), cycles);
        qch_request(QCH_OP_RELEASE, QCH_LIMIT, &rel);
    } else if (resp == NJ_HOST_QCH_DENIED) {
        printf("PERF qch_ndmreset_open_timeout_deny_cycles %llu\n", (unsigned long long)cycles);
    }
    snprintf(msg, sizeof(msg), "quiesce %s: %s after %llu cycles, expected QDENY by the "
             "timeout (at least %u)", what, resp_name(resp), (unsigned long long)cycles,
             deny_min);
    check(resp == NJ_HOST_QCH_DENIED && cycles >= deny_min, msg);
}

/* Nothing open: a quiesce accepted in ACCEPT_MIN to ACCEPT_MAX cycles, then ended. */
static void quiesce_idle(const char *what)
{
    char msg[200];
    unsigned resp = 0;
    unsigned rel = 0;
    const uint64_t cycles = qch_request(QCH_OP_QUIESCE, QCH_LIMIT, &resp);
    printf("HOST: quiesce %s: %s after %llu cluster cycles\n", what, resp_name(resp),
           (unsigned long long)cycles);
    if (resp == NJ_HOST_OKAY) {
        printf("PERF qch_ndmreset_open_idle_accept_cycles %llu\n", (unsigned long long)cycles);
        qch_request(QCH_OP_RELEASE, QCH_LIMIT, &rel);
        check(rel == NJ_HOST_OKAY, "end of the idle quiesce");
    }
    snprintf(msg, sizeof(msg), "quiesce %s: %s after %llu cycles, expected an accept in %u to "
             "%u", what, resp_name(resp), (unsigned long long)cycles, ACCEPT_MIN, ACCEPT_MAX);
    check(resp == NJ_HOST_OKAY && cycles >= ACCEPT_MIN && cycles <= ACCEPT_MAX, msg);
}

/* Waits for the background quiesce request; an accept must follow the SoC's answer. */
static void post_collect(const char *what, uint64_t t_post)
{
    unsigned resp = 0;
    unsigned rel = 0;
    uint64_t v = 0;
    unsigned n;
    for (n = 0; n < POST_POLLS; n++) {
        v = qch_request(QCH_OP_POST_RESULT, 0, &resp);
        if (v & POST_DONE) {
            break;
        }
        delay(20);
    }
    check((v & POST_DONE) != 0, "the background quiesce request did not complete");
    if ((v & POST_DONE) == 0) {
        return;
    }
    resp = (unsigned)((v >> 40) & 0xffu);
    const uint64_t cycles = v & 0xffffffffu;
    const uint64_t fall = qch_request(QCH_OP_FALL_CYCLE, 0, &rel);
    printf("HOST: quiesce %s: QREQn fell %lld cluster cycles after the post, %s after %llu "
           "cluster cycles\n", what, (long long)(fall - t_post), resp_name(resp),
           (unsigned long long)cycles);
    printf("PERF qch_ndmreset_open_%s_%s_cycles %llu\n", what,
           resp == NJ_HOST_OKAY ? "accept" : resp == NJ_HOST_QCH_DENIED ? "deny" : "none",
           (unsigned long long)cycles);
    check(resp == NJ_HOST_OKAY || resp == NJ_HOST_QCH_DENIED,
          "the background quiesce request had no answer");
    if (resp == NJ_HOST_OKAY) {
        check_accept_after_answer(what, fall, cycles);
        qch_request(QCH_OP_RELEASE, QCH_LIMIT, &rel);
        check(rel == NJ_HOST_OKAY, "end of the quiesce");
    }
}

/* Program 1 started; returns its AR's cycle at the SoC (NJ_MEM_NO_CYCLE: failed). */
static uint64_t start_program1(nj_t *c, const nj_host_env_t *env)
{
    load_program(c, env, 1);
    check(nj_wake(c, 0x1u) == NJ_OK, "wake of program 1");
    return mem_wait(NJ_MEM_NARROW, 0, EXT_FIRST, AR_LIMIT);
}

/* Steps 3 to 5 after the pulse. */
static void after_pulse(const char *what, uint64_t ar1)
{
    char msg[200];
    uint64_t released;
    uint64_t r1;
    snprintf(msg, sizeof(msg), "%s, QREQn lowered again while the reset is held", what);
    quiesce_wait_deny(msg, DENY_MIN_HELD);
    released = wait_ndmreset_release(PENDING_LIMIT);
    r1 = mem_query(NJ_MEM_NARROW, NJ_MEM_Q_R_CYCLE, EXT_FIRST);
    snprintf(msg, sizeof(msg), "%s: the ndmreset did not find the AR at 0x%08x open", what,
             EXT_FIRST);
    check(mem_query(NJ_MEM_NARROW, NJ_MEM_Q_MARK_RD_OPEN, 0) == 1, msg);
    printf("HOST: %s: AR %llu, ndmreset mark %llu, R %llu, ndmresetpending seen 0 at %llu "
           "(SoC cycles)\n", what, (unsigned long long)ar1,
           (unsigned long long)mem_query(NJ_MEM_NARROW, NJ_MEM_Q_MARK_CYCLE, 0),
           (unsigned long long)r1, (unsigned long long)released);
    if (r1 != NJ_MEM_NO_CYCLE && released != NJ_MEM_NO_CYCLE && released > r1) {
        printf("PERF qch_ndmreset_open_pending_after_answer_soc_cycles %llu\n",
               (unsigned long long)(released - r1));
    }
    snprintf(msg, sizeof(msg), "%s: ndmresetpending seen 0 at SoC cycle %llu, before the "
             "SoC's R for the dropped load (%s)", what, (unsigned long long)released,
             r1 == NJ_MEM_NO_CYCLE ? "not sent" : "later");
    check(r1 != NJ_MEM_NO_CYCLE && released != NJ_MEM_NO_CYCLE && r1 < released, msg);
    wait_mem_idle(NJ_MEM_NARROW, IDLE_LIMIT);
    snprintf(msg, sizeof(msg), "%s, with every request answered", what);
    quiesce_idle(msg);
}

/* Case B, step 6: hart 0 parked; program 2 runs from the boot address on its own answer. */
static void program2(nj_t *c, const nj_host_env_t *env, const char *what)
{
    char msg[200];
    uint32_t v = 0;
    uint64_t ar2, r2, seen;
    unsigned n;
    check(nj_read32(c, OFF_HART_STATUS, &v) == NJ_OK, "HART_STATUS read");
    snprintf(msg, sizeof(msg), "%s: hart 0 not parked after the release (HART_STATUS "
             "0x%08x)", what, v);
    check((v & (1u << NJ_CTRL_REGS__HART_STATUS__PARKED_bp)) != 0, msg);
    v = read_checked(c, NJ_SYM_loaded_word + 4u, "loaded_word[1]");
    snprintf(msg, sizeof(msg), "%s: program 1 stored 0x%08x after the ndmreset", what, v);
    check(v == WORD_INIT, msg);
    load_program(c, env, 2);
    check(nj_wake(c, 0x1u) == NJ_OK, "wake of program 2");
    ar2 = mem_wait(NJ_MEM_NARROW, 0, EXT_SECOND, AR_LIMIT);
    v = WORD_INIT;
    for (n = 0; n < STORE_POLLS && v == WORD_INIT; n++) {
        check(nj_read32(c, tcdm_off(env, NJ_SYM_loaded_word), &v) == NJ_OK,
              "loaded_word[0] read");
    }
    seen = mem_now();
    r2 = mem_query(NJ_MEM_NARROW, NJ_MEM_Q_R_CYCLE, EXT_SECOND);
    if (ar2 != NJ_MEM_NO_CYCLE && r2 != NJ_MEM_NO_CYCLE && r2 > ar2) {
        printf("PERF qch_ndmreset_open_second_load_soc_cycles %llu\n",
               (unsigned long long)(r2 - ar2));
    }
    snprintf(msg, sizeof(msg), "%s: loaded_word[0] 0x%08x, expected 0x%08x (0x%08x: the "
             "dropped load's word)", what, v, WORD_SECOND, WORD_FIRST);
    check(v == WORD_SECOND, msg);
    snprintf(msg, sizeof(msg), "%s: the load from 0x%08x completed before its own answer",
             what, EXT_SECOND);
    check(r2 != NJ_MEM_NO_CYCLE && r2 < seen, msg);
    poll_eoc_hart0(c);
    wait_mem_idle(NJ_MEM_NARROW, IDLE_LIMIT);
    /* hart 0 sleeps after its EOC: park it again for the next round (nothing open) */
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_NDMRESET) == 0,
          "ndmreset = 1 after program 2");
    delay(NDM_GAP);
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "ndmreset = 0");
    wait_ndmreset_release(PENDING_LIMIT);
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c = host_open(env);
    uint32_t v = WORD_INIT;
    unsigned resp = 0;
    char what[64];
    if (c == NULL) {
        return 1;
    }
    if (!design_runs()) {
        load_program(c, env, 2);
        run_hart0(c, TIMEOUT);
        v = read_checked(c, NJ_SYM_loaded_word, "loaded_word[0]");
        check(v == WORD_SECOND, "loaded_word[0] differs from 0xa3a2a1a0");
        nj_close(c);
        return g_failed;
    }
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "dmactive");

    /* Case A: a 20-cycle pulse, QREQn falling at a swept offset after the first write. */
    for (unsigned r = 0; r < ROUNDS_A; r++) {
        const unsigned offset = OFFSET_MIN_A + r;
        uint64_t ar1 = start_program1(c, env);
        uint64_t t_post;
        if (ar1 == NJ_MEM_NO_CYCLE) {
            break;
        }
        if (r == 0) {
            quiesce_wait_deny("with the load open at the SoC", DENY_MIN);
        }
        snprintf(what, sizeof(what), "a%u_offset%u", r, offset);
        t_post = cl_now();
        g_env->access(NJ_HOST_QCH, QCH_OP_POST, NDM_POST + offset, QCH_LIMIT, &resp);
        nj_tb_dmi_post(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_NDMRESET, NDM_POST);
        delay(NDM_POST + NDM_GAP);
        check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "ndmreset = 0");
        post_collect(what, t_post);
        after_pulse(what, ar1);
    }

    /* Case B: ndmreset 1 and 0 in back-to-back DMI writes. */
    for (unsigned r = 0; r < ROUNDS_B; r++) {
        const unsigned offset = OFFSET_MIN_B + OFFSET_STEP_B * r;
        const uint32_t addrs[2] = {NJ_DM_DMCONTROL, NJ_DM_DMCONTROL};
        const int writes[2] = {1, 1};
        uint64_t ar1 = start_program1(c, env);
        uint64_t t_post;
        if (ar1 == NJ_MEM_NO_CYCLE) {
            break;
        }
        snprintf(what, sizeof(what), "b%u_offset%u", r, offset);
        t_post = cl_now();
        g_env->access(NJ_HOST_QCH, QCH_OP_POST, offset, QCH_LIMIT, &resp);
        nj_tb_dmi_seq(2, addrs, writes, NJ_DMC_DMACTIVE | NJ_DMC_NDMRESET, NJ_DMC_DMACTIVE,
                      &resp);
        check(resp == 0, "back-to-back ndmreset writes");
        post_collect(what, t_post);
        after_pulse(what, ar1);
        program2(c, env, what);
    }
    nj_close(c);
    return g_failed;
}
