/* bench: no-spike. Debug Mode bring-up (debug chapter), with the bench's debug sequence
   (+dbg_seq): halt of the parked hart (dpc = boot address), halt request on a running loop
   (cause 3), abstract GPR and CSR reads and writes, ebreak with dcsr.ebreakm (cause 1,
   dpc = the ebreak), single step (cause 4, dpc = next instruction), halt in WFI (the wfi
   completes, dpc = wfi + 4). The bench reports what it saw in registers: s5 cause of the
   halt request, s4 misa as read by abstract command, a0 and s6 dpc and cause at the
   ebreak, a1, s7 and s8 dpc, cause and s2 after the step, a2 and s9 at the WFI halt. */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  li s0, 0
  li s1, 0
spin:
  addi s1, s1, 1
  beqz s0, spin
  CHECK(s0, 0x55, 1)
  CHECK(s4, MISA_VALUE, 2)
  CHECK(s5, 3, 3)
  li s2, 0
  .globl bp1
bp1:
  ebreak
  addi s2, s2, 1
  addi s2, s2, 10
  la t0, bp1
  beq a0, t0, 5f
  FAIL(4)
5:
  CHECK(s6, 1, 5)
  la t0, bp1 + 8
  beq a1, t0, 5f
  FAIL(6)
5:
  CHECK(s7, 4, 7)
  CHECK(s8, 1, 8)
  CHECK(s2, 11, 9)
  /* WFI with nothing enabled: only the halt request ends it */
  csrw mie, x0
  li s9, 0
  wfi
  .globl wfi_next
wfi_next:
  la t0, wfi_next
  beq a2, t0, 5f
  FAIL(10)
5:
  CHECK(s9, 3, 11)
  PASS
