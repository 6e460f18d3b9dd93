/* Zicsr: every CSR instruction form on the machine CSRs whose behaviour Spike and the
   specification share (mscratch, mtvec, mepc, mcause, mtval, mie, mstatus MIE/MPIE), and
   reads of the counters and identification CSRs (values not compared). */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  li s0, 0x5a5a1234
  li s1, 0x0f0f0f0f
  csrw mscratch, x0          /* mscratch is not reset */
  csrrw a0, mscratch, s0
  csrrw a1, mscratch, s1
  csrrs a2, mscratch, s0
  csrrc a3, mscratch, s1
  csrrs a4, mscratch, x0
  csrrc a5, mscratch, x0
  csrrwi a6, mscratch, 0x15
  csrrsi a7, mscratch, 0x0a
  csrrci t0, mscratch, 0x03
  csrrsi t1, mscratch, 0
  csrrci t2, mscratch, 0
  csrr t3, mscratch
  csrw mscratch, x0
  csrr t4, mscratch
  /* CSR read used at once, CSR write of a value produced just before */
  addi t5, t4, 7
  csrw mscratch, t5
  csrr t6, mscratch
  add t6, t6, t6
  /* a CSR write of a load result */
  la t0, csr_val
  lw t1, 0(t0)
  csrw mscratch, t1
  csrr t2, mscratch
  /* trap CSRs */
  la t0, handler
  csrrw a0, mtvec, t0
  csrr a1, mtvec
  csrrwi a2, mtvec, 1
  csrr a3, mtvec
  csrw mtvec, t0
  li t1, 0x80001000
  csrw mepc, t1
  csrr a4, mepc
  csrrs a5, mepc, s1
  li t1, 0x8000000b
  csrw mcause, t1
  csrr a6, mcause
  li t1, 7
  csrrw a7, mcause, t1
  csrr t2, mcause
  csrw mtval, s0
  csrr t3, mtval
  csrrc t4, mtval, s1
  csrr t5, mtval
  /* mie: the standard enables */
  li t1, 0x888
  csrrw a0, mie, t1
  csrr a1, mie
  csrrci a2, mie, 8
  csrr a3, mie
  csrw mie, x0
  csrr a4, mie
  /* mstatus MIE and MPIE with no interrupt enabled */
  csrr a5, mstatus
  csrrsi a6, mstatus, 8
  csrr a7, mstatus
  li t1, 0x80
  csrrs t2, mstatus, t1
  csrrci t3, mstatus, 8
  csrrc t4, mstatus, t1
  csrr t5, mstatus
  csrr s2, mhartid
  /* mret: MIE from MPIE, to mepc */
  li t1, 0x80
  csrs mstatus, t1
  la t1, after_mret
  csrw mepc, t1
  mret
  addi a0, a0, 1
after_mret:
  csrr a0, mstatus
  csrc mstatus, 8
  csrr a1, mstatus
  /* counters and identification (values are the implementation's) */
  csrr a2, mcycle
  csrr a3, minstret
  csrr a4, mcycleh
  csrr a5, minstreth
  csrr a6, cycle
  csrr a7, instret
  csrr t0, cycleh
  csrr t1, instreth
  csrr t2, misa
  csrr t3, mvendorid
  csrr t4, marchid
  csrr t5, mimpid
  csrw mcycle, x0
  csrw minstret, x0
  csrs mcycleh, x0
  PASS

handler:
  FAIL(1)

  .data
  .align 2
csr_val:
  .word 0xc0ffee00
