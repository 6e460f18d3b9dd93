/* dot_fp64: one-hart dot product in the requirements' typical sequence.
 *
 * Hart 0 configures stream 0 over x and stream 1 over y (1-D: base, bound N-1, stride one
 * element), enables stream semantics on ft0 and ft1 and issues one frep.o of N repetitions
 * of fmadd.d fa0, ft0, ft1, fa0 with the rd and rs3 fields staggered across four registers
 * (repetition i accumulates into fa(i mod 4)). The core then sleeps in wfi until the FP
 * subsystem's idle interrupt (mie bit 16, mstatus.MIE 0: no trap; an fmv.x.w of fa3 queued
 * behind the loop keeps the core clock, and so mcycle, running), disables the streams
 * and reduces (fa0 + fa1) + (fa2 + fa3). The loop is measured from just before frep to
 * the wake by mcycle (dot_loop_cycles) and by hart 0's FPU-busy counter (dot_fpu_busy,
 * snapshots around the same window). FP64 at edge_main, FP32 at sensor_node (FLEN 32).
 * Other harts return at once. */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"
#include "data.h"

#if NJ_FLEN == 64
typedef double elem_t;
#define FMA0 "fmadd.d fa0, ft0, ft1, fa0\n"
#define FADD(d, a, b) "fadd.d " d ", " a ", " b "\n"
#define FZERO(r) "fcvt.d.w " r ", zero\n"
#define FMOVE "fmv.d %[r], fa0\n"
#else
typedef float elem_t;
#define FMA0 "fmadd.s fa0, ft0, ft1, fa0\n"
#define FADD(d, a, b) "fadd.s " d ", " a ", " b "\n"
#define FZERO(r) "fmv.w.x " r ", zero\n"
#define FMOVE "fmv.s %[r], fa0\n"
#endif

/* Results read by the host (initialized, so they are part of the loaded image). */
volatile elem_t dot_result = 0;
volatile uint32_t dot_loop_cycles = 0;
volatile uint32_t dot_fpu_busy = 0;

int main(uint32_t hart) {
  if (hart != 0) return 0;
  nj_stream_1d(0, (uintptr_t)dot_x, DOT_N, sizeof(elem_t), 0);
  nj_stream_1d(1, (uintptr_t)dot_y, DOT_N, sizeof(elem_t), 0);
  uint32_t reps = DOT_N - 1;
  uint32_t c0, c1, b0, b1;
  elem_t r;
  /* Accumulators zero, and every FP operation done before the first snapshot. */
  __asm__ volatile(FZERO("fa0") FZERO("fa1") FZERO("fa2") FZERO("fa3") "fence\n"
                   : : : "fa0", "fa1", "fa2", "fa3", "memory");
  b0 = nj_fpu_busy(0);
  __asm__ volatile(
      NJ_SSR_ENABLE_ASM
      "csrr %[c0], mcycle\n"
      NJ_FREP_O_ASM("%[n]", 1, NJ_FREP_STAGGER_RD | NJ_FREP_STAGGER_RS3, 4)
      FMA0
      NJ_WFI_FP_IDLE_TIMED_ASM("fa3")
      "csrr %[c1], mcycle\n"
      : [c0] "=&r"(c0), [c1] "=&r"(c1)
      : [n] "r"(reps)
      : "t0", "t1", "ft0", "ft1", "fa0", "fa1", "fa2", "fa3", "memory");
  b1 = nj_fpu_busy(0);
  __asm__ volatile(
      NJ_SSR_DISABLE_ASM
      FADD("fa0", "fa0", "fa1")
      FADD("fa2", "fa2", "fa3")
      FADD("fa0", "fa0", "fa2")
      FMOVE
      : [r] "=f"(r)
      :
      : "fa0", "fa1", "fa2", "fa3", "memory");
  dot_result = r;
  dot_loop_cycles = c1 - c0;
  dot_fpu_busy = b1 - b0;
  res_perf[0] = c1 - c0;
  return 0;
}
