/*
 * dbg_halt_resume: halt and resume over the DMI (test bench DMI agent), abstract register
 * reads and writes, and the cmderr cases that need a halted or a running hart.
 *
 *  1. Harts 0 and 1 are woken; hart 1 returns at once and sleeps in WFI, hart 0 counts in
 *     dbg_loop (kernel.S) after setting dbg_started, which the host polls. The DM is activated (dmstatus version 3, abstractcs datacount 2).
 *  2. Hart 0 is halted while running: dmstatus allhalted and not allrunning, haltsum0 bit
 *     0, dcsr.cause 3 (halt request), debugver 4, prv 3, dpc inside dbg_loop and equal to
 *     the model's next PC, dcsr equal to the model's reset value (but cause). Abstract
 *     reads of values the kernel set: s2, mscratch, and f9 (64 bits through data0/data1
 *     at FLEN 64, 32 bits at FLEN 32); x0 reads 0; t0 below the loop bound.
 *  3. Abstract writes: s4 and f10 (used by the kernel's stores after the resume) and t0 =
 *     N - 16 (ends the loop); the model adopts them (debug following), so the lock-step
 *     scoreboard and the final-memory scoreboard check the kernel's use of them. dscratch0
 *     written and read back; dcsr written all ones but step, zero, step and stopcount, and
 *     its reset value: each read back has the values of the debug chapter's field table
 *     (ebreakm, stopcount, step writable; debugver 4, prv 3, cause 3 kept; the other fields
 *     0). The model follows each write (nj_tb_model_csr) and compares each read back
 *     (nj_tb_model_csr_check), dscratch0 likewise.
 *  4. cmderr with W1C clearing: cmdtype 1 (2, not supported), postexec (2), aarsize 3 for
 *     a GPR (2), aarsize 3 for an FPR at FLEN 32 (2), regno 0x1040 (3), dscratch1 (3), a
 *     write to mhartid (3); a command written while cmderr is set is ignored (data0 keeps
 *     its value); transfer = 0 succeeds; the 64-bit FPR write and read back.
 *  5. Resume: allresumeack, allrunning; an abstract command to the running hart gives
 *     cmderr 4 (halt/resume); haltsum0 0.
 *  6. Hart 1 in WFI is halted (dcsr.cause 3, dpc = nj_sleep + 4: the wfi completes) and
 *     resumed. A nonexistent hart index reports allnonexistent.
 *  7. Hart 0's EOC; dbg_result holds the debugger's s4 and f10, the kernel's s2 and t0 = N,
 *     and 2 traps with mcause 2: the kernel's csrr of dscratch0 and dcsr after the resume
 *     are illegal (the debug registers are reachable only through abstract commands).
 * Without a design (stand-alone model run) only the kernel runs to its end.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_dbg_host.h"
#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define DBG_LOOP_N 200000u
#define S2_CONST 0x13579bdfu
#define MSCRATCH_CONST 0x2468ace0u
#define S4_VALUE 0xcafef00du
#define DSCRATCH_VALUE 0x0badf00du
/* dcsr writes and their read back (debug chapter, core debug registers): debugver 4,
 * cause 3 (the halt request), prv 3 whatever is written; ebreakm (15), stopcount (10) and
 * step (2) as written; every other field 0. */
#define DCSR_FIXED 0x400000c3u
#define DCSR_RESET 0x40000403u
#define F9_BITS64 0x400921fb54442d18ull
#define F9_BITS32 0x40490fdbu
#define F10_BITS64 0x4005bf0a8b145769ull
#define F10_BITS32 0x402df854u
#define REG_T0 5u
#define REG_S2 18u
#define REG_S4 20u
#define TIMEOUT 4000000u

static nj_t *c;

static void cmderr_case(unsigned h, uint32_t command, uint32_t expect, const char *what)
{
    uint32_t err = dbg_cmd(h, command);
    dbg_checkv(err == expect, what, err, expect);
    dbg_clear_cmderr();
}

