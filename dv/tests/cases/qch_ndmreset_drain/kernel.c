/* qch_ndmreset_drain: kernel of the Q-channel test after an ndmreset under a host write
 * that owed its W beats.
 *
 * The harts stay parked while the host runs the Q-channel and ndmreset steps. At the end
 * hart 0 is woken: it adds the four words the host wrote into done_buf (a 4-beat burst
 * after the ndmreset), stores the sum in done_sum and returns 0. Other harts return at
 * once. burst_buf is the target of the host's completed 4-beat burst before the ndmreset,
 * held_buf the target of the write whose W beats the host owes across the ndmreset (each
 * word keeps its initial value or takes the write's; the host then writes the initial
 * words again). */
#include <stdint.h>

volatile uint64_t burst_buf[4] __attribute__((aligned(32))) = {1u, 2u, 3u, 4u};
volatile uint64_t held_buf[4] __attribute__((aligned(32))) = {0x1111u, 0x2222u, 0x3333u,
                                                               0x4444u};
/* Initialized data (not .bss, which hart 0 clears at its start, after the host's write). */
volatile uint64_t done_buf[4] __attribute__((aligned(32))) = {0x5au, 0x5au, 0x5au, 0x5au};
volatile uint64_t done_sum = 0x5au;

int main(uint32_t hart)
{
    if (hart != 0) {
        return 0;
    }
    done_sum = done_buf[0] + done_buf[1] + done_buf[2] + done_buf[3];
    return 0;
}
