/* csr_mepc_reset: kernel of the top-level test "mepc before its first write".
 *
 * BOOT_ADDR is mepc_entry (host program), so every hart's first instruction is the csrr of
 * mepc. The hart stores the value it read in mepc_first[index], installs mepc_trap as
 * mtvec and executes mret before any write of mepc: the return goes to mepc, which holds
 * bits 31:2 only (core chapter), so the hart lands on a 4-byte aligned address. Nothing
 * is there (an external address reads 0: illegal instruction; an address in the cluster
 * window that is no memory: instruction access fault); the trap stores mepc (the landing
 * PC) and mcause in mepc_landed[index] and mepc_cause[index] and starts the kernel
 * (_start). main checks, per hart: bits 1:0 of the first read are 0, the landing PC is the
 * value read, and the trap is an illegal instruction or an instruction access fault. It
 * returns 0, or 1, 2, 3 for the first failed check. */
#include "nj_kernel_regs.h"

#define MAX_HARTS 8
#define CAUSE_FETCH_FAULT 1
#define CAUSE_ILLEGAL 2

  .text
  .globl  mepc_entry
  .align  2
mepc_entry:
  csrr    a0, mepc
  csrr    t0, mhartid
  li      t1, NJ_CTRL_BASE
  lw      t1, NJ_CTRL_HART_ID_BASE(t1)
  sub     t0, t0, t1
  slli    t0, t0, 2
  la      t1, mepc_first
  add     t1, t1, t0
  sw      a0, 0(t1)
  la      t2, mepc_trap
  csrw    mtvec, t2
  .globl  mepc_mret
mepc_mret:
  mret

  .globl  mepc_trap
  .align  2
mepc_trap:
  csrr    t2, mepc
  la      t1, mepc_landed
  add     t1, t1, t0
  sw      t2, 0(t1)
  csrr    t2, mcause
  la      t1, mepc_cause
  add     t1, t1, t0
  sw      t2, 0(t1)
  j       _start

  .globl  main
main:
  slli    t0, a0, 2
  la      t1, mepc_first
  add     t1, t1, t0
  lw      t2, 0(t1)
  li      a0, 1
  andi    t3, t2, 3
  bnez    t3, 1f
  la      t1, mepc_landed
  add     t1, t1, t0
  lw      t3, 0(t1)
  li      a0, 2
  bne     t3, t2, 1f
  la      t1, mepc_cause
  add     t1, t1, t0
  lw      t3, 0(t1)
  li      a0, 0
  li      t4, CAUSE_ILLEGAL
  beq     t3, t4, 1f
  li      t4, CAUSE_FETCH_FAULT
  beq     t3, t4, 1f
  li      a0, 3
1:
  ret

  .data
  .align  3
  .globl  mepc_first
mepc_first:
  .fill   MAX_HARTS, 4, 0
  .globl  mepc_landed
mepc_landed:
  .fill   MAX_HARTS, 4, 0
  .globl  mepc_cause
mepc_cause:
  .fill   MAX_HARTS, 4, 0
