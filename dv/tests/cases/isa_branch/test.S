/* Branches and jumps: every condition taken and not taken on equal, signed and unsigned
 * boundary operands, forward and backward targets, JAL and JALR link values (JALR with an
 * odd target address, whose bit 0 is cleared). The number of taken branches is the code. */
  .text
  .globl main
main:
  addi    sp, sp, -16
  sw      ra, 0(sp)
  li      a0, 0
  li      t0, -1
  li      t1, 1
  li      t2, 0x80000000
  li      t3, 0x7fffffff
  beq     t0, t0, 1f
  addi    a0, a0, 100
1:
  addi    a0, a0, 1
  beq     t0, t1, 2f
  addi    a0, a0, 1
2:
  bne     t0, t1, 3f
  addi    a0, a0, 100
3:
  bne     t1, t1, 4f
  addi    a0, a0, 1
4:
  blt     t2, t3, 5f
  addi    a0, a0, 100
5:
  blt     t3, t2, 6f
  addi    a0, a0, 1
6:
  bge     t0, t0, 7f
  addi    a0, a0, 100
7:
  bge     t2, t3, 8f
  addi    a0, a0, 1
8:
  bltu    t3, t2, 9f
  addi    a0, a0, 100
9:
  bltu    t0, t1, 10f
  addi    a0, a0, 1
10:
  bgeu    t0, t1, 11f
  addi    a0, a0, 100
11:
  bgeu    t1, t0, 12f
  addi    a0, a0, 1
12:
  /* backward loop of 10 iterations */
  li      t4, 10
13:
  addi    a0, a0, 2
  addi    t4, t4, -1
  bnez    t4, 13b
  /* JAL and JALR link values */
  jal     ra, 14f
  addi    a0, a0, 1000
14:
  la      t5, 14b
  sub     t6, ra, t5
  add     a0, a0, t6
  la      t5, 15f
  addi    t5, t5, 1
  jalr    s1, 0(t5)
  addi    a0, a0, 1000
15:
  la      t5, 15b
  sub     t6, s1, t5
  add     a0, a0, t6
  /* jal to self-relative forward target with x0 link */
  j       16f
  addi    a0, a0, 1000
16:
  lw      ra, 0(sp)
  addi    sp, sp, 16
  ret
