/* dbg_ebreak_halt: kernel of the test "ebreak and a halt request at the same instruction".
 *
 * Hart 0 sets f1 = 1.0 and f4..f7 = 0, marks ebh_ready and issues one frep.o of EBH_REPS
 * staggered additions (as dbg_halt_frep), immediately followed by an ebreak (ebh_ebreak).
 * With dcsr.ebreakm set the ebreak is a halt point: it waits in execute until the FP
 * subsystem is idle, thousands of cycles, and the debugger's halt request arrives while it
 * waits, so both causes meet at the ebreak. Then the hart stores f4..f7 in ebh_result and
 * returns 0. Other harts return at once. */
#define EBH_REPS 3000
#include "nj_custom.h"

  .text
  .globl  main
main:
  bnez    a0, 9f
  li      t0, 1
#if NJ_FLEN == 64
  fcvt.d.w f1, t0
  fcvt.d.w f4, zero
  fcvt.d.w f5, zero
  fcvt.d.w f6, zero
  fcvt.d.w f7, zero
#else
  fcvt.s.w f1, t0
  fcvt.s.w f4, zero
  fcvt.s.w f5, zero
  fcvt.s.w f6, zero
  fcvt.s.w f7, zero
#endif
  la      t2, ebh_ready
  li      t3, 1
  sw      t3, 0(t2)
  li      t1, EBH_REPS - 1
  NJ_FREP_O t1, 1, (NJ_FREP_STAGGER_RD | NJ_FREP_STAGGER_RS1), 4
#if NJ_FLEN == 64
  fadd.d  f4, f4, f1
#else
  fadd.s  f4, f4, f1
#endif
  .globl  ebh_ebreak
ebh_ebreak:
  ebreak
  la      t2, ebh_result
#if NJ_FLEN == 64
  fsd     f4, 0(t2)
  fsd     f5, 8(t2)
  fsd     f6, 16(t2)
  fsd     f7, 24(t2)
#else
  fsw     f4, 0(t2)
  fsw     f5, 8(t2)
  fsw     f6, 16(t2)
  fsw     f7, 24(t2)
#endif
9:
  li      a0, 0
  ret

  .data
  .align  3
  .globl  ebh_ready
ebh_ready:
  .word   0
  .word   0
  .globl  ebh_result
ebh_result:
  .dword  0
  .dword  0
  .dword  0
  .dword  0
