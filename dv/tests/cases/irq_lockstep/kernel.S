/* irq_lockstep: timer, software and external interrupts on every hart at once, under the
 * lock-step trace scoreboard.
 *
 * Each hart h, with mie = MSIE | MTIE | MEIE and mstatus.MIE set:
 *   1. arms its timer (mtimecmp = mtime + 2) and computes until the timer interrupt has been
 *      taken (at whatever instruction the design takes it); the timer handler re-enables
 *      MIE, raises its own MSIP and waits for that software interrupt (nested in the timer
 *      handler), then disarms the timer;
 *   2. marks its timer phase done, waits for the next hart's, raises the next hart's MSIP and
 *      sleeps in WFI until the previous hart's MSIP has been taken;
 *   3. marks itself ready for the host, which raises its external interrupt line; sleeps in
 *      WFI until the external interrupt has been taken (the handler clears MEIE).
 * It returns 0 when it counted one timer, two software (one nested) and one external
 * interrupt, else 0x77.
 *
 * Registers: the interrupted code uses a0-a7, t0-t4, s1-s7; the timer handler s8-s11; the
 * software and external handlers t5, t6; s7 points to the hart's block (irq_blocks + 32 h:
 * +0 software count, +4 timer count, +8 external count, +12 nested count, +16 in the timer
 * handler, +20 ready for the external interrupt, +24 timer phase done).
 */
#include "nj_kernel_regs.h"

#define MSI_CNT 0
#define MTI_CNT 4
#define MEI_CNT 8
#define NEST_CNT 12
#define IN_MTI 16
#define READY 20
#define TDONE 24

  .text
  .globl main
main:
  mv      s1, ra
  mv      s2, a0
  la      s7, irq_blocks
  slli    t0, a0, 5
  add     s7, s7, t0
  li      s6, NJ_CTRL_BASE
  slli    s5, a0, 2
  add     s5, s5, s6              /* s5 + NJ_CTRL_MSIP: own MSIP */
  slli    s4, a0, 3
  add     s4, s4, s6              /* s4 + NJ_CTRL_MTIMECMP: own mtimecmp */
  la      t0, irq_handler
  csrw    mtvec, t0
  li      t0, 0x888
  csrw    mie, t0
  csrsi   mstatus, 8
  /* 1. timer while computing */
  lw      t1, NJ_CTRL_MTIME_LO(s6)
  addi    t1, t1, 2
  sw      t1, NJ_CTRL_MTIMECMP(s4)
  sw      zero, NJ_CTRL_MTIMECMP+4(s4)
  li      t0, 0
  li      t1, 12345
1:
  mul     t2, t1, t1
  addi    t1, t2, 7
  xor     t3, t1, t0
  srli    t3, t3, 3
  add     t1, t1, t3
  addi    t0, t0, 1
  lw      t2, MTI_CNT(s7)
  beqz    t2, 1b
  li      t2, 1
  sw      t2, TDONE(s7)
  /* 2. software interrupt to the next hart once its timer phase is done; wait for ours */
  addi    t0, s2, 1
  li      t1, NJ_NUM_HARTS
  bne     t0, t1, 2f
  li      t0, 0
2:
  la      t1, irq_blocks
  slli    t2, t0, 5
  add     t1, t1, t2
3:
  lw      t2, TDONE(t1)
  beqz    t2, 3b
  slli    t2, t0, 2
  add     t2, t2, s6
  li      t3, 1
  sw      t3, NJ_CTRL_MSIP(t2)
  li      t3, 2
  .globl  msi_wait
msi_wait:
  lw      t2, MSI_CNT(s7)
  bge     t2, t3, 5f
  .globl  msi_wfi
msi_wfi:
  wfi
  j       msi_wait
5:
  /* 3. external interrupt from the host */
  li      t2, 1
  sw      t2, READY(s7)
  .globl  mei_wait
mei_wait:
  lw      t2, MEI_CNT(s7)
  bnez    t2, 7f
  .globl  mei_wfi
