/*
 * Host program of axpy: loads the image, wakes hart 0, waits for EOC and checks y against
 *   - the fused result from softfloatpy (bit for bit),
 *   - NumPy's wide-format reference within the bound derived in gen.py,
 *   - the model's memory (bit for bit, when a model runs).
 * Prints PERF axpy_loop_cycles and PERF axpy_fpu_utilization (FPU-busy cycles of hart 0 over
 * the loop's cycles, both from the kernel's measurement window).
 */
#include "../../../sw/nj_kernel_host.h"
#include "expected.h"

static double got[AXPY_N];
static uint8_t raw[AXPY_N * AXPY_ESIZE];

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  unsigned exact_bad = 0;
  if (nj_kh_run(&k, env, 0x1u)) return nj_kh_close(&k);
  if (nj_kh_read_raw(&k, NJ_SYM_axpy_y, sizeof(raw), raw)) return nj_kh_close(&k);
  nj_kh_elems(raw, AXPY_N, AXPY_ESIZE, got);
  for (unsigned i = 0; i < AXPY_N; i++) {
    if (got[i] != axpy_fused[i] && exact_bad++ == 0) {
      snprintf(k.msg, sizeof(k.msg), "y[%u] = %.17g, fused reference %.17g", i, got[i],
               axpy_fused[i]);
      nj_kh_fail(&k, k.msg);
    }
  }
  printf("HOST: axpy: %u of %u elements differ from the fused reference\n", exact_bad, AXPY_N);
  nj_kh_check_tol(&k, "y", got, axpy_ref, axpy_tol, AXPY_N);
  nj_kh_check_model(&k, "y", NJ_SYM_axpy_y, raw, sizeof(raw));
  nj_kh_perf(&k, "axpy", 0x1u, nj_kh_read_u32(&k, NJ_SYM_axpy_loop_cycles));
  return nj_kh_close(&k);
}
