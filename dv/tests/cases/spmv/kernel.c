/* spmv: y = A x, A in CSR form, on every hart, with an indirect read stream.
 *
 * Hart h computes rows [spmv_part[h], spmv_part[h + 1]). Its nonzeros are contiguous in its
 * data, so two jobs cover them: stream 0 an affine read of the values, stream 1 an
 * indirect read (gather) of x over the 16-bit column indices (idx_cfg size 16). Stream 2
 * (edge_main) has no job: it is stream 1's partner and its TCDM port fetches the index
 * words. At sensor_node (two units) the partner is stream 0, which is busy, so the index
 * words share stream 1's port.
 *
 * Nonzero k of a row goes into accumulator k mod 4 from +0.0 (the first four products with
 * the +0.0 addend, the others by fmadd under FREP with rd and rs3 staggered) and the row
 * sum is (a0 + a1) + (a2 + a3), the reduction order of the reference; an empty row is
 * stored as +0.0 by the core (integer stores, no FP operation). The FP subsystem receives
 * loops (frep.o; a loop is captured while the one before it replays and starts without a
 * bubble, whereas any other FP instruction waits until every loop has finished) and one
 * fsd/fsw per non-empty row. The reduction of a row runs in the next row's first pass, so
 * no addition waits for the last products in the FPU.
 *
 * edge_main (SPMV_BANKED; layout in gen.py: each hart's values, copy of x and indices in
 * four banks of its own): rows_banked, two accumulator sets alternating between the
 * non-empty rows, the window's barriers in the line before the loop, the loop run once on
 * a small matrix before the window so that its code is in the instruction caches.
 * sensor_node: rows, one accumulator set, loops of at most four entries for its 4-entry
 * repetition buffer. The compiler keeps no FP values between the asm statements (the
 * functions have no FP code), and only caller-saved FP registers are used.
 *
 * The harts meet at the hardware barrier around the loop: hart 0 opens the measurement
 * window (counters cleared and enabled) between the first two barriers and closes it after
 * the last; spmv_loop_cycles is hart 0's mcycle count of the window. */
#include <stdint.h>

#include "data.h"
#include "nj_kernel.h"

#if NJ_FLEN == 64
#define ELEM_SHIFT 3
#define FZERO(r) "fcvt.d.w " r ", zero\n"
#define FSTORE "fsd"
#else
#define ELEM_SHIFT 2
#define FZERO(r) "fmv.w.x " r ", zero\n"
#define FSTORE "fsw"
#endif

nj_elem_t spmv_y[SPMV_ROWS] NJ_RESULT;
volatile uint32_t spmv_loop_cycles = 0;

static nj_elem_t spmv_scratch[2];

#define ST_RD NJ_FREP_STAGGER_RD
#define ST_ACC (NJ_FREP_STAGGER_RD | NJ_FREP_STAGGER_RS3)
/* FP registers of the loop: accumulators fa0..fa3, partial sums ft3, ft4, row sum ft7, +0.0
 * in ft9 (caller-saved only: no FP64 save of a callee-saved register at FP32). */
#define FREGS "fa0", "fa1", "fa2", "fa3", "ft3", "ft4", "ft7", "ft9"
#if NJ_FLEN == 64
#define ZERO_STORE "sw zero, 0(%[yp])\nsw zero, 4(%[yp])\n"
#else
#define ZERO_STORE "sw zero, 0(%[yp])\n"
#endif

#ifndef SPMV_BANKED
/* Rows [r0, r1) of y; rp points at spmv_rp[r0]. One asm block, so the hot path is a
 * straight sequence of 21 instructions in three 32-byte lines of the L0 buffer (the cold
 * paths, empty and short rows, lie after it). The next row pointer is loaded one row ahead
 * (no load-use stall). */
