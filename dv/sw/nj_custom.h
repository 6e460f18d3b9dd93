/* Custom-1 instructions of the cluster (ISA chapter) as .insn macros for
 * riscv64-unknown-elf-gcc -march=rv32imafd, and the stream register indices.
 *
 * C:         nj_scfgw(value, NJ_SCFG_ADDR(stream, reg)); v = nj_scfgr(addr);
 *            NJ_FREP_O_ASM("%[n]", body_len, stagger_mask, stagger_count) inside an asm
 *            statement, followed by the body in the same statement.
 * Assembly:  NJ_SCFGW rs1, rs2 / NJ_SCFGR rd, rs2 / NJ_FREP_O rs1, blen, smsk, scnt.
 * 2xFP32 SIMD (FLEN 64 only; custom-2 and custom-3, dynamic rounding mode):
 *   assembly NJ_VFMADD_S rd, rs1, rs2, rs3 ... NJ_VFSUM_S rd, rs1;
 *   C strings NJ_VFMADD_S_ASM("fa0", "ft0", "ft1", "fa0") ... inside an asm statement.
 */
#ifndef NJ_CUSTOM_H
#define NJ_CUSTOM_H

#include "nj_kernel_regs.h"

/* Stream unit register indices (reg_idx). */
#define NJ_SCFG_STATUS 0
#define NJ_SCFG_REPEAT 1
#define NJ_SCFG_BOUND(d) (2 + (d))
#define NJ_SCFG_STRIDE(d) (6 + (d))
#define NJ_SCFG_IDX_CFG 10
#define NJ_SCFG_DATA_BASE 11
#define NJ_SCFG_RPTR(d) (24 + (d))
#define NJ_SCFG_WPTR(d) (28 + (d))

#define NJ_SCFG_STATUS_BUSY 0x1
#define NJ_SCFG_STATUS_SHADOW_FULL 0x2
#define NJ_SCFG_STATUS_DONE 0x4
#define NJ_SCFG_STATUS_ERROR 0x8

/* idx_cfg (register 10): index size, shift and the indirect-mode bit. A launch (rptr[d] or
 * wptr[d], d = 0 or 1) while INDIRECT is set starts an indirect job: the launch value is
 * the byte base of the index array, bound and stride walk it, and element k is at
 * data_base + (index[k] << SHIFT). */
#define NJ_IDX_SIZE_8 0
#define NJ_IDX_SIZE_16 1
#define NJ_IDX_SIZE_32 2
#define NJ_IDX_CFG_SHIFT(s) (((s) & 0x7) << 4)
#define NJ_IDX_CFG_INDIRECT 0x100
#define NJ_IDX_CFG(size, shift) (NJ_IDX_CFG_INDIRECT | NJ_IDX_CFG_SHIFT(shift) | ((size) & 0x3))

/* Configuration address in rs2: [4:0] register index, [6:5] stream unit. */
#define NJ_SCFG_ADDR(stream, reg) ((((stream) & 0x3) << 5) | ((reg) & 0x1f))

/* frep funct7: stagger count minus 1 in [6:4], stagger mask in [3:0] (bit 0 rd, 1 rs1,
 * 2 rs2, 3 rs3). */
#define NJ_FREP_STAGGER_RD 0x1
#define NJ_FREP_STAGGER_RS1 0x2
#define NJ_FREP_STAGGER_RS2 0x4
#define NJ_FREP_STAGGER_RS3 0x8
#define NJ_FREP_FUNCT7(smsk, scnt) (((((scnt) - 1) & 0x7) << 4) | ((smsk) & 0xf))

/* The frep fields [31:20] (funct7 and blen) written as the signed 12-bit immediate of an
 * I-type .insn, since the R-type form would need blen spelled as a register name. */
#define NJ_FREP_IMM(blen, smsk, scnt) \
  ((((NJ_FREP_FUNCT7(smsk, scnt) << 5) | (((blen) - 1) & 0x1f)) ^ 0x800) - 0x800)

/* 2xFP32 SIMD encodings (ISA chapter): custom-2 op field [26:25], custom-3 funct7. */
#define NJ_OPC_SIMD_FMA 0x5b
#define NJ_OPC_SIMD 0x7b
#define NJ_SIMD_FMADD 0
#define NJ_SIMD_FMSUB 1
#define NJ_SIMD_FNMSUB 2
#define NJ_SIMD_FNMADD 3
#define NJ_SIMD_ADD 0x00
#define NJ_SIMD_SUB 0x04
#define NJ_SIMD_MUL 0x08
#define NJ_SIMD_DIV 0x0c
#define NJ_SIMD_SGNJ 0x10
#define NJ_SIMD_MINMAX 0x14
#define NJ_SIMD_SQRT 0x2c
#define NJ_SIMD_PACK 0x30
#define NJ_SIMD_SUM 0x34

