/* Start-up code of the core bench programs: clears x1..x31 (the core starts from random
   register contents, Spike from its boot ROM's values), installs the default trap handler
   (an unexpected trap fails the test with code 0x7ff) and calls main. */
#include "nj_core_tb.h"
  .section .text.init
  .globl _start
_start:
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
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
  la t0, unexpected_trap
  csrw mtvec, t0
  li sp, STACK_TOP
  j main

  .align 2
  .globl unexpected_trap
unexpected_trap:
  FAIL(0x3ff)

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
