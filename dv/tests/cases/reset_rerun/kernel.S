/* reset_rerun: the random multi-hart program of rnd_multi (generated into rnd_prog.S). */
#include "rnd_prog.S"
