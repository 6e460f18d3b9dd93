/* qch_reset_stopped: kernel of the test of the Q-channel's reset into Q_STOPPED.
 *
 * Hart 0 spins SPIN_ITERATIONS iterations of a loop with a data dependence, stores the
 * result in spin_result and returns 0; the start-up code then writes EOC and the hart
 * sleeps in WFI. Other harts return at once. */
#include <stdint.h>

#include "../../common/nj_spin_kernel.h"

#define SPIN_ITERATIONS 2000u

volatile uint32_t spin_result;

int main(uint32_t hart)
{
    if (hart != 0) {
        return 0;
    }
    spin_result = nj_spin(3, 7u, SPIN_ITERATIONS);
    return 0;
}
