/*
 * qch_timer_mtie_off: the timer term of QACTIVE with a timer pending while mie.MTIE is 0
 * (power chapter: QACTIVE asks the SoC to leave Q_STOPPED when a hart's enabled timer
 * interrupt is due, that is mtime >= MTIMECMP with mie.MTIE set; a hart's WFI wakes only on
 * mip & mie; registers chapter, MTIMECMP). rtc_i has a half period of 8 to 20 ns drawn per
 * half (plusargs); the bench counts its rising edges (mailbox NJ_HOST_RTC_EDGES).
 *
 *  1. Hart 0 sets its mtimecmp to mtime + 60 with MTIE and MSIE enabled, takes the timer
 *     interrupt once, clears MTIE in the handler (mtimecmp stays in the past) and sleeps in
 *     WFI. The kernel's mip.MTIP must then be 1. With MTIME at or above mtimecmp, a quiesce
 *     with the agent's auto-exit on QACTIVE is accepted, the agent stops the clock, and for
 *     4,000 SoC cycles QACTIVE must stay 0: the agent's watcher (every cluster cycle of the
 *     free clock) must not have seen it and the level, sampled every 8 SoC cycles, must be
 *     0 in every sample (PERF qch_timer_mtie_off_qactive_high_samples). The host then ends
 *     the stop and raises MSIP[0]; the software interrupt wakes hart 0, whose mip.MTIP must
 *     still be 1.
 *  2. Hart 0 sets its mtimecmp to mtime + 400, sets MTIE and sleeps in WFI; a quiesce with
 *     auto-exit is accepted and the agent stops the clock. When mtime reaches mtimecmp the
 *     timer interrupt must raise QACTIVE: the agent restarts the clock and ends the stop
 *     (status: QACTIVE seen while stopped, stop ended, clock was stopped, no response while
 *     stopped). The bench's rtc_i edge count when the agent has seen QACTIVE must be
 *     mtimecmp - MTIME past the count at the MTIME_LO read, within 3 (PERF
 *     qch_timer_mtie_off_wake_qactive_cycles: cycles from the accept to QACTIVE). Hart 0
 *     then takes the timer interrupt: mcause 0x80000007 in both phases, mtime at the second
 *     handler's entry at least mtimecmp and at most 8 above it, two timer interrupts and
 *     one software interrupt in all, irq_seen 2 and EOC code 0 (against the model).
 * Without a design (stand-alone model run) the kernel runs both phases with deltas of 10
 * and 20 ticks and no Q-channel requests.
 */
#include <inttypes.h>
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_mtime_host.h"
#include "kernel_syms.h"

#define QCH_WAIT 100000u
#define STOP_SOC_CYCLES 4000u
#define SAMPLE_SOC_CYCLES 8u
#define EDGE_SLACK 3u
#define TIMER_DELTA_1 60u
#define TIMER_DELTA_2 400u
#define TIMER_DELTA_1_MODEL 10u
#define TIMER_DELTA_2_MODEL 20u
#define OFF_MSIP 0x80100u

/* Polls the kernel's phase word (20 SoC cycles apart) until it reads `want`. */
static void wait_phase(nj_t *c, uint32_t want)
{
    char msg[120];
    uint32_t v = 0;
    unsigned n;
    for (n = 0; n < 20u * POLL_TRIES; n++) {
        check(nj_read32(c, NJ_SYM_phase - g_env->cluster_base, &v) == NJ_OK, "phase read");
        if (v == want) {
            break;
        }
        delay(20);
    }
    snprintf(msg, sizeof(msg), "hart 0 did not reach phase %u (phase %u)", want, v);
    check(v == want, msg);
}

/* Phase 1: quiesce and stop with the timer pending and MTIE 0; QACTIVE must stay 0. Returns
 * the cluster cycles per rtc_i edge measured across the stop. */
