/*
 * dbg_halt_frep_body_trap: a halt request while the core waits for the line of an FREP body
 * that holds an illegal instruction (debug chapter, "FP subsystem and FREP on halt"; ISA
 * chapter, frep: an illegal body instruction traps and the core offloads one abort request).
 *
 * Hart 0 runs from external memory; the narrow master's memory answers each read 300 to 700
 * SoC cycles after its AR (plusargs.txt, latency drawn per burst from the seed, no gaps).
 * Round k (kernel.S, bt_rounds.h): frep.o with rs1 = BT_RS1_k (11, 3, 20) is the last word
 * of a 4 KiB page, its four-instruction body the next page's first line, a demand miss.
 * BT_AR_DELAY SoC cycles after that line's AR handshake the debugger writes
 * dmcontrol.haltreq (DMI, timed by the bench from the AR, armed before the wake or, for the
 * next round, while the hart is halted). Round 0 is the control with a legal fourth
 * instruction (fadd f4), rounds 1 and 2 have fld f4, 64(s0) there.
 * Expected, from the chapters:
 *  - The halt request aborts the loop the sequencer holds; the body words the core offloads
 *    after the abort are discarded with it, so f1, f3, f4, f5 keep their values (b + 1,
 *    b + 3, b + 4, b + 5, b = 100 (k + 1)) and the model drops the loop's FP instructions
 *    (4 (rs1 + 1) in the control; 2 in a trap round: without the halt only the two fadds
 *    before the trap would issue, once). dcsr.cause 3.
 *  - The halt point is not inside the frep window: control dpc = bt_after<k>, the
 *    instruction after the body; trap rounds: the fld traps (illegal instruction) and the
 *    handler's first instruction is the halt point, dpc = bt_trap.
 *  - The hart halts soon after the line arrives. Bound, debugger's view (cluster cycles from
 *    the haltreq write's completion to the dmstatus read that shows allhalted): BT_LAT_MAX
 *    = 1500. The line arrives at most 700 SoC (875 cluster) cycles after its AR, that is at
 *    most about 825 cycles after the request (written 40 SoC cycles after the AR); the rest
 *    is the refill's way into the core, four body words, the trap into a handler whose line
 *    the round's ecall left in the L1, and the FP subsystem's drain, all tens of cycles,
 *    plus one dmstatus poll. The 675 cycles left cover these with margin; a hart that never
 *    halts is reported BT_HALT_LIMIT cycles after the request and the test ends there.
 *    Measured from the line's last R beat at the memory agent, the same work must take at
 *    most BT_AFTER_LINE_MAX = 150 cycles: the FP subsystem's time-out abort (1024 cycles
 *    after the request) comes at least 200 cycles after a line answered within 700 SoC
 *    cycles, so a halt completed only by that time-out fails here.
 *  - After the resume the handler (mcause 2, mepc = the fld) returns past the load and the
 *    last fadd runs as an ordinary instruction: stored f5 = b + 7 in trap rounds, every
 *    other register unchanged; the control stores the unchanged values.
 * PERF lines per round: the halt latency (debugger's view), the line's answer after its AR
 * and the halt after the line's last R beat (cluster cycles); the bench's monitor adds the
 * latency at the hart's port (DBG line, PERF dbg_halt_latency_hart0_cycles).
 * Without a design (stand-alone model run) the kernel runs its rounds to the end unhalted.
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../common/nj_dbg_host.h"
#include "bt_rounds.h"
#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"

#define BT_AR_DELAY 40u          /* SoC cycles from the body line's AR to the haltreq write */
#define BT_LAT_MAX 1500u         /* cluster cycles, haltreq written to allhalted seen */
#define BT_AFTER_LINE_MAX 150u   /* cluster cycles, the line's last R beat to allhalted seen */
#define BT_HALT_LIMIT 20000u     /* cluster cycles watched before "not halted" */
#define BT_START_LIMIT 2000000u  /* cluster cycles for a round to reach its body line */
#define BT_HALTREQ (NJ_DMC_DMACTIVE | NJ_DMC_HALTREQ | NJ_DMC_HARTSEL(0))
#define BT_TIMEOUT 40000000u
#define BT_MCAUSE_ILLEGAL 2u
#define BT_MCAUSE_ECALL 11u