static void halted_checks(unsigned flen64)
{
    uint32_t v;
    uint64_t f = 0;
    uint32_t err;
    v = dmi_rd(NJ_DM_HALTSUM0);
    dbg_checkv((v & 3u) == 1u, "haltsum0 with hart 0 halted", v, 1);
    v = dbg_rd32(0, CSR_DCSR, "dcsr read");
    dbg_checkv(DCSR_CAUSE(v) == 3u, "dcsr.cause after a halt request", DCSR_CAUSE(v), 3);
    dbg_checkv((v >> 28) == 4u, "dcsr.debugver", v >> 28, 4);
    dbg_checkv((v & 3u) == 3u, "dcsr.prv", v & 3u, 3);
    nj_tb_model_csr_check(0, CSR_DCSR, v);
    v = dbg_rd32(0, CSR_DPC, "dpc read");
    printf("HOST: hart 0 halted at dpc 0x%08x\n", v);
    nj_tb_model_csr_check(0, CSR_DPC, v);
    dbg_checkv(v >= NJ_SYM_dbg_loop && v < NJ_SYM_dbg_loop_end, "dpc inside dbg_loop", v,
               NJ_SYM_dbg_loop);
    v = dbg_rd32(0, NJ_CMD_REG_GPR(REG_S2), "s2 read");
    dbg_checkv(v == S2_CONST, "abstract read of s2", v, S2_CONST);
    v = dbg_rd32(0, NJ_CMD_REG_GPR(0), "x0 read");
    dbg_checkv(v == 0, "abstract read of x0", v, 0);
    v = dbg_rd32(0, CSR_MSCRATCH, "mscratch read");
    dbg_checkv(v == MSCRATCH_CONST, "abstract read of mscratch", v, MSCRATCH_CONST);
    v = dbg_rd32(0, NJ_CMD_REG_GPR(REG_T0), "t0 read");
    printf("HOST: hart 0 loop counter t0 = %u\n", v);
    dbg_checkv(v > 0 && v < DBG_LOOP_N - 16, "t0 inside the loop range", v, DBG_LOOP_N);
    if (flen64) {
        err = dbg_reg_read(0, NJ_CMD_REG_FPR(9), 3, &f);
        dbg_checkv(err == 0, "64-bit f9 read", err, 0);
        dbg_checkv(f == F9_BITS64, "f9 bits 31:0", (uint32_t)f, (uint32_t)F9_BITS64);
        dbg_checkv((f >> 32) == (F9_BITS64 >> 32), "f9 bits 63:32", (uint32_t)(f >> 32),
                   (uint32_t)(F9_BITS64 >> 32));
    } else {
        v = dbg_rd32(0, NJ_CMD_REG_FPR(9), "f9 read");
        dbg_checkv(v == F9_BITS32, "abstract read of f9", v, F9_BITS32);
    }
}

/* Writes dcsr (the model follows), reads it back and checks it against expect and against
 * the model. */
static void dcsr_case(uint32_t write, uint32_t expect, const char *what)
{
    uint32_t v;
    dbg_wr32(0, CSR_DCSR, write, what);
    nj_tb_model_csr(0, CSR_DCSR, write);
    v = dbg_rd32(0, CSR_DCSR, what);
    dbg_checkv(v == expect, what, v, expect);
    nj_tb_model_csr_check(0, CSR_DCSR, v);
}

static void write_checks(unsigned flen64)
{
    uint32_t v;
    uint64_t f = 0;
    uint32_t err;
    dbg_wr32(0, NJ_CMD_REG_GPR(REG_S4), S4_VALUE, "s4 write");
    nj_tb_model_gpr(0, REG_S4, S4_VALUE);
    v = dbg_rd32(0, NJ_CMD_REG_GPR(REG_S4), "s4 read back");
    dbg_checkv(v == S4_VALUE, "s4 read back", v, S4_VALUE);
    dbg_wr32(0, NJ_CMD_REG_GPR(REG_T0), DBG_LOOP_N - 16, "t0 write");
    nj_tb_model_gpr(0, REG_T0, DBG_LOOP_N - 16);
    dbg_wr32(0, NJ_CMD_REG_GPR(0), 0x55u, "x0 write (ignored, success)");
    v = dbg_rd32(0, NJ_CMD_REG_GPR(0), "x0 read after the write");
    dbg_checkv(v == 0, "x0 after a write", v, 0);
    dbg_wr32(0, CSR_DSCRATCH0, DSCRATCH_VALUE, "dscratch0 write");
    nj_tb_model_csr(0, CSR_DSCRATCH0, DSCRATCH_VALUE);
    v = dbg_rd32(0, CSR_DSCRATCH0, "dscratch0 read");
    dbg_checkv(v == DSCRATCH_VALUE, "dscratch0 read back", v, DSCRATCH_VALUE);
    nj_tb_model_csr_check(0, CSR_DSCRATCH0, v);
    dcsr_case(~DCSR_STEP, DCSR_FIXED | DCSR_EBREAKM | DCSR_STOPCOUNT,
              "dcsr written all ones but step");
    dcsr_case(0u, DCSR_FIXED, "dcsr written 0");
    dcsr_case(DCSR_STEP | DCSR_STOPCOUNT, DCSR_FIXED | DCSR_STEP | DCSR_STOPCOUNT,
              "dcsr written step and stopcount");
    /* The reset value again: no step at the resume, mcycle stopped while halted. */
    dcsr_case(DCSR_RESET, DCSR_FIXED | DCSR_STOPCOUNT, "dcsr written its reset value");
    if (flen64) {
        err = dbg_reg_write(0, NJ_CMD_REG_FPR(10), 3, F10_BITS64);
        dbg_checkv(err == 0, "64-bit f10 write", err, 0);
        nj_tb_model_fpr(0, 10, F10_BITS64);
        err = dbg_reg_read(0, NJ_CMD_REG_FPR(10), 3, &f);
        dbg_checkv(err == 0 && f == F10_BITS64, "64-bit f10 read back", (uint32_t)(f >> 32),
                   (uint32_t)(F10_BITS64 >> 32));
    } else {
        dbg_wr32(0, NJ_CMD_REG_FPR(10), F10_BITS32, "f10 write");
        nj_tb_model_fpr(0, 10, F10_BITS32);
        v = dbg_rd32(0, NJ_CMD_REG_FPR(10), "f10 read back");
        dbg_checkv(v == F10_BITS32, "f10 read back", v, F10_BITS32);
    }
}

