/*
 * qch_mtime_stopped: mtime and the timer interrupt while the SoC has stopped the cluster
 * clock (registers chapter: MTIME is incremented once per rising edge of rtc_i; integration
 * guide: after QACCEPTn falls the SoC may stop clk_i; power chapter: QACTIVE asks the SoC
 * to leave Q_STOPPED). rtc_i has a half period of 8 to 20 ns drawn per half (plusargs:
 * period 8 to 20 cluster periods); the bench counts its rising edges (mailbox
 * NJ_HOST_RTC_EDGES).
 *
 *  1. Every hart parked: MTIME is read (bench edge counts taken before and after the read
 *     of MTIME_LO);
 *     an idle quiesce is accepted, the Q-channel agent stops the cluster clock, 4,000 SoC
 *     cycles pass, QACTIVE must still be 0, the quiesce is ended (the agent restarts the
 *     clock first) and MTIME is read again. Its advance must equal the rtc_i rising edges
 *     the bench counted between the two reads within 3 (PERF qch_mtime_advance,
 *     qch_mtime_rtc_edges).
 *  2. Hart 0 sleeps in WFI waiting for its mtimecmp = mtime + 400 (MTIE enabled); a
 *     quiesce with the agent's auto-exit on QACTIVE is accepted and the agent stops the
 *     clock. When mtime reaches mtimecmp the timer interrupt must raise QACTIVE: the
 *     agent restarts the clock and ends the stop (op 3 status: QACTIVE seen while stopped,
 *     stop ended, clock was stopped, no response while stopped). The bench's rtc_i edge
 *     count when the agent has seen QACTIVE (status polled every SoC cycle) must be
 *     mtimecmp - MTIME past the count at the MTIME_LO read, within 3 (PERF
 *     qch_mtime_wake_qactive_cycles: cycles from the accept to QACTIVE). Hart 0 then
 *     takes the timer interrupt once: mcause 0x80000007, mtime at the handler's entry at
 *     least mtimecmp and at most 8 above it, irq_seen 1 and EOC code 0 (against the
 *     model). If QACTIVE does not rise within twice the expected time the test fails and
 *     ends the stop itself.
 * Without a design (stand-alone model run) only the kernel's timer wait runs (20 ticks).
 */
#include <inttypes.h>
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_mtime_host.h"
#include "kernel_syms.h"

