/* spdot_i32: the spdot kernel (dv/tests/cases/spdot/kernel.c) with 32-bit indices; the
 * index size comes from this test's generated data.h. */
#include "../spdot/kernel.c"
