/* Test environment of the riscv-tests ISA suite on a Nightjar-CC hart (physical memory,
 * machine mode only). It provides the macros the suite's tests expect of an environment
 * (RVTEST_CODE_BEGIN and _END, RVTEST_PASS and _FAIL, TESTNUM, RVTEST_DATA_BEGIN and _END,
 * the RVTEST_RV32* and RVTEST_RV64* selectors) for the cluster:
 *
 *   - The woken hart starts at BOOT_ADDR = Cfg.ClusterBase, the first word of .text.init.
 *   - Reset clears every integer register and, with mstatus.FS on for that time, every FP
 *     register (the design's register files start from random state), installs the trap
 *     vector and enters the test with mret. PMP, satp, medeleg, mideleg, stvec and
 *     mnstatus are not touched: the hart is M-mode only and has none of them.
 *   - Pass, fail and an unexpected trap end the same way as in the suite's own physical
 *     environment: TESTNUM (1 on pass, (n << 1) | 1 when test n failed, | 1337 on an
 *     unexpected trap) is stored to tohost, which Spike's host interface reads as its exit
 *     code. On the cluster tohost is a plain TCDM word; the value also goes to the hart's
 *     EOC register (which raises the host's EOC interrupt) and the hart sleeps in WFI.
 *   - Only the hart with mhartid 0 runs the test; any other hart sleeps.
 */
#ifndef NJ_RISCV_TEST_H
#define NJ_RISCV_TEST_H

#include "encoding.h"

#define NJ_RVTEST_EOC_ADDR 0x10080080

#define RVTEST_RV64U \
  .macro init;       \
  .endm

#define RVTEST_RV64UF \
  .macro init;        \
  RVTEST_FP_ENABLE;   \
  .endm

#define RVTEST_RV32U \
  .macro init;       \
  .endm

#define RVTEST_RV32UF \
  .macro init;        \
  RVTEST_FP_ENABLE;   \
  .endm

#define RVTEST_RV64M        \
  .macro init;              \
  RVTEST_ENABLE_MACHINE;    \
  .endm

#define RVTEST_RV32M        \
  .macro init;              \
  RVTEST_ENABLE_MACHINE;    \
  .endm

#define RVTEST_RV64S        \
  .macro init;              \
  .endm

#define RVTEST_RV32S        \
  .macro init;              \
  .endm

#if __riscv_xlen == 64
#define CHECK_XLEN li a0, 1; slli a0, a0, 31; bgez a0, 1f; RVTEST_PASS; 1:
#else
#define CHECK_XLEN li a0, 1; slli a0, a0, 31; bltz a0, 1f; RVTEST_PASS; 1:
#endif

#define RVTEST_ENABLE_MACHINE \
  li a0, MSTATUS_MPP;         \
  csrs mstatus, a0;

#define RVTEST_FP_ENABLE                  \
  li a0, MSTATUS_FS & (MSTATUS_FS >> 1);  \
  csrs mstatus, a0;                       \
  csrwi fcsr, 0

/* FP register clear: FP64 zero where the hart has D, FP32 zero otherwise. */
#if NJ_FLEN == 64
#define NJ_FCLR(r) fcvt.d.w r, zero;
#else
#define NJ_FCLR(r) fmv.w.x r, zero;
#endif

#define NJ_INIT_XREG                                                          \
  li x1, 0; li x2, 0; li x3, 0; li x4, 0; li x5, 0; li x6, 0; li x7, 0;       \
  li x8, 0; li x9, 0; li x10, 0; li x11, 0; li x12, 0; li x13, 0; li x14, 0;  \
  li x15, 0; li x16, 0; li x17, 0; li x18, 0; li x19, 0; li x20, 0;           \
  li x21, 0; li x22, 0; li x23, 0; li x24, 0; li x25, 0; li x26, 0;           \
  li x27, 0; li x28, 0; li x29, 0; li x30, 0; li x31, 0;

