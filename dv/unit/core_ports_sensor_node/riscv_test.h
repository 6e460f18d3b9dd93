/* riscv-tests environment of the core bench: the cluster's environment
 * (dv/tests/cases/rv_env) without its FP register clear, as the bench's FP subsystem model
 * has no register file and Spike runs without F. Linked with the core bench's link.ld, the
 * test runs from the external path, its data sit in the TCDM and tohost at the address
 * the bench watches; pass and fail store TESTNUM there (1 on pass). */
#ifndef NJ_CORE_TB_RISCV_TEST_H
#define NJ_CORE_TB_RISCV_TEST_H
#include "../../tests/cases/rv_env/riscv_test.h"
#undef NJ_INIT_FREG
#define NJ_INIT_FREG
#endif
