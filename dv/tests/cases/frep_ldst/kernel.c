/* frep_ldst: FP loads and stores with FREP.
 *
 * Part 1, FP loads and stores instead of streams: y = a * x + y in blocks of eight. For
 * each block the core loads x into f0..f7 and y into f10..f17 with fld/flw, issues one
 * frep.o of eight repetitions of fmadd f10, f0, f28, f10 with rd, rs1 and rs3 staggered
 * over eight registers (f28 = a), and stores f10..f17 back. The FP loads of the next block
 * queue behind the loop in order. y is compared with NumPy's reference (check 1).
 *
 * Part 2, an FP load or store inside a body: the ISA chapter makes it an illegal
 * instruction (FP loads and stores carry a core-computed address and cannot repeat). The
 * body is { fadd fa0, fa0, fa1; fld or fsd; fadd fa3, fa3, fa1 } of an frep.o of four
 * repetitions. The load or store must trap (mcause 2, mtval = the instruction; checks
 * 2, 6), nj_fpstat must read ABORTED with CAUSE 5 (checks 3, 7), the instruction before it
 * runs its current pass only (fa0 = 1, checks 4, 8), and the instruction after the trap
 * runs once as an ordinary instruction (fa3 = 1, checks 5, 9). */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"
#include "data.h"

extern void ill_handler(void);
extern volatile uint32_t trap_save[4];

#if NJ_FLEN == 64
#define LD "fld"
#define ST "fsd"
#define SFX ".d"
#define ES "8"
#define CVT "fcvt.d.w"
#define FCVT_W "fcvt.w.d"
typedef double elem_t;
#else
#define LD "flw"
#define ST "fsw"
#define SFX ".s"
#define ES "4"
#define CVT "fcvt.s.w"
#define FCVT_W "fcvt.w.s"
typedef float elem_t;
#endif

#define LD8_D_0(p) "fld f0, 0(" p ")\n" \
  "fld f1, 8(" p ")\n" \
  "fld f2, 16(" p ")\n" \
  "fld f3, 24(" p ")\n" \
  "fld f4, 32(" p ")\n" \
  "fld f5, 40(" p ")\n" \
  "fld f6, 48(" p ")\n" \
  "fld f7, 56(" p ")\n"
#define LD8_D_10(p) "fld f10, 0(" p ")\n" \
  "fld f11, 8(" p ")\n" \
  "fld f12, 16(" p ")\n" \
  "fld f13, 24(" p ")\n" \
  "fld f14, 32(" p ")\n" \
  "fld f15, 40(" p ")\n" \
  "fld f16, 48(" p ")\n" \
  "fld f17, 56(" p ")\n"
#define LD8_S_0(p) "flw f0, 0(" p ")\n" \
  "flw f1, 4(" p ")\n" \
  "flw f2, 8(" p ")\n" \
  "flw f3, 12(" p ")\n" \
  "flw f4, 16(" p ")\n" \
  "flw f5, 20(" p ")\n" \
  "flw f6, 24(" p ")\n" \
  "flw f7, 28(" p ")\n"
#define LD8_S_10(p) "flw f10, 0(" p ")\n" \
  "flw f11, 4(" p ")\n" \
  "flw f12, 8(" p ")\n" \
  "flw f13, 12(" p ")\n" \
  "flw f14, 16(" p ")\n" \
  "flw f15, 20(" p ")\n" \
  "flw f16, 24(" p ")\n" \
  "flw f17, 28(" p ")\n"
#define ST8_D_10(p) "fsd f10, 0(" p ")\n" \
  "fsd f11, 8(" p ")\n" \
  "fsd f12, 16(" p ")\n" \
  "fsd f13, 24(" p ")\n" \
  "fsd f14, 32(" p ")\n" \
  "fsd f15, 40(" p ")\n" \
  "fsd f16, 48(" p ")\n" \
  "fsd f17, 56(" p ")\n"
