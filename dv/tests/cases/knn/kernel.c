/* knn: the KNN_K nearest of KNN_P points for each of KNN_Q queries, on every hart.
 *
 * Hart h takes the queries h, h + harts, ... For one query (qx, qy) in fa0, fa1:
 *   1. Distances: stream 0 reads the points (x, y interleaved, 1-D), stream 1 writes the
 *      squared distances d[j] = fl(dy*dy + fl(dx*dx)), dx = fl(px - qx), into the hart's
 *      buffer, under FREP. edge_main: a 16-instruction body handles four points (eight
 *      fsub, four fmul, four fmadd, so every result is used four or more operations after
 *      it is produced); sensor_node (4-entry repetition buffer): a 4-instruction body per
 *      point.
 *   2. Selection on the integer core after a fence: the minimum of eight distances (fmin)
 *      is compared with the current K-th best (flt, the result returns through the sync
 *      path), and only a block that beats it goes through the insertion into the sorted
 *      list (more flt). Ties keep the lower index.
 * Results: knn_idx[q][0..K-1] and knn_dist[q][0..K-1], nearest first. The harts meet at the
 * hardware barrier around the work; hart 0 opens and closes the measurement window. */
#include <stdint.h>

#include "data.h"
#include "nj_kernel.h"

#define HARTS NJ_NUM_HARTS

int32_t knn_idx[KNN_Q * KNN_K];
nj_elem_t knn_dist[KNN_Q * KNN_K] NJ_RESULT;
nj_elem_t knn_d[HARTS][KNN_P] NJ_RESULT;
volatile uint32_t knn_loop_cycles = 0;

static void distances(const nj_elem_t *q, nj_elem_t *d) {
  nj_stream_shape_1d(0, 2 * KNN_P, NJ_ESIZE, 0);
  nj_stream_read(0, 1, knn_pts);
  nj_stream_shape_1d(1, KNN_P, NJ_ESIZE, 0);
  nj_stream_write(1, 1, d);
#if NJ_FLEN == 64
  uint32_t n = KNN_P / 4 - 1;
  __asm__ volatile(
      "fld fa0, 0(%[q])\n"
      "fld fa1, 8(%[q])\n"
      NJ_SSR_ENABLE_ASM
      NJ_FREP_O_ASM("%[n]", 16, 0, 1)
      "fsub.d ft3, ft0, fa0\n"
      "fsub.d ft4, ft0, fa1\n"
      "fsub.d ft5, ft0, fa0\n"
      "fsub.d ft6, ft0, fa1\n"
      "fsub.d ft7, ft0, fa0\n"
      "fsub.d ft8, ft0, fa1\n"
      "fsub.d ft9, ft0, fa0\n"
      "fsub.d ft10, ft0, fa1\n"
      "fmul.d fa2, ft3, ft3\n"
      "fmul.d fa3, ft5, ft5\n"
      "fmul.d fa4, ft7, ft7\n"
      "fmul.d fa5, ft9, ft9\n"
      "fmadd.d ft1, ft4, ft4, fa2\n"
      "fmadd.d ft1, ft6, ft6, fa3\n"
      "fmadd.d ft1, ft8, ft8, fa4\n"
      "fmadd.d ft1, ft10, ft10, fa5\n"
      NJ_SSR_DISABLE_ASM
      "fence\n"
      : [n] "+r"(n)
      : [q] "r"(q)
      : "ft0", "ft1", "ft3", "ft4", "ft5", "ft6", "ft7", "ft8", "ft9", "ft10", "fa0", "fa1",
        "fa2", "fa3", "fa4", "fa5", "memory");
#else
  uint32_t n = KNN_P - 1;
  __asm__ volatile(
      "flw fa0, 0(%[q])\n"
      "flw fa1, 4(%[q])\n"
      NJ_SSR_ENABLE_ASM
      NJ_FREP_O_ASM("%[n]", 4, 0, 1)
      "fsub.s ft3, ft0, fa0\n"
      "fsub.s ft4, ft0, fa1\n"
      "fmul.s fa2, ft3, ft3\n"
      "fmadd.s ft1, ft4, ft4, fa2\n"
      NJ_SSR_DISABLE_ASM
      "fence\n"
      : [n] "+r"(n)
      : [q] "r"(q)
      : "ft0", "ft1", "ft3", "ft4", "fa0", "fa1", "fa2", "memory");
#endif
}

/* Inserts (dj, j) into the sorted list if it beats the K-th entry. */
static inline void consider(nj_elem_t *bd, int32_t *bi, nj_elem_t dj, int32_t j) {
  int m = KNN_K - 1;
  if (!(dj < bd[m])) return;
  while (m > 0 && dj < bd[m - 1]) {
    bd[m] = bd[m - 1];
    bi[m] = bi[m - 1];
    m--;
  }
  bd[m] = dj;
  bi[m] = j;
}

#if NJ_FLEN == 64
#define FMIN __builtin_fmin
#else
#define FMIN __builtin_fminf
#endif

/* The rare path, out of line so that the scan loop stays within the L0 buffer's lines. */
static void __attribute__((noinline)) insert_block(nj_elem_t *bd, int32_t *bi,
                                                   const volatile nj_elem_t *v, int32_t j) {
  for (int i = 0; i < 8; i++) consider(bd, bi, v[i], j + i);
}

/* Blocks of eight distances: their minimum (fmin, in the FPU) is compared with the current
 * K-th best, one flt per block; only a block with a better distance is walked point by
 * point, in index order. */
static void select_k(const volatile nj_elem_t *d, nj_elem_t *bd, int32_t *bi) {
  /* +infinity written as an integer pattern: no FP value stays live across the call below
   * (at FLEN 32 the compiler must not save callee-saved FP registers with fsd). */
  for (int m = 0; m < KNN_K; m++) {
#if NJ_FLEN == 64
    ((volatile uint64_t *)bd)[m] = 0x7ff0000000000000ull;
#else
    ((volatile uint32_t *)bd)[m] = 0x7f800000u;
#endif
    bi[m] = -1;
  }
  for (int32_t j = 0; j < KNN_P; j += 8) {
    const volatile nj_elem_t *v = &d[j];
    const nj_elem_t m = FMIN(FMIN(FMIN(v[0], v[1]), FMIN(v[2], v[3])),
                             FMIN(FMIN(v[4], v[5]), FMIN(v[6], v[7])));
    if (m < bd[KNN_K - 1]) insert_block(bd, bi, v, j);
  }
}

int main(uint32_t hart) {
  uint32_t c0 = 0;
  nj_barrier();
  if (hart == 0) c0 = nj_window_open();
  nj_barrier();
  for (uint32_t q = hart; q < KNN_Q; q += HARTS) {
    distances(&knn_qry[2 * q], knn_d[hart]);
    select_k(knn_d[hart], &knn_dist[q * KNN_K], &knn_idx[q * KNN_K]);
  }
  nj_fence();
  nj_barrier();
  if (hart == 0) knn_loop_cycles = nj_window_close() - c0;
  return 0;
}
