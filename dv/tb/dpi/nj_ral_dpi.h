/* DPI back end of the driver's register-access layer (nj_ral.h): every access becomes a
 * host-mailbox request served by the test bench's host AXI agent (or by the stand-alone
 * model). Host programs open the driver with
 *
 *     nj_ral_t ral;
 *     nj_ral_dpi_init(&ral);
 *     nj_t *c = nj_open_ral(&ral, &status);
 */
#ifndef NJ_RAL_DPI_H
#define NJ_RAL_DPI_H

#include "nj_ral.h"

#ifdef __cplusplus
extern "C" {
#endif

nj_status_t nj_ral_dpi_init(nj_ral_t *ral);

#ifdef __cplusplus
}
#endif

#endif
