/* fft: 256-point radix-2 complex FFT in constant geometry (decimation in frequency), on
 * every hart. Stage s maps buffer x to buffer y:
 *   y[2k] = x[k] + x[k + N/2],  y[2k + 1] = (x[k] - x[k + N/2]) * w[(k >> s) << s]
 * with the N/2 twiddles w[m] = exp(-2 pi i m / N) precomputed by the host (fft_tw). Every
 * stage has the same addressing; the result (after 8 stages, back in fft_buf0) is the DFT
 * in bit-reversed order. Hart h computes the butterflies k = h + H j, j = 0..B-1 (H harts,
 * B = N / 2 / H); a fence (the stage's writes are in memory) and the hardware barrier
 * separate the stages. edge_main runs a stage from three streams under FREP, sensor_node
 * with FP loads and stores (details below). Hart 0 opens and closes the measurement window
 * around the eight stages. */
#include <stdint.h>

#include "data.h"
#include "nj_kernel.h"

#define HARTS NJ_NUM_HARTS
#define B (FFT_N / 2 / HARTS)

nj_elem_t fft_buf1[2 * FFT_N] NJ_RESULT;
volatile uint32_t fft_loop_cycles = 0;

#if NJ_FLEN == 64
#define FMA __builtin_fma
#else
#define FMA __builtin_fmaf
#endif

#if NJ_FLEN == 64
/* edge_main: streams and FREP. Hart h computes the butterflies k = h + H j, j = 0..B-1
 * (H harts): the complex elements x[k] of different harts then sit in different banks
 * (a bank holds every 16th complex element). For one stage:
 *   stream 0 reads x, 4-D: (a or b: stride N/2 elements, re or im, twice: stride 0, j:
 *     stride H elements), so each butterfly pops ar br ai bi ar br ai bi (two pops per
 *     subtraction or addition);
 *   stream 1 reads the twiddles w[(k >> s) << s] with element repeat 1, 3-D: (re or im,
 *     j inside a run of equal twiddle index: stride 0, run), popping wr wr wi wi;
 *   stream 2 writes y[2k], y[2k + 1] (re, im, re, im), 2-D: (element, j: stride 4 H).
 * One butterfly is, in stream order,
 *   dr = ar - br; di = ai - bi; y0r = ar + br; y0i = ai + bi;
 *   t1 = dr * wr; t2 = di * wr; y1r = t1 - di * wi (fnmsub); y1i = dr * wi + t2 (fmadd).
 * The FREP body holds two butterflies (A in ft3..ft6, B in ft7..ft10) interleaved so that
 * every product is used four or more cycles after it issues; each stream still sees its
 * elements in butterfly order. */
/* The twiddle and result jobs of a stage, launched during the previous stage (they wait in
 * the shadow slots; the result job writes nothing before the stage's data arrive). */
static void prelaunch(nj_elem_t *y, uint32_t s, uint32_t h) {
  const uint32_t mask = ~((1u << s) - 1u);
  /* Twiddle index of j: (h + H j) & mask. Below H = 2**3 it steps by H every j; from there
   * it stays for 2**s / H consecutive j and then steps by 2**s. */
  const uint32_t run = (1u << s) > HARTS ? (1u << s) / HARTS : 1u;
  const uint32_t step = (1u << s) > HARTS ? (1u << s) : HARTS;
  nj_scfgw(run - 1, NJ_SCFG_ADDR(1, NJ_SCFG_BOUND(1)));
  nj_scfgw(B / run - 1, NJ_SCFG_ADDR(1, NJ_SCFG_BOUND(2)));
  nj_scfgw(step * 16, NJ_SCFG_ADDR(1, NJ_SCFG_STRIDE(2)));
  nj_stream_read(1, 3, &fft_tw[2 * (h & mask)]);
  nj_stream_write(2, 2, &y[4 * h]);
}

/* The data job (after the barrier: it reads the previous stage's results of every hart)
 * and the stage's FREP loop. */