static void cmderr_checks(unsigned flen64)
{
    uint32_t v;
    const uint32_t rd_s2 = NJ_CMD_AARSIZE(2) | NJ_CMD_TRANSFER | NJ_CMD_REG_GPR(REG_S2);
    cmderr_case(0, (1u << 24) | rd_s2, 2, "cmderr of cmdtype 1");
    cmderr_case(0, (1u << 18) | rd_s2, 2, "cmderr of postexec");
    cmderr_case(0, NJ_CMD_AARSIZE(3) | NJ_CMD_TRANSFER | NJ_CMD_REG_GPR(REG_S2), 2,
                "cmderr of a 64-bit GPR access");
    if (!flen64) {
        cmderr_case(0, NJ_CMD_AARSIZE(3) | NJ_CMD_TRANSFER | NJ_CMD_REG_FPR(9), 2,
                    "cmderr of a 64-bit FPR access at FLEN 32");
    }
    cmderr_case(0, NJ_CMD_AARSIZE(2) | NJ_CMD_TRANSFER | 0x1040u, 3, "cmderr of regno 0x1040");
    cmderr_case(0, NJ_CMD_AARSIZE(2) | NJ_CMD_TRANSFER | CSR_DSCRATCH1, 3,
                "cmderr of dscratch1");
    cmderr_case(0, NJ_CMD_AARSIZE(2) | NJ_CMD_TRANSFER | NJ_CMD_WRITE | CSR_MHARTID, 3,
                "cmderr of a write to mhartid");
    /* A command while cmderr is set is ignored: data0 keeps 0x5a5a0000. */
    v = dbg_cmd(0, 1u << 24);
    dbg_checkv(v == 2, "cmderr before the ignored command", v, 2);
    dmi_wr(NJ_DM_DATA0, 0x5a5a0000u);
    v = dbg_cmd(0, rd_s2);
    dbg_checkv(v == 2, "cmderr kept by an ignored command", v, 2);
    v = dmi_rd(NJ_DM_DATA0);
    dbg_checkv(v == 0x5a5a0000u, "data0 after a command ignored while cmderr is set", v,
               0x5a5a0000u);
    dbg_clear_cmderr();
    /* transfer = 0: success without effect. */
    v = dbg_cmd(0, NJ_CMD_AARSIZE(2) | NJ_CMD_REG_GPR(REG_S2));
    dbg_checkv(v == 0, "cmderr of a command with transfer 0", v, 0);
    v = dmi_rd(NJ_DM_DATA0);
    dbg_checkv(v == 0x5a5a0000u, "data0 after a command with transfer 0", v, 0x5a5a0000u);
}