#ifdef __ASSEMBLER__

  /* Fused multiply-add forms, rm dynamic. */
  .macro NJ_VFMADD_S rd, rs1, rs2, rs3
  .insn r4 0x5b, 7, 0, \rd, \rs1, \rs2, \rs3
  .endm
  .macro NJ_VFMSUB_S rd, rs1, rs2, rs3
  .insn r4 0x5b, 7, 1, \rd, \rs1, \rs2, \rs3
  .endm
  .macro NJ_VFNMSUB_S rd, rs1, rs2, rs3
  .insn r4 0x5b, 7, 2, \rd, \rs1, \rs2, \rs3
  .endm
  .macro NJ_VFNMADD_S rd, rs1, rs2, rs3
  .insn r4 0x5b, 7, 3, \rd, \rs1, \rs2, \rs3
  .endm
  .macro NJ_VFADD_S rd, rs1, rs2
  .insn r 0x7b, 7, 0x00, \rd, \rs1, \rs2
  .endm
  .macro NJ_VFSUB_S rd, rs1, rs2
  .insn r 0x7b, 7, 0x04, \rd, \rs1, \rs2
  .endm
  .macro NJ_VFMUL_S rd, rs1, rs2
  .insn r 0x7b, 7, 0x08, \rd, \rs1, \rs2
  .endm
  .macro NJ_VFDIV_S rd, rs1, rs2
  .insn r 0x7b, 7, 0x0c, \rd, \rs1, \rs2
  .endm
  .macro NJ_VFSQRT_S rd, rs1
  .insn r 0x7b, 7, 0x2c, \rd, \rs1, f0
  .endm
  .macro NJ_VFSGNJ_S rd, rs1, rs2
  .insn r 0x7b, 0, 0x10, \rd, \rs1, \rs2
  .endm
  .macro NJ_VFSGNJN_S rd, rs1, rs2
  .insn r 0x7b, 1, 0x10, \rd, \rs1, \rs2
  .endm
  .macro NJ_VFSGNJX_S rd, rs1, rs2
  .insn r 0x7b, 2, 0x10, \rd, \rs1, \rs2
  .endm
  .macro NJ_VFMIN_S rd, rs1, rs2
  .insn r 0x7b, 0, 0x14, \rd, \rs1, \rs2
  .endm
  .macro NJ_VFMAX_S rd, rs1, rs2
  .insn r 0x7b, 1, 0x14, \rd, \rs1, \rs2
  .endm
  /* Pack: lane 0 = rs1 (FP32 scalar), lane 1 = rs2. */
  .macro NJ_VFCPKA_S_S rd, rs1, rs2
  .insn r 0x7b, 0, 0x30, \rd, \rs1, \rs2
  .endm
  /* Horizontal sum: FP32 rd = rs1 lane 0 + rs1 lane 1 (NaN-boxed). */
  .macro NJ_VFSUM_S rd, rs1
  .insn r 0x7b, 7, 0x34, \rd, \rs1, f0
  .endm

  .macro NJ_SCFGW rs1, rs2
  .insn r 0x2b, 1, 0, x0, \rs1, \rs2
  .endm

  .macro NJ_SCFGR rd, rs2
  .insn r 0x2b, 0, 0, \rd, x0, \rs2
  .endm

  /* Outer repetition of the next blen instructions, rs1 + 1 times. blen is the number of
   * body instructions (1 to the repetition buffer size), scnt the stagger count (1 to 8). */
  .macro NJ_FREP_O rs1, blen, smsk, scnt
  .insn i 0x2b, 2, x0, \rs1, NJ_FREP_IMM(\blen, \smsk, \scnt)
  .endm

  .macro NJ_FREP_I rs1, blen, smsk, scnt
  .insn i 0x2b, 3, x0, \rs1, NJ_FREP_IMM(\blen, \smsk, \scnt)
  .endm

#else

#include <stdint.h>

static inline void nj_scfgw(uint32_t value, uint32_t addr) {
  __asm__ volatile(".insn r 0x2b, 1, 0, x0, %0, %1" : : "r"(value), "r"(addr) : "memory");
}

static inline uint32_t nj_scfgr(uint32_t addr) {
  uint32_t value;
  __asm__ volatile(".insn r 0x2b, 0, 0, %0, x0, %1" : "=r"(value) : "r"(addr) : "memory");
  return value;
}