#define ST8_S_10(p) "fsw f10, 0(" p ")\n" \
  "fsw f11, 4(" p ")\n" \
  "fsw f12, 8(" p ")\n" \
  "fsw f13, 12(" p ")\n" \
  "fsw f14, 16(" p ")\n" \
  "fsw f15, 20(" p ")\n" \
  "fsw f16, 24(" p ")\n" \
  "fsw f17, 28(" p ")\n"
#if NJ_FLEN == 64
#define LD8_X(p) LD8_D_0(p)
#define LD8_Y(p) LD8_D_10(p)
#define ST8_Y(p) ST8_D_10(p)
#else
#define LD8_X(p) LD8_S_0(p)
#define LD8_Y(p) LD8_S_10(p)
#define ST8_Y(p) ST8_S_10(p)
#endif

/* Caller-saved FP registers only (see frep_modes). */
#define PART1_CLOBBERS                                                                  \
  "f0", "f1", "f2", "f3", "f4", "f5", "f6", "f7", "f10", "f11", "f12", "f13", "f14", "f15", \
      "f16", "f17", "f28"

/* One body with an FP load or store in place of its second instruction. Returns 0 or the
 * number of the failed check (first + 0..3). */
#define BODY_TRAP(INSN, first)                                                          \
  do {                                                                                  \
    uint32_t a0v, a3v, stat, word;                                                      \
    const uint32_t n0 = trap_save[3];                                                   \
    __asm__ volatile(CVT " fa0, zero\n" CVT " fa3, zero\n"                              \
                     "li t0, 1\n" CVT " fa1, t0\n"                                      \
                     "la %[w], 1f\n"                                                    \
                     "lw %[w], 0(%[w])\n"                                               \
                     NJ_FREP_O_ASM("%[n]", 3, 0, 1)                                     \
                     "fadd" SFX " fa0, fa0, fa1\n"                                      \
                     "1: " INSN " fa2, 0(%[p])\n"                                       \
                     "fadd" SFX " fa3, fa3, fa1\n"                                      \
                     FCVT_W " %[a0v], fa0, rtz\n"                                       \
                     FCVT_W " %[a3v], fa3, rtz\n"                                       \
                     "csrr %[stat], 0x7c1\n"                                            \
                     "csrw 0x7c1, zero\n"                                               \
                     : [w] "=&r"(word), [a0v] "=&r"(a0v), [a3v] "=&r"(a3v),             \
                       [stat] "=&r"(stat)                                               \
                     : [n] "r"(3), [p] "r"(&scratch)                                    \
                     : "t0", "fa0", "fa1", "fa2", "fa3", "memory");                     \
    if (trap_save[3] != n0 + 1 || trap_save[1] != 2 || trap_save[2] != word) return first; \
    if (stat != (0x2u | (5u << 2))) return first + 1;                                   \
    if (a0v != 1) return first + 2;                                                     \
    if (a3v != 1) return first + 3;                                                     \
  } while (0)

elem_t scratch __attribute__((aligned(8)));

int main(uint32_t hart) {
  if (hart != 0) return 0;
  const uint32_t n = 7;
  for (unsigned b = 0; b < LN; b += 8) {
    __asm__ volatile(LD8_X("%[x]") LD8_Y("%[y]") LD " f28, 0(%[a])\n"
                     NJ_FREP_O_ASM("%[n]", 1, 0xb, 8)
                     "fmadd" SFX " f10, f0, f28, f10\n"
                     ST8_Y("%[y]")
                     :
                     : [x] "r"(&lx[b]), [y] "r"(&ly[b]), [a] "r"(&la), [n] "r"(n)
                     : PART1_CLOBBERS, "memory");
  }
  for (unsigned i = 0; i < LN; i++) {
    if (ly[i] != lref[i]) return 1;
  }
  __asm__ volatile("csrw mtvec, %0" : : "r"(ill_handler));
  BODY_TRAP(LD, 2);
  BODY_TRAP(ST, 6);
  return 0;
}
