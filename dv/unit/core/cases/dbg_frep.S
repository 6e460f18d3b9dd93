/* bench: no-spike. Debug Mode around frep and an FP subsystem that does not finish (debug
   chapter), with the bench's sequence (+dbg_frep +fp_hold, nj_core_tb_dbg_frep.svh):
   part 1, a single step of frep with a two-instruction body halts at the instruction after
   the body, none of which has executed; part 2, an interrupt pending across an frep is
   taken on the instruction after the body (mepc); part 3, a halt request while a fence
   waits behind an FP instruction that never completes ends with the FP abort after the
   time-out and a halt at the instruction after the fence; part 4, the same behind a long
   FREP loop ends at once with the FREP abort; part 5, a halt request while execute waits
   for an offload credit behind a long FREP loop; part 6, the same with the wait inside the
   body of a second frep (the abort comes at once, the halt after that body); part 7, a
   second long frep waiting in execute for a credit (a second abort for its loop). The
   bench reports in registers: s11 the parts to skip (bit n skips part n), a1, s7, s8 dpc,
   cause and s4 after the step; a2, s9, a3, s10, a4, s3, a5, s2, a6, a7 dpc and cause of
   the halts of parts 3 to 7. */
#include "nj_core_tb.h"
  .option arch, +f
  .text
  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  li t0, 0x2000
  csrw mstatus, t0
  li s6, 0
  .globl bp0
bp0:
  ebreak
  /* Part 1: step of frep */
  andi t0, s11, 2
  bnez t0, part2
  li s4, 0
  li t1, 0
  .globl bp1
bp1:
  ebreak
  .globl step_frep
step_frep:
  .insn i 0x2b, 2, x0, t1, 1
  fadd.s f1, f2, f3
  fadd.s f4, f5, f6
  .globl step_after
step_after:
  addi s4, s4, 1
  addi s4, s4, 1
  addi s4, s4, 1
  addi s4, s4, 1
  addi s4, s4, 1
  addi s4, s4, 1
  addi s4, s4, 1
  addi s4, s4, 1
  la t0, step_after
  beq a1, t0, 5f
  FAIL(1)
5:
  CHECK(s7, 4, 2)
  CHECK(s8, 0, 3)
  CHECK(s4, 8, 4)
  /* Part 2: MSI pending across frep, enabled by the CSR write before it */
part2:
  andi t0, s11, 4
  bnez t0, part3
  li s5, 0
  li t0, 8
  csrw mie, t0
  BENCH_WR(BENCH_IRQ_DELAY, 0)
  BENCH_WR(BENCH_IRQ_SET, 8)
1:
  csrr t0, mip
  andi t0, t0, 8
  beqz t0, 1b
  li t1, 0
  csrsi mstatus, 8
  .insn i 0x2b, 2, x0, t1, 1
  fadd.s f1, f2, f3
  fadd.s f4, f5, f6
  .globl irq_after
irq_after:
  addi s5, s5, 1
  addi s5, s5, 1
  csrci mstatus, 8
  csrw mie, x0
  CHECK(s6, 1, 5)
  CHECK(s5, 2, 6)
  /* Part 3: fence behind an FP instruction that never completes */
part3:
  andi t0, s11, 8
  bnez t0, part4
  .globl stuck_instr
stuck_instr:
  fmin.s f30, f30, f30
  fence
  .globl stuck_after
stuck_after:
  nop
  la t0, stuck_after
  beq a2, t0, 5f
  FAIL(9)
5:
  CHECK(s9, 3, 10)
  /* Part 4: fence behind a long FREP loop */
part4:
  andi t0, s11, 16
  bnez t0, part5
  li t1, 200000
  .insn i 0x2b, 2, x0, t1, 0
  fadd.s f1, f1, f2
  fence
  .globl loop_after
loop_after:
  nop
  la t0, loop_after
  beq a3, t0, 5f
  FAIL(11)
5:
  CHECK(s10, 3, 12)
  /* Part 5: offloads beyond the credits behind a long FREP loop */
part5:
  andi t0, s11, 32
  bnez t0, part6
  li t1, 200000
  .insn i 0x2b, 2, x0, t1, 0
  fadd.s f1, f1, f2
  .globl credit_first
credit_first:
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  .globl credit_after
credit_after:
  fence
  la t0, credit_first
  bltu a4, t0, 6f
  la t0, credit_after
  bgtu a4, t0, 6f
  CHECK(s3, 3, 13)
  /* Part 6: a body waiting for a credit behind a long FREP loop (window open) */
part6:
  andi t0, s11, 64
  bnez t0, part7
  li t1, 200000
  li t2, 0
  .insn i 0x2b, 2, x0, t1, 0
  fadd.s f1, f1, f2
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  .insn i 0x2b, 2, x0, t2, 3
  fadd.s f6, f4, f5
  fadd.s f7, f4, f5
  fadd.s f8, f4, f5
  fadd.s f9, f4, f5
  .globl window_after
window_after:
  fence
  la t0, window_after
  beq a5, t0, 5f
  FAIL(15)
5:
  CHECK(s2, 3, 16)
  /* Part 7: a second long frep waiting in execute for a credit behind a long FREP loop */
part7:
  andi t0, s11, 128
  bnez t0, done
  li t1, 200000
  .insn i 0x2b, 2, x0, t1, 0
  fadd.s f1, f1, f2
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  fadd.s f3, f4, f5
  .insn i 0x2b, 2, x0, t1, 1
  fadd.s f6, f4, f5
  fadd.s f7, f4, f5
  .globl second_after
second_after:
  fence
  la t0, second_after
  beq a6, t0, 5f
  FAIL(17)
5:
  CHECK(a7, 3, 18)
done:
  PASS
6:
  FAIL(14)

  /* MSI of part 2: taken on the instruction after the frep body */
handler:
  csrr t0, mcause
  li t1, 0x80000003
  beq t0, t1, 5f
  FAIL(8)
5:
  csrr t0, mepc
  la t1, irq_after
  beq t0, t1, 5f
  FAIL(7)
5:
  addi s6, s6, 1
  BENCH_WR(BENCH_IRQ_CLR, 8)
1:
  csrr t0, mip
  andi t0, t0, 8
  bnez t0, 1b
  mret
