/* Trap handler of dbg_halt_resume: the shared one that records the last trap and skips the
 * trapping instruction (the kernel's reads of the debug registers outside Debug Mode). */
#include "../../common/nj_trap_skip.S"
