/* ext_traffic: every hart runs the kernel; each must end with code 0 and the model's. */
#include "nj_host_all.c"
