/* M extension: MUL, MULH, MULHSU, MULHU on signed and unsigned extremes; DIV, DIVU, REM,
 * REMU including division by zero and the signed overflow case; back-to-back dependent
 * multiplies and a divide feeding a multiply. */
  .text
  .globl main
main:
  li      s1, 0
  li      t0, 0x80000000
  li      t1, -1
  li      t2, 0x7fffffff
  li      t3, 3
  li      t4, -7
  mul     a1, t0, t1
  mulh    a2, t0, t1
  mulhsu  a3, t0, t1
  mulhu   a4, t0, t1
  mul     a5, t2, t2
  mulh    a6, t2, t2
  mulhsu  a7, t4, t2
  mulhu   s2, t2, t1
  div     s3, t0, t1
  rem     s4, t0, t1
  div     s5, t4, t3
  rem     s6, t4, t3
  divu    s7, t4, t3
  remu    s8, t4, t3
  div     s9, t2, zero
  divu    s10, t2, zero
  rem     s11, t4, zero
  remu    t5, t4, zero
  mul     t6, a1, a2
  mul     t6, t6, t6
  div     a0, t6, t3
  mul     a0, a0, t4
  add     s1, s1, a1
  xor     s1, s1, a2
  add     s1, s1, a3
  xor     s1, s1, a4
  add     s1, s1, a5
  xor     s1, s1, a6
  add     s1, s1, a7
  xor     s1, s1, s2
  add     s1, s1, s3
  xor     s1, s1, s4
  add     s1, s1, s5
  xor     s1, s1, s6
  add     s1, s1, s7
  xor     s1, s1, s8
  add     s1, s1, s9
  xor     s1, s1, s10
  add     s1, s1, s11
  xor     s1, s1, t5
  add     s1, s1, a0
  li      t0, 0x7fffffff
  and     a0, s1, t0
  ret
