/* Host program of spdot_i32: the spdot host program with this test's references. */
#include "../spdot/host.c"
