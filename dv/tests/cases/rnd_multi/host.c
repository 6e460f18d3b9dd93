/* rnd_multi: every hart runs its random program; each must end with EOC code 0 (the LR/SC
 * total checked by the kernel) and the model's code. */
#include "nj_host_all.c"
