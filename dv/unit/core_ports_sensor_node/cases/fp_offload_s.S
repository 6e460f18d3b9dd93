/* bench: no-spike. Offload at FLEN 32 (sensor_node), from the core and custom chapters,
   against the bench's FP subsystem model (credits; a sync result is instr + op_a): the
   core bench's fp_offload program with single-precision instructions. FP instructions and
   FP CSR accesses with mstatus.FS on are offloaded in program order (the bench compares
   every offload with the committed FP instructions), integer results come back through
   the sync path into the scoreboard, op_a carries rs1 or the CSR write operand, FS becomes
   Dirty, the rounding-mode check uses the core's copy of frm (static 5 and 6, dynamic
   with frm 5..7 are illegal), a double-precision instruction is illegal (the decoder
   accepts D only at FLEN 64), stream configuration reads and writes reach the stream
   port (streams 0 and 1; streams 2 and 3 complete in the core, reading 0), and more
   offloads than credits wait for credits. */
#include "nj_core_tb.h"
  .option arch, +f
  .text
  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  li s1, 0
  li t0, 0x2000
  csrw mstatus, t0
  li s0, 0x1234
  li s2, TCDM_BASE + 0x800
  fadd.s f1, f2, f3
i_fmv:
  fmv.x.w a0, f1
  addi a0, a0, 0
i_feq:
  feq.s a1, f1, f2
  addi a5, a1, 1
i_csr:
  csrrw a2, fcsr, s0
i_frm:
  csrrwi a3, frm, 3
i_cvt:
  fcvt.w.s a4, f1, rtz
  fmv.w.x f5, s0
  flw f6, 8(s2)
  fsw f6, 16(s2)
  fmadd.s f7, f1, f2, f3
  /* results: instr + op_a */
  la t0, i_fmv
  lw t1, 0(t0)
  bne a0, t1, fail_sync
  la t0, i_feq
  lw t1, 0(t0)
  bne a1, t1, fail_sync
  addi t1, t1, 1
  bne a5, t1, fail_sync
  la t0, i_csr
  lw t1, 0(t0)
  add t1, t1, s0
  bne a2, t1, fail_sync
  la t0, i_frm
  lw t1, 0(t0)
  addi t1, t1, 3
  bne a3, t1, fail_sync
  la t0, i_cvt
  lw t1, 0(t0)
  bne a4, t1, fail_sync
  /* FS is Dirty, SD set */
  csrr t0, mstatus
  li t1, 0x80006000
  and t0, t0, t1
  CHECK(t0, 0x80006000, 2)
  /* rounding-mode check with the frm copy (frm = 3 now) */
  li s1, 0
  fadd.s f1, f2, f3, dyn
  .word 0x0020d0d3          /* fadd.s f1, f1, f2, rm 5 */
  .word 0x0020e0d3          /* fadd.s f1, f1, f2, rm 6 */
  CHECK(s1, 2, 3)
  csrwi frm, 5
  fadd.s f1, f2, f3, dyn
  fadd.s f1, f2, f3, rne
  CHECK(s1, 3, 4)
  li t0, 0xe0
  csrw fcsr, t0             /* frm = 7 */
  fadd.s f1, f2, f3, dyn
  CHECK(s1, 4, 5)
  csrrci x0, fcsr, 0x0      /* no write */
  csrwi frm, 0
  fadd.s f1, f2, f3, dyn
  CHECK(s1, 4, 6)
  .word 0x023100d3          /* fadd.d f1, f2, f3, rne: illegal at FLEN 32 */
  CHECK(s1, 5, 10)
  /* many offloads in a row: credits */
  .rept 20
  fadd.s f1, f2, f3
  .endr
  .rept 10
  feq.s a0, f1, f2
  .endr
  add a1, a0, a0
  /* stream configuration port */
  li t0, 0x02               /* stream 0, bound[0] */
  li t1, 0xabcd
  .insn r 0x2b, 1, 0, x0, t1, t0
  .insn r 0x2b, 0, 0, a0, x0, t0
  CHECK(a0, 0xabcd, 7)
  li t0, 0x25               /* stream 1, register 5 */
  li t1, 77
  .insn r 0x2b, 1, 0, x0, t1, t0
  .insn r 0x2b, 0, 0, a0, x0, t0
  addi a0, a0, 1
  CHECK(a0, 78, 8)
  li t0, 0x42               /* stream 2: not in the configuration, completes in the core */
  .insn r 0x2b, 1, 0, x0, t1, t0
  .insn r 0x2b, 0, 0, a0, x0, t0
  CHECK(a0, 0, 11)
  li t0, 0x62               /* stream 3: likewise */
  .insn r 0x2b, 1, 0, x0, t1, t0
  .insn r 0x2b, 0, 0, a0, x0, t0
  CHECK(a0, 0, 9)
  fence
  /* wfi with FP work in flight: the core sleeps with its clock gated while the FP
     subsystem model returns the credits (pulses the core does not see); the FP-idle
     level (mip bit 16) wakes it; then offloads must find their credits again (the
     core's idle resynchronization) and a fence must complete */
  li t0, 0x10000
  csrw mie, t0
  BENCH_WR(BENCH_FPIDLE_IRQ, 1)
  .rept 8
  fadd.s f1, f2, f3
  .endr
  wfi
  BENCH_WR(BENCH_FPIDLE_IRQ, 0)
  csrw mie, x0
  .rept 24
  fadd.s f1, f2, f3
  .endr
i_feq2:
  feq.s a0, f1, f2
  fence
  la t0, i_feq2
  lw t1, 0(t0)
  bne a0, t1, fail_sync
  PASS
fail_sync:
  FAIL(1)

  .align 2
handler:
  csrr t5, mcause
  li t6, 2
  bne t5, t6, 5f
  addi s1, s1, 1
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret
5: FAIL(20)
