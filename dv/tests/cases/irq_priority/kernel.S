/* irq_priority: interrupt priority among sources pending at once (core chapter,
 * interrupts: MEI, MSI, MTI, then the local interrupts wake, DMA, bus error, FP idle).
 *
 * Hart 0 runs three rounds with mstatus.MIE clear. In each it enables the round's sources
 * in mie, raises them in the reverse of their priority order (MTI: mtimecmp = 0; MSI: its
 * own MSIP; wake: a WAKE write naming the running hart; MEI: the host raises irq_ext_i[0]
 * when round_ready names the round; FP idle: pending while the FP subsystem is idle) and
 * polls mip until every one of them shows. Then it sets mstatus.MIE and waits until the
 * round's three codes are logged: the core takes the highest-priority source first, the
 * handler logs mcause, removes that source and returns, and the next one is taken in the
 * wait loop (the core inserts no interrupt right behind a CSR instruction, so the loop, not
 * the csrci that clears MIE again, follows the csrsi).
 *   round 1: MTI, MSI, MEI        expected 11, 3, 7
 *   round 2: wake, MTI, MSI       expected 3, 7, 19
 *   round 3: FP idle, wake, MTI   expected 7, 19, 16
 * The handler removes a source and waits until mip shows it clear: MSI clears MSIP (and
 * reads it back), MTI writes mtimecmp to all ones (high word first), wake writes
 * WAKE_IRQ_CLEAR, MEI and FP idle clear their mie bit (the host lowers irq_ext_i[0] once
 * mei_done names the round). The codes are logged in irq_log; main returns 0 when the log
 * equals irq_expect, else 0x40 + the first differing entry (0x3f: a source never showed in
 * mip). Other harts return at once. The lock-step scoreboard checks each take against the
 * model's priority order and the levels the model knows (verification chapter).
 *
 * Registers: s1 return address, s2 control block, s3 own MSIP, s4 own mtimecmp, s5 log
 * pointer (advanced by the handler), s6 round; the handler uses t5, t6 and saves nothing
 * else.
 */
#include "nj_kernel_regs.h"

#define NJ_CTRL_WAKE_IRQ_CLEAR 0x04C
#define MIP_MSI 0x8
#define MIP_MTI 0x80
#define MIP_MEI 0x800
#define MIP_FPIDLE 0x10000
#define MIP_WAKE 0x80000
#define ROUND1 (MIP_MTI | MIP_MSI | MIP_MEI)
#define ROUND2 (MIP_WAKE | MIP_MTI | MIP_MSI)
#define ROUND3 (MIP_FPIDLE | MIP_WAKE | MIP_MTI)
#define TAKES 9
#define POLLS 20000

  .text
  .globl main
main:
  bnez    a0, 9f
  mv      s1, ra
  li      s2, NJ_CTRL_BASE
  addi    s3, s2, NJ_CTRL_MSIP
  addi    s4, s2, NJ_CTRL_MTIMECMP
  la      s5, irq_log
  la      t0, irq_handler
  csrw    mtvec, t0
  csrci   mstatus, 8
  /* round 1 */
  li      s6, 1
  li      t0, ROUND1
  csrw    mie, t0
  sw      zero, 4(s4)
  sw      zero, 0(s4)
  li      t1, 1
  sw      t1, 0(s3)
  la      t2, round_ready
  sw      s6, 0(t2)
  li      a1, ROUND1
  call    wait_mip
  bnez    a0, 8f
  la      t1, irq_log + 12
  li      t2, POLLS
  csrsi   mstatus, 8
  .globl  take1
take1:
  beq     s5, t1, 1f
  addi    t2, t2, -1
  bnez    t2, take1