struct bt_round {
    const char *name;  /* PERF name part */
    unsigned load;     /* fourth body instruction: 1 fld (illegal), 0 fadd */
    uint32_t rs1;      /* frep count (repetitions minus 1) */
    uint32_t entry;    /* bt_round<k>: the round's ecall */
    uint32_t body;     /* bt_body<k>: the body's line, the watched AR address */
    uint32_t after;    /* bt_after<k> */
};

static const struct bt_round bt_rounds[BT_ROUNDS] = {
    {"legal", BT_LOAD_0, BT_RS1_0, NJ_SYM_bt_round0, NJ_SYM_bt_body0, NJ_SYM_bt_after0},
    {"trap_rs1_3", BT_LOAD_1, BT_RS1_1, NJ_SYM_bt_round1, NJ_SYM_bt_body1, NJ_SYM_bt_after1},
    {"trap_rs1_20", BT_LOAD_2, BT_RS1_2, NJ_SYM_bt_round2, NJ_SYM_bt_body2, NJ_SYM_bt_after2},
};

static uint64_t bt_now(void)
{
    unsigned resp = 0;
    return nj_host_env->access(NJ_HOST_NOW, 0, 0, 0, &resp);
}

/* A whole number in the FLEN format: FP64 bits, or FP32 bits NaN-boxed (FPR read) / plain
 * (memory word) when flen64 is 0. */
static uint64_t bt_fp(long v, unsigned flen64, int boxed)
{
    if (flen64) {
        double d = (double)v;
        uint64_t b;
        memcpy(&b, &d, sizeof(b));
        return b;
    } else {
        float f = (float)v;
        uint32_t w;
        memcpy(&w, &f, sizeof(w));
        return boxed ? (0xffffffff00000000ull | w) : w;
    }
}

static uint32_t bt_off(uint32_t sym)
{
    return sym - NJ_SYM__start;
}

/* One round, its halt request armed; arms the next round's before the resume. Returns 0 when
 * the hart did not halt (the test ends). */