static void rows(const uint32_t *rp, volatile nj_elem_t *yp, volatile nj_elem_t *yend) {
  volatile nj_elem_t *p1 = &spmv_scratch[0];
  volatile nj_elem_t *p2 = &spmv_scratch[1];
  uint32_t a = rp[0];
  uint32_t b = rp[1];
  uint32_t n;
  rp += 2;
  __asm__ volatile(
      "j 8f\n"
      ".p2align 5\n"
      /* Row i: n nonzeros, a = rp[i + 1] afterwards, b = rp[i + 2]. */
      "1:\n"
      "sub %[n], %[b], %[a]\n"
      "mv %[a], %[b]\n"
      "lw %[b], 0(%[rp])\n"
      "addi %[rp], %[rp], 4\n"
      "beqz %[n], 5f\n"
      "bltu %[n], %[c4], 6f\n"
      /* glue: row sum of p2, partial sums of p1 (one pass). */
      NJ_FREP_O_ASM("x0", 3, 0, 1)
      NJ_FOP("fadd") " ft7, ft3, ft4\n"
      NJ_FOP("fadd") " ft3, fa0, fa1\n"
      NJ_FOP("fadd") " ft4, fa2, fa3\n"
      /* head: nonzeros 0..3 into fa0..fa3 with the +0.0 addend. */
      NJ_FREP_O_ASM("%[c3]", 1, ST_RD, 4)
      NJ_FOP("fmadd") " fa0, ft0, ft1, ft9\n"
      "2:\n"
      FSTORE " ft7, 0(%[p2])\n"
      "mv %[p2], %[p1]\n"
      "mv %[p1], %[yp]\n"
      "addi %[n], %[n], -5\n"
      "bltz %[n], 3f\n"
      /* rest: nonzeros 4..n-1, accumulator k mod 4. */
      NJ_FREP_O_ASM("%[n]", 1, ST_ACC, 4)
      NJ_FOP("fmadd") " fa0, ft0, ft1, fa0\n"
      "3:\n"
      "addi %[yp], %[yp], %[es]\n"
      "8:\n"
      "bne %[yp], %[yend], 1b\n"
      "j 9f\n"
      /* Empty row: +0.0 by integer stores. */
      "5:\n"
      ZERO_STORE
      "j 3b\n"
      /* Row of 1 to 3 nonzeros: glue, fa0..fa3 = +0.0, then n products added to them
       * (v * x + 0.0, the head's value). */
      "6:\n"
      NJ_FREP_O_ASM("x0", 3, 0, 1)
      NJ_FOP("fadd") " ft7, ft3, ft4\n"
      NJ_FOP("fadd") " ft3, fa0, fa1\n"
      NJ_FOP("fadd") " ft4, fa2, fa3\n"
      NJ_FREP_O_ASM("%[c3]", 1, ST_RD, 4)
      NJ_FOP("fsgnj") " fa0, ft9, ft9\n"
      "addi %[n], %[n], -1\n"
      NJ_FREP_O_ASM("%[n]", 1, ST_ACC, 4)
      NJ_FOP("fmadd") " fa0, ft0, ft1, fa0\n"
      "li %[n], 0\n"
      "j 2b\n"
      /* After the last row: row sums of p2 and p1. */
      "9:\n"
      NJ_FOP("fadd") " ft7, ft3, ft4\n"
      NJ_FOP("fadd") " ft3, fa0, fa1\n"
      NJ_FOP("fadd") " ft4, fa2, fa3\n"
      FSTORE " ft7, 0(%[p2])\n"
      NJ_FOP("fadd") " ft7, ft3, ft4\n"
      FSTORE " ft7, 0(%[p1])\n"
      : [rp] "+r"(rp), [yp] "+r"(yp), [a] "+r"(a), [b] "+r"(b), [p1] "+r"(p1),
        [p2] "+r"(p2), [n] "=&r"(n)
      : [yend] "r"(yend), [c4] "r"(4), [c3] "r"(3), [es] "i"(NJ_ESIZE)
      : "ft0", "ft1", FREGS, "memory");
}

#endif

#ifdef SPMV_BANKED
/* FP registers of the banked row loop: accumulator sets A (fa0..fa3) and B (fa4..fa7),
 * partial sums ft3, ft4, row sum ft7, +0.0 in ft9. */
#define FREGS_AB "fa0", "fa1", "fa2", "fa3", "fa4", "fa5", "fa6", "fa7", "ft3", "ft4", "ft7", \
                 "ft9"
/* First pass of a row on set S (the other set O holds the previous non-empty row): the sum
 * of the row two back (ft3 + ft4), the first four products into S (+0.0 addend), then the
 * partial sums of O, whose last products issued at least five instructions earlier. */
#define ROW_HEAD(s0, s1, s2, s3, o0, o1, o2, o3) \
  NJ_FREP_O_ASM("x0", 7, 0, 1)                   \
  NJ_FOP("fadd") " ft7, ft3, ft4\n"              \
  NJ_FOP("fmadd") " " s0 ", ft0, ft1, ft9\n"     \
  NJ_FOP("fmadd") " " s1 ", ft0, ft1, ft9\n"     \
  NJ_FOP("fmadd") " " s2 ", ft0, ft1, ft9\n"     \
  NJ_FOP("fmadd") " " s3 ", ft0, ft1, ft9\n"     \
  NJ_FOP("fadd") " ft3, " o0 ", " o1 "\n"        \
  NJ_FOP("fadd") " ft4, " o2 ", " o3 "\n"
