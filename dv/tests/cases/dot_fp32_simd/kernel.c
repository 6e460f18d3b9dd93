/* dot_fp32_simd: one-hart FP32 dot product with 2xFP32 SIMD (edge_main).
 *
 * Streams 0 and 1 read x and y as 64-bit words (two FP32 elements each, stride 8 bytes).
 * One frep.o of N/2 repetitions of vfmadd.s fa0, ft0, ft1, fa0 with rd and rs3 staggered
 * over four registers; the core sleeps in wfi until the FP subsystem is idle. Reduction:
 * vfadd.s lane-wise, then vfsum.s (lane 0 + lane 1). Checks: the result's bits against the
 * softfloatpy reference (check 1) and its value against NumPy within the generator's bound
 * (check 2). Figures: loop cycles (mcycle, frep to wake), FPU-busy cycles over the window,
 * flops per cycle = 4 per vfmadd.s (two lanes, multiply and add). */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"
#include "data.h"

volatile uint32_t dot_result = 0;

int main(uint32_t hart) {
  if (hart != 0) return 0;
#if NJ_FLEN == 64
  const uint32_t words = DOT_N / 2;
  nj_stream_1d(0, (uintptr_t)dot_x, words, 8, 0);
  nj_stream_1d(1, (uintptr_t)dot_y, words, 8, 0);
  uint32_t reps = words - 1;
  uint32_t c0, c1, b0, b1, bits;
  __asm__ volatile("fcvt.d.w fa0, zero\nfcvt.d.w fa1, zero\nfcvt.d.w fa2, zero\n"
                   "fcvt.d.w fa3, zero\nfence\n"
                   : : : "fa0", "fa1", "fa2", "fa3", "memory");
  b0 = nj_fpu_busy(0);
  __asm__ volatile(
      NJ_SSR_ENABLE_ASM
      "csrr %[c0], mcycle\n"
      NJ_FREP_O_ASM("%[n]", 1, NJ_FREP_STAGGER_RD | NJ_FREP_STAGGER_RS3, 4)
      NJ_VFMADD_S_ASM("fa0", "ft0", "ft1", "fa0")
      NJ_WFI_FP_IDLE_TIMED_ASM("fa3")
      "csrr %[c1], mcycle\n"
      : [c0] "=&r"(c0), [c1] "=&r"(c1)
      : [n] "r"(reps)
      : "t0", "t1", "ft0", "ft1", "fa0", "fa1", "fa2", "fa3", "memory");
  b1 = nj_fpu_busy(0);
  __asm__ volatile(
      NJ_SSR_DISABLE_ASM
      NJ_VFADD_S_ASM("fa0", "fa0", "fa1")
      NJ_VFADD_S_ASM("fa2", "fa2", "fa3")
      NJ_VFADD_S_ASM("fa0", "fa0", "fa2")
      NJ_VFSUM_S_ASM("fa0", "fa0")
      "fmv.x.w %[b], fa0\n"
      : [b] "=r"(bits)
      :
      : "fa0", "fa1", "fa2", "fa3", "memory");
  dot_result = bits;
  res_perf[0] = c1 - c0;
  res_perf[1] = b1 - b0;
  res_perf[2] = 4 * words;
  if (bits != DOT_FUSED_BITS) return 1;
  union {
    uint32_t u;
    float f;
  } v = {bits};
  double d = (double)v.f - dot_numpy;
  if (d < 0) d = -d;
  if (!(d <= dot_tol)) return 2;
#endif
  return 0;
}
