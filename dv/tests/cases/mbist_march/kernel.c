/* mbist_march: the test bench's MBIST driver (+nj_mbist, tb_top) runs a March C- over every
 * row of every bank through the mbist_* ports before the host starts, then writes two raw
 * words with inconsistent check bits at row 300 of banks 1 (one data bit) and 2 (two data
 * bits). The kernel does nothing (hart 0 returns 0); the host program reads both words
 * through the normal path (see host.c). */
#include <stdint.h>

int main(uint32_t hart) {
  (void)hart;
  return 0;
}
