/* spmv: y = A x, A in CSR form, on every hart, with an indirect read stream.
 *
 * Hart h computes rows [spmv_part[h], spmv_part[h + 1]). Its nonzeros are contiguous, so
 * two jobs cover them: stream 0 an affine read of the values, stream 1 an indirect read
 * (gather) of x over the 16-bit column indices (idx_cfg size 16, SHIFT log2 of the element
 * size, data_base = x). Stream 2 (edge_main) has no job: it is stream 1's partner and its
 * TCDM port fetches the index words. At sensor_node (two units) the partner is stream 0,
 * which is busy, so the index words share stream 1's port.
 *
 * Row i of length n > 0 is one frep.o of n fmadd with rd and rs3 staggered over four
 * accumulators, nonzero k into accumulator k mod 4; the rows alternate between the
 * accumulator sets fa0..fa3 and fa4..fa7, and the reduction of a row, (a0 + a1) + (a2 + a3)
 * stored with fsd/fsw, is issued behind the next row's frep, so its dependent additions
 * wait while the FPU runs the next row. The reduction zeroes its set for the row after
 * next. An empty row is stored as +0.0 by the core (integer stores, no FP operation).
 * The compiler keeps no FP values between the asm statements (the function has no FP
 * code), so the accumulators live in fa0..fa7 across them.
 *
 * The harts meet at the hardware barrier around the loop: hart 0 opens the measurement
 * window (counters cleared and enabled) before and closes it after; spmv_loop_cycles is
 * hart 0's mcycle count of the window. */
#include <stdint.h>

#include "data.h"
#include "nj_kernel.h"

#if NJ_FLEN == 64
#define ELEM_SHIFT 3
#define FZERO(r) "fcvt.d.w " r ", zero\n"
#define FSTORE "fsd"
typedef uint64_t elem_bits_t;
#else
#define ELEM_SHIFT 2
#define FZERO(r) "fmv.w.x " r ", zero\n"
#define FSTORE "fsw"
typedef uint32_t elem_bits_t;
#endif

nj_elem_t spmv_y[SPMV_ROWS] NJ_RESULT;
volatile uint32_t spmv_loop_cycles = 0;

#define STAGGER (NJ_FREP_STAGGER_RD | NJ_FREP_STAGGER_RS3)

/* frep of n fmadd into the set starting at a0 (n - 1 in reps). */
#define ROW(a0, a1, a2, a3)                                                             \
  static inline void row_##a0(uint32_t reps) {                                          \
    __asm__ volatile(NJ_FREP_O_ASM("%[n]", 1, STAGGER, 4)                               \
                     NJ_FOP("fmadd") " " #a0 ", ft0, ft1, " #a0 "\n"                    \
                     :                                                                  \
                     : [n] "r"(reps)                                                    \
                     : "ft0", "ft1", #a0, #a1, #a2, #a3, "memory");                     \
  }                                                                                     \
  static inline void reduce_##a0(volatile nj_elem_t *out) {                             \
    __asm__ volatile(NJ_FOP("fadd") " " #a0 ", " #a0 ", " #a1 "\n"                      \
                     NJ_FOP("fadd") " " #a2 ", " #a2 ", " #a3 "\n"                      \
                     FZERO(#a1) FZERO(#a3)                                              \
                     NJ_FOP("fadd") " " #a0 ", " #a0 ", " #a2 "\n"                      \
                     FZERO(#a2)                                                         \
                     FSTORE " " #a0 ", 0(%[out])\n"                                     \
                     FZERO(#a0)                                                         \
                     :                                                                  \
                     : [out] "r"(out)                                                   \
                     : #a0, #a1, #a2, #a3, "memory");                                   \
  }

ROW(fa0, fa1, fa2, fa3)
ROW(fa4, fa5, fa6, fa7)

static void rows(uint32_t r0, uint32_t r1) {
  uint32_t prev = 0;
  int pending = 0;
  int set = 0;
  for (uint32_t i = r0; i < r1; i++) {
    const uint32_t n = spmv_rp[i + 1] - spmv_rp[i];
    if (n == 0) {
      *(volatile elem_bits_t *)&spmv_y[i] = 0;
      continue;
    }
    if (set == 0) {
      row_fa0(n - 1);
      if (pending) reduce_fa4(&spmv_y[prev]);
    } else {
      row_fa4(n - 1);
      if (pending) reduce_fa0(&spmv_y[prev]);
    }
    pending = 1;
    prev = i;
    set ^= 1;
  }
  if (pending) {
    if (set == 0) reduce_fa4(&spmv_y[prev]);
    else reduce_fa0(&spmv_y[prev]);
  }
}

int main(uint32_t hart) {
  const uint32_t r0 = spmv_part[hart];
  const uint32_t r1 = spmv_part[hart + 1];
  const uint32_t k0 = spmv_rp[r0];
  const uint32_t nnz = spmv_rp[r1] - k0;
  uint32_t c0 = 0;
  if (nnz != 0) {
    nj_stream_shape_1d(0, nnz, NJ_ESIZE, 0);
    nj_stream_read(0, 1, &spmv_val[k0]);
    nj_stream_indirect(1, NJ_IDX_CFG(NJ_IDX_SIZE_16, ELEM_SHIFT), (uintptr_t)spmv_x);
    nj_stream_shape_1d(1, nnz, sizeof(spmv_col[0]), 0);
    nj_stream_read(1, 1, &spmv_col[k0]);
    nj_stream_affine(1);
  }
  __asm__ volatile(FZERO("fa0") FZERO("fa1") FZERO("fa2") FZERO("fa3")
                   FZERO("fa4") FZERO("fa5") FZERO("fa6") FZERO("fa7")
                   : : : "fa0", "fa1", "fa2", "fa3", "fa4", "fa5", "fa6", "fa7");
  nj_barrier();
  if (hart == 0) c0 = nj_window_open();
  nj_barrier();
  __asm__ volatile(NJ_SSR_ENABLE_ASM : : : "memory");
  rows(r0, r1);
  nj_fence();
  __asm__ volatile(NJ_SSR_DISABLE_ASM : : : "memory");
  nj_barrier();
  if (hart == 0) spmv_loop_cycles = nj_window_close() - c0;
  /* Both jobs consumed without error (status polled after the fence). */
  if ((nj_scfgr(NJ_SCFG_ADDR(0, NJ_SCFG_STATUS)) | nj_scfgr(NJ_SCFG_ADDR(1, NJ_SCFG_STATUS))) &
      (NJ_SCFG_STATUS_BUSY | NJ_SCFG_STATUS_ERROR)) {
    return 1;
  }
  return 0;
}
