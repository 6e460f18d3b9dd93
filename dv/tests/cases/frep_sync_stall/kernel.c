/* frep_sync_stall: FP compare, move and convert results needed by the integer core while
 * the repetition buffer replays.
 *
 * fa0 = 0, fa1 = 1, fa2 = REPS. One frep.o of REPS repetitions of fadd fa0, fa0, fa1 (a
 * dependent chain: about four cycles per repetition). While it replays the core runs an
 * integer loop (INT_ITERS iterations, checked: the core is not held by the loop), then
 * issues feq t1, fa0, fa2, fcvt.w t2, fa0 and fmv.x.w t3, fa0 and consumes t1. These
 * queue behind the loop in program order, so they must see the final fa0 = REPS (checks
 * 2, 3, 4); a compare issued before the frep sees fa0 = 0 (check 1). Figures: the stall of
 * the consumer of t1 (mcycle after the feq to mcycle after its consumer), and the same
 * compare-to-use latency with the FP subsystem idle. */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"

#define REPS 200
#define INT_ITERS 40

#if NJ_FLEN == 64
#define SFX ".d"
#define CVT_TO_FP "fcvt.d.w"
#else
#define SFX ".s"
#define CVT_TO_FP "fcvt.s.w"
#endif

int main(uint32_t hart) {
  uint32_t early, eq, conv, mv, c0, c1, i0, i1, idle, k;
  if (hart != 0) return 0;
  const uint32_t n = REPS - 1;
  const uint32_t reps = REPS;
  /* Idle compare-to-use latency. */
  __asm__ volatile(CVT_TO_FP " fa0, zero\n"
                   "li t0, 1\n" CVT_TO_FP " fa1, t0\n" CVT_TO_FP " fa2, %[r]\n"
                   "fence\n"
                   "csrr %[c0], mcycle\n"
                   "feq" SFX " %[e], fa0, fa0\n"
                   "add %[e], %[e], zero\n"
                   "csrr %[c1], mcycle\n"
                   : [e] "=&r"(eq), [c0] "=&r"(c0), [c1] "=&r"(c1)
                   : [r] "r"(reps)
                   : "t0", "fa0", "fa1", "fa2", "memory");
  idle = c1 - c0;
  if (eq != 1) return 5;
  __asm__ volatile(
      "flt" SFX " %[early], fa1, fa0\n"
      NJ_FREP_O_ASM("%[n]", 1, 0, 1)
      "fadd" SFX " fa0, fa0, fa1\n"
      "csrr %[i0], mcycle\n"
      "li %[k], 0\n"
      "1: addi %[k], %[k], 1\n"
      "li t0, " NJ_STR(INT_ITERS) "\n"
      "bne %[k], t0, 1b\n"
      "csrr %[i1], mcycle\n"
      "feq" SFX " %[eq], fa0, fa2\n"
      "csrr %[c0], mcycle\n"
      "add %[eq], %[eq], zero\n"
      "csrr %[c1], mcycle\n"
      "fcvt.w" SFX " %[conv], fa0, rtz\n"
      "fmv.x.w %[mv], fa0\n"
      : [early] "=&r"(early), [eq] "=&r"(eq), [conv] "=&r"(conv), [mv] "=&r"(mv),
        [c0] "=&r"(c0), [c1] "=&r"(c1), [i0] "=&r"(i0), [i1] "=&r"(i1), [k] "=&r"(k)
      : [n] "r"(n)
      : "t0", "fa0", "memory");
  res_perf[0] = c1 - c0;
  res_perf[1] = idle;
  res_perf[2] = i1 - i0;
  if (early != 0) return 1;
  if (eq != 1) return 2;
  if (conv != REPS) return 3;
#if NJ_FLEN == 64
  /* fmv.x.w moves the low 32 bits of the FP64 value REPS. */
  union {
    double d;
    uint32_t w[2];
  } u = {(double)REPS};
  if (mv != u.w[0]) return 4;
#else
  union {
    float f;
    uint32_t w;
  } u = {(float)REPS};
  if (mv != u.w) return 4;
#endif
  if (k != INT_ITERS) return 6;
  return 0;
}
