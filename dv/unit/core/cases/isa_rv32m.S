/* RV32M: multiply, divide and remainder with sign corners, division by zero, overflow,
   and dependencies on their late results (compared with Spike). */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  li s2, 0
  li s3, 1
  li s4, -1
  li s5, 0x80000000
  li s6, 0x7fffffff
  li s7, 0x12345678
  li s8, -7
  li s9, 3
  la s10, operands
  li s11, 0
loop:
  add t0, s10, s11
  lw a0, 0(t0)
  lw a1, 4(t0)
  mul a2, a0, a1
  mulh a3, a0, a1
  mulhsu a4, a0, a1
  mulhu a5, a0, a1
  div a6, a0, a1
  divu a7, a0, a1
  rem t1, a0, a1
  remu t2, a0, a1
  mulhsu t3, a1, a0
  div t4, a1, a0
  rem t5, a1, a0
  addi s11, s11, 8
  li t6, 128                 /* 16 operand pairs */
  blt s11, t6, loop
  /* late results used at once: bypass from the late write-back */
  mul a0, s7, s9
  addi a0, a0, 1
  mul a1, a0, a0
  mul a2, a1, a0
  sub a3, a2, a1
  div a4, s7, s9
  add a4, a4, a4
  rem a5, s7, s8
  mul a6, a4, a5
  divu a7, a6, s9
  /* back-to-back multiplies (pipelined) and a divide behind a divide */
  mul t0, s7, s7
  mul t1, s7, s8
  mulh t2, s7, s8
  mulhu t3, s5, s5
  div t4, s7, s8
  div t5, s6, s8
  remu t6, s6, s9
  /* a late result overwritten by an early one (WAW) */
  div a0, s7, s9
  li a0, 99
  mul a1, s7, s7
  addi a1, x0, 5
  /* destination x0 */
  mul x0, s7, s7
  div x0, s7, s9
  add a2, a0, a1
  PASS

  .data
  .align 3
operands:
  .word 0, 0
  .word 1, 0
  .word -1, 0
  .word 0x80000000, -1
  .word 0x80000000, 1
  .word 0x7fffffff, -1
  .word -7, 3
  .word 7, -3
  .word -7, -3
  .word 0x12345678, 0x9abcdef0
  .word 0xffffffff, 0xffffffff
  .word 0x80000000, 0x80000000
  .word 0x7fffffff, 0x7fffffff
  .word 100, 7
  .word 0xdeadbeef, 0x10
  .word 1, 0x80000000
operands_end:
