/* stream_fence (and stream_nofence, built from this file with NO_FENCE): core loads of
 * addresses a write stream is still writing.
 *
 * out[] is filled with OLD by core stores, then a write stream (the last stream unit: ft2
 * at edge_main, ft1 at sensor_node) is launched over it and one frep.o of N repetitions
 * of { fadd ftW, fa0, fa1; fadd fa0, fa0, fa1 } writes out[i] = i + 1 (fa0 = 0, fa1 = 1:
 * a dependent chain, so the stream is still writing when the core goes on).
 *
 * stream_fence: the core executes fence right after the loop and then loads the first and
 * the last element (lw of the low word): both must be the streamed values (checks 1, 2);
 * the fence's wait is measured. stream_nofence: the core loads both elements without a
 * fence. The ISA chapter orders streams against the core's own loads only by a fence, so
 * each load may return the old or the new value, and nothing else (checks 3, 4); which
 * one it saw is reported. After a later fence every element must be new (check 5). The
 * model takes the value of an unfenced load from the design (lock step). */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"

#define N 64

#if NJ_FLEN == 64
typedef uint64_t elem_t;
#define WS 2
#define FWS "ft2"
#define SFX ".d"
#define CVT "fcvt.d.w"
#else
typedef uint32_t elem_t;
#define WS 1
#define FWS "ft1"
#define SFX ".s"
#define CVT "fcvt.s.w"
#endif
#define OLD 0x5a5a5a5au

elem_t out[N] __attribute__((aligned(8)));

/* Low 32 bits of the FP encoding of the integer v (FP64 or FP32). */
static uint32_t enc_lo(uint32_t v) {
#if NJ_FLEN == 64
  union {
    double d;
    uint32_t w[2];
  } u = {(double)v};
  return u.w[0];
#else
  union {
    float f;
    uint32_t w;
  } u = {(float)v};
  return u.w;
#endif
}

int main(uint32_t hart) {
  uint32_t first, last, c0, c1;
  if (hart != 0) return 0;
  for (unsigned i = 0; i < N; i++) out[i] = (elem_t)OLD | ((elem_t)OLD << (sizeof(elem_t) * 4));
  __asm__ volatile("fence\n" ::: "memory");
  nj_stream_1d(WS, (uintptr_t)out, N, sizeof(elem_t), 1);
  const uint32_t n = N - 1;
  volatile uint32_t *w_first = (volatile uint32_t *)&out[0];
  volatile uint32_t *w_last = (volatile uint32_t *)&out[N - 1];
  __asm__ volatile(
      CVT " fa0, zero\n"
      "li t0, 1\n" CVT " fa1, t0\n"
      NJ_SSR_ENABLE_ASM
      NJ_FREP_O_ASM("%[n]", 2, 0, 1)
      "fadd" SFX " " FWS ", fa0, fa1\n"
      "fadd" SFX " fa0, fa0, fa1\n"
      "csrr %[c0], mcycle\n"
#ifndef NO_FENCE
      "fence\n"
#endif
      "csrr %[c1], mcycle\n"
      "lw %[f], 0(%[pf])\n"
      "lw %[l], 0(%[pl])\n"
      : [f] "=&r"(first), [l] "=&r"(last), [c0] "=&r"(c0), [c1] "=&r"(c1)
      : [n] "r"(n), [pf] "r"(w_first), [pl] "r"(w_last)
      : "t0", "fa0", "fa1", FWS, "memory");
  __asm__ volatile("fence\n" NJ_SSR_DISABLE_ASM ::: "memory");
  res_perf[0] = c1 - c0;
  res_perf[1] = (first == enc_lo(1));
  res_perf[2] = (last == enc_lo(N));
#ifndef NO_FENCE
  if (first != enc_lo(1)) return 1;
  if (last != enc_lo(N)) return 2;
#else
  if (first != enc_lo(1) && first != OLD) return 3;
  if (last != enc_lo(N) && last != OLD) return 4;
#endif
  for (unsigned i = 0; i < N; i++) {
    if (*(volatile uint32_t *)&out[i] != enc_lo(i + 1)) return 5;
  }
  return 0;
}
