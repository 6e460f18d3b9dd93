/* bench: no-spike. WFI from the core chapter: wfi waits for (mip & mie) != 0 whatever
   mstatus.MIE; with MIE = 0 the core continues after wfi without a trap; with MIE = 1
   the wake interrupt is taken on the next instruction (mepc = wfi + 4); a level that is
   not enabled does not wake the core; a wfi with an enabled level already pending does
   not sleep. The bench raises the levels a number of cycles after sleep_o rises, with the
   clock gated meanwhile, and measures the wake latency (run with +expect_gated_wake). */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  li s1, 0
  li t0, 0x8
  csrw mie, t0
  /* 1: MIE = 0, woken by MSI 6 cycles after sleep */
  BENCH_WR(BENCH_IRQ_ARM_OFS, 6)
  BENCH_WR(BENCH_IRQ_ARM, 0x8)
  wfi
  csrr t0, mip
  andi t0, t0, 0x8
  CHECK(t0, 0x8, 1)
  CHECK(s1, 0, 2)
  call clear_msi
  /* 2: MIE = 1, woken by MSI 9 cycles after sleep: trap with mepc = wfi + 4 */
  BENCH_WR(BENCH_IRQ_ARM_OFS, 9)
  BENCH_WR(BENCH_IRQ_ARM, 0x8)
  csrsi mstatus, 8
  .globl wfi2
wfi2:
  wfi
  nop
  csrci mstatus, 8
  CHECK(s1, 1, 3)
  la t0, wfi2 + 4
  CHECK(s2, 0, 4)
  bne s3, t0, fail_mepc
  /* 3: a level that is not enabled (MTI) does not wake; MSI 60 cycles later does */
  BENCH_WR(BENCH_IRQ_ARM_OFS, 3)
  BENCH_WR(BENCH_IRQ_ARM, 0x80)
  BENCH_WR(BENCH_IRQ_DELAY, 60)
  BENCH_WR(BENCH_IRQ_SET, 0x8)
  BENCH_WR(BENCH_IRQ_DELAY, 0)
  wfi
  csrr t0, mip
  li t1, 0x88
  and t0, t0, t1
  CHECK(t0, 0x88, 5)
  BENCH_WR(BENCH_IRQ_CLR, 0x80)
  call clear_msi
  /* 4: an enabled level already pending: wfi does not sleep */
  BENCH_WR(BENCH_IRQ_SET, 0x8)
3: csrr t0, mip
  andi t0, t0, 0x8
  beqz t0, 3b
  wfi
  nop
  call clear_msi
  /* 5: a local interrupt (FP idle, bit 16) wakes too, MIE = 1 */
  li t0, 0x10000
  csrw mie, t0
  BENCH_WR(BENCH_IRQ_ARM_OFS, 4)
  BENCH_WR(BENCH_IRQ_ARM, 0x10000)
  csrsi mstatus, 8
  wfi
  nop
  csrci mstatus, 8
  CHECK(s1, 2, 6)
  li t0, 0x80000010
  bne s2, t0, fail_cause
  /* 6: wfi right behind a slow external load, a divide and a TCDM load: the core sleeps
     only when nothing is outstanding (the bench checks that no response is pending
     while the gate is closed), and the results are there after the wake */
  li t0, 0x8
  csrw mie, t0
  li s6, EXT_DATA
  li t0, 0x13579bdf
  sw t0, 0(s6)
  li s7, TCDM_BASE + 0x400
  li t0, 0x2468ace0
  sw t0, 0(s7)
  li t1, 1000
  li t2, 7
  BENCH_WR(BENCH_IRQ_ARM_OFS, 30)
  BENCH_WR(BENCH_IRQ_ARM, 0x8)
  lw a1, 0(s6)
  div a2, t1, t2
  lw a3, 0(s7)
  sw t1, 8(s6)
  wfi
  CHECK(a1, 0x13579bdf, 9)
  CHECK(a2, 142, 10)
  CHECK(a3, 0x2468ace0, 11)
  lw a4, 8(s6)
  CHECK(a4, 1000, 12)
  call clear_msi
  PASS
fail_mepc:
  FAIL(7)
fail_cause:
  FAIL(8)

clear_msi:
  li t2, 0x8
  li t3, BENCH_BASE
  sw t2, BENCH_IRQ_CLR(t3)
3: csrr t4, mip
  and t4, t4, t2
  bnez t4, 3b
  ret

  .align 2
handler:
  csrr s2, mcause
  csrr s3, mepc
  addi s1, s1, 1
  li t0, 0x80000003
  beq s2, t0, 4f
  li t2, 0x10000
  j 5f
4: li t2, 0x8
  li s2, 0
5: li t3, BENCH_BASE
  sw t2, BENCH_IRQ_CLR(t3)
6: csrr t4, mip
  and t4, t4, t2
  bnez t4, 6b
  mret
