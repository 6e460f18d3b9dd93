/* qch_irq_stopped: kernel of the Q-channel test with an external interrupt while stopped.
 *
 * Hart 0 enables the machine external interrupt (mie.MEIE, mstatus.MIE) with its own
 * handler and sleeps in WFI until the handler has counted one interrupt; the handler
 * disables MEIE (the host lowers the line later). It then stores irq_seen and returns 0.
 * Other harts return at once. */
#include <stdint.h>

#include "nj_kernel_regs.h"

volatile uint32_t irq_count;
volatile uint32_t irq_seen;

__attribute__((interrupt("machine"), aligned(4))) void ext_handler(void)
{
    __asm__ volatile("csrc mie, %0" : : "r"(1u << 11));
    irq_count = irq_count + 1u;
}

int main(uint32_t hart)
{
    if (hart != 0) {
        return 0;
    }
    __asm__ volatile("csrw mtvec, %0" : : "r"((uint32_t)&ext_handler));
    __asm__ volatile("csrs mie, %0" : : "r"(1u << 11));
    __asm__ volatile("csrsi mstatus, 8");
    while (irq_count == 0) {
        __asm__ volatile("wfi");
    }
    __asm__ volatile("csrci mstatus, 8");
    irq_seen = irq_count;
    return 0;
}
