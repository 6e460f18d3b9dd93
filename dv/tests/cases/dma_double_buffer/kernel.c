/* dma_double_buffer: all harts compute on one TCDM buffer while the DMA fills the other.
 *
 * The input (DB_K chunks of DB_CHUNK elements) lies in the DMA port's memory at
 * 0x8000_0000 (the host copied it there). Hart 0 loads chunk 0 into buf[0] and waits; then
 * for every chunk k it launches the load of chunk k+1 into buf[(k+1) % 2], and all harts
 * meet at the hardware barrier and compute out[k] = x * 0.5 + 0.25 on their slice of
 * buf[k % 2]; hart 0 waits for chunk k+1 (its wfi on the DMA interrupt) and all harts meet
 * again before buf[k % 2] is refilled. At the end hart 0 copies out to the memory at
 * 0x8010_0000 and records the loop's cycles. Returns 0 or 0x10 | DMA cause. */
#include <stdint.h>

#define DB_KERNEL
#include "data.h"
#include "nj_dma_kernel.h"

elem_t buf[2][DB_CHUNK] __attribute__((aligned(64)));
elem_t out[DB_K][DB_CHUNK] __attribute__((aligned(64)));
volatile uint32_t db_cycles;
volatile uint32_t db_status;

#define EXT_IN 0x80000000u
#define EXT_OUT 0x80100000u
#define CHUNK_BYTES (DB_CHUNK * sizeof(elem_t))

static inline void barrier(void) {
  (void)*(volatile uint32_t *)(uintptr_t)(NJ_CTRL_BASE + NJ_CTRL_BARRIER);
}

static uint32_t load(unsigned k) {
  return nj_dma_launch_1d(0, (uint32_t)(uintptr_t)buf[k % 2], EXT_IN + k * CHUNK_BYTES,
                          CHUNK_BYTES);
}

int main(unsigned h) {
  uint32_t id = 0, next = 0, t0 = 0, cause;
  if (h >= DB_HARTS) return 0;
  if (h == 0) {
    *nj_dma_set_reg(0, NJ_DMA_IRQ_CLEAR) = NJ_DMA_IRQ_DONE | NJ_DMA_IRQ_ERR;
    nj_dma_irq_enable(0, NJ_DMA_IRQ_DONE);
    __asm__ volatile("csrr %0, mcycle" : "=r"(t0));
    id = load(0);
    if (nj_dma_is_error(id)) db_status = 0x20 | nj_dma_error_cause(id);
    else if ((cause = nj_dma_wait_id(id)) != 0) db_status = 0x10 | cause;
  }
  for (unsigned k = 0; k < DB_K; k++) {
    if (h == 0 && k + 1 < DB_K && db_status == 0) {
      *nj_dma_set_reg(0, NJ_DMA_IRQ_CLEAR) = NJ_DMA_IRQ_DONE | NJ_DMA_IRQ_ERR;
      next = load(k + 1);
      if (nj_dma_is_error(next)) db_status = 0x20 | nj_dma_error_cause(next);
    }
    barrier();
    {
      const elem_t *x = &buf[k % 2][h * DB_M];
      elem_t *y = &out[k][h * DB_M];
      for (unsigned i = 0; i < DB_M; i++) y[i] = x[i] * (elem_t)0.5 + (elem_t)0.25;
    }
    if (h == 0 && k + 1 < DB_K && db_status == 0) {
      nj_dma_wait_irq(0);
      if ((cause = nj_dma_wait_id(next)) != 0) db_status = 0x10 | cause;
    }
    barrier();
  }
  if (h == 0) {
    uint32_t t1;
    __asm__ volatile("csrr %0, mcycle" : "=r"(t1));
    db_cycles = t1 - t0;
    id = nj_dma_launch_1d(0, EXT_OUT, (uint32_t)(uintptr_t)out, sizeof(out));
    if (!nj_dma_is_error(id) && (cause = nj_dma_wait_id(id)) != 0 && db_status == 0)
      db_status = 0x10 | cause;
    return (int)db_status;
  }
  return 0;
}
