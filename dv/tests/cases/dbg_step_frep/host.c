/*
 * dbg_step_frep: single step (dcsr.step) of frep (debug chapter, entry by single step:
 * exactly one instruction enters execute, the next one that would enter execute becomes
 * the halt point; stepping frep executes frep and its whole body, the window rule, and
 * the step completes when the loop has finished).
 *
 *  1. Hart 0 is halted while parked, dcsr.ebreakm is set, the hart is woken and resumed;
 *     it enters Debug Mode at step_ebreak1 (cause 1).
 *  2. dpc = step_frep1 (an frep.o whose body is two fadd, FREP_RS1 + 1 repetitions; the
 *     model follows), dcsr.step = 1, resume. Expected: halt with cause 4, dpc =
 *     step_addi1 (the first of eight addi s4, s4, 1 after the body), s4 = 0, and the loop
 *     done: f10 = 3.0, f11 = 6.0 (abstract reads). A second step executes exactly the
 *     first addi: dpc = step_addi1 + 4, s4 = 1. Step cleared, resume.
 *  3. The hart enters Debug Mode at step_ebreak2; dpc = step_frep2 (the same loop on f12,
 *     f13, with an ecall right after the body), step, resume. Expected: cause 4, dpc =
 *     step_ecall, no trap taken (the kernel's trap count 0), f12 = 3.0, f13 = 6.0. A
 *     second step executes the ecall, which traps: dpc = ill_handler (the handler's first
 *     instruction), mcause 11, mepc = step_ecall. Step cleared, resume.
 *  4. EOC code 0; step_result: s4 = s5 = 8, f10 to f13 = 3.0, 6.0, 3.0, 6.0; one trap
 *     (mcause 11). The lock-step scoreboard checks every commit against the model.
 * Without a design (stand-alone model run) the ebreaks trap and are skipped by the
 * kernel's handler, and the kernel runs to its end.
 */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../common/nj_dbg_host.h"
#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define FREP_REPS 3u  /* FREP_RS1 + 1 of kernel.S */
#define STEP_ADDI 8u
#define REG_S4 20u
#define REG_S5 21u
#define CSR_MEPC 0x341u
#define CSR_MCAUSE 0x342u
#define CAUSE_ECALL_M 11u
#define TIMEOUT 4000000u

static unsigned g_flen64;

/* FP register bits against a small whole number (FLEN 64: double; else single, the low
 * 32 bits). */
static int fp_is(uint64_t bits, double value)
{
    if (g_flen64) {
        double d;
        memcpy(&d, &bits, sizeof(d));
        return d == value;
    } else {
        float f;
        uint32_t w = (uint32_t)bits;
        memcpy(&f, &w, sizeof(f));
        return f == (float)value;
    }
}

static void check_fpr(unsigned r, double value, const char *when)
{
    uint64_t v = 0;
    char what[160];
    uint32_t err = dbg_reg_read(0, NJ_CMD_REG_FPR(r), g_flen64 ? 3 : 2, &v);
    snprintf(what, sizeof(what), "%s: f%u = %.1f (frep loop completed by the step)", when, r,
             value);
    dbg_checkv(err == 0 && fp_is(v, value), what, (uint32_t)v, 0);
}

static int wait_halted(const char *what)
{
    for (unsigned n = 0; n < DBG_POLL_LIMIT; n++) {
        if (dbg_status(0) & NJ_DMS_ALLHALTED) {
            return 1;
        }
    }
    dbg_check(0, what);
    return 0;
}

/* Resumes with dcsr.step set and checks the step's halt: cause 4, dpc = exp_dpc. */
static uint32_t step(const char *when, uint32_t exp_dpc)
{
    uint32_t v;
    char what[160];
    dbg_resume(0);
    snprintf(what, sizeof(what), "%s: hart halted after the step", when);
    if (!wait_halted(what)) {
        return 0;
    }
    v = dbg_rd32(0, CSR_DCSR, "dcsr read after a step");
    snprintf(what, sizeof(what), "%s: dcsr.cause", when);
    dbg_checkv(DCSR_CAUSE(v) == 4u, what, DCSR_CAUSE(v), 4);
    v = dbg_rd32(0, CSR_DPC, "dpc read after a step");
    printf("HOST: %s: dpc 0x%08x\n", when, v);
    snprintf(what, sizeof(what), "%s: dpc", when);
    dbg_checkv(v == exp_dpc, what, v, exp_dpc);
    return v;
}

/* Waits for the ebreak's Debug Mode entry at pc, moves dpc to pc + 4 (the frep; the model
 * follows) and sets dcsr.step. */
