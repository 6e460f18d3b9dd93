/* Host program of frep_sync_stall: wakes hart 0, checks its EOC code (values and order of
 * the compare, convert and move behind the loop) and prints the measured stall of the
 * compare's consumer while the loop replays, the same latency with the FP subsystem idle
 * and the cycles of the integer loop that ran during the replay. The integer loop must
 * finish before the FP loop (at most a quarter of the FP loop's cycles). */
#include "../../common/nj_result_host.h"

static const nj_figure_t figs[] = {
    {"frep_sync_stall_cycles", "cycles", 0, -1, 1.0, 1.0, 0.0},
    {"frep_sync_idle_latency_cycles", "cycles", 1, -1, 1.0, 1.0, 0.0},
    {"frep_sync_int_loop_cycles", "cycles", 2, -1, 1.0, 0.0, 200.0},
};

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 2000000u, figs, sizeof(figs) / sizeof(figs[0]));
}
