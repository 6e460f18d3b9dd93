/*
 * nj_mtime_host.h: host-side helpers of the tests that read MTIME against the bench's rtc_i
 * edge count while the Q-channel agent stops the cluster clock (qch_mtime_stopped,
 * qch_timer_mtie_off): the Q-channel agent's op codes, the timer register offsets, and
 * reads of the bench's rtc_i edge count (mailbox NJ_HOST_RTC_EDGES), its time (NJ_HOST_NOW),
 * MTIME through the host port and a 64-bit kernel word.
 */
#ifndef NJ_MTIME_HOST_H
#define NJ_MTIME_HOST_H

#include <stdint.h>

#include "nj_test_host.h"

#define QCH_OP_RELEASE 1u
#define QCH_OP_QACTIVE 4u
#define OFF_MTIME_LO 0x80140u
#define OFF_MTIME_HI 0x80144u
#define MCAUSE_MTI 0x80000007u

static uint64_t rtc_edges(void)
{
    unsigned resp = 0;
    return g_env->access(NJ_HOST_RTC_EDGES, 0, 0, 0, &resp);
}

static uint64_t now(void)
{
    unsigned resp = 0;
    return g_env->access(NJ_HOST_NOW, 0, 0, 0, &resp);
}

/* MTIME through the host port: HI, LO, HI, retried while the HI halves differ. The bench's
 * rtc_i edge count just before and just after the LO read in *ea and *eb. */
static uint64_t read_mtime(nj_t *c, uint64_t *ea, uint64_t *eb)
{
    uint32_t hi = 0;
    uint32_t lo = 0;
    uint32_t hi2 = 1;
    for (unsigned n = 0; n < 4 && hi != hi2; n++) {
        check(nj_read32(c, OFF_MTIME_HI, &hi) == NJ_OK, "MTIME_HI read");
        *ea = rtc_edges();
        check(nj_read32(c, OFF_MTIME_LO, &lo) == NJ_OK, "MTIME_LO read");
        *eb = rtc_edges();
        check(nj_read32(c, OFF_MTIME_HI, &hi2) == NJ_OK, "MTIME_HI read");
    }
    return ((uint64_t)hi << 32) | lo;
}

/* A 64-bit word of the kernel at its symbol's address. */
static uint64_t read64(nj_t *c, uint32_t sym)
{
    uint64_t v = 0;
    check(nj_read_block(c, sym - g_env->cluster_base, &v, 8) == NJ_OK, "kernel word read");
    return v;
}

#endif
