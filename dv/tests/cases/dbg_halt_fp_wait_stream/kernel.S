/* dbg_halt_fp_wait_stream: kernel of the top-level test "halt request while a fence waits
 * for an FP instruction that waits for stream elements" (host program:
 * nj_dbg_fp_wait_host.h).
 *
 * Hart 0 spins in spin0 (the host's baseline halt), marks the FP phase, sets nj_ssr = 1
 * and executes fadd ft5, ft0, ft1 with no stream job (it waits for elements that never
 * come), then a fence, which waits in execute, and an integer spin (fpw_after_fence, the
 * halt point). The halt request has no FREP loop to abort: the abort comes from the
 * time-out, 1024 cycles after the request, and discards the fadd. After the resume the
 * spin ends, the hart clears nj_ssr and nj_fpstat and stores f5 (cleared by the start-up
 * code, never written) and fcsr into fpw_result. Other harts return at once. */
#include "nj_custom.h"
#include "../../common/nj_fp_acc_asm.h"
#include "../../common/nj_dbg_fp_wait_asm.h"

  .text
  .globl  main
main:
  bnez    a0, 9f
  FPW_SPIN0
  fsflags zero
  FPW_PHASE
  csrsi   0x7c0, 1
  NJ_FP_ADD ft5, ft0, ft1
  fence
  .globl  fpw_after_fence
fpw_after_fence:
  li      t0, 0
  li      t1, FPW_SPIN1_N
1:
  addi    t0, t0, 1
  bne     t0, t1, 1b
  csrci   0x7c0, 1
  csrw    0x7c1, zero
  FPW_STORE f5
9:
  li      a0, 0
  ret

  FPW_DATA
