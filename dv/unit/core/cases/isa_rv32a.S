/* RV32A on the TCDM: every AMO on both halves of a 64-bit bank word, aq/rl variants,
   LR/SC success and failure, and results used at once (compared with Spike). */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  la s0, amo_data
  li s1, 0x80000001
  li s2, 0x7ffffff0
  li s3, -5
  li s4, 12
  addi s5, s0, 4
  /* each AMO on the low half (s0) and the high half (s5) */
  amoswap.w a0, s1, (s0)
  amoswap.w a1, s2, (s5)
  amoadd.w a2, s3, (s0)
  amoadd.w a3, s4, (s5)
  amoxor.w a4, s2, (s0)
  amoxor.w a5, s1, (s5)
  amoand.w a6, s3, (s0)
  amoand.w a7, s2, (s5)
  amoor.w t0, s4, (s0)
  amoor.w t1, s3, (s5)
  amomin.w t2, s1, (s0)
  amomin.w t3, s4, (s5)
  amomax.w t4, s3, (s0)
  amomax.w t5, s1, (s5)
  amominu.w t6, s3, (s0)
  amominu.w a0, s4, (s5)
  amomaxu.w a1, s1, (s0)
  amomaxu.w a2, s2, (s5)
  lw a3, 0(s0)
  lw a4, 4(s0)
  /* ordering bits */
  amoadd.w.aq a5, s4, (s0)
  amoadd.w.rl a6, s4, (s0)
  amoadd.w.aqrl a7, s4, (s0)
  amoswap.w.aq t0, s3, (s5)
  /* AMO result used at once, AMO after a store to the same word, load after an AMO */
  addi t0, s0, 8
  li t1, 100
  sw t1, 0(t0)
  amoadd.w t2, s4, (t0)
  add t2, t2, t2
  lw t3, 0(t0)
  amomax.w t4, t3, (t0)
  amomin.w t5, s3, (t0)
  lw t6, 0(t0)
  /* destination x0 */
  amoadd.w x0, s4, (t0)
  lw a0, 0(t0)
  /* LR/SC success on both halves */
  lr.w a1, (s0)
  addi a1, a1, 1
  sc.w a2, a1, (s0)
  lw a3, 0(s0)
  lr.w.aq a4, (s5)
  sc.w.rl a5, s1, (s5)
  lw a6, 4(s0)
  /* SC without a reservation fails; a second SC after a success fails */
  sc.w a7, s2, (s0)
  lw t0, 0(s0)
  lr.w t1, (s0)
  sc.w t2, s2, (s0)
  sc.w t3, s3, (s0)
  lw t4, 0(s0)
  /* an LR/SC loop (atomic increment) */
  addi s6, s0, 16
  li s7, 5
1: lr.w t0, (s6)
  addi t0, t0, 3
  sc.w t1, t0, (s6)
  bnez t1, 1b
  addi s7, s7, -1
  bnez s7, 1b
  lw t2, 0(s6)
  /* other words of other banks */
  addi s8, s0, 256
  amoswap.w t3, s1, (s8)
  amoor.w t4, s2, (s8)
  lw t5, 0(s8)
  PASS

  .data
  .align 3
amo_data:
  .word 0x00001234, 0xfedc0000, 0, 0
  .word 0, 0, 0, 0
  .space 512