#define QCH_WAIT 100000u
#define STOP_SOC_CYCLES 4000u
#define EDGE_SLACK 3u
#define TIMER_DELTA 400u
#define TIMER_DELTA_MODEL 20u

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c = host_open_load(env);
    const int standalone = !design_runs();
    uint64_t m0, m1, t0, t1, cycles, s;
    double per_edge = 14.0;
    uint64_t cmp, m2, e2, e2b, e_acc, e_q, t_acc, trap_mtime;
    uint64_t e0a = 0, e0b = 0, e1a = 0, e1b = 0;
    uint32_t v = 0;
    unsigned resp = 0;
    unsigned n;
    char msg[240];
    if (c == NULL) {
        return 1;
    }
    if (!standalone) {
        /* 1. mtime across a stop of 4,000 SoC cycles */
        t0 = now();
        m0 = read_mtime(c, &e0a, &e0b);
        cycles = qch_request(QCH_OP_QUIESCE, QCH_WAIT, &resp);
        check(resp == NJ_HOST_OKAY, "idle quiesce not accepted");
        printf("PERF qch_mtime_idle_accept_cycles %llu\n", (unsigned long long)cycles);
        s = qch_request(QCH_OP_STATUS, 0, &resp);
        check((s & QCH_STATUS_CLOCK_STOPPED) != 0, "the cluster clock was not stopped");
        delay(STOP_SOC_CYCLES);
        check((qch_request(QCH_OP_QACTIVE, 0, &resp) & 1u) == 0,
              "QACTIVE rose while stopped with every hart parked");
        qch_request(QCH_OP_RELEASE, QCH_WAIT, &resp);
        check(resp == NJ_HOST_OKAY, "end of the idle quiesce");
        m1 = read_mtime(c, &e1a, &e1b);
        t1 = now();
        printf("HOST: MTIME %llu -> %llu (advance %llu); rtc_i rising edges counted by the "
               "bench between the reads: %llu to %llu\n", (unsigned long long)m0,
               (unsigned long long)m1, (unsigned long long)(m1 - m0),
               (unsigned long long)(e1a - e0b), (unsigned long long)(e1b - e0a));
        printf("PERF qch_mtime_advance %llu\n", (unsigned long long)(m1 - m0));
        printf("PERF qch_mtime_rtc_edges %llu\n", (unsigned long long)(e1a - e0b));
        snprintf(msg, sizeof(msg),
                 "mtime advanced %llu across a stop of %u SoC cycles while rtc_i rose %llu to "
                 "%llu times (allowed +-%u)", (unsigned long long)(m1 - m0), STOP_SOC_CYCLES,
                 (unsigned long long)(e1a - e0b), (unsigned long long)(e1b - e0a), EDGE_SLACK);
        check(m1 - m0 + EDGE_SLACK >= e1a - e0b && m1 - m0 <= e1b - e0a + EDGE_SLACK, msg);
        if (e1b > e0a) {
            per_edge = (double)(t1 - t0) / (double)(e1b - e0a);
        }
        printf("HOST: %.2f cluster cycles per rtc_i edge\n", per_edge);
    }

    /* 2. a hart in WFI waiting for its mtimecmp */
    check(nj_write32(c, NJ_SYM_timer_delta - env->cluster_base,
                     standalone ? TIMER_DELTA_MODEL : TIMER_DELTA) == NJ_OK, "timer_delta");
    check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    if (!standalone) {
        uint64_t remaining;
        double expect;
        wait_hart0_sleeping(c);
        cmp = read64(c, NJ_SYM_timer_cmp);
        m2 = read_mtime(c, &e2, &e2b);
        printf("HOST: hart 0 asleep, mtimecmp %llu, MTIME %llu\n", (unsigned long long)cmp,
               (unsigned long long)m2);
        check(cmp > m2 + 50u, "mtimecmp not far enough ahead of MTIME for the quiesce");
        cycles = qch_request(QCH_OP_AUTO_EXIT, QCH_WAIT, &resp);
        t_acc = now();
        e_acc = rtc_edges();
        check(resp == NJ_HOST_OKAY, "quiesce with hart 0 in WFI not accepted");
        printf("PERF qch_mtime_wfi_accept_cycles %llu\n", (unsigned long long)cycles);
        /* Edges still to come at the accept: mtimecmp - (MTIME + edges since its read). */
        remaining = cmp - (m2 + (e_acc - e2));
        expect = (double)remaining * per_edge;
        /* The status every SoC cycle until the agent has seen QACTIVE; the bench's edge count
         * then, e_q, is taken within a SoC cycle or two of QACTIVE's rise. */
        s = qch_request(QCH_OP_STATUS, 0, &resp);
        while ((s & QCH_STATUS_QACTIVE) == 0 &&
               now() - t_acc < (uint64_t)(2.0 * expect) + 2000u) {
            delay(1);
            s = qch_request(QCH_OP_STATUS, 0, &resp);
        }
        e_q = rtc_edges();
        for (n = 0; (s & QCH_STATUS_QACTIVE) != 0 && (s & QCH_STATUS_ENDED) == 0 && n < 100u;
             n++) {
            delay(10);
            s = qch_request(QCH_OP_STATUS, 0, &resp);
        }
        printf("HOST: %llu rtc_i edges to mtimecmp at the accept (about %.0f cluster cycles); "
               "status 0x%llx\n", (unsigned long long)remaining, expect,
               (unsigned long long)(s & 0xffffffffu));
        snprintf(msg, sizeof(msg),
                 "QACTIVE did not rise while stopped when mtime reached mtimecmp (%llu rtc_i "
                 "edges after the accept, about %.0f cluster cycles; waited twice that)",
                 (unsigned long long)remaining, expect);
        check((s & QCH_STATUS_QACTIVE) != 0, msg);
        if ((s & QCH_STATUS_ENDED) == 0) {
            qch_request(QCH_OP_RELEASE, QCH_WAIT, &resp);
            check(resp == NJ_HOST_OKAY, "end of the quiesce by the host");
        } else {
            /* mtime = the bench's count minus a constant lag, so at QACTIVE the count is
             * mtimecmp - m2 edges past the one at the MTIME_LO read (in [e2, e2b]). */
            const uint64_t at = e_q - (cmp - m2);
            printf("PERF qch_mtime_wake_qactive_cycles %llu\n", (unsigned long long)(s >> 32));
            printf("HOST: QACTIVE at rtc_i edge %llu, mtime = mtimecmp expected at edge %llu "
                   "to %llu\n", (unsigned long long)e_q, (unsigned long long)(e2 + cmp - m2),
                   (unsigned long long)(e2b + cmp - m2));
            snprintf(msg, sizeof(msg),
                     "QACTIVE at rtc_i edge %llu, %lld edges from the one at which mtime "
                     "reaches mtimecmp (%llu to %llu; allowed +-%u)", (unsigned long long)e_q,
                     (long long)(at < e2 ? -(long long)(e2 - at) : at > e2b ?
                                 (long long)(at - e2b) : 0),
                     (unsigned long long)(e2 + cmp - m2), (unsigned long long)(e2b + cmp - m2),
                     EDGE_SLACK);
            check(at + EDGE_SLACK >= e2 && at <= e2b + EDGE_SLACK, msg);
            check((s & QCH_STATUS_CLOCK_STOPPED) != 0, "the cluster clock was not stopped");
            check((s & QCH_STATUS_RESPONSE) == 0, "host-slave or DMI response while stopped");
        }
    }
    for (n = 0; n < 20u * POLL_TRIES; n++) {
        check(nj_read32(c, NJ_SYM_irq_count - env->cluster_base, &v) == NJ_OK,
              "irq_count read");
        if (v != 0) {
            break;
        }
        delay(20);
    }
    check(v == 1u, "the timer interrupt was not taken once");
    poll_eoc_hart0(c);
    v = read_checked(c, NJ_SYM_irq_seen, "irq_seen");
    check(v == 1u, "irq_seen");
    v = read_checked(c, NJ_SYM_trap_cause, "trap_cause");
    snprintf(msg, sizeof(msg), "mcause 0x%08x in the handler, expected 0x%08x", v, MCAUSE_MTI);
    check(v == MCAUSE_MTI, msg);
    if (!standalone) {
        trap_mtime = read64(c, NJ_SYM_trap_mtime);
        cmp = read64(c, NJ_SYM_timer_cmp);
        printf("HOST: mtime %llu at the handler's entry, mtimecmp %llu\n",
               (unsigned long long)trap_mtime, (unsigned long long)cmp);
        snprintf(msg, sizeof(msg), "mtime %llu at the handler's entry, mtimecmp %llu (expected "
                 "0 to 8 above it)", (unsigned long long)trap_mtime, (unsigned long long)cmp);
        check(trap_mtime >= cmp && trap_mtime <= cmp + 8u, msg);
    }
    nj_close(c);
    return g_failed;
}