static int bt_round_run(nj_t *c, unsigned k, unsigned flen64)
{
    const struct bt_round *r = &bt_rounds[k];
    const long b = 100 * (long)(k + 1);
    const long fval[4] = {b + 1, b + 3, b + 4, b + 5};
    const unsigned freg[4] = {1, 3, 4, 5};
    uint64_t t0;
    uint64_t t;
    uint64_t t_ar;
    uint64_t t_req = 0;
    uint64_t t_r;
    uint64_t lat;
    uint64_t dropped;
    uint64_t exp_drop;
    uint32_t v;
    uint32_t exp_dpc;
    int halted = 0;
    char what[240];

    t0 = bt_now();
    while ((t_req = nj_tb_ar_watch(1)) == 0 && bt_now() - t0 < BT_START_LIMIT) {
        dbg_delay(16);
    }
    if (t_req == 0) {
        snprintf(what, sizeof(what), "%s: no read of the body line 0x%08x within %u cycles",
                 r->name, r->body, BT_START_LIMIT);
        dbg_check(0, what);
        return 0;
    }
    t_ar = nj_tb_ar_watch(0);
    t = t_req;
    while (!halted && t - t_req <= BT_HALT_LIMIT) {
        uint32_t s = dmi_rd(NJ_DM_DMSTATUS);
        t = bt_now();
        halted = (s & NJ_DMS_ALLHALTED) != 0;
    }
    lat = t - t_req;
    t_r = nj_tb_ar_watch(2);
    printf("HOST: %s (rs1 %u): body line AR at cycle %llu, haltreq written %llu cycles later, "
           "line answered %llu cycles after its AR\n", r->name, r->rs1,
           (unsigned long long)t_ar, (unsigned long long)(t_req - t_ar),
           t_r ? (unsigned long long)(t_r - t_ar) : 0ull);
    if (!halted) {
        snprintf(what, sizeof(what),
                 "%s: hart 0 not halted %llu cycles after the halt request (expected within "
                 "%u)", r->name, (unsigned long long)lat, BT_LAT_MAX);
        printf("HOST: %s\n", what);
        printf("PERF dbg_halt_frep_body_%s_not_halted_cycles %llu\n", r->name,
               (unsigned long long)lat);
        dbg_check(0, what);
        dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HARTSEL(0));
        return 0;
    }
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HARTSEL(0));
    printf("HOST: %s: halted %llu cycles after the halt request, %lld after the line's last "
           "R beat\n", r->name, (unsigned long long)lat,
           t_r ? (long long)(t - t_r) : -1ll);
    printf("PERF dbg_halt_frep_body_%s_cycles %llu\n", r->name, (unsigned long long)lat);
    if (t_r) {
        printf("PERF dbg_halt_frep_body_%s_line_answer_cycles %llu\n", r->name,
               (unsigned long long)(t_r - t_ar));
        printf("PERF dbg_halt_frep_body_%s_after_line_cycles %lld\n", r->name,
               (long long)(t - t_r));
    }
    snprintf(what, sizeof(what), "%s: halt latency at most %u cycles", r->name, BT_LAT_MAX);
    dbg_checkv(lat <= BT_LAT_MAX, what, (uint32_t)lat, BT_LAT_MAX);
    dbg_check(t_r != 0 && t_r <= t, "the hart halted before its body line arrived");
    snprintf(what, sizeof(what), "%s: halt at most %u cycles after the line's last R beat",
             r->name, BT_AFTER_LINE_MAX);
    dbg_checkv(t_r != 0 && t - t_r <= BT_AFTER_LINE_MAX, what, (uint32_t)(t - t_r),
               BT_AFTER_LINE_MAX);

    v = dbg_rd32(0, CSR_DCSR, "dcsr read");
    dbg_checkv(DCSR_CAUSE(v) == 3u, "dcsr.cause after the halt request", DCSR_CAUSE(v), 3);
    v = dbg_rd32(0, CSR_DPC, "dpc read");
    exp_dpc = r->load ? NJ_SYM_bt_trap : r->after;
    snprintf(what, sizeof(what), "%s: dpc (%s)", r->name,
             r->load ? "the handler's first instruction" : "the instruction after the body");
    dbg_checkv(v == exp_dpc, what, v, exp_dpc);
    for (unsigned i = 0; i < 4; i++) {
        uint64_t f = 0;
        uint64_t e = bt_fp(fval[i], flen64, 1);
        uint32_t err = dbg_reg_read(0, NJ_CMD_REG_FPR(freg[i]), flen64 ? 3 : 2, &f);
        uint64_t m = flen64 ? ~0ull : 0xffffffffull;
        dbg_checkv(err == 0, "FPR read", err, 0);
        snprintf(what, sizeof(what), "%s: f%u after the halt (the body was discarded)",
                 r->name, freg[i]);
        dbg_checkv((f & m) == (e & m), what, (uint32_t)f, (uint32_t)e);
    }
    dropped = nj_tb_model_halt(0);
    exp_drop = r->load ? 2u : 4u * (r->rs1 + 1u);
    printf("HOST: %s: the model dropped %llu FP instructions\n", r->name,
           (unsigned long long)dropped);
    snprintf(what, sizeof(what), "%s: FP instructions discarded by the halt (model)", r->name);
    dbg_checkv(dropped == exp_drop, what, (uint32_t)dropped, (uint32_t)exp_drop);
    if (k + 1u < BT_ROUNDS) {
        nj_tb_dmi_post_on_ar(bt_rounds[k + 1u].body, NJ_DM_DMCONTROL, BT_HALTREQ, BT_AR_DELAY);
    }
    dbg_check(dbg_resume(0) != 0, "resume ack");
    return 1;
}

