/* Host program of simd_fp32_ops: wakes hart 0 and checks its EOC code (the kernel compares
 * every SIMD result and its flags with softfloatpy). */
#include "../../common/nj_result_host.h"

int nj_host_main(const nj_host_env_t *env) { return nj_result_host(env, 0x1u, 2000000u, 0, 0); }
