/* Kernel-side DMA calls for harts (DMA chapter): hart h stages descriptors in set h of the
 * DMA window through its peripheral port and launches them by reading LAUNCH.
 *
 *   uint32_t id = nj_dma_launch_1d(hart, dst, src, len);
 *   if (nj_dma_is_error(id)) ...              // refused: cause nj_dma_error_cause(id)
 *   ... compute on the other buffer ...
 *   uint32_t cause = nj_dma_wait_id(id);      // 0 done, else the failure cause
 *
 * nj_dma_wait_irq() sleeps in wfi on the hart's DMA interrupt (mip bit 18) with mstatus.MIE
 * left as it is: with MIE clear the hart wakes without taking the interrupt. */
#ifndef NJ_DMA_KERNEL_H
#define NJ_DMA_KERNEL_H

#include <stdint.h>

#include "nj_kernel_regs.h"

#define NJ_DMA_SET_BYTES 0x40u
#define NJ_DMA_SRC 0x00u
#define NJ_DMA_DST 0x04u
#define NJ_DMA_LEN 0x08u
#define NJ_DMA_REPS1 0x0cu
#define NJ_DMA_SRC_STRIDE1 0x10u
#define NJ_DMA_DST_STRIDE1 0x14u
#define NJ_DMA_REPS2 0x18u
#define NJ_DMA_SRC_STRIDE2 0x1cu
#define NJ_DMA_DST_STRIDE2 0x20u
#define NJ_DMA_IRQ_ENABLE 0x24u
#define NJ_DMA_IRQ_STATUS 0x28u
#define NJ_DMA_IRQ_CLEAR 0x2cu
#define NJ_DMA_LAUNCH 0x30u
#define NJ_DMA_LAST_ID 0x34u
#define NJ_DMA_STATUS 0x408u
#define NJ_DMA_DONE_ID 0x40cu
#define NJ_DMA_NEXT_ID 0x410u
#define NJ_DMA_ABORT 0x414u
#define NJ_DMA_XFER_STATUS 0x480u
#define NJ_DMA_IRQ_DONE 0x1u
#define NJ_DMA_IRQ_ERR 0x2u
#define NJ_DMA_MIP_BIT 18

static inline volatile uint32_t *nj_dma_reg(uint32_t off) {
  return (volatile uint32_t *)(uintptr_t)(NJ_DMA_BASE + off);
}

static inline volatile uint32_t *nj_dma_set_reg(unsigned set, uint32_t off) {
  return nj_dma_reg(NJ_DMA_SET_BYTES * set + off);
}

static inline int nj_dma_is_error(uint32_t id) { return (id >> 31) != 0; }

static inline uint32_t nj_dma_error_cause(uint32_t id) { return (id >> 24) & 0x7fu; }

/* Stages a 3-D descriptor in set `set` and launches it; returns the transfer ID or an
 * error ID. */
static inline uint32_t nj_dma_launch_3d(unsigned set, uint32_t dst, uint32_t src,
                                        uint32_t len, uint32_t reps1, int32_t src_stride1,
                                        int32_t dst_stride1, uint32_t reps2,
                                        int32_t src_stride2, int32_t dst_stride2) {
  *nj_dma_set_reg(set, NJ_DMA_SRC) = src;
  *nj_dma_set_reg(set, NJ_DMA_DST) = dst;
  *nj_dma_set_reg(set, NJ_DMA_LEN) = len;
  *nj_dma_set_reg(set, NJ_DMA_REPS1) = reps1;
  *nj_dma_set_reg(set, NJ_DMA_SRC_STRIDE1) = (uint32_t)src_stride1;
  *nj_dma_set_reg(set, NJ_DMA_DST_STRIDE1) = (uint32_t)dst_stride1;
  *nj_dma_set_reg(set, NJ_DMA_REPS2) = reps2;
  *nj_dma_set_reg(set, NJ_DMA_SRC_STRIDE2) = (uint32_t)src_stride2;
  *nj_dma_set_reg(set, NJ_DMA_DST_STRIDE2) = (uint32_t)dst_stride2;
  return *nj_dma_set_reg(set, NJ_DMA_LAUNCH);
}

static inline uint32_t nj_dma_launch_1d(unsigned set, uint32_t dst, uint32_t src,
                                        uint32_t len) {
  return nj_dma_launch_3d(set, dst, src, len, 1, 0, 0, 1, 0, 0);
}

/* 1 when transfer `id` has completed (done or failed), from DONE_ID. */
static inline int nj_dma_id_done(uint32_t id) {
  return ((*nj_dma_reg(NJ_DMA_DONE_ID) - id) & 0xffffu) < 0x8000u;
}

/* Polls XFER_STATUS until transfer `id` completes; returns 0 when done, else the cause.
 * Valid while fewer than 16 later transfers were launched since `id`. */
static inline uint32_t nj_dma_wait_id(uint32_t id) {
  for (;;) {
    const uint32_t s = *nj_dma_reg(NJ_DMA_XFER_STATUS + 4u * (id & 15u));
    const uint32_t state = (s >> 16) & 3u;
    if ((s & 0xffffu) == (id & 0xffffu) && state >= 2u) return state == 3u ? (s >> 24) & 0xfu : 0u;
  }
}

/* Enables set `set`'s interrupt sources (NJ_DMA_IRQ_DONE, NJ_DMA_IRQ_ERR) and mie bit 18. */
static inline void nj_dma_irq_enable(unsigned set, uint32_t mask) {
  *nj_dma_set_reg(set, NJ_DMA_IRQ_ENABLE) = mask;
  __asm__ volatile("csrs mie, %0" ::"r"(1u << NJ_DMA_MIP_BIT));
}

/* Sleeps in wfi until set `set` reports a completion, clears the events and returns the
 * IRQ_STATUS bits seen. The hart wakes on the level of its DMA interrupt. */
static inline uint32_t nj_dma_wait_irq(unsigned set) {
  uint32_t s;
  while (((s = *nj_dma_set_reg(set, NJ_DMA_IRQ_STATUS)) & NJ_DMA_IRQ_DONE) == 0) {
    __asm__ volatile("wfi");
  }
  *nj_dma_set_reg(set, NJ_DMA_IRQ_CLEAR) = s;
  return s;
}

static inline void nj_dma_abort(uint32_t id) { *nj_dma_reg(NJ_DMA_ABORT) = id; }

#endif
