/* qch_dma_drain: kernel of the Q-channel test with DMA bursts outstanding. The harts only
 * run after the host phase (they return at once); the image holds the TCDM source and
 * destination buffers of the host's DMA transfers. */
#include <stdint.h>

uint8_t dma_src[4096] __attribute__((aligned(64))) = {1, 2, 3, 4, 5, 6, 7, 8};
uint8_t dma_dst[8192] __attribute__((aligned(64))) = {9};

int main(uint32_t hart)
{
    (void)hart;
    return 0;
}
