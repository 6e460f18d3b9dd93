/* dma_copy: every hart moves data with its own staging set.
 *
 * Hart h: (a) 1-D TCDM-to-AXI of 300 + 13h bytes from hart_src[h] + h to the DMA port's
 * memory at 0x8001_4000 + 0x800h + 3h + 1, waiting by polling XFER_STATUS; (b) 2-D
 * AXI-to-TCDM of those bytes back, 8 rows of 24 bytes (source contiguous, destination
 * stride 40) into hart_dst[h] + 5, waiting in wfi on its DMA interrupt; (c) 3-D AXI-to-TCDM
 * from never-written memory (fill pattern) at 0x8002_0000 + 0x1000h + 9: 3 planes of 4 rows
 * of 17 bytes, source strides 64 and 512, destination strides 20 and -100, into
 * hart_dst[h] + 600. Returns 0, or 0x10 | cause of the first failed transfer, or 0x20 |
 * cause of a refused launch. The host checks hart_dst against its own reference. */
#include <stdint.h>

#define DMA_COPY_KERNEL
#include "data.h"
#include "nj_dma_kernel.h"

uint8_t hart_dst[DMA_COPY_HARTS][1024] __attribute__((aligned(64)));
uint8_t host_dst[8192] __attribute__((aligned(64)));
volatile uint32_t hart_ids[DMA_COPY_HARTS][4];

#define EXT_A(h) (0x80014000u + 0x800u * (h) + 3u * (h) + 1u)
#define EXT_C(h) (0x80020000u + 0x1000u * (h) + 9u)

int main(unsigned h) {
  uint32_t id, cause;
  if (h >= DMA_COPY_HARTS) return 0;
  id = nj_dma_launch_1d(h, EXT_A(h), (uint32_t)(uintptr_t)&hart_src[h][h], 300u + 13u * h);
  hart_ids[h][0] = id;
  if (nj_dma_is_error(id)) return 0x20 | nj_dma_error_cause(id);
  cause = nj_dma_wait_id(id);
  if (cause) return 0x10 | cause;

  /* (a) set IRQ_STATUS.done already: clear it before waiting on (b)'s interrupt. */
  *nj_dma_set_reg(h, NJ_DMA_IRQ_CLEAR) = NJ_DMA_IRQ_DONE | NJ_DMA_IRQ_ERR;
  nj_dma_irq_enable(h, NJ_DMA_IRQ_DONE | NJ_DMA_IRQ_ERR);
  id = nj_dma_launch_3d(h, (uint32_t)(uintptr_t)&hart_dst[h][5], EXT_A(h), 24, 8, 24, 40, 1, 0,
                        0);
  hart_ids[h][1] = id;
  if (nj_dma_is_error(id)) return 0x20 | nj_dma_error_cause(id);
  nj_dma_wait_irq(h);
  cause = nj_dma_wait_id(id);
  if (cause) return 0x10 | cause;

  id = nj_dma_launch_3d(h, (uint32_t)(uintptr_t)&hart_dst[h][600], EXT_C(h), 17, 4, 64, 20, 3,
                        512, -100);
  hart_ids[h][2] = id;
  if (nj_dma_is_error(id)) return 0x20 | nj_dma_error_cause(id);
  cause = nj_dma_wait_id(id);
  if (cause) return 0x10 | cause;
  return 0;
}
