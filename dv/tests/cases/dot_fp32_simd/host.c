/* Host program of dot_fp32_simd: wakes hart 0, checks its EOC code (the kernel compares
 * its result with softfloatpy and NumPy) and prints the loop cycles, the FPU-busy cycles,
 * the flops per cycle (4 per vfmadd.s) and the FPU operations per cycle. */
#include "../../common/nj_result_host.h"

static const nj_figure_t figs[] = {
    {"dot_fp32_simd_loop_cycles", "cycles", 0, -1, 1.0, 1.0, 0.0},
    {"dot_fp32_simd_fpu_busy_cycles", "cycles", 1, -1, 1.0, 1.0, 0.0},
    {"dot_fp32_simd_flops_per_cycle", "flops/cycle", 2, 0, 1.0, 1.0, 0.0},
    {"dot_fp32_simd_fpu_ops_per_cycle", "ops/cycle", 1, 0, 1.0, 1.0, 0.0},
};

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 5000000u, figs, sizeof(figs) / sizeof(figs[0]));
}
