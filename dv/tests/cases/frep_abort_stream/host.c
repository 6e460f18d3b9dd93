/* Host program of frep_abort_stream: wakes hart 0 and checks its EOC code (the kernel
 * checks the partial sum before the stream error, the abort cause and a clean second
 * loop); prints the partial sum and nj_fpstat after the abort. */
#include "../../common/nj_result_host.h"

static const nj_figure_t figs[] = {
    {"frep_abort_stream_partial_sum", "value", 0, -1, 1.0, 1.0, 0.0},
    {"frep_abort_stream_fpstat", "value", 1, -1, 1.0, 1.0, 0.0},
};

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 2000000u, figs, sizeof(figs) / sizeof(figs[0]));
}
