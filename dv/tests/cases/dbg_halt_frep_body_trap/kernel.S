/* dbg_halt_frep_body_trap: kernel of the top-level test "halt request while the core waits
 * for an FREP body's line, with an illegal instruction in the body" (host program: host.c).
 *
 * Hart 0 runs from external memory (.ext.text at 0x8000_0000, behind the narrow master;
 * main in TCDM only calls ext_main). ext_main installs bt_trap as mtvec and runs the
 * BT_ROUNDS rounds of bt_rounds.h one after the other. Round k's code (bt_round<k>) is
 * placed so that its frep.o is the last word of page k (bt_frep<k> = 0x8000_0000 +
 * 0x1000 * (k + 1) - 4) and its body is the first line of page k + 1 (bt_body<k>): neither
 * prefetcher crosses a 4 KiB boundary, so the body's line is a demand miss and the hart
 * waits for it with the frep already offloaded. Round k:
 *   ecall                      warms the handler's line (bt_trap, page 0) in the L1
 *   t1 = BT_RS1_k; f1, f3, f4, f5 = b + 1, b + 3, b + 4, b + 5 (b = 100 (k + 1)); f2 = 2
 *   frep.o t1 with a body of four: fadd f1, f1, f2; fadd f3, f3, f2; X; fadd f5, f5, f2
 *   bt_after<k>: back to ext_main, which stores f1, f3, f4, f5 in bt_result[k]
 * X is fld f4, 64(s0) (illegal in a body) where BT_LOAD_k is 1, else fadd f4, f4, f2.
 * bt_trap records mcause and mepc in bt_trap_rec (count, then eight slots of two words)
 * and returns past the trapping instruction. FP values are whole numbers: every addition
 * is exact in FP64 and FP32 (the FLEN format). The kernel polls nothing the host writes
 * (the host paces the rounds by halting the hart). Other harts return at once. */
#include "nj_custom.h"
#include "../../common/nj_fp_acc_asm.h"
#include "bt_rounds.h"

#define BT_TAIL_WORDS 13
#define BT_PAGE 0x1000

  .option norelax

  .text
  .globl  main
main:
  bnez    a0, 9f
  addi    sp, sp, -16
  sw      ra, 12(sp)
  call    ext_main
  lw      ra, 12(sp)
  addi    sp, sp, 16
9:
  li      a0, 0
  ret

/* One round: the tail of page k up to the frep, the body at the start of page k + 1. */
.macro BT_ROUND k, rs1, load
  .org    (\k + 1) * BT_PAGE - 4 * BT_TAIL_WORDS
  .globl  bt_round\k
bt_round\k:
  ecall
  li      t1, \rs1
  li      t0, 100 * (\k + 1) + 1
  NJ_FP_CVT f1, t0
  li      t0, 100 * (\k + 1) + 3
  NJ_FP_CVT f3, t0
  li      t0, 100 * (\k + 1) + 4
  NJ_FP_CVT f4, t0
  li      t0, 100 * (\k + 1) + 5
  NJ_FP_CVT f5, t0
  li      t0, 2
  NJ_FP_CVT f2, t0
  .globl  bt_frep\k
bt_frep\k:
  NJ_FREP_O t1, 4, 0, 1
  .globl  bt_body\k
bt_body\k:
  NJ_FP_ADD f1, f1, f2
  NJ_FP_ADD f3, f3, f2
  .if     \load
  fld     f4, 64(s0)
  .else
  NJ_FP_ADD f4, f4, f2
  .endif
  NJ_FP_ADD f5, f5, f2
  .globl  bt_after\k
bt_after\k:
  j       bt_round_done
.endm

  .section .ext.text, "ax"
  .globl  ext_main
ext_main:
  addi    sp, sp, -16
  sw      s0, 0(sp)
  sw      s2, 8(sp)
  la      t0, bt_trap
  csrw    mtvec, t0
  la      s0, bt_data
  li      s2, 0
bt_next:
  li      t0, BT_ROUNDS
  beq     s2, t0, bt_end
  la      t0, bt_rounds
  slli    t1, s2, 2
  add     t0, t0, t1
  lw      t0, 0(t0)
  jr      t0
bt_round_done:
  la      t0, bt_result
  slli    t1, s2, 5
  add     t0, t0, t1
  NJ_FP_STORE f1, 0(t0)
  NJ_FP_STORE f3, 8(t0)
  NJ_FP_STORE f4, 16(t0)
  NJ_FP_STORE f5, 24(t0)
  addi    s2, s2, 1
  j       bt_next
bt_end:
  la      t0, nj_trap_default
  csrw    mtvec, t0
  lw      s0, 0(sp)
  lw      s2, 8(sp)
  addi    sp, sp, 16
  ret

/* The handler's line is L1 set 8 in both configurations, apart from the rounds' lines. */
  .balign 256
  .globl  bt_trap
bt_trap:
  la      a3, bt_trap_rec
  lw      a4, 0(a3)
  andi    a5, a4, 7
  slli    a5, a5, 3
  add     a5, a5, a3
  csrr    a6, mcause
  sw      a6, 8(a5)
  csrr    a6, mepc
  sw      a6, 12(a5)
  addi    a4, a4, 1
  sw      a4, 0(a3)
  addi    a6, a6, 4
  csrw    mepc, a6
  mret

  BT_ROUND 0, BT_RS1_0, BT_LOAD_0
  BT_ROUND 1, BT_RS1_1, BT_LOAD_1
  BT_ROUND 2, BT_RS1_2, BT_LOAD_2

  .data
  .balign 8
  .globl  bt_rounds
bt_rounds:
  .word   bt_round0
  .word   bt_round1
  .word   bt_round2
  .word   0
  .globl  bt_trap_rec
bt_trap_rec:
  .word   0
  .word   0
  .space  64
  .globl  bt_result
bt_result:
  .space  32 * BT_ROUNDS
  .globl  bt_data
bt_data:
  .space  128
