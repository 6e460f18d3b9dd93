/* F and D arithmetic (no custom opcodes), compared with Spike: add, sub, mul, div, sqrt and
 * the four fused forms in all five static rounding modes and the dynamic mode, min/max
 * with NaN and signed zeros, compares, classify, sign injection, conversions to and from
 * integers with saturation, FP32 <-> FP64, and the accumulated fflags. Operands come from
 * a table of special and ordinary values. */
  .text
  .globl main
main:
  la      a1, vals_d
  la      a2, vals_s
  li      s1, 0
  li      s4, 0
  /* outer loop over operand pairs (i, j) with i, j in 0..7 */
  li      s2, 0
1:
  li      s3, 0
2:
  slli    t0, s2, 3
  add     t0, t0, a1
  fld     fa0, 0(t0)
  slli    t1, s3, 3
  add     t1, t1, a1
  fld     fa1, 0(t1)
  slli    t0, s2, 2
  add     t0, t0, a2
  flw     fa2, 0(t0)
  slli    t1, s3, 2
  add     t1, t1, a2
  flw     fa3, 0(t1)
  fadd.d  ft2, fa0, fa1, rne
  fsub.d  ft3, fa0, fa1, rtz
  fmul.d  ft4, fa0, fa1, rdn
  fdiv.d  ft5, fa0, fa1, rup
  fmadd.d ft6, fa0, fa1, ft2, rmm
  fmsub.d ft7, fa0, fa1, ft3, rne
  fnmsub.d ft8, fa0, fa1, ft4, dyn
  fnmadd.d ft9, fa0, fa1, ft5, rtz
  fsqrt.d ft10, fa0, rdn
  fmin.d  ft11, fa0, fa1
  fmax.d  fs0, fa0, fa1
  fadd.s  fs1, fa2, fa3, rmm
  fsub.s  fs2, fa2, fa3, rup
  fmul.s  fs3, fa2, fa3, rtz
  fdiv.s  fs4, fa2, fa3, rne
  fmadd.s fs5, fa2, fa3, fs1, rdn
  fnmadd.s fs6, fa2, fa3, fs2, rmm
  fsqrt.s fs7, fa2, rup
  fmin.s  fs8, fa2, fa3
  fmax.s  fs9, fa2, fa3
  fsgnj.d fs10, fa0, fa1
  fsgnjn.s fs11, fa2, fa3
  fsgnjx.d ft0, fa0, fa1
  feq.d   t2, fa0, fa1
  flt.d   t3, fa0, fa1
  fle.s   t4, fa2, fa3
  fclass.d t5, fa0
  fclass.s t6, fa3
  add     s1, s1, t2
  add     s1, s1, t3
  add     s1, s1, t4
  add     s1, s1, t5
  add     s1, s1, t6
  fcvt.w.d t2, fa0, rtz
  fcvt.wu.d t3, fa1, rup
  fcvt.w.s t4, fa2, rmm
  fcvt.wu.s t5, fa3, rdn
  add     s1, s1, t2
  xor     s1, s1, t3
  add     s1, s1, t4
  xor     s1, s1, t5
  fcvt.s.d ft1, fa0, rne
  fcvt.d.s fa4, fa3
  fcvt.d.w fa5, t2
  fcvt.s.wu fa6, t3, rup
  fmv.x.w t6, ft1
  add     s1, s1, t6
  csrr    t6, fflags
  or      s4, s4, t6
  csrw    fflags, zero
  /* rotate the dynamic rounding mode through 0..4 */
  addi    t0, s3, 0
  li      t1, 5
  remu    t0, t0, t1
  csrw    frm, t0
  addi    s3, s3, 1
  li      t0, 8
  blt     s3, t0, 2b
  addi    s2, s2, 1
  blt     s2, t0, 1b
  slli    s4, s4, 24
  add     a0, s1, s4
  li      t0, 0x7fffffff
  and     a0, a0, t0
  ret

  .data
  .align  3
vals_d:
  .dword  0x3ff0000000000000  /* 1.0 */
  .dword  0xc00921fb54442d18  /* -pi */
  .dword  0x0000000000000001  /* smallest subnormal */
  .dword  0x7ff0000000000000  /* +inf */
  .dword  0x8000000000000000  /* -0 */
  .dword  0x7ff4000000000000  /* sNaN */
  .dword  0x41dfffffffc00000  /* 2^31 - 1 */
  .dword  0x3fb999999999999a  /* 0.1 */
vals_s:
  .word   0x3f800000  /* 1.0 */
  .word   0xc0490fdb  /* -pi */
  .word   0x00000001  /* smallest subnormal */
  .word   0xff800000  /* -inf */
  .word   0x00000000  /* +0 */
  .word   0x7fc00001  /* qNaN with payload */
  .word   0x4f000000  /* 2^31 */
  .word   0x3dcccccd  /* 0.1 */
