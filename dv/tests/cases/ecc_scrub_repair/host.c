/* Host program of ecc_scrub_repair: wakes hart 0, checks its EOC code (the kernel checks
 * the repair and the sweep time) and prints the sweep time of the whole TCDM at the default
 * SCRUB_INTERVAL (second sweep, and the first one from the enable). */
#include "../../common/nj_result_host.h"

static const nj_figure_t figs[] = {
    {"scrub_sweep_cycles", "cycles", 0, -1, 1.0, 131072.0 - 64.0, 131072.0 + 64.0},
    {"scrub_first_sweep_cycles", "cycles", 1, -1, 1.0, 1.0, 0.0},
};

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 20000000u, figs, sizeof(figs) / sizeof(figs[0]));
}
