/* dbg_abstract_fp: kernel of the abstract FP CSR access and busy test.
 *
 * Hart 0 clears fcsr, divides 1 by 3 (fflags NX), sets fp_ready and spins until the host
 * sets fp_go; the debugger halts it in the spin loop and sets frm to round up (RUP) through
 * abstract commands. After the resume the hart adds fp_tiny (2^-60 at FLEN 64, 2^-30 at
 * FLEN 32) to 1.0 with the dynamic rounding mode and stores the sum and fcsr into fp_result:
 * round up gives the next number above 1.0, round to nearest would give 1.0. Other harts
 * return at once. */
  .text
  .globl  main
main:
  bnez    a0, 9f
  fscsr   zero
  li      t0, 1
  li      t1, 3
  la      t3, fp_tiny
#if NJ_FLEN == 64
  fcvt.d.w f1, t0
  fcvt.d.w f2, t1
  fdiv.d  f3, f1, f2
  fld     f4, 0(t3)
#else
  fcvt.s.w f1, t0
  fcvt.s.w f2, t1
  fdiv.s  f3, f1, f2
  flw     f4, 0(t3)
#endif
  la      t2, fp_ready
  li      t0, 1
  sw      t0, 0(t2)
  la      t2, fp_go
  .globl  fp_spin
fp_spin:
  lw      t0, 0(t2)
  beqz    t0, fp_spin
  .globl  fp_spin_end
fp_spin_end:
  la      t2, fp_result
#if NJ_FLEN == 64
  fadd.d  f5, f1, f4
  fsd     f5, 0(t2)
#else
  fadd.s  f5, f1, f4
  fsw     f5, 0(t2)
#endif
  frcsr   t0
  sw      t0, 8(t2)
  frrm    t0
  sw      t0, 12(t2)
9:
  li      a0, 0
  ret

  .data
  .align  3
  .globl  fp_tiny
fp_tiny:
#if NJ_FLEN == 64
  .dword  0x3c30000000000000
#else
  .word   0x30800000
  .word   0
#endif
  .globl  fp_ready
fp_ready:
  .word   0
  .globl  fp_go
fp_go:
  .word   0
  .globl  fp_result
fp_result:
  .dword  0
  .dword  0
