/* gemm: T = A B, then C = A2 T, 32x32 FP matrices, on every hart.
 *
 * Hart h computes rows [h R, (h + 1) R) of each product, R = GEMM_N / NJ_NUM_HARTS. For one
 * row i and a block of U = 8 columns j0..j0+7 the FP subsystem runs
 *   acc[u]  = A[i][0] * B[0][j0+u]              frep.o,  8 reps, fmul   (rd staggered)
 *   acc[u] += A[i][k] * B[k][j0+u], k = 1..K-2  frep.o, 240 reps, fmadd (rd, rs3 staggered)
 *   out     = A[i][K-1] * B[K-1][j0+u] + acc[u] frep.o,  8 reps, fmadd (rs3 staggered)
 * with the accumulators in fa0..fa7 (stagger count 8, so a dependent fmadd issues eight
 * operations after its producer, more than the FMA's four stages). Stream 0 delivers A[i][k]
 * with element repeat 7 (each element read once and used for the eight columns), stream 1
 * delivers B[k][j0+u] in the order u, k.
 *
 * edge_main: per phase and stream two jobs (the column blocks from the hart's own first
 * block to the last, then the rest): stream 0 3-D (k, row, block), stream 1 4-D (u, k,
 * row, block), and the last fmadd writes the result through the write stream on ft2 (3-D:
 * u, row, block). sensor_node (2-D streams, two units): one
 * stream 0 job per row, one stream 1 job per block, the last repetition loop writes the
 * accumulators, and eight fsw store them.
 *
 * Phases: the harts meet at the hardware barrier before phase 1 (hart 0 opens the
 * measurement window first), between the phases (after a fence, so every hart's rows of T
 * are in memory before any hart streams T) and after phase 2 (hart 0 closes the window). */
#include <stdint.h>

#include "data.h"
#include "nj_kernel.h"

#define N GEMM_N
#define U 8
#define NB (N / U)
#define R (N / NJ_NUM_HARTS)

nj_elem_t gemm_t[N * N] __attribute__((aligned(8)));
nj_elem_t gemm_c[N * N] __attribute__((aligned(8)));
volatile uint32_t gemm_loop_cycles = 0;

#define STAGGER_RD NJ_FREP_STAGGER_RD
#define STAGGER_RD_RS3 (NJ_FREP_STAGGER_RD | NJ_FREP_STAGGER_RS3)
#define STAGGER_RS3 NJ_FREP_STAGGER_RS3
#define ACC_CLOBBERS "fa0", "fa1", "fa2", "fa3", "fa4", "fa5", "fa6", "fa7"

#if NJ_FLEN == 64
/* Launches the jobs of column blocks [jb0, jb0 + nblk) of the hart's rows: streams 0 and 1
 * in the order u, k, row, block, and the write stream 2 in the order u, row, block. */
static void launch(const nj_elem_t *a, const nj_elem_t *b, nj_elem_t *c, uint32_t r0,
                   uint32_t jb0, uint32_t nblk) {
  const uint32_t a_bound[3] = {N - 1, R - 1, nblk - 1};
  const int32_t a_stride[3] = {8, N * 8, 0};
  const uint32_t b_bound[4] = {U - 1, N - 1, R - 1, nblk - 1};
  const int32_t b_stride[4] = {8, N * 8, 0, U * 8};
  const uint32_t c_bound[3] = {U - 1, R - 1, nblk - 1};
  const int32_t c_stride[3] = {8, N * 8, U * 8};
  nj_stream_shape(0, 3, a_bound, a_stride, U - 1);
  nj_stream_read(0, 3, &a[r0 * N]);
  nj_stream_shape(1, 4, b_bound, b_stride, 0);
  nj_stream_read(1, 4, &b[jb0 * U]);
  nj_stream_shape(2, 3, c_bound, c_stride, 0);
  nj_stream_write(2, 3, &c[r0 * N + jb0 * U]);
}