int nj_host_main(const nj_host_env_t *env)
{
    const unsigned flen64 = (env->cfg_sel == 0);
    nj_t *c;
    uint32_t rec[2 + 16];
    uint32_t res[BT_ROUNDS * 8];
    unsigned n = 0;
    char what[200];
    c = dbg_open_load(env);
    if (c == NULL) {
        return 1;
    }
    if (!nj_tb_dmi_available()) {
        return dbg_end_without_dmi(c, 1, BT_TIMEOUT);
    }
    dbg_init(env);
    nj_tb_dmi_post_on_ar(bt_rounds[0].body, NJ_DM_DMCONTROL, BT_HALTREQ, BT_AR_DELAY);
    dbg_check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    for (unsigned k = 0; k < BT_ROUNDS; k++) {
        if (!bt_round_run(c, k, flen64)) {
            nj_close(c);
            return 1;
        }
    }
    dbg_wait_eoc0(c, "EOC of hart 0 after the rounds");

    /* Trap records: each round's ecall, then the fld of a trap round. */
    dbg_check(nj_read_block(c, bt_off(NJ_SYM_bt_trap_rec), rec, sizeof(rec)) == NJ_OK,
              "bt_trap_rec read");
    for (unsigned k = 0; k < BT_ROUNDS; k++) {
        const struct bt_round *r = &bt_rounds[k];
        snprintf(what, sizeof(what), "%s: trap record %u: mcause (ecall)", r->name, n);
        dbg_checkv(rec[2 + 2 * n] == BT_MCAUSE_ECALL, what, rec[2 + 2 * n], BT_MCAUSE_ECALL);
        snprintf(what, sizeof(what), "%s: trap record %u: mepc (ecall)", r->name, n);
        dbg_checkv(rec[3 + 2 * n] == r->entry, what, rec[3 + 2 * n], r->entry);
        n++;
        if (r->load) {
            snprintf(what, sizeof(what), "%s: trap record %u: mcause (fld in the body)",
                     r->name, n);
            dbg_checkv(rec[2 + 2 * n] == BT_MCAUSE_ILLEGAL, what, rec[2 + 2 * n],
                       BT_MCAUSE_ILLEGAL);
            snprintf(what, sizeof(what), "%s: trap record %u: mepc (fld in the body)", r->name,
                     n);
            dbg_checkv(rec[3 + 2 * n] == r->body + 8u, what, rec[3 + 2 * n], r->body + 8u);
            n++;
        }
    }
    dbg_checkv(rec[0] == n, "number of traps", rec[0], n);

    /* Stored registers after the resume: the last fadd ran once in a trap round. */
    dbg_check(nj_read_block(c, bt_off(NJ_SYM_bt_result), res, sizeof(res)) == NJ_OK,
              "bt_result read");
    for (unsigned k = 0; k < BT_ROUNDS; k++) {
        const struct bt_round *r = &bt_rounds[k];
        const long b = 100 * (long)(k + 1);
        const long e[4] = {b + 1, b + 3, b + 4, b + 5 + (r->load ? 2 : 0)};
        const unsigned freg[4] = {1, 3, 4, 5};
        for (unsigned i = 0; i < 4; i++) {
            uint64_t got = res[8 * k + 2 * i];
            uint64_t exp = bt_fp(e[i], flen64, 0);
            if (flen64) {
                got |= (uint64_t)res[8 * k + 2 * i + 1] << 32;
            }
            snprintf(what, sizeof(what), "%s: stored f%u after the resume", r->name, freg[i]);
            dbg_checkv(got == exp, what, (uint32_t)(got >> (flen64 ? 32 : 0)),
                       (uint32_t)(exp >> (flen64 ? 32 : 0)));
        }
    }
    nj_close(c);
    return dbg_failed;
}
