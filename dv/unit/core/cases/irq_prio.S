/* bench: no-spike (interrupt timing is the bench's). Interrupt priority, from the core
   chapter: with every level raised at once the handler sees MEI (11), MSI (3), MTI (7),
   then the local interrupts 19, 18, 17, 16, one per entry; mcause = 0x8000_0000 | code;
   every mepc is the same: the first instruction that enters execute after the CSR write
   that set mstatus.MIE has left execute (no interrupt is inserted behind a CSR
   instruction in execute); inside the handler MIE is 0 and MPIE 1. Levels are cleared
   through the bench registers. */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  li t0, 0x000f0888
  csrw mie, t0
  la s0, log
  li s1, 0
  /* with MIE = 0 nothing is taken although every level is pending */
  BENCH_WR(BENCH_IRQ_SET, 0x000f0888)
  li t1, 0x000f0888
3: csrr t0, mip
  bne t0, t1, 3b
  nop
  nop
  bnez s1, fail_early
  csrsi mstatus, 8
after_enable:
  nop
  nop
  csrci mstatus, 8
  CHECK(s1, 7, 2)
  la s0, log
  la s2, expected
  /* mepc: the first instruction that moves into execute after the CSR write has left
     execute: after_enable, or the one behind it when after_enable entered execute while
     the CSR write was still there; the same for every entry (mret returns to it) */
  la s3, after_enable
  lw t0, 4(s0)
  beq t0, s3, 4f
  addi s3, s3, 4
4:
  li s4, 7
5: lw t0, 0(s0)
  lw t1, 0(s2)
  bne t0, t1, fail_order
  lw t0, 4(s0)
  bne t0, s3, fail_mepc
  lw t0, 8(s0)
  li t1, 0x80
  bne t0, t1, fail_mstatus
  addi s0, s0, 12
  addi s2, s2, 4
  addi s4, s4, -1
  bnez s4, 5b
  csrr t0, mip
  CHECK(t0, 0, 6)
  PASS
fail_early:
  FAIL(1)
fail_order:
  FAIL(3)
fail_mepc:
  FAIL(4)
fail_mstatus:
  FAIL(5)

  .align 2
handler:
  csrr t0, mcause
  csrr t1, mepc
  csrr t2, mstatus
  andi t2, t2, 0x88
  sw t0, 0(s0)
  sw t1, 4(s0)
  sw t2, 8(s0)
  addi s0, s0, 12
  addi s1, s1, 1
  li t3, 8
  bgt s1, t3, fail_early
  /* clear this level and wait until mip shows it cleared */
  andi t1, t0, 0x1f
  li t2, 1
  sll t2, t2, t1
  li t3, BENCH_BASE
  sw t2, BENCH_IRQ_CLR(t3)
5: csrr t4, mip
  and t4, t4, t2
  bnez t4, 5b
  mret

  .data
  .align 2
expected:
  .word 0x8000000b, 0x80000003, 0x80000007, 0x80000013
  .word 0x80000012, 0x80000011, 0x80000010
log:
  .space 128
