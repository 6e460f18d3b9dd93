/* ndm_host_rburst: kernel of the test of an ndmreset under a 256-beat host read.
 *
 * The harts stay parked (never woken). rb_buf is the TCDM region the host writes with a
 * known pattern and reads back in one INCR burst of 256 64-bit beats (2 KiB, within one
 * 4 KiB page) while the debugger resets the cluster. */
#include <stdint.h>

volatile uint64_t rb_buf[256] __attribute__((aligned(4096)));

int main(uint32_t hart)
{
    (void)hart;
    return 0;
}
