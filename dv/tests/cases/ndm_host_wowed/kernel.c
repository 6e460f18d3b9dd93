/* ndm_host_wowed: kernel of the test of an ndmreset while a host write owes its W beats.
 *
 * The harts stay parked (never woken). wo_buf is two 4 KiB pages of TCDM: the host's write
 * whose W beats it owes across the ndmreset targets the first page (A), the write it makes
 * after the reset the second (A + 4 KiB). */
#include <stdint.h>

volatile uint64_t wo_buf[1024] __attribute__((aligned(4096)));

int main(uint32_t hart)
{
    (void)hart;
    return 0;
}
