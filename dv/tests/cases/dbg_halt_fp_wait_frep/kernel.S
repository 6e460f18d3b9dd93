/* dbg_halt_fp_wait_frep: kernel of the top-level test "halt request while a fence waits
 * for a running FREP loop" (host program: nj_dbg_fp_wait_host.h).
 *
 * Hart 0 spins in spin0 (the host's baseline halt), then sets f1 = 1.0, f4 = 0, marks the
 * FP phase and issues frep.o with rs1 = FREP_RS1 (FREP_RS1 + 1 repetitions) of
 * fadd f4, f4, f1, then a fence, which waits in execute for the FP subsystem while the
 * loop replays (about 4 cycles per repetition). The halt request aborts the loop; the
 * halt point is fpw_after_fence. After the resume the hart stores f4 and fcsr into
 * fpw_result and returns. Other harts return at once. */
#define FREP_RS1 200000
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
  fence
  .globl  fpw_after_fence
fpw_after_fence:
  FPW_STORE f4
9:
  li      a0, 0
  ret

  FPW_DATA
