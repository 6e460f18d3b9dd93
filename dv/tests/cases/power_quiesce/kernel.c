/* power_quiesce: kernel of the power controller's bring-up test.
 *
 * Hart 0 spins for SPIN_ITERATIONS iterations of a loop with a data dependence (several
 * thousand cycles, so a quiesce request issued right after the wake finds it running),
 * stores the loop's result in spin_result and returns 0; the start-up code then writes the
 * EOC register and the hart sleeps in WFI. Other harts return at once. */
#include <stdint.h>

#define SPIN_ITERATIONS 4000u

volatile uint32_t spin_result;

int main(uint32_t hart)
{
    uint32_t x = 1;
    if (hart != 0) {
        return 0;
    }
    for (uint32_t i = 0; i < SPIN_ITERATIONS; i++) {
        x = x * 3u + i;
    }
    spin_result = x;
    return 0;
}
