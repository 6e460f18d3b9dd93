/* Host program of stream_nofence: wakes hart 0, checks its EOC code (each unfenced load
 * returned the old or the streamed value, and every element is streamed after a later
 * fence) and prints which value the two unfenced loads saw (1: streamed, 0: old). */
#include "../../common/nj_result_host.h"

static const nj_figure_t figs[] = {
    {"stream_nofence_first_saw_streamed", "bool", 1, -1, 1.0, 1.0, 0.0},
    {"stream_nofence_last_saw_streamed", "bool", 2, -1, 1.0, 1.0, 0.0},
};

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 2000000u, figs, sizeof(figs) / sizeof(figs[0]));
}