/* The same for a row of one to four nonzeros, with S = +0.0 in place of the products. */
#define ROW_HEAD_SHORT(s0, s1, s2, s3, o0, o1, o2, o3) \
  NJ_FREP_O_ASM("x0", 7, 0, 1)                         \
  NJ_FOP("fadd") " ft7, ft3, ft4\n"                    \
  NJ_FOP("fsgnj") " " s0 ", ft9, ft9\n"                \
  NJ_FOP("fsgnj") " " s1 ", ft9, ft9\n"                \
  NJ_FOP("fsgnj") " " s2 ", ft9, ft9\n"                \
  NJ_FOP("fsgnj") " " s3 ", ft9, ft9\n"                \
  NJ_FOP("fadd") " ft3, " o0 ", " o1 "\n"              \
  NJ_FOP("fadd") " ft4, " o2 ", " o3 "\n"
/* The other products of the row, nonzero k into S_(k mod 4): rd and rs3 staggered. */
#define ROW_REST(s0) \
  NJ_FREP_O_ASM("%[n]", 1, ST_ACC, 4) NJ_FOP("fmadd") " " s0 ", ft0, ft1, " s0 "\n"
#define ROW_HEAD_A ROW_HEAD("fa0", "fa1", "fa2", "fa3", "fa4", "fa5", "fa6", "fa7")
#define ROW_HEAD_B ROW_HEAD("fa4", "fa5", "fa6", "fa7", "fa0", "fa1", "fa2", "fa3")
#define ROW_SHORT_A ROW_HEAD_SHORT("fa0", "fa1", "fa2", "fa3", "fa4", "fa5", "fa6", "fa7")
#define ROW_SHORT_B ROW_HEAD_SHORT("fa4", "fa5", "fa6", "fa7", "fa0", "fa1", "fa2", "fa3")

/* Rows [r0, r1) of y; rp points at spmv_rp[r0], yp at y[r0], yend at y[r1]. sync 0: no
 * barrier (the run before the window); 1: the two barriers of the window start first; 3:
 * the same on hart 0, which clears and enables the counters between them and returns its
 * mcycle there. The non-empty rows alternate between the code of set A (18 instructions)
 * and the code of set B (19), five 32-byte lines. Row k's first pass is followed by the
 * store of row k - 2's sum, which used the same set, so each set keeps the address of its
 * last row (pa, pb); then the other products. The row pointers alternate between two
 * registers (ra holds rp[i] at A, rb at B) and are loaded one row ahead. An empty row is
 * stored as +0.0 by the core and stays on the same set (the row-pointer registers swap).
 * After the last row, the sums of the last two non-empty rows. */
