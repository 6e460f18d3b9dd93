/* Loads and stores: SB, SH, SW at every legal byte offset, LB, LBU, LH, LHU, LW with sign
 * and zero extension, load right after store to the same word, load-use chains, and
 * negative offsets. The buffer is in .bss (hart 0 clears it in crt0). */
  .text
  .globl main
main:
  la      a1, buf
  li      t0, 0x89abcdef
  sw      t0, 0(a1)
  sw      zero, 4(a1)
  li      t1, 0x80
  sb      t1, 4(a1)
  li      t1, 0xff7f
  sb      t1, 5(a1)
  li      t1, 0x12
  sb      t1, 6(a1)
  li      t1, 0xfe
  sb      t1, 7(a1)
  li      t1, 0x8001
  sh      t1, 8(a1)
  li      t1, 0x7ffe
  sh      t1, 10(a1)
  li      s1, 0
  lb      t2, 0(a1)
  add     s1, s1, t2
  lb      t2, 1(a1)
  add     s1, s1, t2
  lb      t2, 2(a1)
  add     s1, s1, t2
  lb      t2, 3(a1)
  add     s1, s1, t2
  lbu     t2, 3(a1)
  add     s1, s1, t2
  lbu     t2, 4(a1)
  add     s1, s1, t2
  lb      t2, 4(a1)
  add     s1, s1, t2
  lh      t2, 0(a1)
  xor     s1, s1, t2
  lh      t2, 2(a1)
  xor     s1, s1, t2
  lhu     t2, 2(a1)
  add     s1, s1, t2
  lh      t2, 8(a1)
  add     s1, s1, t2
  lhu     t2, 8(a1)
  add     s1, s1, t2
  lh      t2, 10(a1)
  add     s1, s1, t2
  lw      t2, 4(a1)
  xor     s1, s1, t2
  lw      t2, 8(a1)
  xor     s1, s1, t2
  /* load-use chain through memory */
  addi    a2, a1, 16
  sw      a2, 12(a1)
  lw      a3, 12(a1)
  sw      s1, 0(a3)
  lw      a4, 0(a3)
  add     s1, s1, a4
  /* negative offsets */
  addi    a5, a1, 64
  li      t3, 0x5a5a1234
  sw      t3, -32(a5)
  lw      t4, -32(a5)
  lhu     t5, -30(a5)
  lbu     t6, -29(a5)
  add     s1, s1, t4
  add     s1, s1, t5
  add     s1, s1, t6
  /* store then reload every byte of a word */
  li      t0, 0
  li      t1, 4
1:
  add     t2, a1, t0
  addi    t3, t0, 0x41
  sb      t3, 40(t2)
  lbu     t4, 40(t2)
  add     s1, s1, t4
  addi    t0, t0, 1
  blt     t0, t1, 1b
  lw      t5, 40(a1)
  xor     s1, s1, t5
  li      t0, 0x7fffffff
  and     a0, s1, t0
  ret

  .bss
  .align  3
buf:
  .space  128
