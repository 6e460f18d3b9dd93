/*
 * nj_power.c: Q-channel quiesce of the host driver (see nj_driver.h and the power
 * controller chapter of the documentation).
 *
 * The SoC's power controller owns the Q-channel, so the driver does not access a register:
 * it calls the back end's qchannel hook (nj_ral.h). The wait is bounded by
 * NJ_QCH_TIMEOUT_CYCLES cluster cycles, well above the controller's drain timeout
 * (QCH_TIMEOUT, 256 cycles at reset, at most 65535), so a controller that answers always
 * answers in time.
 */
#include <stddef.h>
#include <stdint.h>

#include "nj_driver.h"
#include "nj_driver_internal.h"
#include "nj_ral.h"

#define NJ_QCH_TIMEOUT_CYCLES 200000u

static nj_status_t qchannel(nj_t *c, nj_qch_op_t op)
{
    const nj_ral_t *ral;
    if (c == NULL) {
        return NJ_ERR_ARG;
    }
    ral = nj_handle_ral(c);
    if (ral->qchannel == NULL) {
        return NJ_ERR_NOT_SUPPORTED;
    }
    return ral->qchannel(ral->ctx, op, NJ_QCH_TIMEOUT_CYCLES);
}

nj_status_t nj_quiesce(nj_t *c)
{
    return qchannel(c, NJ_QCH_QUIESCE);
}

nj_status_t nj_unquiesce(nj_t *c)
{
    return qchannel(c, NJ_QCH_RESUME);
}
