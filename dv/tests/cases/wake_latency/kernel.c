/* wake_latency: kernel of the top-level wake-latency test.
 *
 * Hart 0 enables the machine software interrupt (mie.MSIE, mstatus.MIE) with its own
 * handler, then WAKES times sleeps in WFI until the handler has counted the next wake. The
 * host raises MSIP[0] while the hart sleeps (its core clock gated); the handler clears
 * MSIP[0] and counts. wake_count ends at WAKES. Other harts return at once. */
#include <stdint.h>

#include "nj_kernel_regs.h"

#define WAKES 4u

volatile uint32_t wake_count;

__attribute__((interrupt("machine"), aligned(4))) void wake_handler(void)
{
    *(volatile uint32_t *)(NJ_CTRL_BASE + NJ_CTRL_MSIP) = 0;
    wake_count = wake_count + 1u;
}

int main(uint32_t hart)
{
    if (hart != 0) {
        return 0;
    }
    __asm__ volatile("csrw mtvec, %0" : : "r"((uint32_t)&wake_handler));
    __asm__ volatile("csrs mie, %0" : : "r"(1u << 3));
    __asm__ volatile("csrsi mstatus, 8");
    for (uint32_t k = 0; k < WAKES; k++) {
        while (wake_count == k) {
            __asm__ volatile("wfi");
        }
    }
    __asm__ volatile("csrci mstatus, 8");
    return 0;
}
