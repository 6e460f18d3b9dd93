/*
 * qch_reset_stopped: the cluster under a Q-channel controller that resets into Q_STOPPED
 * (the bench's agent with +qch_reset_stopped holds QREQn low before and through reset; AMBA
 * Low Power Interface Specification, Q-Channel interface, device reset).
 *
 *  1. The agent's monitor checks QACCEPTn and QDENY low during reset and the agent checks
 *     Q_STOPPED after it, then stops the cluster clock. The driver's first access (nj_open
 *     reads the identification registers) waits at the closed host gate and raises
 *     QACTIVE; the agent restarts the clock and raises QREQn, QACCEPTn rises (PERF
 *     qch_reset_stopped_exit_cycles, QREQn rising to QACCEPTn rising) and the access
 *     completes. The agent's status of that stop (op 3): QACTIVE seen, the stop ended by
 *     the agent, no host-slave response while QACCEPTn was low, the clock stopped.
 *  2. The image loads and hart 0 runs the spin kernel to its EOC; its result is compared
 *     with the model's memory.
 *  3. With hart 0 in WFI a quiesce is accepted and ended, and the Q-channel denial counter
 *     reads 0.
 * Without a design (stand-alone model run) the Q-channel steps are skipped.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "kernel_syms.h"

#define TIMEOUT 2000000u

int nj_host_main(const nj_host_env_t *env)
{
    const int design = design_runs();
    nj_perf_t perf;
    unsigned resp = 0;
    uint64_t s = 0;
    nj_t *c = host_open(env);
    if (c == NULL) {
        return 1;
    }
    if (design) {
        /* The first access has completed: the stop out of reset has ended. */
        s = qch_request(QCH_OP_STATUS, 0, &resp);
        printf("HOST: first access after the reset: QACTIVE %llu cluster cycles into the "
               "stop, status %llx\n",
               (unsigned long long)(s >> 32), (unsigned long long)(s & 0xfu));
        check((s & QCH_STATUS_QACTIVE) != 0, "reset stop: QACTIVE did not rise");
        check((s & QCH_STATUS_ENDED) != 0, "reset stop: not ended by the controller");
        check((s & QCH_STATUS_RESPONSE) == 0, "reset stop: host-slave response while stopped");
        check((s & QCH_STATUS_CLOCK_STOPPED) != 0, "reset stop: the clock was not stopped");
    }
    check(nj_load(c, env->image, env->image_len) == NJ_OK, "image load");
    check(nj_perf_clear(c) == NJ_OK, "perf clear");
    run_hart0(c, TIMEOUT);
    read_checked(c, NJ_SYM_spin_result, "spin_result");
    if (design) {
        quiesce_and_end(c, "with hart 0 in WFI after the reset exit");
        check(nj_perf_read(c, &perf) == NJ_OK, "perf read");
        printf("HOST: Q-channel denials counted %llu\n", (unsigned long long)perf.qch_deny);
        check(perf.qch_deny == 0, "Q-channel denial counter is not 0");
    }
    nj_close(c);
    return g_failed;
}
