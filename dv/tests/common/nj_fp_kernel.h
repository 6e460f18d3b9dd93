/* nj_fp_kernel.h: kernel-side helpers of the FP-subsystem tests.
 *
 * res_perf[]: figures the host prints (see nj_result_host.h). nj_stream_1d(): a 1-D read or
 * write stream job. nj_fpu_busy(): hart h's FPU-busy counter through a PERF_CTRL snapshot
 * (the shadow is readable two cycles after the write: one register read in between covers
 * that). NJ_WFI_FP_IDLE_ASM: sleep in wfi until the FP subsystem is idle (mie bit 16,
 * mstatus.MIE stays 0, so no trap is taken); NJ_WFI_FP_IDLE_TIMED_ASM: the same with the
 * core clock kept running for mcycle. */
#ifndef NJ_FP_KERNEL_H
#define NJ_FP_KERNEL_H

#include <stdint.h>

#include "nj_custom.h"

#define NJ_PERF_CTRL 0x300
#define NJ_PERF_CORE(h) (0x400 + 0x40 * (h))
#define NJ_PERF_FPU_BUSY 0x10
#define NJ_MIE_FP_IDLE (1u << 16)

volatile uint32_t res_perf[32] __attribute__((aligned(8))) = {0xffffffffu};

static inline void nj_stream_1d(unsigned s, uintptr_t base, uint32_t n, int32_t stride,
                                int write) {
  nj_scfgw(0, NJ_SCFG_ADDR(s, NJ_SCFG_REPEAT));
  nj_scfgw(n - 1, NJ_SCFG_ADDR(s, NJ_SCFG_BOUND(0)));
  nj_scfgw((uint32_t)stride, NJ_SCFG_ADDR(s, NJ_SCFG_STRIDE(0)));
  nj_scfgw((uint32_t)base, NJ_SCFG_ADDR(s, write ? NJ_SCFG_WPTR(0) : NJ_SCFG_RPTR(0)));
}

static inline uint32_t nj_fpu_busy(uint32_t hart) {
  volatile uint32_t *ctrl = (volatile uint32_t *)NJ_CTRL_BASE;
  ctrl[NJ_PERF_CTRL / 4] = 0x5;  /* enable, snapshot */
  (void)ctrl[NJ_PERF_CTRL / 4];
  return ctrl[(NJ_PERF_CORE(hart) + NJ_PERF_FPU_BUSY) / 4];
}

/* Uses t0; list "t0" as clobbered. */
#define NJ_WFI_FP_IDLE_ASM \
  "li t0, 0x10000\n"       \
  "csrs mie, t0\n"         \
  "wfi\n"                  \
  "csrc mie, t0\n"

/* The same for a measured window: mcycle counts only while the core clock runs, and a core
 * in wfi with an empty scoreboard gates its clock. An fmv.x.w of freg into t1 queued
 * behind the loop keeps a scoreboard entry outstanding until the loop has finished, so the
 * core sleeps in wfi with its clock running and mcycle counts the whole window. Uses t0
 * and t1. */
#define NJ_WFI_FP_IDLE_TIMED_ASM(freg) \
  "fmv.x.w t1, " freg "\n"             \
  NJ_WFI_FP_IDLE_ASM

#endif
