/* Host program of frep_ldst: wakes hart 0 and checks its EOC code (the kernel compares
 * the FP load/store loop with NumPy and checks the traps of loads and stores in a body). */
#include "../../common/nj_result_host.h"

int nj_host_main(const nj_host_env_t *env) { return nj_result_host(env, 0x1u, 2000000u, 0, 0); }
