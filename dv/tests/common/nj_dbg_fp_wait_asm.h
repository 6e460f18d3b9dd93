/* nj_dbg_fp_wait_asm.h: assembly macros of the kernels of dbg_halt_fp_wait_frep, _credit
 * and _stream (host program: nj_dbg_fp_wait_host.h), in the FLEN format.
 *
 * FPW_SPIN0: fpw_flags[0] = 1, then FPW_SPIN0_N iterations of an integer loop (spin0 ..
 * spin0_end), where the host halts hart 0 for its baseline. FPW_PHASE: fpw_flags[1] = 1
 * (the FP phase starts). FPW_STORE reg: the FP register reg and fcsr into fpw_result.
 * FPW_DATA: the flags and the result. t2 holds fpw_flags from FPW_SPIN0 on. */
#ifndef NJ_DBG_FP_WAIT_ASM_H
#define NJ_DBG_FP_WAIT_ASM_H

#define FPW_SPIN0_N 20000
#define FPW_SPIN1_N 200

.macro FPW_SPIN0
  la      t2, fpw_flags
  li      t3, 1
  sw      t3, 0(t2)
  li      t0, 0
  li      t1, FPW_SPIN0_N
  .globl  spin0
spin0:
  addi    t0, t0, 1
  .globl  spin0_end
spin0_end:
  bne     t0, t1, spin0
.endm

.macro FPW_PHASE
  li      t3, 1
  sw      t3, 4(t2)
.endm

.macro FPW_STORE reg
  la      t2, fpw_result
  NJ_FP_STORE \reg, 0(t2)
  frcsr   t3
  sw      t3, 8(t2)
.endm

.macro FPW_DATA
  .data
  .align  3
  .globl  fpw_flags
fpw_flags:
  .word   0
  .word   0
  .globl  fpw_result
fpw_result:
  .dword  0
  .dword  0
.endm

#endif
