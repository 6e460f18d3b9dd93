/* dbg_halt_resume: kernel of the top-level halt/resume and abstract-access test.
 *
 * Hart 0 sets registers to constants the debugger reads (s2, mscratch, and f9 from
 * dbg_fconst), clears the debugger's targets s4 and f10, sets dbg_started (the host
 * halts the hart only after it reads it) and counts t0 up to
 * DBG_LOOP_N in dbg_loop .. dbg_loop_end. The debugger halts it inside the loop, writes
 * s4, f10 and t0 (t0 = DBG_LOOP_N - 16, so the loop ends soon after the resume) and
 * resumes it. After the loop the hart stores s4, s2, t0 and f10 into dbg_result, where
 * the host program and the final-memory scoreboard check them. Every other hart returns at
 * once and sleeps in WFI (nj_sleep), where the debugger halts hart 1.
 * After the stores hart 0 reads dscratch0 and dcsr with csrr, which the debugger wrote
 * while it was halted: both are illegal outside Debug Mode (core chapter, CSRs); the shared
 * handler (handler.S) skips them, and the trap count and the last mcause go into
 * dbg_result + 24 and + 28. */
#define DBG_LOOP_N 200000

  .text
  .globl  main
main:
  bnez    a0, 2f
  li      s2, 0x13579bdf
  li      t0, 0x2468ace0
  csrw    mscratch, t0
  li      s4, 0
  la      t2, dbg_fconst
#if NJ_FLEN == 64
  fld     f9, 0(t2)
  fcvt.d.w f10, zero
#else
  flw     f9, 0(t2)
  fmv.w.x f10, zero
#endif
  li      t0, 0
  li      t1, DBG_LOOP_N
  la      t2, dbg_started
  li      t3, 1
  sw      t3, 0(t2)
  .globl  dbg_loop
dbg_loop:
  addi    t0, t0, 1
  bne     t0, t1, dbg_loop
  .globl  dbg_loop_end
dbg_loop_end:
  la      t2, dbg_result
  sw      s4, 0(t2)
  sw      s2, 4(t2)
  sw      t0, 8(t2)
#if NJ_FLEN == 64
  fsd     f10, 16(t2)
#else
  fsw     f10, 16(t2)
#endif
  la      t0, ill_handler
  csrw    mtvec, t0
  csrr    t3, 0x7b2               /* dscratch0 */
  csrr    t3, 0x7b0               /* dcsr */
  la      t0, trap_save
  lw      t3, 12(t0)
  sw      t3, 24(t2)
  lw      t3, 4(t0)
  sw      t3, 28(t2)
2:
  li      a0, 0
  ret

  .data
  .align  3
  .globl  dbg_fconst
dbg_fconst:
#if NJ_FLEN == 64
  .dword  0x400921fb54442d18
#else
  .word   0x40490fdb
  .word   0
#endif
  .globl  dbg_started
dbg_started:
  .word   0
  .word   0
  .globl  dbg_result
dbg_result:
  .dword  0
  .dword  0
  .dword  0
  .dword  0
