/*
 * dbg_halt_fp_wait_frep: a halt request while execute waits behind the FP subsystem (debug
 * chapter, "FP subsystem and FREP on halt"); steps and checks in nj_dbg_fp_wait_host.h.
 *  case frep: frep.o with rs1 = 200000 and a body of one fadd, then a fence that waits in
 *  execute for the FP subsystem; the halt request 200 cycles after the loop starts must
 *  abort the loop (the sequencer holds it) and halt the hart within 64 cycles at its port
 *  (README: 13 cycles for a running FREP loop; the margin covers the fence's wait
 *  for FP idle). dpc = fpw_after_fence (the fence waited in execute as the request came).
 * Both configurations. PERF dbg_halt_fp_wait_frep_cycles: the hart's halt latency
 * (estimate from the debugger's view less the baseline's DMI share).
 */
#include <stdint.h>

#include "../../common/nj_dbg_fp_wait_host.h"
#include "kernel_syms.h"
#include "nj_host_env.h"

int nj_host_main(const nj_host_env_t *env)
{
    const struct fpw_case k = {
        .name = "frep",
        .reps = 200001u,
        .list = 0u,
        .acc = 4u,
        .delay = 200u,
        .lat_min = 0u,
        .lat_max = 64u,
        .sym_start = NJ_SYM__start,
        .sym_flags = NJ_SYM_fpw_flags,
        .sym_spin0 = NJ_SYM_spin0,
        .sym_spin0_end = NJ_SYM_spin0_end,
        .sym_after_fence = NJ_SYM_fpw_after_fence,
        .sym_list = 0u,
        .sym_result = NJ_SYM_fpw_result,
    };
    return fpw_run(env, &k);
}
