/* nj_dbg_fp_wait_host.h: the host program of the tests "halt request while execute waits
 * behind the FP subsystem" (dbg_halt_fp_wait_frep, _credit, _stream), on the helpers of
 * nj_dbg_host.h. Rules (debug chapter, "FP subsystem and FREP on halt"): a halt request
 * while the FP sequencer holds an FREP loop raises the FP debug abort (nj_fpstat ABORTED,
 * CAUSE 4); without a loop the abort comes when the FP subsystem is still not idle 1024
 * cycles after the halt request; either way the halt completes.
 *
 * Kernel interface (hart 0): fpw_flags[0] = 1 when its integer spin spin0 (spin0 ..
 * spin0_end) starts, fpw_flags[1] = 1 just before the FP phase; fpw_after_fence is the
 * instruction after the phase's fence, fpw_list the first FP instruction after the loop
 * body (case credit); after the resume the kernel stores the accumulator (f4, or f5 for the
 * stream case) and fcsr in fpw_result and returns 0.
 *
 *  1. Baseline: hart 0 is halted in spin0 (FP subsystem idle, 4 cycles at the hart's port
 *     by the chapter's latency table) and resumed. The debugger's view of a halt (cluster
 *     cycles from before the haltreq write to the dmstatus read that shows allhalted) is
 *     that latency plus the DMI's; the baseline's figure B gives the DMI's share.
 *  2. The FP phase: HALT_DELAY cluster cycles after fpw_flags[1] is seen, haltreq; the hart
 *     must halt within lat_max + 2000 cycles (else the test fails at once: the hart is not
 *     halted). The hart's latency is estimated as L - B + 4 (L the debugger's view) and
 *     must lie in [lat_min, lat_max] (PERF dbg_halt_fp_wait_<name>_cycles).
 *  3. Halted: dcsr.cause 3, dpc as the entry rule gives it (the instruction after the
 *     fence, or for the credit case the instruction after the one waiting in execute, in
 *     fpw_list), nj_fpstat 0x12 (ABORTED, CAUSE 4), fcsr 0. Loop cases: the accumulator f4
 *     holds m, the number of fadd f4, f4, f1 that issued (every FP instruction of the
 *     phase is that one), 0 < m < reps; the model follows the halt and must drop exactly
 *     reps + k - m FP instructions (k offloaded from fpw_list before dpc). Stream case:
 *     f5 unchanged (0: the fadd was discarded).
 *  4. Resume (resume ack), EOC code 0; fpw_result: f4 = m + list - k (the rest of the list
 *     runs after the resume), or f5 = 0; fcsr 0.
 * Without a design (stand-alone model run) the kernel runs to its end. */
#ifndef NJ_DBG_FP_WAIT_HOST_H
#define NJ_DBG_FP_WAIT_HOST_H

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "nj_dbg_host.h"

#define FPW_CSR_FCSR 0x003u
#define FPW_CSR_FPSTAT 0x7c1u
#define FPW_FPSTAT_ABORTED_DEBUG 0x12u
#define FPW_HART_LAT_IDLE 4u     /* debug chapter: running hart, FP subsystem idle */
#define FPW_LATE 2000u           /* cycles past lat_max watched before "not halted" */
#define FPW_FLAG_POLLS 4000u
#define FPW_TIMEOUT 40000000u

struct fpw_case {
    const char *name;     /* PERF name part */
    uint32_t reps;        /* FREP repetitions (rs1 + 1); 0: no loop (stream case) */
    uint32_t list;        /* FP instructions after the loop body (fpw_list) */
    unsigned acc;         /* accumulator register: 4 (loop cases) or 5 (stream case) */
    uint32_t delay;       /* cluster cycles from the FP phase's flag to the halt request */
    uint32_t lat_min;     /* bounds of the hart's halt latency (cluster cycles) */
    uint32_t lat_max;
    uint32_t sym_start;   /* NJ_SYM__start */
    uint32_t sym_flags;   /* fpw_flags */
    uint32_t sym_spin0;   /* spin0, spin0_end */
    uint32_t sym_spin0_end;
    uint32_t sym_after_fence;
    uint32_t sym_list;    /* fpw_list (credit case), else 0 */
    uint32_t sym_result;  /* fpw_result: accumulator (8 bytes), fcsr (4) */
};

static uint64_t fpw_now(void)
{
    unsigned resp = 0;
    return nj_host_env->access(NJ_HOST_NOW, 0, 0, 0, &resp);
}

