/* RV32I: every base instruction with its corner operands (compared with Spike). */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  /* lui, auipc */
  lui a0, 0x12345
  lui a1, 0xfffff
  lui a2, 0x80000
  auipc a3, 0
  auipc a4, 0xfffff
  /* register-immediate */
  li t0, 0x7fffffff
  li t1, 0x80000000
  li t2, -1
  addi a0, t0, 1
  addi a1, t1, -1
  addi a2, t2, -2048
  addi a3, x0, 2047
  slti a4, t1, 0
  slti a5, t0, -1
  sltiu a6, t2, -1
  sltiu a7, x0, 1
  sltiu s2, t0, 0
  xori s3, t2, -1
  xori s4, t0, 0x555
  ori s5, t1, 0x0f0
  ori s6, x0, -1
  andi s7, t2, 0x7ff
  andi s8, t1, -2048
  slli s9, t2, 31
  slli s10, t0, 0
  srli s11, t1, 31
  srli t3, t2, 1
  srai t4, t1, 31
  srai t5, t1, 4
  srai t6, t0, 30
  /* register-register */
  add a0, t0, t0
  add a1, t1, t1
  sub a2, x0, t1
  sub a3, t0, t2
  sll a4, t2, t0
  sll a5, t0, t1
  slt a6, t1, t0
  slt a7, t0, t1
  slt s2, t2, t2
  sltu s3, t0, t1
  sltu s4, t1, t0
  sltu s5, x0, t2
  xor s6, t0, t1
  srl s7, t2, t0
  srl s8, t1, t2
  sra s9, t1, t0
  sra s10, t1, t2
  or s11, t0, t1
  and t3, t2, t1
  /* back-to-back dependencies through the bypass */
  addi a0, x0, 1
  add a0, a0, a0
  add a0, a0, a0
  sub a1, a0, a0
  xor a2, a0, t2
  sll a3, a2, a0
  /* writes to x0 are discarded */
  addi x0, x0, 5
  add a4, x0, x0
  /* loads and stores of every size and byte offset (TCDM and external path) */
  la s0, data_t
  la s1, data_e
  li t0, 0x89abcdef
  sw t0, 0(s0)
  li t1, 0x76543210
  sw t1, 4(s0)
  lb a0, 0(s0)
  lb a1, 1(s0)
  lb a2, 2(s0)
  lb a3, 3(s0)
  lbu a4, 0(s0)
  lbu a5, 1(s0)
  lbu a6, 2(s0)
  lbu a7, 3(s0)
  lh s2, 0(s0)
  lh s3, 2(s0)
  lhu s4, 0(s0)
  lhu s5, 2(s0)
  lw s6, 0(s0)
  lw s7, 4(s0)
  lb s8, 7(s0)
  lhu s9, 6(s0)
  sb t1, 8(s0)
  sb t0, 9(s0)
  sb t1, 10(s0)
  sb t0, 15(s0)
  sh t0, 12(s0)
  sh t1, 18(s0)
  lw a0, 8(s0)
  lw a1, 12(s0)
  lw a2, 16(s0)
  lw a3, -4(s0)
  sw t0, -8(s0)
  lw a4, -8(s0)
  /* load-use and store-after-load hazards */
  lw a5, 0(s0)
  addi a5, a5, 1
  sw a5, 20(s0)
  lw a6, 20(s0)
  lw a7, 20(s0)
  add a6, a6, a7
  /* external path */
  sw t0, 0(s1)
  sh t1, 4(s1)
  sb t1, 7(s1)
  lw s10, 0(s1)
  lh s11, 4(s1)
  lbu t3, 7(s1)
  lb t4, 1(s1)
  lhu t5, 2(s1)
  lw t6, 4(s1)
  lw a0, 12(s1)
  /* TCDM and external accesses interleaved: the demux keeps them in order */
  sw t1, 24(s0)
  sw t0, 24(s1)
  lw a1, 24(s0)
  lw a2, 24(s1)
  sw a1, 28(s1)
  lw a3, 28(s1)
  /* peripheral window (a memory model in the bench and in Spike) */
  li s2, PERIPH_BASE
  sw t0, 0x100(s2)
  lw a4, 0x100(s2)
  sb t1, 0x105(s2)
  lbu a5, 0x105(s2)
  /* branches: every condition taken and not taken, forward and backward */
  li t0, 5
  li t1, -5
  li a0, 0
  beq t0, t0, 1f
  addi a0, a0, 1
1: bne t0, t0, 1f
  addi a0, a0, 2
1: blt t1, t0, 1f
  addi a0, a0, 4
1: blt t0, t1, 1f
  addi a0, a0, 8
1: bge t0, t1, 1f
  addi a0, a0, 16
1: bge t1, t0, 1f
  addi a0, a0, 32
1: bltu t0, t1, 1f
  addi a0, a0, 64
1: bltu t1, t0, 1f
  addi a0, a0, 128
1: bgeu t1, t0, 1f
  addi a0, a0, 256
1: bgeu t0, t1, 1f
  addi a0, a0, 512
1: bge t0, t0, 1f
  addi a0, a0, 1024
1: beq t0, t1, 1f
  addi a0, a0, 2000
1: li a1, 4
2: addi a1, a1, -1
  bnez a1, 2b
  li a1, 3
2: addi a1, a1, -1
  bge a1, x0, 2b
  li a1, -3
2: addi a1, a1, 1
  bltu a1, t1, 2b
  li a1, 0
2: addi a1, a1, 1
  slti a2, a1, 3
  bne a2, x0, 2b
  /* backward branch not taken (predicted taken) */
  li a3, 0
2: addi a3, a3, 1
  beq a3, x0, 2b
  /* dependent compare right after the producer */
  li a4, 7
  addi a4, a4, -7
  beqz a4, 1f
  addi a0, a0, 1
1: nop
  /* jal and jalr: link values, forward and backward, bit 0 cleared */
  jal ra, f1
  la t0, f2
  jalr ra, 0(t0)
  la t0, f2 + 1
  jalr ra, 0(t0)
  la t0, f3 - 4
  jalr t1, 4(t0)
  jal x0, 1f
  addi a0, a0, 1
1: j back
fwd:
  /* fence and fence.i */
  sw t0, 32(s0)
  fence
  lw a0, 32(s0)
  fence rw, rw
  fence.i
  /* code written through the external path is executed after fence.i */
  la t0, patch
  la t1, patch_insn
  lw t2, 0(t1)
  sw t2, 0(t0)
  fence.i
patch:
  addi a0, x0, 1
  PASS

back:
  li a6, 0x55
  j fwd

f1:
  addi a1, a1, 100
  ret
f2:
  addi a2, a2, 200
  jalr x0, 0(ra)
f3:
  addi a3, a3, 300
  jr t1

  .align 2
patch_insn:
  addi a0, x0, 77

  .data
  .align 3
  .space 64
data_t:
  .space 128
  .section .extdata, "aw"
  .align 3
data_e:
  .word 0x11223344, 0x55667788, 0x99aabbcc, 0xddeeff00
  .space 64
