/* dbg_step_spike: kernel of the single-step test compared with Spike's commit log.
 *
 * main (hart 0) calls step_prog (link register s11) and returns 0; other harts return at
 * once. step_prog uses
 * no custom instruction and sets every register it reads before reading it (the debugger
 * starts the design there from a parked hart, Spike reaches it through the start-up code):
 * ALU and immediate operations, lui/auipc, multiply and divide, a backward loop (branch
 * taken and not taken), stores and loads of every size on step_data, jal/jalr to a leaf, a
 * CSR swap of mscratch, and FP conversion, addition, multiplication, compare and move
 * (FP64 at FLEN 64, FP32 at FLEN 32). The debugger steps up to step_prog_end. */
  .text
  .globl  main
main:
  bnez    a0, 1f
  addi    sp, sp, -16
  sw      ra, 12(sp)
  jal     s11, step_prog
  lw      ra, 12(sp)
  addi    sp, sp, 16
1:
  li      a0, 0
  ret

  .globl  step_prog
step_prog:
  li      t0, 0x1234
  lui     t1, 0xfedc0
  addi    t1, t1, 0x765
  add     t2, t0, t1
  sub     t3, t1, t0
  xor     t4, t2, t3
  slli    t5, t4, 7
  srai    t6, t1, 9
  sltu    a1, t0, t1
  slt     a2, t1, t0
  auipc   a3, 0
  mul     a4, t0, t1
  mulhu   a5, t1, t1
  div     a6, t1, t0
  rem     a7, t1, t0
  li      s1, 0
  li      s2, 5
2:
  add     s1, s1, s2
  addi    s2, s2, -1
  bnez    s2, 2b
  la      s3, step_data
  sw      t2, 0(s3)
  sh      t1, 4(s3)
  sb      t0, 6(s3)
  lw      s4, 0(s3)
  lh      s5, 4(s3)
  lbu     s6, 6(s3)
  lb      s7, 0(s3)
  jal     ra, step_leaf
  csrw    mscratch, s8
  csrrw   s9, mscratch, s7
  csrr    s10, mscratch
#if NJ_FLEN == 64
  fcvt.d.w f1, t0
  fcvt.d.w f2, s1
  fadd.d  f3, f1, f2
  fmul.d  f4, f3, f1
  flt.d   a0, f2, f1
  fmv.x.w a1, f4
#else
  fcvt.s.w f1, t0
  fcvt.s.w f2, s1
  fadd.s  f3, f1, f2
  fmul.s  f4, f3, f1
  flt.s   a0, f2, f1
  fmv.x.w a1, f4
#endif
  .globl  step_prog_end
step_prog_end:
  jr      s11

step_leaf:
  addi    s8, s4, 3
  jalr    zero, 0(ra)

  .data
  .align  3
  .globl  step_data
step_data:
  .dword  0
