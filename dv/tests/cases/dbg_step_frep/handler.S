/* Trap handler of dbg_step_frep: the shared one that records the last trap and skips the
 * trapping instruction (the ecall after the second loop; the ebreaks in a run without a
 * debugger). */
#include "../../common/nj_trap_skip.S"
