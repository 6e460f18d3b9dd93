/* fft: 256-point radix-2 complex FFT in constant geometry (decimation in frequency), on
 * every hart. Stage s maps buffer x to buffer y:
 *   y[2k] = x[k] + x[k + N/2],  y[2k + 1] = (x[k] - x[k + N/2]) * w[(k >> s) << s]
 * with the N/2 twiddles w[m] = exp(-2 pi i m / N) precomputed by the host (fft_tw). Every
 * stage has the same addressing; the result (after 8 stages, back in fft_buf0) is the DFT
 * in bit-reversed order. Hart h computes the butterflies k of [h B, (h + 1) B),
 * B = N / 2 / harts, with FP loads and stores (the twiddle index depends on the stage, and
 * each butterfly reads six and writes four values), two butterflies per iteration; a fence
 * and the hardware barrier separate the stages. The complex product is
 *   re = fma(dr, wr, -(di * wi)),  im = fma(dr, wi, di * wr).
 * Hart 0 opens and closes the measurement window around the eight stages. */
#include <stdint.h>

#include "data.h"
#include "nj_kernel.h"

#define B (FFT_N / 2 / NJ_NUM_HARTS)

nj_elem_t fft_buf1[2 * FFT_N] __attribute__((aligned(8)));
volatile uint32_t fft_loop_cycles = 0;

#if NJ_FLEN == 64
#define FMA __builtin_fma
#else
#define FMA __builtin_fmaf
#endif

static inline void butterfly(const nj_elem_t *restrict x, nj_elem_t *restrict y,
                             const nj_elem_t *restrict tw, uint32_t k, uint32_t mask) {
  const nj_elem_t *a = &x[2 * k];
  const nj_elem_t *b = &x[2 * (k + FFT_N / 2)];
  const nj_elem_t *w = &tw[2 * (k & mask)];
  const nj_elem_t dr = a[0] - b[0];
  const nj_elem_t di = a[1] - b[1];
  y[4 * k + 0] = a[0] + b[0];
  y[4 * k + 1] = a[1] + b[1];
  y[4 * k + 2] = FMA(dr, w[0], -(di * w[1]));
  y[4 * k + 3] = FMA(dr, w[1], di * w[0]);
}

static void stage(const nj_elem_t *restrict x, nj_elem_t *restrict y, uint32_t s,
                  uint32_t k0) {
  const uint32_t mask = ~((1u << s) - 1u);
  for (uint32_t k = k0; k < k0 + B; k += 2) {
    butterfly(x, y, fft_tw, k, mask);
    butterfly(x, y, fft_tw, k + 1, mask);
  }
}

int main(uint32_t hart) {
  uint32_t c0 = 0;
  nj_barrier();
  if (hart == 0) c0 = nj_window_open();
  nj_barrier();
  for (uint32_t s = 0; s < FFT_LOG2N; s++) {
    if (s & 1u) {
      stage(fft_buf1, fft_buf0, s, hart * B);
    } else {
      stage(fft_buf0, fft_buf1, s, hart * B);
    }
    nj_fence();
    nj_barrier();
  }
  if (hart == 0) fft_loop_cycles = nj_window_close() - c0;
  return 0;
}