#define NJ_INIT_FREG                                                          \
  li t0, MSTATUS_FS & (MSTATUS_FS >> 1);                                      \
  csrs mstatus, t0;                                                           \
  NJ_FCLR(f0) NJ_FCLR(f1) NJ_FCLR(f2) NJ_FCLR(f3) NJ_FCLR(f4) NJ_FCLR(f5)     \
  NJ_FCLR(f6) NJ_FCLR(f7) NJ_FCLR(f8) NJ_FCLR(f9) NJ_FCLR(f10) NJ_FCLR(f11)   \
  NJ_FCLR(f12) NJ_FCLR(f13) NJ_FCLR(f14) NJ_FCLR(f15) NJ_FCLR(f16)            \
  NJ_FCLR(f17) NJ_FCLR(f18) NJ_FCLR(f19) NJ_FCLR(f20) NJ_FCLR(f21)            \
  NJ_FCLR(f22) NJ_FCLR(f23) NJ_FCLR(f24) NJ_FCLR(f25) NJ_FCLR(f26)            \
  NJ_FCLR(f27) NJ_FCLR(f28) NJ_FCLR(f29) NJ_FCLR(f30) NJ_FCLR(f31)            \
  csrwi fcsr, 0;                                                              \
  li t0, 0;

#define EXTRA_TVEC_USER
#define EXTRA_TVEC_MACHINE
#define EXTRA_INIT
#define EXTRA_INIT_TIMER

#define INTERRUPT_HANDLER j other_exception /* No interrupts should occur */

#define RVTEST_CODE_BEGIN                                               \
        .section .text.init;                                            \
        .align  6;                                                      \
        .weak stvec_handler;                                            \
        .weak mtvec_handler;                                            \
        .globl _start;                                                  \
_start:                                                                 \
        j reset_vector;                                                 \
        .align 2;                                                       \
trap_vector:                                                            \
        /* ecall ends the test (pass and fail macros) */                \
        csrr t5, mcause;                                                \
        li t6, CAUSE_USER_ECALL;                                        \
        beq t5, t6, write_tohost;                                       \
        li t6, CAUSE_SUPERVISOR_ECALL;                                  \
        beq t5, t6, write_tohost;                                       \
        li t6, CAUSE_MACHINE_ECALL;                                     \
        beq t5, t6, write_tohost;                                       \
        /* a test's own handler, if it defines one */                   \
        la t5, mtvec_handler;                                           \
        beqz t5, 1f;                                                    \
        jr t5;                                                          \
  1:    csrr t5, mcause;                                                \
        bgez t5, handle_exception;                                      \
        INTERRUPT_HANDLER;                                              \
handle_exception:                                                       \
  other_exception:                                                      \
  1:    ori TESTNUM, TESTNUM, 1337;                                     \
  write_tohost:                                                         \
        sw TESTNUM, tohost, t5;                                         \
        sw zero, tohost + 4, t5;                                        \
        li t5, NJ_RVTEST_EOC_ADDR;                                      \
        sw TESTNUM, 0(t5);                                              \
  2:    wfi;                                                            \
        j 2b;                                                           \
reset_vector:                                                           \
        NJ_INIT_XREG;                                                   \
        csrr a0, mhartid;                                               \
  3:    beqz a0, 4f;                                                    \
        wfi;                                                            \
        j 3b;                                                           \
  4:    NJ_INIT_FREG;                                                   \
        li TESTNUM, 0;                                                  \
        la t0, trap_vector;                                             \
        csrw mtvec, t0;                                                 \
        CHECK_XLEN;                                                     \
        csrwi mstatus, 0;                                               \
        init;                                                           \
        EXTRA_INIT;                                                     \
        EXTRA_INIT_TIMER;                                               \
        la t0, 1f;                                                      \
        csrw mepc, t0;                                                  \
        csrr a0, mhartid;                                               \
        mret;                                                           \
        .section .text;                                                 \
1:

#define RVTEST_CODE_END                                                 \
        unimp

#define RVTEST_PASS                                                     \
        fence;                                                          \
        li TESTNUM, 1;                                                  \
        li a7, 93;                                                      \
        li a0, 0;                                                       \
        ecall

#define TESTNUM gp
#define RVTEST_FAIL                                                     \
        fence;                                                          \
1:      beqz TESTNUM, 1b;                                               \
        sll TESTNUM, TESTNUM, 1;                                        \
        or TESTNUM, TESTNUM, 1;                                         \
        li a7, 93;                                                      \
        addi a0, TESTNUM, 0;                                            \
        ecall

#define EXTRA_DATA

#define RVTEST_DATA_BEGIN                                               \
        EXTRA_DATA                                                      \
        .pushsection .tohost,"aw",@progbits;                            \
        .align 6; .global tohost; tohost: .dword 0; .size tohost, 8;    \
        .align 6; .global fromhost; fromhost: .dword 0; .size fromhost, 8;\
        .popsection;                                                    \
        .align 4; .global begin_signature; begin_signature:

#define RVTEST_DATA_END .align 4; .global end_signature; end_signature:

#endif