static void enter_at_ebreak(uint32_t pc, uint32_t dcsr, const char *when)
{
    uint32_t v;
    char what[160];
    snprintf(what, sizeof(what), "%s: hart halted at its ebreak", when);
    if (!wait_halted(what)) {
        return;
    }
    v = dbg_rd32(0, CSR_DCSR, "dcsr read after the ebreak");
    dbg_checkv(DCSR_CAUSE(v) == 1u, "dcsr.cause after ebreak", DCSR_CAUSE(v), 1);
    v = dbg_rd32(0, CSR_DPC, "dpc read after the ebreak");
    dbg_checkv(v == pc, "dpc after ebreak", v, pc);
    dbg_wr32(0, CSR_DPC, pc + 4u, "dpc write (the frep)");
    nj_tb_model_pc(0, pc + 4u);
    dbg_wr32(0, CSR_DCSR, dcsr | DCSR_STEP, "dcsr write (step)");
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c;
    uint32_t v;
    uint32_t dcsr;
    uint32_t trap_save[4];
    uint64_t res[5];
    g_flen64 = (env->cfg_sel == 0);
    c = dbg_open_load(env);
    if (c == NULL) {
        return 1;
    }
    if (!nj_tb_dmi_available()) {
        return dbg_end_without_dmi(c, 1, TIMEOUT);
    }
    dbg_init(env);
    /* 1. parked hart, ebreakm */
    dbg_check(dbg_halt(0) != 0, "parked hart 0 halted");
    dcsr = dbg_rd32(0, CSR_DCSR, "dcsr read of the parked hart") | DCSR_EBREAKM;
    dbg_wr32(0, CSR_DCSR, dcsr, "dcsr write (ebreakm)");
    dbg_check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    dbg_resume(0);

    /* 2. step of frep.o followed by addi */
    enter_at_ebreak(NJ_SYM_step_ebreak1, dcsr, "part 1");
    step("step of frep (body of two fadd, then addi)", NJ_SYM_step_addi1);
    v = dbg_rd32(0, NJ_CMD_REG_GPR(REG_S4), "s4 read");
    dbg_checkv(v == 0u, "s4 after the step of frep (no addi executed)", v, 0);
    check_fpr(10, 1.0 * FREP_REPS, "step of frep");
    check_fpr(11, 2.0 * FREP_REPS, "step of frep");
    step("step of the first addi", NJ_SYM_step_addi1 + 4u);
    v = dbg_rd32(0, NJ_CMD_REG_GPR(REG_S4), "s4 read");
    dbg_checkv(v == 1u, "s4 after the step of the first addi", v, 1);
    dbg_wr32(0, CSR_DCSR, dcsr, "dcsr write (step cleared)");
    dbg_resume(0);

    /* 3. step of frep.o followed by ecall */
    enter_at_ebreak(NJ_SYM_step_ebreak2, dcsr, "part 2");
    v = step("step of frep (body of two fadd, then ecall)", NJ_SYM_step_ecall);
    dbg_check(v != NJ_SYM_ill_handler, "the step of frep ended in the trap handler");
    dbg_check(nj_read_block(c, NJ_SYM_trap_save - NJ_SYM__start, trap_save, sizeof(trap_save)) ==
                  NJ_OK, "trap_save read");
    dbg_checkv(trap_save[3] == 0u, "traps taken by the step of frep (ecall not executed)",
               trap_save[3], 0);
    check_fpr(12, 1.0 * FREP_REPS, "step of frep before ecall");
    check_fpr(13, 2.0 * FREP_REPS, "step of frep before ecall");
    step("step of the ecall (traps)", NJ_SYM_ill_handler);
    v = dbg_rd32(0, CSR_MCAUSE, "mcause read");
    dbg_checkv(v == CAUSE_ECALL_M, "mcause after the stepped ecall", v, CAUSE_ECALL_M);
    v = dbg_rd32(0, CSR_MEPC, "mepc read");
    dbg_checkv(v == NJ_SYM_step_ecall, "mepc after the stepped ecall", v, NJ_SYM_step_ecall);
    dbg_wr32(0, CSR_DCSR, dcsr, "dcsr write (step cleared)");
    dbg_resume(0);

    /* 4. the kernel's end */
    dbg_wait_eoc0(c, "EOC of hart 0");
    dbg_check(nj_read_block(c, NJ_SYM_step_result - NJ_SYM__start, res, sizeof(res)) == NJ_OK,
              "step_result read");
    dbg_checkv((uint32_t)res[0] == STEP_ADDI, "stored s4", (uint32_t)res[0], STEP_ADDI);
    dbg_checkv((uint32_t)(res[0] >> 32) == STEP_ADDI, "stored s5", (uint32_t)(res[0] >> 32),
               STEP_ADDI);
    dbg_check(fp_is(res[1], 1.0 * FREP_REPS) && fp_is(res[2], 2.0 * FREP_REPS) &&
                  fp_is(res[3], 1.0 * FREP_REPS) && fp_is(res[4], 2.0 * FREP_REPS),
              "stored f10 to f13");
    dbg_check(nj_read_block(c, NJ_SYM_trap_save - NJ_SYM__start, trap_save, sizeof(trap_save)) ==
                  NJ_OK, "trap_save read");
    dbg_checkv(trap_save[3] == 1u, "traps taken (the ecall)", trap_save[3], 1);
    dbg_checkv(trap_save[1] == CAUSE_ECALL_M, "cause of the trap", trap_save[1], CAUSE_ECALL_M);
    nj_close(c);
    return dbg_failed;
}