/* Indirect mode for the next launches of stream s: idx_cfg = NJ_IDX_CFG(size, shift) and
 * the data array's base; nj_stream_affine(s) makes the next launches affine again. Jobs copy
 * both registers at their launch. */
static inline void nj_stream_indirect(unsigned s, uint32_t idx_cfg, uintptr_t data_base) {
  nj_scfgw((uint32_t)data_base, NJ_SCFG_ADDR(s, NJ_SCFG_DATA_BASE));
  nj_scfgw(idx_cfg, NJ_SCFG_ADDR(s, NJ_SCFG_IDX_CFG));
}

static inline void nj_stream_affine(unsigned s) { nj_scfgw(0, NJ_SCFG_ADDR(s, NJ_SCFG_IDX_CFG)); }

/* Stream semantics on ft0 .. ft<NumStreams-1> (CSR nj_ssr). The compiler must not keep
 * values in those registers while streams are enabled: enable, use and disable streams
 * inside one asm statement that lists them as clobbered, or write the loop in assembly. */
#define NJ_SSR_ENABLE_ASM "csrsi 0x7c0, 1\n"
#define NJ_SSR_DISABLE_ASM "csrci 0x7c0, 1\n"

/* frep as a string for use inside an asm statement; count is an asm operand name such as
 * "%[n]", blen the number of body instructions as a literal. */
#define NJ_STR2(x) #x
#define NJ_STR(x) NJ_STR2(x)
#define NJ_FREP_O_ASM(count, blen, smsk, scnt) \
  ".insn i 0x2b, 2, x0, " count ", " NJ_STR(NJ_FREP_IMM(blen, smsk, scnt)) "\n"
#define NJ_FREP_I_ASM(count, blen, smsk, scnt) \
  ".insn i 0x2b, 3, x0, " count ", " NJ_STR(NJ_FREP_IMM(blen, smsk, scnt)) "\n"

/* 2xFP32 SIMD as strings for asm statements; operands are FP register names as strings
 * ("fa0") or asm operand names ("%[acc]"). Rounding mode dynamic (frm). */
#define NJ_VFMA_ASM(op, rd, rs1, rs2, rs3) \
  ".insn r4 0x5b, 7, " NJ_STR(op) ", " rd ", " rs1 ", " rs2 ", " rs3 "\n"
#define NJ_VFMADD_S_ASM(rd, rs1, rs2, rs3) NJ_VFMA_ASM(0, rd, rs1, rs2, rs3)
#define NJ_VFMSUB_S_ASM(rd, rs1, rs2, rs3) NJ_VFMA_ASM(1, rd, rs1, rs2, rs3)
#define NJ_VFNMSUB_S_ASM(rd, rs1, rs2, rs3) NJ_VFMA_ASM(2, rd, rs1, rs2, rs3)
#define NJ_VFNMADD_S_ASM(rd, rs1, rs2, rs3) NJ_VFMA_ASM(3, rd, rs1, rs2, rs3)
#define NJ_VOP_ASM(f3, f7, rd, rs1, rs2) \
  ".insn r 0x7b, " NJ_STR(f3) ", " NJ_STR(f7) ", " rd ", " rs1 ", " rs2 "\n"
#define NJ_VFADD_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(7, 0x00, rd, rs1, rs2)
#define NJ_VFSUB_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(7, 0x04, rd, rs1, rs2)
#define NJ_VFMUL_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(7, 0x08, rd, rs1, rs2)
#define NJ_VFDIV_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(7, 0x0c, rd, rs1, rs2)
#define NJ_VFSQRT_S_ASM(rd, rs1) NJ_VOP_ASM(7, 0x2c, rd, rs1, "f0")
#define NJ_VFSGNJ_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(0, 0x10, rd, rs1, rs2)
#define NJ_VFSGNJN_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(1, 0x10, rd, rs1, rs2)
#define NJ_VFSGNJX_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(2, 0x10, rd, rs1, rs2)
#define NJ_VFMIN_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(0, 0x14, rd, rs1, rs2)
#define NJ_VFMAX_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(1, 0x14, rd, rs1, rs2)
#define NJ_VFCPKA_S_S_ASM(rd, rs1, rs2) NJ_VOP_ASM(0, 0x30, rd, rs1, rs2)
#define NJ_VFSUM_S_ASM(rd, rs1) NJ_VOP_ASM(7, 0x34, rd, rs1, "f0")

static inline uint32_t nj_read_mcycle(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, mcycle" : "=r"(value));
  return value;
}

static inline void nj_write_eoc(uint32_t hart, uint32_t code) {
  *(volatile uint32_t *)(NJ_CTRL_BASE + NJ_CTRL_EOC + 4 * hart) = code;
}

#endif

#endif
