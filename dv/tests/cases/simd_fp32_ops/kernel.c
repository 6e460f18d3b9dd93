/* simd_fp32_ops: every 2xFP32 SIMD instruction at the top level (edge_main).
 *
 * For each operand set of gen.py hart 0 loads a, b, c with fld (and lane 0 of a with flw,
 * a NaN-boxed FP32 scalar), clears fflags, runs one SIMD instruction with the dynamic
 * rounding mode (frm = SIMD_FRM), stores the 64-bit result with fsd and reads fflags.
 * Results and flags are compared with the softfloatpy references: a mismatching result
 * returns 1 + set * NOPS + op, a mismatching flag set 0x1000 + set * NOPS + op. The trace
 * scoreboard compares every FP register write with the model as well. */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"
#include "data.h"

uint64_t got[NV][NOPS] __attribute__((aligned(8)));
uint8_t got_flags[NV][NOPS];

#define RUN(k, INSN)                                                                   \
  do {                                                                                 \
    uint32_t fl;                                                                       \
    __asm__ volatile("fld fa0, 0(%[p])\n"                                              \
                     "fld fa1, 8(%[p])\n"                                              \
                     "fld fa2, 16(%[p])\n"                                             \
                     "flw fa3, 0(%[p])\n"                                              \
                     "fsflags zero\n" INSN                                             \
                     "fsd fa4, 0(%[r])\n"                                              \
                     "frflags %[f]\n"                                                  \
                     : [f] "=r"(fl)                                                    \
                     : [p] "r"(&opnd[i][0]), [r] "r"(&got[i][k])                       \
                     : "fa0", "fa1", "fa2", "fa3", "fa4", "memory");                   \
    got_flags[i][k] = (uint8_t)fl;                                                     \
  } while (0)

int main(uint32_t hart) {
  if (hart != 0) return 0;
#if NJ_FLEN == 64
  __asm__ volatile("fsrm %0" : : "r"(SIMD_FRM));
  for (unsigned i = 0; i < NV; i++) {
    RUN(0, NJ_VFADD_S_ASM("fa4", "fa0", "fa1"));
    RUN(1, NJ_VFSUB_S_ASM("fa4", "fa0", "fa1"));
    RUN(2, NJ_VFMUL_S_ASM("fa4", "fa0", "fa1"));
    RUN(3, NJ_VFDIV_S_ASM("fa4", "fa0", "fa1"));
    RUN(4, NJ_VFSQRT_S_ASM("fa4", "fa0"));
    RUN(5, NJ_VFSGNJ_S_ASM("fa4", "fa0", "fa1"));
    RUN(6, NJ_VFSGNJN_S_ASM("fa4", "fa0", "fa1"));
    RUN(7, NJ_VFSGNJX_S_ASM("fa4", "fa0", "fa1"));
    RUN(8, NJ_VFMIN_S_ASM("fa4", "fa0", "fa1"));
    RUN(9, NJ_VFMAX_S_ASM("fa4", "fa0", "fa1"));
    RUN(10, NJ_VFMADD_S_ASM("fa4", "fa0", "fa1", "fa2"));
    RUN(11, NJ_VFMSUB_S_ASM("fa4", "fa0", "fa1", "fa2"));
    RUN(12, NJ_VFNMSUB_S_ASM("fa4", "fa0", "fa1", "fa2"));
    RUN(13, NJ_VFNMADD_S_ASM("fa4", "fa0", "fa1", "fa2"));
    RUN(14, NJ_VFCPKA_S_S_ASM("fa4", "fa3", "fa1"));
    RUN(15, NJ_VFSUM_S_ASM("fa4", "fa0"));
  }
  __asm__ volatile("fsrm zero");
  for (unsigned i = 0; i < NV; i++) {
    for (unsigned k = 0; k < NOPS; k++) {
      if (got[i][k] != exp_res[i][k]) return (int)(1 + i * NOPS + k);
      if (got_flags[i][k] != exp_flags[i][k]) return (int)(0x1000 + i * NOPS + k);
    }
  }
#endif
  return 0;
}
