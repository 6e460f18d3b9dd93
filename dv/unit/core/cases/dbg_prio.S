/* bench: no-spike. Priority of the Debug Mode entry causes at one instruction (debug
   chapter, "Entry"; the specification's table: halt request above ebreak), with the bench's
   sequence (+dbg_prio). The bench halts the parked hart, sets dcsr.ebreakm and resumes.
   A: the halt request rises while the ebreak at bpa waits in decode (behind a second
   divide that waits in execute for the divider): the hart halts on the ebreak with cause 3;
   resumed there, the ebreak enters Debug Mode with cause 1. B: the halt request rises while
   the ebreak at bpb already waits in execute (for the divider to finish): again cause 3
   first, then cause 1. The bench reports cause and dpc of each entry in s2/a2, s3/a3
   (A) and s4/a4, s5/a5 (B), and skips each ebreak after its second entry. */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li t1, 1000
  li t2, 7
  div t0, t1, t2
  div t3, t1, t2
  .globl bpa
bpa:
  ebreak
  nop
  div t0, t1, t2
  .globl bpb
bpb:
  ebreak
  nop
  CHECK(s2, 3, 1)
  CHECK(s3, 1, 2)
  CHECK(s4, 3, 3)
  CHECK(s5, 1, 4)
  la t0, bpa
  bne a2, t0, 9f
  bne a3, t0, 9f
  la t0, bpb
  bne a4, t0, 9f
  bne a5, t0, 9f
  CHECK(t3, 142, 5)
  PASS
9:
  FAIL(6)
