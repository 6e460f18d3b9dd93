/* qch_mtime_stopped: kernel of the Q-channel test of mtime and the timer interrupt while
 * the SoC has stopped the cluster clock.
 *
 * Hart 0 reads mtime (the time CSRs), sets its mtimecmp to mtime + timer_delta (written by
 * the host before the wake; high half all ones first, then low, then high), stores that
 * value in timer_cmp, enables the machine timer interrupt (mie.MTIE, mstatus.MIE) with its
 * own handler and sleeps in WFI until the handler has run once. The handler records mcause
 * and the time CSRs at its entry (trap_cause, trap_mtime), disables MTIE, sets mtimecmp to
 * all ones and counts the interrupt. Then hart 0 stores irq_seen and returns 0. Other harts
 * return at once. */
#include <stdint.h>

#include "nj_kernel_regs.h"

#define MIE_MTIE (1u << 7)

volatile uint32_t timer_delta = 1000u;
volatile uint64_t timer_cmp = 1u;
volatile uint64_t trap_mtime = 1u;
volatile uint32_t trap_cause = 1u;
volatile uint32_t irq_count;
volatile uint32_t irq_seen;

static inline uint64_t read_time(void)
{
    uint32_t hi;
    uint32_t lo;
    uint32_t hi2;
    do {
        __asm__ volatile("csrr %0, timeh" : "=r"(hi));
        __asm__ volatile("csrr %0, time" : "=r"(lo));
        __asm__ volatile("csrr %0, timeh" : "=r"(hi2));
    } while (hi != hi2);
    return ((uint64_t)hi << 32) | lo;
}

static inline void write_mtimecmp(uint64_t v)
{
    volatile uint32_t *cmp = (volatile uint32_t *)(NJ_CTRL_BASE + NJ_CTRL_MTIMECMP);
    cmp[1] = 0xffffffffu;
    cmp[0] = (uint32_t)v;
    cmp[1] = (uint32_t)(v >> 32);
}

__attribute__((interrupt("machine"), aligned(4))) void timer_handler(void)
{
    uint32_t cause;
    __asm__ volatile("csrr %0, mcause" : "=r"(cause));
    trap_mtime = read_time();
    trap_cause = cause;
    __asm__ volatile("csrc mie, %0" : : "r"(MIE_MTIE));
    write_mtimecmp(~0ull);
    irq_count = irq_count + 1u;
}

int main(uint32_t hart)
{
    uint64_t cmp;
    if (hart != 0) {
        return 0;
    }
    __asm__ volatile("csrw mtvec, %0" : : "r"((uint32_t)&timer_handler));
    cmp = read_time() + timer_delta;
    write_mtimecmp(cmp);
    timer_cmp = cmp;
    __asm__ volatile("csrs mie, %0" : : "r"(MIE_MTIE));
    __asm__ volatile("csrsi mstatus, 8");
    while (irq_count == 0) {
        __asm__ volatile("wfi");
    }
    __asm__ volatile("csrci mstatus, 8");
    irq_seen = irq_count;
    return 0;
}