mei_wfi:
  wfi
  j       mei_wait
7:
  csrci   mstatus, 8
  li      a0, 0
  lw      t2, MTI_CNT(s7)
  li      t3, 1
  bne     t2, t3, 8f
  lw      t2, MSI_CNT(s7)
  li      t3, 2
  bne     t2, t3, 8f
  lw      t2, MEI_CNT(s7)
  li      t3, 1
  bne     t2, t3, 8f
  lw      t2, NEST_CNT(s7)
  bnez    t2, 9f
8:
  li      a0, 0x77
9:
  mv      ra, s1
  ret

/* A wait loop reads its count, tests it and sleeps in WFI. An interrupt taken at the test
 * (after the load read the old count) or at the WFI itself returns there: the test uses the
 * stale count and the hart sleeps with nothing left to wake it. The software and external
 * handlers therefore restart an interrupted wait loop at its load (mepc in [wait, wfi] ->
 * wait), so the count is read again after the handler has updated it. One taken while the
 * hart sleeps in WFI returns after it (mepc = WFI + 4), which loops back to the load. */
  .macro RESTART_WAIT wait, wfi
  csrr    t6, mepc
  la      t5, \wait
  bltu    t6, t5, 91f
  la      t5, \wfi
  bgtu    t6, t5, 91f
  la      t6, \wait
  csrw    mepc, t6
91:
  .endm

  .align  2
irq_handler:
  csrr    t5, mcause
  bgez    t5, nj_trap_default
  andi    t5, t5, 31
  li      t6, 3
  beq     t5, t6, h_msi
  li      t6, 7
  beq     t5, t6, h_mti
  li      t6, 11
  beq     t5, t6, h_mei
  j       nj_trap_default
h_msi:
  RESTART_WAIT msi_wait, msi_wfi
  RESTART_WAIT mei_wait, mei_wfi
  lw      t6, MSI_CNT(s7)
  addi    t6, t6, 1
  sw      t6, MSI_CNT(s7)
  lw      t6, IN_MTI(s7)
  beqz    t6, 1f
  lw      t6, NEST_CNT(s7)
  addi    t6, t6, 1
  sw      t6, NEST_CNT(s7)
1:
  /* clear the own MSIP and wait until it reads back 0 (the line follows it) */
  sw      zero, NJ_CTRL_MSIP(s5)
2:
  lw      t6, NJ_CTRL_MSIP(s5)
  bnez    t6, 2b
  csrr    t6, mip
  andi    t6, t6, 8
  bnez    t6, 2b
  mret
h_mei:
  RESTART_WAIT msi_wait, msi_wfi
  RESTART_WAIT mei_wait, mei_wfi
  lw      t6, MEI_CNT(s7)
  addi    t6, t6, 1
  sw      t6, MEI_CNT(s7)
  li      t6, 0x800
  csrc    mie, t6
  mret
h_mti:
  csrr    s10, mepc
  csrr    s11, mcause
  lw      s8, MTI_CNT(s7)
  addi    s8, s8, 1
  sw      s8, MTI_CNT(s7)
  /* disarm the timer: mtimecmp high word first */
  li      s8, -1
  sw      s8, NJ_CTRL_MTIMECMP+4(s4)
  sw      s8, NJ_CTRL_MTIMECMP(s4)
1:
  csrr    s8, mip
  andi    s8, s8, 0x80
  bnez    s8, 1b
  /* nested: own software interrupt taken inside the timer handler */
  li      s8, 1
  sw      s8, IN_MTI(s7)
  lw      s9, MSI_CNT(s7)
  sw      s8, NJ_CTRL_MSIP(s5)
  csrsi   mstatus, 8
2:
  lw      s8, MSI_CNT(s7)
  beq     s8, s9, 2b
  csrci   mstatus, 8
  sw      zero, IN_MTI(s7)
  csrw    mepc, s10
  csrw    mcause, s11
  mret

  .data
  .balign 64
  .globl  irq_blocks
irq_blocks:
  .fill   8 * 8, 4, 0