static double stop_with_mtie_off(nj_t *c)
{
    uint64_t cmp, m, ea, eb, cycles, s, t0, e0;
    unsigned resp = 0;
    unsigned high = 0;
    unsigned samples = 0;
    unsigned n;
    double per_edge = 14.0;
    char msg[240];
    cmp = read64(c, NJ_SYM_timer_cmp_1);
    m = read_mtime(c, &ea, &eb);
    printf("HOST: hart 0 asleep with MTIE 0, mtimecmp %llu, MTIME %llu\n",
           (unsigned long long)cmp, (unsigned long long)m);
    check(m >= cmp, "MTIME below mtimecmp after the first timer interrupt");
    t0 = now();
    e0 = rtc_edges();
    cycles = qch_request(QCH_OP_AUTO_EXIT, QCH_WAIT, &resp);
    check(resp == NJ_HOST_OKAY, "quiesce with hart 0 in WFI and MTIE 0 not accepted");
    printf("PERF qch_timer_mtie_off_accept_cycles %llu\n", (unsigned long long)cycles);
    if (resp != NJ_HOST_OKAY) {
        return per_edge;
    }
    for (n = 0; n < STOP_SOC_CYCLES / SAMPLE_SOC_CYCLES; n++) {
        delay(SAMPLE_SOC_CYCLES);
        samples++;
        if ((qch_request(QCH_OP_QACTIVE, 0, &resp) & 1u) != 0) {
            high++;
        }
    }
    s = qch_request(QCH_OP_STATUS, 0, &resp);
    printf("HOST: QACTIVE high in %u of %u samples (every %u SoC cycles) over %u SoC cycles "
           "of the stop; status 0x%llx\n", high, samples, SAMPLE_SOC_CYCLES, STOP_SOC_CYCLES,
           (unsigned long long)(s & 0xffffffffu));
    printf("PERF qch_timer_mtie_off_qactive_high_samples %u\n", high);
    if ((s & QCH_STATUS_QACTIVE) != 0) {
        printf("PERF qch_timer_mtie_off_qactive_rise_cycles %llu\n",
               (unsigned long long)(s >> 32));
    }
    snprintf(msg, sizeof(msg),
             "QACTIVE rose while stopped with the timer pending and MTIE 0 (%llu cluster cycles "
             "after the accept; high in %u of %u samples)", (unsigned long long)(s >> 32), high,
             samples);
    check((s & QCH_STATUS_QACTIVE) == 0 && high == 0, msg);
    check((s & QCH_STATUS_CLOCK_STOPPED) != 0, "the cluster clock was not stopped");
    check((s & QCH_STATUS_RESPONSE) == 0, "host-slave or DMI response while stopped");
    if ((s & QCH_STATUS_ENDED) == 0) {
        qch_request(QCH_OP_RELEASE, QCH_WAIT, &resp);
        check(resp == NJ_HOST_OKAY, "end of the quiesce with MTIE 0");
    }
    if (rtc_edges() > e0) {
        per_edge = (double)(now() - t0) / (double)(rtc_edges() - e0);
    }
    printf("HOST: %.2f cluster cycles per rtc_i edge\n", per_edge);
    return per_edge;
}

/* Phase 2: quiesce and stop with MTIE 1 and mtimecmp ahead; QACTIVE must rise when mtime
 * reaches it and the agent must end the stop. */
