/*
 * nj_ndm_host.h: host-program steps of the tests of an ndmreset under a host-slave access
 * (include after nj_test_host.h, which gives check and delay; DMI calls of nj_tb_dmi.h).
 *
 * debug_init(): dmcontrol.dmactive = 1 (the debug module ignores ndmreset while dmactive
 * is 0), then ackhavereset, so allhavereset is 0 until the next ndmreset (a failed check
 * otherwise).
 * now_cycles(): the cluster cycle count of the bench (NJ_HOST_NOW). bench_random(): a
 * number from the run's seeded generator (NJ_HOST_RANDOM), so a test's own choices follow
 * the seed. pick_in_bin(lo, hi, i, n): a value of the i-th of n equal bins of [lo, hi],
 * drawn from the seed, so n iterations of a run cover the whole range.
 * ndmreset_pulse_host(gap, &t_set, &t_clear): dmcontrol.ndmreset = 1, gap SoC cycles later
 * 0, from the host program; the cluster cycles after each write completed.
 * wait_release(limit): polls dmstatus (every 5 SoC cycles) until ndmresetpending is 0, at
 * most limit polls (a failed check after); checks and acknowledges allhavereset; returns
 * the cluster cycle of the poll that saw 0 (0 when none did).
 * ndm_spanned(): host accesses presented before an ndmreset's reset sequence began (its
 * drain mode rising) and answered after (NJ_HOST_NDM_SPAN).
 */
#ifndef NJ_NDM_HOST_H
#define NJ_NDM_HOST_H

#include <stdint.h>
#include <stdio.h>

#include "nj_host_env.h"
#include "nj_tb_dmi.h"

#define NJ_DMS_NDMRESETPENDING (1u << 24)
#define NJ_DMS_ALLHAVERESET (1u << 19)

static inline void debug_init(void)
{
    uint32_t v = 0;
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "dmcontrol.dmactive = 1");
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_ACKHAVERESET) == 0,
          "ackhavereset");
    check(nj_tb_dmi_read(NJ_DM_DMSTATUS, &v) == 0, "dmstatus read");
    check((v & NJ_DMS_ALLHAVERESET) == 0, "dmstatus.allhavereset after ackhavereset");
}

static inline uint64_t now_cycles(void)
{
    unsigned resp = 0;
    return g_env->access(NJ_HOST_NOW, 0, 0, 0, &resp);
}

static inline uint32_t bench_random(void)
{
    unsigned resp = 0;
    return (uint32_t)g_env->access(NJ_HOST_RANDOM, 0, 0, 0, &resp);
}

static inline unsigned pick_in_bin(unsigned lo, unsigned hi, unsigned i, unsigned n)
{
    const unsigned span = hi - lo + 1u;
    const unsigned b_lo = lo + span * i / n;
    const unsigned b_hi = lo + span * (i + 1u) / n - 1u;
    return b_lo + bench_random() % (b_hi - b_lo + 1u);
}

static inline void ndmreset_pulse_host(uint32_t gap, uint64_t *t_set, uint64_t *t_clear)
{
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_NDMRESET) == 0,
          "dmcontrol.ndmreset = 1");
    *t_set = now_cycles();
    delay(gap);
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "dmcontrol.ndmreset = 0");
    *t_clear = now_cycles();
}

static inline uint64_t wait_release(unsigned limit)
{
    uint32_t v = NJ_DMS_NDMRESETPENDING;
    uint64_t t = 0;
    unsigned n;
    char msg[160];
    for (n = 0; n < limit; n++) {
        check(nj_tb_dmi_read(NJ_DM_DMSTATUS, &v) == 0, "dmstatus read");
        if ((v & NJ_DMS_NDMRESETPENDING) == 0) {
            t = now_cycles();
            break;
        }
        delay(5);
    }
    snprintf(msg, sizeof(msg), "dmstatus.ndmresetpending still 1 after %u polls", limit);
    check(n < limit, msg);
    if (n < limit) {
        check((v & NJ_DMS_ALLHAVERESET) != 0, "dmstatus.allhavereset after the ndmreset");
        check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_ACKHAVERESET) == 0,
              "ackhavereset");
    }
    return t;
}

static inline unsigned ndm_spanned(void)
{
    unsigned resp = 0;
    return (unsigned)g_env->access(NJ_HOST_NDM_SPAN, 0, 0, 0, &resp);
}

#endif
