/* Host program of simd_illegal: wakes hart 0 and checks its EOC code (the kernel checks
 * which SIMD encodings trap as illegal instructions). */
#include "../../common/nj_result_host.h"

int nj_host_main(const nj_host_env_t *env) { return nj_result_host(env, 0x1u, 2000000u, 0, 0); }
