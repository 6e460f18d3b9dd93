/* bench: no-spike. CSR behaviour the core chapter fixes and Spike does not share: misa,
   identification registers, mepc bits 1:0 before its first write (mepc is not reset),
   writable masks of mie, mtvec, mcause, mepc and mstatus, mstatush and mip, the custom
   memory-error CSRs, counters (minstret counts committed instructions; a write takes
   precedence over that cycle's increment), mcountinhibit (CY and IR stop mcycle and
   minstret, TM reads 0), time and timeh (the bench's mtime advances once every four
   cycles), and illegal addresses (PMP, reserved custom addresses, the debug CSRs). */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  /* mepc before any trap or write of it (not reset): bits 1:0 read 0 */
  csrr t0, mepc
  andi t0, t0, 3
  CHECK(t0, 0, 42)
  la t0, handler
  csrw mtvec, t0
  li s1, 0
  csrr t0, misa
  CHECK(t0, MISA_VALUE, 1)
  csrw misa, x0
  csrr t0, misa
  CHECK(t0, MISA_VALUE, 2)
  csrr t0, mvendorid
  CHECK(t0, 0, 3)
  csrr t0, marchid
  CHECK(t0, 0, 4)
  csrr t0, mimpid
  CHECK(t0, 1, 5)
  csrr t0, mhartid
  CHECK(t0, 0, 6)
  li t1, -1
  csrw mie, t1
  csrr t0, mie
  CHECK(t0, 0x000f0888, 7)
  csrw mie, x0
  csrw mtvec, t1
  csrr t0, mtvec
  CHECK(t0, 0xfffffffd, 8)
  la t0, handler
  csrw mtvec, t0
  csrw mcause, t1
  csrr t0, mcause
  CHECK(t0, 0x8000001f, 9)
  csrw mepc, t1
  csrr t0, mepc
  CHECK(t0, 0xfffffffc, 10)
  csrw mtval, t1
  csrr t0, mtval
  CHECK(t0, 0xffffffff, 11)
  csrw mstatus, t1
  csrr t0, mstatus
  CHECK(t0, 0x80007888, 12)
  csrw mstatus, x0
  csrr t0, mstatus
  CHECK(t0, 0x00001800, 13)
  li t2, 0x2000
  csrw mstatus, t2
  csrr t0, mstatus
  CHECK(t0, 0x00003800, 14)
  csrw mstatus, x0
  csrw 0x310, t1
  csrr t0, 0x310
  CHECK(t0, 0, 15)
  csrw mip, t1
  csrr t0, mip
  CHECK(t0, 0, 16)
  csrr t0, CSR_NJ_MEMERR
  CHECK(t0, 0, 17)
  csrw CSR_NJ_MEMERR_ADDR, t1
  csrr t0, CSR_NJ_MEMERR_ADDR
  CHECK(t0, 0, 18)
  /* counters */
  csrr s2, minstret
  nop
  nop
  nop
  csrr s3, minstret
  sub t0, s3, s2
  CHECK(t0, 4, 19)
  csrr s2, mcycle
  nop
  csrr s3, mcycle
  sub t0, s3, s2
  li t2, 2
  bltu t0, t2, fail_cycle
  li t2, 100
  csrw minstret, t2
  csrr t0, minstret
  CHECK(t0, 100, 20)
  li t2, 5
  csrw minstreth, t2
  csrr t0, minstreth
  CHECK(t0, 5, 21)
  csrw mcycleh, t2
  csrr t0, mcycleh
  CHECK(t0, 5, 22)
  csrr t0, cycleh
  CHECK(t0, 5, 23)
  /* a trapping instruction does not count */
  csrr s2, minstret
  ecall
  csrr s3, minstret
  sub t0, s3, s2
  /* csrr, then the handler's instructions (csrr, addi, csrr, addi, csrw, mret) */
  CHECK(t0, 7, 24)
  CHECK(t5, 11, 26)
  /* mcountinhibit: CY stops mcycle, IR stops minstret, TM is read-only zero */
  li t0, 7
  csrw mcountinhibit, t0
  csrr t0, mcountinhibit
  CHECK(t0, 5, 40)
  csrr s2, mcycle
  csrr s3, minstret
  nop
  nop
  csrr t1, mcycle
  csrr t2, minstret
  bne s2, t1, fail_inhibit
  bne s3, t2, fail_inhibit
  csrw mcountinhibit, x0
  csrr s2, mcycle
  csrr t1, mcycle
  beq s2, t1, fail_inhibit
  /* time follows mtime: it advances, timeh reads the upper half */
  csrr s2, time
  li t0, 40
2:addi t0, t0, -1
  bnez t0, 2b
  csrr t1, time
  bgeu s2, t1, fail_time
  csrr t1, timeh
  CHECK(t1, 0, 41)
  /* illegal CSR addresses */
  li s1, 0
  csrr t0, 0x3a0
  csrr t0, 0x3a1
  csrr t0, 0x7b1
  csrr t0, 0x3a2
  csrr t0, 0x7c4
  csrr t0, 0x7c8
  csrr t0, 0x7ff
  csrr t0, 0x7b0
  csrr t0, 0xb03
  csrr t0, 0x180
  CHECK(s1, 10, 25)
  CHECK(t5, 2, 27)
  PASS
fail_cycle:
  FAIL(30)
fail_inhibit:
  FAIL(31)
fail_time:
  FAIL(32)

  .align 2
handler:
  csrr t5, mcause
  addi s1, s1, 1
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret
