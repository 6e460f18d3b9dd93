/* Trap handler of simd_illegal: records mcause and mtval of the last trap, counts traps and
 * returns to the instruction after the trapping one. */
  .text
  .globl ill_handler
  .align 2
ill_handler:
  csrw    mscratch, t0
  la      t0, trap_save
  sw      t1, 0(t0)
  csrr    t1, mcause
  sw      t1, 4(t0)
  csrr    t1, mtval
  sw      t1, 8(t0)
  lw      t1, 12(t0)
  addi    t1, t1, 1
  sw      t1, 12(t0)
  csrr    t1, mepc
  addi    t1, t1, 4
  csrw    mepc, t1
  lw      t1, 0(t0)
  csrr    t0, mscratch
  mret

  .data
  .globl trap_save
  .align 3
trap_save:
  .word 0, 0, 0, 0  /* saved t1, mcause, mtval, trap count */
