/* irq_gate_close: kernel of the test "an interrupt in the cycle the gate closes".
 *
 * Hart 0 enables the machine external interrupt (mie.MEIE, mstatus.MIE) and runs ROUNDS
 * rounds of: the marker instruction (xori x0, x0, 0x5a5, which the test bench's interrupt
 * source nj_tb_irq_gate_src watches in the commit trace), GATE_NOPS nops and a wfi
 * (gate_wfi). The bench raises hart 0's external interrupt at a chosen offset from the
 * cycle the core's clock-gate enable falls after that wfi (two calibration rounds, then
 * offsets -4 to +4). The handler waits until mip.MEIP has fallen (the bench lowers the line
 * at the interrupt's trap record), counts the interrupt in gate_count and, when the
 * interrupt was taken before the wfi (negative offsets: mepc at or before gate_wfi), returns
 * after the wfi, so no round sleeps without an interrupt to come. main returns 0 when
 * gate_count is ROUNDS. Other harts return at once.
 */
#define ROUNDS 11
#define GATE_NOPS 16

  .text
  .globl main
main:
  bnez    a0, 9f
  la      t0, gate_handler
  csrw    mtvec, t0
  li      t0, 0x800
  csrw    mie, t0
  csrsi   mstatus, 8
  li      s1, ROUNDS
  la      s2, gate_count
1:
  lw      t0, 0(s2)
  bge     t0, s1, 3f
  .word   0x5a504013              /* xori x0, x0, 0x5a5: marker */
  .rept   GATE_NOPS
  nop
  .endr
  .globl  gate_wfi
gate_wfi:
  wfi
  j       1b
3:
  csrci   mstatus, 8
  li      a0, 0
  lw      t0, 0(s2)
  beq     t0, s1, 9f
  li      a0, 0x77
9:
  ret

  .align  2
gate_handler:
  csrr    t5, mcause
  li      t6, 0x8000000b
  bne     t5, t6, nj_trap_default
  li      t4, 0x800
2:
  csrr    t6, mip
  and     t6, t6, t4
  bnez    t6, 2b
  lw      t6, 0(s2)
  addi    t6, t6, 1
  sw      t6, 0(s2)
  csrr    t6, mepc
  la      t5, gate_wfi
  bgtu    t6, t5, 4f
  addi    t5, t5, 4
  csrw    mepc, t5
4:
  mret

  .data
  .balign 8
  .globl  gate_count
gate_count:
  .word   0
  .word   0
