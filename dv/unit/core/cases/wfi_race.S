/* bench: no-spike. An interrupt arriving in the cycle the core's clock gate closes, and
   around it (architecture chapter: the level reopens the gate on the next cycle). Armed
   levels rise 0 to 3 cycles after sleep_o rises (offset 0 is the first cycle the gate is
   closed); levels set by a store before wfi rise 0 to 15 cycles after the store, which
   sweeps the arrival over the cycles before and at the gate closing. Every wfi must wake
   and take the interrupt (MIE = 1, mepc = wfi + 4); a missed wake ends in the bench's
   timeout. */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  li t0, 0x8
  csrw mie, t0
  csrsi mstatus, 8
  li s1, 0
  /* armed at offsets 0..3 after sleep_o */
  li s4, 0
1:
  la s5, 2f
  li t3, BENCH_BASE
  sw s4, BENCH_IRQ_ARM_OFS(t3)
  li t4, 0x8
  sw t4, BENCH_IRQ_ARM(t3)
2: wfi
  nop
  addi s4, s4, 1
  li t0, 4
  blt s4, t0, 1b
  CHECK(s1, 4, 1)
  /* set by a store with a delay of 0..15 cycles */
  li s4, 0
3:
  la s5, 4f                 /* before the level can arrive: the handler uses it */
  li t3, BENCH_BASE
  sw s4, BENCH_IRQ_DELAY(t3)
  li t4, 0x8
  sw t4, BENCH_IRQ_SET(t3)
4: wfi
  nop
  addi s4, s4, 1
  li t0, 16
  blt s4, t0, 3b
  CHECK(s1, 20, 2)
  PASS
fail_mepc:
  FAIL(3)

  .align 2
handler:
  csrr t0, mepc
  addi t1, s5, 4
  beq t0, t1, 5f
  /* the level may also arrive before wfi: then mepc is an instruction before it, and
     the handler returns behind the wfi, which would otherwise wait for nothing */
  bgtu t0, t1, fail_mepc
  csrw mepc, t1
5: addi s1, s1, 1
  li t2, 0x8
  li t3, BENCH_BASE
  sw t2, BENCH_IRQ_CLR(t3)
6: csrr t4, mip
  and t4, t4, t2
  bnez t4, 6b
  mret
