/*
 * ndm_stray_ext: an ndmreset while the SoC owes the answer to a hart's load on the narrow
 * master; after the release a new load from the SoC must complete on its own answer (debug
 * chapter, Reset and ndmreset: transactions outstanding at the ndmreset are dropped, the
 * SoC is not reset by it and answers every AR it accepted, after the release every hart is
 * parked; power chapter, quiet condition: every accepted AR has had its last R).
 *
 * The SoC memory behind the narrow master (plusargs: each answer 2,500 to 4,000 SoC cycles
 * after its AR, no backpressure) holds 0x44332211 at 0x3000_0000 and 0xa3a2a1a0 at
 * 0x3000_0040 (the kernel's .ext.data).
 *  1. Hart 0 runs program 1: lw t0, 0(s0) with s0 = 0x3000_0000. The debugger writes
 *     dmcontrol.ndmreset = 1 20 SoC cycles after that AR's handshake at the SoC face and 0
 *     twenty cycles later; dmstatus.ndmresetpending must clear within PENDING_LIMIT SoC
 *     cycles; allhavereset is acknowledged.
 *  2. The host loads the image again, selects program 2 and wakes hart 0: it loads the word
 *     at 0x3000_0040 and stores it to loaded_word[0], which the host polls until it changes.
 *  3. The stored word must be 0xa3a2a1a0, and the memory's last R beat for the AR at
 *     0x3000_0040 must come before the host saw the store (the load completed on its own
 *     answer). The cycle figures are printed.
 *  4. Once the word is stored the host lowers QREQn: an accept or a denial may follow, but
 *     the Q-channel agent fails the test if QACCEPTn falls while a SoC memory holds an
 *     unanswered request. Hart 0 must then report EOC code 0 and, once the memory has
 *     answered everything, a quiesce must be accepted.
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
#define NDM_AFTER_AR 20u
#define NDM_GAP 20u
#define PENDING_LIMIT 20000u
#define IDLE_LIMIT 10000u
#define QCH_LIMIT 20000u
#define STORE_POLLS 4000u
#define TIMEOUT 2000000u

static uint32_t tcdm_off(const nj_host_env_t *env, uint32_t sym)
{
    return sym - env->cluster_base;
}

/* Loads the image and selects program `prog` (prog_sel, initialized data of the image). */
static void load_program(nj_t *c, const nj_host_env_t *env, uint32_t prog)
{
    check(nj_load(c, env->image, env->image_len) == NJ_OK, "image load");
    check(nj_write32(c, tcdm_off(env, NJ_SYM_prog_sel), prog) == NJ_OK, "prog_sel write");
}

static void print_cycle(const char *what, uint64_t t)
{
    if (t == NJ_MEM_NO_CYCLE) {
        printf("HOST: %-44s none\n", what);
    } else {
        printf("HOST: %-44s SoC cycle %llu\n", what, (unsigned long long)t);
    }
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c = host_open(env);
    uint64_t ar1, ar2, r1, r2, seen, released;
    uint32_t v = WORD_INIT;
    unsigned n;
    char msg[200];
    if (c == NULL) {
        return 1;
    }
    if (!design_runs()) {
        load_program(c, env, 2);
        run_hart0(c, TIMEOUT);
        v = read_checked(c, NJ_SYM_loaded_word, "loaded_word[0]");
        snprintf(msg, sizeof(msg), "loaded_word[0] 0x%08x, expected 0x%08x", v, WORD_SECOND);
        check(v == WORD_SECOND, msg);
        nj_close(c);
        return g_failed;
    }

    /* 1. program 1, its load dropped by the ndmreset */
    load_program(c, env, 1);
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "dmactive");
    check(nj_wake(c, 0x1u) == NJ_OK, "wake of program 1");
    ar1 = mem_wait(NJ_MEM_NARROW, 0, EXT_FIRST, AR_LIMIT);
    if (ar1 == NJ_MEM_NO_CYCLE) {
        nj_close(c);
        return 1;
    }
    ndmreset_pulse(ar1 + NDM_AFTER_AR, NDM_GAP);
    released = wait_ndmreset_release(PENDING_LIMIT);
    snprintf(msg, sizeof(msg), "the ndmreset did not find the AR at 0x%08x open", EXT_FIRST);
    check(mem_query(NJ_MEM_NARROW, NJ_MEM_Q_MARK_RD_OPEN, 0) == 1, msg);

    /* 2. program 2 */
    load_program(c, env, 2);
    check(nj_wake(c, 0x1u) == NJ_OK, "wake of program 2");
    ar2 = mem_wait(NJ_MEM_NARROW, 0, EXT_SECOND, AR_LIMIT);
    v = WORD_INIT;
    for (n = 0; n < STORE_POLLS && v == WORD_INIT; n++) {
        check(nj_read32(c, tcdm_off(env, NJ_SYM_loaded_word), &v) == NJ_OK,
              "loaded_word[0] read");
    }
    seen = mem_now();
    check(v != WORD_INIT, "hart 0 did not store the loaded word");
    r1 = mem_query(NJ_MEM_NARROW, NJ_MEM_Q_R_CYCLE, EXT_FIRST);
    r2 = mem_query(NJ_MEM_NARROW, NJ_MEM_Q_R_CYCLE, EXT_SECOND);

    /* 3. figures and checks */
    print_cycle("AR at 0x30000000 (program 1)", ar1);
    print_cycle("ndmreset (SoC system reset asserted)",
                mem_query(NJ_MEM_NARROW, NJ_MEM_Q_MARK_CYCLE, 0));
    print_cycle("ndmresetpending seen 0", released);
    print_cycle("R for the AR at 0x30000000", r1);
    print_cycle("AR at 0x30000040 (program 2)", ar2);
    print_cycle("R for the AR at 0x30000040", r2);
    print_cycle("store seen by the host", seen);
    printf("HOST: loaded_word[0] 0x%08x (0x%08x expected, 0x%08x the dropped load's word)\n", v,
           WORD_SECOND, WORD_FIRST);
    if (ar2 != NJ_MEM_NO_CYCLE && r2 != NJ_MEM_NO_CYCLE) {
        printf("PERF ndm_stray_ext_second_load_soc_cycles %llu\n",
               (unsigned long long)(r2 - ar2));
    }
    if (r2 != NJ_MEM_NO_CYCLE && seen != NJ_MEM_NO_CYCLE && seen > r2) {
        printf("PERF ndm_stray_ext_store_after_answer_soc_cycles %llu\n",
               (unsigned long long)(seen - r2));
    }
    snprintf(msg, sizeof(msg), "loaded_word[0] 0x%08x, expected 0x%08x", v, WORD_SECOND);
    check(v == WORD_SECOND, msg);
    snprintf(msg, sizeof(msg), "the load from 0x%08x completed before its own answer "
             "(store seen at SoC cycle %llu, the memory's R %s)", EXT_SECOND,
             (unsigned long long)seen, r2 == NJ_MEM_NO_CYCLE ? "not yet sent" : "later");
    check(r2 != NJ_MEM_NO_CYCLE && r2 < seen, msg);

    /* 4. quiesce once stored, then once everything is answered */
    quiesce_try("once the word is stored", QCH_LIMIT);
    poll_eoc_hart0(c);
    wait_mem_idle(NJ_MEM_NARROW, IDLE_LIMIT);
    check(quiesce_try("once the SoC has answered everything", QCH_LIMIT) == NJ_HOST_OKAY,
          "no quiesce accept with every request answered");
    v = read_checked(c, NJ_SYM_loaded_word, "loaded_word[0]");
    nj_close(c);
    return g_failed;
}
