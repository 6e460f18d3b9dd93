/* dbg_step_frep: kernel of the top-level test "single step over frep".
 *
 * Hart 0 installs ill_handler (handler.S: records the trap, skips the instruction), sets
 * f1 = 1.0, f2 = 2.0 and the accumulators f10 to f13 = 0, s4 = s5 = 0, t1 = FREP_RS1.
 * Part 1: ebreak at step_ebreak1 (Debug Mode with dcsr.ebreakm; the debugger moves dpc to
 * step_frep1 and steps), frep.o t1 with a body of two fadd (f10 += 1.0, f11 += 2.0, no
 * staggering), then STEP_ADDI times addi s4, s4, 1 from step_addi1. Part 2: the same at
 * step_ebreak2 / step_frep2 with f12, f13, and an ecall right after the body
 * (step_ecall), then STEP_ADDI times addi s5, s5, 1. The hart stores s4, s5, f10 to f13
 * into step_result and returns. Other harts return at once. */
#define FREP_RS1 2
#define STEP_ADDI 8
#include "nj_custom.h"
#include "../../common/nj_fp_acc_asm.h"

  .text
  .globl  main
main:
  bnez    a0, 9f
  la      t0, ill_handler
  csrw    mtvec, t0
  li      t0, 1
  NJ_FP_CVT f1, t0
  li      t0, 2
  NJ_FP_CVT f2, t0
  NJ_FP_CVT f10, zero
  NJ_FP_CVT f11, zero
  NJ_FP_CVT f12, zero
  NJ_FP_CVT f13, zero
  fsflags zero
  li      s4, 0
  li      s5, 0
  li      t1, FREP_RS1
  .globl  step_ebreak1
step_ebreak1:
  ebreak
  .globl  step_frep1
step_frep1:
  NJ_FREP_O t1, 2, 0, 1
  NJ_FP_ADD f10, f10, f1
  NJ_FP_ADD f11, f11, f2
  .globl  step_addi1
step_addi1:
  .rept   STEP_ADDI
  addi    s4, s4, 1
  .endr
  .globl  step_ebreak2
step_ebreak2:
  ebreak
  .globl  step_frep2
step_frep2:
  NJ_FREP_O t1, 2, 0, 1
  NJ_FP_ADD f12, f12, f1
  NJ_FP_ADD f13, f13, f2
  .globl  step_ecall
step_ecall:
  ecall
  .globl  step_addi2
step_addi2:
  .rept   STEP_ADDI
  addi    s5, s5, 1
  .endr
  la      t2, step_result
  sw      s4, 0(t2)
  sw      s5, 4(t2)
  NJ_FP_STORE f10, 8(t2)
  NJ_FP_STORE f11, 16(t2)
  NJ_FP_STORE f12, 24(t2)
  NJ_FP_STORE f13, 32(t2)
9:
  li      a0, 0
  ret

  .data
  .align  3
  .globl  step_result
step_result:
  .dword  0
  .dword  0
  .dword  0
  .dword  0
  .dword  0