static uint32_t rows_banked(const uint32_t *rp, volatile nj_elem_t *yp,
                            volatile nj_elem_t *yend, uint32_t sync) {
  volatile nj_elem_t *pa = &spmv_scratch[0];
  volatile nj_elem_t *pb = &spmv_scratch[1];
  uint32_t ra = rp[0];
  uint32_t rb = rp[1];
  uint32_t n;
  uint32_t t;
  uint32_t c0 = 0;
  rp += 2;
  __asm__ volatile(
      /* Window start: the barriers in the 32-byte line before the loop's first line (the
       * nine instructions from 0 end at that line; the padding is jumped over), so the
       * L0 buffer has fetched the first loop line while the barrier waits. */
      "j 0f\n"
      ".p2align 5\n"
      "nop\nnop\nnop\nnop\nnop\nnop\nnop\n"
      "0:\n"
      "beqz %[sync], 0f\n"
      "li %[t], %[ctrl]\n"
      "lw %[c0], %[bar](%[t])\n"
      "andi %[sync], %[sync], 2\n"
      "beqz %[sync], 10f\n"
      "sw %[pen], %[perf](%[t])\n"
      "csrr %[c0], mcycle\n"
      "10:\n"
      "lw %[t], %[bar](%[t])\n"
      "0:\n"
      "beq %[yp], %[yend], 7f\n"
      /* Set A, row i: ra = rp[i], rb = rp[i + 1], rp = &spmv_rp[i + 2]. */
      "1:\n"
      "sub %[n], %[rb], %[ra]\n"
      "lw %[ra], 0(%[rp])\n"
      "bltu %[n], %[c5], 3f\n"
      ROW_HEAD_A
      "fsd ft7, 0(%[pa])\n"
      "mv %[pa], %[yp]\n"
      "addi %[n], %[n], -5\n"
      ROW_REST("fa0")
      "addi %[yp], %[yp], 8\n"
      "beq %[yp], %[yend], 6f\n"
      /* Set B, row i: rb = rp[i], ra = rp[i + 1], rp = &spmv_rp[i + 1]. */
      "2:\n"
      "sub %[n], %[ra], %[rb]\n"
      "lw %[rb], 4(%[rp])\n"
      "addi %[rp], %[rp], 8\n"
      "bltu %[n], %[c5], 4f\n"
      ROW_HEAD_B
      "fsd ft7, 0(%[pb])\n"
      "mv %[pb], %[yp]\n"
      "addi %[n], %[n], -5\n"
      ROW_REST("fa4")
      "addi %[yp], %[yp], 8\n"
      "bne %[yp], %[yend], 1b\n"
      "j 7f\n"
      /* Set A, fewer than five nonzeros; empty: the next row on set A again. */
      "3:\n"
      "bnez %[n], 5f\n"
      "sw zero, 0(%[yp])\n"
      "sw zero, 4(%[yp])\n"
      "addi %[yp], %[yp], 8\n"
      "mv %[n], %[ra]\n"
      "mv %[ra], %[rb]\n"
      "mv %[rb], %[n]\n"
      "addi %[rp], %[rp], 4\n"
      "bne %[yp], %[yend], 1b\n"
      "j 7f\n"
      "5:\n"
      ROW_SHORT_A
      "fsd ft7, 0(%[pa])\n"
      "mv %[pa], %[yp]\n"
      "addi %[n], %[n], -1\n"
      ROW_REST("fa0")
      "addi %[yp], %[yp], 8\n"
      "bne %[yp], %[yend], 2b\n"
      "j 6f\n"
      /* Set B, fewer than five nonzeros (rp is two rows on); empty: one row back, the next
       * row on set B again. */
      "4:\n"
      "bnez %[n], 8f\n"
      "sw zero, 0(%[yp])\n"
      "sw zero, 4(%[yp])\n"
      "addi %[yp], %[yp], 8\n"
      "mv %[n], %[ra]\n"
      "mv %[ra], %[rb]\n"
      "mv %[rb], %[n]\n"
      "addi %[rp], %[rp], -4\n"
      "bne %[yp], %[yend], 2b\n"
      "j 6f\n"
      "8:\n"
      ROW_SHORT_B
      "fsd ft7, 0(%[pb])\n"
      "mv %[pb], %[yp]\n"
      "addi %[n], %[n], -1\n"
      ROW_REST("fa4")
      "addi %[yp], %[yp], 8\n"
      "bne %[yp], %[yend], 1b\n"
      "j 7f\n"
      /* The last non-empty row was on set A: its sum to pa, the one before to pb. */
      "6:\n"
      NJ_FOP("fadd") " ft7, ft3, ft4\n"
      NJ_FOP("fadd") " ft3, fa0, fa1\n"
      NJ_FOP("fadd") " ft4, fa2, fa3\n"
      "fsd ft7, 0(%[pb])\n"
      NJ_FOP("fadd") " ft7, ft3, ft4\n"
      "fsd ft7, 0(%[pa])\n"
      "j 9f\n"
      /* The last non-empty row was on set B (or there was none). */
      "7:\n"
      NJ_FOP("fadd") " ft7, ft3, ft4\n"
      NJ_FOP("fadd") " ft3, fa4, fa5\n"
      NJ_FOP("fadd") " ft4, fa6, fa7\n"
      "fsd ft7, 0(%[pa])\n"
      NJ_FOP("fadd") " ft7, ft3, ft4\n"
      "fsd ft7, 0(%[pb])\n"
      "9:\n"
      : [rp] "+r"(rp), [yp] "+r"(yp), [ra] "+r"(ra), [rb] "+r"(rb), [pa] "+r"(pa),
        [pb] "+r"(pb), [n] "=&r"(n), [t] "=&r"(t), [c0] "+r"(c0), [sync] "+r"(sync)
      : [yend] "r"(yend), [c5] "r"(5), [ctrl] "i"(NJ_CTRL_BASE), [bar] "i"(NJ_CTRL_BARRIER),
        [perf] "i"(NJ_CTRL_PERF_CTRL), [pen] "r"(NJ_PERF_CTRL_ENABLE | NJ_PERF_CTRL_CLEAR)
      : "ft0", "ft1", FREGS_AB, "memory");
  return c0;
}
#endif

