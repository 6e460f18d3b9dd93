/* bench: no-spike. Vectored and direct mtvec, nesting and mret, from the core chapter:
   in vectored mode (mtvec mode 1) an interrupt jumps to base + 4 * code and an exception
   to base; a handler that sets MIE again is interrupted by a second level (nesting); its
   mret restores MIE from MPIE; in direct mode every trap goes to base; a pending enabled
   level is not taken while MIE is 0. */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  la s0, log
  la t0, vtable
  ori t0, t0, 1
  csrw mtvec, t0
  csrr t1, mtvec
  bne t0, t1, fail_mtvec
  li t0, 0x000f0888
  csrw mie, t0
  /* an exception in vectored mode goes to base */
  ecall
  /* MTI, whose handler enables MIE and is interrupted by MEI */
  BENCH_WR(BENCH_IRQ_SET, 0x80)
  li t1, 0x80
3: csrr t0, mip
  bne t0, t1, 3b
  csrsi mstatus, 8
  nop
  nop
  /* back from the MTI handler: MIE restored to 1 by mret */
  csrr t0, mstatus
  andi t0, t0, 8
  CHECK(t0, 8, 10)
  csrci mstatus, 8
  /* a local interrupt (cluster wake, code 19) through its vector */
  BENCH_WR(BENCH_IRQ_SET, 0x80000)
  li t1, 0x80000
3: csrr t0, mip
  bne t0, t1, 3b
  /* pending and enabled but MIE = 0: not taken */
  nop
  nop
  nop
  csrsi mstatus, 8
  nop
  csrci mstatus, 8
  /* direct mode: an interrupt goes to base */
  la t0, direct
  csrw mtvec, t0
  BENCH_WR(BENCH_IRQ_SET, 0x8)
  li t1, 0x8
3: csrr t0, mip
  bne t0, t1, 3b
  csrsi mstatus, 8
  nop
  csrci mstatus, 8
  /* check the log */
  la s0, log
  la s2, expected
  li s4, 7
4: lw t0, 0(s0)
  lw t1, 0(s2)
  bne t0, t1, fail_order
  addi s0, s0, 4
  addi s2, s2, 4
  addi s4, s4, -1
  bnez s4, 4b
  PASS
fail_mtvec:
  FAIL(1)
fail_order:
  FAIL(2)
fail_bad:
  FAIL(3)

  /* log entry: a tag per handler event */
  .align 2
exc_entry:
  csrr t0, mcause
  li t1, 11
  bne t0, t1, fail_bad
  li t0, 0xe
  sw t0, 0(s0)
  addi s0, s0, 4
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

mti_entry:
  csrr s5, mepc
  csrr s6, mcause
  li t0, 0x80000007
  bne s6, t0, fail_bad
  li t0, 0x71
  sw t0, 0(s0)
  addi s0, s0, 4
  /* clear MTI, raise MEI in 20 cycles and allow nesting */
  li t2, 0x80
  li t3, BENCH_BASE
  sw t2, BENCH_IRQ_CLR(t3)
6: csrr t4, mip
  and t4, t4, t2
  bnez t4, 6b
  BENCH_WR(BENCH_IRQ_DELAY, 20)
  BENCH_WR(BENCH_IRQ_SET, 0x800)
  BENCH_WR(BENCH_IRQ_DELAY, 0)
  li s7, 0
  csrsi mstatus, 8
5: beqz s7, 5b
  csrci mstatus, 8
  /* the nested trap overwrote mepc and mcause: restore mepc */
  csrr t0, mcause
  li t1, 0x8000000b
  bne t0, t1, fail_bad
  csrw mepc, s5
  li t0, 0x72
  sw t0, 0(s0)
  addi s0, s0, 4
  mret

mei_entry:
  csrr t0, mstatus
  andi t0, t0, 0x88
  li t1, 0x80
  bne t0, t1, fail_bad
  li t0, 0xb
  sw t0, 0(s0)
  addi s0, s0, 4
  li s7, 1
  li t2, 0x800
  li t3, BENCH_BASE
  sw t2, BENCH_IRQ_CLR(t3)
6: csrr t4, mip
  and t4, t4, t2
  bnez t4, 6b
  mret

wake_entry:
  csrr t0, mcause
  li t1, 0x80000013
  bne t0, t1, fail_bad
  li t0, 0x19
  sw t0, 0(s0)
  addi s0, s0, 4
  li t2, 0x80000
  li t3, BENCH_BASE
  sw t2, BENCH_IRQ_CLR(t3)
6: csrr t4, mip
  and t4, t4, t2
  bnez t4, 6b
  mret

  .align 2
direct:
  csrr t0, mcause
  li t1, 0x80000003
  bne t0, t1, fail_bad
  li t0, 0xd3
  sw t0, 0(s0)
  addi s0, s0, 4
  li t2, 0x8
  li t3, BENCH_BASE
  sw t2, BENCH_IRQ_CLR(t3)
6: csrr t4, mip
  and t4, t4, t2
  bnez t4, 6b
  mret

  .align 8
vtable:
  j exc_entry       /* 0: exceptions */
  j fail_bad
  j fail_bad
  j fail_bad        /* 3: MSI (not expected in vectored mode here) */
  j fail_bad
  j fail_bad
  j fail_bad
  j mti_entry       /* 7 */
  j fail_bad
  j fail_bad
  j fail_bad
  j mei_entry       /* 11 */
  j fail_bad
  j fail_bad
  j fail_bad
  j fail_bad
  j fail_bad        /* 16 */
  j fail_bad
  j fail_bad
  j wake_entry      /* 19 */

  .data
  .align 2
expected:
  .word 0xe, 0x71, 0xb, 0x72, 0x19, 0xd3, 0
log:
  .space 64
