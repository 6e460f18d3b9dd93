/* relu: y = max(x, 0) on hart 0 through two streams and one FREP loop.
 *
 * Stream 0 reads x, stream 1 writes y; frep.o repeats fmax ft1, ft0, fa0 RELU_N times with
 * fa0 = +0 (FP64 fmax.d at edge_main, FP32 fmax.s at sensor_node). The measured window runs
 * from before stream semantics are enabled to after the fence that waits for the last
 * stream write (relu_loop_cycles). Other harts return at once. */
#include <stdint.h>

#include "data.h"
#include "nj_kernel.h"

#if NJ_FLEN == 64
#define RELU_BODY "fmax.d ft1, ft0, fa0\n"
#define RELU_ZERO "fcvt.d.w fa0, zero\n"
typedef uint64_t relu_word_t;
#else
#define RELU_BODY "fmax.s ft1, ft0, fa0\n"
#define RELU_ZERO "fmv.w.x fa0, zero\n"
typedef uint32_t relu_word_t;
#endif

relu_word_t relu_y[RELU_N] NJ_RESULT;
volatile uint32_t relu_loop_cycles = 0;

int main(uint32_t hart) {
  if (hart != 0) return 0;
  uint32_t n = RELU_N - 1;
  uint32_t c0, c1;
  nj_stream_shape_1d(0, RELU_N, NJ_ESIZE, 0);
  nj_stream_read(0, 1, relu_x);
  nj_stream_shape_1d(1, RELU_N, NJ_ESIZE, 0);
  nj_stream_write(1, 1, relu_y);
  __asm__ volatile(RELU_ZERO : : : "fa0");
  c0 = nj_window_open();
  __asm__ volatile(
      NJ_SSR_ENABLE_ASM
      NJ_FREP_O_ASM("%[n]", 1, 0, 1)
      RELU_BODY
      NJ_SSR_DISABLE_ASM
      "fence\n"
      : [n] "+r"(n)
      :
      : "ft0", "ft1", "fa0", "memory");
  c1 = nj_window_close();
  relu_loop_cycles = c1 - c0;
  return 0;
}