static inline void init_regs(void) {
  __asm__ volatile(FZERO("ft9") FZERO("fa0") FZERO("fa1") FZERO("fa2") FZERO("fa3")
                   FZERO("ft3") FZERO("ft4")
                   :
                   :
                   : FREGS);
#ifdef SPMV_BANKED
  __asm__ volatile(FZERO("fa4") FZERO("fa5") FZERO("fa6") FZERO("fa7") FZERO("ft7")
                   :
                   :
                   : FREGS_AB);
#endif
}

#ifdef SPMV_BANKED
/* The jobs of hart h's nnz nonzeros: values at a 128-byte stride; the gather reads the
 * 16-bit indices packed in 64-bit words at a 128-byte stride (a 2-D walk over the full
 * words, then a 1-D job over the last word's remaining indices, which waits in the shadow)
 * from the hart's copy of x (SHIFT 7, element c at 128 c). */
static void streams(uint32_t hart, uint32_t nnz) {
  const uintptr_t mem = (uintptr_t)spmv_mem;
  const uint32_t words = nnz / 4;
  const uint32_t rest = nnz % 4;
  nj_stream_shape_1d(0, nnz, 128, 0);
  nj_stream_read(0, 1, (const void *)(mem + spmv_val_off[hart]));
  nj_stream_indirect(1, NJ_IDX_CFG(NJ_IDX_SIZE_16, 7), mem + spmv_x_off[hart]);
  if (words != 0) {
    const uint32_t bound[2] = {3, words - 1};
    const int32_t stride[2] = {2, 128};
    nj_stream_shape(1, 2, bound, stride, 0);
    nj_stream_read(1, 2, (const void *)(mem + spmv_col_off[hart]));
  }
  if (rest != 0) {
    nj_stream_shape_1d(1, rest, 2, 0);
    nj_stream_read(1, 1, (const void *)(mem + spmv_col_off[hart] + 128 * words));
  }
  nj_stream_affine(1);
}

/* Row pointers of a small matrix whose rows take every path of rows_banked: long rows on
 * both sets, an empty and a short row on each set. */
static const uint32_t warm_rp[] = {0, 8, 16, 16, 18, 18, 20, 28, 28, 28};
static nj_elem_t warm_y[7];
#endif

int main(uint32_t hart) {
  const uint32_t r0 = spmv_part[hart];
  const uint32_t r1 = spmv_part[hart + 1];
  const uint32_t k0 = spmv_rp[r0];
  const uint32_t nnz = spmv_rp[r1] - k0;
  uint32_t c0 = 0;
#ifdef SPMV_BANKED
  /* The row loop on the small matrix before the window, with stream semantics off (ft0
   * and ft1 are plain registers; only warm_y is stored to, and init_regs sets the loop's
   * registers again), so that its code is in the instruction caches when the window
   * opens. It ends once on each set, so both final paths are fetched too. */
  init_regs();
  rows_banked(warm_rp, &warm_y[0], &warm_y[7], 0);
  rows_banked(warm_rp, &warm_y[0], &warm_y[2], 0);
  nj_fence();
  if (nnz != 0) streams(hart, nnz);
  init_regs();
  __asm__ volatile(NJ_SSR_ENABLE_ASM : : : "memory");
  c0 = rows_banked(&spmv_rp[r0], &spmv_y[r0], &spmv_y[r1], hart == 0 ? 3 : 1);
#else
  /* Values, and the gather of x over the column indices (SHIFT log2 of the element size,
   * data_base = x). */
  if (nnz != 0) {
    nj_stream_shape_1d(0, nnz, NJ_ESIZE, 0);
    nj_stream_read(0, 1, &spmv_val[k0]);
    nj_stream_indirect(1, NJ_IDX_CFG(NJ_IDX_SIZE_16, ELEM_SHIFT), (uintptr_t)spmv_x);
    nj_stream_shape_1d(1, nnz, sizeof(spmv_col[0]), 0);
    nj_stream_read(1, 1, &spmv_col[k0]);
    nj_stream_affine(1);
  }
  init_regs();
  nj_barrier();
  if (hart == 0) c0 = nj_window_open();
  nj_barrier();
  __asm__ volatile(NJ_SSR_ENABLE_ASM : : : "memory");
  rows(&spmv_rp[r0], &spmv_y[r0], &spmv_y[r1]);
#endif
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
