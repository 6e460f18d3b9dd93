/* Host program of stream_fence: wakes hart 0, checks its EOC code (loads after the fence
 * see the streamed values) and prints the cycles the fence waited for the write stream. */
#include "../../common/nj_result_host.h"

static const nj_figure_t figs[] = {
    {"stream_fence_wait_cycles", "cycles", 0, -1, 1.0, 1.0, 0.0},
};

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 2000000u, figs, sizeof(figs) / sizeof(figs[0]));
}
