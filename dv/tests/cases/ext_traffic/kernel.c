/* ext_traffic: code and data in external memory, reached through the L1 refills and the
 * core's data port over the narrow AXI master, whose memory agent applies random
 * backpressure, latency and an SLVERR range (plusargs.txt).
 *
 * Every hart calls ext_compute (code in .ext.text) several times: integer work on its row of
 * ext_data (loads and stores over the narrow master) and FP work on TCDM data (FP loads and
 * stores reach the TCDM only). It then calls
 * ext_bad, placed in the SLVERR range: the refill error must raise a precise instruction
 * access fault (mcause 1, mtval and mepc the function's address), which the test's trap
 * handler records before it returns to the caller. The results go to TCDM (final-memory
 * scoreboard); main returns 0 when the fault was seen as expected. */
#include <stdint.h>

#include "nj_kernel_regs.h"

#define ROW 32

__attribute__((section(".ext.data"))) volatile uint32_t ext_data[8][ROW] = {{1, 2, 3}};
/* FP loads and stores reach the TCDM only (core chapter): the FP data stays there. */
volatile double ext_fp[8][8] = {{0.5, 1.5}};

uint32_t res_sum[8] = {1};
double res_fp[8] = {1.0};
uint32_t fault_cause[8] = {7};
uint32_t fault_tval[8] = {7};
uint32_t fault_epc[8] = {7};

__attribute__((section(".ext.text"), noinline)) uint32_t ext_compute(uint32_t h, uint32_t k)
{
    uint32_t s = k * 2654435761u + h;
    for (uint32_t i = 0; i < ROW; i++) {
        uint32_t v = ext_data[h][i];
        s = (s ^ v) * 31u + i;
        ext_data[h][i] = v + s;
    }
#if NJ_FLEN == 64
    for (uint32_t i = 0; i < 8; i++) {
        ext_fp[h][i] = ext_fp[h][i] * 1.25 + (double)(s & 0xff);
    }
#endif
    return s;
}

__attribute__((section(".ext.bad"), noinline)) uint32_t ext_bad(uint32_t h)
{
    return h + 1u;
}

/* Trap handler: records the fault and returns to the caller of the faulting function
 * (the fault is taken on its first instruction, so ra holds the return address). */
__attribute__((naked, aligned(4))) void ext_trap(void)
{
    __asm__ volatile(
        "csrr t0, mhartid\n"
        "slli t0, t0, 2\n"
        "la t1, fault_cause\n"
        "add t1, t1, t0\n"
        "csrr t2, mcause\n"
        "sw t2, 0(t1)\n"
        "la t1, fault_tval\n"
        "add t1, t1, t0\n"
        "csrr t2, mtval\n"
        "sw t2, 0(t1)\n"
        "la t1, fault_epc\n"
        "add t1, t1, t0\n"
        "csrr t2, mepc\n"
        "sw t2, 0(t1)\n"
        "li a0, 0\n"
        "csrw mepc, ra\n"
        "mret\n");
}

int main(uint32_t h)
{
    uint32_t s = 0;
    uint32_t r;
    for (uint32_t k = 0; k < 3; k++) {
        s += ext_compute(h, k);
    }
    res_sum[h] = s;
#if NJ_FLEN == 64
    res_fp[h] = ext_fp[h][3];
#endif
    __asm__ volatile("csrw mtvec, %0" : : "r"(ext_trap));
    r = ext_bad(h);
    if (r != 0) {
        return 0x41;
    }
    if (fault_cause[h] != 1u) {
        return 0x42;
    }
    if (fault_tval[h] != (uint32_t)(uintptr_t)ext_bad || fault_epc[h] != fault_tval[h]) {
        return 0x43;
    }
    return 0;
}
