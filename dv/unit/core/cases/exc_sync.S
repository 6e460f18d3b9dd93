/* Synchronous exceptions (compared with Spike, including mcause, mepc and mtval as read
   by the handler): illegal instructions (unknown encodings, malformed custom-1, FP and FP
   CSRs with mstatus.FS off, CSR rules), instruction address misaligned (jal, jalr,
   branch), breakpoint, environment call, load and store/AMO address misaligned, load
   and store/AMO access faults by address, and an instruction access fault from the
   fetch error region. The handler returns to mepc + 4, or to ra after a fetch fault. */
#include "nj_core_tb.h"
  .text
  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  li s0, TCDM_BASE
  li s1, 0x10000
  li s2, TCDM_END
  li s3, PERIPH_BASE
  li s4, 0x55
  /* illegal: unknown and reserved encodings */
  .word 0x00000000
  .word 0xffffffff
  .word 0x0000000b          /* custom-0 */
  .word 0x0000005b          /* custom-2 */
  .word 0x0000007b          /* custom-3 */
  .word 0x00007033          /* OP with funct3 7 funct7 1: remu, legal */
  .word 0x40007033          /* OP funct7 0x20 funct3 7: reserved */
  .word 0x02001013          /* slli with shamt[5] set */
  .word 0x40005013 | (1 << 25)  /* srai with shamt[5] set */
  .word 0x00002063          /* branch funct3 2 */
  .word 0x00003003          /* load funct3 3 (ld in RV64) */
  .word 0x00007003          /* load funct3 7 */
  .word 0x00003023          /* store funct3 3 */
  .word 0x00001067          /* jalr funct3 1 */
  .word 0x1010202f          /* lr.w with rs2 != 0 */
  .word 0x0000302f          /* AMO funct3 3 (64-bit) */
  .word 0xf000202f          /* AMO funct5 0x1e */
  .word 0x10200073          /* sret */
  .word 0x00200073          /* uret */
  .word 0x7b200073          /* dret outside debug mode */
  .word 0x0000100f          /* fence.i with non-zero funct? (legal) */
  .word 0x0000200f          /* MISC-MEM funct3 2 */
  /* malformed custom-1 (0x2b): funct7, rs1 or rd not zero, reserved funct3 */
  .insn r 0x2b, 0, 1, a0, x0, a1      /* scfgr with funct7 != 0 */
  .insn r 0x2b, 0, 0, a0, a2, a1      /* scfgr with rs1 != 0 */
  .insn r 0x2b, 1, 0, a0, a2, a1      /* scfgw with rd != 0 */
  .insn r 0x2b, 1, 2, x0, a2, a1      /* scfgw with funct7 != 0 */
  .insn r 0x2b, 4, 0, x0, x0, x0      /* funct3 4 */
  .insn r 0x2b, 5, 0, a0, a1, a2      /* funct3 5 */
  .insn r 0x2b, 6, 0, x0, x0, x0      /* funct3 6 */
  .insn r 0x2b, 7, 0x7f, x31, x31, x31 /* funct3 7 */
  .insn r 0x2b, 2, 0, a0, a1, x0      /* frep.o with rd != 0 */
  .insn r 0x2b, 3, 0x31, x0, a0, x3   /* frep.i with FS off */
  /* FP instructions and FP CSRs with mstatus.FS off */
  .word 0x02208053          /* fadd.d f0, f1, f2 */
  .word 0x00012007          /* flw f0, 0(sp) */
  .word 0x0000b027          /* fsd f0, 0(ra) */
  .word 0x1a20f043          /* fmadd.d */
  .word 0xa2102553          /* feq.d a0, f0, f1 */
  .word 0xe0000553          /* fmv.x.w a0, f0 */
  csrr a0, 0x003             /* fcsr */
  csrw 0x002, a1             /* frm */
  csrrs a0, 0x001, x0        /* fflags */
  csrr a0, 0x7c0             /* nj_ssr */
  csrw 0x7c1, a0             /* nj_fpstat */
  /* CSR rules: unimplemented addresses, writes to read-only CSRs */
  csrr a0, 0x7c4
  csrr a0, 0x7ff
  csrr a0, 0x7b0             /* dcsr */
  csrw mhartid, a1
  csrrs a0, mvendorid, s4
  csrrwi a0, marchid, 0
  csrrci a0, mimpid, 1
  csrw cycle, a1
  csrrs a0, mhartid, x0      /* legal: read only */
  csrrsi a1, mimpid, 0       /* legal: read only */
  /* instruction address misaligned */
  la t1, mis_target
  jalr ra, 2(t1)
  .insn j 0x6f, ra, . + 6
  li a0, 1
  .insn b 0x63, 0, a0, a0, . + 6
  nop
  li a1, 2
  .insn b 0x63, 1, a0, a1, . + 10
  nop
  nop
  .insn b 0x63, 0, a0, a1, . + 6         /* not taken: no exception */
  .insn b 0x63, 0, a0, a0, . + -6        /* backward (predicted taken), misaligned */
mis_target:
  nop
  /* breakpoint and environment call */
  ebreak
  ecall
  /* load and store misaligned */
  lh a0, 1(s0)
  lhu a0, 3(s0)
  lw a0, 1(s0)
  lw a0, 2(s0)
  lw a0, 3(s0)
  sh s4, 1(s0)
  sw s4, 2(s0)
  sw s4, 3(s0)
  addi t1, s0, 2
  amoadd.w a0, s4, (t1)
  lr.w a0, (t1)
  sc.w a0, s4, (t1)
  lb a0, 3(s0)               /* legal */
  /* access faults by address */
  lw a0, 0(s2)               /* TCDM end */
  sw s4, 0(s2)
  lw a0, -4(s2)              /* legal: last word */
  li t1, TCDM_BASE + 0x7fffc
  lw a0, 0(t1)               /* reserved TCDM window */
  li t1, TCDM_BASE + 0x82000
  lw a0, 0(t1)               /* reserved above the register windows */
  sb s4, 0(t1)
  li t1, TCDM_BASE + 0xffffc
  lhu a0, 0(t1)
  amoswap.w a0, s4, (s2)     /* AMO beyond the TCDM */
  lh a0, 1(s2)               /* misaligned wins over access fault */
  /* instruction access fault: fetch from the error region */
  la ra, after_ifault
  li t1, IMEM_ERR
  jr t1
after_ifault:
  la ra, after_ifault2
  li t1, IMEM_ERR + 0x100
  jalr x0, 0(t1)
after_ifault2:
  /* exception right behind a taken branch and a load */
  lw a1, 0(s0)
  beq x0, x0, 1f
  nop
1: .word 0
  lw a2, 0(s0)
  ecall
  add a3, a1, a2
  PASS

  .align 2
handler:
  csrr t2, mcause
  csrr t3, mepc
  csrr t4, mtval
  li t5, 1
  beq t2, t5, 1f
  addi t3, t3, 4
  csrw mepc, t3
  mret
1: csrw mepc, ra
  mret
