/* Exceptions: ecall, ebreak, illegal instruction (an unknown opcode and a write to a
 * read-only CSR), misaligned load and store, load and store access faults (the reserved
 * part of the cluster window), and instruction address misaligned on a jump. A local trap
 * handler adds mcause and mtval to a checksum and returns past the faulting instruction
 * with mret. */
  .text
  .globl main
main:
  addi    sp, sp, -16
  sw      ra, 0(sp)
  li      s1, 0
  li      s3, 0
  la      t0, handler
  csrw    mtvec, t0
  ecall
  ebreak
  .word   0x0000007f
  csrw    mhartid, t0
  li      a1, 0x10000002
  lw      t1, 0(a1)
  sh      t1, 1(a1)
  li      a2, 0x10090000
  lw      t1, 0(a2)
  sw      t1, 4(a2)
  la      t2, 1f
  addi    t2, t2, 2
  jr      t2
1:
  addi    s3, s3, 1
  la      t0, nj_trap_default
  csrw    mtvec, t0
  lw      ra, 0(sp)
  addi    sp, sp, 16
  add     a0, s1, s3
  li      t0, 0x7fffffff
  and     a0, a0, t0
  ret

  .align  2
handler:
  csrr    t5, mcause
  add     s1, s1, t5
  csrr    t5, mtval
  add     s1, s1, t5
  csrr    t5, mepc
  /* instruction address misaligned: mepc is the jump; return to label 1 */
  csrr    t6, mcause
  bnez    t6, 2f
  la      t5, 1b
  csrw    mepc, t5
  mret
2:
  addi    t5, t5, 4
  csrw    mepc, t5
  addi    s3, s3, 1
  mret