static void stop_with_mtie_on(nj_t *c, double per_edge)
{
    uint64_t cmp, m2, e2, e2b, e_acc, e_q, t_acc, cycles, s, remaining;
    unsigned resp = 0;
    unsigned n;
    double expect;
    char msg[240];
    cmp = read64(c, NJ_SYM_timer_cmp);
    m2 = read_mtime(c, &e2, &e2b);
    printf("HOST: hart 0 asleep with MTIE 1, mtimecmp %llu, MTIME %llu\n",
           (unsigned long long)cmp, (unsigned long long)m2);
    check(cmp > m2 + 50u, "mtimecmp not far enough ahead of MTIME for the quiesce");
    cycles = qch_request(QCH_OP_AUTO_EXIT, QCH_WAIT, &resp);
    t_acc = now();
    e_acc = rtc_edges();
    check(resp == NJ_HOST_OKAY, "quiesce with hart 0 in WFI and MTIE 1 not accepted");
    printf("PERF qch_timer_mtie_off_wfi_accept_cycles %llu\n", (unsigned long long)cycles);
    /* Edges still to come at the accept: mtimecmp - (MTIME + edges since its read). */
    remaining = cmp - (m2 + (e_acc - e2));
    expect = (double)remaining * per_edge;
    s = qch_request(QCH_OP_STATUS, 0, &resp);
    while ((s & QCH_STATUS_QACTIVE) == 0 &&
           now() - t_acc < (uint64_t)(2.0 * expect) + 2000u) {
        delay(1);
        s = qch_request(QCH_OP_STATUS, 0, &resp);
    }
    e_q = rtc_edges();
    for (n = 0; (s & QCH_STATUS_QACTIVE) != 0 && (s & QCH_STATUS_ENDED) == 0 && n < 100u; n++) {
        delay(10);
        s = qch_request(QCH_OP_STATUS, 0, &resp);
    }
    printf("HOST: %llu rtc_i edges to mtimecmp at the accept (about %.0f cluster cycles); "
           "status 0x%llx\n", (unsigned long long)remaining, expect,
           (unsigned long long)(s & 0xffffffffu));
    snprintf(msg, sizeof(msg),
             "QACTIVE did not rise while stopped when mtime reached mtimecmp with MTIE 1 (%llu "
             "rtc_i edges after the accept, about %.0f cluster cycles; waited twice that)",
             (unsigned long long)remaining, expect);
    check((s & QCH_STATUS_QACTIVE) != 0, msg);
    if ((s & QCH_STATUS_ENDED) == 0) {
        qch_request(QCH_OP_RELEASE, QCH_WAIT, &resp);
        check(resp == NJ_HOST_OKAY, "end of the quiesce by the host");
        return;
    }
    /* mtime = the bench's count minus a constant lag, so at QACTIVE the count is
     * mtimecmp - m2 edges past the one at the MTIME_LO read (in [e2, e2b]). */
    {
        const uint64_t at = e_q - (cmp - m2);
        printf("PERF qch_timer_mtie_off_wake_qactive_cycles %llu\n",
               (unsigned long long)(s >> 32));
        printf("HOST: QACTIVE at rtc_i edge %llu, mtime = mtimecmp expected at edge %llu to "
               "%llu\n", (unsigned long long)e_q, (unsigned long long)(e2 + cmp - m2),
               (unsigned long long)(e2b + cmp - m2));
        snprintf(msg, sizeof(msg),
                 "QACTIVE at rtc_i edge %llu, %lld edges from the one at which mtime reaches "
                 "mtimecmp (%llu to %llu; allowed +-%u)", (unsigned long long)e_q,
                 (long long)(at < e2 ? -(long long)(e2 - at) : at > e2b ?
                             (long long)(at - e2b) : 0),
                 (unsigned long long)(e2 + cmp - m2), (unsigned long long)(e2b + cmp - m2),
                 EDGE_SLACK);
        check(at + EDGE_SLACK >= e2 && at <= e2b + EDGE_SLACK, msg);
    }
    check((s & QCH_STATUS_CLOCK_STOPPED) != 0, "the cluster clock was not stopped");
    check((s & QCH_STATUS_RESPONSE) == 0, "host-slave or DMI response while stopped");
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c = host_open_load(env);
    const int standalone = !design_runs();
    double per_edge = 14.0;
    uint64_t cmp, trap_mtime;
    uint32_t v = 0;
    unsigned n;
    char msg[240];
    if (c == NULL) {
        return 1;
    }
    check(nj_write32(c, NJ_SYM_timer_delta_1 - env->cluster_base,
                     standalone ? TIMER_DELTA_1_MODEL : TIMER_DELTA_1) == NJ_OK,
          "timer_delta_1");
    check(nj_write32(c, NJ_SYM_timer_delta_2 - env->cluster_base,
                     standalone ? TIMER_DELTA_2_MODEL : TIMER_DELTA_2) == NJ_OK,
          "timer_delta_2");
    check(nj_wake(c, 0x1u) == NJ_OK, "wake");

    /* 1. the timer taken, MTIE cleared, mtimecmp left in the past */
    wait_phase(c, 1u);
    v = read_checked(c, NJ_SYM_mip_mtip_1, "mip_mtip_1");
    check(v == 1u, "mip.MTIP not set after the first timer interrupt with MTIE cleared");
    if (!standalone) {
        wait_hart0_sleeping(c);
        per_edge = stop_with_mtie_off(c);
    }
    check(nj_write32(c, OFF_MSIP, 1u) == NJ_OK, "MSIP write");

    /* 2. MTIE set again, mtimecmp ahead */
    wait_phase(c, 2u);
    v = read_checked(c, NJ_SYM_mip_mtip_2, "mip_mtip_2");
    check(v == 1u, "mip.MTIP not set after the stop with MTIE 0");
    if (!standalone) {
        wait_hart0_sleeping(c);
        stop_with_mtie_on(c, per_edge);
    }
    for (n = 0; n < 20u * POLL_TRIES; n++) {
        check(nj_read32(c, NJ_SYM_irq_count - env->cluster_base, &v) == NJ_OK,
              "irq_count read");
        if (v >= 2u) {
            break;
        }
        delay(20);
    }
    check(v == 2u, "the timer interrupt was not taken once in each phase");
    poll_eoc_hart0(c);
    v = read_checked(c, NJ_SYM_irq_seen, "irq_seen");
    check(v == 2u, "irq_seen");
    v = read_checked(c, NJ_SYM_msi_count, "msi_count");
    check(v == 1u, "the software interrupt was not taken once");
    v = read_checked(c, NJ_SYM_trap_cause_1, "trap_cause_1");
    snprintf(msg, sizeof(msg), "mcause 0x%08x in the first timer handler, expected 0x%08x", v,
             MCAUSE_MTI);
    check(v == MCAUSE_MTI, msg);
    v = read_checked(c, NJ_SYM_trap_cause, "trap_cause");
    snprintf(msg, sizeof(msg), "mcause 0x%08x in the second timer handler, expected 0x%08x", v,
             MCAUSE_MTI);
    check(v == MCAUSE_MTI, msg);
    if (!standalone) {
        trap_mtime = read64(c, NJ_SYM_trap_mtime);
        cmp = read64(c, NJ_SYM_timer_cmp);
        printf("HOST: mtime %llu at the second handler's entry, mtimecmp %llu\n",
               (unsigned long long)trap_mtime, (unsigned long long)cmp);
        snprintf(msg, sizeof(msg), "mtime %llu at the second handler's entry, mtimecmp %llu "
                 "(expected 0 to 8 above it)", (unsigned long long)trap_mtime,
                 (unsigned long long)cmp);
        check(trap_mtime >= cmp && trap_mtime <= cmp + 8u, msg);
        trap_mtime = read64(c, NJ_SYM_trap_mtime_1);
        cmp = read64(c, NJ_SYM_timer_cmp_1);
        snprintf(msg, sizeof(msg), "mtime %llu at the first handler's entry, below mtimecmp "
                 "%llu", (unsigned long long)trap_mtime, (unsigned long long)cmp);
        check(trap_mtime >= cmp, msg);
    }
    nj_close(c);
    return g_failed;
}