/* Integer value of an FP register holding a small whole number (FLEN 64: double, else a
 * NaN-boxed single); -1 if it is not one. */
static long fpw_count(uint64_t bits, unsigned flen64)
{
    if (flen64) {
        double d;
        memcpy(&d, &bits, sizeof(d));
        return (d >= 0.0 && d < 1e7 && d == (double)(long)d) ? (long)d : -1;
    } else {
        float f;
        uint32_t w = (uint32_t)bits;
        memcpy(&f, &w, sizeof(f));
        return (f >= 0.0f && f < 1e7f && f == (float)(long)f) ? (long)f : -1;
    }
}

/* haltreq to hart h, dmstatus polled until allhalted or limit cluster cycles have passed;
 * *lat: cycles from before the haltreq write to the read that showed allhalted. The halt
 * request bit is cleared afterwards in either case. Returns 1 when halted. */
static int fpw_halt_timed(unsigned h, uint64_t limit, uint64_t *lat)
{
    const uint64_t t0 = fpw_now();
    int halted = 0;
    uint64_t t = t0;
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HALTREQ | NJ_DMC_HARTSEL(h));
    while (!halted && t - t0 <= limit) {
        uint32_t s = dmi_rd(NJ_DM_DMSTATUS);
        t = fpw_now();
        halted = (s & NJ_DMS_ALLHALTED) != 0;
    }
    *lat = t - t0;
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HARTSEL(h));
    return halted;
}

static int fpw_wait_flag(nj_t *c, const struct fpw_case *k, unsigned i, const char *what)
{
    uint32_t v = 0;
    for (unsigned n = 0; n < FPW_FLAG_POLLS; n++) {
        dbg_check(nj_read32(c, k->sym_flags + 4u * i - k->sym_start, &v) == NJ_OK, "flag read");
        if (v == 1u) {
            return 1;
        }
    }
    dbg_check(0, what);
    return 0;
}

