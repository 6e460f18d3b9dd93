/* Latency figures (run with +perf: no random stalls): load-use on the TCDM, taken
   backward branch (predicted), mispredicted forward branch, jal, and the CPI of a short
   integer kernel (a checksum over an array with shifts and adds). Compared with Spike. */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  la s0, arr
  li s1, 4
  /* load-use: the addi consumes the load result at once */
lu_loop:
  .globl perf_lu_ld
  .globl perf_lu_use
perf_lu_ld:
  lw t0, 0(s0)
perf_lu_use:
  addi t1, t0, 1
  addi s1, s1, -1
  bnez s1, lu_loop
  /* taken backward branch, predicted taken in decode */
  li s1, 4
  .globl perf_br_top
  .globl perf_br
perf_br_top:
  addi s1, s1, -1
perf_br:
  bnez s1, perf_br_top
  /* mispredicted forward branch (predicted not taken, taken) */
  li s1, 3
mp_loop:
  .globl perf_mp
  .globl perf_mp_tgt
perf_mp:
  beq x0, x0, perf_mp_tgt
  nop
  nop
perf_mp_tgt:
  addi s1, s1, -1
  bnez s1, mp_loop
  /* jal */
  li s1, 3
jal_loop:
  .globl perf_jal
  .globl perf_jal_tgt
perf_jal:
  jal x0, perf_jal_tgt
  nop
perf_jal_tgt:
  addi s1, s1, -1
  bnez s1, jal_loop
  /* short integer kernel: checksum of 32 words (loads, shifts, xors, adds, loop) */
  la s0, arr
  li s1, 32
  .globl perf_cpi_start
  .globl perf_cpi_end
perf_cpi_start:
  li a0, 0
cpi_loop:
  lw t0, 0(s0)
  slli t1, a0, 5
  srli t2, a0, 27
  or t1, t1, t2
  xor a0, t1, t0
  addi s0, s0, 4
  addi s1, s1, -1
  bnez s1, cpi_loop
perf_cpi_end:
  add a1, a0, a0
  PASS

  .data
  .align 3
arr:
  .word 0x01234567, 0x89abcdef, 0xdeadbeef, 0x0badf00d, 0x13579bdf, 0x2468ace0, 1, 2
  .word 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18
  .word 19, 20, 21, 22, 23, 24, 25, 26
