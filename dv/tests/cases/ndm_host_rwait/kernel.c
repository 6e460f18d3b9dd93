/* ndm_host_rwait: kernel of the test of an ndmreset while a host read's R beat waits for
 * RREADY.
 *
 * The harts stay parked (never woken). rw_buf holds the words the host writes with known
 * values and reads one at a time with RREADY held low across the ndmreset. */
#include <stdint.h>

volatile uint64_t rw_buf[8] __attribute__((aligned(64)));

int main(uint32_t hart)
{
    (void)hart;
    return 0;
}
