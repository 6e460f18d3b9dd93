/* ndm_host_full: kernel of the test of an ndmreset while the path behind the host slave is
 * full.
 *
 * The harts stay parked (never woken). fl_buf is two 4 KiB pages of TCDM: the host's
 * single-beat writes whose W beats it holds target the first page, its 8-beat writes whose
 * B it holds the second; the host's last plain access uses a word at the end of the second. */
#include <stdint.h>

volatile uint64_t fl_buf[1024] __attribute__((aligned(4096)));

int main(uint32_t hart)
{
    (void)hart;
    return 0;
}
