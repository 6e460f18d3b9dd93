/* monte_carlo_pi: pi from random points in the unit quarter circle, on every hart.
 *
 * Hart h runs two 32-bit linear congruential generators (x and y, seeds mc_seed[2h],
 * mc_seed[2h + 1]) on the integer core, converts each value to floating point
 * (fcvt.d.wu at edge_main; at sensor_node the top 24 bits with fcvt.s.wu, exact in FP32),
 * computes x*x + y*y with fmul and fmadd and compares it with the squared range L
 * (flt: the result returns to the integer core through the sync path) and adds the
 * comparison to its count. Two points per iteration; the comparisons of one iteration are
 * added to the count in the next, after its generator steps, so the core does not wait for
 * compare results in flight (the sync path holds two).
 * The counts are reduced with amoadd.w into mc_total; after the barrier hart 0 computes
 * mc_pi = 4 mc_total / (MC_N * harts) in floating point. */
#include <stdint.h>

#include "data.h"
#include "nj_kernel.h"

#define LCG_A 1664525
#define LCG_C 1013904223

volatile uint32_t mc_count[MC_HARTS];
volatile uint32_t mc_total;
volatile nj_elem_t mc_pi;
volatile uint32_t mc_loop_cycles = 0;

#if NJ_FLEN == 64
#define CVT(fd, rs) "fcvt.d.wu " fd ", " rs "\n"
#define COORD(t, s) ""
#define SRC(t, s) s
#define FMUL "fmul.d "
#define FMADD "fmadd.d "
#define FLT "flt.d "
#else
#define CVT(fd, rs) "fcvt.s.wu " fd ", " rs "\n"
#define COORD(t, s) "srli " t ", " s ", 8\n"
#define SRC(t, s) t
#define FMUL "fmul.s "
#define FMADD "fmadd.s "
#define FLT "flt.s "
#endif

/* One point: next x and y (the two multiplications first, so that neither addition waits
 * for its product), converted into fx and fy. */
#define POINT(fx, fy)                                                     \
  "mul %[sx], %[sx], %[a]\n" "mul %[sy], %[sy], %[a]\n"                   \
  "add %[sx], %[sx], %[c]\n" "add %[sy], %[sy], %[c]\n"                   \
  COORD("%[tx]", "%[sx]") COORD("%[ty]", "%[sy]")                         \
  CVT(fx, SRC("%[tx]", "%[sx]")) CVT(fy, SRC("%[ty]", "%[sy]"))

static uint32_t count_points(uint32_t sx, uint32_t sy, uint32_t iters) {
  uint32_t cnt = 0, r0 = 0, r1 = 0, tx, ty;
#if NJ_FLEN == 64
  const double lim = 18446744073709551616.0; /* 2**64 */
  __asm__ volatile("fld fa0, 0(%0)" : : "r"(&lim) : "fa0");
#else
  const float lim = 281474976710656.0f; /* 2**48 */
  __asm__ volatile("flw fa0, 0(%0)" : : "r"(&lim) : "fa0");
#endif
  /* The loop is aligned to a fetch line: at edge_main its 22 instructions stay within the
   * three lines the L0 buffer holds for a loop. */
  __asm__ volatile(
      ".balign 32\n"
      "1:\n"
      POINT("ft3", "ft4") POINT("ft5", "ft6")
      "add %[cnt], %[cnt], %[r0]\n"
      "add %[cnt], %[cnt], %[r1]\n"
      FMUL "ft3, ft3, ft3\n"
      FMUL "ft5, ft5, ft5\n"
      FMADD "ft3, ft4, ft4, ft3\n"
      FMADD "ft5, ft6, ft6, ft5\n"
      FLT "%[r0], ft3, fa0\n"
      FLT "%[r1], ft5, fa0\n"
      "addi %[n], %[n], -1\n"
      "bnez %[n], 1b\n"
      "add %[cnt], %[cnt], %[r0]\n"
      "add %[cnt], %[cnt], %[r1]\n"
      : [cnt] "+r"(cnt), [r0] "+r"(r0), [r1] "+r"(r1), [sx] "+r"(sx), [sy] "+r"(sy),
        [n] "+r"(iters), [tx] "=&r"(tx), [ty] "=&r"(ty)
      : [a] "r"(LCG_A), [c] "r"(LCG_C)
      : "ft3", "ft4", "ft5", "ft6", "fa0", "memory");
  return cnt;
}

int main(uint32_t hart) {
  uint32_t c0 = 0;
  nj_barrier();
  if (hart == 0) c0 = nj_window_open();
  nj_barrier();
  const uint32_t cnt = count_points(mc_seed[2 * hart], mc_seed[2 * hart + 1], MC_N / 2);
  mc_count[hart] = cnt;
  __asm__ volatile("amoadd.w zero, %0, (%1)" : : "r"(cnt), "r"(&mc_total) : "memory");
  nj_barrier();
  if (hart == 0) {
    const uint32_t total = mc_total;
    mc_pi = ((nj_elem_t)4.0 * (nj_elem_t)total) / (nj_elem_t)(MC_N * MC_HARTS);
    mc_loop_cycles = nj_window_close() - c0;
  }
  return 0;
}
