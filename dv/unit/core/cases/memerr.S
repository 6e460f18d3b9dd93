/* bench: no-spike. Memory errors, from the core and custom chapters. Errors the memory
   returns (external error region, peripheral error region, TCDM error region of the
   bench) are imprecise: the access retires, nj_memerr logs VALID, SOURCE (0 TCDM, 1
   peripheral, 2 external) and STORE, nj_memerr_addr the byte address, mip bit 17 is
   pending, a second error sets OVERFLOW only, and a CSR write clears the log; the
   bus-error interrupt (code 17) is taken when enabled. AMO, LR and SC outside the TCDM
   are precise access faults (5 for LR, 7 for AMO and SC, mtval = address). */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  li s1, 0
  /* external load error */
  li s2, EXT_ERR
  lw a0, 0(s2)
  call wait_log
  CHECK(a0, 0x9, 1)
  CHECK(a1, EXT_ERR, 2)
  csrr t0, mip
  li t1, 0x20000
  and t0, t0, t1
  CHECK(t0, 0x20000, 3)
  csrw CSR_NJ_MEMERR, x0
  csrr t0, CSR_NJ_MEMERR
  andi t0, t0, 3            /* a write clears VALID and OVERFLOW (and the address) */
  CHECK(t0, 0, 4)
  csrr t0, CSR_NJ_MEMERR_ADDR
  CHECK(t0, 0, 5)
  csrr t0, mip
  CHECK(t0, 0, 6)
  /* external store error */
  sw a0, 4(s2)
  call wait_log
  CHECK(a0, 0x19, 7)
  CHECK(a1, EXT_ERR + 4, 8)
  csrrs x0, CSR_NJ_MEMERR, x0   /* no write: log kept */
  csrr t0, CSR_NJ_MEMERR
  CHECK(t0, 0x19, 9)
  csrrwi x0, CSR_NJ_MEMERR, 0
  /* peripheral load error */
  li s3, PERIPH_BASE + 0x1e00
  lw a0, 8(s3)
  call wait_log
  CHECK(a0, 0x5, 10)
  CHECK(a1, PERIPH_BASE + 0x1e08, 11)
  csrw CSR_NJ_MEMERR, x0
  /* TCDM error (the bench's error words at the top of the TCDM), load then store */
  li s4, TCDM_ERR
  lw a0, 16(s4)
  call wait_log
  CHECK(a0, 0x1, 12)
  CHECK(a1, TCDM_ERR + 0x10, 13)
  /* a second error while VALID: OVERFLOW, first address kept */
  sb a0, 21(s4)
  li t0, 200
3: addi t0, t0, -1
  bnez t0, 3b
  csrr a0, CSR_NJ_MEMERR
  csrr a1, CSR_NJ_MEMERR_ADDR
  CHECK(a0, 0x3, 14)
  CHECK(a1, TCDM_ERR + 0x10, 15)
  csrw CSR_NJ_MEMERR, x0
  /* the bus-error interrupt */
  li t0, 0x20000
  csrw mie, t0
  csrsi mstatus, 8
  lw a0, 0(s2)
  li t0, 400
3: addi t0, t0, -1
  beqz t0, fail_noirq
  beqz s1, 3b
  csrci mstatus, 8
  csrw mie, x0
  li t0, 0x80000011
  bne s5, t0, fail_cause
  /* precise access faults of atomics outside the TCDM */
  li s1, 0
  li s6, PERIPH_BASE + 0x100
  amoadd.w a0, a1, (s6)
  CHECK(s5, 7, 20)
  CHECK(s7, PERIPH_BASE + 0x100, 21)
  lr.w a0, (s6)
  CHECK(s5, 5, 22)
  sc.w a0, a1, (s6)
  CHECK(s5, 7, 23)
  li s6, EXT_DATA
  amoswap.w a0, a1, (s6)
  CHECK(s5, 7, 24)
  CHECK(s7, EXT_DATA, 25)
  lr.w a0, (s6)
  CHECK(s5, 5, 26)
  CHECK(s1, 5, 27)
  csrr t0, CSR_NJ_MEMERR
  andi t0, t0, 3
  CHECK(t0, 0, 28)
  PASS
fail_noirq:
  FAIL(16)
fail_cause:
  FAIL(17)

/* Waits until the log is valid; returns nj_memerr in a0 and the address in a1. */
wait_log:
  li t0, 500
3: csrr a0, CSR_NJ_MEMERR
  andi t1, a0, 1
  bnez t1, 4f
  addi t0, t0, -1
  bnez t0, 3b
  FAIL(40)
4: csrr a1, CSR_NJ_MEMERR_ADDR
  ret

  .align 2
handler:
  csrr s5, mcause
  csrr s7, mtval
  addi s1, s1, 1
  bltz s5, 5f
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret
5: csrw CSR_NJ_MEMERR, x0
  mret
