/* dot_fp64_samebank: the dot_fp64 kernel (dv/tests/cases/dot_fp64/kernel.c) on this
 * test's data.h, where y lies directly after x (element i of both in the same bank), so
 * the two read streams popped by the same fmadd meet in a bank at every element. */
#include "../dot_fp64/kernel.c"
