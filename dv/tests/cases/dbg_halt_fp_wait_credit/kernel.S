/* dbg_halt_fp_wait_credit: kernel of the top-level test "halt request while an offload
 * waits in execute for a credit behind a running FREP loop" (host program:
 * nj_dbg_fp_wait_host.h).
 *
 * Hart 0 spins in spin0 (the host's baseline halt), then sets f1 = 1.0, f4 = 0, marks the
 * FP phase and issues frep.o with rs1 = FREP_RS1 of fadd f4, f4, f1, followed by LIST_N
 * more FP instructions (fpw_list), more than the FP subsystem's input queue and the
 * offload register hold, so the core waits in execute for an offload credit while the
 * loop replays; then a fence. Every FP instruction of the phase is fadd f4, f4, f1, so f4
 * counts those that issued whichever the abort discards, and the model's expected order
 * of FP issues stays the design's. After the resume the rest of the list runs and the hart
 * stores f4 and fcsr into fpw_result. Other harts return at once. */
#define FREP_RS1 200000
#define LIST_N 40
#include "nj_custom.h"
#include "../../common/nj_fp_acc_asm.h"
#include "../../common/nj_dbg_fp_wait_asm.h"

  .text
  .globl  main
main:
  bnez    a0, 9f
  FPW_SPIN0
  NJ_FP_ACC_INIT
  fsflags zero
  li      t1, FREP_RS1
  FPW_PHASE
  NJ_FREP_O t1, 1, 0, 1
  NJ_FP_ACC_ADD
  .globl  fpw_list
fpw_list:
  .rept   LIST_N
  NJ_FP_ACC_ADD
  .endr
  fence
  .globl  fpw_after_fence
fpw_after_fence:
  FPW_STORE f4
9:
  li      a0, 0
  ret

  FPW_DATA
