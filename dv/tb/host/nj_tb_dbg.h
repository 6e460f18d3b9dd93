/* Debugger-side helpers of the top-level debug tests (host programs only), built on the
 * test bench's DMI calls (nj_tb_dmi.h). Register and field semantics: doc/debug.rst.
 * Every helper records a failure through dbg_check (the test then fails) when the debug
 * module does not answer as that chapter specifies; expected values come from the chapter
 * and from the test's own constants, never from the design.
 *
 *   dbg_init(env)                     dmactive = 1, dmstatus version 3
 *   dbg_halt(h) / dbg_resume(h)       haltreq / resumereq with the dmstatus handshake
 *   dbg_reg_read(h, regno, size, &v)  Access Register read; returns cmderr (cleared)
 *   dbg_reg_write(h, regno, size, v)  Access Register write; returns cmderr (cleared)
 *   dbg_cmd(h, command, &cmderr)      raw command write, cmderr read (not cleared)
 */
#ifndef NJ_TB_DBG_H
#define NJ_TB_DBG_H

#include <stdint.h>
#include <stdio.h>

#include "nj_host_env.h"
#include "nj_tb_dmi.h"

#define DBG_POLL_LIMIT 200u

#define CSR_MSCRATCH 0x340u
#define CSR_MINSTRET 0xb02u
#define CSR_MHARTID 0xf14u
#define CSR_DCSR 0x7b0u
#define CSR_DPC 0x7b1u
#define CSR_DSCRATCH0 0x7b2u
#define CSR_DSCRATCH1 0x7b3u

#define DCSR_CAUSE(v) (((v) >> 6) & 7u)
#define DCSR_STEP (1u << 2)
#define DCSR_EBREAKM (1u << 15)
#define DCSR_STOPCOUNT (1u << 10)

static const nj_host_env_t *dbg_env;
static int dbg_failed;

static void dbg_check(int cond, const char *what)
{
    if (!cond) {
        dbg_env->fail(what);
        dbg_failed = 1;
    }
}

static void dbg_checkv(int cond, const char *what, uint32_t got, uint32_t exp)
{
    if (!cond) {
        char m[200];
        snprintf(m, sizeof(m), "%s: got 0x%08x, expected 0x%08x", what, got, exp);
        dbg_env->fail(m);
        dbg_failed = 1;
    }
}

static uint32_t dmi_rd(uint32_t addr)
{
    uint32_t v = 0;
    int r = nj_tb_dmi_read(addr, &v);
    dbg_check(r == 0, "DMI read response not 0");
    return v;
}

static void dmi_wr(uint32_t addr, uint32_t v)
{
    dbg_check(nj_tb_dmi_write(addr, v) == 0, "DMI write response not 0");
}

static void dbg_delay(uint32_t soc_cycles)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_DELAY, soc_cycles, 0, 0, &resp);
}

/* dmstatus of hart h (selects it, dmactive kept). */
static uint32_t dbg_status(unsigned h)
{
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HARTSEL(h));
    return dmi_rd(NJ_DM_DMSTATUS);
}

static void dbg_init(const nj_host_env_t *env)
{
    uint32_t v;
    dbg_env = env;
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE);
    v = dmi_rd(NJ_DM_DMCONTROL);
    dbg_checkv((v & 1u) == 1u, "dmcontrol.dmactive after the write", v, 1);
    v = dmi_rd(NJ_DM_DMSTATUS);
    dbg_checkv((v & 0xfu) == 3u, "dmstatus.version", v & 0xfu, 3);
    dbg_checkv((v >> 7) & 1u, "dmstatus.authenticated", v, 1u << 7);
    v = dmi_rd(NJ_DM_ABSTRACTCS);
    dbg_checkv((v & 0x1f00001fu) == 2u, "abstractcs progbufsize 0, datacount 2", v, 2);
}