1:
  csrci   mstatus, 8
  /* round 2: the host lowers irq_ext_i[0] once mei_done is 1; MEIE stays clear */
  li      s6, 2
  li      t0, ROUND2
  csrw    mie, t0
  li      t1, 1
  sw      t1, NJ_CTRL_WAKE(s2)
  sw      zero, 4(s4)
  sw      zero, 0(s4)
  sw      t1, 0(s3)
  li      a1, ROUND2
  call    wait_mip
  bnez    a0, 8f
  la      t1, irq_log + 24
  li      t2, POLLS
  csrsi   mstatus, 8
  .globl  take2
take2:
  beq     s5, t1, 1f
  addi    t2, t2, -1
  bnez    t2, take2
1:
  csrci   mstatus, 8
  /* round 3 */
  li      s6, 3
  li      t0, ROUND3
  csrw    mie, t0
  li      t1, 1
  sw      t1, NJ_CTRL_WAKE(s2)
  sw      zero, 4(s4)
  sw      zero, 0(s4)
  li      a1, ROUND3
  call    wait_mip
  bnez    a0, 8f
  la      t1, irq_log + 36
  li      t2, POLLS
  csrsi   mstatus, 8
  .globl  take3
take3:
  beq     s5, t1, 1f
  addi    t2, t2, -1
  bnez    t2, take3
1:
  csrci   mstatus, 8
  csrw    mie, zero
  /* compare the log */
  la      t0, irq_log
  la      t1, irq_expect
  li      t2, 0
1:
  lw      t3, 0(t0)
  lw      t4, 0(t1)
  bne     t3, t4, 2f
  addi    t0, t0, 4
  addi    t1, t1, 4
  addi    t2, t2, 1
  li      t3, TAKES
  bne     t2, t3, 1b
  li      a0, 0
  j       8f
2:
  addi    a0, t2, 0x40
8:
  mv      ra, s1
  ret
9:
  li      a0, 0
  ret

/* Polls mip until every bit of a1 is set: a0 = 0, or 0x3f after POLLS reads. */
wait_mip:
  li      t3, POLLS
1:
  csrr    t0, mip
  and     t0, t0, a1
  beq     t0, a1, 2f
  addi    t3, t3, -1
  bnez    t3, 1b
  li      a0, 0x3f
  ret
2:
  li      a0, 0
  ret

  .align  2
irq_handler:
  csrr    t5, mcause
  bgez    t5, nj_trap_default
  andi    t5, t5, 31
  sw      t5, 0(s5)
  addi    s5, s5, 4
  li      t6, 11
  beq     t5, t6, h_mei
  li      t6, 3
  beq     t5, t6, h_msi
  li      t6, 7
  beq     t5, t6, h_mti
  li      t6, 19
  beq     t5, t6, h_wake
  li      t6, 16
  beq     t5, t6, h_fpidle
  j       nj_trap_default
h_mei:
  li      t6, MIP_MEI
  csrc    mie, t6
  la      t5, mei_done
  sw      s6, 0(t5)
  mret
h_msi:
  sw      zero, 0(s3)
1:
  lw      t6, 0(s3)
  bnez    t6, 1b
2:
  csrr    t6, mip
  andi    t6, t6, MIP_MSI
  bnez    t6, 2b
  mret
h_mti:
  li      t6, -1
  sw      t6, 4(s4)
  sw      t6, 0(s4)
1:
  csrr    t6, mip
  andi    t6, t6, MIP_MTI
  bnez    t6, 1b
  mret
h_wake:
  li      t6, 1
  sw      t6, NJ_CTRL_WAKE_IRQ_CLEAR(s2)
  li      t5, MIP_WAKE
1:
  csrr    t6, mip
  and     t6, t6, t5
  bnez    t6, 1b
  mret
h_fpidle:
  li      t6, MIP_FPIDLE
  csrc    mie, t6
  mret

  .data
  .balign 64
  .globl  round_ready
round_ready:
  .word   0
  .globl  mei_done
mei_done:
  .word   0
  .globl  irq_log
irq_log:
  .fill   16, 4, 0
  .globl  irq_expect
irq_expect:
  .word   11, 3, 7
  .word   3, 7, 19
  .word   7, 19, 16