int nj_host_main(const nj_host_env_t *env)
{
    const unsigned flen64 = (env->cfg_sel == 0);
    uint32_t v;
    uint32_t done = 0;
    uint32_t code = 0;
    uint64_t res[4] = {0, 0, 0, 0};
    unsigned n;
    c = dbg_open_load(env);
    if (c == NULL) {
        return 1;
    }
    dbg_check(nj_wake(c, 0x3u) == NJ_OK, "wake");
    if (!nj_tb_dmi_available()) {
        return dbg_end_without_dmi(c, 0, TIMEOUT);
    }
    dbg_init(env);
    v = dbg_status(0);
    dbg_checkv((v & NJ_DMS_ALLRUNNING) != 0, "dmstatus allrunning of the running hart 0", v,
               NJ_DMS_ALLRUNNING);

    for (n = 0; n < 2000; n++) {
        dbg_check(nj_read32(c, NJ_SYM_dbg_started - NJ_SYM__start, &v) == NJ_OK,
                  "dbg_started read");
        if (v == 1u) {
            break;
        }
    }
    dbg_check(v == 1u, "hart 0 did not reach dbg_loop");
    n = dbg_halt(0);
    printf("HOST: hart 0 halted after %u dmstatus polls\n", n);
    halted_checks(flen64);
    write_checks(flen64);
    cmderr_checks(flen64);

    n = dbg_resume(0);
    printf("HOST: hart 0 resume acknowledged after %u dmstatus polls\n", n);
    v = dbg_status(0);
    dbg_checkv((v & (NJ_DMS_ALLRUNNING | NJ_DMS_ALLHALTED)) == NJ_DMS_ALLRUNNING,
               "dmstatus after the resume", v, NJ_DMS_ALLRUNNING);
    cmderr_case(0, NJ_CMD_AARSIZE(2) | NJ_CMD_TRANSFER | NJ_CMD_REG_GPR(REG_S2), 4,
                "cmderr of a command to a running hart");
    v = dmi_rd(NJ_DM_HALTSUM0);
    dbg_checkv(v == 0, "haltsum0 after the resume", v, 0);

    /* Hart 1 sleeps in WFI after its EOC. */
    for (n = 0; n < 100 && !done; n++) {
        dbg_check(nj_eoc_read(c, 1, &done, &code) == NJ_OK, "EOC read of hart 1");
    }
    dbg_check(done && code == 0, "EOC of hart 1");
    dbg_halt(1);
    v = dbg_rd32(1, CSR_DCSR, "dcsr read of hart 1");
    dbg_checkv(DCSR_CAUSE(v) == 3u, "dcsr.cause of hart 1 halted in WFI", DCSR_CAUSE(v), 3);
    v = dbg_rd32(1, CSR_DPC, "dpc read of hart 1");
    dbg_checkv(v == NJ_SYM_nj_sleep + 4u, "dpc of hart 1 halted in WFI", v,
               NJ_SYM_nj_sleep + 4u);
    nj_tb_model_csr_check(1, CSR_DPC, v);
    v = dmi_rd(NJ_DM_HALTSUM0);
    dbg_checkv((v & 3u) == 2u, "haltsum0 with hart 1 halted", v, 2);
    dbg_resume(1);
    v = dbg_status(1);
    dbg_checkv((v & (NJ_DMS_ALLRUNNING | NJ_DMS_ALLHALTED)) == NJ_DMS_ALLRUNNING,
               "dmstatus of hart 1 after the resume", v, NJ_DMS_ALLRUNNING);
    v = dbg_status(nj_num_harts(c));
    dbg_checkv((v & NJ_DMS_ALLNONEXISTENT) != 0, "dmstatus allnonexistent of hart NUM_HARTS",
               v, NJ_DMS_ALLNONEXISTENT);

    dbg_wait_eoc0(c, "EOC of hart 0 after the resume");
    dbg_check(nj_read_block(c, NJ_SYM_dbg_result - NJ_SYM__start, res, sizeof(res)) == NJ_OK,
              "dbg_result read");
    dbg_checkv((uint32_t)res[0] == S4_VALUE, "kernel's store of the debugger's s4",
               (uint32_t)res[0], S4_VALUE);
    dbg_checkv((uint32_t)(res[0] >> 32) == S2_CONST, "kernel's store of s2",
               (uint32_t)(res[0] >> 32), S2_CONST);
    dbg_checkv((uint32_t)res[1] == DBG_LOOP_N, "kernel's store of t0", (uint32_t)res[1],
               DBG_LOOP_N);
    if (flen64) {
        dbg_checkv(res[2] == F10_BITS64, "kernel's store of the debugger's f10",
                   (uint32_t)res[2], (uint32_t)F10_BITS64);
    } else {
        dbg_checkv((uint32_t)res[2] == F10_BITS32, "kernel's store of the debugger's f10",
                   (uint32_t)res[2], F10_BITS32);
    }
    dbg_checkv((uint32_t)res[3] == 2u, "traps of the kernel's dscratch0 and dcsr reads",
               (uint32_t)res[3], 2);
    dbg_checkv((uint32_t)(res[3] >> 32) == 2u, "mcause of the kernel's dcsr read",
               (uint32_t)(res[3] >> 32), 2);
    nj_close(c);
    return dbg_failed;
}
