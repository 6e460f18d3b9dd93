/* Start-up code of cluster kernels.
 *
 * Every woken hart starts here (BOOT_ADDR = Cfg.ClusterBase). It computes its index inside
 * the cluster (mhartid minus the HART_ID_BASE register), installs the default trap handler,
 * turns the FP unit on (mstatus.FS = Initial), clears every integer and FP register (the
 * design's register files start from random state), sets its stack, lets hart 0 clear .bss
 * while the others wait for it, and calls main(index). main's return value is reported
 * twice: to tohost (the exit of Spike's host interface; a plain TCDM word on the cluster)
 * and to the hart's EOC register, after which the hart sleeps in WFI.
 *
 * The default trap handler reports 0x100 | mcause (exceptions) or 0x200 | cause
 * (interrupts) the same way; a test installs its own mtvec for traps it expects.
 */
#include "nj_kernel_regs.h"

/* Clears one FP register: FP64 zero where FLEN is 64, FP32 zero where FLEN is 32 (D
 * instructions are illegal there). */
  .macro NJ_FP_CLEAR reg
#if NJ_FLEN == 64
  fcvt.d.w \reg, zero
#else
  fmv.w.x \reg, zero
#endif
  .endm

  .section .text.init, "ax"
  .globl _start
_start:
  csrr    a0, mhartid
  li      t0, NJ_CTRL_BASE
  lw      t1, NJ_CTRL_HART_ID_BASE(t0)
  sub     a0, a0, t1
  la      t0, nj_trap_default
  csrw    mtvec, t0
  li      t0, 0x2000
  csrs    mstatus, t0
  fscsr   zero
  li x1, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  NJ_FP_CLEAR f0
  NJ_FP_CLEAR f1
  NJ_FP_CLEAR f2
  NJ_FP_CLEAR f3
  NJ_FP_CLEAR f4
  NJ_FP_CLEAR f5
  NJ_FP_CLEAR f6
  NJ_FP_CLEAR f7
  NJ_FP_CLEAR f8
  NJ_FP_CLEAR f9
  NJ_FP_CLEAR f10
  NJ_FP_CLEAR f11
  NJ_FP_CLEAR f12
  NJ_FP_CLEAR f13
  NJ_FP_CLEAR f14
  NJ_FP_CLEAR f15
  NJ_FP_CLEAR f16
  NJ_FP_CLEAR f17
  NJ_FP_CLEAR f18
  NJ_FP_CLEAR f19
  NJ_FP_CLEAR f20
  NJ_FP_CLEAR f21
  NJ_FP_CLEAR f22
  NJ_FP_CLEAR f23
  NJ_FP_CLEAR f24
  NJ_FP_CLEAR f25
  NJ_FP_CLEAR f26
  NJ_FP_CLEAR f27
  NJ_FP_CLEAR f28
  NJ_FP_CLEAR f29
  NJ_FP_CLEAR f30
  NJ_FP_CLEAR f31
  .option push
  .option norelax
  la      gp, __global_pointer$
  .option pop
  /* sp = __stack_top - index * __stack_size */
  la      sp, __stack_top
  la      t0, __stack_size
  mul     t0, t0, a0
  sub     sp, sp, t0
  /* Hart 0 clears .bss and then releases the others through nj_bss_ready. */
  bnez    a0, 2f
  la      t0, __bss_start
  la      t1, __bss_end
1:
  bgeu    t0, t1, 3f
  sw      zero, 0(t0)
  addi    t0, t0, 4
  j       1b
3:
  la      t0, nj_bss_ready
  li      t1, 1
  fence   w, w
  sw      t1, 0(t0)
  j       4f
2:
  la      t0, nj_bss_ready
5:
  lw      t1, 0(t0)
  beqz    t1, 5b
4:
  mv      s0, a0
  call    main
  /* a0: completion code; s0: hart index */
  .globl  nj_exit
nj_exit:
  bnez    s0, 6f
  la      t0, tohost
  slli    t1, a0, 1
  ori     t1, t1, 1
  sw      t1, 0(t0)
6:
  li      t0, NJ_CTRL_BASE + NJ_CTRL_EOC
  slli    t1, s0, 2
  add     t0, t0, t1
  sw      a0, 0(t0)
  .globl  nj_sleep
nj_sleep:
  wfi
  j       nj_sleep

  /* Default trap handler: ends the hart with code 0x100 | mcause (0x200 | cause for an
   * interrupt). The hart index is recomputed because s0 may not hold it yet. */
  .align  2
  .globl  nj_trap_default
nj_trap_default:
  csrr    a0, mcause
  bltz    a0, 7f
  ori     a0, a0, 0x100
  j       8f
7:
  slli    a0, a0, 1
  srli    a0, a0, 1
  ori     a0, a0, 0x200
8:
  csrr    s0, mhartid
  li      t0, NJ_CTRL_BASE
  lw      t1, NJ_CTRL_HART_ID_BASE(t0)
  sub     s0, s0, t1
  j       nj_exit

  /* Spike's host interface words (plain TCDM words on the cluster). */
  .section .tohost, "aw", @progbits
  .align  6
  .globl  tohost
tohost:
  .dword  0
  .align  6
  .globl  fromhost
fromhost:
  .dword  0

  /* In .data, not .bss: the other harts poll it before hart 0 clears .bss. */
  .section .data, "aw", @progbits
  .align  2
  .globl  nj_bss_ready
nj_bss_ready:
  .word   0
