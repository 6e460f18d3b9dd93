/* dma_errors: hart 0 launches a refused descriptor (zero length) and a read from the
 * SLVERR range of the DMA port's memory (0x8015_0000), sleeps in wfi on its DMA interrupt
 * and checks IRQ_STATUS (done and err), XFER_STATUS (failed, cause 5), and that its next
 * transfer completes. Returns 0 or a code naming the first check that failed. */
#include <stdint.h>

#include "nj_dma_kernel.h"

uint8_t hart_buf[512] __attribute__((aligned(64)));

int main(unsigned h) {
  uint32_t id, s, cause;
  if (h != 0) return 0;
  id = nj_dma_launch_1d(0, (uint32_t)(uintptr_t)hart_buf, 0x80150000u, 0);
  if (!nj_dma_is_error(id) || nj_dma_error_cause(id) != 1) return 0x31;
  *nj_dma_set_reg(0, NJ_DMA_IRQ_CLEAR) = NJ_DMA_IRQ_DONE | NJ_DMA_IRQ_ERR;
  nj_dma_irq_enable(0, NJ_DMA_IRQ_DONE | NJ_DMA_IRQ_ERR);
  id = nj_dma_launch_1d(0, (uint32_t)(uintptr_t)hart_buf, 0x80150000u, 256);
  if (nj_dma_is_error(id)) return 0x32;
  s = nj_dma_wait_irq(0);
  if (s != (NJ_DMA_IRQ_DONE | NJ_DMA_IRQ_ERR)) return 0x33;
  cause = nj_dma_wait_id(id);
  if (cause != 5) return 0x40 | cause;
  id = nj_dma_launch_1d(0, (uint32_t)(uintptr_t)&hart_buf[256], 0x80160000u, 256);
  if (nj_dma_is_error(id)) return 0x34;
  if (nj_dma_wait_id(id) != 0) return 0x35;
  return 0;
}

/* Buffers of the host's transfers (in .bss, written whole by the image load). */
#define ABORT_BYTES_K (NJ_NUM_HARTS == 2 ? 8192 : 32768)
uint8_t err_buf[8192] __attribute__((aligned(64)));
uint8_t good_buf[4096] __attribute__((aligned(64)));
uint8_t abort_buf[ABORT_BYTES_K] __attribute__((aligned(64)));
