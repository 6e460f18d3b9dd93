/* ndm_stray_dma: kernel of the test of an ndmreset that drops DMA transfers while the SoC
 * still owes answers on the DMA port.
 *
 * The harts stay parked (a woken hart returns at once); the host drives the DMA. dst_a is
 * the TCDM destination of the dropped SoC-to-TCDM transfer, src_b the TCDM source of the
 * dropped TCDM-to-SoC transfer (the host writes its pattern after each image load), dst_c
 * the destination of the SoC-to-TCDM transfer after the release. All are initialized data,
 * so every image load rewrites them (the dropped transfer's partial writes into dst_a go). */
#include <stdint.h>

#define BUF_BYTES 2048

uint8_t dst_a[BUF_BYTES] __attribute__((aligned(64))) = {1};
uint8_t src_b[BUF_BYTES] __attribute__((aligned(64))) = {1};
uint8_t dst_c[BUF_BYTES] __attribute__((aligned(64))) = {1};

int main(uint32_t hart)
{
    (void)hart;
    return 0;
}
