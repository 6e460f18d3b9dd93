/* RV32I arithmetic: immediates and register forms of every ALU operation, LUI and AUIPC,
 * shifts by 0, 1, 31 and register amounts above 31, SLT/SLTU on signed boundaries.
 * Results accumulate in a checksum returned as the completion code (low 31 bits); the
 * commit logs of Spike, the model and the design are compared instruction by instruction. */
  .text
  .globl main
main:
  li      s1, 0
  li      t0, 0x7fffffff
  li      t1, 0x80000000
  li      t2, -1
  li      t3, 0x12345678
  add     a1, t0, t1
  add     a2, t0, t0
  sub     a3, t1, t0
  sub     a4, zero, t1
  addi    a5, t2, -2048
  addi    a6, t0, 2047
  xor     a7, t3, t2
  or      s2, t3, t1
  and     s3, t3, t0
  xori    s4, t3, -1
  ori     s5, t3, 0x7f0
  andi    s6, t3, -16
  slt     s7, t1, t0
  slt     s8, t0, t1
  sltu    s9, t1, t0
  sltu    s10, t0, t1
  slti    s11, t2, 0
  sltiu   t4, t2, -1
  sltiu   t5, zero, 1
  sll     t6, t3, t2
  srl     a1, t1, t2
  sra     a2, t1, t2
  slli    a3, t3, 0
  slli    a4, t3, 31
  srli    a5, t3, 1
  srai    a6, t1, 31
  srai    a7, t3, 4
  li      a0, 33
  sll     s2, t3, a0
  srl     s3, t3, a0
  sra     s4, t1, a0
  lui     s5, 0xfffff
  lui     s6, 0x1
  auipc   s7, 0
  auipc   s8, 0x80000
  /* checksum over the results */
  add     s1, s1, a1
  add     s1, s1, a2
  xor     s1, s1, a3
  add     s1, s1, a4
  xor     s1, s1, a5
  add     s1, s1, a6
  xor     s1, s1, a7
  add     s1, s1, s2
  xor     s1, s1, s3
  add     s1, s1, s4
  xor     s1, s1, s5
  add     s1, s1, s6
  xor     s1, s1, s9
  add     s1, s1, s10
  add     s1, s1, s11
  add     s1, s1, t4
  add     s1, s1, t5
  xor     s1, s1, t6
  li      t0, 0x7fffffff
  and     a0, s1, t0
  ret