/* Halts hart h; returns the number of dmstatus polls until allhalted (0 on time-out). */
static unsigned dbg_halt(unsigned h)
{
    unsigned n;
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HALTREQ | NJ_DMC_HARTSEL(h));
    for (n = 1; n <= DBG_POLL_LIMIT; n++) {
        uint32_t s = dmi_rd(NJ_DM_DMSTATUS);
        if (s & NJ_DMS_ALLHALTED) {
            dbg_check((s & NJ_DMS_ALLRUNNING) == 0, "dmstatus allrunning while allhalted");
            dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HARTSEL(h));
            return n;
        }
    }
    dbg_check(0, "hart did not halt");
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HARTSEL(h));
    return 0;
}

static unsigned dbg_resume(unsigned h)
{
    unsigned n;
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_RESUMEREQ | NJ_DMC_HARTSEL(h));
    for (n = 1; n <= DBG_POLL_LIMIT; n++) {
        uint32_t s = dmi_rd(NJ_DM_DMSTATUS);
        if (s & NJ_DMS_ALLRESUMEACK) {
            return n;
        }
    }
    dbg_check(0, "hart did not acknowledge the resume");
    return 0;
}

/* Writes command for hart h, waits while busy, returns abstractcs.cmderr (not cleared). */
static uint32_t dbg_cmd(unsigned h, uint32_t command)
{
    uint32_t acs;
    unsigned n = 0;
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_HARTSEL(h));
    dmi_wr(NJ_DM_COMMAND, command);
    do {
        acs = dmi_rd(NJ_DM_ABSTRACTCS);
    } while ((acs & NJ_ACS_BUSY) && ++n < DBG_POLL_LIMIT);
    dbg_check((acs & NJ_ACS_BUSY) == 0, "abstractcs.busy stuck");
    return NJ_ACS_CMDERR(acs);
}

/* Clears cmderr (W1C) and checks that it reads 0 afterwards. */
static void dbg_clear_cmderr(void)
{
    uint32_t acs;
    dmi_wr(NJ_DM_ABSTRACTCS, NJ_ACS_CMDERR_W1C);
    acs = dmi_rd(NJ_DM_ABSTRACTCS);
    dbg_checkv(NJ_ACS_CMDERR(acs) == 0, "cmderr after the W1C write", NJ_ACS_CMDERR(acs), 0);
}

static uint32_t dbg_reg_read(unsigned h, uint32_t regno, unsigned size, uint64_t *v)
{
    uint32_t err = dbg_cmd(h, NJ_CMD_AARSIZE(size) | NJ_CMD_TRANSFER | regno);
    *v = dmi_rd(NJ_DM_DATA0);
    if (size == 3) {
        *v |= (uint64_t)dmi_rd(NJ_DM_DATA1) << 32;
    }
    if (err) {
        dbg_clear_cmderr();
    }
    return err;
}

static uint32_t dbg_reg_write(unsigned h, uint32_t regno, unsigned size, uint64_t v)
{
    uint32_t err;
    dmi_wr(NJ_DM_DATA0, (uint32_t)v);
    if (size == 3) {
        dmi_wr(NJ_DM_DATA1, (uint32_t)(v >> 32));
    }
    err = dbg_cmd(h, NJ_CMD_AARSIZE(size) | NJ_CMD_TRANSFER | NJ_CMD_WRITE | regno);
    if (err) {
        dbg_clear_cmderr();
    }
    return err;
}

/* 32-bit read that must succeed. */
static uint32_t dbg_rd32(unsigned h, uint32_t regno, const char *what)
{
    uint64_t v = 0;
    uint32_t err = dbg_reg_read(h, regno, 2, &v);
    dbg_checkv(err == 0, what, err, 0);
    return (uint32_t)v;
}

static void dbg_wr32(unsigned h, uint32_t regno, uint32_t v, const char *what)
{
    uint32_t err = dbg_reg_write(h, regno, 2, v);
    dbg_checkv(err == 0, what, err, 0);
}

#endif
