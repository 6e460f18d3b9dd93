/* Host program of frep_b2b: wakes hart 0, checks its EOC code and prints the windows of
 * one loop and of two back-to-back loops and the bubble between the two loops. */
#include "../../common/nj_result_host.h"

static const nj_figure_t figs[] = {
    {"frep_b2b_single_loop_cycles", "cycles", 0, -1, 1.0, 1.0, 0.0},
    {"frep_b2b_two_loops_cycles", "cycles", 1, -1, 1.0, 1.0, 0.0},
    {"frep_b2b_bubble_cycles", "cycles", 2, -1, 1.0, 0.0, 0.0},
    {"frep_b2b_single_fpu_busy", "cycles", 3, -1, 1.0, 128.0, 128.0},
    {"frep_b2b_two_loops_fpu_busy", "cycles", 4, -1, 1.0, 128.0, 128.0},
};

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 2000000u, figs, sizeof(figs) / sizeof(figs[0]));
}