static int fpw_run(const nj_host_env_t *env, const struct fpw_case *k)
{
    const unsigned flen64 = (env->cfg_sel == 0);
    const uint64_t fmask = flen64 ? ~0ull : 0xffffffffull;
    nj_t *c;
    uint32_t v;
    uint32_t exp;
    uint64_t base = 0;
    uint64_t lat = 0;
    uint64_t t;
    uint64_t acc = 0;
    uint64_t res[2];
    uint64_t dropped;
    unsigned resp = 0;
    long est;
    long m = 0;
    uint32_t offl = 0;
    char what[200];
    c = dbg_open_load(env);
    if (c == NULL) {
        return 1;
    }
    dbg_check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    if (!nj_tb_dmi_available()) {
        return dbg_end_without_dmi(c, 0, FPW_TIMEOUT);
    }
    dbg_init(env);

    /* 1. baseline */
    if (!fpw_wait_flag(c, k, 0, "hart 0 did not start spin0")) {
        nj_close(c);
        return 1;
    }
    dbg_check(fpw_halt_timed(0, FPW_LATE, &base), "baseline: hart 0 did not halt in spin0");
    v = dbg_rd32(0, CSR_DPC, "dpc read (baseline)");
    dbg_checkv(v >= k->sym_spin0 && v <= k->sym_spin0_end, "baseline: dpc inside spin0", v,
               k->sym_spin0);
    printf("HOST: baseline halt in spin0: %llu cycles from the haltreq write to allhalted\n",
           (unsigned long long)base);
    printf("PERF dbg_halt_fp_wait_%s_baseline_debugger_cycles %llu\n", k->name,
           (unsigned long long)base);
    dbg_resume(0);

    /* 2. the FP phase */
    if (!fpw_wait_flag(c, k, 1, "hart 0 did not start its FP phase")) {
        nj_close(c);
        return 1;
    }
    t = fpw_now();
    while (fpw_now() - t < k->delay) {
        dbg_delay(8);
    }
    printf("HOST: halt request %llu cycles after the FP phase's flag was read\n",
           (unsigned long long)(fpw_now() - t));
    if (!fpw_halt_timed(0, k->lat_max + FPW_LATE + base, &lat)) {
        snprintf(what, sizeof(what),
                 "%s: hart 0 not halted %llu cycles after the halt request (expected within "
                 "%u at the hart)", k->name, (unsigned long long)lat, k->lat_max);
        dbg_check(0, what);
        printf("HOST: %s\n", what);
        nj_close(c);
        return 1;
    }
    est = (long)lat - (long)base + (long)FPW_HART_LAT_IDLE;
    printf("HOST: %s: halted, debugger view %llu cycles, hart latency about %ld cycles\n",
           k->name, (unsigned long long)lat, est);
    printf("PERF dbg_halt_fp_wait_%s_debugger_cycles %llu\n", k->name, (unsigned long long)lat);
    printf("PERF dbg_halt_fp_wait_%s_cycles %ld\n", k->name, est);
    snprintf(what, sizeof(what), "%s: halt latency (estimate L - B + 4) at most %u cycles",
             k->name, k->lat_max);
    dbg_checkv(est <= (long)k->lat_max, what, (uint32_t)est, k->lat_max);
    snprintf(what, sizeof(what), "%s: halt latency (estimate L - B + 4) at least %u cycles",
             k->name, k->lat_min);
    dbg_checkv(est >= (long)k->lat_min, what, (uint32_t)est, k->lat_min);

    /* 3. halted state */
    v = dbg_rd32(0, CSR_DCSR, "dcsr read");
    dbg_checkv(DCSR_CAUSE(v) == 3u, "dcsr.cause after the halt request", DCSR_CAUSE(v), 3);
    v = dbg_rd32(0, CSR_DPC, "dpc read");
    printf("HOST: dpc 0x%08x\n", v);
    if (k->list) {
        dbg_checkv(v >= k->sym_list + 4u && v <= k->sym_list + 4u * k->list &&
                       ((v - k->sym_list) & 3u) == 0,
                   "dpc: the instruction after the one waiting for a credit (in fpw_list)", v,
                   k->sym_list + 4u);
        if (v >= k->sym_list && v <= k->sym_list + 4u * k->list) {
            offl = (v - k->sym_list) / 4u;
        }
        printf("HOST: %u of the %u FP instructions after the loop were offloaded before dpc\n",
               offl, k->list);
    } else {
        dbg_checkv(v == k->sym_after_fence, "dpc: the instruction after the waiting fence", v,
                   k->sym_after_fence);
    }
    v = dbg_rd32(0, FPW_CSR_FPSTAT, "nj_fpstat read");
    dbg_checkv(v == FPW_FPSTAT_ABORTED_DEBUG, "nj_fpstat after the halt (ABORTED, CAUSE 4)", v,
               FPW_FPSTAT_ABORTED_DEBUG);
    v = dbg_rd32(0, FPW_CSR_FCSR, "fcsr read");
    dbg_checkv(v == 0u, "fcsr after the halt (exact additions)", v, 0);
    v = dbg_reg_read(0, NJ_CMD_REG_FPR(k->acc), flen64 ? 3 : 2, &acc);
    dbg_checkv(v == 0, "FPR read", v, 0);
    dropped = env->access(NJ_HOST_MODEL_HALT, 0, 0, 0, &resp);
    printf("HOST: the model dropped %llu FP instructions\n", (unsigned long long)dropped);
    if (k->reps) {
        m = fpw_count(acc, flen64);
        printf("HOST: f4 = %ld: additions issued before the abort (of %u repetitions)\n", m,
               k->reps);
        printf("PERF dbg_halt_fp_wait_%s_reps_issued %ld\n", k->name, m);
        dbg_checkv(m > 0 && m < (long)k->reps, "f4: the abort fell inside the loop",
                   (uint32_t)m, 1);
        exp = k->reps + offl - (uint32_t)m;
        dbg_checkv(m > 0 && dropped == exp, "FP instructions discarded by the halt (model)",
                   (uint32_t)dropped, exp);
    } else {
        dbg_checkv((acc & fmask) == 0, "f5 after the discarded fadd", (uint32_t)acc, 0);
    }

    /* 4. resume and the kernel's end */
    dbg_check(dbg_resume(0) != 0, "resume ack");
    dbg_wait_eoc0(c, "EOC of hart 0 after the resume");
    dbg_check(nj_read_block(c, k->sym_result - k->sym_start, res, sizeof(res)) == NJ_OK,
              "fpw_result read");
    if (k->reps) {
        long f = fpw_count(res[0], flen64);
        long fe = m + (long)k->list - (long)offl;
        dbg_checkv(f == fe, "stored f4 (the rest of the list after the resume)", (uint32_t)f,
                   (uint32_t)fe);
    } else {
        dbg_checkv((res[0] & fmask) == 0, "stored f5", (uint32_t)res[0], 0);
    }
    dbg_checkv((uint32_t)res[1] == 0u, "stored fcsr", (uint32_t)res[1], 0);
    nj_close(c);
    return dbg_failed;
}

#endif
