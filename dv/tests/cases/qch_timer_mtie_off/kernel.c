/* qch_timer_mtie_off: kernel of the Q-channel test of a timer left pending with mie.MTIE 0.
 *
 * Hart 0 installs one handler for the machine timer and software interrupts and enables
 * both (mie.MTIE, mie.MSIE, mstatus.MIE). Phase 1: it sets its mtimecmp to mtime +
 * timer_delta_1 (written by the host before the wake; high half all ones first, then low,
 * then high) and sleeps in WFI until the timer handler has run. The timer handler records
 * mcause and the time CSRs at its entry and clears mie.MTIE; it leaves mtimecmp in the past.
 * Hart 0 records mip.MTIP (mip_mtip_1), sets phase to 1 and sleeps in WFI until the
 * software interrupt handler (MSIP[0] raised by the host; the handler clears it) has run.
 * It records mip.MTIP again (mip_mtip_2). Phase 2: it sets its mtimecmp to mtime +
 * timer_delta_2, stores it in timer_cmp, sets mie.MTIE, sets phase to 2 and sleeps in WFI
 * until the timer handler has run a second time. Then it stores irq_seen and returns 0.
 * Other harts return at once. */
#include <stdint.h>

#include "nj_kernel_regs.h"

#define MIE_MSIE (1u << 3)
#define MIE_MTIE (1u << 7)
#define MIP_MTIP (1u << 7)
#define MCAUSE_MSI 0x80000003u

volatile uint32_t timer_delta_1 = 1000u;
volatile uint32_t timer_delta_2 = 1000u;
volatile uint64_t timer_cmp_1 = 1u;
volatile uint64_t timer_cmp = 1u;
volatile uint64_t trap_mtime_1 = 1u;
volatile uint64_t trap_mtime = 1u;
volatile uint32_t trap_cause_1 = 1u;
volatile uint32_t trap_cause = 1u;
volatile uint32_t irq_count;
volatile uint32_t msi_count;
volatile uint32_t mip_mtip_1 = 2u;
volatile uint32_t mip_mtip_2 = 2u;
volatile uint32_t phase;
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

static inline uint32_t read_mtip(void)
{
    uint32_t mip;
    __asm__ volatile("csrr %0, mip" : "=r"(mip));
    return (mip & MIP_MTIP) != 0 ? 1u : 0u;
}

__attribute__((interrupt("machine"), aligned(4))) void irq_handler(void)
{
    uint32_t cause;
    uint64_t t;
    __asm__ volatile("csrr %0, mcause" : "=r"(cause));
    if (cause == MCAUSE_MSI) {
        *(volatile uint32_t *)(NJ_CTRL_BASE + NJ_CTRL_MSIP) = 0;
        msi_count = msi_count + 1u;
        return;
    }
    t = read_time();
    __asm__ volatile("csrc mie, %0" : : "r"(MIE_MTIE));
    if (irq_count == 0) {
        trap_mtime_1 = t;
        trap_cause_1 = cause;
    } else {
        trap_mtime = t;
        trap_cause = cause;
    }
    irq_count = irq_count + 1u;
}

int main(uint32_t hart)
{
    uint64_t cmp;
    if (hart != 0) {
        return 0;
    }
    __asm__ volatile("csrw mtvec, %0" : : "r"((uint32_t)&irq_handler));
    cmp = read_time() + timer_delta_1;
    write_mtimecmp(cmp);
    timer_cmp_1 = cmp;
    __asm__ volatile("csrs mie, %0" : : "r"(MIE_MTIE | MIE_MSIE));
    __asm__ volatile("csrsi mstatus, 8");
    while (irq_count == 0) {
        __asm__ volatile("wfi");
    }
    mip_mtip_1 = read_mtip();
    phase = 1u;
    while (msi_count == 0) {
        __asm__ volatile("wfi");
    }
    mip_mtip_2 = read_mtip();
    cmp = read_time() + timer_delta_2;
    write_mtimecmp(cmp);
    timer_cmp = cmp;
    __asm__ volatile("csrs mie, %0" : : "r"(MIE_MTIE));
    phase = 2u;
    while (irq_count == 1u) {
        __asm__ volatile("wfi");
    }
    __asm__ volatile("csrci mstatus, 8");
    irq_seen = irq_count;
    return 0;
}
