/* simd_illegal: which 2xFP32 encodings are legal.
 *
 * Every valid SIMD encoding of the ISA chapter (custom-2, custom-3) is executed once: at
 * edge_main (FLEN 64) it must not trap, at sensor_node (FLEN 32) it must raise an
 * illegal-instruction exception (mcause 2, mtval = the instruction word). Reserved
 * encodings (unlisted funct7 and funct3 values, a non-zero rs2 of vfsqrt.s and vfsum.s,
 * rounding modes 5 and 6, the base ISA's fmt 11 in OP-FP and MADD) must trap at both
 * configurations. The handler (handler.S) counts traps and skips the instruction. A
 * failing check returns its number (0x100 + number for an expected trap that did not
 * come or came with the wrong cause or value). */
#include <stdint.h>

#include "nj_custom.h"

extern void ill_handler(void);
extern volatile uint32_t trap_save[4];

#if NJ_FLEN == 64
#define SIMD_LEGAL 1
#else
#define SIMD_LEGAL 0
#endif

#define T(W, LEGAL)                                                                   \
  do {                                                                                \
    const uint32_t n0 = trap_save[3];                                                 \
    k++;                                                                              \
    __asm__ volatile(".4byte " #W "\n" : : : "fa3", "memory");                        \
    if (LEGAL) {                                                                      \
      if (trap_save[3] != n0) return k;                                               \
    } else if (trap_save[3] != n0 + 1 || trap_save[1] != 2 || trap_save[2] != (W)) {  \
      return 0x100 + k;                                                               \
    }                                                                                 \
  } while (0)

int main(uint32_t hart) {
  int k = 0;
  if (hart != 0) return 0;
  __asm__ volatile("csrw mtvec, %0" : : "r"(ill_handler));
  T(0x00b576fb, SIMD_LEGAL); /* vfadd.s fa3, fa0, fa1 */
  T(0x08b576fb, SIMD_LEGAL); /* vfsub.s */
  T(0x10b506fb, SIMD_LEGAL); /* vfmul.s, rne */
  T(0x18b516fb, SIMD_LEGAL); /* vfdiv.s, rtz */
  T(0x580526fb, SIMD_LEGAL); /* vfsqrt.s, rdn */
  T(0x20b506fb, SIMD_LEGAL); /* vfsgnj.s */
  T(0x20b516fb, SIMD_LEGAL); /* vfsgnjn.s */
  T(0x20b526fb, SIMD_LEGAL); /* vfsgnjx.s */
  T(0x28b506fb, SIMD_LEGAL); /* vfmin.s */
  T(0x28b516fb, SIMD_LEGAL); /* vfmax.s */
  T(0x60b506fb, SIMD_LEGAL); /* vfcpka.s.s */
  T(0x680546fb, SIMD_LEGAL); /* vfsum.s, rmm */
  T(0x60b576db, SIMD_LEGAL); /* vfmadd.s fa3, fa0, fa1, fa2 */
  T(0x62b536db, SIMD_LEGAL); /* vfmsub.s, rup */
  T(0x64b506db, SIMD_LEGAL); /* vfnmsub.s */
  T(0x66b576db, SIMD_LEGAL); /* vfnmadd.s */
  T(0x70b506fb, 0);          /* custom-3 funct7 0x38 */
  T(0x02b506fb, 0);          /* custom-3 funct7 0x01 */
  T(0x20b536fb, 0);          /* vfsgnj funct3 3 */
  T(0x28b526fb, 0);          /* vfmin/vfmax funct3 2 */
  T(0x60b516fb, 0);          /* vfcpka funct3 1 */
  T(0x581506fb, 0);          /* vfsqrt rs2 1 */
  T(0x682506fb, 0);          /* vfsum rs2 2 */
  T(0x00b556fb, 0);          /* vfadd rm 5 */
  T(0x60b566db, 0);          /* vfmadd rm 6 */
  T(0x06b506d3, 0);          /* fadd with fmt 11 (quad) */
  T(0x66b506c3, 0);          /* fmadd with fmt 11 */
  T(0x26b506d3, 0);          /* fsgnj with fmt 11 */
  T(0x2eb506d3, 0);          /* fmin with fmt 11 */
  return 0;
}
