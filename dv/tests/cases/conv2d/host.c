/*
 * Host program of conv2d: loads the image, wakes every hart, waits for EOC and checks the
 * 32x32 output against NumPy's reference within the bound derived in gen.py and against the
 * model's memory (bit for bit). Prints PERF conv2d_loop_cycles and PERF
 * conv2d_fpu_utilization (FPU-busy counters of all harts over harts x loop cycles).
 */
#include "../../../sw/nj_kernel_host.h"
#include "expected.h"

static double got[CONV_OH * CONV_OW];
static uint8_t raw[CONV_OH * CONV_OW * CONV_ESIZE];

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  const uint32_t mask = (1u << (env->cfg_sel == 0 ? 8 : 2)) - 1u;
  const unsigned n = CONV_OH * CONV_OW;
  if (nj_kh_run(&k, env, mask)) return nj_kh_close(&k);
  if (nj_kh_read_raw(&k, NJ_SYM_conv_out, sizeof(raw), raw)) return nj_kh_close(&k);
  nj_kh_elems(raw, n, CONV_ESIZE, got);
  nj_kh_check_tol(&k, "out", got, conv_ref, conv_tol, n);
  nj_kh_check_model(&k, "out", NJ_SYM_conv_out, raw, sizeof(raw));
  nj_kh_perf(&k, "conv2d", mask, nj_kh_read_u32(&k, NJ_SYM_conv_loop_cycles));
  return nj_kh_close(&k);
}
