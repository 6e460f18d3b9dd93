/* dbg_ebreak_step: kernel of the top-level ebreak and single-step test.
 *
 * Hart 0 clears s3 and s5, executes an ebreak at dbg_ebreak (with dcsr.ebreakm set by the
 * debugger it enters Debug Mode; the debugger moves dpc past it), then DBG_STEPS increments
 * of s3 from dbg_step_start (the debugger steps through the first ones), and stores s3 and
 * s5 (written by the debugger) into dbg_result. Other harts return at once. */
#define DBG_STEPS 8

  .text
  .globl  main
main:
  bnez    a0, 2f
  li      s3, 0
  li      s5, 0
  .globl  dbg_ebreak
dbg_ebreak:
  ebreak
  .globl  dbg_step_start
dbg_step_start:
  .rept   DBG_STEPS
  addi    s3, s3, 1
  .endr
  la      t2, dbg_result
  sw      s3, 0(t2)
  sw      s5, 4(t2)
2:
  li      a0, 0
  ret

  .data
  .align  3
  .globl  dbg_result
dbg_result:
  .dword  0
