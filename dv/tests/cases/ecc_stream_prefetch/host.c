/* Host program of ecc_stream_prefetch: wakes hart 0 and checks its EOC code (the kernel
 * checks the sums, the stream status and the ECC log); prints the partial sum and nj_fpstat. */
#include "../../common/nj_result_host.h"

static const nj_figure_t figs[] = {
    {"ecc_stream_prefetch_sum", "value", 0, -1, 1.0, 1.0, 0.0},
    {"ecc_stream_prefetch_fpstat", "value", 1, -1, 1.0, 1.0, 0.0},
};

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 2000000u, figs, sizeof(figs) / sizeof(figs[0]));
}
