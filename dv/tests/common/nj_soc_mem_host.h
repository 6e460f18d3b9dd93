/*
 * nj_soc_mem_host.h: host-program steps of the tests of an ndmreset while the SoC still owes
 * answers to the narrow master or the DMA master (include after nj_test_host.h, which gives
 * check, delay and qch_request; DMI calls of nj_tb_dmi.h).
 *
 * mem_query(m, item, addr): NJ_HOST_MEM_QUERY of SoC memory model m (NJ_MEM_NARROW or
 * NJ_MEM_DMA). mem_now(): the SoC cycle both memory models count. mem_wait(m, aw, addr,
 * limit): waits for an AR (aw 0) or AW (aw 1) handshake at addr; its cycle, or
 * NJ_MEM_NO_CYCLE after limit SoC cycles (a failed check). delay_until(t): lets SoC cycles
 * pass until request polling reaches cycle t (none if past).
 * ndmreset_pulse(t_set, gap): dmcontrol.ndmreset = 1 with the DMI write sent at cycle t_set,
 * then 0 sent gap cycles after the first write was sent; prints both cycles.
 * wait_ndmreset_release(limit): polls dmstatus until ndmresetpending is 0 (at most limit SoC
 * cycles, a failed check after), checks and acknowledges allhavereset; the cycle it saw 0.
 * wait_mem_idle(m, limit): polls until memory m has nothing open; the cycle, or
 * NJ_MEM_NO_CYCLE after limit cycles (a failed check).
 * quiesce_try(what, limit): lowers QREQn (the Q-channel agent's request, limit cluster
 * cycles) and ends an accepted quiesce; prints the outcome and both memories' open
 * requests; returns the response (NJ_HOST_OKAY accept, NJ_HOST_QCH_DENIED, NJ_HOST_TIMEOUT).
 * The Q-channel agent itself fails the test if QACCEPTn falls while a memory has an open
 * request.
 */
#ifndef NJ_SOC_MEM_HOST_H
#define NJ_SOC_MEM_HOST_H

#include <stdint.h>
#include <stdio.h>

#include "nj_host_env.h"
#include "nj_tb_dmi.h"

#define NJ_DMS_NDMRESETPENDING (1u << 24)
#define NJ_DMS_ALLHAVERESET (1u << 19)
#define QCH_OP_RELEASE 1u
/* Request polling: a request completed in SoC cycle t is followed by the next one at t + 1. */
#define MAILBOX_TURN 1u

static inline uint64_t mem_query(unsigned m, unsigned item, uint32_t addr)
{
    unsigned resp = 0;
    return g_env->access(NJ_HOST_MEM_QUERY, addr, (item << 1) | (m & 1u), 0, &resp);
}

static inline uint64_t mem_now(void)
{
    return mem_query(NJ_MEM_NARROW, NJ_MEM_Q_NOW, 0);
}

static inline uint64_t mem_wait(unsigned m, unsigned aw, uint32_t addr, uint32_t limit)
{
    char msg[160];
    unsigned resp = 0;
    uint64_t t = g_env->access(NJ_HOST_MEM_WAIT, addr, ((aw & 1u) << 1) | (m & 1u), limit,
                               &resp);
    snprintf(msg, sizeof(msg), "no %s at 0x%08x in the %s memory within %u SoC cycles",
             aw ? "AW" : "AR", addr, m == NJ_MEM_DMA ? "DMA port's" : "narrow master's",
             limit);
    check(resp == NJ_HOST_OKAY, msg);
    return resp == NJ_HOST_OKAY ? t : NJ_MEM_NO_CYCLE;
}

static inline void delay_until(uint64_t t)
{
    uint64_t now = mem_now();
    if (t > now + 2u * MAILBOX_TURN) {
        delay((uint32_t)(t - now - 2u * MAILBOX_TURN));
    }
}

static inline void ndmreset_pulse(uint64_t t_set, uint32_t gap)
{
    uint64_t t1;
    uint64_t t0;
    delay_until(t_set);
    t1 = mem_now() + MAILBOX_TURN;
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_NDMRESET) == 0,
          "dmcontrol.ndmreset = 1");
    delay_until(t1 + gap);
    t0 = mem_now() + MAILBOX_TURN;
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "dmcontrol.ndmreset = 0");
    printf("HOST: ndmreset = 1 sent at SoC cycle %llu, ndmreset = 0 at %llu\n",
           (unsigned long long)t1, (unsigned long long)t0);
}

static inline uint64_t wait_ndmreset_release(uint32_t limit)
{
    uint64_t t0 = mem_now();
    uint64_t t = t0;
    uint32_t v = NJ_DMS_NDMRESETPENDING;
    char msg[160];
    while (t - t0 <= limit) {
        check(nj_tb_dmi_read(NJ_DM_DMSTATUS, &v) == 0, "dmstatus read");
        t = mem_now();
        if ((v & NJ_DMS_NDMRESETPENDING) == 0) {
            break;
        }
        delay(20);
    }
    snprintf(msg, sizeof(msg), "dmstatus.ndmresetpending still 1 %u SoC cycles after the "
             "ndmreset pulse", limit);
    check((v & NJ_DMS_NDMRESETPENDING) == 0, msg);
    check((v & NJ_DMS_ALLHAVERESET) != 0, "dmstatus.allhavereset after the ndmreset");
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_ACKHAVERESET) == 0,
          "ackhavereset");
    printf("HOST: ndmresetpending seen 0 at SoC cycle %llu\n", (unsigned long long)t);
    return t;
}

static inline uint64_t wait_mem_idle(unsigned m, uint32_t limit)
{
    uint64_t t0 = mem_now();
    uint64_t t = t0;
    uint64_t open = 1;
    char msg[160];
    while (t - t0 <= limit) {
        open = mem_query(m, NJ_MEM_Q_OPEN, 0);
        t = mem_now();
        if (open == 0) {
            break;
        }
        delay(20);
    }
    snprintf(msg, sizeof(msg), "the %s memory still has %llu open requests %u SoC cycles "
             "later", m == NJ_MEM_DMA ? "DMA port's" : "narrow master's",
             (unsigned long long)open, limit);
    check(open == 0, msg);
    return open == 0 ? t : NJ_MEM_NO_CYCLE;
}

static inline unsigned quiesce_try(const char *what, uint32_t limit)
{
    unsigned resp = 0;
    unsigned rel = 0;
    uint64_t cycles = qch_request(QCH_OP_QUIESCE, limit, &resp);
    printf("HOST: quiesce %s: %s after %llu cluster cycles; open requests at the SoC: "
           "narrow %llu, DMA %llu\n", what,
           resp == NJ_HOST_OKAY ? "accept" : resp == NJ_HOST_QCH_DENIED ? "QDENY" : "no answer",
           (unsigned long long)cycles,
           (unsigned long long)mem_query(NJ_MEM_NARROW, NJ_MEM_Q_OPEN, 0),
           (unsigned long long)mem_query(NJ_MEM_DMA, NJ_MEM_Q_OPEN, 0));
    if (resp == NJ_HOST_OKAY) {
        qch_request(QCH_OP_RELEASE, limit, &rel);
        check(rel == NJ_HOST_OKAY, "end of an accepted quiesce");
    }
    return resp;
}

#endif
