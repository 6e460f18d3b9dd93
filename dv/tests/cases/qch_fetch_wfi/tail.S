/* qch_fetch_tail: the end of hart 0 in qch_fetch_wfi (never returns).
 *
 * Writes tohost and the hart's EOC register (code 0) as the start-up code's nj_exit does,
 * then runs a countdown inside the first line of a 128-byte aligned block (line X) while
 * the L0 prefetches line X+1 and the L1 prefetches X+2. The WFI is the seventh word of line
 * X: while it waits in execute the fetch stage looks up X+1 (an L0-prefetched line), whose
 * first hit prefetches X+2 into the L0; the L1 holds X+2 as a prefetched line, so that
 * lookup prefetches X+3, and its refill read starts two cycles after the hart's status
 * has turned quiet (sensor_node). A wake (none in the test) would loop back to the WFI. */
#include "nj_kernel_regs.h"

  .section .text.qch, "ax"
  .balign 128
  .globl  qch_fetch_tail
qch_fetch_tail:
  /* Completion first: the stores are answered long before the WFI. */
  la      t0, tohost
  li      t1, 1
  sw      t1, 0(t0)
  li      t0, NJ_CTRL_BASE + NJ_CTRL_EOC
  sw      zero, 0(t0)
  j       qch_line_x

  .balign 32
qch_line_x:
  li      t2, 64          /* word 0 */
1:
  addi    t2, t2, -1      /* word 1 */
  bnez    t2, 1b          /* word 2 */
  nop                     /* word 3 */
  nop                     /* word 4 */
  nop                     /* word 5 */
qch_wfi:
  wfi                     /* word 6 */
  nop                     /* word 7 */
  j       qch_wfi         /* line X+1, word 0 */
  .rept   23
  nop                     /* rest of lines X+1 to X+3 */
  .endr
