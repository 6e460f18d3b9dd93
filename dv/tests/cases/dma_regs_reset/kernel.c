/* dma_regs_reset: kernel of the DMA register reset test. The harts stay parked (a woken
 * hart returns at once); the host drives the DMA through the staging sets.
 *
 * src_pat is the TCDM source of the TCDM-to-AXI transfers (the host writes its pattern after
 * every image load), dst_rows the TCDM destination of the AXI-to-TCDM transfer that a reset
 * cuts, dst_final the destination of the transfer launched from a hart's set after the
 * resets. All are initialized data, so every image load rewrites them (partial writes of a
 * transfer cut by a reset go). */
#include <stdint.h>

#define SRC_BYTES 2048
#define ROWS_BYTES 2112
#define FINAL_BYTES 512

uint8_t src_pat[SRC_BYTES] __attribute__((aligned(64))) = {1};
uint8_t dst_rows[ROWS_BYTES] __attribute__((aligned(64))) = {1};
uint8_t dst_final[FINAL_BYTES] __attribute__((aligned(64))) = {1};

int main(uint32_t hart)
{
    (void)hart;
    return 0;
}
