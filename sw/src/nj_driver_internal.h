/*
 * nj_driver_internal.h: what the driver's source files share and applications do not see.
 */
#ifndef NJ_DRIVER_INTERNAL_H
#define NJ_DRIVER_INTERNAL_H

#include "nj_driver.h"
#include "nj_ral.h"

/* The register-access back end of an open handle (never NULL for a valid handle). */
const nj_ral_t *nj_handle_ral(const nj_t *c);

#endif /* NJ_DRIVER_INTERNAL_H */