/* Every hart walks the column blocks starting at its own block (h mod NB), so that at any
 * time at most NJ_NUM_HARTS / NB harts stream B from the same eight banks (a row of B spans
 * the 32 banks, so a block of U columns is eight banks). */
static void phase(const nj_elem_t *a, const nj_elem_t *b, nj_elem_t *c, uint32_t r0,
                  uint32_t hart) {
  const uint32_t jb0 = hart % NB;
  launch(a, b, c, r0, jb0, NB - jb0);
  if (jb0 != 0) launch(a, b, c, r0, 0, jb0);
  const uint32_t first = U - 1;
  const uint32_t middle = (N - 2) * U - 1;
  for (uint32_t blk = 0; blk < R * NB; blk++) {
    __asm__ volatile(
        NJ_FREP_O_ASM("%[first]", 1, STAGGER_RD, U)
        "fmul.d fa0, ft0, ft1\n"
        NJ_FREP_O_ASM("%[middle]", 1, STAGGER_RD_RS3, U)
        "fmadd.d fa0, ft0, ft1, fa0\n"
        NJ_FREP_O_ASM("%[first]", 1, STAGGER_RS3, U)
        "fmadd.d ft2, ft0, ft1, fa0\n"
        :
        : [first] "r"(first), [middle] "r"(middle)
        : ACC_CLOBBERS, "ft0", "ft1", "ft2", "memory");
  }
}
#else
static void phase(const nj_elem_t *a, const nj_elem_t *b, nj_elem_t *c, uint32_t r0,
                  uint32_t hart) {
  (void)hart;
  const uint32_t a_bound[2] = {N - 1, NB - 1};
  const int32_t a_stride[2] = {4, 0};
  const uint32_t b_bound[2] = {U - 1, N - 1};
  const int32_t b_stride[2] = {4, N * 4};
  const uint32_t first = U - 1;
  const uint32_t rest = (N - 1) * U - 1;
  nj_stream_shape(0, 2, a_bound, a_stride, U - 1);
  nj_stream_shape(1, 2, b_bound, b_stride, 0);
  for (uint32_t i = r0; i < r0 + R; i++) {
    nj_stream_read(0, 2, &a[i * N]);
    for (uint32_t jb = 0; jb < NB; jb++) {
      nj_stream_read(1, 2, &b[jb * U]);
      nj_elem_t *out = &c[i * N + jb * U];
      __asm__ volatile(
          NJ_FREP_O_ASM("%[first]", 1, STAGGER_RD, U)
          "fmul.s fa0, ft0, ft1\n"
          NJ_FREP_O_ASM("%[rest]", 1, STAGGER_RD_RS3, U)
          "fmadd.s fa0, ft0, ft1, fa0\n"
          "fsw fa0, 0(%[out])\n"
          "fsw fa1, 4(%[out])\n"
          "fsw fa2, 8(%[out])\n"
          "fsw fa3, 12(%[out])\n"
          "fsw fa4, 16(%[out])\n"
          "fsw fa5, 20(%[out])\n"
          "fsw fa6, 24(%[out])\n"
          "fsw fa7, 28(%[out])\n"
          :
          : [first] "r"(first), [rest] "r"(rest), [out] "r"(out)
          : ACC_CLOBBERS, "ft0", "ft1", "memory");
    }
  }
}
#endif

int main(uint32_t hart) {
  const uint32_t r0 = hart * R;
  uint32_t c0 = 0;
  nj_barrier();
  if (hart == 0) c0 = nj_window_open();
  nj_barrier();
  __asm__ volatile(NJ_SSR_ENABLE_ASM : : : "memory");
  phase(gemm_a, gemm_b, gemm_t, r0, hart);
  nj_fence();
  nj_barrier();
  phase(gemm_a2, gemm_t, gemm_c, r0, hart);
  nj_fence();
  __asm__ volatile(NJ_SSR_DISABLE_ASM : : : "memory");
  nj_barrier();
  if (hart == 0) gemm_loop_cycles = nj_window_close() - c0;
  return 0;
}