static void stage(const nj_elem_t *x, uint32_t h) {
  uint32_t n = B / 2 - 1;
  nj_stream_read(0, 4, &x[2 * h]);
  __asm__ volatile(
      NJ_FREP_O_ASM("%[n]", 16, 0, 1)
      "fsub.d ft3, ft0, ft0\n"
      "fsub.d ft4, ft0, ft0\n"
      "fadd.d ft2, ft0, ft0\n"
      "fadd.d ft2, ft0, ft0\n"
      "fmul.d ft5, ft3, ft1\n"
      "fmul.d ft6, ft4, ft1\n"
      "fsub.d ft7, ft0, ft0\n"
      "fsub.d ft8, ft0, ft0\n"
      "fnmsub.d ft2, ft4, ft1, ft5\n"
      "fmadd.d ft2, ft3, ft1, ft6\n"
      "fmul.d ft9, ft7, ft1\n"
      "fmul.d ft10, ft8, ft1\n"
      "fadd.d ft2, ft0, ft0\n"
      "fadd.d ft2, ft0, ft0\n"
      "fnmsub.d ft2, ft8, ft1, ft9\n"
      "fmadd.d ft2, ft7, ft1, ft10\n"
      : [n] "+r"(n)
      :
      : "ft0", "ft1", "ft2", "ft3", "ft4", "ft5", "ft6", "ft7", "ft8", "ft9", "ft10",
        "memory");
}

static void shapes(void) {
  const uint32_t x_bound[4] = {1, 1, 1, B - 1};
  const int32_t x_stride[4] = {FFT_N / 2 * 16, 8, 0, HARTS * 16};
  const uint32_t y_bound[2] = {3, B - 1};
  const int32_t y_stride[2] = {8, HARTS * 32};
  nj_stream_shape(0, 4, x_bound, x_stride, 0);
  nj_scfgw(1, NJ_SCFG_ADDR(1, NJ_SCFG_REPEAT));
  nj_scfgw(1, NJ_SCFG_ADDR(1, NJ_SCFG_BOUND(0)));
  nj_scfgw(8, NJ_SCFG_ADDR(1, NJ_SCFG_STRIDE(0)));
  nj_scfgw(0, NJ_SCFG_ADDR(1, NJ_SCFG_STRIDE(1)));
  nj_stream_shape(2, 2, y_bound, y_stride, 0);
  __asm__ volatile(NJ_SSR_ENABLE_ASM : : : "memory");
}

static void shapes_done(void) { __asm__ volatile(NJ_SSR_DISABLE_ASM : : : "memory"); }
#else
/* sensor_node (two 2-D streams, 4-entry repetition buffer): FP loads and stores, two
 * butterflies per iteration, the complex product as re = fma(dr, wr, -(di * wi)),
 * im = fma(dr, wi, di * wr). */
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

static void __attribute__((optimize("align-loops=32"))) stage(const nj_elem_t *restrict x,
                                                               nj_elem_t *restrict y,
                                                               uint32_t s, uint32_t h) {
  const uint32_t mask = ~((1u << s) - 1u);
#pragma GCC unroll 1
  for (uint32_t k = h; k < FFT_N / 2; k += HARTS) butterfly(x, y, fft_tw, k, mask);
}

static void shapes(void) {}
static void shapes_done(void) {}
#endif

int main(uint32_t hart) {
  uint32_t c0 = 0;
  shapes();
#if NJ_FLEN == 64
  prelaunch(fft_buf1, 0, hart);
#endif
  nj_barrier();
  if (hart == 0) c0 = nj_window_open();
  nj_barrier();
  for (uint32_t s = 0; s < FFT_LOG2N; s++) {
    nj_elem_t *x = (s & 1u) ? fft_buf1 : fft_buf0;
#if NJ_FLEN == 64
    stage(x, hart);
    if (s + 1 < FFT_LOG2N) prelaunch(x, s + 1, hart);
#else
    stage(x, (s & 1u) ? fft_buf0 : fft_buf1, s, hart);
#endif
    nj_fence();
    nj_barrier();
  }
  shapes_done();
  if (hart == 0) fft_loop_cycles = nj_window_close() - c0;
  return 0;
}
